// Landing buffer and output join

module mns_landing
  import mns_pkg::*;
  import mns_landing_pkg::*;
#(
    parameter int N_OUTPUTS = 1,
    parameter int OUT_BYTES = 128
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Headers and dropped packets from the egress deparser
    input  logic                                   i_header_valid,
    input  logic                                   i_header_release,
    input  logic       [   HEADER_MAX_BYTES*8-1:0] i_header_data,
    input  logic       [         HEADER_LEN_W-1:0] i_header_len,
    input  hv_side_t                               i_header_side,
    // Landing events
    output land_ev_t                               o_land,
    output logic       [            N_OUTPUTS-1:0] o_slot_free,
    output bank_ev_t                               o_bank_leave,
    // Buffer read port 1
    output logic                                   o_read_valid,
    output cell_t                                  o_read_cell,
    output logic                                   o_read_release,
    output module_id_t                             o_read_module,
    input  logic                                   i_read_ready,
    input  logic                                   i_read_data_valid,
    input  logic       [               CELL_W-1:0] i_read_data,
    input  cell_t                                  i_read_next,
    // Transmit streams
    output logic       [            N_OUTPUTS-1:0] o_tx_tvalid,
    input  logic       [            N_OUTPUTS-1:0] i_tx_tready,
    output logic       [N_OUTPUTS*OUT_BYTES*8-1:0] o_tx_tdata,
    output logic       [  N_OUTPUTS*OUT_BYTES-1:0] o_tx_tkeep,
    output logic       [            N_OUTPUTS-1:0] o_tx_tlast,
    output logic       [            N_OUTPUTS-1:0] o_tx_tuser,
    output logic       [   N_OUTPUTS*MODULE_W-1:0] o_tx_tdest,
    output count_ev_t                              o_tx_event,
    output logic                                   o_init_done
);

  localparam int OUT_W = OUT_BYTES * 8;
  localparam int OUTPUT_W = $clog2(N_OUTPUTS) > 0 ? $clog2(N_OUTPUTS) : 1;
  localparam int OUTPUT_SLOTS = LANDING_SLOTS / N_OUTPUTS;
  localparam int RING_W = $clog2(OUTPUT_SLOTS);
  localparam int RETURN_DEPTH = N_OUTPUTS == 1 ? 8 : 4;
  localparam int RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);
  localparam int SLOT_ROW_W = $bits(slot_row_t);
  localparam header_len_t CELL_HEADER_BYTES = HEADER_LEN_W'(CELL_BYTES);

  // Packets of an output between their landing read and their transmit
  // event, so that the event queues of the switch build cannot overflow
  localparam int EVENT_DEPTH = 16;
  localparam int OPEN_W = $clog2(EVENT_DEPTH + 1);

  typedef logic [OUTPUT_W-1:0] output_t;
  typedef logic [RING_W-1:0] ring_t;
  typedef logic [LANDING_SLOT_W-1:0] slot_t;
  typedef logic [RETURN_COUNT_W-1:0] return_count_t;
  typedef logic [OPEN_W-1:0] open_t;

  typedef struct packed {
    module_id_t module_id;
    len_t       length;
  } tx_t;

  // Landing write
  logic                               land_valid_r;
  logic                               land_dropped_r;
  logic           [     HEADER_W-1:0] land_header_r;
  header_len_t                        land_header_len_r;
  module_id_t                         land_module_r;
  logic                               land_bank_r;
  egress_desc_t                       land_egress_r;
  cell_t                              land_payload_head_r;
  payload_cells_t                     land_payload_cells_r;
  len_t                               land_length_r;
  logic                               unused_side;
  header_len_t                        land_window_len;
  logic signed    [ CORRECTION_W-1:0] land_correction;
  slot_row_t                          land_row;
  logic           [LANDING_SLOTS-1:0] landed_r;

  // Landing reads
  ring_t                              ring_r               [N_OUTPUTS];
  slot_t                              next_slot            [N_OUTPUTS];
  return_count_t                      header_room_r        [N_OUTPUTS];
  open_t                              open_r               [N_OUTPUTS];
  logic           [    N_OUTPUTS-1:0] fetch_request;
  logic                               fetch_valid;
  output_t                            fetch_output;
  output_t                            fetch_pointer_r;
  logic                               fetch_valid_r;
  output_t                            fetch_output_r;
  logic           [   SLOT_ROW_W-1:0] slot_bits;
  slot_row_t                          slot_row;
  logic           [              7:0] last_payload_bytes;
  header_tag_t                        header_tag;
  packet_t                            packet;
  logic           [    N_OUTPUTS-1:0] header_push;
  logic           [    N_OUTPUTS-1:0] header_pop;
  logic           [    N_OUTPUTS-1:0] packet_push;

  // Cells and packet ends
  logic           [    N_OUTPUTS-1:0] cell_due;
  logic           [    N_OUTPUTS-1:0] cell_valid;
  cell_data_t                         cell_data;
  logic           [    N_OUTPUTS-1:0] cell_pop;
  packet_end_t                        packet_end           [N_OUTPUTS];
  logic           [    N_OUTPUTS-1:0] end_valid;
  logic           [    N_OUTPUTS-1:0] end_sent;
  logic           [    N_OUTPUTS-1:0] event_taken;
  logic           [    N_OUTPUTS-1:0] slot_free_r;
  count_ev_t                          tx_event_r;
  logic                               init_done_r;

  if (N_OUTPUTS != 1 && N_OUTPUTS != N_PORTS_MAX) begin : g_bad_outputs
    $error("mns_landing supports N_OUTPUTS of 1 or %0d", N_PORTS_MAX);
  end

  // Register the deparser outputs, which keeps every input off the RAM pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_valid_r <= 1'b0;
      init_done_r  <= 1'b0;
    end else begin
      land_valid_r <= i_header_valid;
      init_done_r  <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    land_dropped_r       <= i_header_release;
    land_header_r        <= i_header_data;
    land_header_len_r    <= i_header_len;
    land_module_r        <= i_header_side.module_id;
    land_bank_r          <= i_header_side.bank;
    land_egress_r        <= i_header_side.egress_desc;
    land_payload_head_r  <= i_header_side.desc.payload_head;
    land_payload_cells_r <= i_header_side.desc.payload_cells;
    land_length_r        <= i_header_side.desc.length;
  end

  // The rest of the sideband ends at the deparser
  assign unused_side = ^{i_header_side.bypass, i_header_side.valid, i_header_side.slot,
                         i_header_side.drop, i_header_side.reason, i_header_side.extracted,
                         i_header_side.written, i_header_side.maint,
                         i_header_side.desc.header_cells, i_header_side.desc.in_port};

  assign o_init_done = init_done_r;

  // Work out the deficit correction, zero for a dropped packet
  assign land_window_len = land_egress_r.header_len > CELL_HEADER_BYTES ?
      CELL_HEADER_BYTES : land_egress_r.header_len;
  assign land_correction = land_dropped_r ? '0 :
      CORRECTION_W'(land_header_len_r) - CORRECTION_W'(land_window_len);

  assign o_land.valid = land_valid_r;
  assign o_land.out_port = land_egress_r.out_port;
  assign o_land.module_id = land_module_r;
  assign o_land.correction = land_correction;
  assign o_land.credit = land_dropped_r && land_egress_r.credit_spent;

  assign o_bank_leave.valid = land_valid_r;
  assign o_bank_leave.module_id = land_module_r;
  assign o_bank_leave.bank = land_bank_r;

  // Write the slot
  assign land_row.header = land_header_r;
  assign land_row.header_len = land_header_len_r;
  assign land_row.dropped = land_dropped_r;
  assign land_row.module_id = land_module_r;
  assign land_row.enq_header_len = land_egress_r.header_len;
  assign land_row.header_cell1 = land_egress_r.header_cell1;
  assign land_row.payload_head = land_payload_head_r;
  assign land_row.payload_cells = land_payload_cells_r;
  assign land_row.length = land_length_r;
  assign land_row.landed_len = land_length_r + len_t'(land_correction);

  mns_ram_1r1w #(
      .DEPTH(LANDING_SLOTS),
      .WIDTH(SLOT_ROW_W)
  ) u_slots (
      .i_clk         (i_clk),
      .i_wr_en       (land_valid_r),
      .i_wr_addr     (land_egress_r.slot),
      .i_wr_data     (land_row),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (fetch_valid),
      .i_rd_addr     (next_slot[fetch_output]),
      .o_rd_data     (slot_bits)
  );

  // Mark landed slots until the join reads them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      landed_r <= '0;
    end else begin
      for (int slot = 0; slot < LANDING_SLOTS; slot++) begin
        if (land_valid_r && 32'(land_egress_r.slot) == slot) begin
          landed_r[slot] <= 1'b1;
        end else if (fetch_valid && 32'(next_slot[fetch_output]) == slot) begin
          landed_r[slot] <= 1'b0;
        end
      end
    end
  end

  // Read the next slot of one output per cycle, in ring order
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_fetch
    logic granted;
    logic open_limit;

    assign next_slot[out] = N_OUTPUTS == 1 ? slot_t'(ring_r[out]) :
        slot_t'(out * OUTPUT_SLOTS) | slot_t'(ring_r[out]);
    assign granted = fetch_valid && fetch_output == OUTPUT_W'(out);
    assign open_limit = N_OUTPUTS > 1 && 32'(open_r[out]) >= EVENT_DEPTH;

    // A cell written into the stream store next cycle blocks the header write
    assign fetch_request[out] = landed_r[next_slot[out]] && header_room_r[out] != '0 &&
        !cell_due[out] && !open_limit;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ring_r[out]        <= '0;
        header_room_r[out] <= RETURN_COUNT_W'(RETURN_DEPTH);
        open_r[out]        <= '0;
      end else begin
        if (granted) begin
          ring_r[out] <= ring_r[out] + 1'b1;
        end
        header_room_r[out] <= header_room_r[out] - RETURN_COUNT_W'(granted) +
            RETURN_COUNT_W'(header_pop[out]);
        open_r[out] <= open_r[out] + OPEN_W'(granted) -
            OPEN_W'(end_valid[out] && packet_end[out].discard) - OPEN_W'(event_taken[out]);
      end
    end
  end

  assign fetch_valid = |fetch_request;
  assign fetch_output = output_t'(round_robin_pick(
      N_PORTS_MAX'(fetch_request), 32'(fetch_pointer_r), N_OUTPUTS
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pointer_r <= '0;
      fetch_valid_r   <= 1'b0;
    end else begin
      if (fetch_valid) begin
        fetch_pointer_r <= output_t'(round_robin_next(32'(fetch_output), N_OUTPUTS));
      end
      fetch_valid_r <= fetch_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_output_r <= fetch_output;
  end

  // Split the slot into its header piece and the cells still to read
  assign slot_row = slot_row_t'(slot_bits);
  assign last_payload_bytes = slot_row.length[7:0] - slot_row.enq_header_len[7:0];

  always_comb begin
    header_tag.module_id = slot_row.module_id;
    header_tag.discard = slot_row.dropped;
    header_tag.has_cells = slot_row.enq_header_len > CELL_HEADER_BYTES || slot_row.payload_cells != '0;
    header_tag.landed_len = slot_row.landed_len;
    if (!slot_row.dropped) begin
      header_tag.bytes = PIECE_BYTES_W'(slot_row.header_len);
    end else if (slot_row.enq_header_len > CELL_HEADER_BYTES) begin
      header_tag.bytes = PIECE_BYTES_W'(CELL_BYTES);
    end else begin
      header_tag.bytes = PIECE_BYTES_W'(slot_row.enq_header_len);
    end
  end

  always_comb begin
    packet.module_id = slot_row.module_id;
    packet.two_headers = slot_row.enq_header_len > CELL_HEADER_BYTES;
    packet.header_cell1 = slot_row.header_cell1;
    packet.second_bytes = CELL_BYTES_W'(slot_row.enq_header_len - CELL_HEADER_BYTES);
    packet.payload_head = slot_row.payload_head;
    packet.payload_cells = slot_row.payload_cells;
    packet.last_bytes = last_payload_bytes == '0 ? CELL_BYTES_W'(CELL_BYTES) :
        CELL_BYTES_W'(last_payload_bytes);
  end

  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_push
    assign header_push[out] = fetch_valid_r && fetch_output_r == OUTPUT_W'(out);
    assign packet_push[out] = header_push[out] && header_tag.has_cells;
  end

  mns_landing_reader #(
      .N_OUTPUTS   (N_OUTPUTS),
      .RETURN_DEPTH(RETURN_DEPTH)
  ) u_reader (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_packet_valid   (packet_push),
      .i_packet         (packet),
      .o_read_valid     (o_read_valid),
      .o_read_cell      (o_read_cell),
      .o_read_release   (o_read_release),
      .o_read_module    (o_read_module),
      .i_read_ready     (i_read_ready),
      .i_read_data_valid(i_read_data_valid),
      .i_read_data      (i_read_data),
      .i_read_next      (i_read_next),
      .o_cell_due       (cell_due),
      .o_cell_valid     (cell_valid),
      .o_cell           (cell_data),
      .i_cell_pop       (cell_pop)
  );

  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_output
    mns_landing_stream #(
        .OUT_BYTES   (OUT_BYTES),
        .RETURN_DEPTH(RETURN_DEPTH)
    ) u_stream (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_header_valid(header_push[out]),
        .i_header_tag  (header_tag),
        .i_header_data (slot_row.header),
        .o_header_pop  (header_pop[out]),
        .i_cell_valid  (cell_valid[out]),
        .i_cell        (cell_data),
        .o_cell_pop    (cell_pop[out]),
        .o_tx_tvalid   (o_tx_tvalid[out]),
        .i_tx_tready   (i_tx_tready[out]),
        .o_tx_tdata    (o_tx_tdata[out*OUT_W+:OUT_W]),
        .o_tx_tkeep    (o_tx_tkeep[out*OUT_BYTES+:OUT_BYTES]),
        .o_tx_tlast    (o_tx_tlast[out]),
        .o_tx_tuser    (o_tx_tuser[out]),
        .o_tx_tdest    (o_tx_tdest[out*MODULE_W+:MODULE_W]),
        .o_end         (packet_end[out])
    );

    assign end_valid[out] = packet_end[out].valid;
    assign end_sent[out]  = packet_end[out].valid && !packet_end[out].discard;
  end

  // Free the slot in the cycle after its last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= '0;
    end else begin
      slot_free_r <= end_valid;
    end
  end

  assign o_slot_free = slot_free_r;

  // Count each packet that left, one cycle after its last beat
  if (N_OUTPUTS == 1) begin : g_one_event
    assign event_taken = end_sent;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tx_event_r <= '0;
      end else begin
        tx_event_r.valid     <= end_sent[0];
        tx_event_r.module_id <= packet_end[0].module_id;
        tx_event_r.bytes     <= packet_end[0].length;
      end
    end
  end else begin : g_event_queues
    // Packets that end on several outputs in one cycle queue their events,
    // and the oldest of each output leaves first, round robin
    logic    [N_OUTPUTS-1:0] event_request;
    logic    [N_OUTPUTS-1:0] queue_empty;
    logic    [N_OUTPUTS-1:0] queue_full;
    tx_t                     queue_head      [N_OUTPUTS];
    tx_t                     candidate       [N_OUTPUTS];
    logic                    event_valid;
    output_t                 event_output;
    output_t                 event_pointer_r;

    for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_queue
      tx_t                              ended;
      logic [          $bits(tx_t)-1:0] head_bits;
      logic [$clog2(EVENT_DEPTH+1)-1:0] unused_count;
      logic                             push;

      assign ended.module_id = packet_end[out].module_id;
      assign ended.length = packet_end[out].length;
      assign push = end_sent[out] && !(event_taken[out] && queue_empty[out]);

      mns_fifo #(
          .WIDTH($bits(tx_t)),
          .DEPTH(EVENT_DEPTH)
      ) u_events (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_push     (push),
          .i_push_data(ended),
          .o_full     (queue_full[out]),
          .i_pop      (event_taken[out] && !queue_empty[out]),
          .o_pop_data (head_bits),
          .o_empty    (queue_empty[out]),
          .o_count    (unused_count)
      );

      assign queue_head[out] = tx_t'(head_bits);
      assign candidate[out] = queue_empty[out] ? ended : queue_head[out];
      assign event_request[out] = !queue_empty[out] || end_sent[out];
      assign event_taken[out] = event_valid && event_output == OUTPUT_W'(out);

