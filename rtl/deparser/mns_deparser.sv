// Deparser and editor

module mns_deparser
  import mns_pkg::*;
  import mns_deparser_pkg::*;
#(
    parameter int N_OUTPUTS = 1,
    parameter bit EGRESS    = 1'b0
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  ahead_t                                 i_ahead,
    input  hv_t                                    i_hv,
    input  hv_side_t                               i_side,
    input  cfg_wr_t                                i_cfg,
    input  scrub_req_t                             i_scrub,
    output scrub_rsp_t                             o_scrub,
    output logic                                   o_hc_rd_en,
    output hc_slot_t                               o_hc_rd_slot,
    input  logic          [          WINDOW_W-1:0] i_hc_window,
    input  window_len_t                            i_hc_window_len,
    input  parse_record_t                          i_hc_record,
    output logic                                   o_header_valid,
    output logic                                   o_header_release,
    output logic          [HEADER_MAX_BYTES*8-1:0] o_header_data,
    output logic          [      HEADER_LEN_W-1:0] o_header_len,
    output hv_side_t                               o_header_side,
    output port_t                                  o_header_port,
    output logic          [         BRIDGED_W-1:0] o_header_bridged,
    output drop_ev_t                               o_drop_event,
    output ecc_ev_t                                o_ecc,
    output logic                                   o_init_done
);

  localparam int HEADER_W = $clog2(N_PARSE_STEPS);
  localparam int LAST_CYCLE = DEPARSER_LATENCY - 1;

  // Packet state carried beside the data path
  typedef struct packed {
    hv_side_t                    side;
    logic                        drop;
    drop_reason_t                reason;
    logic [M1_EGRESS_PORT_W-1:0] port;
    logic [HEADER_LEN_W-1:0]     header_len;
    logic [PUSH_LEN_W-1:0]       push;
    offset_t                     pop;
    logic [BRIDGED_W-1:0]        bridged;
  } packet_t;

  if (N_OUTPUTS != 1 && N_OUTPUTS != N_PORTS_MAX) begin : g_bad_outputs
    $error("mns_deparser supports N_OUTPUTS of 1 or 4");
  end

  program_t                                   program_c0;
  ahead_t                                     ahead_r;
  logic                                       program_double;
  logic          [ CONTAINER_BYTES-1:0][ 7:0] container_bytes;
  logic          [    N_CONTAINERS-1:0]       container_valid;
  logic          [    N_CONTAINERS-1:0]       writeback_enable;
  logic          [                31:0]       control_word;
  logic                                       bypass;
  logic          [       BRIDGED_W-1:0]       bridged_word;
  logic          [M1_EGRESS_PORT_W-1:0]       egress_port;
  logic                                       port_invalid;
  logic          [      PUSH_LEN_W-1:0]       push_bytes;
  logic                                       early_drop;
  drop_reason_t                               early_reason;

  logic          [      LAST_CYCLE-1:0]       valid_r;
  packet_t                                    packet_c1_r;
  logic                                       pop_enable_c1_r;
  logic          [        HEADER_W-1:0]       pop_header_c1_r;
  logic                                       port_invalid_c1_r;
  logic          [    N_CONTAINERS-1:0]       writeback_enable_c1_r;
  logic          [ CONTAINER_BYTES-1:0][ 7:0] container_bytes_c1_r;

  parse_record_t                              record_c1;
  logic          [   HEADER_SPAN_W-1:0]       frame_bytes;
  offset_t                                    pop_start;
  logic                                       pop_invalid;
  offset_t                                    pop_bytes;
  packet_t                                    packet_c1;
  len_t                                       frame_len;
  len_t                                       frame_len_c2_r;
  packet_t       [        LAST_CYCLE:2]       packet_r;

  logic          [    WINDOW_BYTES-1:0][ 7:0] old_window;
  logic          [    WINDOW_BYTES-1:0][ 7:0] new_window;
  checksum_tag_t [    WINDOW_BYTES-1:0]       checksum_tag;
  logic          [   N_PARSE_STEPS-1:0][15:0] checksum;
  logic          [   N_PARSE_STEPS-1:0]       insert;
  logic          [  TEMPLATE_BYTES-1:0][ 7:0] template_bytes;
  logic          [HEADER_MAX_BYTES-1:0][ 7:0] header;

  logic                                       header_valid_r;
  logic                                       header_release_r;
  logic          [HEADER_MAX_BYTES-1:0][ 7:0] header_data_r;
  logic          [    HEADER_LEN_W-1:0]       header_len_r;
  hv_side_t                                   header_side_r;
  port_t                                      header_port_r;
  logic          [       BRIDGED_W-1:0]       header_bridged_r;
  drop_ev_t                                   drop_event_r;

  // Register the module ahead, which comes from a port, before the
  // program overlay reads with it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= i_ahead;
    end
  end

  mns_deparser_program #(
      .EGRESS(EGRESS)
  ) u_program (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_read     (ahead_r),
      .i_cfg      (i_cfg),
      .i_scrub    (i_scrub),
      .o_scrub    (o_scrub),
      .o_program  (program_c0),
      .o_double   (program_double),
      .o_ecc      (o_ecc),
      .o_init_done(o_init_done)
  );

  // Read the raw window and parse record
  assign o_hc_rd_en   = i_side.valid;
  assign o_hc_rd_slot = i_side.slot;

  // Lay the containers out as bytes, network order
  always_comb begin
    for (int container = 0; container < N_H; container++) begin
      for (int index = 0; index < 2; index++) begin
        container_bytes[container_base(FIRST_H+container)+index] = i_hv.h[container][15-8*index-:8];
      end
    end
    for (int container = 0; container < N_W; container++) begin
      for (int index = 0; index < 4; index++) begin
        container_bytes[container_base(FIRST_W+container)+index] = i_hv.w[container][31-8*index-:8];
      end
    end
    for (int container = 0; container < N_D; container++) begin
      for (int index = 0; index < 8; index++) begin
        container_bytes[container_base(FIRST_D+container)+index] = i_hv.d[container][63-8*index-:8];
      end
    end
  end

  // A bypassed packet keeps its window bytes, so M1 and the containers are ignored
  assign bypass = i_side.bypass;

  // Write back only containers both extracted and written
  assign writeback_enable = bypass ? '0 : i_side.extracted & i_side.written;
  assign container_valid = i_side.extracted | i_side.written;

  // Decode M1, no egress port at egress
  assign control_word = bypass ? '0 : i_hv.m[1];
  assign egress_port = control_word[M1_EGRESS_PORT_LSB+:M1_EGRESS_PORT_W];
  assign port_invalid = !EGRESS && N_OUTPUTS > 1 && egress_port >= M1_EGRESS_PORT_W'(N_OUTPUTS);
  assign push_bytes = !control_word[M1_PUSH_EN] ? '0 :
      program_c0.push_len > PUSH_LEN_W'(TEMPLATE_BYTES) ? PUSH_LEN_W'(TEMPLATE_BYTES) :
      program_c0.push_len;

  // Take the bridged word, the reduced layout has no M7
  if (N_M > BRIDGED_WORD) begin : g_bridged
    assign bridged_word = i_hv.m[BRIDGED_WORD];
  end else begin : g_no_bridged
    assign bridged_word = '0;
  end

  // Earlier drops keep their reason
  always_comb begin
    early_drop   = 1'b1;
    early_reason = DROP_NONE;
    if (i_side.drop) begin
      early_reason = i_side.reason;
    end else if (control_word[M1_DROP]) begin
      early_reason = DROP_PROGRAM;
    end else if (program_double) begin
      early_reason = DROP_ECC;
    end else begin
      early_drop = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST_CYCLE-2:0], i_side.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    packet_c1_r.side       <= i_side;
    packet_c1_r.drop       <= early_drop;
    packet_c1_r.reason     <= early_reason;
    packet_c1_r.port       <= egress_port;
    packet_c1_r.header_len <= '0;
    packet_c1_r.push       <= push_bytes;
    packet_c1_r.pop        <= '0;
    packet_c1_r.bridged    <= bridged_word;
    pop_enable_c1_r        <= control_word[M1_POP_EN];
    pop_header_c1_r        <= HEADER_W'(control_word[M1_POP_HDR_LSB+:M1_POP_HDR_W]);
    port_invalid_c1_r      <= port_invalid;
    writeback_enable_c1_r  <= writeback_enable;
    container_bytes_c1_r   <= container_bytes;
  end

  // Hide the parsed headers of a bypassed packet from the checksums
  always_comb begin
    record_c1 = i_hc_record;
    if (packet_c1_r.side.bypass) begin
      record_c1.header_valid = '0;
    end
  end

  // Resolve the pop and the final drop, the header ends at the window length
  assign frame_bytes = HEADER_SPAN_W'(i_hc_window_len);
  assign pop_start = record_c1.header_start[pop_header_c1_r];
  assign pop_invalid = pop_enable_c1_r && (!record_c1.header_valid[pop_header_c1_r] ||
      HEADER_SPAN_W'(pop_start) >= frame_bytes);
  assign pop_bytes = pop_enable_c1_r ? pop_start : '0;

  always_comb begin
    packet_c1 = packet_c1_r;
    packet_c1.pop = pop_bytes;
    packet_c1.header_len = frame_bytes - HEADER_LEN_W'(pop_bytes) + HEADER_LEN_W'(packet_c1_r.push);
    if (!packet_c1_r.drop) begin
      if (pop_invalid) begin
        packet_c1.drop   = 1'b1;
        packet_c1.reason = DROP_PROGRAM;
      end else if (port_invalid_c1_r) begin
        packet_c1.drop   = 1'b1;
        packet_c1.reason = DROP_INVALID_PORT;
      end
    end
    if (packet_c1.drop) begin
      packet_c1.side.drop   = 1'b1;
      packet_c1.side.reason = packet_c1.reason;
    end
  end

  assign frame_len = packet_c1_r.side.desc.length - len_t'(pop_bytes) + len_t'(packet_c1_r.push);

  always_ff @(posedge i_clk) begin
    packet_r[2]    <= packet_c1;
    frame_len_c2_r <= frame_len;
    for (int cycle = 3; cycle <= LAST_CYCLE; cycle++) begin
      packet_r[cycle] <= packet_r[cycle-1];
    end
  end

  // Data path
  mns_deparser_writeback u_writeback (
      .i_clk            (i_clk),
      .i_window         (i_hc_window),
      .i_offset         (record_c1.offset),
      .i_enable         (writeback_enable_c1_r),
      .i_container_bytes(container_bytes_c1_r),
      .i_frame_bytes    (frame_bytes),
      .o_old            (old_window),
      .o_new            (new_window)
  );

  mns_deparser_checksum u_checksum (
      .i_clk     (i_clk),
      .i_record  (record_c1),
      .i_old     (old_window),
      .i_new     (new_window),
      .o_tag     (checksum_tag),
      .o_checksum(checksum),
      .o_insert  (insert)
  );

  mns_deparser_template u_template (
      .i_clk            (i_clk),
      .i_program        (program_c0),
      .i_container_bytes(container_bytes),
      .i_container_valid(container_valid),
      .i_frame_len      (frame_len_c2_r),
      .o_template       (template_bytes)
  );

  mns_deparser_editor u_editor (
      .i_clk     (i_clk),
      .i_window  (new_window),
      .i_tag     (checksum_tag),
      .i_pop     (packet_r[3].pop),
      .i_template(template_bytes),
      .i_push    (packet_r[5].push),
      .i_checksum(checksum),
      .i_insert  (insert),
      .o_header  (header)
  );

  // Register the outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_valid_r   <= 1'b0;
      header_release_r <= 1'b0;
      drop_event_r     <= '0;
    end else begin
      header_valid_r         <= valid_r[LAST_CYCLE-1];
      header_release_r       <= valid_r[LAST_CYCLE-1] && packet_r[LAST_CYCLE].drop;
      drop_event_r.valid     <= valid_r[LAST_CYCLE-1] && packet_r[LAST_CYCLE].drop;
      drop_event_r.module_id <= packet_r[LAST_CYCLE].side.module_id;
      drop_event_r.reason    <= packet_r[LAST_CYCLE].reason;
    end
  end

  always_ff @(posedge i_clk) begin
    header_data_r <= header;
    header_len_r  <= packet_r[LAST_CYCLE].drop ? '0 : packet_r[LAST_CYCLE].header_len;
    header_side_r <= packet_r[LAST_CYCLE].side;
    header_port_r <= !EGRESS && N_OUTPUTS > 1 ? port_t'(packet_r[LAST_CYCLE].port) : '0;
  end

  always_ff @(posedge i_clk) begin
    header_bridged_r <= packet_r[LAST_CYCLE].bridged;
  end

  assign o_header_valid   = header_valid_r;
  assign o_header_release = header_release_r;
  assign o_header_data    = header_data_r;
  assign o_header_len     = header_len_r;
  assign o_header_side    = header_side_r;
  assign o_header_port    = header_port_r;
  assign o_header_bridged = EGRESS ? '0 : header_bridged_r;
  assign o_drop_event     = drop_event_r;

`ifndef SYNTHESIS
  ahead_t ahead_d2_r;
  ahead_t ahead_d3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_d2_r <= '0;
      ahead_d3_r <= '0;
    end else begin
      ahead_d2_r <= ahead_r;
      ahead_d3_r <= ahead_d2_r;
    end
  end

  a_ahead_before_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_side.valid |-> ahead_d3_r.valid && ahead_d3_r.module_id == i_side.module_id &&
          ahead_d3_r.bank == i_side.bank &&
          (i_side.bypass ? ahead_d3_r.bypass : !ahead_d3_r.bypass || i_side.drop));
  a_window_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[0] |-> i_hc_window_len >= window_len_t'(1) &&
          i_hc_window_len <= window_len_t'(WINDOW_BYTES));
  a_bypass_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_side.valid && i_side.bypass && !i_side.drop |-> ##DEPARSER_LATENCY
          !o_header_release &&
          o_header_len == HEADER_LEN_W'($past(
      i_hc_window_len, DEPARSER_LATENCY - 1
  )));
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_side.valid |-> ##DEPARSER_LATENCY o_header_valid);
  a_idle_stays_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_side.valid |-> ##DEPARSER_LATENCY !o_header_valid);
  a_release_is_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_header_release |-> o_header_valid);
  a_drop_event_on_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop_event.valid == o_header_release);
  a_release_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_header_release |-> o_drop_event.reason != DROP_NONE && o_header_side.drop);
  a_header_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_header_valid && !o_header_release |->
          o_header_len >= HEADER_LEN_W'(1) && o_header_len <= HEADER_LEN_W'(HEADER_MAX_BYTES));
  if (N_OUTPUTS == 1 || EGRESS) begin : g_single_port_check
    a_nic_port_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_header_valid |-> o_header_port == '0);
  end
`endif

endmodule
