// Match-action stage

module mns_stage
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int STAGE_ID        = 0,
    parameter bit EGRESS          = 1'b0,
    parameter int EXACT_BUCKETS   = BUCKETS,
    parameter int STASH_ENTRIES   = STASH_DEPTH,
    parameter int TERNARY_ENTRIES = TERNARY_DEPTH,
    parameter int STATEFUL_DEPTH  = STATEFUL_ROWS
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  ahead_t     i_ahead,
    input  hv_t        i_hv,
    input  hv_side_t   i_side,
    input  cfg_wr_t    i_cfg,
    input  scrub_req_t i_scrub,
    output scrub_rsp_t o_scrub,
    output ahead_t     o_ahead,
    output hv_t        o_hv,
    output hv_side_t   o_side,
    output ecc_ev_t    o_ecc,
    output logic       o_init_done
);

  localparam int AHEAD_DELAY = STAGE_LATENCY;
  localparam int DELAY_DEPTH = 8;
  localparam int DELAY_PTR_W = 3;
  localparam int DELAY_READ_CYCLE = 5;
  localparam int DELAY_W = $bits(hv_side_t) + HV_W;
  localparam int LAST_CYCLE = STAGE_LATENCY - 1;

  // Derive widths from the table sizes
  localparam int BUCKET_INDEX_W = $clog2(EXACT_BUCKETS);
  localparam int STASH_INDEX_W = $clog2(STASH_ENTRIES);
  localparam int TERNARY_INDEX_W = $clog2(TERNARY_ENTRIES);
  localparam int ACTION_STASH_BASE = EXACT_WAYS * EXACT_BUCKETS * SLOTS;
  localparam int ACTION_TERNARY_BASE = ACTION_STASH_BASE + STASH_ENTRIES;
  localparam int ACTION_DEPTH = ACTION_TERNARY_BASE + TERNARY_ENTRIES;
  localparam int ROW_ADDR_W = $clog2(ACTION_DEPTH);

  // Layout runs cut the stateful arrays but keep the full-size address
  // width, so the reduced stage keeps its ECC row numbers. The ingress
  // segment also keeps its full-size stateful fields, as the package does.
  localparam int STATEFUL_DEPTH_W = $clog2(STATEFUL_DEPTH);
  localparam int STATEFUL_FULL_W = EGRESS ? EGRESS_STATEFUL_ADDR_W : STATEFUL_ADDR_W;
  localparam int STATEFUL_INDEX_W = LAYOUT_SMALL ? STATEFUL_FULL_W : STATEFUL_DEPTH_W;
  localparam int SEGMENT_STATEFUL_W = LAYOUT_SMALL && !EGRESS ? STATEFUL_ADDR_W : STATEFUL_DEPTH_W;

  // RAM numbers in ECC events, with bit 7 set at egress
  localparam logic [RAM_ID_W-1:0] RAM_FIRST =
      {RAM_STAGE_TAG, STAGE_W'(STAGE_ID), 3'd0} | (EGRESS ? RAM_EGRESS : '0);

  // Segment entry row, each field as wide as the table sizes need
  typedef struct packed {
    word_sel_t                     container;
    logic [SEGMENT_STATEFUL_W:0]   range;
    logic [SEGMENT_STATEFUL_W-1:0] offset;
  } stateful_row_t;

  typedef struct packed {
    stateful_row_t [N_STATEFUL-1:0] stateful;
    logic [ACTION_INDEX_W-1:0]      default_action;
    logic [TERNARY_INDEX_W:0]       ternary_count;
    logic [TERNARY_INDEX_W-1:0]     ternary_base;
    logic [STASH_INDEX_W:0]         stash_count;
    logic [STASH_INDEX_W-1:0]       stash_base;
    logic [BUCKET_INDEX_W:0]        exact_count;
    logic [BUCKET_INDEX_W-1:0]      exact_base;
  } segment_row_t;

  localparam int SEGMENT_ROW_W = $bits(segment_row_t);

  // Widen a segment row to the stage's own segment fields
  function automatic segment_t segment_decode(segment_row_t row);
    segment_t decoded;
    decoded.exact_base     = BUCKET_W'(row.exact_base);
    decoded.exact_count    = (BUCKET_W + 1)'(row.exact_count);
    decoded.stash_base     = STASH_SEL_W'(row.stash_base);
    decoded.stash_count    = (STASH_SEL_W + 1)'(row.stash_count);
    decoded.ternary_base   = TERNARY_SEL_W'(row.ternary_base);
    decoded.ternary_count  = (TERNARY_SEL_W + 1)'(row.ternary_count);
    decoded.default_action = row.default_action;
    for (int alu = 0; alu < N_STATEFUL; alu++) begin
      decoded.stateful[alu].offset    = STATEFUL_ADDR_W'(row.stateful[alu].offset);
      decoded.stateful[alu].range     = STATEFUL_RANGE_W'(row.stateful[alu].range);
      decoded.stateful[alu].container = row.stateful[alu].container;
    end
    return decoded;
  endfunction

  // The stage's own segment fields are as wide as the default sizes need, so no table may outgrow them
  if (EXACT_BUCKETS != 2 ** BUCKET_INDEX_W || EXACT_BUCKETS > BUCKETS) begin : g_bad_buckets
    $error("mns_stage needs EXACT_BUCKETS a power of two up to %0d", BUCKETS);
  end
  if (STASH_ENTRIES < 2 || STASH_ENTRIES > STASH_DEPTH) begin : g_bad_stash
    $error("mns_stage needs STASH_ENTRIES from 2 to %0d", STASH_DEPTH);
  end
  if (TERNARY_ENTRIES != 2 ** TERNARY_INDEX_W || TERNARY_ENTRIES > TERNARY_DEPTH) begin : g_bad_ternary
    $error("mns_stage needs TERNARY_ENTRIES a power of two up to %0d", TERNARY_DEPTH);
  end
  if (STATEFUL_DEPTH < 2 || STATEFUL_DEPTH > STATEFUL_ROWS) begin : g_bad_stateful
    $error("mns_stage needs STATEFUL_DEPTH from 2 to %0d", STATEFUL_ROWS);
  end

  // The write row bus is as wide as an action row address and also carries VLIW rows
  if (ROW_ADDR_W < VLIW_ADDR_W) begin : g_bad_size
    $error("mns_stage needs ROW_ADDR_W >= VLIW_ADDR_W");
  end

  // Packet state carried down the pipeline
  typedef struct packed {
    logic                      valid;
    logic                      live;
    logic                      drop;
    drop_reason_t              reason;
    module_id_t                module_id;
    logic                      bank;
    maint_op_t                 maint_op;
    logic [N_STATEFUL-1:0]     stateful_violation;
    logic                      predicate;
    logic [ACTION_INDEX_W-1:0] default_action;
    logic                      action_hit;
    stage_ecc_t                ecc;
  } control_t;

  // Drop a live packet with a reason
  function automatic control_t drop_packet(control_t control, logic condition,
                                           drop_reason_t reason);
    control_t result;
    result = control;
    if (control.live && condition) begin
      result.live   = 1'b0;
      result.drop   = 1'b1;
      result.reason = reason;
    end
    return result;
  endfunction

  // Configuration writes
  logic            [        N_TABLES-1:0]                       wr_en;
  logic            [      ROW_ADDR_W-1:0]                       wr_row;
  logic            [       ROW_MAX_W-1:0]                       wr_data;
  logic                                                         wr_inject_single;
  logic                                                         wr_inject_double;

  // Init flags of the table RAMs and stateful arrays
  logic                                                         overlay_init_done;
  logic                                                         exact_init_done;
  logic                                                         action_init_done;
  logic                                                         vliw_init_done;
  logic            [      N_STATEFUL-1:0]                       stateful_init_done;
  logic                                                         tables_init_done;

  // Scrub reads
  logic            [                 2:0]                       scrub_overlay_en;
  logic                                                         scrub_vliw_en;
  logic            [      EXACT_WAYS-1:0]                       scrub_bucket_en;
  logic                                                         scrub_action_en;
  logic            [      ROW_ADDR_W-1:0]                       scrub_row;
  logic            [                 3:0]                       scrub_valid;
  logic            [                 3:0]                       scrub_single;
  logic            [                 3:0]                       scrub_double;
  segment_row_t                                                 scrub_segment;

  // Overlays and key
  key_extract_t                                                 key_extract;
  key_t                                                         key_mask;
  segment_row_t                                                 segment_row;
  // The exact lookup takes its base and count from the row at their own width
  /* verilator lint_off UNUSEDSIGNAL */
  segment_t                                                     segment;
  /* verilator lint_on UNUSEDSIGNAL */
  stage_ecc_t                                                   overlay_ecc;
  lookup_key_t                                                  key;
  logic            [      N_STATEFUL-1:0]                       stateful_violation;
  logic            [  BUCKET_INDEX_W-1:0]                       exact_base_r;
  logic            [    BUCKET_INDEX_W:0]                       exact_count_r;
  logic            [     STASH_SEL_W-1:0]                       stash_base_r;
  logic            [       STASH_SEL_W:0]                       stash_count_r;
  logic            [   TERNARY_SEL_W-1:0]                       ternary_base_r;
  logic            [     TERNARY_SEL_W:0]                       ternary_count_r;

  // Match results
  logic                                                         exact_violation;
  logic                                                         exact_hit;
  logic            [      ROW_ADDR_W-1:0]                       exact_row;
  stage_ecc_t                                                   exact_ecc;
  logic                                                         stash_hit;
  logic            [   STASH_INDEX_W-1:0]                       stash_index;
  logic                                                         stash_violation;
  logic                                                         ternary_hit;
  logic            [ TERNARY_INDEX_W-1:0]                       ternary_index;
  logic                                                         ternary_violation;
  logic                                                         match_hit;
  logic            [      ROW_ADDR_W-1:0]                       action_row;
  logic            [      ROW_ADDR_W-1:0]                       action_row_r;
  logic                                                         action_read_r;

  // Action and instruction
  action_row_t                                                  action;
  stage_ecc_t                                                   action_ecc;
  logic            [  ACTION_INDEX_W-1:0]                       action_index_r;
  logic            [     VLIW_ADDR_W-1:0]                       vliw_row;
  logic            [   ACTION_DATA_W-1:0]                       action_data_r;
  logic            [   ACTION_DATA_W-1:0]                       action_data_vliw_r;
  vliw_t                                                        vliw;
  stage_ecc_t                                                   vliw_ecc;
  logic            [      N_STATEFUL-1:0]                       stateful_used;
  operands_t                                                    operands;

  // Vector delay line and output
  logic            [     DELAY_PTR_W-1:0]                       delay_ptr_r;
  logic            [         DELAY_W-1:0]                       delay_in_r;
  logic            [         DELAY_W-1:0]                       delay_out;
  hv_side_t                                                     side_delayed;
  hv_t                                                          hv_delayed;
  hv_t                                                          hv_alu_r;
  hv_side_t                                                     side_alu_r;
  hv_t                                                          hv_result;
  logic            [    N_CONTAINERS-1:0]                       written_result;
  hv_side_t                                                     side_result_r;
  hv_t                                                          hv_out_r;
  hv_side_t                                                     side_out_r;
  ecc_ev_t                                                      ecc_out_r;
  logic                                                         ecc_seen;
  ahead_t                                                       ahead_r              [ AHEAD_DELAY];

  control_t                                                     control_in;
  control_t                                                     control_r            [1:LAST_CYCLE];
  control_t                                                     control_partition;
  control_t                                                     control_match;
  control_t                                                     control_action;
  control_t                                                     control_vliw;
  control_t                                                     control_stateful;

  // Stateful ALUs
  logic                                                         predicate;
  logic            [      N_STATEFUL-1:0][STATEFUL_INDEX_W-1:0] stateful_address;
  maint_op_t                                                    maint_read_op_r;
  logic            [         STAGE_W-1:0]                       maint_read_stage_r;
  logic                                                         maint_read_alu_r;
  logic            [STATEFUL_INDEX_W-1:0]                       maint_read_addr_r;
  logic            [      N_STATEFUL-1:0][                31:0] stateful_operands;
  logic            [      N_STATEFUL-1:0]                       stateful_read;
  logic            [      N_STATEFUL-1:0][STATEFUL_INDEX_W-1:0] stateful_read_addr;
  stateful_instr_t [      N_STATEFUL-1:0]                       stateful_instr_r;
  logic            [      N_STATEFUL-1:0]                       stateful_use;
  logic            [      N_STATEFUL-1:0]                       stateful_scrub;
  logic            [      N_STATEFUL-1:0]                       stateful_maint_write;
  logic            [      N_STATEFUL-1:0][                31:0] stateful_old;
  logic            [      N_STATEFUL-1:0][                31:0] stateful_new;
  logic            [      N_STATEFUL-1:0]                       stateful_single;
  logic            [      N_STATEFUL-1:0]                       stateful_double;
  logic            [      N_STATEFUL-1:0][STATEFUL_INDEX_W-1:0] stateful_addr;
  logic            [      N_STATEFUL-1:0]                       stateful_return;
  logic            [      N_STATEFUL-1:0][                 4:0] stateful_dst;
  logic            [      N_STATEFUL-1:0][                31:0] stateful_value;
  logic                                                         maint_here;

  mns_stage_cfg #(
      .STAGE_ID       (STAGE_ID),
      .EGRESS         (EGRESS),
      .EXACT_BUCKETS  (EXACT_BUCKETS),
      .STASH_ENTRIES  (STASH_ENTRIES),
      .TERNARY_ENTRIES(TERNARY_ENTRIES),
      .ACTION_DEPTH   (ACTION_DEPTH),
      .ROW_ADDR_W     (ROW_ADDR_W)
  ) u_cfg (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_tables_init_done(tables_init_done),
      .o_wr_en           (wr_en),
      .o_wr_row          (wr_row),
      .o_wr_data         (wr_data),
      .o_wr_inject_single(wr_inject_single),
      .o_wr_inject_double(wr_inject_double),
      .o_init_done       (o_init_done)
  );

  assign tables_init_done = overlay_init_done && exact_init_done && action_init_done &&
      vliw_init_done && stateful_init_done == '1;

  // Cycles -2 and -1: overlay reads with the ID ahead
  // Scrub requests of this stage
  mns_stage_scrub #(
      .STAGE_ID      (STAGE_ID),
      .EGRESS        (EGRESS),
      .BUCKET_INDEX_W(BUCKET_INDEX_W),
      .ROW_ADDR_W    (ROW_ADDR_W)
  ) u_scrub (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_scrub        (i_scrub),
      .o_overlay_en   (scrub_overlay_en),
      .o_vliw_en      (scrub_vliw_en),
      .o_bucket_en    (scrub_bucket_en),
      .o_action_en    (scrub_action_en),
      .o_row          (scrub_row),
      .i_answer_valid (scrub_valid != '0),
      .i_answer_single(scrub_single != '0),
      .i_answer_double(scrub_double != '0),
      .i_answer_data  (SCRUB_DATA_W'(scrub_segment)),
      .o_scrub        (o_scrub)
  );

  mns_stage_overlay #(
      .EGRESS       (EGRESS),
      .SEGMENT_ROW_W(SEGMENT_ROW_W)
  ) u_overlay (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ahead           (ahead_r[0]),
      .i_wr_key_extract  (wr_en[TABLE_KEY_EXTRACT]),
      .i_wr_key_mask     (wr_en[TABLE_KEY_MASK]),
      .i_wr_segment      (wr_en[TABLE_SEGMENT]),
      .i_wr_row          (wr_row[OVERLAY_ADDR_W-1:0]),
      .i_wr_data         (wr_data[KEY_W-1:0]),
      .i_wr_inject_single(wr_inject_single),
      .i_wr_inject_double(wr_inject_double),
      .i_scrub_en        (scrub_overlay_en),
      .i_scrub_row       (scrub_row[OVERLAY_ADDR_W-1:0]),
      .o_scrub_valid     (scrub_valid[0]),
      .o_scrub_single    (scrub_single[0]),
      .o_scrub_double    (scrub_double[0]),
      .o_scrub_segment   (scrub_segment),
      .o_key_extract     (key_extract),
      .o_key_mask        (key_mask),
      .o_segment         (segment_row),
      .o_ecc             (overlay_ecc),
      .o_init_done       (overlay_init_done)
  );

  assign segment = segment_decode(segment_row);

  // Cycle 0: key, stateful range check, packet state
  mns_stage_key u_key (
      .i_clk        (i_clk),
      .i_hv         (i_hv),
      .i_module_id  (i_side.module_id),
      .i_key_extract(key_extract),
      .i_key_mask   (key_mask),
      .o_key        (key),
      .o_predicate  (predicate)
  );

  mns_stage_range #(
      .DEPTH (STATEFUL_DEPTH),
      .ADDR_W(STATEFUL_INDEX_W)
  ) u_range (
      .i_clk      (i_clk),
      .i_hv       (i_hv),
      .i_segment  (segment.stateful),
      .o_violation(stateful_violation),
      .o_address  (stateful_address)
  );

  always_comb begin
    control_in                = '0;
    control_in.valid          = i_side.valid;
    control_in.live           = i_side.valid && !i_side.drop && !(EGRESS && i_side.bypass);
    control_in.drop           = i_side.drop;
    control_in.reason         = i_side.reason;
    control_in.module_id      = i_side.module_id;
    control_in.bank           = i_side.bank;
    control_in.maint_op       = i_side.maint.op;
    control_in.default_action = segment.default_action;
    control_in.ecc            = control_in.live ? overlay_ecc : '0;
    control_in                = drop_packet(control_in, overlay_ecc.double_bit, DROP_ECC);
  end

  always_ff @(posedge i_clk) begin
    exact_base_r    <= segment_row.exact_base;
    exact_count_r   <= segment_row.exact_count;
    stash_base_r    <= segment.stash_base;
    stash_count_r   <= segment.stash_count;
    ternary_base_r  <= segment.ternary_base;
    ternary_count_r <= segment.ternary_count;
  end

  // Cycles 1 to 3: exact, stash and ternary lookups
  mns_stage_exact #(
      .DEPTH     (EXACT_BUCKETS),
      .ROW_ADDR_W(ROW_ADDR_W)
  ) u_exact (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_live            (control_r[1].live),
      .i_key             (key),
      .i_base            (exact_base_r),
      .i_count           (exact_count_r),
      .i_wr_en           (wr_en[TABLE_BUCKET_1:TABLE_BUCKET_0]),
      .i_wr_row          (wr_row[BUCKET_INDEX_W-1:0]),
      .i_wr_data         (wr_data[BUCKET_ROW_W-1:0]),
      .i_wr_inject_single(wr_inject_single),
      .i_wr_inject_double(wr_inject_double),
      .i_scrub_en        (scrub_bucket_en),
      .i_scrub_row       (scrub_row[BUCKET_INDEX_W-1:0]),
      .o_scrub_valid     (scrub_valid[1]),
      .o_scrub_single    (scrub_single[1]),
      .o_scrub_double    (scrub_double[1]),
      .o_violation       (exact_violation),
      .o_hit             (exact_hit),
      .o_action_row      (exact_row),
      .o_ecc             (exact_ecc),
      .o_init_done       (exact_init_done)
  );

  mns_stage_stash #(
      .DEPTH(STASH_ENTRIES)
  ) u_stash (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_live     (control_r[1].live),
      .i_key      (key),
      .i_base     (stash_base_r),
      .i_count    (stash_count_r),
      .i_wr_en    (wr_en[TABLE_STASH]),
      .i_wr_row   (wr_row[STASH_INDEX_W-1:0]),
      .i_wr_data  (wr_data[SLOT_W-1:0]),
      .o_hit      (stash_hit),
      .o_index    (stash_index),
      .o_violation(stash_violation)
  );

  mns_stage_ternary #(
      .DEPTH(TERNARY_ENTRIES)
  ) u_ternary (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_live     (control_r[1].live),
      .i_key      (key),
      .i_base     (ternary_base_r),
      .i_count    (ternary_count_r),
      .i_wr_en    (wr_en[TABLE_TERNARY]),
      .i_wr_row   (wr_row[TERNARY_INDEX_W-1:0]),
      .i_wr_data  (wr_data[TERNARY_ENTRY_W-1:0]),
      .o_hit      (ternary_hit),
      .o_index    (ternary_index),
      .o_violation(ternary_violation)
  );

  always_comb begin
    control_partition = drop_packet(control_r[2], exact_violation, DROP_PARTITION);
  end

  // Cycle 3: exact, then stash, then ternary
  always_comb begin
    control_match = control_r[3];
    control_match.ecc = ecc_merge(control_r[3].ecc, exact_ecc.single_bit, exact_ecc.double_bit,
                                  exact_ecc.ram, exact_ecc.row);
    control_match = drop_packet(control_match, exact_ecc.double_bit, DROP_ECC);
    control_match =
        drop_packet(control_match, stash_violation || ternary_violation, DROP_PARTITION);

    match_hit = exact_hit || stash_hit || ternary_hit;
    if (exact_hit) begin
      action_row = exact_row;
    end else if (stash_hit) begin
      action_row = ROW_ADDR_W'(ACTION_STASH_BASE) + ROW_ADDR_W'(stash_index);
    end else begin
      action_row = ROW_ADDR_W'(ACTION_TERNARY_BASE) + ROW_ADDR_W'(ternary_index);
    end
    control_match.action_hit = control_match.live && match_hit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      action_read_r <= 1'b0;
    end else begin
      action_read_r <= control_match.action_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    action_row_r <= action_row;
  end

  // Cycles 4 and 5: action row, or the default action on a miss
  mns_stage_action #(
      .DEPTH (ACTION_DEPTH),
      .ADDR_W(ROW_ADDR_W)
  ) u_action (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_en           (action_read_r),
      .i_rd_row          (action_row_r),
      .i_wr_en           (wr_en[TABLE_ACTION]),
      .i_wr_row          (wr_row[ROW_ADDR_W-1:0]),
      .i_wr_data         (wr_data[ACTION_ROW_W-1:0]),
      .i_wr_inject_single(wr_inject_single),
      .i_wr_inject_double(wr_inject_double),
      .i_scrub_en        (scrub_action_en),
      .i_scrub_row       (scrub_row[ROW_ADDR_W-1:0]),
      .o_scrub_valid     (scrub_valid[2]),
      .o_scrub_single    (scrub_single[2]),
      .o_scrub_double    (scrub_double[2]),
      .o_row             (action),
      .o_ecc             (action_ecc),
      .o_init_done       (action_init_done)
  );

  always_comb begin
    control_action = control_r[5];
    control_action.ecc = ecc_merge(control_r[5].ecc, action_ecc.single_bit, action_ecc.double_bit,
                                   action_ecc.ram, action_ecc.row);
    control_action = drop_packet(control_action, action_ecc.double_bit, DROP_ECC);
  end

  always_ff @(posedge i_clk) begin
    if (control_r[5].action_hit) begin
      action_index_r <= action.index;
      action_data_r  <= action.data;
    end else begin
      action_index_r <= control_r[5].default_action;
      action_data_r  <= '0;
    end
    action_data_vliw_r <= action_data_r;
  end

  // Cycles 6 and 7: instruction, stateful drop rule, operand crossbar
  assign vliw_row = {module_index_t'(control_r[6].module_id), control_r[6].bank, action_index_r};

  mns_stage_vliw u_vliw (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_en           (control_r[6].live),
      .i_rd_row          (vliw_row),
      .i_wr_en           (wr_en[TABLE_VLIW]),
      .i_wr_row          (wr_row[VLIW_ADDR_W-1:0]),
      .i_wr_data         (wr_data[VLIW_W-1:0]),
      .i_wr_inject_single(wr_inject_single),
      .i_wr_inject_double(wr_inject_double),
      .i_scrub_en        (scrub_vliw_en),
      .i_scrub_row       (scrub_row[VLIW_ADDR_W-1:0]),
      .o_scrub_valid     (scrub_valid[3]),
      .o_scrub_single    (scrub_single[3]),
      .o_scrub_double    (scrub_double[3]),
      .o_vliw            (vliw),
      .o_ecc             (vliw_ecc),
      .o_init_done       (vliw_init_done)
  );

  for (genvar alu = 0; alu < N_STATEFUL; alu++) begin : g_stateful_used
    assign stateful_used[alu] = vliw.stateful[alu].op != '0;
  end

  always_comb begin
    control_vliw = control_r[7];
    control_vliw.ecc = ecc_merge(control_r[7].ecc, vliw_ecc.single_bit, vliw_ecc.double_bit,
                                 vliw_ecc.ram, vliw_ecc.row);
    control_vliw = drop_packet(control_vliw, vliw_ecc.double_bit, DROP_ECC);
    control_vliw = drop_packet(
        control_vliw, (stateful_used & control_r[7].stateful_violation) != '0, DROP_STATEFUL_RANGE);
  end

  mns_stage_crossbar u_crossbar (
      .i_clk              (i_clk),
      .i_hv               (hv_delayed),
      .i_action_data      (action_data_vliw_r),
      .i_vliw             (vliw.alu),
      .i_stateful_sel     ({vliw.stateful[1].operand, vliw.stateful[0].operand}),
      .o_operands         (operands),
      .o_stateful_operands(stateful_operands)
  );

  // Vector and sideband wait in a RAM until the crossbar needs them. They
  // are registered first, because the RAM is a macro.
  always_ff @(posedge i_clk) begin
    delay_in_r <= {i_side, i_hv};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_ptr_r <= '0;
    end else begin
      delay_ptr_r <= delay_ptr_r + DELAY_PTR_W'(1);
    end
  end

  mns_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(DELAY_W)
  ) u_delay (
      .i_clk         (i_clk),
      .i_wr_en       (1'b1),
      .i_wr_addr     (delay_ptr_r),
      .i_wr_data     (delay_in_r),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (1'b1),
      .i_rd_addr     (delay_ptr_r - DELAY_PTR_W'(DELAY_READ_CYCLE)),
      .o_rd_data     (delay_out)
  );

  assign {side_delayed, hv_delayed} = delay_out;

  always_ff @(posedge i_clk) begin
    hv_alu_r   <= hv_delayed;
    side_alu_r <= side_delayed;
  end

  // Cycle 1: stateful reads, for a packet in range or a scrub of this stage
  always_ff @(posedge i_clk) begin
    maint_read_op_r    <= i_side.maint.op;
    maint_read_stage_r <= i_side.maint.stage;
    maint_read_alu_r   <= i_side.maint.alu;
    maint_read_addr_r  <= STATEFUL_INDEX_W'(i_side.maint.addr);
  end

  for (genvar alu = 0; alu < N_STATEFUL; alu++) begin : g_stateful_read
    logic maint_slot;
    assign maint_slot = !control_r[1].valid && maint_read_stage_r == STAGE_W'(STAGE_ID) &&
        maint_read_alu_r == alu[0];
    assign stateful_read[alu] = (control_r[1].live && !stateful_violation[alu]) ||
        (maint_slot && maint_read_op_r == MAINT_SCRUB);
    assign stateful_read_addr[alu] = maint_slot ? maint_read_addr_r : stateful_address[alu];
  end

  always_ff @(posedge i_clk) begin
    stateful_instr_r <= vliw.stateful;
  end

  // Cycle 8: stateful ALUs, then the container ALUs
  assign maint_here = !control_r[8].valid && side_alu_r.maint.stage == STAGE_W'(STAGE_ID);

  for (genvar alu = 0; alu < N_STATEFUL; alu++) begin : g_stateful
    assign stateful_use[alu] = control_r[8].live && stateful_instr_r[alu].op != STATEFUL_NONE;
    assign stateful_scrub[alu] = maint_here && side_alu_r.maint.alu == alu[0] &&
        control_r[8].maint_op == MAINT_SCRUB;
    assign stateful_maint_write[alu] = maint_here && side_alu_r.maint.alu == alu[0] &&
        control_r[8].maint_op == MAINT_WRITE;

    mns_stage_stateful #(
        .DEPTH (STATEFUL_DEPTH),
        .ADDR_W(STATEFUL_INDEX_W)
    ) u_stateful (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_read_en            (stateful_read[alu]),
        .i_read_addr          (stateful_read_addr[alu]),
        .i_use                (stateful_use[alu]),
        .i_scrub              (stateful_scrub[alu]),
        .i_maint_write        (stateful_maint_write[alu]),
        .i_op                 (stateful_instr_r[alu].op),
        .i_operand            (stateful_operands[alu]),
        .i_predicate          (control_r[8].predicate),
        .i_maint_data         (side_alu_r.maint.data),
        .i_maint_inject_single(side_alu_r.maint.inject_single),
        .i_maint_inject_double(side_alu_r.maint.inject_double),
        .i_commit             (control_stateful.live),
        .o_old                (stateful_old[alu]),
        .o_new                (stateful_new[alu]),
        .o_single             (stateful_single[alu]),
        .o_double             (stateful_double[alu]),
        .o_addr               (stateful_addr[alu]),
        .o_init_done          (stateful_init_done[alu])
    );

    assign stateful_return[alu] = stateful_use[alu] && control_stateful.live &&
        stateful_instr_r[alu].dst_en;
    assign stateful_dst[alu] = stateful_instr_r[alu].dst;
    assign stateful_value[alu] = stateful_instr_r[alu].return_new ? stateful_new[alu] :
        stateful_old[alu];
  end

  // Word errors count for a packet whose instruction uses the ALU, and for a scrub
  always_comb begin
    control_stateful = control_r[8];
    for (int alu = 0; alu < N_STATEFUL; alu++) begin
      if (stateful_use[alu] || stateful_scrub[alu]) begin
        control_stateful.ecc = ecc_merge(
          control_stateful.ecc,
          stateful_single[alu],
          stateful_double[alu],
          RAM_STATEFUL,
          CFG_INDEX_W'({
            alu[0], stateful_addr[alu]
          })
        );
      end
    end
    control_stateful =
        drop_packet(control_stateful, (stateful_use & stateful_double) != '0, DROP_ECC);
  end

  mns_stage_alu_array #(
      .EGRESS(EGRESS)
  ) u_alu_array (
      .i_clk           (i_clk),
      .i_apply         (control_stateful.live),
      .i_hv            (hv_alu_r),
      .i_written       (side_alu_r.written),
      .i_operands      (operands),
      .i_stateful_write(stateful_return),
      .i_stateful_dst  (stateful_dst),
      .i_stateful_value(stateful_value),
      .o_hv            (hv_result),
      .o_written       (written_result)
  );

  always_ff @(posedge i_clk) begin
    side_result_r <= side_alu_r;
  end

  // Packet state pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int cycle = 1; cycle <= LAST_CYCLE; cycle++) begin
        control_r[cycle] <= '0;
      end
    end else begin
      control_r[1] <= control_in;
      control_r[2] <= control_r[1];
      control_r[2].stateful_violation <= stateful_violation;
      control_r[2].predicate <= predicate;
      control_r[3] <= control_partition;
      control_r[4] <= control_match;
      control_r[5] <= control_r[4];
      control_r[6] <= control_action;
      control_r[7] <= control_r[6];
      control_r[8] <= control_vliw;
      control_r[9] <= control_stateful;
    end
  end

  // Cycle 9: vector out. Reset the fields taken from control_r as well,
  // because on the edge of a one-cycle reset it still holds the old slot, and
  // the next stage would carry out its maintenance write during the sweep.
  always_ff @(posedge i_clk) begin
    hv_out_r <= hv_result;
    side_out_r <= side_result_r;
    side_out_r.written <= written_result;
    if (!i_rst_n) begin
      side_out_r.valid    <= 1'b0;
      side_out_r.drop     <= 1'b0;
      side_out_r.reason   <= DROP_NONE;
      side_out_r.maint.op <= MAINT_NONE;
    end else begin
      side_out_r.valid    <= control_r[LAST_CYCLE].valid;
      side_out_r.drop     <= control_r[LAST_CYCLE].drop;
      side_out_r.reason   <= control_r[LAST_CYCLE].reason;
      side_out_r.maint.op <= control_r[LAST_CYCLE].maint_op;
    end
  end

  // One ECC event per packet, all zero without an error
  assign ecc_seen = control_r[LAST_CYCLE].ecc.single_bit || control_r[LAST_CYCLE].ecc.double_bit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !ecc_seen) begin
      ecc_out_r <= '0;
    end else begin
      ecc_out_r.single_bit   <= control_r[LAST_CYCLE].ecc.single_bit;
      ecc_out_r.double_bit   <= control_r[LAST_CYCLE].ecc.double_bit;
      ecc_out_r.module_id    <= control_r[LAST_CYCLE].valid ? control_r[LAST_CYCLE].module_id : '0;
      ecc_out_r.module_valid <= control_r[LAST_CYCLE].valid;
      ecc_out_r.ram          <= RAM_FIRST | RAM_ID_W'(control_r[LAST_CYCLE].ecc.ram);
      ecc_out_r.row          <= control_r[LAST_CYCLE].ecc.row;
    end
  end

  // ID ahead, three cycles before the vector. The overlays read the
  // registered copy two cycles before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int cycle = 0; cycle < AHEAD_DELAY; cycle++) begin
        ahead_r[cycle] <= '0;
      end
    end else begin
      ahead_r[0] <= i_ahead;
      for (int cycle = 1; cycle < AHEAD_DELAY; cycle++) begin
        ahead_r[cycle] <= ahead_r[cycle-1];
      end
    end
  end

  assign o_ahead = ahead_r[AHEAD_DELAY-1];
  assign o_hv    = hv_out_r;
  assign o_side  = side_out_r;
  assign o_ecc   = ecc_out_r;

