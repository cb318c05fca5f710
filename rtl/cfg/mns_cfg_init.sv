// Init-done aggregation

module mns_cfg_init #(
    parameter int N_INIT_SOURCES = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic [N_INIT_SOURCES-1:0] i_unit_init_done,
    input  logic                      i_sweep_done,
    output logic                      o_init_done
);

  logic unit_done_r;
  logic init_done_r;

  // Register the unit flags before the AND, they come from across the core
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_done_r <= 1'b0;
      init_done_r <= 1'b0;
    end else begin
      unit_done_r <= &i_unit_init_done;
      init_done_r <= unit_done_r && i_sweep_done;
    end
  end

  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  a_done_needs_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |-> $past(i_sweep_done));
`endif

endmodule
