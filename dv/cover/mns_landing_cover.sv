// Landing slot cover points

module mns_landing_cover #(
    parameter int N_OUTPUTS = 1,
    parameter int OUTPUT_W  = 1,
    parameter int RING_W    = 7
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_fetch_valid,
    input logic [OUTPUT_W-1:0] i_fetch_output,
    input logic [  RING_W-1:0] i_ring        [N_OUTPUTS]
);

  logic [N_OUTPUTS-1:0] wrap;

  // Find a read of the last slot of an output's ring
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_wrap
    assign wrap[out] = i_fetch_valid && 32'(i_fetch_output) == out && i_ring[out] == '1;
  end

  c_landing_ring_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wrap != '0);

endmodule
