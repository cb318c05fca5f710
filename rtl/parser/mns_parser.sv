// Parser

module mns_parser
  import mns_pkg::*;
  import mns_parser_pkg::*;
#(
    parameter bit EGRESS = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  ahead_t                       i_ahead,
    input  logic          [WINDOW_W-1:0] i_window,
    input  window_len_t                  i_window_len,
    input  hv_side_t                     i_side,
    // Metadata is used only at egress
    /* verilator lint_off UNUSEDSIGNAL */
    input  egress_meta_t                 i_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    output ahead_t                       o_ahead,
    output hv_t                          o_hv,
    output hv_side_t                     o_side,
    output logic                         o_hc_wr_en,
    output hc_slot_t                     o_hc_wr_slot,
    output logic          [WINDOW_W-1:0] o_hc_wr_window,
    output window_len_t                  o_hc_wr_window_len,
    output parse_record_t                o_hc_wr_record,
    input  cfg_wr_t                      i_cfg,
    input  scrub_req_t                   i_scrub,
    output scrub_rsp_t                   o_scrub,
    output ecc_ev_t                      o_ecc,
    output logic                         o_init_done
);

  // Pipeline positions, stage 0 is the cycle after the window arrives. With
  // fewer parse steps than extraction stages, the walk result is delayed to
  // the extraction stage, so the latency stays the same.
  localparam int AHEAD_DEPTH = PARSER_LATENCY + T_AHEAD - T_AHEAD_STAGE;
  localparam int EXTRACT_STAGE = PARSER_LATENCY - 3;
  localparam int SIDE_DEPTH = EXTRACT_STAGE + 1;

  if (N_PARSE_STEPS > EXTRACT_STAGE) begin : g_bad_steps
    $error("mns_parser needs N_PARSE_STEPS of at most PARSER_LATENCY - 3");
  end

  ahead_t         [ AHEAD_DEPTH-1:0]               ahead_q;
  hc_slot_t                                        slot_r;

  // Packed, because Yosys infers a memory from an unpacked delay line that
  // only flops write, and the flow refuses one that large
  logic           [  SIDE_DEPTH-1:0][WINDOW_W-1:0] window_q;
  window_len_t    [  SIDE_DEPTH-1:0]               window_len_q;
  hv_side_t       [  SIDE_DEPTH-1:0]               side_q;
  egress_meta_t                                    meta_end;


  program_t                                        program_q          [  N_PARSE_STEPS];
  successors_t                                     successors_q       [  N_PARSE_STEPS];
  pos_t                                            limit_q            [  N_PARSE_STEPS];
  walk_t                                           walk_q             [EXTRACT_STAGE+1];
  window_select_t                                  select_q           [N_PARSE_STEPS+1];
  parse_record_t                                   record_q           [EXTRACT_STAGE+1];
  logic           [N_CONTAINERS-1:0]               extracted_q        [EXTRACT_STAGE+1];

  program_t                                        program_read;
  logic                                            program_double;
  ecc_ev_t                                         program_ecc;
  ecc_ev_t                                         ecc_r;

  hv_side_t                                        side_in;
  hv_side_t                                        side_start;
  hv_side_t                                        side_end;
  logic                                            parse_error;
  logic                                            packet_drop;
  logic           [N_CONTAINERS-1:0]               extract_mask;
  hv_t                                             containers;
  logic           [            31:0]               meta0;
  port_t                                           meta_port;
  logic                                            no_walk;

  hv_t                                             hv_nxt;
  hv_t                                             hv_r;
  hv_side_t                                        side_r;
  hv_t                                             hv_out_r;
  hv_side_t                                        side_out_r;
  logic                                            hc_wr_en_r;
  hc_slot_t                                        hc_wr_slot_r;
  logic           [    WINDOW_W-1:0]               hc_wr_window_r;
  window_len_t                                     hc_wr_window_len_r;
  parse_record_t                                   hc_wr_record_r;

  // Delay the module ID to stage 0's ahead position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= {ahead_q[AHEAD_DEPTH-2:0], i_ahead};
    end
  end

  assign o_ahead = ahead_q[AHEAD_DEPTH-1];

  // Read the program with the module ID ahead
  mns_parser_program #(
      .EGRESS(EGRESS)
  ) u_program (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_read        (ahead_q[0]),
      .i_cfg         (i_cfg),
      .i_scrub       (i_scrub),
      .o_scrub       (o_scrub),
      .o_program     (program_read),
      .o_first_select(select_q[0]),
      .o_double      (program_double),
      .o_ecc         (program_ecc),
      .o_init_done   (o_init_done)
  );

  // Assign the header cache slot from the input cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + 1'b1;
    end
  end

  always_comb begin
    side_in = i_side;
    if (i_side.valid) begin
      side_in.slot = slot_r;
      side_in.extracted = '0;
      side_in.written = '0;
    end
  end

  // Input registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_q[0] <= '0;
    end else begin
      side_q[0] <= side_in;
    end
  end

  always_ff @(posedge i_clk) begin
    window_q[0]     <= i_window;
    window_len_q[0] <= i_window_len;
  end

  // A packet dropped at the egress launch or bypassed is not walked
  assign no_walk = side_q[0].drop || side_q[0].bypass;

  // Drop on an uncorrectable program row
  always_comb begin
    side_start = side_q[0];
    if (side_q[0].valid && !no_walk && program_double) begin
      side_start.drop   = 1'b1;
      side_start.reason = DROP_ECC;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r <= side_q[0].valid && !no_walk ? program_ecc : '0;
    end
  end

  assign o_ecc = ecc_r;

  // Look up the offsets of every transition's next state once per packet
  always_comb begin
    for (int index = 0; index < N_TRANSITIONS; index++) begin
      successors_q[0][index].lookahead_offset =
          program_read.states[program_read.transitions[index].next_state].lookahead_offset;
      successors_q[0][index].len_offset =
          program_read.states[program_read.transitions[index].next_state].len_offset;
    end
  end

  // Start the walk in state 0 at byte 0
  assign program_q[0] = program_read;
  assign limit_q[0] = pos_t'(window_len_q[0]);
  assign record_q[0] = '0;
  assign extracted_q[0] = '0;

  always_comb begin
    walk_q[0] = '0;
    walk_q[0].active = side_q[0].valid && !no_walk;
    walk_q[0].lookahead_pos = pos_t'(program_read.states[0].lookahead_offset);
    walk_q[0].field_pos = pos_t'(program_read.states[0].len_offset);
  end

  // Carry the packet beside the steps
  for (genvar stage = 1; stage < SIDE_DEPTH; stage++) begin : g_carry
    hv_side_t side_prev;

    if (stage == 1) begin : g_first
      assign side_prev = side_start;
    end else begin : g_later
      assign side_prev = side_q[stage-1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        side_q[stage] <= '0;
      end else begin
        side_q[stage] <= side_prev;
      end
    end

    always_ff @(posedge i_clk) begin
      window_q[stage]     <= window_q[stage-1];
      window_len_q[stage] <= window_len_q[stage-1];
    end
  end

  // Carry the egress metadata to the extraction stage
  if (EGRESS) begin : g_meta
    egress_meta_t [SIDE_DEPTH-1:0] meta_q;

    always_ff @(posedge i_clk) begin
      meta_q <= {meta_q[SIDE_DEPTH-2:0], i_meta};
    end

    assign meta_end = meta_q[SIDE_DEPTH-1];
  end else begin : g_no_meta
    assign meta_end = '0;
  end

  for (genvar stage = 1; stage < N_PARSE_STEPS; stage++) begin : g_carry_program
    always_ff @(posedge i_clk) begin
      program_q[stage]    <= program_q[stage-1];
      successors_q[stage] <= successors_q[stage-1];
      limit_q[stage]      <= limit_q[stage-1];
    end
  end

  // Parse steps, one header each
  for (genvar step = 0; step < N_PARSE_STEPS; step++) begin : g_step
    mns_parser_step #(
        .STEP(step)
    ) u_step (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_walk      (walk_q[step]),
        .i_select    (select_q[step]),
        .i_limit     (limit_q[step]),
        .i_program   (program_q[step]),
        .i_successors(successors_q[step]),
        .i_window    (window_q[step]),
        .i_record    (record_q[step]),
        .i_extracted (extracted_q[step]),
        .o_walk      (walk_q[step+1]),
        .o_select    (select_q[step+1]),
        .o_record    (record_q[step+1]),
        .o_extracted (extracted_q[step+1])
    );
  end

  // Delay the walk result to the extraction stage
  for (genvar stage = N_PARSE_STEPS + 1; stage <= EXTRACT_STAGE; stage++) begin : g_walk_delay
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        walk_q[stage] <= '0;
      end else begin
        walk_q[stage] <= walk_q[stage-1];
      end
    end

    always_ff @(posedge i_clk) begin
      record_q[stage]    <= record_q[stage-1];
      extracted_q[stage] <= extracted_q[stage-1];
    end
  end

  // Resolve the drop, a walk still active after the last step never accepted
  assign parse_error = walk_q[EXTRACT_STAGE].error || walk_q[EXTRACT_STAGE].active;

  always_comb begin
    side_end = side_q[EXTRACT_STAGE];
    if (side_end.valid) begin
      if (!side_end.drop && !side_end.bypass && parse_error) begin
        side_end.drop   = 1'b1;
        side_end.reason = DROP_PARSE_ERROR;
      end
      side_end.extracted = side_end.drop || side_end.bypass ? '0 : extracted_q[EXTRACT_STAGE];
    end
  end

  assign packet_drop  = side_end.drop;
  assign extract_mask = side_end.valid ? side_end.extracted : '0;

  // Extract containers
  mns_parser_extract u_extract (
      .i_window   (window_q[EXTRACT_STAGE]),
      .i_offset   (record_q[EXTRACT_STAGE].offset),
      .i_extracted(extract_mask),
      .o_hv       (containers)
  );

  // Intrinsic metadata, the output port at egress
  assign meta_port = EGRESS ? side_end.egress_desc.out_port : side_end.desc.in_port;

  always_comb begin
    meta0 = '0;
    meta0[M0_LEN_LSB+:LEN_W] = side_end.desc.length;
    meta0[M0_PORT_LSB+:PORT_W] = meta_port;
    meta0[M0_MODULE_LSB+:MODULE_W] = side_end.module_id;
  end

  // Fill the egress words the vector holds, the reduced layout has M0 and M1 only
  always_comb begin
    hv_nxt = containers;
    hv_nxt.m[0] = meta0;
    for (int word = 0; word < N_M; word++) begin
      case (word)
        META_BRIDGED: hv_nxt.m[word] = meta_end.bridged;
        META_DELAY:   hv_nxt.m[word] = meta_end.delay;
        META_USAGE:   hv_nxt.m[word] = 32'(meta_end.usage);
        default:      ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    hv_r <= hv_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r <= '0;
    end else begin
      side_r <= side_end;
    end
  end

  // Write the window and record to the header cache
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hc_wr_en_r <= 1'b0;
    end else begin
      hc_wr_en_r <= side_end.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    hc_wr_slot_r       <= side_end.slot;
    hc_wr_window_r     <= window_q[EXTRACT_STAGE];
    hc_wr_window_len_r <= window_len_q[EXTRACT_STAGE];
    hc_wr_record_r     <= packet_drop || side_end.bypass ? '0 : record_q[EXTRACT_STAGE];
  end

  assign o_hc_wr_en         = hc_wr_en_r;
  assign o_hc_wr_slot       = hc_wr_slot_r;
  assign o_hc_wr_window     = hc_wr_window_r;
  assign o_hc_wr_window_len = hc_wr_window_len_r;
  assign o_hc_wr_record     = hc_wr_record_r;

  // Register the outputs. Reset selects the zero vector as well, because
  // side_r still holds the old valid bit on the edge of a one-cycle reset.
  always_ff @(posedge i_clk) begin
    hv_out_r <= i_rst_n && side_r.valid ? hv_r : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_out_r <= '0;
    end else begin
      side_out_r <= side_r;
    end
  end

  assign o_hv   = hv_out_r;
  assign o_side = side_out_r;

