// Bank sampling checker

module mns_ingress_bank_check
  import mns_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic   [N_MODULES-1:0] i_active_bank,
    input ahead_t                 i_ahead,
    input hv_side_t               i_side
);

  ahead_t expected_r [1:T_AHEAD];
  logic   sample_rule;
  logic   launch_rule;

  // Follow every module sent ahead to its launch
  always_ff @(posedge i_clk) begin
    expected_r[1] <= i_rst_n ? i_ahead : '0;
    for (int cycle = 2; cycle <= T_AHEAD; cycle++) begin
      expected_r[cycle] <= i_rst_n ? expected_r[cycle-1] : '0;
    end
  end

  // The bank goes ahead as the sequencer shows it for the module in that cycle
  assign sample_rule = !i_ahead.valid || 32'(i_ahead.module_id) >= N_MODULES ||
      i_ahead.bank == i_active_bank[module_index_t'(i_ahead.module_id)];

  // A launched packet carries the module and bank that went ahead, whatever the banks do since
  assign launch_rule = !i_side.valid || (expected_r[T_AHEAD].valid &&
      i_side.module_id == expected_r[T_AHEAD].module_id &&
      i_side.bank == expected_r[T_AHEAD].bank);

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start from reset, every other input and the bank vector free
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (sample_rule);
      assert (launch_rule);
    end
  end
`else
  a_bank_sampled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sample_rule);
  a_launch_keeps_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_rule);
`endif

endmodule
