// Host receive credits

module mns_egress_credits
  import mns_pkg::*;
  import mns_egress_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_init_done,
    input  logic                      i_credit_valid,
    output logic                      o_credit_ready,
    input  module_id_t                i_credit_queue,
    input  logic       [CREDIT_W-1:0] i_credit_count,
    input  logic                      i_give_back_valid,
    input  module_id_t                i_give_back_queue,
    input  logic                      i_spend_valid,
    input  module_id_t                i_spend_queue,
    output logic       [N_QUEUES-1:0] o_credit_ok
);

  localparam int SUM_W = CREDIT_W + 2;
  localparam logic [SUM_W-1:0] CREDIT_MAX = {2'b00, {CREDIT_W{1'b1}}};

  typedef logic [SUM_W-1:0] sum_t;

  logic    ready_r;
  logic    accept;
  credit_t credit_r[N_QUEUES];

  // Accept returns once the block is initialized
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= i_init_done;
    end
  end

  // Gate with the reset, so no credit is taken on the first reset edge
  assign o_credit_ready = i_rst_n && ready_r;
  assign accept = i_credit_valid && o_credit_ready;

  // Add returns and give-backs and take one per scheduled packet, saturating
  // at the top. Both counts are formed before the schedule is known, so the
  // late spend only selects one at the flop.
  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_queue
    logic    add_here;
    logic    give_here;
    logic    spend_here;
    sum_t    kept_sum;
    sum_t    spent_sum;
    credit_t kept;
    credit_t spent;

    assign add_here = accept && i_credit_queue == MODULE_W'(queue);
    assign give_here = i_give_back_valid && i_give_back_queue == MODULE_W'(queue);
    assign spend_here = i_spend_valid && i_spend_queue == MODULE_W'(queue);
    assign kept_sum = SUM_W'(credit_r[queue]) + (add_here ? SUM_W'(i_credit_count) : '0) +
        SUM_W'(give_here);
    assign spent_sum = kept_sum - 1'b1;
    assign kept = kept_sum > CREDIT_MAX ? CREDIT_MAX[CREDIT_W-1:0] : kept_sum[CREDIT_W-1:0];
    assign spent = spent_sum > CREDIT_MAX ? CREDIT_MAX[CREDIT_W-1:0] : spent_sum[CREDIT_W-1:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r[queue] <= '0;
      end else begin
        credit_r[queue] <= spend_here ? spent : kept;
      end
    end

    assign o_credit_ok[queue] = credit_r[queue] != '0;

`ifndef SYNTHESIS
    a_spend_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spend_here |-> credit_r[queue] != '0);
`endif
  end

`ifndef SYNTHESIS
  a_spend_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spend_valid |-> i_spend_queue < QUEUE_LIMIT);
  a_give_back_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_give_back_valid |-> i_give_back_queue < QUEUE_LIMIT);
  a_credit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_credit_valid && !o_credit_ready |=> i_credit_valid && $stable(
      i_credit_queue
  ) && $stable(
      i_credit_count
  ));
`endif

endmodule
