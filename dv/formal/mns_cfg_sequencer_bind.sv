// Configuration sequencing checker binding

bind mns_cfg_sequencer mns_cfg_sequencer_check u_sequencer_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_record_valid  (i_record_valid),
    .i_record_header (i_record_header),
    .i_record_data   (i_record_data),
    .i_record_take   (o_record_take),
    .i_inject_armed  (i_inject_armed),
    .i_inject_res    (i_inject_res),
    .i_inject_stage  (i_inject_stage),
    .i_inject_single (i_inject_single),
    .i_inject_double (i_inject_double),
    .i_inject_used   (o_inject_used),
    .i_cfg           (o_cfg),
    .i_maint_valid   (o_maint_valid),
    .i_maint         (o_maint),
    .i_maint_ready   (i_maint_ready),
    .i_active_bank   (o_active_bank),
    .i_drop_mode     (o_drop_mode),
    .i_commit_pending(o_commit_pending),
    .i_commit_done   (o_commit_done),
    .i_sync          (o_sync),
    .i_sync_count    (o_sync_count)
`ifdef FORMAL,
    .i_drain_timer   (drain_timer_r),
    .i_maint_settle  (maint_settle_r),
    .i_write_settle  (write_settle_r),
    .i_commit_timer  (commit_timer_r)
`endif
);
