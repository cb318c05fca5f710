// Cover point bindings

bind mns_core mns_core_cover #(
    .N_OUTPUTS    (N_OUTPUTS),
    .N_ECC_SOURCES(N_ECC_SOURCES)
) u_core_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_ingress_drop(ingress_drop_event),
    .i_pipe_drop   (pipe_drop_event),
    .i_active_bank (active_bank),
    .i_drop_mode   (drop_mode),
    .i_side        (stage_side),
    .i_stateful_use({
      g_stage[7].u_stage.stateful_use,
      g_stage[6].u_stage.stateful_use,
      g_stage[5].u_stage.stateful_use,
      g_stage[4].u_stage.stateful_use,
      g_stage[3].u_stage.stateful_use,
      g_stage[2].u_stage.stateful_use,
      g_stage[1].u_stage.stateful_use,
      g_stage[0].u_stage.stateful_use
    }),
    .i_ecc         (ecc_event),
    .i_admit_valid (admit_valid),
    .i_admit_result(admit_result),
    .i_tx_tvalid   (o_tx_tvalid),
    .i_tx_tready   (i_tx_tready),
    .i_credit_valid(i_credit_valid),
    .i_credit_ready(o_credit_ready),
    .i_maint_valid (maint_valid),
    .i_maint_ready (maint_ready),
    .i_maint       (maint),
    .i_scrub_rsp   (scrub_rsp_r),
    .i_axil_arvalid(i_axil_arvalid),
    .i_axil_arready(o_axil_arready),
    .i_axil_awvalid(i_axil_awvalid),
    .i_axil_awready(o_axil_awready),
    .i_mgmt_tvalid (i_mgmt_tvalid),
    .i_mgmt_tready (o_mgmt_tready)
);

bind mns_stage_stateful mns_stateful_cover u_stateful_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_use        (i_use),
    .i_commit     (i_commit),
    .i_op         (i_op),
    .i_predicate  (i_predicate),
    .i_carry      (sum[32]),
    .i_late_hit   (late_hit),
    .i_early_hit  (early_hit_r),
    .i_maint_write(i_maint_write),
    .i_scrub      (i_scrub),
    .i_single     (o_single)
);

bind mns_stage mns_match_cover u_match_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_live       (control_r[3].live),
    .i_exact_hit  (exact_hit),
    .i_stash_hit  (stash_hit),
    .i_ternary_hit(ternary_hit)
);

bind mns_cfg_sequencer mns_record_cover u_record_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_take  (i_record_valid && o_record_take),
    .i_header(i_record_header)
);

bind mns_cfg_decoder mns_record_error_cover u_record_error_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_error(o_error),
    .i_cause(o_error_cause)
);

bind mns_egress mns_launch_cover #(
    .N_OUTPUTS   (N_OUTPUTS),
    .OUTPUT_SLOTS(OUTPUT_SLOTS)
) u_launch_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_deq_valid     (deq_valid),
    .i_slot_free     (i_slot_free),
    .i_maint_slot    (maint_slot_r),
    .i_launch_waiting(cand_valid_r)
);

bind mns_egress_dwrr mns_dwrr_cover u_dwrr_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_deq_valid      (o_deq_valid),
    .i_deq_queue      (o_deq_queue),
    .i_land_valid     (i_land_valid),
    .i_land_queue     (i_land_queue),
    .i_land_correction(i_land_correction)
);

bind mns_landing mns_landing_cover #(
    .N_OUTPUTS(N_OUTPUTS),
    .OUTPUT_W (OUTPUT_W),
    .RING_W   (RING_W)
) u_landing_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_fetch_valid (fetch_valid),
    .i_fetch_output(fetch_output),
    .i_ring        (ring_r)
);

bind mns_landing_stream mns_landing_stream_cover u_stream_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_cell_pop(o_cell_pop),
    .i_discard (packet_r.discard)
);

bind mns_cfg_banks mns_bank_cover u_bank_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_refuse(refuse)
);
