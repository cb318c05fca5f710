// Parser types

package mns_parser_pkg;

  import mns_pkg::*;

  // Program shape
  localparam int N_STATES = N_PARSE_STATES;
  localparam int STATE_W = 4;
  localparam int N_TRANSITIONS = N_PARSE_TRANSITIONS;
  localparam int TRANSITION_W = 5;
  localparam int N_EXTRACTS = LAYOUT_SMALL ? 2 : 8;
  localparam int LOOKAHEAD_W = 16;
  localparam int SHIFT_W = 3;
  localparam int LEN_ADD_W = 9;
  localparam int LEN_CALC_W = 16;

  // Program overlay rows, addressed by {module, bank}
  localparam int PROGRAM_ROWS = 2 * N_MODULES;
  localparam int PROGRAM_ADDR_W = $clog2(PROGRAM_ROWS);

  // Byte position within the window, 256 is the end of the window
  localparam int POS_W = 9;
  localparam int WINDOW_LIMIT = WINDOW_BYTES;

  // RAM identifiers in ECC events match the resource codes
  localparam logic [RAM_ID_W-1:0] RAM_ID_STATE = 8'h10;
  localparam logic [RAM_ID_W-1:0] RAM_ID_TRANSITION = 8'h11;

  // Metadata words filled at egress
  localparam int META_BRIDGED = 2;
  localparam int META_DELAY = 3;
  localparam int META_USAGE = 4;

  typedef logic [STATE_W-1:0] state_t;
  typedef logic [POS_W-1:0] pos_t;

  typedef struct packed {
    offset_t       offset;
    container_id_t container;
    logic          enable;
  } extract_t;

  // State row, lookahead_enable at bit 0
  typedef struct packed {
    extract_t [N_EXTRACTS-1:0] extract;
    header_kind_t              kind;
    logic [LEN_ADD_W-1:0]      len_add;
    logic [SHIFT_W-1:0]        len_shl;
    logic [SHIFT_W-1:0]        len_shr;
    logic [7:0]                len_mask;
    offset_t                   len_offset;
    logic                      len_field;
    offset_t                   lookahead_offset;
    logic                      lookahead_enable;
  } state_row_t;

  // Transition row, valid at bit 0
  typedef struct packed {
    state_t                 next_state;
    logic                   accept;
    logic [LOOKAHEAD_W-1:0] lookahead_mask;
    logic [LOOKAHEAD_W-1:0] lookahead_value;
    state_t                 state_mask;
    state_t                 state_value;
    logic                   valid;
  } transition_row_t;

  localparam int STATE_ROW_W = $bits(state_row_t);
  localparam int TRANSITION_ROW_W = $bits(transition_row_t);
  localparam int STATE_CODE_W = STATE_ROW_W + ecc_bits(STATE_ROW_W);
  localparam int TRANSITION_CODE_W = TRANSITION_ROW_W + ecc_bits(TRANSITION_ROW_W);

  typedef struct packed {
    transition_row_t [N_TRANSITIONS-1:0] transitions;
    state_row_t [N_STATES-1:0]           states;
  } program_t;

  // Offsets of the state a transition leads to
  typedef struct packed {
    offset_t lookahead_offset;
    offset_t len_offset;
  } successor_t;

  typedef successor_t [N_TRANSITIONS-1:0] successors_t;

  // One-hot window byte selects of a parse step
  typedef struct packed {
    logic [WINDOW_BYTES-1:0] lookahead;
    logic [WINDOW_BYTES-1:0] field;
  } window_select_t;

  // Walk status between parse steps. The previous step adds the state's
  // lookahead and length offsets to the start, so a step can select its
  // window bytes straight from flops.
  typedef struct packed {
    logic   active;
    logic   accepted;
    logic   error;
    state_t state;
    pos_t   start;
    pos_t   lookahead_pos;
    pos_t   field_pos;
  } walk_t;

  // Container byte width from its number
  function automatic int container_bytes(container_id_t container);
    int bytes;
    if (container < container_id_t'(FIRST_W)) begin
      bytes = 2;
    end else if (container < container_id_t'(FIRST_D)) begin
      bytes = 4;
    end else begin
      bytes = 8;
    end
    return bytes;
  endfunction

endpackage
