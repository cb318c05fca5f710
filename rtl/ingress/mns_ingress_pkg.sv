// Ingress types

package mns_ingress_pkg;

  import mns_pkg::*;

  // Classification tables
  localparam int VLAN_ROWS = 4096;
  localparam int VID_W = 12;
  localparam int VNI_ENTRIES = N_VNI_ENTRIES;
  localparam int VNI_W = 24;

  // Protocol constants
  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88a8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86dd;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [15:0] UDP_PORT_VXLAN = 16'd4789;
  localparam logic [15:0] UDP_PORT_GENEVE = 16'd6081;

  // Ethernet header and the possible UDP header positions in the first word
  localparam int ETH_HEADER_BYTES = 14;
  localparam int VLAN_TAG_BYTES = 4;
  localparam int IPV4_MIN_IHL = 5;
  localparam int IPV6_HEADER_WORDS = 10;
  localparam int L4_FIRST_POS = ETH_HEADER_BYTES + 4 * IPV4_MIN_IHL;
  localparam int N_L4_POS = 13;
  localparam int L4_INDEX_W = 4;
  localparam int UDP_HEADER_BYTES = 8;
  localparam int TUNNEL_HEADER_BYTES = 8;
  localparam int TUNNEL_VNI_OFFSET = 4;

  // Word positions within a frame
  localparam int WORD_INDEX_W = 2;
  localparam logic [WORD_INDEX_W-1:0] INDEX_FIRST = 2'd0;
  localparam logic [WORD_INDEX_W-1:0] INDEX_SECOND = 2'd1;
  localparam logic [WORD_INDEX_W-1:0] INDEX_PAYLOAD = 2'd2;
  localparam len_t LEN_SATURATE = {LEN_W{1'b1}};

  // Short packets reserve one header cell up to this length, two above it
  localparam int ONE_CELL_MAX_BYTES = CELL_BYTES - PUSH_MAX_BYTES;

  // ECC event RAM identifier, equal to the resource code
  localparam logic [RAM_ID_W-1:0] RAM_ID_VLAN_MAP = 8'h01;

  // Token buckets, fixed point with TOKEN_FRAC_W fraction bits
  localparam int TOKEN_FRAC_W = 16;
  localparam int RATE_W = 24;
  localparam int BURST_W = 24;
  localparam int TOKEN_W = BURST_W + TOKEN_FRAC_W;
  localparam int LIMIT_W = TOKEN_W + 1;
  localparam int NEED_W = LEN_W + 1;

  // VLAN map and port default row, 7 bits
  typedef struct packed {
    module_id_t module_id;
    logic       valid;
  } map_row_t;

  localparam int MAP_ROW_W = $bits(map_row_t);

  // VNI map row, 32 bits
  typedef struct packed {
    logic [VNI_W-1:0] vni;
    logic             reserved;
    module_id_t       module_id;
    logic             valid;
  } vni_row_t;

  localparam int VNI_ROW_W = $bits(vni_row_t);

  // Reserved UDP port row, 24 bits
  typedef struct packed {
    logic [15:0] port;
    logic [6:0]  reserved;
    logic        enable;
  } reserved_row_t;

  localparam int RESERVED_ROW_W = $bits(reserved_row_t);

  // One token bucket, a 64-bit word of the policer row
  typedef struct packed {
    logic [7:0]         reserved_high;
    logic [BURST_W-1:0] burst;
    logic [RATE_W-1:0]  rate;
    logic [6:0]         reserved_low;
    logic               enable;
  } bucket_cfg_t;

  // Policer row, 128 bits, packet bucket in the low word
  typedef struct packed {
    bucket_cfg_t bytes;
    bucket_cfg_t packets;
  } policer_row_t;

  localparam int POLICER_ROW_W = $bits(policer_row_t);

  // Classification of one frame
  typedef struct packed {
    module_id_t   module_id;
    drop_reason_t reason;
    logic         reserved_hit;
  } class_t;

  // One word slot after the frame tracker
  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic                    cut;
    logic                    stray_event;
    logic [WORD_INDEX_W-1:0] index;
    logic                    long_frame;
    logic                    error;
    logic                    oversize;
    len_t                    length;
    logic [WORD_COUNT_W-1:0] bytes;
    port_t                   port;
    len_t                    cut_length;
    logic                    cut_long;
  } slot_t;

  // Frame state of one port
  typedef enum logic [1:0] {
    PORT_IDLE    = 2'd0,
    PORT_FRAME   = 2'd1,
    PORT_DISCARD = 2'd2
  } port_state_t;

endpackage
