// Egress launch checker binding

bind mns_egress mns_egress_launch_check #(
    .N_OUTPUTS(N_OUTPUTS)
) u_launch_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_enq_valid  (i_enq_valid),
    .i_enq        (i_enq),
    .i_read_valid (o_read_valid),
    .i_read_cell  (o_read_cell),
    .i_read_module(o_read_module),
    .i_read_ready (i_read_ready),
    .i_ahead      (o_ahead),
    .i_side       (o_side),
    .i_slot_free  (i_slot_free),
    .i_issue_valid(issue_valid),
    .i_load       (load),
    .i_select_output(select_output)
`ifdef FORMAL,
    .i_deq_valid  (deq_valid),
    .i_deq_queue  (deq_queue),
`ifdef MNS_FORMAL_FOUR_OUTPUTS
    .i_deq_entry  ('{g_output[0].deq_entry, g_output[1].deq_entry, g_output[2].deq_entry,
                     g_output[3].deq_entry}),
    .i_free       ('{g_output[0].free_r, g_output[1].free_r, g_output[2].free_r, g_output[3].free_r}),
    .i_ring       ('{g_output[0].ring_r, g_output[1].ring_r, g_output[2].ring_r, g_output[3].ring_r}),
    .i_fifo_data  ('{g_output[0].u_issue.data_r, g_output[1].u_issue.data_r,
                     g_output[2].u_issue.data_r, g_output[3].u_issue.data_r}),
    .i_fifo_read  ('{g_output[0].u_issue.rd_ptr_r, g_output[1].u_issue.rd_ptr_r,
                     g_output[2].u_issue.rd_ptr_r, g_output[3].u_issue.rd_ptr_r}),
    .i_fifo_write ('{g_output[0].u_issue.wr_ptr_r, g_output[1].u_issue.wr_ptr_r,
                     g_output[2].u_issue.wr_ptr_r, g_output[3].u_issue.wr_ptr_r}),
    .i_fifo_count ('{g_output[0].u_issue.count_r, g_output[1].u_issue.count_r,
                     g_output[2].u_issue.count_r, g_output[3].u_issue.count_r}),
    .i_fifo_full  ('{g_output[0].u_issue.full_r, g_output[1].u_issue.full_r,
                     g_output[2].u_issue.full_r, g_output[3].u_issue.full_r}),
    .i_fifo_empty ('{g_output[0].u_issue.empty_r, g_output[1].u_issue.empty_r,
                     g_output[2].u_issue.empty_r, g_output[3].u_issue.empty_r}),
`else
    .i_deq_entry  ('{g_output[0].deq_entry}),
    .i_free       ('{g_output[0].free_r}),
    .i_ring       ('{g_output[0].ring_r}),
    .i_fifo_data  ('{g_output[0].u_issue.data_r}),
    .i_fifo_read  ('{g_output[0].u_issue.rd_ptr_r}),
    .i_fifo_write ('{g_output[0].u_issue.wr_ptr_r}),
    .i_fifo_count ('{g_output[0].u_issue.count_r}),
    .i_fifo_full  ('{g_output[0].u_issue.full_r}),
    .i_fifo_empty ('{g_output[0].u_issue.empty_r}),
`endif
    .i_cand_valid (cand_valid_r),
    .i_cand       (cand_r),
    .i_cand_output(cand_output_r),
    .i_s1_valid   (s1_valid_r),
    .i_s1         (s1_issue_r),
    .i_s1_output  (s1_output_r),
    .i_launch_pointer(launch_pointer_r)
`endif
);
