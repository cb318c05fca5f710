// Egress cell reader

module mns_egress_reader
  import mns_pkg::*;
  import mns_egress_pkg::*;
#(
    parameter int N_OUTPUTS    = 1,
    parameter int RETURN_DEPTH = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Descriptor writes at enqueue
    input  logic                       i_desc_wr_valid,
    input  cell_t                      i_desc_wr_cell,
    input  desc_row_t                  i_desc_wr_row,
    // Scheduled packets
    input  logic       [N_OUTPUTS-1:0] i_issue_valid,
    input  issue_t     [N_OUTPUTS-1:0] i_issue,
    output logic       [N_OUTPUTS-1:0] o_issue_pop,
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
    output logic       [N_OUTPUTS-1:0] o_cell_valid,
    output cell_data_t                 o_cell,
    input  logic       [N_OUTPUTS-1:0] i_cell_pop,
    output count_ev_t                  o_tx_event
);

  localparam int OUTPUT_W = $clog2(N_OUTPUTS) > 0 ? $clog2(N_OUTPUTS) : 1;
  localparam int PACKET_DEPTH = 4;
  localparam int PACKET_COUNT_W = $clog2(PACKET_DEPTH + 1);
  localparam int RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);
  localparam int DESC_W = $bits(desc_row_t);
  localparam int PACKET_W = $bits(packet_t);
  localparam cell_bytes_t FULL_CELL = CELL_BYTES_W'(CELL_BYTES);
  localparam header_len_t CELL_HEADER_BYTES = HEADER_LEN_W'(CELL_BYTES);

  typedef logic [OUTPUT_W-1:0] output_t;
  typedef logic [RETURN_COUNT_W-1:0] return_count_t;

  // Descriptor fetch
  logic           [          N_OUTPUTS-1:0] fetch_request;
  logic                                     fetch_valid;
  output_t                                  fetch_output;
  output_t                                  fetch_pointer_r;
  logic                                     desc_valid_r;
  output_t                                  desc_output_r;
  issue_t                                   desc_issue_r;
  logic           [             DESC_W-1:0] desc_rd_data;
  desc_row_t                                desc_row;
  packet_t                                  desc_packet;
  len_t                                     payload_bytes;
  count_ev_t                                tx_event_r;

  // Packet FIFOs
  logic           [          N_OUTPUTS-1:0] packet_push;
  logic           [          N_OUTPUTS-1:0] packet_pop;
  logic           [          N_OUTPUTS-1:0] packet_empty;
  logic           [          N_OUTPUTS-1:0] packet_full;
  logic           [     PACKET_COUNT_W-1:0] packet_count     [          N_OUTPUTS];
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

  // Round robin pick of the first requester at or after a pointer
  function automatic output_t pick(input logic [N_OUTPUTS-1:0] request, input output_t pointer);
    output_t choice;
    logic    found;
    int      index;
    choice = pointer;
    found  = 1'b0;
    for (int step = 0; step < N_OUTPUTS; step++) begin
      index = 32'(pointer) + step;
      if (index >= N_OUTPUTS) begin
        index = index - N_OUTPUTS;
      end
      if (!found && request[index]) begin
        choice = OUTPUT_W'(index);
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  function automatic output_t after(input output_t grant);
    return 32'(grant) == N_OUTPUTS - 1 ? '0 : grant + 1'b1;
  endfunction

  // Pick an output with a scheduled packet and room for its context
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_fetch_request
    logic [PACKET_COUNT_W:0] pending;

    assign pending = (PACKET_COUNT_W + 1)'(packet_count[out]) +
        (PACKET_COUNT_W + 1)'(desc_valid_r && desc_output_r == OUTPUT_W'(out));
    assign fetch_request[out] = i_issue_valid[out] && pending < (PACKET_COUNT_W + 1)'(PACKET_DEPTH);
    assign o_issue_pop[out] = fetch_valid && fetch_output == OUTPUT_W'(out);
  end

  assign fetch_valid  = |fetch_request;
  assign fetch_output = pick(fetch_request, fetch_pointer_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pointer_r <= '0;
      desc_valid_r    <= 1'b0;
    end else begin
      if (fetch_valid) begin
        fetch_pointer_r <= after(fetch_output);
      end
      desc_valid_r <= fetch_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    desc_output_r <= fetch_output;
    desc_issue_r  <= i_issue[fetch_output];
  end

  // Descriptors by first header cell
  mns_ram_1r1w #(
      .DEPTH(N_CELLS),
      .WIDTH(DESC_W)
  ) u_desc (
      .i_clk         (i_clk),
      .i_wr_en       (i_desc_wr_valid),
      .i_wr_addr     (i_desc_wr_cell),
      .i_wr_data     (i_desc_wr_row),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (fetch_valid),
      .i_rd_addr     (i_issue[fetch_output].entry.first_cell),
      .o_rd_data     (desc_rd_data)
  );

  // Work out the cell byte counts of the packet
  assign desc_row = desc_row_t'(desc_rd_data);
  assign payload_bytes = desc_issue_r.entry.length - len_t'(desc_row.header_len);

  always_comb begin
    desc_packet.module_id = desc_issue_r.module_id;
    desc_packet.header_cell0 = desc_issue_r.entry.first_cell;
    desc_packet.header_cell1 = desc_row.header_cell;
    desc_packet.two_headers = desc_row.header_len > CELL_HEADER_BYTES;
    desc_packet.first_bytes = desc_packet.two_headers ? FULL_CELL : desc_row.header_len;
    desc_packet.second_bytes = desc_row.header_len - CELL_HEADER_BYTES;
    desc_packet.payload_head = desc_row.payload_head;
    desc_packet.payload_cells = desc_row.payload_cells;
    desc_packet.last_bytes    = payload_bytes[7:0] == '0 ? FULL_CELL :
        CELL_BYTES_W'(payload_bytes[7:0]);
  end

  // Count the packet as it leaves its queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_event_r <= '0;
    end else begin
      tx_event_r.valid     <= desc_valid_r;
      tx_event_r.module_id <= desc_issue_r.module_id;
      tx_event_r.bytes     <= desc_issue_r.entry.length;
    end
  end

  assign o_tx_event = tx_event_r;

  // Packets waiting for their cell reads
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_packet
    logic [PACKET_W-1:0] head_bits;

    assign packet_push[out] = desc_valid_r && desc_output_r == OUTPUT_W'(out);

    mns_fifo #(
        .WIDTH(PACKET_W),
        .DEPTH(PACKET_DEPTH)
    ) u_packets (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (packet_push[out]),
        .i_push_data(desc_packet),
        .o_full     (packet_full[out]),
        .i_pop      (packet_pop[out]),
        .o_pop_data (head_bits),
        .o_empty    (packet_empty[out]),
        .o_count    (packet_count[out])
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
      read_tag[out].module_id   = context_packet_r[out].module_id;
      read_tag[out].chain       = 1'b0;
      case (context_step_r[out])
        STEP_HEADER0: begin
          read_tag[out].bytes = context_packet_r[out].first_bytes;
          read_tag[out].last  = !context_packet_r[out].two_headers && context_packet_r[out].payload_cells == '0;
        end
        STEP_HEADER1: begin
          read_tag[out].bytes = context_packet_r[out].second_bytes;
          read_tag[out].last  = context_packet_r[out].payload_cells == '0;
        end
        default: begin
          read_tag[out].bytes = last_payload ? context_packet_r[out].last_bytes : FULL_CELL;
          read_tag[out].last  = last_payload;
          read_tag[out].chain = !last_payload;
        end
      endcase
    end
  end

  // One cell read per cycle
  assign read_grant_valid = |read_request;
  assign read_grant = pick(read_request, read_pointer_r);
  assign read_taken = read_grant_valid && i_read_ready;

  assign o_read_valid = read_grant_valid;
  assign o_read_cell = context_cell_r[read_grant];
  assign o_read_release = read_grant_valid;
  assign o_read_module = context_packet_r[read_grant].module_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pointer_r <= '0;
    end else if (read_taken) begin
      read_pointer_r <= after(read_grant);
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
  // because their cell RAMs are macros and i_read_data comes from a port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_valid_r <= 1'b0;
    end else begin
      cell_valid_r <= tag_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_out_valid) begin
      cell_port_r      <= tag_out.output_port;
      cell_r.module_id <= tag_out.module_id;
      cell_r.bytes     <= tag_out.bytes;
      cell_r.last      <= tag_out.last;
      cell_r.data      <= i_read_data;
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

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        context_valid_r[out] <= 1'b0;
        context_wait_r[out]  <= 1'b0;
        context_step_r[out]  <= STEP_HEADER0;
      end else if (load) begin
        context_valid_r[out] <= 1'b1;
        context_wait_r[out]  <= 1'b0;
        context_step_r[out]  <= STEP_HEADER0;
      end else if (done_here) begin
        context_valid_r[out] <= 1'b0;
      end else if (taken_here) begin
        case (context_step_r[out])
          STEP_HEADER0: begin
            context_step_r[out] <= context_packet_r[out].two_headers ? STEP_HEADER1 : STEP_PAYLOAD;
          end
          STEP_HEADER1: begin
            context_step_r[out] <= STEP_PAYLOAD;
          end
          default: begin
            context_wait_r[out] <= 1'b1;
          end
        endcase
      end else if (chain_here) begin
        context_wait_r[out] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (load) begin
        context_packet_r[out] <= packet_head[out];
        context_cell_r[out]   <= packet_head[out].header_cell0;
        context_left_r[out]   <= packet_head[out].payload_cells;
      end else if (taken_here) begin
        case (context_step_r[out])
          STEP_HEADER0: begin
            context_cell_r[out] <= context_packet_r[out].two_headers ?
                context_packet_r[out].header_cell1 : context_packet_r[out].payload_head;
          end
          STEP_HEADER1: begin
            context_cell_r[out] <= context_packet_r[out].payload_head;
          end
          default: begin
            context_left_r[out] <= context_left_r[out] - 1'b1;
          end
        endcase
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) packet_push[out] |-> !packet_full[out]);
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
  a_header_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_valid_r |-> desc_row.header_len != '0 &&
      desc_row.header_len <= HEADER_LEN_W'(HEADER_MAX_BYTES));
  a_payload_cells_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_valid_r |-> (desc_row.payload_cells == '0) == (payload_bytes == '0) &&
      32'(desc_row.payload_cells) == (32'(payload_bytes) + CELL_BYTES - 1) >> $clog2(
      CELL_BYTES
  ));
`endif

endmodule
