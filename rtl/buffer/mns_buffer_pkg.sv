// Packet buffer types

package mns_buffer_pkg;

  import mns_pkg::*;

  // Free-list counts per bank
  localparam int BANK_COUNT_W = ROW_W + 1;
  typedef logic [BANK_COUNT_W-1:0] bank_count_t;

  // Cell writers of one cycle, in the order they take banks
  localparam int N_WRITERS = 3;
  localparam int WRITER_HEADER0 = 0;
  localparam int WRITER_HEADER1 = 1;
  localparam int WRITER_PAYLOAD = 2;
  localparam int WRITER_COUNT_W = 2;

  // Read request ports, the egress launch and the output join
  localparam int N_READ_PORTS = 2;
  localparam int READ_PORT_W = 1;
  localparam int READ_PORT_LAUNCH = 0;
  localparam int READ_PORT_JOIN = 1;

  // Payload chain length
  localparam int CHAIN_CELLS_W = 6;
  typedef logic [CHAIN_CELLS_W-1:0] chain_cells_t;

  // Reservation kept through the trim of a long packet
  localparam int TRIM_RETURN_BASE = LONG_RESERVE_CELLS - MAX_HEADER_CELLS;

  // Chain of payload cells to free
  typedef struct packed {
    cell_t        head;
    chain_cells_t cells;
    module_id_t   module_id;
  } chain_t;

  // Single cell to free
  typedef struct packed {
    cell_t      cell_id;
    module_id_t module_id;
  } release_t;

  // Reservation returned to a module
  typedef struct packed {
    logic        valid;
    module_id_t  module_id;
    cell_count_t cells;
  } cell_return_t;

  // Quota row, alpha = 2^(alpha_shift - ALPHA_BIAS)
  localparam int ALPHA_SHIFT_W = 3;
  localparam int ALPHA_BIAS = 4;
  localparam int QUOTA_CELLS_LSB = 0;
  localparam int QUOTA_ALPHA_LSB = 16;
  localparam logic [ALPHA_SHIFT_W-1:0] ALPHA_SHIFT_MAX = '1;

  typedef struct packed {
    logic [ALPHA_SHIFT_W-1:0] alpha_shift;
    cell_count_t              cells;
  } quota_t;

endpackage
