// Held record cover points

module mns_bank_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_refuse
);

  c_held_record_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse);

endmodule
