// Deparser types

package mns_deparser_pkg;

  import mns_pkg::*;

  // Program overlay, one row per module and bank
  localparam int PROGRAM_ROWS = N_MODULES * 2;
  localparam int PROGRAM_ADDR_W = $clog2(PROGRAM_ROWS);
  localparam int N_FIELDS = LAYOUT_SMALL ? 2 : 8;
  localparam int TEMPLATE_BYTES = PUSH_MAX_BYTES;
  localparam int TEMPLATE_OFFSET_W = $clog2(TEMPLATE_BYTES);
  localparam int PUSH_LEN_W = $clog2(TEMPLATE_BYTES + 1);
  localparam logic [RAM_ID_W-1:0] RAM_ID_PROGRAM = 8'h30;

  // Metadata word carried to the egress descriptor as the bridged word
  localparam int BRIDGED_WORD = 7;

  typedef struct packed {
    logic [TEMPLATE_OFFSET_W-1:0] offset;
    container_id_t                source;
    logic                         enable;
  } field_t;

  typedef struct packed {
    field_t [N_FIELDS-1:0]          field;
    logic [TEMPLATE_OFFSET_W-1:0]   udp_offset;
    logic                           udp_enable;
    logic [TEMPLATE_OFFSET_W-1:0]   ipv4_offset;
    logic                           ipv4_enable;
    logic [PUSH_LEN_W-1:0]          push_len;
    logic [TEMPLATE_BYTES-1:0][7:0] template_bytes;
  } program_t;

  localparam int PROGRAM_ROW_W = $bits(program_t);
  localparam int PROGRAM_CODE_W = PROGRAM_ROW_W + ecc_bits(PROGRAM_ROW_W);

  // M1 egress port field, wide enough to name a port that does not exist
  localparam int M1_EGRESS_PORT_W = 8;

  // Container bytes flattened in mns_pkg numbering, H then W then D
  localparam int CONTAINER_BYTES = N_H * 2 + N_W * 4 + N_D * 8;
  localparam int CONTAINER_BYTE_INDEX_W = $clog2(CONTAINER_BYTES);
  localparam int MAX_CONTAINER_BYTES = 8;

  function automatic int container_width(int container);
    int width;
    if (container < FIRST_W) begin
      width = 2;
    end else if (container < FIRST_D) begin
      width = 4;
    end else begin
      width = 8;
    end
    return width;
  endfunction

  function automatic int container_base(int container);
    int base;
    if (container < FIRST_W) begin
      base = 2 * container;
    end else if (container < FIRST_D) begin
      base = 2 * N_H + 4 * (container - FIRST_W);
    end else begin
      base = 2 * N_H + 4 * N_W + 8 * (container - FIRST_D);
    end
    return base;
  endfunction

  // Checksum words of the window
  localparam int WINDOW_WORDS = WINDOW_BYTES / 2;
  localparam int WORD_INDEX_W = $clog2(WINDOW_WORDS + 1);
  localparam int PREFIX_W = 24;
  localparam int TOTAL_W = 32;

  // Checksum field offsets within their headers
  localparam int IPV4_CHECKSUM_OFFSET = 10;
  localparam int IPV4_TOTAL_LEN_OFFSET = 2;
  localparam int IPV4_ADDR_OFFSET = 12;
  localparam int IPV4_ADDR_END = 20;
  localparam int IPV4_MIN_LEN = 20;
  localparam int IPV6_ADDR_OFFSET = 8;
  localparam int IPV6_ADDR_END = 40;
  localparam int TCP_CHECKSUM_OFFSET = 16;
  localparam int UDP_CHECKSUM_OFFSET = 6;
  localparam int UDP_LEN_OFFSET = 4;

  // Checksum slot tag carried with each window byte
  typedef struct packed {
    logic                             valid;
    logic [$clog2(N_PARSE_STEPS)-1:0] header;
    logic                             high;
  } checksum_tag_t;

endpackage
