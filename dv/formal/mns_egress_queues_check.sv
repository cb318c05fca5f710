// Egress queue order checker

module mns_egress_queues_check
  import mns_pkg::*;
  import mns_egress_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_enq_valid,
    input module_id_t                i_enq_queue,
    input entry_t                    i_enq_entry,
    input logic                      i_deq_valid,
    input module_id_t                i_deq_queue,
    input logic       [N_QUEUES-1:0] i_head_valid,
    input entry_t     [N_QUEUES-1:0] i_head_entry,
    input entry_t                    i_deq_entry
);

  logic        [N_CELLS-1:0] queued_r;
  cell_count_t               held_r        [N_QUEUES];
  logic                      tracked_r;
  module_id_t                tracked_queue_r;
  entry_t                    tracked_entry_r;
  cell_count_t               ahead_r;
  logic                      choose;
  logic                      track_start;
  logic                      tracked_deq;
  logic                      deq_same_queue;

  // Pick the packet to follow
`ifdef FORMAL
  // Left undriven, so the proof script turns it into a free input
  logic choose_free;
  assign choose = choose_free;
`else
  assign choose = 1'b1;
`endif

  assign deq_same_queue = i_deq_valid && i_deq_queue == i_enq_queue;
  assign track_start = i_enq_valid && !tracked_r && choose;
  assign tracked_deq = tracked_r && i_deq_valid && i_deq_queue == tracked_queue_r;

  // Mark first cells queued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      if (i_deq_valid) begin
        queued_r[i_deq_entry.first_cell] <= 1'b0;
      end
      if (i_enq_valid) begin
        queued_r[i_enq_entry.first_cell] <= 1'b1;
      end
    end
  end

  // Count packets held per queue
  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_held
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r[queue] <= '0;
      end else begin
        held_r[queue] <= held_r[queue] +
            cell_count_t'(i_enq_valid && i_enq_queue == MODULE_W'(queue)) -
            cell_count_t'(i_deq_valid && i_deq_queue == MODULE_W'(queue));
      end
    end
  end

  // Follow one packet from enqueue to dequeue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
      ahead_r   <= '0;
    end else if (track_start) begin
      tracked_r <= 1'b1;
      ahead_r   <= held_r[i_enq_queue] - cell_count_t'(deq_same_queue);
    end else if (tracked_deq && ahead_r == '0) begin
      tracked_r <= 1'b0;
    end else if (tracked_deq) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      tracked_queue_r <= i_enq_queue;
      tracked_entry_r <= i_enq_entry;
    end
  end

`ifdef FORMAL
  logic started_r = 1'b0;
  logic heads_match;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start from reset, then follow the rules of the scheduler and the buffer
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_enq_valid || i_enq_queue < QUEUE_LIMIT);
      assume (!i_deq_valid || (i_deq_queue < QUEUE_LIMIT && i_head_valid[i_deq_queue]));
      assume (!i_enq_valid || !queued_r[i_enq_entry.first_cell]);
      assume (!(i_enq_valid && i_deq_valid && i_deq_entry.first_cell == i_enq_entry.first_cell));
    end
  end

  always_comb begin
    heads_match = 1'b1;
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      if (i_head_valid[queue] != (held_r[queue] != '0)) begin
        heads_match = 1'b0;
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // A queue shows a head exactly while it holds a packet
      assert (heads_match);

      // The followed packet is the head in its turn, intact
      assert (!(tracked_r && ahead_r == '0) ||
          (i_head_valid[tracked_queue_r] && i_head_entry[tracked_queue_r] == tracked_entry_r));

      // The followed packet is still queued
      assert (!tracked_r || (tracked_queue_r < QUEUE_LIMIT && ahead_r < held_r[tracked_queue_r]));
    end
  end
`else
  logic [N_QUEUES-1:0] held_any;

  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_held_any
    assign held_any[queue] = held_r[queue] != '0;
  end

  a_enq_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid |-> i_enq_queue < QUEUE_LIMIT);
  a_deq_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq_valid |-> i_deq_queue < QUEUE_LIMIT && i_head_valid[i_deq_queue]);
  a_first_cell_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid |-> !queued_r[i_enq_entry.first_cell] &&
      !(i_deq_valid && i_deq_entry.first_cell == i_enq_entry.first_cell));
  a_head_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_valid == held_any);
  a_packet_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracked_r && ahead_r == '0 |->
      i_head_valid[tracked_queue_r] && i_head_entry[tracked_queue_r] == tracked_entry_r);
`endif

endmodule
