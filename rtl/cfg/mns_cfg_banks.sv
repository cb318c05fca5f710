// Bank counts, held records and egress stateful writes

module mns_cfg_banks
  import mns_pkg::*;
  import mns_stage_pkg::*;
  import mns_cfg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decoder to sequencer
    input  logic                            i_record_valid,
    input  record_header_t                  i_record_header,
    input  logic           [CFG_DATA_W-1:0] i_record_data,
    output logic                            o_record_take,
    output logic                            o_sequencer_valid,
    input  logic                            i_sequencer_take,
    input  logic                            i_sequencer_free,
    input  logic           [ N_MODULES-1:0] i_active_bank,
    input  logic           [ N_MODULES-1:0] i_sequencer_commit_done,

    // Error injection of egress stateful writes
    input  logic               i_inject_armed,
    input  logic [        7:0] i_inject_res,
    input  logic [STAGE_W-1:0] i_inject_stage,
    input  logic               i_inject_egress,
    input  logic               i_inject_single,
    input  logic               i_inject_double,
    output logic               o_inject_used,

    // Egress stateful writes
    output logic   o_egress_maint_valid,
    output maint_t o_egress_maint,
    input  logic   i_egress_maint_ready,

    // Packets counted per module and bank
    input bank_ev_t                         i_bank_enter,
    input bank_ev_t                         i_bank_leave_ingress,
    input bank_ev_t                         i_bank_leave_egress,
    input logic     [BANK_HOLD_LIMIT_W-1:0] i_hold_limit,

    // Commit state
    output logic [N_MODULES-1:0] o_commit_pending,
    output logic [N_MODULES-1:0] o_commit_done,

    // Error log, the decoder's merged with the refusals
    input  logic                            i_decoder_error,
    input  logic        [             31:0] i_decoder_error_count,
    input  logic        [RECORD_WORD_W-1:0] i_decoder_error_header,
    input  mgmt_error_t                     i_decoder_error_cause,
    output logic                            o_error,
    output logic        [             31:0] o_error_count,
    output logic        [RECORD_WORD_W-1:0] o_error_header,
    output mgmt_error_t                     o_error_cause,
    output logic                            o_busy
);

  typedef logic [PACKET_COUNT_W-1:0] packet_count_t;

  // Record decode
  module_index_t                              record_module;
  logic                                       is_write;
  logic                                       is_commit;
  logic                                       is_drop_off;
  logic                                       is_sync;
  logic                                       is_egress_stateful;
  logic                                       hold;
  logic                                       blocked;
  logic                                       free;
  logic                                       egress_take;
  logic                                       refuse;
  logic                                       inject_match;
  logic          [BANK_HOLD_LIMIT_W-1:0]      held_cycles_r;

  // Counts and commits
  packet_count_t [        N_MODULES-1:0][1:0] count_r;
  logic          [        N_MODULES-1:0]      counts_zero_r;
  logic          [        N_MODULES-1:0]      pending_r;
  logic          [        N_MODULES-1:0]      timer_done_r;
  logic          [        N_MODULES-1:0]      done;
  logic                                       commit_take;

  // Egress maintenance port
  logic                                       maint_valid_r;
  maint_t                                     maint_r;
  logic                                       maint_accept;
  logic          [          DRAIN_W-1:0]      maint_settle_r;
  logic                                       egress_settled;

  // Refusal log
  logic                                       refused_r;
  logic          [                 31:0]      refused_count_r;
  logic          [    RECORD_WORD_W-1:0]      refused_header_r;
  logic                                       show_refusal_r;
  logic                                       show_refusal;

  // Data words beyond the stateful word are not used here
  logic                                       unused_data;
  assign unused_data = ^i_record_data[CFG_DATA_W-1:32];

  assign record_module = module_index_t'(i_record_header.module_id);
  assign is_write = i_record_header.opcode == 4'(OP_WRITE);
  assign is_commit = i_record_header.opcode == 4'(OP_COMMIT);
  assign is_drop_off = i_record_header.opcode == 4'(OP_DROP_OFF);
  assign is_sync = i_record_header.opcode == 4'(OP_SYNC);
  assign is_egress_stateful = is_write && i_record_header.egress &&
      i_record_header.res == 8'(RES_STATEFUL);

  // Hold a record on a pending commit or on packets still counted
  always_comb begin
    hold = 1'b0;
    if (is_write) begin
      hold = pending_r[record_module] && i_record_header.bank != i_active_bank[record_module];
    end else if (is_commit) begin
      hold = pending_r[record_module];
    end else if (is_drop_off) begin
      hold = !counts_zero_r[record_module];
    end else if (is_sync) begin
      hold = pending_r != '0;
    end
  end

  // Other waits, which do not count towards the hold limit
  assign egress_settled = !maint_valid_r && maint_settle_r == '0;
  assign blocked = (is_egress_stateful && maint_valid_r) ||
      ((is_commit || is_sync) && !egress_settled);
  assign free = i_sequencer_free && !blocked;

  assign o_sequencer_valid = i_record_valid && !hold && !blocked && !is_egress_stateful;
  assign egress_take = i_record_valid && is_egress_stateful && !hold && free;
  assign refuse = i_record_valid && hold && free && held_cycles_r >= i_hold_limit;
  assign o_record_take = i_sequencer_take || egress_take || refuse;

  // Count the cycles in which only the hold keeps the record back. The count
  // stays below the limit, because the record is refused when it reaches it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_record_valid || o_record_take) begin
      held_cycles_r <= '0;
    end else if (hold && free) begin
      held_cycles_r <= held_cycles_r + 1'b1;
    end
  end

  // Count packets per module and bank, rises and falls in one cycle all apply
  for (genvar module_index = 0; module_index < N_MODULES; module_index++) begin : g_module
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic enter;
      logic leave_ingress;
      logic leave_egress;

      assign enter = i_bank_enter.valid && i_bank_enter.bank == 1'(bank) &&
          i_bank_enter.module_id == module_id_t'(module_index);
      assign leave_ingress = i_bank_leave_ingress.valid &&
          i_bank_leave_ingress.bank == 1'(bank) &&
          i_bank_leave_ingress.module_id == module_id_t'(module_index);
      assign leave_egress = i_bank_leave_egress.valid && i_bank_leave_egress.bank == 1'(bank) &&
          i_bank_leave_egress.module_id == module_id_t'(module_index);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count_r[module_index][bank] <= '0;
        end else begin
          count_r[module_index][bank] <= count_r[module_index][bank] +
              packet_count_t'(enter) - packet_count_t'(leave_ingress) -
              packet_count_t'(leave_egress);
        end
      end

