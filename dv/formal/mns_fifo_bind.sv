// FIFO checker binding

bind mns_fifo mns_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_push     (i_push),
    .i_push_data(i_push_data),
    .i_full     (o_full),
    .i_pop      (i_pop),
    .i_pop_data (o_pop_data),
    .i_empty    (o_empty),
    .i_count    (o_count),
    .i_data     (data_r),
    .i_rd_ptr   (rd_ptr_r),
    .i_wr_ptr   (wr_ptr_r)
);
