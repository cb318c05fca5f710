// Bank count miter, original against mutant

module mns_cfg_banks_miter
  import mns_pkg::*;
  import mns_stage_pkg::*;
  import mns_cfg_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_record_valid,
    input record_header_t                         i_record_header,
    input logic           [       CFG_DATA_W-1:0] i_record_data,
    input logic                                   i_sequencer_take,
    input logic                                   i_sequencer_free,
    input logic           [        N_MODULES-1:0] i_active_bank,
    input logic           [        N_MODULES-1:0] i_sequencer_commit_done,
    input logic                                   i_inject_armed,
    input logic           [                  7:0] i_inject_res,
    input logic           [          STAGE_W-1:0] i_inject_stage,
    input logic                                   i_inject_egress,
    input logic                                   i_inject_single,
    input logic                                   i_inject_double,
    input logic                                   i_egress_maint_ready,
    input bank_ev_t                               i_bank_enter,
    input bank_ev_t                               i_bank_leave_ingress,
    input bank_ev_t                               i_bank_leave_egress,
    input logic           [BANK_HOLD_LIMIT_W-1:0] i_hold_limit,
    input logic                                   i_decoder_error,
    input logic           [                 31:0] i_decoder_error_count,
    input logic           [    RECORD_WORD_W-1:0] i_decoder_error_header,
    input mgmt_error_t                            i_decoder_error_cause
);

  typedef struct packed {
    logic                     record_take;
    logic                     sequencer_valid;
    logic                     inject_used;
    logic                     egress_maint_valid;
    maint_t                   egress_maint;
    logic [N_MODULES-1:0]     commit_pending;
    logic [N_MODULES-1:0]     commit_done;
    logic                     error;
    logic [31:0]              error_count;
    logic [RECORD_WORD_W-1:0] error_header;
    mgmt_error_t              error_cause;
    logic                     busy;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  mns_cfg_banks u_original (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_record_valid         (i_record_valid),
      .i_record_header        (i_record_header),
      .i_record_data          (i_record_data),
      .o_record_take          (original.record_take),
      .o_sequencer_valid      (original.sequencer_valid),
      .i_sequencer_take       (i_sequencer_take),
      .i_sequencer_free       (i_sequencer_free),
      .i_active_bank          (i_active_bank),
      .i_sequencer_commit_done(i_sequencer_commit_done),
      .i_inject_armed         (i_inject_armed),
      .i_inject_res           (i_inject_res),
      .i_inject_stage         (i_inject_stage),
      .i_inject_egress        (i_inject_egress),
      .i_inject_single        (i_inject_single),
      .i_inject_double        (i_inject_double),
      .o_inject_used          (original.inject_used),
      .o_egress_maint_valid   (original.egress_maint_valid),
      .o_egress_maint         (original.egress_maint),
      .i_egress_maint_ready   (i_egress_maint_ready),
      .i_bank_enter           (i_bank_enter),
      .i_bank_leave_ingress   (i_bank_leave_ingress),
      .i_bank_leave_egress    (i_bank_leave_egress),
      .i_hold_limit           (i_hold_limit),
      .o_commit_pending       (original.commit_pending),
      .o_commit_done          (original.commit_done),
      .i_decoder_error        (i_decoder_error),
      .i_decoder_error_count  (i_decoder_error_count),
      .i_decoder_error_header (i_decoder_error_header),
      .i_decoder_error_cause  (i_decoder_error_cause),
      .o_error                (original.error),
      .o_error_count          (original.error_count),
      .o_error_header         (original.error_header),
      .o_error_cause          (original.error_cause),
      .o_busy                 (original.busy)
  );

  mns_cfg_banks_mutant u_mutant (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_record_valid         (i_record_valid),
      .i_record_header        (i_record_header),
      .i_record_data          (i_record_data),
      .o_record_take          (mutant.record_take),
      .o_sequencer_valid      (mutant.sequencer_valid),
      .i_sequencer_take       (i_sequencer_take),
      .i_sequencer_free       (i_sequencer_free),
      .i_active_bank          (i_active_bank),
      .i_sequencer_commit_done(i_sequencer_commit_done),
      .i_inject_armed         (i_inject_armed),
      .i_inject_res           (i_inject_res),
      .i_inject_stage         (i_inject_stage),
      .i_inject_egress        (i_inject_egress),
      .i_inject_single        (i_inject_single),
      .i_inject_double        (i_inject_double),
      .o_inject_used          (mutant.inject_used),
      .o_egress_maint_valid   (mutant.egress_maint_valid),
      .o_egress_maint         (mutant.egress_maint),
      .i_egress_maint_ready   (i_egress_maint_ready),
      .i_bank_enter           (i_bank_enter),
      .i_bank_leave_ingress   (i_bank_leave_ingress),
      .i_bank_leave_egress    (i_bank_leave_egress),
      .i_hold_limit           (i_hold_limit),
      .o_commit_pending       (mutant.commit_pending),
      .o_commit_done          (mutant.commit_done),
      .i_decoder_error        (i_decoder_error),
      .i_decoder_error_count  (i_decoder_error_count),
      .i_decoder_error_header (i_decoder_error_header),
      .i_decoder_error_cause  (i_decoder_error_cause),
      .o_error                (mutant.error),
      .o_error_count          (mutant.error_count),
      .o_error_header         (mutant.error_header),
      .o_error_cause          (mutant.error_cause),
      .o_busy                 (mutant.busy)
  );

  logic     started_r = 1'b0;
  outputs_t original_shown;
  outputs_t mutant_shown;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start both copies with a reset, from any power-up contents
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Offer only known modules, as the decoder refuses the others. A module
  // index past the last row reads an undefined flag, which the proof would
  // choose apart in the two copies.
  always_comb begin
    if (i_record_valid) begin
      assume (i_record_header.module_id <= module_id_t'(OPERATOR_MODULE));
    end
  end

  // Mask the maintenance word while it is not valid, because it has no reset
  always_comb begin
    original_shown = original;
    mutant_shown   = mutant;
    if (!original.egress_maint_valid) begin
      original_shown.egress_maint = '0;
    end
    if (!mutant.egress_maint_valid) begin
      mutant_shown.egress_maint = '0;
    end
  end

  // Compare every output in every cycle after the first
  always_comb begin
    if (started_r) begin
      assert (original_shown == mutant_shown);

`ifndef MNS_FORMAL_PROPERTIES_ONLY
      // Induction strengthening. Every register with a reset but the timer
      // flag matches, the flag wherever a commit is pending, and the two
      // registers without a reset wherever they are shown.
      assert (u_original.held_cycles_r == u_mutant.held_cycles_r);
      assert (u_original.count_r == u_mutant.count_r);
      assert (u_original.counts_zero_r == u_mutant.counts_zero_r);
      assert (u_original.pending_r == u_mutant.pending_r);
      assert (((u_original.timer_done_r ^ u_mutant.timer_done_r) & u_original.pending_r) == '0);
      assert (u_original.maint_valid_r == u_mutant.maint_valid_r);
      assert (!u_original.maint_valid_r || u_original.maint_r == u_mutant.maint_r);
      assert (u_original.maint_settle_r == u_mutant.maint_settle_r);
      assert (u_original.refused_r == u_mutant.refused_r);
      assert (u_original.refused_count_r == u_mutant.refused_count_r);
      assert (u_original.show_refusal_r == u_mutant.show_refusal_r);
      assert (!(u_original.refused_r || u_original.show_refusal_r) ||
              u_original.refused_header_r == u_mutant.refused_header_r);
`endif
    end
  end

endmodule
