// Configuration controller types

package mns_cfg_pkg;

  import mns_pkg::*;
  import mns_stage_pkg::*;

  // Management record header word
  typedef struct packed {
    logic [3:0]             opcode;
    logic [7:0]             res;
    logic [2:0]             zero_high;
    logic                   egress;
    logic [STAGE_W-1:0]     stage;
    module_id_t             module_id;
    logic                   bank;
    logic [5:0]             zero_mid;
    logic [CFG_INDEX_W-1:0] index;
    logic [10:0]            zero_low;
    logic [4:0]             length;
  } record_header_t;

  localparam int RECORD_WORD_W = 64;
  localparam int RECORD_LENGTH_W = 5;
  localparam int WORD_INDEX_W = 4;

  // Malformed record causes, lowest code checked first
  typedef enum logic [3:0] {
    MGMT_OK              = 4'd0,
    MGMT_BAD_OPCODE      = 4'd1,
    MGMT_RESERVED_BITS   = 4'd2,
    MGMT_BAD_MODULE      = 4'd3,
    MGMT_BAD_RESOURCE    = 4'd4,
    MGMT_BAD_LENGTH      = 4'd5,
    MGMT_BAD_INDEX       = 4'd6,
    MGMT_EARLY_LAST      = 4'd7,
    MGMT_MISSING_LAST    = 4'd8,
    MGMT_START_IN_RECORD = 4'd9,
    MGMT_MISSING_START   = 4'd10,
    MGMT_EGRESS_STAGE    = 4'd11,
    MGMT_BANK_BUSY       = 4'd12
  } mgmt_error_t;

  // Rows of each resource, zero for an unknown code
  localparam int DEPTH_W = CFG_INDEX_W + 1;

  function automatic logic [DEPTH_W-1:0] resource_depth(logic [7:0] res);
    logic [DEPTH_W-1:0] depth;
    case (res)
      RES_VLAN_MAP:      depth = DEPTH_W'(4096);
      RES_VNI_MAP:       depth = DEPTH_W'(N_VNI_ENTRIES);
      RES_PORT_DEFAULT:  depth = DEPTH_W'(4);
      RES_MODULE_ENABLE: depth = DEPTH_W'(1);
      RES_RESERVED_PORT: depth = DEPTH_W'(1);
      RES_POLICER:       depth = DEPTH_W'(1);
      RES_BUFFER_QUOTA:  depth = DEPTH_W'(1);
      RES_DWRR_QUANTUM:  depth = DEPTH_W'(4);
      RES_PARSE_STATE:   depth = DEPTH_W'(N_PARSE_STATES);
      RES_PARSE_TRANS:   depth = DEPTH_W'(N_PARSE_TRANSITIONS);
      RES_KEY_EXTRACT:   depth = DEPTH_W'(1);
      RES_KEY_MASK:      depth = DEPTH_W'(1);
      RES_SEGMENT:       depth = DEPTH_W'(1);
      RES_VLIW:          depth = DEPTH_W'(N_ACTIONS);
      RES_EXACT_BUCKET:  depth = DEPTH_W'(EXACT_WAYS * BUCKETS);
      RES_STASH:         depth = DEPTH_W'(STASH_DEPTH);
      RES_TERNARY:       depth = DEPTH_W'(TERNARY_DEPTH);
      RES_ACTION:        depth = DEPTH_W'(ACTION_ROWS);
      RES_STATEFUL:      depth = DEPTH_W'(N_STATEFUL * STATEFUL_WORDS);
      RES_DEPARSE:       depth = DEPTH_W'(1);
      default:           depth = '0;
    endcase
    return depth;
  endfunction

  // Egress table sizes, each capped by the reduced ingress size under MNS_LAYOUT_SMALL
  localparam int EGRESS_BUCKETS = BUCKETS < 256 ? BUCKETS : 256;
  localparam int EGRESS_BUCKET_W = $clog2(EGRESS_BUCKETS);
  localparam int EGRESS_STASH = STASH_DEPTH < 16 ? STASH_DEPTH : 16;
  localparam int EGRESS_STASH_SEL_W = $clog2(EGRESS_STASH);
  localparam int EGRESS_TERNARY = TERNARY_DEPTH < 64 ? TERNARY_DEPTH : 64;
  localparam int EGRESS_TERNARY_SEL_W = $clog2(EGRESS_TERNARY);
  localparam int EGRESS_ACTION_STASH_FIRST = EXACT_WAYS * EGRESS_BUCKETS * SLOTS;
  localparam int EGRESS_ACTION_TERNARY_FIRST = EGRESS_ACTION_STASH_FIRST + EGRESS_STASH;
  localparam int EGRESS_ACTION_ROWS = EGRESS_ACTION_TERNARY_FIRST + EGRESS_TERNARY;
  localparam int EGRESS_STATEFUL_WORDS = 8192;
  localparam int EGRESS_STATEFUL_ROWS = STATEFUL_ROWS < EGRESS_STATEFUL_WORDS ?
      STATEFUL_ROWS : EGRESS_STATEFUL_WORDS;
  localparam int EGRESS_STATEFUL_ROW_W = $clog2(EGRESS_STATEFUL_ROWS);
  localparam int EGRESS_STAGE_CLASS_FIRST = 3;

  // Rows of each egress resource, zero for a code that has no egress table
  function automatic logic [DEPTH_W-1:0] egress_resource_depth(logic [7:0] res);
    logic [DEPTH_W-1:0] depth;
    case (res)
      RES_MODULE_ENABLE: depth = DEPTH_W'(1);
      RES_PARSE_STATE:   depth = DEPTH_W'(N_PARSE_STATES);
      RES_PARSE_TRANS:   depth = DEPTH_W'(N_PARSE_TRANSITIONS);
      RES_KEY_EXTRACT:   depth = DEPTH_W'(1);
      RES_KEY_MASK:      depth = DEPTH_W'(1);
      RES_SEGMENT:       depth = DEPTH_W'(1);
      RES_VLIW:          depth = DEPTH_W'(N_ACTIONS);
      RES_EXACT_BUCKET:  depth = DEPTH_W'(EXACT_WAYS * EGRESS_BUCKETS);
      RES_STASH:         depth = DEPTH_W'(EGRESS_STASH);
      RES_TERNARY:       depth = DEPTH_W'(EGRESS_TERNARY);
      RES_ACTION:        depth = DEPTH_W'(EGRESS_ACTION_ROWS);
      RES_STATEFUL:      depth = DEPTH_W'(N_STATEFUL * EGRESS_STATEFUL_WORDS);
      RES_DEPARSE:       depth = DEPTH_W'(1);
      default:           depth = '0;
    endcase
    return depth;
  endfunction

  // Egress segment entry, each field as wide as the egress sizes need
  typedef struct packed {
    logic [WORD_SEL_W-1:0]            container;
    logic [EGRESS_STATEFUL_ROW_W:0]   range;
    logic [EGRESS_STATEFUL_ROW_W-1:0] offset;
  } egress_stateful_segment_t;

  typedef struct packed {
    egress_stateful_segment_t [N_STATEFUL-1:0] stateful;
    logic [3:0]                                default_action;
    logic [EGRESS_TERNARY_SEL_W:0]             ternary_count;
    logic [EGRESS_TERNARY_SEL_W-1:0]           ternary_base;
    logic [EGRESS_STASH_SEL_W:0]               stash_count;
    logic [EGRESS_STASH_SEL_W-1:0]             stash_base;
    logic [EGRESS_BUCKET_W:0]                  exact_count;
    logic [EGRESS_BUCKET_W-1:0]                exact_base;
  } egress_segment_t;

  localparam int EGRESS_SEGMENT_W = $bits(egress_segment_t);

  // Sequencing delays in cycles
  localparam int PIPE_DRAIN = T_AHEAD + INGRESS_LATENCY + PARSER_LATENCY +
      N_STAGES * STAGE_LATENCY + DEPARSER_LATENCY;
  localparam int DRAIN_W = $clog2(PIPE_DRAIN + 1);
  localparam int CFG_WRITE_SETTLE = 2;
  localparam int SETTLE_W = 2;

  // Counter layout per module
  localparam int N_COUNTERS = 27;
  localparam int COUNTER_INDEX_W = 5;
  localparam int COUNTER_W = 64;
  localparam int CTR_RX_PACKETS = 0;
  localparam int CTR_RX_BYTES = 1;
  localparam int CTR_TX_PACKETS = 2;
  localparam int CTR_TX_BYTES = 3;
  localparam int CTR_DROP_BASE = 3;
  localparam int FIRST_INGRESS_REASON = 1;
  localparam int N_INGRESS_REASONS = 11;
  localparam int FIRST_PIPE_REASON = 12;
  localparam int N_PIPE_REASONS = 6;
  localparam int ECC_REASON = 15;
  localparam int CTR_FIRST_INGRESS_DROP = CTR_DROP_BASE + FIRST_INGRESS_REASON;
  localparam int CTR_FIRST_PIPE_DROP = CTR_DROP_BASE + FIRST_PIPE_REASON;
  localparam int CTR_FIRST_EGRESS_DROP = CTR_FIRST_PIPE_DROP + N_PIPE_REASONS;
  localparam int N_EGRESS_REASONS = 6;
  localparam int EGRESS_RELOAD_REASON = 3;
  localparam int FIRST_EGRESS_PIPE_REASON = 12;
  localparam int LAST_EGRESS_PIPE_REASON = 16;

  // Interrupt causes
  localparam int IRQ_COMMIT_DONE = 0;
  localparam int IRQ_ECC_DOUBLE = 1;
  localparam int IRQ_ECC_CORRECTED = 2;
  localparam int IRQ_MGMT_ERROR = 3;
  localparam int IRQ_SYNC = 4;
  localparam int IRQ_SCRUB_PASS = 5;
  localparam int N_IRQ = 6;

  // Register offsets
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIL_STRB_W = AXIL_DATA_W / 8;

  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONTROL = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT_DONE_LO = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT_DONE_HI = 16'h001C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_DOUBLE_LO = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_DOUBLE_HI = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_CORRECTED = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_LOG = 16'h002C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_INJECT = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] REG_MGMT_ERROR_COUNT = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] REG_MGMT_ERROR_HEADER_LO = 16'h0038;
  localparam logic [AXIL_ADDR_W-1:0] REG_MGMT_ERROR_HEADER_HI = 16'h003C;
  localparam logic [AXIL_ADDR_W-1:0] REG_MGMT_ERROR_CAUSE = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] REG_SYNC_COUNT = 16'h0044;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUFFER_FREE = 16'h0048;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUFFER_RESERVED = 16'h004C;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUFFER_HELD = 16'h0050;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACTIVE_BANK_LO = 16'h0054;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACTIVE_BANK_HI = 16'h0058;
  localparam logic [AXIL_ADDR_W-1:0] REG_DROP_MODE_LO = 16'h005C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DROP_MODE_HI = 16'h0060;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT_PENDING_LO = 16'h0064;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT_PENDING_HI = 16'h0068;
  localparam logic [AXIL_ADDR_W-1:0] REG_BANK_HOLD_LIMIT = 16'h006C;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTER_BASE = 16'h1000;

  localparam int COUNTER_MODULE_SHIFT = 8;
  localparam int COUNTER_INDEX_SHIFT = 3;

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h4D4E_5352;
  localparam logic [AXIL_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Register fields
  localparam int CONTROL_MGMT_PAUSE = 0;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_BUSY = 1;
  localparam int INJECT_RES_LSB = 0;
  localparam int INJECT_STAGE_LSB = 8;
  localparam int INJECT_EGRESS = 11;
  localparam int INJECT_SINGLE = 16;
  localparam int INJECT_DOUBLE = 17;
  localparam int INJECT_ARM = 31;

  // Scrubber registers and fields
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_CONTROL = 16'h0080;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_INTERVAL = 16'h0084;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_SELECT = 16'h0088;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_ROW_LIMIT = 16'h008C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_STATUS = 16'h0090;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_PASS_COUNT = 16'h0094;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_PASS_CYCLES = 16'h0098;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_LAST = 16'h009C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_CORRECTED = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_UNCORRECTABLE = 16'h0140;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_EGRESS_SELECT = 16'h00A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_EGRESS_CORRECTED = 16'h0180;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_EGRESS_UNCORRECTABLE = 16'h01C0;
  localparam logic [31:0] SCRUB_EGRESS_SELECT_RESET = 32'h000F_03FE;
  localparam int SCRUB_STATUS_ACTIVE = 0;
  localparam int SCRUB_STATUS_OWNER = 1;
  localparam int SCRUB_STATUS_CLASS_LSB = 16;
  localparam int SCRUB_STATUS_STAGE_LSB = 20;
  localparam int SCRUB_STATUS_EGRESS = 23;
  localparam int SCRUB_LAST_CLASS_LSB = 16;
  localparam int SCRUB_LAST_STAGE_LSB = 20;
  localparam int SCRUB_LAST_MODULE_LSB = 23;
  localparam int SCRUB_LAST_DOUBLE = 29;
  localparam int SCRUB_LAST_EGRESS = 30;
  localparam int SCRUB_LAST_VALID = 31;
  localparam int SCRUB_INTERVAL_RESET = 64;
  localparam int SCRUB_INTERVAL_MIN = 16;

  // A stateful result reaches the stages' ECC reports well inside the drain
  localparam int SCRUB_STATEFUL_WAIT = 112;

  // Scrubber register addresses, each a word
  function automatic logic scrub_address(logic [AXIL_ADDR_W-1:2] addr);
    logic [AXIL_ADDR_W-1:0] byte_addr;
    byte_addr = {addr, 2'b00};
    return (byte_addr >= REG_SCRUB_CONTROL && byte_addr <= REG_SCRUB_LAST) ||
        byte_addr == REG_SCRUB_EGRESS_SELECT ||
        (byte_addr >= REG_SCRUB_CORRECTED &&
         byte_addr < REG_SCRUB_CORRECTED + AXIL_ADDR_W'(4 * N_SCRUB_CLASSES)) ||
        (byte_addr >= REG_SCRUB_UNCORRECTABLE &&
         byte_addr < REG_SCRUB_UNCORRECTABLE + AXIL_ADDR_W'(4 * N_SCRUB_CLASSES)) ||
        (byte_addr > REG_SCRUB_EGRESS_CORRECTED &&
         byte_addr < REG_SCRUB_EGRESS_CORRECTED + AXIL_ADDR_W'(4 * N_SCRUB_CLASSES)) ||
        (byte_addr > REG_SCRUB_EGRESS_UNCORRECTABLE &&
         byte_addr < REG_SCRUB_EGRESS_UNCORRECTABLE + AXIL_ADDR_W'(4 * N_SCRUB_CLASSES));
  endfunction

  // A stage of either pipeline reports the result of a stateful scrub slot
  // with no module, any stage
  function automatic logic ecc_is_stateful_scrub(logic module_valid, logic [RAM_ID_W-1:0] ram);
    logic [RAM_ID_W-1:0] stage_blind;
    stage_blind = ram & ~(RAM_ID_W'((1 << STAGE_W) - 1) << 3) & ~RAM_EGRESS;
    return !module_valid &&
        stage_blind == {mns_stage_pkg::RAM_STAGE_TAG, STAGE_W'(0), mns_stage_pkg::RAM_STATEFUL};
  endfunction

  typedef struct packed {
    logic                   valid;
    logic                   module_valid;
    module_id_t             module_id;
    logic [RAM_ID_W-1:0]    ram;
    logic [CFG_INDEX_W-1:0] row;
  } ecc_log_t;

  typedef enum logic [1:0] {
    AXIL_OKAY   = 2'b00,
    AXIL_SLVERR = 2'b10
  } axil_resp_t;

endpackage
