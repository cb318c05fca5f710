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
);
