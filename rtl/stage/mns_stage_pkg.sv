// Match-action stage types

package mns_stage_pkg;

  import mns_pkg::*;

  // Key fields, lowest bit first
  localparam int KEY_W = 2 * 16 + 2 * 32 + 2 * 64 + 1;
  localparam int LOOKUP_KEY_W = KEY_W + MODULE_W;
  localparam int KEY_H0_LSB = 0;
  localparam int KEY_H1_LSB = 16;
  localparam int KEY_W0_LSB = 32;
  localparam int KEY_W1_LSB = 64;
  localparam int KEY_D0_LSB = 96;
  localparam int KEY_D1_LSB = 160;
  localparam int KEY_PREDICATE = 224;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [LOOKUP_KEY_W-1:0] lookup_key_t;

  // Word index over the whole vector: H 0-15, W 16-31, D 32-39, M 40-47
  localparam int WORD_SEL_W = 6;
  localparam int N_WORDS = N_H + N_W + N_D + N_M;
  localparam int WORD_FIRST_W = N_H;
  localparam int WORD_FIRST_D = N_H + N_W;
  localparam int WORD_FIRST_M = N_H + N_W + N_D;
  typedef logic [WORD_SEL_W-1:0] word_sel_t;

  // Index widths within each container type, at least one bit
  localparam int H_INDEX_W = N_H > 1 ? $clog2(N_H) : 1;
  localparam int W_INDEX_W = N_W > 1 ? $clog2(N_W) : 1;
  localparam int D_INDEX_W = N_D > 1 ? $clog2(N_D) : 1;
  localparam int M_INDEX_W = N_M > 1 ? $clog2(N_M) : 1;

  // Predicate operations, unsigned
  localparam logic [2:0] PRED_FALSE = 3'd0;
  localparam logic [2:0] PRED_EQ = 3'd1;
  localparam logic [2:0] PRED_NE = 3'd2;
  localparam logic [2:0] PRED_LT = 3'd3;
  localparam logic [2:0] PRED_GE = 3'd4;
  localparam logic [2:0] PRED_GT = 3'd5;
  localparam logic [2:0] PRED_LE = 3'd6;
  localparam logic [2:0] PRED_TRUE = 3'd7;

  // Key extractor row; a 32-bit selector counts W then M, and a selector
  // past the vector's containers reads zero
  typedef struct packed {
    logic [63:0] pred_const;
    logic        pred_b_const;
    word_sel_t   pred_b;
    word_sel_t   pred_a;
    logic [2:0]  pred_op;
    logic [2:0]  d1_sel;
    logic [2:0]  d0_sel;
    logic [4:0]  w1_sel;
    logic [4:0]  w0_sel;
    logic [3:0]  h1_sel;
    logic [3:0]  h0_sel;
  } key_extract_t;

  localparam int KEY_EXTRACT_W = $bits(key_extract_t);

  // Table sizes, cut by LAYOUT_SMALL for layout runs. The key, the vector
  // and the stateful address keep their full widths.
  localparam int N_STATEFUL = 2;
  localparam int EXACT_WAYS = 2;
  localparam int BUCKETS = LAYOUT_SMALL ? 256 : 1024;
  localparam int BUCKET_W = $clog2(BUCKETS);
  localparam int SLOTS = LAYOUT_SMALL ? 2 : 4;
  localparam int SLOT_SEL_W = $clog2(SLOTS);
  localparam int STASH_DEPTH = LAYOUT_SMALL ? 2 : 16;
  localparam int STASH_SEL_W = $clog2(STASH_DEPTH);
  localparam int TERNARY_DEPTH = LAYOUT_SMALL ? 4 : 256;
  localparam int TERNARY_SEL_W = $clog2(TERNARY_DEPTH);
  localparam int STATEFUL_ROWS = LAYOUT_SMALL ? 1024 : STATEFUL_WORDS;
  localparam int STATEFUL_ROW_W = $clog2(STATEFUL_ROWS);

  // Egress stateful rows are numbered on 8,192 words per ALU at every size
  localparam int EGRESS_STATEFUL_ADDR_W = 13;

  // Segment entry as the stage uses it. A row of a smaller table has
  // narrower fields and is zero-extended into this one.
  localparam int STATEFUL_RANGE_W = STATEFUL_ADDR_W + 1;

  typedef struct packed {
    word_sel_t                   container;
    logic [STATEFUL_RANGE_W-1:0] range;
    logic [STATEFUL_ADDR_W-1:0]  offset;
  } stateful_segment_t;

  typedef struct packed {
    stateful_segment_t [N_STATEFUL-1:0] stateful;
    logic [3:0]                         default_action;
    logic [TERNARY_SEL_W:0]             ternary_count;
    logic [TERNARY_SEL_W-1:0]           ternary_base;
    logic [STASH_SEL_W:0]               stash_count;
    logic [STASH_SEL_W-1:0]             stash_base;
    logic [BUCKET_W:0]                  exact_count;
    logic [BUCKET_W-1:0]                exact_base;
  } segment_t;

  localparam int SEGMENT_W = $bits(segment_t);

  // Exact slot and bucket row
  typedef struct packed {
    lookup_key_t key;
    logic        valid;
  } slot_t;

  localparam int SLOT_W = $bits(slot_t);
  localparam int BUCKET_ROW_W = SLOTS * SLOT_W;
  localparam int HASH_W = BUCKET_W;

  // Ternary entry; the module bits are always compared
  typedef struct packed {
    key_t        mask;
    lookup_key_t value;
    logic        valid;
  } ternary_entry_t;

  localparam int TERNARY_ENTRY_W = $bits(ternary_entry_t);

  // Action row
  localparam int ACTION_DATA_W = 128;
  localparam int ACTION_INDEX_W = 4;
  localparam int N_ACTIONS = 16;

  typedef struct packed {
    logic [ACTION_INDEX_W-1:0] index;
    logic [ACTION_DATA_W-1:0]  data;
  } action_row_t;

  localparam int ACTION_ROW_W = $bits(action_row_t);
  localparam int ACTION_STASH_FIRST = EXACT_WAYS * BUCKETS * SLOTS;
  localparam int ACTION_TERNARY_FIRST = ACTION_STASH_FIRST + STASH_DEPTH;
  localparam int ACTION_ROWS = ACTION_TERNARY_FIRST + TERNARY_DEPTH;
  localparam int ACTION_ADDR_W = $clog2(ACTION_ROWS);

  // ALU operations
  localparam int ALU_OP_W = 4;
  localparam logic [ALU_OP_W-1:0] ALU_SET = 4'd1;
  localparam logic [ALU_OP_W-1:0] ALU_ADD = 4'd2;
  localparam logic [ALU_OP_W-1:0] ALU_SUB = 4'd3;
  localparam logic [ALU_OP_W-1:0] ALU_AND = 4'd4;
  localparam logic [ALU_OP_W-1:0] ALU_OR = 4'd5;
  localparam logic [ALU_OP_W-1:0] ALU_XOR = 4'd6;
  localparam logic [ALU_OP_W-1:0] ALU_SHL = 4'd7;
  localparam logic [ALU_OP_W-1:0] ALU_SHR = 4'd8;

  // Operand: container, action data slice or 6-bit immediate
  localparam int OPERAND_W = 7;
  localparam int IMMEDIATE_W = 6;
  localparam int OPERAND_IMMEDIATE_BIT = 6;
  localparam int OPERAND_SLICE_BIT = 5;
  localparam int OPERAND_INDEX_W = 5;
  typedef logic [OPERAND_W-1:0] operand_t;

  typedef struct packed {
    operand_t            b;
    operand_t            a;
    logic [ALU_OP_W-1:0] op;
  } alu_instr_t;

  // Stateful instruction; op zero leaves the stateful ALU idle
  typedef struct packed {
    logic       return_new;
    logic [4:0] dst;
    logic       dst_en;
    operand_t   operand;
    logic [2:0] op;
  } stateful_instr_t;

  // Stateful operations
  localparam logic [2:0] STATEFUL_NONE = 3'd0;
  localparam logic [2:0] STATEFUL_ADD = 3'd1;
  localparam logic [2:0] STATEFUL_SAT_ADD = 3'd2;
  localparam logic [2:0] STATEFUL_MIN = 3'd3;
  localparam logic [2:0] STATEFUL_MAX = 3'd4;
  localparam logic [2:0] STATEFUL_COND_WRITE = 3'd5;
  localparam int FORWARD_DEPTH = 8;

  localparam int N_WRITABLE_M = N_M - 1;

  // M words that an egress action does not write: queueing delay and buffer usage
  localparam int M_EGRESS_DELAY = 3;
  localparam int M_EGRESS_USAGE = 4;
  localparam int N_WIDE = N_W + N_M;

  typedef struct packed {
    alu_instr_t [N_WRITABLE_M-1:0] m;
    alu_instr_t [N_D-1:0]          d;
    alu_instr_t [N_W-1:0]          w;
    alu_instr_t [N_H-1:0]          h;
  } alu_vliw_t;

  typedef struct packed {
    stateful_instr_t [N_STATEFUL-1:0] stateful;
    alu_vliw_t                        alu;
  } vliw_t;

  localparam int VLIW_W = $bits(vliw_t);

  // Operands of every ALU after the crossbar
  typedef struct packed {
    logic [N_WRITABLE_M-1:0][ALU_OP_W-1:0] m_op;
    logic [N_WRITABLE_M-1:0][31:0]         m_a;
    logic [N_WRITABLE_M-1:0][31:0]         m_b;
    logic [N_D-1:0][ALU_OP_W-1:0]          d_op;
    logic [N_D-1:0][63:0]                  d_a;
    logic [N_D-1:0][63:0]                  d_b;
    logic [N_W-1:0][ALU_OP_W-1:0]          w_op;
    logic [N_W-1:0][31:0]                  w_a;
    logic [N_W-1:0][31:0]                  w_b;
    logic [N_H-1:0][ALU_OP_W-1:0]          h_op;
    logic [N_H-1:0][15:0]                  h_a;
    logic [N_H-1:0][15:0]                  h_b;
  } operands_t;
  localparam int OVERLAY_ROWS = N_MODULES * 2;
  localparam int OVERLAY_ADDR_W = MODULE_INDEX_W + 1;
  localparam int VLIW_ROWS = OVERLAY_ROWS * N_ACTIONS;
  localparam int VLIW_ADDR_W = OVERLAY_ADDR_W + ACTION_INDEX_W;

  // Tables written by the configuration bus
  localparam int N_TABLES = 9;
  localparam int TABLE_KEY_EXTRACT = 0;
  localparam int TABLE_KEY_MASK = 1;
  localparam int TABLE_SEGMENT = 2;
  localparam int TABLE_VLIW = 3;
  localparam int TABLE_BUCKET_0 = 4;
  localparam int TABLE_BUCKET_1 = 5;
  localparam int TABLE_STASH = 6;
  localparam int TABLE_TERNARY = 7;
  localparam int TABLE_ACTION = 8;
  localparam int ROW_WIDE_W = BUCKET_ROW_W > VLIW_W ? BUCKET_ROW_W : VLIW_W;
  localparam int ROW_MAX_W = ROW_WIDE_W > TERNARY_ENTRY_W ? ROW_WIDE_W : TERNARY_ENTRY_W;

  // RAM numbers in ECC events, below STAGE_ID
  localparam logic [2:0] RAM_KEY_EXTRACT = 3'd0;
  localparam logic [2:0] RAM_KEY_MASK = 3'd1;
  localparam logic [2:0] RAM_SEGMENT = 3'd2;
  localparam logic [2:0] RAM_BUCKET_0 = 3'd3;
  localparam logic [2:0] RAM_BUCKET_1 = 3'd4;
  localparam logic [2:0] RAM_ACTION = 3'd5;
  localparam logic [2:0] RAM_VLIW = 3'd6;
  localparam logic [2:0] RAM_STATEFUL = 3'd7;
  localparam logic [1:0] RAM_STAGE_TAG = 2'b01;

  // Hit sources
  typedef enum logic [1:0] {
    HIT_NONE    = 2'd0,
    HIT_EXACT   = 2'd1,
    HIT_STASH   = 2'd2,
    HIT_TERNARY = 2'd3
  } hit_kind_t;

  // Error seen by one packet, reported once as it leaves
  typedef struct packed {
    logic                   single_bit;
    logic                   double_bit;
    logic [2:0]             ram;
    logic [CFG_INDEX_W-1:0] row;
  } stage_ecc_t;

  // Merge a read's flags into a packet's error record
  function automatic stage_ecc_t ecc_merge(stage_ecc_t current, logic single_bit, logic double_bit,
                                           logic [2:0] ram, logic [CFG_INDEX_W-1:0] row);
    stage_ecc_t merged;
    merged = current;
    merged.single_bit = current.single_bit || single_bit;
    merged.double_bit = current.double_bit || double_bit;
    if ((double_bit && !current.double_bit) ||
        (single_bit && !current.single_bit && !current.double_bit)) begin
      merged.ram = ram;
      merged.row = row;
    end
    return merged;
  endfunction

  // Read one word of the vector, zero-extended
  function automatic logic [63:0] word_read(hv_t hv, word_sel_t sel);
    logic [         63:0] value;
    logic [W_INDEX_W-1:0] w_index;
    logic [D_INDEX_W-1:0] d_index;
    logic [M_INDEX_W-1:0] m_index;
    value   = '0;
    w_index = W_INDEX_W'(sel - word_sel_t'(WORD_FIRST_W));
    d_index = D_INDEX_W'(sel - word_sel_t'(WORD_FIRST_D));
    m_index = M_INDEX_W'(sel - word_sel_t'(WORD_FIRST_M));
    if (32'(sel) < WORD_FIRST_W) begin
      value = 64'(hv.h[H_INDEX_W'(sel)]);
    end else if (32'(sel) < WORD_FIRST_D) begin
      value = 64'(hv.w[w_index]);
    end else if (32'(sel) < WORD_FIRST_M) begin
      value = hv.d[d_index];
    end else if (32'(sel) < N_WORDS) begin
      value = 64'(hv.m[m_index]);
    end
    return value;
  endfunction

endpackage
