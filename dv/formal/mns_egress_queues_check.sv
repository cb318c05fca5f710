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
`ifdef FORMAL
    ,
    // List, slot and link RAM state, read by the proof only
    input logic [$clog2(N_LISTS)-1:0] i_enq_list      [N_QUEUES],
    input logic [$clog2(N_LISTS)-1:0] i_deq_list      [N_QUEUES],
    input logic        [SLOT_W-1:0] i_list_head     [N_QUEUES] [N_LISTS],
    input logic       [ALLOC_W-1:0] i_alloc         [N_QUEUES] [N_LISTS],
    input cell_count_t              i_stored        [N_QUEUES] [N_LISTS],
    input cell_t                    i_tail          [N_QUEUES] [N_LISTS],
    input cell_t                    i_fetch         [N_QUEUES] [N_LISTS],
    input logic                     i_slot_valid    [N_QUEUES] [N_LISTS] [PREFETCH_DEPTH],
    input entry_t                   i_slot_entry    [N_QUEUES] [N_LISTS] [PREFETCH_DEPTH],
    input logic                     i_fetch_pend,
    input module_id_t               i_fetch_queue,
    input logic [$clog2(N_LISTS)-1:0] i_fetch_list,
    input logic                     i_fill_valid,
    input module_id_t               i_fill_queue,
    input logic [$clog2(N_LISTS)-1:0] i_fill_list,
    input logic        [SLOT_W-1:0] i_fill_slot,
    input entry_t                   i_link_read,
    input logic  [$bits(entry_t)-1:0] i_link          [N_CELLS]
`endif
);

  localparam int LIST_W = $clog2(N_LISTS);
  localparam int INDEX_W = $clog2(N_CELLS);

  logic        [N_CELLS-1:0] queued_r;
  cell_count_t               held_r        [N_QUEUES];
  entry_t                    shadow_r      [N_QUEUES] [N_CELLS];
  logic        [INDEX_W-1:0] shadow_head_r [N_QUEUES];
  entry_t                    oldest        [N_QUEUES];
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

  // Count packets held per queue and keep each queue's packets in order
  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_held
    logic enq_here;
    logic deq_here;

    assign enq_here = i_enq_valid && i_enq_queue == MODULE_W'(queue);
    assign deq_here = i_deq_valid && i_deq_queue == MODULE_W'(queue);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r[queue]        <= '0;
        shadow_head_r[queue] <= '0;
      end else begin
        held_r[queue] <= held_r[queue] + cell_count_t'(enq_here) - cell_count_t'(deq_here);
        if (deq_here) begin
          shadow_head_r[queue] <= shadow_head_r[queue] + 1'b1;
        end
      end
    end

