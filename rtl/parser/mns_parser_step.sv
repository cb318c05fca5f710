// Parse step

module mns_parser_step
  import mns_pkg::*;
  import mns_parser_pkg::*;
#(
    parameter int STEP = 0
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  walk_t                             i_walk,
    input  window_select_t                    i_select,
    input  pos_t                              i_limit,
    input  program_t                          i_program,
    input  successors_t                       i_successors,
    input  logic           [    WINDOW_W-1:0] i_window,
    input  parse_record_t                     i_record,
    input  logic           [N_CONTAINERS-1:0] i_extracted,
    output walk_t                             o_walk,
    output window_select_t                    o_select,
    output parse_record_t                     o_record,
    output logic           [N_CONTAINERS-1:0] o_extracted
);

  localparam int END_W = LEN_CALC_W + 1;
  localparam int SUM_W = POS_W + 1;
  localparam int TREE_LEVELS = $clog2(N_TRANSITIONS);

  typedef struct packed {
    logic       accept;
    state_t     next_state;
    successor_t successor;
  } outcome_t;

  state_row_t                               row;
  logic           [ WINDOW_BYTES-1:0][15:0] window_pairs;
  logic           [  LOOKAHEAD_W-1:0]       lookahead_pair;
  logic           [  LOOKAHEAD_W-1:0]       lookahead;
  logic           [        SUM_W-1:0]       lookahead_end;
  logic           [              7:0]       field;
  logic           [              7:0]       field_shifted;
  logic           [   LEN_CALC_W-1:0]       field_scaled;
  logic           [   LEN_CALC_W-1:0]       field_len;
  logic           [HEADER_SPAN_W-1:0]       header_len;
  logic           [        END_W-1:0]       header_base;
  logic           [        END_W-1:0]       header_end;

  logic                                     start_error;
  logic                                     lookahead_error;
  logic                                     field_error;
  logic                                     header_error;
  logic           [   N_EXTRACTS-1:0]       extract_use;
  logic           [   N_EXTRACTS-1:0]       extract_error;
  pos_t           [   N_EXTRACTS-1:0]       extract_pos;

  logic           [N_TRANSITIONS-1:0]       match;
  outcome_t       [N_TRANSITIONS-1:0]       outcome;
  logic           [N_TRANSITIONS-1:0]       tree_hit        [TREE_LEVELS+1];
  outcome_t       [N_TRANSITIONS-1:0]       tree_outcome    [TREE_LEVELS+1];
  outcome_t                                 taken;
  logic                                     step_error;

  walk_t                                    walk_nxt;
  window_select_t                           select_nxt;
  parse_record_t                            record_nxt;
  logic           [ N_CONTAINERS-1:0]       extracted_nxt;

  assign row = i_program.states[i_walk.state];

  // Pair every window byte with the next one, wrapping inside the window
  for (genvar pos = 0; pos < WINDOW_BYTES; pos++) begin : g_pair
    assign window_pairs[pos] = {i_window[8*pos+:8], i_window[8*((pos+1)%WINDOW_BYTES)+:8]};
  end

  // Select the lookahead pair and the length byte by AND-OR. A binary
  // position would drive some two thousand mux inputs from one flop, which
  // costs more after placement than the one-hot flops do.
  always_comb begin
    lookahead_pair = '0;
    field = '0;
    for (int pos = 0; pos < WINDOW_BYTES; pos++) begin
      lookahead_pair = lookahead_pair | (window_pairs[pos] & {LOOKAHEAD_W{i_select.lookahead[pos]}});
      field = field | (i_window[8*pos+:8] & {8{i_select.field[pos]}});
    end
  end

  // Lookahead, first byte most significant
  assign lookahead = row.lookahead_enable ? lookahead_pair : '0;
  assign lookahead_end = SUM_W'(i_walk.lookahead_pos) + SUM_W'(2);

  // Header length, constant or taken from a field
  assign field_shifted = (field & row.len_mask) >> row.len_shr;
  assign field_scaled = LEN_CALC_W'(field_shifted) << row.len_shl;
  assign field_len = row.len_field ? field_scaled : '0;
  assign header_len = HEADER_SPAN_W'(field_len + LEN_CALC_W'(row.len_add));

  // Add the constant part to the start early, so the field byte meets one adder
  assign header_base = END_W'(i_walk.start) + END_W'(row.len_add);
  assign header_end = header_base + END_W'(field_len);

  // Range checks against the frame and the window
  assign start_error = i_walk.start >= pos_t'(WINDOW_LIMIT);
  assign lookahead_error = row.lookahead_enable && lookahead_end > SUM_W'(i_limit);
  assign field_error = row.len_field && i_walk.field_pos >= i_limit;
  assign header_error = header_end > END_W'(i_limit);

  for (genvar extract = 0; extract < N_EXTRACTS; extract++) begin : g_extract
    extract_t             slot;
    logic     [SUM_W-1:0] slot_end;

    assign slot = row.extract[extract];
    assign extract_use[extract] = slot.enable && slot.container < container_id_t'(N_CONTAINERS);
    assign extract_pos[extract] = i_walk.start + pos_t'(slot.offset);
    assign slot_end = SUM_W'(extract_pos[extract]) + SUM_W'(container_bytes(slot.container));
    assign extract_error[extract] = extract_use[extract] && slot_end > SUM_W'(i_limit);
  end

  // Ternary transitions, lowest index wins
  for (genvar index = 0; index < N_TRANSITIONS; index++) begin : g_match
    transition_row_t entry;

    assign entry = i_program.transitions[index];
    assign match[index] = entry.valid &&
        ((i_walk.state ^ entry.state_value) & entry.state_mask) == '0 &&
        ((lookahead ^ entry.lookahead_value) & entry.lookahead_mask) == '0;
    assign outcome[index] = '{
            accept: entry.accept,
            next_state: entry.next_state,
            successor: i_successors[index]
        };
  end

  // Select by a binary tree, the left branch holds the lower indices
  always_comb begin
    tree_hit[0] = match;
    tree_outcome[0] = outcome;
    for (int level = 0; level < TREE_LEVELS; level++) begin
      tree_hit[level+1] = '0;
      tree_outcome[level+1] = '0;
      for (int node = 0; node < (N_TRANSITIONS >> (level + 1)); node++) begin
        tree_hit[level+1][node] = tree_hit[level][2*node] || tree_hit[level][2*node+1];
        tree_outcome[level+1][node] = tree_hit[level][2*node] ?
            tree_outcome[level][2*node] : tree_outcome[level][2*node+1];
      end
    end
    taken = tree_outcome[TREE_LEVELS][0];
  end

  assign step_error = start_error || lookahead_error || field_error || header_error ||
      |extract_error || !tree_hit[TREE_LEVELS][0];

  // Advance the walk. The position fields load in every cycle because a
  // walk that stops never reads them, which keeps the error terms off them.
  always_comb begin
    walk_nxt = i_walk;
    walk_nxt.state = taken.next_state;
    walk_nxt.start = header_end[POS_W-1:0];
    walk_nxt.lookahead_pos = header_end[POS_W-1:0] + pos_t'(taken.successor.lookahead_offset);
    walk_nxt.field_pos = header_end[POS_W-1:0] + pos_t'(taken.successor.len_offset);
    if (i_walk.active) begin
      if (step_error) begin
        walk_nxt.active = 1'b0;
        walk_nxt.error  = 1'b1;
      end else if (taken.accept) begin
        walk_nxt.active   = 1'b0;
        walk_nxt.accepted = 1'b1;
      end
    end
  end

  // Decode the positions of the next step
  assign select_nxt.lookahead = WINDOW_BYTES'(1) << walk_nxt.lookahead_pos[7:0];
  assign select_nxt.field = WINDOW_BYTES'(1) << walk_nxt.field_pos[7:0];

  // Record the header and its extractions, later slots overwrite earlier ones
  always_comb begin
    record_nxt = i_record;
    extracted_nxt = i_extracted;
    if (i_walk.active) begin
      record_nxt.header_valid[STEP] = 1'b1;
      record_nxt.header_start[STEP] = i_walk.start[OFFSET_W-1:0];
      record_nxt.header_len[STEP]   = header_len;
      record_nxt.header_kind[STEP]  = row.kind;
      for (int extract = 0; extract < N_EXTRACTS; extract++) begin
        if (extract_use[extract]) begin
          record_nxt.offset[CONTAINER_INDEX_W'(row.extract[extract].container)] =
              extract_pos[extract][OFFSET_W-1:0];
          extracted_nxt[CONTAINER_INDEX_W'(row.extract[extract].container)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_walk <= '0;
    end else begin
      o_walk <= walk_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_select    <= select_nxt;
    o_record    <= record_nxt;
    o_extracted <= extracted_nxt;
  end

`ifndef SYNTHESIS
  a_walk_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_walk.active, o_walk.accepted, o_walk.error}
  ));

  a_walk_inside_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk.active |-> o_walk.start <= pos_t'(WINDOW_LIMIT));

  a_positions_from_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk.active |->
      i_walk.lookahead_pos == i_walk.start + pos_t'(row.lookahead_offset) &&
      i_walk.field_pos == i_walk.start + pos_t'(row.len_offset));

  a_selects_from_positions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk.active |->
      i_select.lookahead == WINDOW_BYTES'(1) << i_walk.lookahead_pos[7:0] &&
      i_select.field == WINDOW_BYTES'(1) << i_walk.field_pos[7:0]);
`endif

endmodule
