// Stateful forwarding checker binding

bind mns_stage_stateful mns_stage_stateful_check u_stateful_check (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_read_en            (i_read_en),
    .i_use                (i_use),
    .i_scrub              (i_scrub),
    .i_maint_write        (i_maint_write),
    .i_op                 (i_op),
    .i_operand            (i_operand),
    .i_predicate          (i_predicate),
    .i_maint_data         (i_maint_data),
    .i_maint_inject_single(i_maint_inject_single),
    .i_maint_inject_double(i_maint_inject_double),
    .i_commit             (i_commit),
    .i_old                (o_old),
    .i_new                (o_new),
    .i_double             (o_double),
    .i_addr               (o_addr),
    .i_init_done          (o_init_done)
`ifdef FORMAL,
    .i_write_valid        (write_valid_r),
    .i_write_addr         (write_addr_r),
    .i_write_value        (write_value_r),
    .i_ram                (u_ram.u_ram.g_array.mem_r),
    .i_init_busy          (u_ram.init_busy_r),
    .i_sweep_row          (u_ram.sweep_row_r),
    .i_scrub_pending      (u_ram.scrub_pending_r),
    .i_scrub_read         (u_ram.scrub_read_r),
    .i_writeback_pending  (u_ram.writeback_pending_r)
`endif
);
