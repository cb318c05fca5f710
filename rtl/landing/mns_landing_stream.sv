// Output stream of one output

module mns_landing_stream
  import mns_pkg::*;
  import mns_landing_pkg::*;
#(
    parameter int OUT_BYTES    = 128,
    parameter int RETURN_DEPTH = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Landed headers
    input  logic                          i_header_valid,
    input  header_tag_t                   i_header_tag,
    input  logic        [   HEADER_W-1:0] i_header_data,
    output logic                          o_header_pop,
    // Cells from the reader
    input  logic                          i_cell_valid,
    input  cell_data_t                    i_cell,
    output logic                          o_cell_pop,
    // Transmit stream
    output logic                          o_tx_tvalid,
    input  logic                          i_tx_tready,
    output logic        [OUT_BYTES*8-1:0] o_tx_tdata,
    output logic        [  OUT_BYTES-1:0] o_tx_tkeep,
    output logic                          o_tx_tlast,
    output logic                          o_tx_tuser,
    output module_id_t                    o_tx_tdest,
    output packet_end_t                   o_end
);

  localparam int OUT_W = OUT_BYTES * 8;
  localparam int OUT_SHIFT = $clog2(OUT_BYTES);
  localparam int N_CHUNKS = (HEADER_MAX_BYTES + OUT_BYTES - 1) / OUT_BYTES;
  localparam int CHUNK_W = N_CHUNKS > 1 ? $clog2(N_CHUNKS) : 1;
  localparam int PADDED_W = N_CHUNKS * OUT_W;
  localparam int COUNT_W = $clog2(OUT_BYTES + 1);
  localparam int SLOT_W = $clog2(RETURN_DEPTH);
  localparam int RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);
  localparam int STORE_DEPTH = 2 * RETURN_DEPTH;
  localparam int STORE_ADDR_W = SLOT_W + 1;
  localparam int BEAT_DEPTH = 2;
  localparam logic [COUNT_W-1:0] FULL_BEAT = COUNT_W'(OUT_BYTES);
  localparam logic REGION_HEADER = 1'b0;
  localparam logic REGION_CELL = 1'b1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [STORE_ADDR_W-1:0] store_addr_t;

  typedef struct packed {
    cell_bytes_t bytes;
    logic        last;
  } cell_tag_t;

  // Packet fields that travel with every chunk
  typedef struct packed {
    module_id_t module_id;
    logic       discard;
    len_t       length;
  } owner_t;

  typedef struct packed {
    owner_t           owner;
    logic             first;
    logic             last;
    count_t           count;
    logic [OUT_W-1:0] data;
  } beat_t;

  localparam int HEADER_TAG_W = $bits(header_tag_t);
  localparam int CELL_TAG_W = $bits(cell_tag_t);
  localparam int BEAT_W = $bits(beat_t);

  // Piece store
  cell_tag_t                               cell_tag;
  logic         [        HEADER_TAG_W-1:0] header_tag_bits;
  logic         [          CELL_TAG_W-1:0] cell_tag_bits;
  header_tag_t                             header_head;
  cell_tag_t                               cell_head;
  logic                                    header_full;
  logic                                    header_empty;
  logic         [      RETURN_COUNT_W-1:0] header_count;
  logic                                    cell_full;
  logic                                    cell_empty;
  logic         [      RETURN_COUNT_W-1:0] cell_count;
  slot_t                                   header_write_r;
  slot_t                                   header_read_r;
  slot_t                                   cell_write_r;
  slot_t                                   cell_read_r;
  logic                                    store_write;
  store_addr_t                             store_write_addr;
  logic         [            HEADER_W-1:0] store_write_data;
  logic                                    store_read;
  store_addr_t                             store_read_addr;
  logic         [            HEADER_W-1:0] store_data;
  logic         [            PADDED_W-1:0] piece_data;

  // Piece sequence
  logic                                    cell_mode_r;
  logic                                    loaded_r;
  owner_t                                  packet_r;
  owner_t                                  piece_owner;
  piece_bytes_t                            piece_bytes;
  logic                                    piece_last;
  logic                                    piece_done;
  logic                                    next_cell_mode;
  logic                                    next_ready;
  store_addr_t                             next_addr;
  logic                                    head_ready;
  store_addr_t                             head_addr;

  // Chunk stage
  chunk_t                                  chunk_index_r;
  piece_bytes_t                            chunk_offset;
  piece_bytes_t                            chunk_remaining;
  logic                                    chunk_last_of_piece;
  count_t                                  chunk_bytes;
  logic         [               OUT_W-1:0] chunk_slice;
  logic         [               OUT_W-1:0] chunk_keep;
  logic         [               OUT_W-1:0] chunk_masked;
  logic                                    chunk_take;
  logic                                    chunk_valid_r;
  logic         [               OUT_W-1:0] chunk_data_r;
  count_t                                  chunk_bytes_r;
  logic                                    chunk_last_r;
  owner_t                                  chunk_owner_r;
  logic                                    chunk_consume;

  // Merge stage
  count_t                                  residue_bytes_r;
  logic         [               OUT_W-1:0] residue_r;
  logic                                    flush_r;
  owner_t                                  flush_owner_r;
  logic         [             2*OUT_W-1:0] shifted;
  logic         [               OUT_W-1:0] merged;
  logic         [               COUNT_W:0] total;
  logic                                    beat_open_r;
  logic                                    beat_push;
  beat_t                                   beat_in;
  logic                                    beat_full;
  logic                                    beat_empty;
  logic         [              BEAT_W-1:0] beat_bits;
  beat_t                                   beat_out;
  logic                                    beat_pop;
  logic         [$clog2(BEAT_DEPTH+1)-1:0] unused_beat_count;

  if (CELL_BYTES % OUT_BYTES != 0 || OUT_BYTES != 2 ** OUT_SHIFT) begin : g_bad_width
    $error("OUT_BYTES must be a power of two that divides the cell");
  end

  if (RETURN_DEPTH != 2 ** SLOT_W) begin : g_bad_depth
    $error("RETURN_DEPTH must be a power of two");
  end

  // Keep headers and cells in two regions of one RAM, each with its tag FIFO
  assign cell_tag.bytes = i_cell.bytes;
  assign cell_tag.last  = i_cell.last;

  mns_fifo #(
      .WIDTH(HEADER_TAG_W),
      .DEPTH(RETURN_DEPTH)
  ) u_header_tags (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_header_valid),
      .i_push_data(i_header_tag),
      .o_full     (header_full),
      .i_pop      (o_header_pop),
      .o_pop_data (header_tag_bits),
      .o_empty    (header_empty),
      .o_count    (header_count)
  );

  mns_fifo #(
      .WIDTH(CELL_TAG_W),
      .DEPTH(RETURN_DEPTH)
  ) u_cell_tags (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_cell_valid),
      .i_push_data(cell_tag),
      .o_full     (cell_full),
      .i_pop      (o_cell_pop),
      .o_pop_data (cell_tag_bits),
      .o_empty    (cell_empty),
      .o_count    (cell_count)
  );

  assign header_head = header_tag_t'(header_tag_bits);
  assign cell_head = cell_tag_t'(cell_tag_bits);

  assign store_write = i_header_valid || i_cell_valid;
  assign store_write_addr = i_header_valid ? {REGION_HEADER, header_write_r} : {REGION_CELL, cell_write_r};
  assign store_write_data = i_header_valid ? i_header_data : HEADER_W'(i_cell.data);

  mns_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(HEADER_W)
  ) u_store (
      .i_clk         (i_clk),
      .i_wr_en       (store_write),
      .i_wr_addr     (store_write_addr),
      .i_wr_data     (store_write_data),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (store_read),
      .i_rd_addr     (store_read_addr),
      .o_rd_data     (store_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_write_r <= '0;
      header_read_r  <= '0;
      cell_write_r   <= '0;
      cell_read_r    <= '0;
    end else begin
      if (i_header_valid) begin
        header_write_r <= header_write_r + 1'b1;
      end
      if (i_cell_valid) begin
        cell_write_r <= cell_write_r + 1'b1;
      end
      if (o_header_pop) begin
        header_read_r <= header_read_r + 1'b1;
      end
      if (o_cell_pop) begin
        cell_read_r <= cell_read_r + 1'b1;
      end
    end
  end

  // Current piece: a header, then the cells of its packet
  assign piece_owner.module_id = cell_mode_r ? packet_r.module_id : header_head.module_id;
  assign piece_owner.discard = cell_mode_r ? packet_r.discard : header_head.discard;
  assign piece_owner.length = cell_mode_r ? packet_r.length : header_head.landed_len;
  assign piece_bytes = cell_mode_r ? PIECE_BYTES_W'(cell_head.bytes) : header_head.bytes;
  assign piece_last = cell_mode_r ? cell_head.last : !header_head.has_cells;

  assign piece_done = chunk_take && chunk_last_of_piece;
  assign o_header_pop = piece_done && !cell_mode_r;
  assign o_cell_pop = piece_done && cell_mode_r;

  // Find the piece after the current one, behind it in its own FIFO or at the head of the other
  always_comb begin
    next_cell_mode = !piece_last;
    if (next_cell_mode) begin
      next_addr  = {REGION_CELL, cell_mode_r ? cell_read_r + 1'b1 : cell_read_r};
      next_ready = cell_count > (cell_mode_r ? RETURN_COUNT_W'(1) : RETURN_COUNT_W'(0));
    end else begin
      next_addr  = {REGION_HEADER, cell_mode_r ? header_read_r : header_read_r + 1'b1};
      next_ready = header_count > (cell_mode_r ? RETURN_COUNT_W'(0) : RETURN_COUNT_W'(1));
    end
  end

  assign head_ready = cell_mode_r ? !cell_empty : !header_empty;
  assign head_addr = cell_mode_r ? {REGION_CELL, cell_read_r} : {REGION_HEADER, header_read_r};

  // Read the head piece ahead of its chunks, the next one as the last chunk goes
  assign store_read = (!loaded_r && head_ready) || (piece_done && next_ready);
  assign store_read_addr = loaded_r ? next_addr : head_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r    <= 1'b0;
      cell_mode_r <= 1'b0;
    end else if (piece_done) begin
      loaded_r    <= next_ready;
      cell_mode_r <= next_cell_mode;
    end else if (store_read) begin
      loaded_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_header_pop) begin
      packet_r.module_id <= header_head.module_id;
      packet_r.discard   <= header_head.discard;
      packet_r.length    <= header_head.landed_len;
    end
  end

  // Cut the piece into output-sized chunks
  assign piece_data = PADDED_W'(store_data);
  assign chunk_offset = PIECE_BYTES_W'(chunk_index_r) << OUT_SHIFT;
  assign chunk_remaining = piece_bytes - chunk_offset;
  assign chunk_last_of_piece = chunk_remaining <= PIECE_BYTES_W'(OUT_BYTES);
  assign chunk_bytes = chunk_last_of_piece ? COUNT_W'(chunk_remaining) : FULL_BEAT;
  assign chunk_slice = piece_data[chunk_index_r*OUT_W+:OUT_W];

  // Clear the bytes past the chunk with one shifted mask, which the model
  // evaluates as a few word operations instead of one compare per byte
  assign chunk_keep = ~({OUT_W{1'b1}} << {chunk_bytes, 3'b000});
  assign chunk_masked = chunk_slice & chunk_keep;

  assign chunk_take = loaded_r && (!chunk_valid_r || chunk_consume);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
      chunk_index_r <= '0;
    end else if (chunk_take) begin
      chunk_valid_r <= 1'b1;
      chunk_index_r <= chunk_last_of_piece ? '0 : chunk_index_r + 1'b1;
    end else if (chunk_consume) begin
      chunk_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chunk_take) begin
      chunk_data_r  <= chunk_masked;
      chunk_bytes_r <= chunk_bytes;
      chunk_last_r  <= chunk_last_of_piece && piece_last;
      chunk_owner_r <= piece_owner;
    end
  end

  // Shift each chunk behind the bytes already waiting
  assign shifted = {{OUT_W{1'b0}}, chunk_data_r} << {residue_bytes_r, 3'b000};
  assign merged  = residue_r | shifted[OUT_W-1:0];
  assign total   = (COUNT_W + 1)'(residue_bytes_r) + (COUNT_W + 1)'(chunk_bytes_r);

  always_comb begin
    beat_push     = 1'b0;
    chunk_consume = 1'b0;
    beat_in       = '0;
    beat_in.first = !beat_open_r;
    if (flush_r) begin
      beat_push     = !beat_full;
      beat_in.owner = flush_owner_r;
      beat_in.last  = 1'b1;
      beat_in.count = residue_bytes_r;
      beat_in.data  = residue_r;
    end else if (chunk_valid_r) begin
      beat_in.owner = chunk_owner_r;
      beat_in.data  = merged;
      if (total >= (COUNT_W + 1)'(OUT_BYTES)) begin
        beat_push     = !beat_full;
        chunk_consume = !beat_full;
        beat_in.last  = chunk_last_r && total == (COUNT_W + 1)'(OUT_BYTES);
        beat_in.count = FULL_BEAT;
      end else if (chunk_last_r) begin
        beat_push     = !beat_full;
        chunk_consume = !beat_full;
        beat_in.last  = 1'b1;
        beat_in.count = COUNT_W'(total);
      end else begin
        chunk_consume = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      residue_bytes_r <= '0;
      residue_r       <= '0;
      flush_r         <= 1'b0;
      flush_owner_r   <= '0;
    end else if (flush_r) begin
      if (beat_push) begin
        residue_bytes_r <= '0;
        residue_r       <= '0;
        flush_r         <= 1'b0;
      end
    end else if (chunk_consume) begin
      flush_owner_r <= chunk_owner_r;
      if (total >= (COUNT_W + 1)'(OUT_BYTES)) begin
        residue_bytes_r <= COUNT_W'(total - (COUNT_W + 1)'(OUT_BYTES));
        residue_r       <= shifted[2*OUT_W-1:OUT_W];
        flush_r         <= chunk_last_r && total > (COUNT_W + 1)'(OUT_BYTES);
      end else if (chunk_last_r) begin
        residue_bytes_r <= '0;
        residue_r       <= '0;
      end else begin
        residue_bytes_r <= COUNT_W'(total);
        residue_r       <= merged;
      end
    end
  end

  // Track whether a beat of the current packet is already queued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_open_r <= 1'b0;
    end else if (beat_push) begin
      beat_open_r <= !beat_in.last;
    end
  end

  // Output beats
  mns_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (beat_push),
      .i_push_data(beat_in),
      .o_full     (beat_full),
      .i_pop      (beat_pop),
      .o_pop_data (beat_bits),
      .o_empty    (beat_empty),
      .o_count    (unused_beat_count)
  );

  // Drop the beats of a discarded packet at one per cycle, without tvalid
  assign beat_out = beat_t'(beat_bits);
  assign beat_pop = !beat_empty && (beat_out.owner.discard || i_tx_tready);

  // Hold tvalid low in reset, because the receiver is not reset with the
  // block and would otherwise take the beat at the head of the FIFO
  assign o_tx_tvalid = i_rst_n && !beat_empty && !beat_out.owner.discard;
  assign o_tx_tdata = beat_out.data;
  assign o_tx_tlast = beat_out.last;
  assign o_tx_tuser = beat_out.first;
  assign o_tx_tdest = beat_out.owner.module_id;

  always_comb begin
    for (int byte_index = 0; byte_index < OUT_BYTES; byte_index++) begin
      o_tx_tkeep[byte_index] = COUNT_W'(byte_index) < beat_out.count;
    end
  end

  assign o_end.valid = beat_pop && beat_out.last;
  assign o_end.discard = beat_out.owner.discard;
  assign o_end.module_id = beat_out.owner.module_id;
  assign o_end.length = beat_out.owner.length;

`ifndef SYNTHESIS
  a_header_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_header_valid |-> !header_full);
  a_cell_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |-> !cell_full);
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_header_valid && i_cell_valid));
  a_piece_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loaded_r |-> piece_bytes != '0 && piece_bytes <= PIECE_BYTES_W'(HEADER_MAX_BYTES));
  a_chunk_inside_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loaded_r |-> chunk_offset < piece_bytes);
  a_tx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid && $stable(
      o_tx_tdata
  ) && $stable(
      o_tx_tkeep
  ) && $stable(
      o_tx_tlast
  ) && $stable(
      o_tx_tuser
  ) && $stable(
      o_tx_tdest
  ));
  a_tx_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tx_tvalid);
  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_push |-> beat_in.count != '0 && (beat_in.last || beat_in.count == FULL_BEAT));
  a_residue_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) residue_bytes_r < FULL_BEAT);
`endif

endmodule
