// Configuration bus driver and commit sequencing

module mns_cfg_sequencer
  import mns_pkg::*;
  import mns_cfg_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_record_valid,
    input  record_header_t                  i_record_header,
    input  logic           [CFG_DATA_W-1:0] i_record_data,
    output logic                            o_record_take,
    output logic                            o_free,
    input  logic                            i_inject_armed,
    input  logic           [           7:0] i_inject_res,
    input  logic           [   STAGE_W-1:0] i_inject_stage,
    input  logic                            i_inject_single,
    input  logic                            i_inject_double,
    output logic                            o_inject_used,
    output cfg_wr_t                         o_cfg,
    output logic                            o_maint_valid,
    output maint_t                          o_maint,
    input  logic                            i_maint_ready,
    output logic           [ N_MODULES-1:0] o_active_bank,
    output logic           [ N_MODULES-1:0] o_drop_mode,
    output logic           [ N_MODULES-1:0] o_commit_pending,
    output logic           [ N_MODULES-1:0] o_commit_done,
    output logic                            o_sync,
    output logic           [          31:0] o_sync_count,
    output logic                            o_busy
);

  // Record decode
  logic                    is_write;
  logic                    is_stateful;
  logic                    is_commit;
  logic                    is_drop_on;
  logic                    is_drop_off;
  logic                    is_sync;
  logic                    old_bank_hold;
  logic                    inject_match;
  logic                    writes_settled;
  logic                    can_take;
  logic                    take;

  // Sequencing state
  logic    [N_MODULES-1:0] active_bank_r;
  logic    [N_MODULES-1:0] drop_mode_r;
  logic    [N_MODULES-1:0] commit_pending_r;
  logic    [N_MODULES-1:0] commit_done;
  logic    [  DRAIN_W-1:0] commit_timer_r   [N_MODULES];
  logic    [  DRAIN_W-1:0] drain_timer_r;
  logic    [  DRAIN_W-1:0] maint_settle_r;
  logic    [ SETTLE_W-1:0] write_settle_r;
  logic    [         31:0] sync_count_r;
  logic                    sync_r;

  // Outputs
  cfg_wr_t                 cfg_r;
  logic                    maint_valid_r;
  maint_t                  maint_r;
  logic                    maint_accept;

  // Reserved fields and length were checked by the decoder
  logic                    unused_header;
  assign unused_header = ^{i_record_header.zero_high, i_record_header.zero_mid,
                           i_record_header.zero_low, i_record_header.length};

  assign is_write = i_record_header.opcode == 4'(OP_WRITE);
  assign is_stateful = is_write && !i_record_header.egress &&
      i_record_header.res == 8'(RES_STATEFUL);
  assign is_commit = i_record_header.opcode == 4'(OP_COMMIT);
  assign is_drop_on = i_record_header.opcode == 4'(OP_DROP_ON);
  assign is_drop_off = i_record_header.opcode == 4'(OP_DROP_OFF);
  assign is_sync = i_record_header.opcode == 4'(OP_SYNC);

  // A write to the bank that a pending commit left is held until commit done
  assign old_bank_hold = commit_pending_r[module_index_t'(i_record_header.module_id)] &&
      i_record_header.bank != active_bank_r[module_index_t'(i_record_header.module_id)];

  assign writes_settled = write_settle_r == '0 && !maint_valid_r && maint_settle_r == '0;
  assign maint_accept = maint_valid_r && i_maint_ready;

  // Decide whether the record can go this cycle
  always_comb begin
    can_take = 1'b0;
    if (drain_timer_r == '0) begin
      if (is_stateful) begin
        can_take = !old_bank_hold && !maint_valid_r;
      end else if (is_write) begin
        can_take = !old_bank_hold;
      end else if (is_commit) begin
        can_take = writes_settled && !commit_pending_r[module_index_t'(i_record_header.module_id)];
      end else if (is_drop_on || is_drop_off) begin
        can_take = 1'b1;
      end else if (is_sync) begin
        can_take = writes_settled && commit_pending_r == '0;
      end
    end
  end

  // Whether the record could go but for a pending commit of its module
  always_comb begin
    o_free = 1'b0;
    if (drain_timer_r == '0) begin
      if (is_stateful) begin
        o_free = !maint_valid_r;
      end else if (is_commit || is_sync) begin
        o_free = writes_settled;
      end else begin
        o_free = 1'b1;
      end
    end
  end

  assign take = i_record_valid && can_take;
  assign inject_match = i_inject_armed && is_write && i_record_header.res == i_inject_res &&
      i_record_header.stage == i_inject_stage;
  assign o_record_take = take;
  assign o_inject_used = take && inject_match;

  // Drive the configuration bus, only valid is reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r.valid <= 1'b0;
    end else begin
      cfg_r.valid <= take && is_write && !is_stateful;
    end

    if (take && is_write && !is_stateful) begin
      cfg_r.egress        <= i_record_header.egress;
      cfg_r.res           <= cfg_res_t'(i_record_header.res);
      cfg_r.stage         <= i_record_header.stage;
      cfg_r.module_id     <= i_record_header.module_id;
      cfg_r.bank          <= i_record_header.bank;
      cfg_r.index         <= i_record_header.index;
      cfg_r.inject_single <= inject_match && i_inject_single && !i_inject_double;
      cfg_r.inject_double <= inject_match && i_inject_double;
      cfg_r.data          <= i_record_data;
    end
  end

  // Drive the maintenance slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_valid_r <= 1'b0;
    end else if (take && is_stateful) begin
      maint_valid_r <= 1'b1;
    end else if (maint_accept) begin
      maint_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && is_stateful) begin
      maint_r.op            <= MAINT_WRITE;
      maint_r.stage         <= i_record_header.stage;
      maint_r.alu           <= i_record_header.index[STATEFUL_ADDR_W];
      maint_r.addr          <= i_record_header.index[STATEFUL_ADDR_W-1:0];
      maint_r.data          <= i_record_data[31:0];
      maint_r.inject_single <= inject_match && i_inject_single && !i_inject_double;
      maint_r.inject_double <= inject_match && i_inject_double;
    end
  end

  // Count down the settle and drain timers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_settle_r <= '0;
      maint_settle_r <= '0;
      drain_timer_r  <= '0;
    end else begin
      if (take && is_write && !is_stateful) begin
        write_settle_r <= SETTLE_W'(CFG_WRITE_SETTLE);
      end else if (write_settle_r != '0) begin
        write_settle_r <= write_settle_r - 1'b1;
      end

      if (maint_accept) begin
        maint_settle_r <= DRAIN_W'(PIPE_DRAIN);
      end else if (maint_settle_r != '0) begin
        maint_settle_r <= maint_settle_r - 1'b1;
      end

      if (take && is_drop_on) begin
        drain_timer_r <= DRAIN_W'(PIPE_DRAIN);
      end else if (drain_timer_r != '0) begin
        drain_timer_r <= drain_timer_r - 1'b1;
      end
    end
  end

  // Flip banks and time each commit
  for (genvar module_index = 0; module_index < N_MODULES; module_index++) begin : g_module
    logic selected;

    assign selected = take && i_record_header.module_id == module_id_t'(module_index);
    assign commit_done[module_index] = commit_pending_r[module_index] &&
        commit_timer_r[module_index] == '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_bank_r[module_index]    <= 1'b0;
        drop_mode_r[module_index]      <= 1'b0;
        commit_pending_r[module_index] <= 1'b0;
        commit_timer_r[module_index]   <= '0;
      end else begin
        if (selected && is_commit) begin
          active_bank_r[module_index]    <= !active_bank_r[module_index];
          commit_pending_r[module_index] <= 1'b1;
          commit_timer_r[module_index]   <= DRAIN_W'(PIPE_DRAIN - 1);
        end else if (commit_done[module_index]) begin
          commit_pending_r[module_index] <= 1'b0;
        end else if (commit_pending_r[module_index]) begin
          commit_timer_r[module_index] <= commit_timer_r[module_index] - 1'b1;
        end

        if (selected && is_drop_on) begin
          drop_mode_r[module_index] <= 1'b1;
        end else if (selected && is_drop_off) begin
          drop_mode_r[module_index] <= 1'b0;
        end
      end
    end
  end

  // Count syncs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r       <= 1'b0;
      sync_count_r <= '0;
    end else begin
      sync_r <= take && is_sync;
      if (take && is_sync) begin
        sync_count_r <= sync_count_r + 1'b1;
      end
    end
  end

  assign o_cfg            = cfg_r;
  assign o_maint_valid    = maint_valid_r;
  assign o_maint          = maint_r;
  assign o_active_bank    = active_bank_r;
  assign o_drop_mode      = drop_mode_r;
  assign o_commit_pending = commit_pending_r;
  assign o_commit_done    = commit_done;
  assign o_sync           = sync_r;
  assign o_sync_count     = sync_count_r;
  assign o_busy           = !writes_settled || drain_timer_r != '0 || commit_pending_r != '0;

`ifndef SYNTHESIS
  a_maint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid && !i_maint_ready |=> o_maint_valid && $stable(
      o_maint
  ));
  a_take_needs_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_record_take |-> i_record_valid);
  a_no_stateful_on_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cfg.valid |-> o_cfg.res != RES_STATEFUL);
  // Skip two cycles after reset
  a_commit_waits_for_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && o_active_bank != $past(
      o_active_bank
  ) |-> !$past(
      o_cfg.valid, 1
  ) && !$past(
      o_cfg.valid, 2
  ));
  a_drain_blocks_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_timer_r != '0 |-> !o_record_take);
  a_one_inject :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inject_used |-> i_inject_armed);
`endif

endmodule
