// Free list checker binding

bind mns_buffer_free_list mns_buffer_free_list_check #(
    .PREFETCH(PREFETCH)
) u_free_list_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_sweep_valid   (i_sweep_valid),
    .i_sweep_row     (i_sweep_row),
    .i_sweep_done    (i_sweep_done),
    .i_take          (i_take),
    .i_head          (o_head),
    .i_put           (i_put),
    .i_put_row       (i_put_row),
    .i_count         (o_count),
    .i_ready         (o_ready)
`ifdef FORMAL
    ,
    .i_ring          (u_ring.g_array.mem_r),
    .i_ring_head     (ram_head_r),
    .i_ring_tail     (ram_tail_r),
    .i_ring_count    (ram_count_r),
    .i_inflight      (inflight_r),
    .i_inflight_row  (u_ring.g_array.rd_data_r),
    .i_prefetch      (prefetch_r),
    .i_prefetch_count(prefetch_count_r)
`endif
);
