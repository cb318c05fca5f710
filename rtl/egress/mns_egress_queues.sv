// Egress queues of one output

module mns_egress_queues
  import mns_pkg::*;
  import mns_egress_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_enq_valid,
    input  module_id_t                i_enq_queue,
    input  entry_t                    i_enq_entry,
    input  logic                      i_deq_valid,
    input  module_id_t                i_deq_queue,
    output logic       [N_QUEUES-1:0] o_head_valid,
    output entry_t     [N_QUEUES-1:0] o_head_entry,
    output entry_t                    o_deq_entry
);

  localparam int LIST_W = $clog2(N_LISTS);
  localparam int LINK_W = $bits(entry_t);
  localparam logic [ALLOC_W-1:0] ALLOC_FULL = ALLOC_W'(PREFETCH_DEPTH);

  typedef logic [LIST_W-1:0] list_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // Per list state
  entry_t                    slot_entry_r  [N_QUEUES] [N_LISTS] [PREFETCH_DEPTH];
  logic                      slot_valid_r  [N_QUEUES] [N_LISTS] [PREFETCH_DEPTH];
  slot_t                     head_r        [N_QUEUES] [N_LISTS];
  logic        [ALLOC_W-1:0] alloc_r       [N_QUEUES] [N_LISTS];
  cell_count_t               stored_r      [N_QUEUES] [N_LISTS];
  cell_t                     tail_r        [N_QUEUES] [N_LISTS];
  cell_t                     fetch_r       [N_QUEUES] [N_LISTS];

  // Per queue list selects
  list_t                     enq_list_r    [N_QUEUES];
  list_t                     deq_list_r    [N_QUEUES];

  // Fetch pipeline
  logic                      fetch_pend_r;
  module_id_t                fetch_queue_r;
  list_t                     fetch_list_r;
  logic                      fetch_issue;
  slot_t                     fetch_slot;
  logic                      fill_valid_r;
  module_id_t                fill_queue_r;
  list_t                     fill_list_r;
  slot_t                     fill_slot_r;
  entry_t                    fill_entry;

  // Link RAM
  logic                      link_wr_en;
  cell_t                     link_wr_addr;
  cell_t                     link_rd_addr;
  logic        [ LINK_W-1:0] link_rd_data;

  list_t                     enq_list;
  list_t                     deq_list;
  logic                      enq_list_busy;

  if (PREFETCH_DEPTH != 2 ** SLOT_W) begin : g_bad_depth
    $error("PREFETCH_DEPTH must be a power of two");
  end

  // Pick the lists of this cycle
  assign enq_list = enq_list_r[module_index_t'(i_enq_queue)];
  assign deq_list = deq_list_r[module_index_t'(i_deq_queue)];
  assign enq_list_busy = alloc_r[module_index_t'(i_enq_queue)][enq_list] != '0 ||
      stored_r[module_index_t'(i_enq_queue)][enq_list] != '0;

  // Fetch the successor of a list dequeued last cycle
  assign fetch_issue = fetch_pend_r && stored_r[module_index_t'(fetch_queue_r)][fetch_list_r] != '0;
  assign fetch_slot = head_r[module_index_t'(fetch_queue_r)][fetch_list_r] +
      SLOT_W'(alloc_r[module_index_t'(fetch_queue_r)][fetch_list_r]);
  assign link_rd_addr = fetch_r[module_index_t'(fetch_queue_r)][fetch_list_r];
  assign fill_entry = entry_t'(link_rd_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pend_r <= 1'b0;
      fill_valid_r <= 1'b0;
    end else begin
      fetch_pend_r <= i_deq_valid;
      fill_valid_r <= fetch_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_queue_r <= i_deq_queue;
    fetch_list_r  <= deq_list;
    fill_queue_r  <= fetch_queue_r;
    fill_list_r   <= fetch_list_r;
    fill_slot_r   <= fetch_slot;
  end

  // Link the new entry behind the tail
  assign link_wr_en   = i_enq_valid && enq_list_busy;
  assign link_wr_addr = tail_r[module_index_t'(i_enq_queue)][enq_list];

  mns_ram_1r1w #(
      .DEPTH(N_CELLS),
      .WIDTH(LINK_W)
  ) u_link (
      .i_clk    (i_clk),
      .i_wr_en  (link_wr_en),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(i_enq_entry),
      .i_rd_en  (fetch_issue),
      .i_rd_addr(link_rd_addr),
      .o_rd_data(link_rd_data)
  );

  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_queue
    logic enq_queue_hit;
    logic deq_queue_hit;

    assign enq_queue_hit = i_enq_valid && i_enq_queue == MODULE_W'(queue);
    assign deq_queue_hit = i_deq_valid && i_deq_queue == MODULE_W'(queue);

    // Alternate lists on every enqueue and dequeue
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        enq_list_r[queue] <= '0;
        deq_list_r[queue] <= '0;
      end else begin
        if (enq_queue_hit) begin
          enq_list_r[queue] <= enq_list_r[queue] + 1'b1;
        end
        if (deq_queue_hit) begin
          deq_list_r[queue] <= deq_list_r[queue] + 1'b1;
        end
      end
    end

    // Head of the list that dequeues next
    assign o_head_valid[queue] =
        slot_valid_r[queue][deq_list_r[queue]][head_r[queue][deq_list_r[queue]]];
    assign o_head_entry[queue] =
        slot_entry_r[queue][deq_list_r[queue]][head_r[queue][deq_list_r[queue]]];

    for (genvar list = 0; list < N_LISTS; list++) begin : g_list
      logic  enq_here;
      logic  direct;
      logic  deq_here;
      logic  fetch_here;
      logic  fill_here;
      slot_t direct_slot;

      assign enq_here = enq_queue_hit && enq_list_r[queue] == LIST_W'(list);
      assign deq_here = deq_queue_hit && deq_list_r[queue] == LIST_W'(list);
      assign fetch_here = fetch_issue && fetch_queue_r == MODULE_W'(queue) &&
          fetch_list_r == LIST_W'(list);
      assign fill_here = fill_valid_r && fill_queue_r == MODULE_W'(queue) &&
          fill_list_r == LIST_W'(list);

      // An entry skips the RAM while the list has room in its prefetch slots
      assign direct = enq_here && stored_r[queue][list] == '0 && alloc_r[queue][list] != ALLOC_FULL;
      assign direct_slot = head_r[queue][list] + SLOT_W'(alloc_r[queue][list]);

      // Track slots, RAM part and tail
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          head_r[queue][list]   <= '0;
          alloc_r[queue][list]  <= '0;
          stored_r[queue][list] <= '0;
        end else begin
          if (deq_here) begin
            head_r[queue][list] <= head_r[queue][list] + 1'b1;
          end
          alloc_r[queue][list] <= alloc_r[queue][list] + ALLOC_W'(direct) +
              ALLOC_W'(fetch_here) - ALLOC_W'(deq_here);
          stored_r[queue][list] <= stored_r[queue][list] + CELL_COUNT_W'(enq_here && !direct) -
              CELL_COUNT_W'(fetch_here);
        end
      end

      always_ff @(posedge i_clk) begin
        if (enq_here) begin
          tail_r[queue][list] <= i_enq_entry.first_cell;
        end
        if (direct) begin
          fetch_r[queue][list] <= i_enq_entry.first_cell;
        end else if (fill_here) begin
          fetch_r[queue][list] <= fill_entry.first_cell;
        end
      end

      for (genvar slot = 0; slot < PREFETCH_DEPTH; slot++) begin : g_slot
        logic direct_hit;
        logic fill_hit;
        logic deq_hit;

        assign direct_hit = direct && direct_slot == SLOT_W'(slot);
        assign fill_hit = fill_here && fill_slot_r == SLOT_W'(slot);
        assign deq_hit = deq_here && head_r[queue][list] == SLOT_W'(slot);

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            slot_valid_r[queue][list][slot] <= 1'b0;
          end else if (direct_hit || fill_hit) begin
            slot_valid_r[queue][list][slot] <= 1'b1;
          end else if (deq_hit) begin
            slot_valid_r[queue][list][slot] <= 1'b0;
          end
        end

        always_ff @(posedge i_clk) begin
          if (direct_hit) begin
            slot_entry_r[queue][list][slot] <= i_enq_entry;
          end else if (fill_hit) begin
            slot_entry_r[queue][list][slot] <= fill_entry;
          end
        end
      end

`ifndef SYNTHESIS
      // Dequeue and fetch alternate, and the head is always prefetched
      a_deq_not_fetch :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(deq_here && fetch_here));
      a_direct_not_fill :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct && fill_here));
      a_head_ready :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          alloc_r[queue][list] != '0 |-> slot_valid_r[queue][list][head_r[queue][list]]);
      a_stored_behind_full :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          stored_r[queue][list] != '0 |-> alloc_r[queue][list] == ALLOC_FULL ||
          (fetch_pend_r && fetch_queue_r == MODULE_W'(queue) && fetch_list_r == LIST_W'(list)));
      a_alloc_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_r[queue][list] <= ALLOC_FULL);
`endif
    end

`ifndef SYNTHESIS
    // Entries alternate, so the list that dequeues next is never the shorter one
    a_lists_balanced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        alloc_r[queue][deq_list_r[queue]] == '0 |->
        alloc_r[queue][~deq_list_r[queue]] == '0 && stored_r[queue][~deq_list_r[queue]] == '0);
`endif
  end

  assign o_deq_entry = o_head_entry[module_index_t'(i_deq_queue)];

`ifndef SYNTHESIS
  a_enq_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid |-> i_enq_queue < QUEUE_LIMIT);
  a_deq_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> i_deq_queue < QUEUE_LIMIT);
  a_deq_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> o_head_valid[module_index_t'(i_deq_queue)]);
  a_fill_follows_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_issue |=> fill_valid_r);
`endif

endmodule