`ifndef SYNTHESIS
      a_count_no_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          32'(count_r[module_index][bank]) + 32'(enter) >=
          32'(leave_ingress) + 32'(leave_egress));
      a_count_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(count_r[module_index][bank] == '1 && enter && !leave_ingress && !leave_egress));
`endif
    end

    // Commit done once the drain has passed and the old bank is empty
    assign done[module_index] = pending_r[module_index] &&
        (i_sequencer_commit_done[module_index] || timer_done_r[module_index]) &&
        count_r[module_index][!i_active_bank[module_index]] == '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counts_zero_r[module_index] <= 1'b1;
        pending_r[module_index]     <= 1'b0;
        timer_done_r[module_index]  <= 1'b0;
      end else begin
        counts_zero_r[module_index] <= count_r[module_index] == '0;
        if (commit_take && record_module == module_index_t'(module_index)) begin
          pending_r[module_index]    <= 1'b1;
          timer_done_r[module_index] <= 1'b0;
        end else if (done[module_index]) begin
          pending_r[module_index]    <= 1'b0;
          timer_done_r[module_index] <= 1'b0;
        end else if (i_sequencer_commit_done[module_index]) begin
          timer_done_r[module_index] <= 1'b1;
        end
      end
    end
  end

  assign commit_take = i_sequencer_take && is_commit;

  // Drive the egress maintenance slot
  assign inject_match = i_inject_armed && i_inject_egress && i_record_header.res == i_inject_res &&
      i_record_header.stage == i_inject_stage;
  assign maint_accept = maint_valid_r && i_egress_maint_ready;
  assign o_inject_used = egress_take && inject_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_valid_r  <= 1'b0;
      maint_settle_r <= '0;
    end else begin
      if (egress_take) begin
        maint_valid_r <= 1'b1;
      end else if (maint_accept) begin
        maint_valid_r <= 1'b0;
      end

      if (maint_accept) begin
        maint_settle_r <= DRAIN_W'(PIPE_DRAIN);
      end else if (maint_settle_r != '0) begin
        maint_settle_r <= maint_settle_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (egress_take) begin
      maint_r.op            <= MAINT_WRITE;
      maint_r.stage         <= i_record_header.stage;
      maint_r.alu           <= i_record_header.index[EGRESS_STATEFUL_ADDR_W];
      maint_r.addr          <= STATEFUL_ADDR_W'(i_record_header.index[EGRESS_STATEFUL_ADDR_W-1:0]);
      maint_r.data          <= i_record_data[31:0];
      maint_r.inject_single <= inject_match && i_inject_single && !i_inject_double;
      maint_r.inject_double <= inject_match && i_inject_double;
    end
  end

  // Log refusals. When the decoder logs an error in the same cycle, its
  // record came later, so its word is the one shown.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r        <= 1'b0;
      refused_count_r  <= '0;
      refused_header_r <= '0;
      show_refusal_r   <= 1'b0;
    end else begin
      refused_r      <= refuse;
      show_refusal_r <= show_refusal;
      if (refuse) begin
        refused_count_r  <= refused_count_r + 32'(1);
        refused_header_r <= i_record_header;
      end
    end
  end

  assign show_refusal         = !i_decoder_error && (refused_r || show_refusal_r);

  assign o_error              = i_decoder_error || refused_r;
  assign o_error_count        = i_decoder_error_count + refused_count_r;
  assign o_error_header       = show_refusal ? refused_header_r : i_decoder_error_header;
  assign o_error_cause        = show_refusal ? MGMT_BANK_BUSY : i_decoder_error_cause;
  assign o_egress_maint_valid = maint_valid_r;
  assign o_egress_maint       = maint_r;
  assign o_commit_pending     = pending_r;
  assign o_commit_done        = done;
  assign o_busy               = pending_r != '0 || !egress_settled;

`ifndef SYNTHESIS
  a_egress_maint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_egress_maint_valid && !i_egress_maint_ready |=> o_egress_maint_valid && $stable(
      o_egress_maint
  ));
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_sequencer_take, egress_take, refuse}
  ));
  a_sequencer_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sequencer_take |-> o_sequencer_valid);
  a_held_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid && hold && free && !refuse |-> held_cycles_r != '1);
  a_refuse_only_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refuse |-> hold && !i_sequencer_take);
  a_done_needs_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_commit_done & ~o_commit_pending) == '0);
`endif

endmodule