`ifndef SYNTHESIS
  a_ahead_before_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_side.valid |-> $past(
      i_ahead.valid, T_AHEAD
  ) && $past(
      i_ahead.module_id, T_AHEAD
  ) == i_side.module_id && $past(
      i_ahead.bank, T_AHEAD
  ) == i_side.bank && $past(
      i_ahead.bypass, T_AHEAD
  ) == (i_side.bypass || i_side.drop));

  a_window_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_side.valid |-> i_window_len <= window_len_t'(WINDOW_LIMIT));

  if (!EGRESS) begin : g_ingress_checks
    a_no_drop_at_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_side.valid |-> !i_side.drop);

    a_no_bypass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ahead.bypass && !i_side.bypass);
  end

  a_ahead_before_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_side.valid |-> $past(
      o_ahead.valid, T_AHEAD_STAGE
  ) && $past(
      o_ahead.module_id, T_AHEAD_STAGE
  ) == o_side.module_id);

  a_drop_clears_extracted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_side.drop |-> o_side.extracted == '0);

  a_nothing_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_side.valid |-> o_side.written == '0);

  a_idle_vector_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_side.valid |-> o_hv == '0);

  a_cache_slot_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hc_wr_en |=> o_side.valid && o_side.slot == $past(
      o_hc_wr_slot
  ));
`endif

endmodule
