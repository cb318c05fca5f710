// Deficit cover points

module mns_dwrr_cover
  import mns_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_deq_valid,
    input module_id_t                    i_deq_queue,
    input logic                          i_land_valid,
    input module_id_t                    i_land_queue,
    input logic       [CORRECTION_W-1:0] i_land_correction
);

  // Charge an issue and correct a landing on the same deficit
  c_correction_with_issue_charge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq_valid && i_land_valid && i_land_queue == i_deq_queue && i_land_correction != '0);

endmodule
