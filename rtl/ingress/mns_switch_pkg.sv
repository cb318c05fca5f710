// Switch port stage types

package mns_switch_pkg;

  import mns_pkg::*;

  // Receive ports, each owning every fourth cycle of the word bus
  localparam int SWITCH_PORTS = N_PORTS_MAX;

  // Beats of a 256-bit port, four to a word
  localparam int BEAT_BYTES = 32;
  localparam int BEAT_W = BEAT_BYTES * 8;
  localparam int BEAT_COUNT_W = 6;
  localparam int LANES = WORD_BYTES / BEAT_BYTES;
  localparam int LANE_W = 2;
  localparam int BYTE_SHIFT_W = 5;

  // Word buffers per port
  localparam int WORD_BUFFERS = 2;

  // tuser bits, as on the NIC port
  localparam int USER_ERROR = 0;
  localparam int USER_START = 1;
  localparam int USER_W = 2;

  typedef struct packed {
    logic                         start;
    logic                         last;
    logic                         error;
    logic [WORD_COUNT_W-1:0]      bytes;
    logic [LANES-1:0][BEAT_W-1:0] data;
  } packed_word_t;

endpackage