`ifndef SYNTHESIS
      a_event_room :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !queue_full[out]);
`endif
    end

    assign event_valid = |event_request;
    assign event_output = output_t'(round_robin_pick(
        N_PORTS_MAX'(event_request), 32'(event_pointer_r), N_OUTPUTS
    ));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        event_pointer_r <= '0;
        tx_event_r      <= '0;
      end else begin
        if (event_valid) begin
          event_pointer_r <= output_t'(round_robin_next(32'(event_output), N_OUTPUTS));
        end
        tx_event_r.valid     <= event_valid;
        tx_event_r.module_id <= candidate[event_output].module_id;
        tx_event_r.bytes     <= candidate[event_output].length;
      end
    end
  end

  assign o_tx_event = tx_event_r;

`ifndef SYNTHESIS
  a_land_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land_valid_r |-> !landed_r[land_egress_r.slot]);
  a_land_slot_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land_valid_r |-> N_OUTPUTS == 1 || 32'(land_egress_r.slot) / OUTPUT_SLOTS ==
      32'(land_egress_r.out_port));
  a_land_header_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land_valid_r && !land_dropped_r |-> land_header_len_r != '0 &&
      land_header_len_r <= HEADER_LEN_W'(HEADER_MAX_BYTES));
  a_land_enq_header_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land_valid_r |-> land_egress_r.header_len != '0 &&
      land_egress_r.header_len <= HEADER_LEN_W'(HEADER_MAX_BYTES) &&
      land_length_r >= len_t'(land_egress_r.header_len));
  a_land_payload_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land_valid_r |-> 32'(land_payload_cells_r) ==
      (32'(land_length_r - len_t'(land_egress_r.header_len)) +
      CELL_BYTES - 1) >> $clog2(
      CELL_BYTES
  ));
  a_release_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_header_release |-> i_header_valid);
  a_header_room_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(header_room_r[0]) <= RETURN_DEPTH);
`endif

endmodule
