// Egress types

package mns_egress_pkg;
  import mns_pkg::*;

  // Queues and lists
  localparam int N_QUEUES = N_MODULES;
  localparam module_id_t QUEUE_LIMIT = MODULE_W'(N_QUEUES);
  localparam int N_LISTS = 2;
  localparam int PREFETCH_DEPTH = 2;
  localparam int SLOT_W = $clog2(PREFETCH_DEPTH);
  localparam int ALLOC_W = $clog2(PREFETCH_DEPTH + 1);

  // Scheduler
  localparam int QUANTUM_W = 16;
  localparam logic [QUANTUM_W-1:0] QUANTUM_RESET = QUANTUM_W'(2048);
  localparam int DEFICIT_W = 18;
  localparam int CREDIT_W = 16;
  typedef logic [QUANTUM_W-1:0] quantum_t;
  typedef logic [DEFICIT_W-1:0] deficit_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // Cell bytes, 1 to 256
  localparam int CELL_BYTES_W = $clog2(CELL_BYTES + 1);
  typedef logic [CELL_BYTES_W-1:0] cell_bytes_t;

  // Payload cell count as carried by enq_t
  localparam int PAYLOAD_CELLS_W = 6;
  typedef logic [PAYLOAD_CELLS_W-1:0] payload_cells_t;
  typedef logic [HEADER_LEN_W-1:0] header_len_t;

  // Packet as the lists hold it
  typedef struct packed {
    cell_t first_cell;
    len_t  length;
  } entry_t;

  // Descriptor RAM row, indexed by the first header cell
  typedef struct packed {
    cell_t          header_cell;
    header_len_t    header_len;
    cell_t          payload_head;
    payload_cells_t payload_cells;
  } desc_row_t;

  // Scheduled packet
  typedef struct packed {
    module_id_t module_id;
    entry_t     entry;
  } issue_t;

  // Packet handed to the cell reader
  typedef struct packed {
    module_id_t     module_id;
    cell_t          header_cell0;
    cell_t          header_cell1;
    logic           two_headers;
    cell_bytes_t    first_bytes;
    cell_bytes_t    second_bytes;
    cell_t          payload_head;
    payload_cells_t payload_cells;
    cell_bytes_t    last_bytes;
  } packet_t;

  // Read steps of one packet
  typedef enum logic [1:0] {
    STEP_HEADER0 = 2'd0,
    STEP_HEADER1 = 2'd1,
    STEP_PAYLOAD = 2'd2
  } step_t;

  // Tag carried with a cell read
  typedef struct packed {
    port_t       output_port;
    module_id_t  module_id;
    cell_bytes_t bytes;
    logic        last;
    logic        chain;
  } read_tag_t;

  // Cell as the output stream receives it
  typedef struct packed {
    module_id_t        module_id;
    cell_bytes_t       bytes;
    logic              last;
    logic [CELL_W-1:0] data;
  } cell_data_t;

endpackage
