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
  localparam int DEFICIT_W = 20;
  localparam int CREDIT_W = 16;
  typedef logic [QUANTUM_W-1:0] quantum_t;
  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic signed [CORRECTION_W-1:0] correction_t;

  // Payload cell count as carried by enq_t
  localparam int PAYLOAD_CELLS_W = 6;
  typedef logic [PAYLOAD_CELLS_W-1:0] payload_cells_t;
  typedef logic [HEADER_LEN_W-1:0] header_len_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [LANDING_SLOT_W-1:0] landing_slot_t;

  // Packet as the lists hold it. The bank rides here rather than in the
  // descriptor row, so that the launch knows it before the row is read.
  typedef struct packed {
    logic  bank;
    cell_t first_cell;
    len_t  length;
  } entry_t;

  // Descriptor RAM row, indexed by the first header cell
  typedef struct packed {
    logic [BRIDGED_W-1:0] bridged;
    cycle_t               enq_cycle;
    cell_t                header_cell;
    header_len_t          header_len;
    cell_t                payload_head;
    payload_cells_t       payload_cells;
  } desc_row_t;

  // Issued packet waiting for the launch
  typedef struct packed {
    module_id_t    module_id;
    entry_t        entry;
    cycle_t        issue_cycle;
    cell_count_t   usage;
    logic          credit_spent;
    landing_slot_t slot;
  } issue_t;

endpackage
