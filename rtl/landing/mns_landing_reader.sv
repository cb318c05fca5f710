// Landing cell reader

module mns_landing_reader
  import mns_pkg::*;
  import mns_landing_pkg::*;
#(
    parameter int N_OUTPUTS    = 1,
    parameter int RETURN_DEPTH = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Packets with cells to read, from the landing RAM
    input  logic       [N_OUTPUTS-1:0] i_packet_valid,
    input  packet_t                    i_packet,
    // Buffer read port
    output logic                       o_read_valid,
    output cell_t                      o_read_cell,
    output logic                       o_read_release,
    output module_id_t                 o_read_module,
    input  logic                       i_read_ready,
    input  logic                       i_read_data_valid,
    input  logic       [   CELL_W-1:0] i_read_data,
    input  cell_t                      i_read_next,
    // Cells to the output streams
    output logic       [N_OUTPUTS-1:0] o_cell_due,
    output logic       [N_OUTPUTS-1:0] o_cell_valid,
    output cell_data_t                 o_cell,
    input  logic       [N_OUTPUTS-1:0] i_cell_pop
);

  localparam int OUTPUT_W = $clog2(N_OUTPUTS) > 0 ? $clog2(N_OUTPUTS) : 1;
  localparam int PACKET_DEPTH = RETURN_DEPTH;
  localparam int QUEUE_COUNT_W = $clog2(PACKET_DEPTH + 1);
  localparam int RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);
  localparam int PACKET_W = $bits(packet_t);

  typedef logic [OUTPUT_W-1:0] output_t;
  typedef logic [RETURN_COUNT_W-1:0] return_count_t;

  // Packet FIFOs
  logic           [          N_OUTPUTS-1:0] packet_pop;
  logic           [          N_OUTPUTS-1:0] packet_empty;
  logic           [          N_OUTPUTS-1:0] packet_full;
  packet_t                                  packet_head      [          N_OUTPUTS];

  // Read contexts
  logic                                     context_valid_r  [          N_OUTPUTS];
  step_t                                    context_step_r   [          N_OUTPUTS];
  cell_t                                    context_cell_r   [          N_OUTPUTS];
  logic                                     context_wait_r   [          N_OUTPUTS];
  payload_cells_t                           context_left_r   [          N_OUTPUTS];
  packet_t                                  context_packet_r [          N_OUTPUTS];
  return_count_t                            return_count_r   [          N_OUTPUTS];

  logic           [          N_OUTPUTS-1:0] read_request;
  read_tag_t                                read_tag         [          N_OUTPUTS];
  logic                                     read_grant_valid;
  output_t                                  read_grant;
  output_t                                  read_pointer_r;
  logic                                     read_taken;

  // Tags in flight
  logic           [BUFFER_READ_LATENCY-1:0] tag_valid_q;
  read_tag_t                                tag_q            [BUFFER_READ_LATENCY];
  read_tag_t                                tag_out;
  logic                                     tag_out_valid;

  // Returned cells
  logic                                     cell_valid_r;
  port_t                                    cell_port_r;
  cell_data_t                               cell_r;

  if (N_OUTPUTS < 1 || N_OUTPUTS > N_PORTS_MAX) begin : g_bad_outputs
    $error("N_OUTPUTS must be 1 to %0d", N_PORTS_MAX);
  end

  // Packets waiting for their cell reads
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_packet
    logic [     PACKET_W-1:0] head_bits;
    logic [QUEUE_COUNT_W-1:0] unused_packet_count;

    mns_fifo #(
        .WIDTH(PACKET_W),
        .DEPTH(PACKET_DEPTH)
    ) u_packets (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (i_packet_valid[out]),
        .i_push_data(i_packet),
        .o_full     (packet_full[out]),
        .i_pop      (packet_pop[out]),
        .o_pop_data (head_bits),
        .o_empty    (packet_empty[out]),
        .o_count    (unused_packet_count)
    );

    assign packet_head[out] = packet_t'(head_bits);
  end

  // Next cell of each context
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_request
    logic last_payload;

    assign last_payload = context_left_r[out] == PAYLOAD_CELLS_W'(1);

    assign read_request[out] = context_valid_r[out] && !context_wait_r[out] &&
        32'(return_count_r[out]) < RETURN_DEPTH;

    always_comb begin
      read_tag[out].output_port = PORT_W'(out);
      read_tag[out].chain       = 1'b0;
      if (context_step_r[out] == STEP_HEADER1) begin
        read_tag[out].bytes = context_packet_r[out].second_bytes;
        read_tag[out].last  = context_packet_r[out].payload_cells == '0;
      end else begin
        read_tag[out].bytes = last_payload ? context_packet_r[out].last_bytes : CELL_BYTES_W'(CELL_BYTES);
        read_tag[out].last = last_payload;
        read_tag[out].chain = !last_payload;
      end
    end
  end

  // One cell read per cycle
  assign read_grant_valid = |read_request;
  assign read_grant = output_t'(round_robin_pick(
      N_PORTS_MAX'(read_request), 32'(read_pointer_r), N_OUTPUTS
  ));
  assign read_taken = read_grant_valid && i_read_ready;

  assign o_read_valid = read_grant_valid;
  assign o_read_cell = context_cell_r[read_grant];
  assign o_read_release = read_grant_valid;
  assign o_read_module = context_packet_r[read_grant].module_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pointer_r <= '0;
    end else if (read_taken) begin
      read_pointer_r <= output_t'(round_robin_next(32'(read_grant), N_OUTPUTS));
    end
  end

  // Match returned data with its tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[BUFFER_READ_LATENCY-2:0], read_taken};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_q[0] <= read_tag[read_grant];
    for (int stage = 1; stage < BUFFER_READ_LATENCY; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  assign tag_out = tag_q[BUFFER_READ_LATENCY-1];
  assign tag_out_valid = tag_valid_q[BUFFER_READ_LATENCY-1];

  // Register each returned cell with its tag before the output streams,
  // because their stores are macros and i_read_data comes from a port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_valid_r <= 1'b0;
    end else begin
      cell_valid_r <= tag_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_out_valid) begin
      cell_port_r  <= tag_out.output_port;
      cell_r.bytes <= tag_out.bytes;
      cell_r.last  <= tag_out.last;
      cell_r.data  <= i_read_data;
    end
  end

  assign o_cell = cell_r;

  // Advance each context
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_context
    logic taken_here;
    logic done_here;
    logic chain_here;
    logic load;

    assign taken_here = read_taken && read_grant == OUTPUT_W'(out);
    assign done_here = taken_here && read_tag[out].last;
    assign chain_here = tag_out_valid && tag_out.chain && tag_out.output_port == PORT_W'(out);
    assign load = !packet_empty[out] && (!context_valid_r[out] || done_here);
    assign packet_pop[out] = load;
    assign o_cell_valid[out] = cell_valid_r && cell_port_r == PORT_W'(out);

    // A cell reaches the stream in the next cycle, so its store takes no header then
    assign o_cell_due[out] = tag_out_valid && tag_out.output_port == PORT_W'(out);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        context_valid_r[out] <= 1'b0;
        context_wait_r[out]  <= 1'b0;
        context_step_r[out]  <= STEP_HEADER1;
      end else if (load) begin
        context_valid_r[out] <= 1'b1;
        context_wait_r[out]  <= 1'b0;
        context_step_r[out]  <= packet_head[out].two_headers ? STEP_HEADER1 : STEP_PAYLOAD;
      end else if (done_here) begin
        context_valid_r[out] <= 1'b0;
      end else if (taken_here) begin
        if (context_step_r[out] == STEP_HEADER1) begin
          context_step_r[out] <= STEP_PAYLOAD;
        end else begin
          context_wait_r[out] <= 1'b1;
        end
      end else if (chain_here) begin
        context_wait_r[out] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (load) begin
        context_packet_r[out] <= packet_head[out];
        context_cell_r[out]   <= packet_head[out].two_headers ?
            packet_head[out].header_cell1 : packet_head[out].payload_head;
        context_left_r[out] <= packet_head[out].payload_cells;
      end else if (taken_here) begin
        if (context_step_r[out] == STEP_HEADER1) begin
          context_cell_r[out] <= context_packet_r[out].payload_head;
        end else begin
          context_left_r[out] <= context_left_r[out] - 1'b1;
        end
      end else if (chain_here) begin
        context_cell_r[out] <= i_read_next;
      end
    end

    // Reserve a return slot at every read
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        return_count_r[out] <= '0;
      end else begin
        return_count_r[out] <= return_count_r[out] + RETURN_COUNT_W'(taken_here) -
            RETURN_COUNT_W'(i_cell_pop[out]);
      end
    end

`ifndef SYNTHESIS
    a_return_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(return_count_r[out]) <= RETURN_DEPTH);
    a_pop_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_pop[out] |-> return_count_r[out] != '0);
    a_packet_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_packet_valid[out] |-> !packet_full[out]);
    a_packet_has_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_packet_valid[out] |-> i_packet.two_headers || i_packet.payload_cells != '0);
    a_chain_while_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_here |-> context_wait_r[out]);
    a_payload_left :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        context_valid_r[out] && context_step_r[out] == STEP_PAYLOAD |-> context_left_r[out] != '0);
`endif
  end

`ifndef SYNTHESIS
  // A refused read is presented again, unless another output takes the turn
  if (N_OUTPUTS == 1) begin : g_read_held
    a_read_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_read_valid && !i_read_ready |=> o_read_valid && $stable(
        o_read_cell
    ));
  end

  a_data_with_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_data_valid == tag_out_valid);
  a_one_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_packet_valid));
`endif

endmodule
