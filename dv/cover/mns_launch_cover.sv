// Egress launch cover points

module mns_launch_cover #(
    parameter int N_OUTPUTS    = 1,
    parameter int OUTPUT_SLOTS = 128
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_deq_valid     [N_OUTPUTS],
    input logic [N_OUTPUTS-1:0] i_slot_free,
    input logic                 i_maint_slot,
    input logic                 i_launch_waiting
);

  localparam int TAKEN_W = $clog2(OUTPUT_SLOTS + 1);

  logic [TAKEN_W-1:0] taken_r[N_OUTPUTS];
  logic [N_OUTPUTS-1:0] all_taken;

  // Count the landing slots each output has reserved
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_taken
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        taken_r[out] <= '0;
      end else begin
        taken_r[out] <= taken_r[out] + TAKEN_W'(i_deq_valid[out]) - TAKEN_W'(i_slot_free[out]);
      end
    end

    assign all_taken[out] = taken_r[out] == TAKEN_W'(OUTPUT_SLOTS);
  end

  c_output_slots_all_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) all_taken != '0);

  // Hold a waiting launch for a maintenance slot
  c_egress_maint_while_launch_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_slot && i_launch_waiting);

endmodule
