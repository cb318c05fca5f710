// Configuration sequencing checker

module mns_cfg_sequencer_check
  import mns_pkg::*;
  import mns_cfg_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_record_valid,
    input record_header_t                  i_record_header,
    input logic           [CFG_DATA_W-1:0] i_record_data,
    input logic                            i_record_take,
    input logic                            i_inject_armed,
    input logic           [           7:0] i_inject_res,
    input logic           [   STAGE_W-1:0] i_inject_stage,
    input logic                            i_inject_single,
    input logic                            i_inject_double,
    input logic                            i_inject_used,
    input cfg_wr_t                         i_cfg,
    input logic                            i_maint_valid,
    input maint_t                          i_maint,
    input logic                            i_maint_ready,
    input logic           [ N_MODULES-1:0] i_active_bank,
    input logic           [ N_MODULES-1:0] i_drop_mode,
    input logic           [ N_MODULES-1:0] i_commit_pending,
    input logic           [ N_MODULES-1:0] i_commit_done,
    input logic                            i_sync,
    input logic           [          31:0] i_sync_count
`ifdef FORMAL,
    // Sequencer timers, read by the proof only
    input logic           [   DRAIN_W-1:0] i_drain_timer,
    input logic           [   DRAIN_W-1:0] i_maint_settle,
    input logic           [  SETTLE_W-1:0] i_write_settle,
    input logic           [   DRAIN_W-1:0] i_commit_timer  [N_MODULES]
`endif
);

  // A bus write is in its RAM two cycles after it is seen on o_cfg
  localparam int RAM_DELAY = 2;
  localparam int DRAIN = PIPE_DRAIN;
  localparam int WAIT_BOUND = DRAIN + 1;
  localparam int AGE_MAX = DRAIN + 2;
  localparam int AGE_W = $clog2(AGE_MAX + 1);
  localparam int WAIT_W = $clog2(WAIT_BOUND + 2);

  typedef logic [AGE_W-1:0] age_t;

  // Record decode. Egress stateful writes leave on the egress port in front
  // of the sequencer and are never offered to it.
  logic                      is_write;
  logic                      is_stateful;
  logic                      is_commit;
  logic                      is_drop_on;
  logic                      is_drop_off;
  logic                      is_sync;
  logic                      module_known;
  logic                      record_bank;
  logic                      record_old_bank;
  logic                      record_pending;

  // Expected state
  logic    [N_MODULES-1:0]   bank_r;
  logic    [N_MODULES-1:0]   drop_r;
  logic    [         31:0]   sync_count_r;
  logic                      sync_expect_r;
  logic                      write_expect_r;
  logic                      maint_expect_r;
  logic                      maint_held_r;
  maint_t                    maint_last_r;
  record_header_t            header_r;
  logic    [CFG_DATA_W-1:0]  data_r;
  logic                      inject_match;
  logic                      single_r;
  logic                      double_r;

  // Cycles since each event, saturating at AGE_MAX
  age_t                      write_age_r;
  age_t                      maint_age_r;
  age_t                      drop_age_r;
  age_t                      flip_age_r      [N_MODULES];
  age_t                      write_age;
  age_t                      maint_age;
  logic    [  WAIT_W-1:0]    waited_r;

  // Conditions of the rules
  logic                      handshake;
  logic                      stalled;
  logic                      draining;
  logic                      settled;
  logic    [N_MODULES-1:0]   pending_expect;
  logic    [N_MODULES-1:0]   done_expect;
  logic                      free_to_go;
  logic                      cfg_matches;
  logic                      maint_matches;
  logic                      maint_rule;
  logic                      sync_rule;
  logic                      commit_rule;
  logic                      old_bank_rule;

  function automatic age_t age_step(age_t age);
    return age == AGE_W'(AGE_MAX) ? age : age + 1'b1;
  endfunction

  assign is_write = i_record_header.opcode == 4'(OP_WRITE);
  assign is_stateful = is_write && i_record_header.res == 8'(RES_STATEFUL);
  assign is_commit = i_record_header.opcode == 4'(OP_COMMIT);
  assign is_drop_on = i_record_header.opcode == 4'(OP_DROP_ON);
  assign is_drop_off = i_record_header.opcode == 4'(OP_DROP_OFF);
  assign is_sync = i_record_header.opcode == 4'(OP_SYNC);
  assign module_known = 32'(i_record_header.module_id) < N_MODULES;

  // Bank and pending commit of the record's module
  always_comb begin
    record_bank    = 1'b0;
    record_pending = 1'b0;
    for (int module_index = 0; module_index < N_MODULES; module_index++) begin
      if (i_record_header.module_id == MODULE_W'(module_index)) begin
        record_bank    = i_active_bank[module_index];
        record_pending = 32'(flip_age_r[module_index]) < DRAIN;
      end
    end
  end

  assign record_old_bank = i_record_header.bank != record_bank;

  // Error injection marks the next matching write, double-bit ahead of single-bit
  assign inject_match = i_inject_armed && is_write && i_record_header.res == i_inject_res &&
      i_record_header.stage == i_inject_stage;

  assign handshake = i_maint_valid && i_maint_ready;
  assign stalled = i_maint_valid && !i_maint_ready;
  assign write_age = i_cfg.valid ? '0 : write_age_r;
  assign maint_age = handshake ? '0 : maint_age_r;
  assign draining = 32'(drop_age_r) < DRAIN;
  assign settled = 32'(write_age) >= RAM_DELAY && !i_maint_valid && 32'(maint_age) > DRAIN;

  for (genvar module_index = 0; module_index < N_MODULES; module_index++) begin : g_expect
    assign pending_expect[module_index] = 32'(flip_age_r[module_index]) < DRAIN;
    assign done_expect[module_index] = 32'(flip_age_r[module_index]) == DRAIN - 1;
  end

  // Records that nothing may hold back
  assign free_to_go = i_record_valid && module_known && !draining &&
      ((is_write && !(record_old_bank && record_pending) && !(is_stateful && i_maint_valid)) ||
       is_drop_on || is_drop_off);

  // Rules on a taken record
  assign commit_rule = !(i_record_take && is_commit) || (settled && !record_pending);
  assign old_bank_rule = !(i_record_take && is_write && record_old_bank) || !record_pending;
  assign sync_rule = !(i_record_take && is_sync) || (settled && pending_expect == '0);

  // Issued bus write and maintenance slot
  assign cfg_matches = !write_expect_r || (i_cfg.res == cfg_res_t'(header_r.res) &&
      i_cfg.stage == header_r.stage && i_cfg.module_id == header_r.module_id &&
      i_cfg.bank == header_r.bank && i_cfg.index == header_r.index && i_cfg.data == data_r &&
      i_cfg.inject_single == single_r && i_cfg.inject_double == double_r);

  assign maint_matches = !maint_expect_r || (i_maint.op == MAINT_WRITE &&
      i_maint.stage == header_r.stage && i_maint.alu == header_r.index[STATEFUL_ADDR_W] &&
      i_maint.addr == header_r.index[STATEFUL_ADDR_W-1:0] && i_maint.data == data_r[31:0] &&
      i_maint.inject_single == single_r && i_maint.inject_double == double_r);

  assign maint_rule = i_maint_valid == (maint_expect_r || maint_held_r) &&
      !(maint_expect_r && maint_held_r) && (!maint_held_r || i_maint == maint_last_r);

  // Apply each taken record to the expected state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r         <= '0;
      drop_r         <= '0;
      sync_count_r   <= '0;
      sync_expect_r  <= 1'b0;
      write_expect_r <= 1'b0;
      maint_expect_r <= 1'b0;
      maint_held_r   <= 1'b0;
    end else begin
      sync_expect_r  <= i_record_take && is_sync;
      write_expect_r <= i_record_take && is_write && !is_stateful;
      maint_expect_r <= i_record_take && is_stateful;
      maint_held_r   <= stalled;
      if (i_record_take && is_sync) begin
        sync_count_r <= sync_count_r + 1'b1;
      end
      for (int module_index = 0; module_index < N_MODULES; module_index++) begin
        if (i_record_take && i_record_header.module_id == MODULE_W'(module_index)) begin
          if (is_commit) begin
            bank_r[module_index] <= !bank_r[module_index];
          end
          if (is_drop_on) begin
            drop_r[module_index] <= 1'b1;
          end else if (is_drop_off) begin
            drop_r[module_index] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    maint_last_r <= i_maint;
    if (i_record_take) begin
      header_r <= i_record_header;
      data_r   <= i_record_data;
      single_r <= inject_match && i_inject_single && !i_inject_double;
      double_r <= inject_match && i_inject_double;
    end
  end

  // Age every event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_age_r <= AGE_W'(AGE_MAX);
      maint_age_r <= AGE_W'(AGE_MAX);
      drop_age_r  <= AGE_W'(AGE_MAX);
      for (int module_index = 0; module_index < N_MODULES; module_index++) begin
        flip_age_r[module_index] <= AGE_W'(AGE_MAX);
      end
    end else begin
      write_age_r <= age_step(write_age);
      maint_age_r <= age_step(maint_age);
      drop_age_r  <= i_record_take && is_drop_on ? '0 : age_step(drop_age_r);
      for (int module_index = 0; module_index < N_MODULES; module_index++) begin
        if (i_record_take && is_commit && i_record_header.module_id == MODULE_W'(module_index)) begin
          flip_age_r[module_index] <= '0;
        end else begin
          flip_age_r[module_index] <= age_step(flip_age_r[module_index]);
        end
      end
    end
  end

  // Count the cycles a record waits while the maintenance port is not stalled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_record_valid || i_record_take) begin
      waited_r <= '0;
    end else if (!stalled && waited_r != '1) begin
      waited_r <= waited_r + 1'b1;
    end
  end

`ifdef FORMAL
  logic                  started_r = 1'b0;
  logic                  offered_r;
  record_header_t        offered_header_r;
  logic [CFG_DATA_W-1:0] offered_data_r;
  int unsigned           remaining;

  // Cycles that still hold the offered record back, not counting stalls
  always_comb begin
    remaining = draining ? DRAIN - 32'(drop_age_r) : 0;
    if (is_stateful && i_maint_valid) begin
      remaining = remaining > 1 ? remaining : 1;
    end
    if (is_commit || is_sync) begin
      if (i_maint_valid) begin
        remaining = DRAIN + 1;
      end else if (32'(maint_age_r) <= DRAIN && DRAIN + 1 - 32'(maint_age_r) > remaining) begin
        remaining = DRAIN + 1 - 32'(maint_age_r);
      end
      if (32'(write_age) < RAM_DELAY && RAM_DELAY - 32'(write_age) > remaining) begin
        remaining = RAM_DELAY - 32'(write_age);
      end
    end
    for (int module_index = 0; module_index < N_MODULES; module_index++) begin
      if (pending_expect[module_index] && DRAIN - 32'(flip_age_r[module_index]) > remaining &&
          (is_sync || (i_record_header.module_id == MODULE_W'(module_index) &&
                       (is_commit || (is_write && record_old_bank))))) begin
        remaining = DRAIN - 32'(flip_age_r[module_index]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    started_r        <= 1'b1;
    offered_r        <= i_rst_n && i_record_valid && !i_record_take;
    offered_header_r <= i_record_header;
    offered_data_r   <= i_record_data;
  end

  // Start from reset, then follow the decoder's rules
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      if (offered_r) begin
        assume (i_record_valid && i_record_header == offered_header_r &&
                i_record_data == offered_data_r);
      end
      if (i_record_valid) begin
        assume (module_known);
        assume (is_write || is_commit || is_drop_on || is_drop_off || is_sync);
        assume (!(is_stateful && i_record_header.egress));
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // Records taken one at a time and applied once
      assert (!i_record_take || i_record_valid);
      assert (i_inject_used == (i_record_take && inject_match));
      assert (i_cfg.valid == write_expect_r && cfg_matches);
      assert (maint_rule && maint_matches);
      assert (i_sync == sync_expect_r && i_sync_count == sync_count_r);

      // Bank flips and commit done
      assert (i_active_bank == bank_r);
      assert (i_commit_pending == pending_expect);
      assert (i_commit_done == done_expect);
      assert (commit_rule);
      assert (old_bank_rule);

      // Drop mode and its drain
      assert (i_drop_mode == drop_r);
      assert (!(i_record_take && draining));

      // Sync and progress
      assert (sync_rule);
      assert (!free_to_go || i_record_take);
      assert (32'(waited_r) <= WAIT_BOUND);

`ifndef MNS_FORMAL_PROPERTIES_ONLY
      // Induction strengthening, left out when a broken copy is checked so that
      // the counterexample names a property
      assert (32'(write_age_r) <= AGE_MAX && write_age_r != '0);
      assert (32'(maint_age_r) <= AGE_MAX && maint_age_r != '0);
      assert (32'(drop_age_r) <= AGE_MAX);
      assert (!i_record_valid || 32'(waited_r) + remaining <= WAIT_BOUND);
      assert (32'(i_drain_timer) == (draining ? DRAIN - 32'(drop_age_r) : 0));
      assert (32'(i_write_settle) == (32'(write_age) < RAM_DELAY ? RAM_DELAY - 32'(write_age) : 0));
      assert (32'(i_maint_settle) == (32'(maint_age_r) <= DRAIN ? DRAIN + 1 - 32'(maint_age_r) : 0));
      for (int module_index = 0; module_index < N_MODULES; module_index++) begin
        assert (32'(flip_age_r[module_index]) <= AGE_MAX);
        assert (32'(i_commit_timer[module_index]) == (pending_expect[module_index] ?
            DRAIN - 1 - 32'(flip_age_r[module_index]) : 0));
      end
`endif
    end
  end
`else
  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid && !i_record_take |=> i_record_valid && $stable(i_record_header) &&
      $stable(i_record_data));
  a_record_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid |-> module_known && (is_write || is_commit || is_drop_on || is_drop_off || is_sync));
  a_no_egress_stateful :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid |-> !(is_stateful && i_record_header.egress));
  a_take_needs_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_take |-> i_record_valid);
  a_inject_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inject_used == (i_record_take && inject_match));
  a_write_issued_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg.valid == write_expect_r && cfg_matches);
  a_maint_issued_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_rule && maint_matches);
  a_sync_per_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sync == sync_expect_r && i_sync_count == sync_count_r);
  a_bank_per_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active_bank == bank_r);
  a_commit_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_pending == pending_expect);
  a_commit_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_done == done_expect);
  a_commit_after_effects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_rule);
  a_old_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) old_bank_rule);
  a_drop_mode_per_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_mode == drop_r);
  a_drain_holds_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_record_take && draining));
  a_sync_after_effects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sync_rule);
  a_no_needless_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_to_go |-> i_record_take);
  a_taken_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(waited_r) <= WAIT_BOUND);
`endif

endmodule