`ifdef FORMAL
    // Shift the proof's copy, so that every place has a fixed index
    always_ff @(posedge i_clk) begin
      for (int place = 0; place < N_CELLS; place++) begin
        if (enq_here && 32'(held_r[queue]) - 32'(deq_here) == place) begin
          shadow_r[queue][place] <= i_enq_entry;
        end else if (deq_here && place + 1 < N_CELLS) begin
          shadow_r[queue][place] <= shadow_r[queue][place+1];
        end
      end
    end
`else
    always_ff @(posedge i_clk) begin
      if (enq_here) begin
        shadow_r[queue][shadow_head_r[queue]+INDEX_W'(held_r[queue])] <= i_enq_entry;
      end
    end
`endif
  end

  // Oldest packet of each queue
  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_oldest
`ifdef FORMAL
    assign oldest[queue] = shadow_r[queue][0];
`else
    assign oldest[queue] = shadow_r[queue][shadow_head_r[queue]];
`endif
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
  logic order_match;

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
    order_match = 1'b1;
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      if (i_head_valid[queue] != (held_r[queue] != '0)) begin
        heads_match = 1'b0;
      end
      if (held_r[queue] != '0 && i_head_entry[queue] != oldest[queue]) begin
        order_match = 1'b0;
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // A queue shows a head exactly while it holds a packet
      assert (heads_match);

      // Every head is the oldest packet of its queue, intact
      assert (order_match);

      // The followed packet is the head in its turn, intact
      assert (!(tracked_r && ahead_r == '0) ||
          (i_head_valid[tracked_queue_r] && i_head_entry[tracked_queue_r] == tracked_entry_r));

      // The followed packet is still queued
      assert (!tracked_r || (tracked_queue_r < QUEUE_LIMIT && ahead_r < held_r[tracked_queue_r]));
    end
  end

`ifndef MNS_FORMAL_PROPERTIES_ONLY
  // Induction strengthening, left out when a broken copy is checked so that
  // the counterexample names a property
  logic [N_CELLS-1:0] shadow_cells;
  logic               cells_distinct;
  logic [INDEX_W:0]   cells_held;

  // Collect the cells of every queue and check that none is held twice
  always_comb begin
    shadow_cells   = '0;
    cells_distinct = 1'b1;
    cells_held     = '0;
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      cells_held = cells_held + (INDEX_W + 1)'(held_r[queue]);
    end
    for (int cell_index = 0; cell_index < N_CELLS; cell_index++) begin
      for (int queue = 0; queue < N_QUEUES; queue++) begin
        for (int place = 0; place < N_CELLS; place++) begin
          if (place < 32'(held_r[queue]) && 32'(shadow_r[queue][place].first_cell) == cell_index) begin
            shadow_cells[cell_index] = 1'b1;
          end
        end
      end
    end
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      for (int place = 0; place < N_CELLS; place++) begin
        for (int other_queue = queue; other_queue < N_QUEUES; other_queue++) begin
          for (int other = 0; other < N_CELLS; other++) begin
            if ((other_queue > queue || other > place) && place < 32'(held_r[queue]) &&
                other < 32'(held_r[other_queue]) &&
                shadow_r[queue][place].first_cell == shadow_r[other_queue][other].first_cell) begin
              cells_distinct = 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (cells_distinct && shadow_cells == queued_r);
      for (int queue = 0; queue < N_QUEUES; queue++) begin
        assert (held_r[queue] <= cell_count_t'(N_CELLS));
      end
      assert (32'(cells_held) <= N_CELLS);
      assert (!tracked_r ||
          shadow_r[tracked_queue_r][INDEX_W'(ahead_r)] == tracked_entry_r);
      assert (!i_fetch_pend || (i_fetch_queue < QUEUE_LIMIT &&
          i_deq_list[i_fetch_queue] != i_fetch_list));
      assert (!i_fill_valid || i_fill_queue < QUEUE_LIMIT);
    end
  end

  // Tie every interleaved list to the packets of its queue. Packet 2j + s of
  // the queue, counted from the head, is entry j of the list s after the
  // list that dequeues next.
  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_queue_state
    logic [LIST_W-1:0] lists_ahead;

    assign lists_ahead = i_deq_list[queue] + LIST_W'(held_r[queue]);

    always_comb begin
      if (started_r && i_rst_n) begin
        assert (i_enq_list[queue] == lists_ahead);
      end
    end

    for (genvar list = 0; list < N_LISTS; list++) begin : g_list_state
      localparam int LIST_CELLS = N_CELLS / N_LISTS;

      logic [LIST_W-1:0]  skip;
      cell_count_t        length;
      entry_t             member      [LIST_CELLS];
      logic [SLOT_W-1:0]  first_slot;
      logic               fetch_here;
      logic               fill_here;
      logic [ALLOC_W-1:0] alloc;

      assign skip = LIST_W'(list) - i_deq_list[queue];
      assign length = (held_r[queue] + cell_count_t'(N_LISTS - 1) - cell_count_t'(skip)) >> LIST_W;
      assign first_slot = i_list_head[queue][list];
      assign alloc = i_alloc[queue][list];
      assign fetch_here = i_fetch_pend && i_fetch_queue == MODULE_W'(queue) &&
          i_fetch_list == LIST_W'(list);
      assign fill_here = i_fill_valid && i_fill_queue == MODULE_W'(queue) &&
          i_fill_list == LIST_W'(list);

      for (genvar place = 0; place < LIST_CELLS; place++) begin : g_member
        assign member[place] =
            shadow_r[queue][INDEX_W'(N_LISTS*place)+INDEX_W'(skip)];
      end

      always_comb begin
        if (started_r && i_rst_n) begin
          // Count of slots and RAM part
          assert (alloc <= ALLOC_W'(PREFETCH_DEPTH));
          assert (32'(alloc) + 32'(i_stored[queue][list]) == 32'(length));
          if (i_stored[queue][list] != '0) begin
            assert (fetch_here ? alloc == ALLOC_W'(PREFETCH_DEPTH - 1) :
                alloc == ALLOC_W'(PREFETCH_DEPTH));
          end
          if (fetch_here) begin
            assert (alloc != ALLOC_W'(PREFETCH_DEPTH));
          end

          // Prefetch slots, the last allocated one waiting for its fill
          for (int slot = 0; slot < PREFETCH_DEPTH; slot++) begin
            if (fill_here && slot == 32'(alloc) - 1) begin
              assert (!i_slot_valid[queue][list][first_slot+SLOT_W'(slot)]);
              assert (i_fill_slot == first_slot + SLOT_W'(slot));
              assert (i_link_read == member[slot]);
            end else if (slot < 32'(alloc)) begin
              assert (i_slot_valid[queue][list][first_slot+SLOT_W'(slot)]);
              assert (i_slot_entry[queue][list][first_slot+SLOT_W'(slot)] == member[slot]);
            end else begin
              assert (!i_slot_valid[queue][list][first_slot+SLOT_W'(slot)]);
            end
          end
          if (fill_here) begin
            assert (alloc == ALLOC_W'(PREFETCH_DEPTH));
            assert (i_fetch[queue][list] == member[PREFETCH_DEPTH-2].first_cell);
          end else if (alloc != '0) begin
            assert (i_fetch[queue][list] == member[alloc-1'b1].first_cell);
          end

          // Tail and link chain behind the last slot
          if (length != '0) begin
            assert (i_tail[queue][list] == member[length-1'b1].first_cell);
          end
          for (int place = 0; place + 1 < LIST_CELLS; place++) begin
            if (place + 1 >= 32'(alloc) && place + 1 < 32'(length)) begin
              assert (entry_t'(i_link[member[place].first_cell]) == member[place+1]);
            end
          end
        end
      end
    end
  end
`endif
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

  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_order
    a_head_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_any[queue] |-> i_head_entry[queue] == oldest[queue]);
  end
`endif

endmodule
