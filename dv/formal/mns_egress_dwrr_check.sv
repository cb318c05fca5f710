// DWRR progress checker

module mns_egress_dwrr_check
  import mns_pkg::*;
  import mns_egress_pkg::*;
#(
    parameter int LENGTH_MIN  = 60,
    parameter int LENGTH_MAX  = 9276,
    parameter int QUANTUM_MIN = 1024,
    parameter int QUANTUM_MAX = 16384
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_quantum_wr,
    input module_id_t                i_quantum_queue,
    input logic       [N_QUEUES-1:0] i_head_valid,
    input entry_t     [N_QUEUES-1:0] i_head_entry,
    input logic       [N_QUEUES-1:0] i_credit_ok,
    input logic                      i_issue_ready,
    input logic                      i_land_valid,
    input logic                      i_deq_valid,
    input module_id_t                i_deq_queue,
    // Scheduler state
    input module_id_t                i_current,
    input quantum_t                  i_quanta       [N_QUEUES],
    input deficit_t                  i_deficit      [N_QUEUES]
);

  // Visits a queue needs and decision cycles one visit can take
  localparam int DEFICIT_MAX = LENGTH_MAX - 1 + QUANTUM_MAX;
  localparam int VISITS = (LENGTH_MAX + QUANTUM_MIN - 1) / QUANTUM_MIN;
  localparam int VISIT_CYCLES = 1 + DEFICIT_MAX / LENGTH_MIN;
  localparam int WAIT_BOUND = VISITS * ((N_QUEUES - 1) * VISIT_CYCLES + 1);
  localparam int WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam int TURN_W = $clog2(N_QUEUES + 1);

  logic [N_QUEUES-1:0] eligible;
  logic                in_range;
  logic [  TURN_W-1:0] turns_r   [N_QUEUES];
  logic [  WAIT_W-1:0] waited_r  [N_QUEUES];
  logic [N_QUEUES-1:0] waiting;
  logic [N_QUEUES-1:0] turns_ok;
  logic [N_QUEUES-1:0] waited_ok;

  // Lengths, quanta and deficits inside the bound's range. A landing
  // correction can put a queue into debt, which takes it out of the range.
  always_comb begin
    in_range = !i_land_valid;
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      if (i_deficit[queue] < 0 || 32'(i_deficit[queue]) > DEFICIT_MAX) begin
        in_range = 1'b0;
      end
      eligible[queue] = i_head_valid[queue] && i_credit_ok[queue];
      if (eligible[queue] && (32'(i_head_entry[queue].length) < LENGTH_MIN ||
                              32'(i_head_entry[queue].length) > LENGTH_MAX)) begin
        in_range = 1'b0;
      end
      if (32'(i_quanta[queue]) < QUANTUM_MIN || 32'(i_quanta[queue]) > QUANTUM_MAX) begin
        in_range = 1'b0;
      end
    end
  end

  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_queue
    localparam module_id_t QUEUE = MODULE_W'(queue);

    assign waiting[queue] = eligible[queue] && !(i_deq_valid && i_deq_queue == QUEUE);

    // Count turns passed to other queues while this one waits
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !waiting[queue] || i_current == QUEUE) begin
        turns_r[queue] <= '0;
      end else if (i_deq_queue != i_current && i_deq_queue != QUEUE) begin
        turns_r[queue] <= turns_r[queue] + 1'b1;
      end
    end

    // Count decision cycles while this one waits within range
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !waiting[queue] || !in_range) begin
        waited_r[queue] <= '0;
      end else if (i_issue_ready && waited_r[queue] != '1) begin
        waited_r[queue] <= waited_r[queue] + 1'b1;
      end
    end

    assign turns_ok[queue] = 32'(turns_r[queue]) <= N_QUEUES - 2;
    assign waited_ok[queue] = 32'(waited_r[queue]) <= WAIT_BOUND;
  end

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start from reset, keep queue numbers in range
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_quantum_wr || i_quantum_queue < QUEUE_LIMIT);
`ifdef MNS_DWRR_ISSUE_READY
      // An output that cannot decide changes nothing, so the bound proof
      // counts decision cycles only. It leaves out landing corrections, which
      // the turns proof keeps as free inputs.
      assume (i_issue_ready);
      assume (!i_land_valid);
`endif
    end
  end

  // Turns left before the current queue reaches each queue
  logic [N_QUEUES-1:0] turns_fit;

  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_distance
    localparam module_id_t QUEUE = MODULE_W'(queue);
    logic [TURN_W-1:0] distance;

    assign distance = i_current == QUEUE ? TURN_W'(1) : i_current < QUEUE ?
        TURN_W'(QUEUE - i_current) : TURN_W'(N_QUEUES + queue - 32'(i_current));
    assign turns_fit[queue] = 32'(turns_r[queue]) + 32'(distance) <= N_QUEUES - 1;
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // No eligible queue is passed over
      assert (&turns_ok);

`ifdef MNS_DWRR_ISSUE_READY
      // Every eligible queue is served within the bound
      assert (&waited_ok);
`endif

`ifndef MNS_FORMAL_PROPERTIES_ONLY
      // Induction strengthening, left out when a broken copy is checked so that
      // the counterexample names a property
      assert (i_current < QUEUE_LIMIT);
      assert (&turns_fit);
`endif
    end
  end
`else
  a_quantum_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quantum_wr |-> i_quantum_queue < QUEUE_LIMIT);
  a_no_queue_passed_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &turns_ok);
  a_served_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &waited_ok);
`endif

endmodule