`ifndef SYNTHESIS
  a_ahead_before_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_side.valid |-> ahead_r[T_AHEAD_STAGE-1].valid &&
                   ahead_r[T_AHEAD_STAGE-1].module_id == i_side.module_id &&
                   ahead_r[T_AHEAD_STAGE-1].bank == i_side.bank);
  // A packet dropped at the egress launch may come with bypass in ahead_t only
  if (EGRESS) begin : g_bypass_check
    a_bypass_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_side.valid |->
                     (!i_side.bypass || ahead_r[T_AHEAD_STAGE-1].bypass) &&
                     (!ahead_r[T_AHEAD_STAGE-1].bypass || i_side.bypass || i_side.drop));
  end
  a_no_traffic_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_side.valid |-> o_init_done);
  a_live_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   control_r[LAST_CYCLE].live |-> control_r[LAST_CYCLE].valid &&
                   !control_r[LAST_CYCLE].drop);
  // Outputs follow inputs only once the pipeline has refilled after reset
  logic [$clog2(STAGE_LATENCY+1)-1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (32'(settle_r) < STAGE_LATENCY) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  a_drop_stands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(settle_r) == STAGE_LATENCY && o_side.valid &&
                   $past(
      i_side.drop, STAGE_LATENCY
  ) |-> o_side.drop && o_side.reason == $past(
      i_side.reason, STAGE_LATENCY
  ));
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(settle_r) == STAGE_LATENCY |->
                   o_side.valid == $past(
      i_side.valid, STAGE_LATENCY
  ));
  a_no_slot_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(settle_r) < STAGE_LATENCY |-> !o_side.valid && o_side.maint.op == MAINT_NONE);
  a_one_action_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) action_read_r |-> control_r[4].live);
  a_ecc_needs_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ecc.module_valid |-> o_side.valid);

  // Partition checks against a copy of the segment table
  segment_t                      check_segment_table         [OVERLAY_ROWS];
  logic     [OVERLAY_ADDR_W-1:0] check_ahead_row;
  segment_t                      check_segment_ahead_r;
  segment_t                      check_segment_r             [0:LAST_CYCLE];
  logic     [      LAST_CYCLE:2] check_outside_r;
  logic                          check_bucket_outside;
  logic                          check_index_outside;
  logic     [    N_STATEFUL-1:0] check_stateful_write;
  logic     [    N_STATEFUL-1:0] check_stateful_write_inside;
  logic     [    N_STATEFUL-1:0] check_stateful_read_inside;

  function automatic logic check_inside(int index, int base, int count);
    return index >= base && index < base + count;
  endfunction

  function automatic logic check_action_inside(logic [ROW_ADDR_W-1:0] row, int exact_base,
                                               int exact_count, int stash_base, int stash_count,
                                               int ternary_base, int ternary_count);
    logic row_inside;
    if (32'(row) < ACTION_STASH_BASE) begin
      row_inside = check_inside(int'(row[SLOT_SEL_W+:BUCKET_INDEX_W]), exact_base, exact_count);
    end else if (32'(row) < ACTION_TERNARY_BASE) begin
      row_inside = check_inside(int'(row) - ACTION_STASH_BASE, stash_base, stash_count);
    end else begin
      row_inside = check_inside(int'(row) - ACTION_TERNARY_BASE, ternary_base, ternary_count) &&
          32'(row) < ACTION_DEPTH;
    end
    return row_inside;
  endfunction

  // Copy every segment write and read the copy with the ID ahead, like the overlay
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int row = 0; row < OVERLAY_ROWS; row++) begin
        check_segment_table[row] <= '0;
      end
    end else if (wr_en[TABLE_SEGMENT]) begin
      check_segment_table[wr_row[OVERLAY_ADDR_W-1:0]] <=
          segment_decode(segment_row_t'(wr_data[SEGMENT_ROW_W-1:0]));
    end
  end

  assign check_ahead_row = {module_index_t'(ahead_r[0].module_id), ahead_r[0].bank};

  always_ff @(posedge i_clk) begin
    check_segment_ahead_r <= check_segment_table[check_ahead_row];
    check_segment_r[0] <= check_segment_ahead_r;
    for (int cycle = 1; cycle <= LAST_CYCLE; cycle++) begin
      check_segment_r[cycle] <= check_segment_r[cycle-1];
    end
  end

  // Flag a packet that read a bucket row or an index outside its partition
  always_comb begin
    check_bucket_outside = 1'b0;
    for (int way = 0; way < EXACT_WAYS; way++) begin
      if (u_exact.read && !check_inside(
              int'(u_exact.bucket[way]),
              int'(check_segment_r[1].exact_base),
              int'(check_segment_r[1].exact_count)
          )) begin
        check_bucket_outside = 1'b1;
      end
    end
    check_index_outside = control_r[3].live && ((stash_hit && !check_inside(
      int'(stash_index), int'(check_segment_r[3].stash_base), int'(check_segment_r[3].stash_count)
    )) || (ternary_hit && !check_inside(
      int'(ternary_index),
      int'(check_segment_r[3].ternary_base),
      int'(check_segment_r[3].ternary_count)
    )));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_outside_r <= '0;
    end else begin
      check_outside_r[2] <= check_bucket_outside;
      check_outside_r[3] <= check_outside_r[2];
      check_outside_r[4] <= check_outside_r[3] || check_index_outside;
      for (int cycle = 5; cycle <= LAST_CYCLE; cycle++) begin
        check_outside_r[cycle] <= check_outside_r[cycle-1];
      end
    end
  end

  for (genvar alu = 0; alu < N_STATEFUL; alu++) begin : g_check_stateful
    assign check_stateful_read_inside[alu] = check_inside(
        int'(stateful_read_addr[alu]),
        int'(check_segment_r[1].stateful[alu].offset),
        int'(check_segment_r[1].stateful[alu].range)
    );
    assign check_stateful_write[alu] = g_stateful[alu].u_stateful.write_valid_r;
    assign check_stateful_write_inside[alu] = check_inside(
        int'(g_stateful[alu].u_stateful.write_addr_r),
        int'(check_segment_r[LAST_CYCLE].stateful[alu].offset),
        int'(check_segment_r[LAST_CYCLE].stateful[alu].range)
    );
  end

  // A bucket row outside is read only by a packet dropped for it in the next cycle
  a_bucket_read_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_exact.read |-> control_r[1].live);
  a_bucket_partition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_bucket_outside |=> control_r[2].live && !control_partition.live &&
                   control_partition.reason == DROP_PARTITION);
  // A stash or ternary hit outside drops the packet, unless a bucket ECC drop comes first
  a_index_partition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_index_outside |-> !control_match.live &&
                   (control_match.reason == DROP_PARTITION || exact_ecc.double_bit));
  a_action_partition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) action_read_r |-> check_action_inside(
      action_row_r,
      int'(check_segment_r[4].exact_base),
      int'(check_segment_r[4].exact_count),
      int'(check_segment_r[4].stash_base),
      int'(check_segment_r[4].stash_count),
      int'(check_segment_r[4].ternary_base),
      int'(check_segment_r[4].ternary_count)
  ));
  // Nothing is read, applied or written for the packet afterwards
  a_outside_no_action_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_outside_r[4] |-> !action_read_r);
  a_outside_no_vliw_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_outside_r[6] |-> !control_r[6].live);
  a_outside_no_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_outside_r[8] |-> !control_stateful.live && stateful_return == '0);
  a_outside_no_stateful_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_outside_r[LAST_CYCLE] && control_r[LAST_CYCLE].valid |->
                   check_stateful_write == '0 && control_r[LAST_CYCLE].drop);
  // A stateful word outside the range is never read or written for a packet
  a_stateful_read_partition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (stateful_read & {N_STATEFUL{control_r[1].valid}}) != '0 |->
                   (stateful_read & ~check_stateful_read_inside) == '0);
  a_stateful_write_partition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   control_r[LAST_CYCLE].valid |->
                   (check_stateful_write & ~check_stateful_write_inside) == '0);
`endif

endmodule
