// Egress queue checker binding

bind mns_egress_queues mns_egress_queues_check u_queues_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_enq_valid (i_enq_valid),
    .i_enq_queue (i_enq_queue),
    .i_enq_entry (i_enq_entry),
    .i_deq_valid (i_deq_valid),
    .i_deq_queue (i_deq_queue),
    .i_head_valid(o_head_valid),
    .i_head_entry(o_head_entry),
    .i_deq_entry (o_deq_entry)
`ifdef FORMAL,
    .i_enq_list  (enq_list_r),
    .i_deq_list  (deq_list_r),
    .i_list_head (head_r),
    .i_alloc     (alloc_r),
    .i_stored    (stored_r),
    .i_tail      (tail_r),
    .i_fetch     (fetch_r),
    .i_slot_valid(slot_valid_r),
    .i_slot_entry(slot_entry_r),
    .i_fetch_pend(fetch_pend_r),
    .i_fetch_queue(fetch_queue_r),
    .i_fetch_list(fetch_list_r),
    .i_fill_valid(fill_valid_r),
    .i_fill_queue(fill_queue_r),
    .i_fill_list (fill_list_r),
    .i_fill_slot (fill_slot_r),
    .i_link_read (link_rd_data),
    .i_link      (u_link.g_array.mem_r)
`endif
);
