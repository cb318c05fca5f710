// Minas-RMT shared types

package mns_pkg;

  // Layout size. MNS_LAYOUT_SMALL cuts the modules, the buffer cells, the
  // containers, the parse steps and the larger tables for layout runs alone.
  // Bus widths, pipeline depth and the RAM macro mapping stay as in the full
  // build.
`ifdef MNS_LAYOUT_SMALL
  localparam bit LAYOUT_SMALL = 1'b1;
`else
  localparam bit LAYOUT_SMALL = 1'b0;
`endif

  // Modules
  localparam int N_TENANTS = LAYOUT_SMALL ? 2 : 32;
  localparam int N_MODULES = N_TENANTS + 1;
  localparam int OPERATOR_MODULE = N_TENANTS;
  localparam int MODULE_W = 6;
  typedef logic [MODULE_W-1:0] module_id_t;

  // Index of a per-module table. It is narrower than a module ID only at the
  // reduced sizes, and every ID is range-checked before it indexes a table.
  localparam int MODULE_INDEX_W = $clog2(N_MODULES);
  typedef logic [MODULE_INDEX_W-1:0] module_index_t;

  // Pipeline shape
  localparam int N_STAGES = 8;
  localparam int STAGE_W = 3;
  localparam int T_AHEAD = 2;
  // The module reaches a stage or the deparser one cycle earlier than it
  // reaches the parser, so they can register it before their overlay reads
  localparam int T_AHEAD_STAGE = T_AHEAD + 1;
  localparam int INGRESS_LATENCY = 5;
  localparam int PARSER_LATENCY = 11;
  localparam int STAGE_LATENCY = 10;
  localparam int DEPARSER_LATENCY = 7;
  localparam int HEADER_WRITE_LATENCY = 3;

  // Egress pipeline
  localparam int N_EGRESS_STAGES = 4;
  localparam int EGRESS_STAGE_W = 2;
  localparam int LANDING_SLOTS = 128;
  localparam int LANDING_SLOT_W = 7;
  localparam int EGRESS_LANDING_LATENCY = 61;
  localparam int ISSUE_FIFO_DEPTH = 4;
  localparam int CYCLE_W = 32;
  localparam int BRIDGED_W = 32;
  localparam int CORRECTION_W = 10;
  localparam int BANK_HOLD_LIMIT_W = 20;
  localparam int BANK_HOLD_LIMIT_RESET = 4096;
  localparam int PACKET_COUNT_W = 14;

  // Frame limits, stream bytes exclude the FCS
  localparam int FCS_BYTES = 4;
  localparam int MIN_FRAME_BYTES = 64;
  localparam int MAX_FRAME_BYTES = 9216;
  localparam int MIN_STREAM_BYTES = MIN_FRAME_BYTES - FCS_BYTES;
  localparam int MAX_STREAM_BYTES = MAX_FRAME_BYTES - FCS_BYTES;
  localparam int LEN_W = 14;
  typedef logic [LEN_W-1:0] len_t;

  // Internal word and header window
  localparam int WORD_BYTES = 128;
  localparam int WORD_W = WORD_BYTES * 8;
  localparam int WORD_COUNT_W = 8;
  localparam int WINDOW_BYTES = 256;
  localparam int WINDOW_W = WINDOW_BYTES * 8;
  localparam int OFFSET_W = 8;
  typedef logic [OFFSET_W-1:0] offset_t;

  // Window length, min(frame length, 256) at ingress and min(header_len,
  // 256) at egress
  localparam int WINDOW_LEN_W = 9;
  typedef logic [WINDOW_LEN_W-1:0] window_len_t;

  // Ports
  localparam int N_PORTS_MAX = 4;
  localparam int PORT_W = 2;
  typedef logic [PORT_W-1:0] port_t;

  typedef struct packed {
    logic                    valid;
    logic                    start;
    logic                    last;
    logic [WORD_COUNT_W-1:0] bytes;
    port_t                   port;
    logic                    error;
    logic [WORD_W-1:0]       data;
  } rx_word_t;

  // Bytes 12 to 15 of the word that a port stage passes on in the next
  // cycle, where an outer VLAN tag sits
  localparam int RX_TAG_POS = 12;
  localparam int RX_TAG_BYTES = 4;

  typedef struct packed {
    logic                      valid;
    logic                      start;
    logic [WORD_COUNT_W-1:0]   bytes;
    logic [RX_TAG_BYTES*8-1:0] tag;
  } rx_head_t;

  // Header vector containers
  localparam int N_H = LAYOUT_SMALL ? 1 : 16;
  localparam int N_W = LAYOUT_SMALL ? 1 : 16;
  localparam int N_D = LAYOUT_SMALL ? 1 : 8;
  localparam int N_M = LAYOUT_SMALL ? 2 : 8;
  localparam int N_CONTAINERS = N_H + N_W + N_D;
  localparam int CONTAINER_W = 6;
  localparam int CONTAINER_INDEX_W = $clog2(N_CONTAINERS);
  typedef logic [CONTAINER_W-1:0] container_id_t;

  localparam int FIRST_H = 0;
  localparam int FIRST_W = FIRST_H + N_H;
  localparam int FIRST_D = FIRST_W + N_W;
  localparam int FIRST_M = FIRST_D + N_D;

  typedef struct packed {
    logic [N_M-1:0][31:0] m;
    logic [N_D-1:0][63:0] d;
    logic [N_W-1:0][31:0] w;
    logic [N_H-1:0][15:0] h;
  } hv_t;

  localparam int HV_W = $bits(hv_t);

  // M0 intrinsic metadata fields
  localparam int M0_LEN_LSB = 0;
  localparam int M0_PORT_LSB = 16;
  localparam int M0_MODULE_LSB = 24;

  // M1 control fields
  localparam int M1_DROP = 0;
  localparam int M1_POP_EN = 1;
  localparam int M1_POP_HDR_LSB = 2;
  localparam int M1_POP_HDR_W = 3;
  localparam int M1_PUSH_EN = 5;
  localparam int M1_EGRESS_PORT_LSB = 8;

  // Drop reasons
  typedef enum logic [4:0] {
    DROP_NONE            = 5'd0,
    DROP_UNCLASSIFIED    = 5'd1,
    DROP_MODULE_DISABLED = 5'd2,
    DROP_MODULE_RELOAD   = 5'd3,
    DROP_RESERVED_PORT   = 5'd4,
    DROP_MAC_ERROR       = 5'd5,
    DROP_RUNT            = 5'd6,
    DROP_OVERSIZE        = 5'd7,
    DROP_PPS_POLICER     = 5'd8,
    DROP_BPS_POLICER     = 5'd9,
    DROP_BUFFER_QUOTA    = 5'd10,
    DROP_BUFFER_FULL     = 5'd11,
    DROP_PARSE_ERROR     = 5'd12,
    DROP_PARTITION       = 5'd13,
    DROP_STATEFUL_RANGE  = 5'd14,
    DROP_ECC             = 5'd15,
    DROP_PROGRAM         = 5'd16,
    DROP_INVALID_PORT    = 5'd17
  } drop_reason_t;

  localparam int N_DROP_REASONS = 18;

  // Packet buffer
  localparam int N_BANKS = 4;
  localparam int BANK_W = 2;
  localparam int BANK_ROWS = LAYOUT_SMALL ? 256 : 2048;
  localparam int ROW_W = $clog2(BANK_ROWS);
  localparam int N_CELLS = N_BANKS * BANK_ROWS;
  localparam int CELL_BYTES = 256;
  localparam int CELL_W = CELL_BYTES * 8;
  localparam int CELL_ID_W = BANK_W + ROW_W;
  localparam int MAX_PAYLOAD_CELLS = 35;
  localparam int MAX_HEADER_CELLS = 2;
  localparam int LONG_RESERVE_CELLS = MAX_PAYLOAD_CELLS + MAX_HEADER_CELLS;
  localparam int CELL_COUNT_W = 14;
  localparam int PUSH_MAX_BYTES = 64;
  localparam int HEADER_MAX_BYTES = WINDOW_BYTES + PUSH_MAX_BYTES;
  localparam int HEADER_LEN_W = 9;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } cell_t;

  typedef logic [CELL_COUNT_W-1:0] cell_count_t;

  localparam int BUFFER_READ_LATENCY = 2;

  typedef enum logic [1:0] {
    ADMIT_OK    = 2'd0,
    ADMIT_QUOTA = 2'd1,
    ADMIT_FULL  = 2'd2
  } admit_result_t;

  // Admission result carried with a launched packet
  typedef struct packed {
    cell_t      payload_head;
    logic [5:0] payload_cells;
    logic [1:0] header_cells;
    len_t       length;
    port_t      in_port;
  } desc_t;

  // Egress queue entry from the header writer
  typedef struct packed {
    logic                    bank;
    logic [BRIDGED_W-1:0]    bridged;
    module_id_t              module_id;
    port_t                   port;
    cell_t [1:0]             header_cell;
    logic [HEADER_LEN_W-1:0] header_len;
    cell_t                   payload_head;
    logic [5:0]              payload_cells;
    len_t                    length;
  } enq_t;

  // Header cache slot
  localparam int HC_DEPTH = 128;
  localparam int HC_SLOT_W = 7;
  typedef logic [HC_SLOT_W-1:0] hc_slot_t;

  // Parse record kept in the header cache
  localparam int N_PARSE_STEPS = LAYOUT_SMALL ? 2 : 8;
  localparam int HEADER_SPAN_W = 9;

  typedef enum logic [2:0] {
    HDR_OTHER = 3'd0,
    HDR_IPV4  = 3'd1,
    HDR_IPV6  = 3'd2,
    HDR_TCP   = 3'd3,
    HDR_UDP   = 3'd4
  } header_kind_t;

  typedef struct packed {
    logic [N_CONTAINERS-1:0][OFFSET_W-1:0]       offset;
    logic [N_PARSE_STEPS-1:0]                    header_valid;
    offset_t [N_PARSE_STEPS-1:0]                 header_start;
    logic [N_PARSE_STEPS-1:0][HEADER_SPAN_W-1:0] header_len;
    header_kind_t [N_PARSE_STEPS-1:0]            header_kind;
  } parse_record_t;

  // Module and bank sent T_AHEAD or T_AHEAD_STAGE cycles before the vector.
  // A unit reads no overlay for a bypassed packet.
  typedef struct packed {
    logic       bypass;
    logic       valid;
    module_id_t module_id;
    logic       bank;
  } ahead_t;

  // Stateful maintenance slot
  localparam int STATEFUL_WORDS = 32768;
  localparam int STATEFUL_ADDR_W = 15;

  typedef enum logic [1:0] {
    MAINT_NONE  = 2'd0,
    MAINT_WRITE = 2'd1,
    MAINT_SCRUB = 2'd2
  } maint_op_t;

  typedef struct packed {
    maint_op_t                  op;
    logic [STAGE_W-1:0]         stage;
    logic                       alu;
    logic [STATEFUL_ADDR_W-1:0] addr;
    logic [31:0]                data;
    logic                       inject_single;
    logic                       inject_double;
  } maint_t;

  // Fields of an egress packet carried to its landing slot, zero at ingress
  typedef struct packed {
    port_t                     out_port;
    logic [LANDING_SLOT_W-1:0] slot;
    logic [HEADER_LEN_W-1:0]   header_len;
    cell_t                     header_cell1;
    logic                      credit_spent;
  } egress_desc_t;

  // Egress metadata for M2 to M4
  typedef struct packed {
    logic [BRIDGED_W-1:0] bridged;
    logic [CYCLE_W-1:0]   delay;
    cell_count_t          usage;
  } egress_meta_t;

  // Sideband travelling with the vector. The new fields sit in the top bits
  // and are zero at ingress.
  typedef struct packed {
    logic                    bypass;
    egress_desc_t            egress_desc;
    logic                    valid;
    module_id_t              module_id;
    logic                    bank;
    hc_slot_t                slot;
    desc_t                   desc;
    logic                    drop;
    drop_reason_t            reason;
    logic [N_CONTAINERS-1:0] extracted;
    logic [N_CONTAINERS-1:0] written;
    maint_t                  maint;
  } hv_side_t;

  // Table sizes that the management decoder also checks
  localparam int N_VNI_ENTRIES = LAYOUT_SMALL ? 4 : 64;
  localparam int N_PARSE_STATES = LAYOUT_SMALL ? 2 : 16;
  localparam int N_PARSE_TRANSITIONS = LAYOUT_SMALL ? 4 : 32;

  // Configuration resources
  typedef enum logic [7:0] {
    RES_NONE          = 8'h00,
    RES_VLAN_MAP      = 8'h01,
    RES_VNI_MAP       = 8'h02,
    RES_PORT_DEFAULT  = 8'h03,
    RES_MODULE_ENABLE = 8'h04,
    RES_RESERVED_PORT = 8'h05,
    RES_POLICER       = 8'h06,
    RES_BUFFER_QUOTA  = 8'h07,
    RES_DWRR_QUANTUM  = 8'h08,
    RES_PARSE_STATE   = 8'h10,
    RES_PARSE_TRANS   = 8'h11,
    RES_KEY_EXTRACT   = 8'h20,
    RES_KEY_MASK      = 8'h21,
    RES_SEGMENT       = 8'h22,
    RES_VLIW          = 8'h23,
    RES_EXACT_BUCKET  = 8'h24,
    RES_STASH         = 8'h25,
    RES_TERNARY       = 8'h26,
    RES_ACTION        = 8'h27,
    RES_STATEFUL      = 8'h28,
    RES_DEPARSE       = 8'h30
  } cfg_res_t;

  typedef enum logic [3:0] {
    OP_WRITE    = 4'd1,
    OP_COMMIT   = 4'd2,
    OP_DROP_ON  = 4'd3,
    OP_DROP_OFF = 4'd4,
    OP_SYNC     = 4'd5
  } cfg_op_t;

  localparam int CFG_DATA_W = 1024;
  localparam int CFG_INDEX_W = 16;
  localparam int CFG_WORDS_MAX = CFG_DATA_W / 64;

  typedef struct packed {
    logic                   egress;
    logic                   valid;
    cfg_res_t               res;
    logic [STAGE_W-1:0]     stage;
    module_id_t             module_id;
    logic                   bank;
    logic [CFG_INDEX_W-1:0] index;
    logic                   inject_single;
    logic                   inject_double;
    logic [CFG_DATA_W-1:0]  data;
  } cfg_wr_t;

  // Scrubber RAM classes, in the order of a pass
  typedef enum logic [3:0] {
    SCRUB_VLAN_MAP    = 4'd0,
    SCRUB_PARSER      = 4'd1,
    SCRUB_DEPARSER    = 4'd2,
    SCRUB_KEY_EXTRACT = 4'd3,
    SCRUB_KEY_MASK    = 4'd4,
    SCRUB_SEGMENT     = 4'd5,
    SCRUB_VLIW        = 4'd6,
    SCRUB_BUCKET      = 4'd7,
    SCRUB_ACTION      = 4'd8,
    SCRUB_STATEFUL    = 4'd9
  } scrub_class_t;

  localparam int N_SCRUB_CLASSES = 10;
  localparam int SCRUB_DATA_W = 128;

  // Scrub bus, one request at a time
  typedef struct packed {
    logic                   egress;
    logic                   valid;
    scrub_class_t           ram_class;
    logic [STAGE_W-1:0]     stage;
    logic [CFG_INDEX_W-1:0] row;
  } scrub_req_t;

  typedef struct packed {
    logic                    valid;
    logic                    single_bit;
    logic                    double_bit;
    logic [SCRUB_DATA_W-1:0] data;
  } scrub_rsp_t;

  // Counter and error events
  typedef struct packed {
    logic       valid;
    module_id_t module_id;
    len_t       bytes;
  } count_ev_t;

  typedef struct packed {
    logic         valid;
    module_id_t   module_id;
    drop_reason_t reason;
  } drop_ev_t;

  localparam int RAM_ID_W = 8;

  // An egress RAM has the number of its ingress counterpart with this bit set
  localparam logic [RAM_ID_W-1:0] RAM_EGRESS = 8'h80;

  // Bank count events, per module and bank
  typedef struct packed {
    logic       valid;
    module_id_t module_id;
    logic       bank;
  } bank_ev_t;

  // Landing of an egress header: deficit correction and credit give-back
  typedef struct packed {
    logic                           valid;
    port_t                          out_port;
    module_id_t                     module_id;
    logic signed [CORRECTION_W-1:0] correction;
    logic                           credit;
  } land_ev_t;

  typedef struct packed {
    logic                   single_bit;
    logic                   double_bit;
    module_id_t             module_id;
    logic                   module_valid;
    logic [RAM_ID_W-1:0]    ram;
    logic [CFG_INDEX_W-1:0] row;
  } ecc_ev_t;

  // Extended Hamming check bits for a data width
  function automatic int ecc_bits(int data_w);
    int p;
    p = 1;
    while ((1 << p) < data_w + p + 1) begin
      p++;
    end
    return p + 1;
  endfunction

  // Register-file macros of the two-port RAM wrapper, area in 0.01 um2
  localparam int N_RAM_MACROS = 3;
  localparam int RAM_MACRO_DEPTH[N_RAM_MACROS] = '{32, 64, 128};
  localparam int RAM_MACRO_WIDTH[N_RAM_MACROS] = '{46, 64, 64};
  localparam int RAM_MACRO_AREA[N_RAM_MACROS] = '{10214, 23408, 28090};

  // Pick the macro that tiles an array in the least area
  function automatic int ram_macro(int depth, int width);
    int best;
    longint best_area;
    longint area;
    int tiles;
    best = 0;
    best_area = 0;
    for (int macro = 0; macro < N_RAM_MACROS; macro++) begin
      tiles = ((depth + RAM_MACRO_DEPTH[macro] - 1) / RAM_MACRO_DEPTH[macro]) *
          ((width + RAM_MACRO_WIDTH[macro] - 1) / RAM_MACRO_WIDTH[macro]);
      area = longint'(tiles) * longint'(RAM_MACRO_AREA[macro]);
      if (macro == 0 || area < best_area) begin
        best = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Rows of one tile of an array, also when it is built from flops
  function automatic int ram_tile_depth(int depth, int width);
    int tile_depth;
    tile_depth = RAM_MACRO_DEPTH[ram_macro(depth, width)];
    return tile_depth < depth ? tile_depth : depth;
  endfunction

  // Round robin over up to N_PORTS_MAX requesters of which count exist: the
  // first requester at or after the pointer, or the pointer if none asks
  function automatic int round_robin_pick(logic [N_PORTS_MAX-1:0] request, int pointer, int count);
    int   choice;
    int   index;
    logic found;
    choice = pointer;
    found  = 1'b0;
    for (int step = 0; step < N_PORTS_MAX; step++) begin
      index = pointer + step;
      if (index >= count) begin
        index = index - count;
      end
      if (!found && step < count && request[index]) begin
        choice = index;
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  // Pointer after a grant, wrapping at count
  function automatic int round_robin_next(int grant, int count);
    return grant == count - 1 ? 0 : grant + 1;
  endfunction

endpackage
