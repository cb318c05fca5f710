// Landing buffer types

package mns_landing_pkg;
  import mns_pkg::*;

  // Header of up to 320 bytes, as the egress deparser writes it
  localparam int HEADER_W = HEADER_MAX_BYTES * 8;
  typedef logic [HEADER_LEN_W-1:0] header_len_t;

  // Bytes of one piece of a packet: a landed header (1 to 320) or a cell (1 to 256)
  localparam int PIECE_BYTES_W = $clog2(HEADER_MAX_BYTES + 1);
  typedef logic [PIECE_BYTES_W-1:0] piece_bytes_t;

  // Cell bytes, 1 to 256
  localparam int CELL_BYTES_W = $clog2(CELL_BYTES + 1);
  typedef logic [CELL_BYTES_W-1:0] cell_bytes_t;

  // Payload cell count as carried by the descriptor
  localparam int PAYLOAD_CELLS_W = 6;
  typedef logic [PAYLOAD_CELLS_W-1:0] payload_cells_t;

  // Landing RAM row
  typedef struct packed {
    logic [HEADER_W-1:0] header;
    header_len_t         header_len;
    logic                dropped;
    module_id_t          module_id;
    header_len_t         enq_header_len;
    cell_t               header_cell1;
    cell_t               payload_head;
    payload_cells_t      payload_cells;
    len_t                length;
    len_t                landed_len;
  } slot_row_t;

  // Packet handed to the cell reader
  typedef struct packed {
    module_id_t     module_id;
    logic           two_headers;
    cell_t          header_cell1;
    cell_bytes_t    second_bytes;
    cell_t          payload_head;
    payload_cells_t payload_cells;
    cell_bytes_t    last_bytes;
  } packet_t;

  // Read steps of one packet
  typedef enum logic {
    STEP_HEADER1 = 1'b0,
    STEP_PAYLOAD = 1'b1
  } step_t;

  // Tag carried with a cell read
  typedef struct packed {
    port_t       output_port;
    cell_bytes_t bytes;
    logic        last;
    logic        chain;
  } read_tag_t;

  // Cell as the output stream receives it
  typedef struct packed {
    cell_bytes_t       bytes;
    logic              last;
    logic [CELL_W-1:0] data;
  } cell_data_t;

  // Landed header as the output stream receives it
  typedef struct packed {
    module_id_t   module_id;
    logic         discard;
    logic         has_cells;
    piece_bytes_t bytes;
    len_t         landed_len;
  } header_tag_t;

  // Last beat of a packet, sent or discarded
  typedef struct packed {
    logic       valid;
    logic       discard;
    module_id_t module_id;
    len_t       length;
  } packet_end_t;

endpackage
