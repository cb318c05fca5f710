// Output stream cover points

module mns_landing_stream_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cell_pop,
    input logic i_discard
);

  c_dropped_cell_discarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_pop && i_discard);

endmodule
