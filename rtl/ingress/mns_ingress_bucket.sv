// Token buckets of one kind, one per module

module mns_ingress_bucket
  import mns_pkg::*;
  import mns_ingress_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Row write, refills the bucket
    input  logic                     i_write,
    input  module_id_t               i_write_module,
    // Reserved fields of the row are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  bucket_cfg_t              i_write_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Check of one packet
    input  module_id_t               i_check_module,
    input  logic        [NEED_W-1:0] i_check_cost,
    input  logic        [NEED_W-1:0] i_check_cost_chain,
    output logic                     o_pass,
    input  logic                     i_consume
);

  localparam logic [TOKEN_FRAC_W-1:0] NO_FRACTION = '0;

  logic                        enable_r       [N_MODULES];
  logic        [   RATE_W-1:0] rate_r         [N_MODULES];
  logic        [  BURST_W-1:0] burst_r        [N_MODULES];
  logic signed [  LIMIT_W-1:0] limit_r        [N_MODULES];
  logic        [  TOKEN_W-1:0] tokens_r       [N_MODULES];

  logic                        debit_valid_r;
  module_id_t                  debit_module_r;
  logic        [   NEED_W-1:0] debit_cost_r;

  logic        [N_MODULES-1:0] check_select;
  logic        [  BURST_W-1:0] check_tokens;
  logic                        check_enable;
  logic        [   NEED_W-1:0] need;
  logic                        debit_nxt;
  logic signed [  LIMIT_W-1:0] write_limit;

  // Select the checked module
  for (genvar module_id = 0; module_id < N_MODULES; module_id++) begin : g_select
    assign check_select[module_id] = i_check_module == module_id_t'(module_id);
  end

  always_comb begin
    check_tokens = '0;
    check_enable = 1'b0;
    for (int module_id = 0; module_id < N_MODULES; module_id++) begin
      if (check_select[module_id]) begin
        check_tokens = check_tokens | tokens_r[module_id][TOKEN_W-1:TOKEN_FRAC_W];
        check_enable = check_enable | enable_r[module_id];
      end
    end
  end

  // Compare, counting the cost still owed by the previous packet
  assign need = debit_valid_r && debit_module_r == i_check_module ? i_check_cost_chain :
      i_check_cost;
  assign o_pass = !check_enable || BURST_W'(need) <= check_tokens;

  // Owe the cost for one cycle, a row write in the same cycle cancels it
  assign debit_nxt = i_consume && check_enable && !(i_write && i_write_module == i_check_module);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debit_valid_r <= 1'b0;
    end else begin
      debit_valid_r <= debit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    debit_module_r <= i_check_module;
    debit_cost_r   <= i_check_cost;
  end

  // Saturation limit, tokens at or above it refill to the burst
  assign write_limit = LIMIT_W'({i_write_cfg.burst, NO_FRACTION}) - LIMIT_W'(i_write_cfg.rate);

  // Refill every bucket each cycle
  for (genvar module_id = 0; module_id < N_MODULES; module_id++) begin : g_bucket
    logic               write_here;
    logic [TOKEN_W-1:0] debit;
    logic [TOKEN_W-1:0] after_debit;

    assign write_here = i_write && i_write_module == module_id_t'(module_id);
    assign debit = debit_valid_r && debit_module_r == module_id_t'(module_id) ?
        {BURST_W'(debit_cost_r), NO_FRACTION} : '0;
    assign after_debit = tokens_r[module_id] - debit;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        enable_r[module_id] <= 1'b0;
        rate_r[module_id]   <= '0;
        burst_r[module_id]  <= '0;
        limit_r[module_id]  <= '0;
        tokens_r[module_id] <= '0;
      end else if (write_here) begin
        enable_r[module_id] <= i_write_cfg.enable;
        rate_r[module_id]   <= i_write_cfg.rate;
        burst_r[module_id]  <= i_write_cfg.burst;
        limit_r[module_id]  <= write_limit;
        tokens_r[module_id] <= {i_write_cfg.burst, NO_FRACTION};
      end else if ($signed({1'b0, after_debit}) >= limit_r[module_id]) begin
        tokens_r[module_id] <= {burst_r[module_id], NO_FRACTION};
      end else begin
        tokens_r[module_id] <= after_debit + TOKEN_W'(rate_r[module_id]);
      end
    end

`ifndef SYNTHESIS
    a_tokens_within_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tokens_r[module_id] <= {burst_r[module_id], NO_FRACTION});
    a_debit_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) debit <= tokens_r[module_id]);
`endif
  end

`ifndef SYNTHESIS
  a_check_one_module :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> $onehot(check_select));
  a_consume_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> o_pass);
`endif

endmodule
