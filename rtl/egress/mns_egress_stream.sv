// Egress output stream

module mns_egress_stream
  import mns_pkg::*;
  import mns_egress_pkg::*;
#(
    parameter int OUT_BYTES    = 128,
    parameter int RETURN_DEPTH = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_cell_valid,
    input  cell_data_t                   i_cell,
    output logic                         o_cell_pop,
    output logic                         o_tx_tvalid,
    input  logic                         i_tx_tready,
    output logic       [OUT_BYTES*8-1:0] o_tx_tdata,
    output logic       [  OUT_BYTES-1:0] o_tx_tkeep,
    output logic                         o_tx_tlast,
    output module_id_t                   o_tx_tdest
);

  localparam int OUT_W = OUT_BYTES * 8;
  localparam int OUT_SHIFT = $clog2(OUT_BYTES);
  localparam int N_CHUNKS = CELL_BYTES / OUT_BYTES;
  localparam int CHUNK_W = N_CHUNKS > 1 ? $clog2(N_CHUNKS) : 1;
  localparam int COUNT_W = $clog2(OUT_BYTES + 1);
  localparam int RETURN_SLOT_W = $clog2(RETURN_DEPTH);
  localparam int RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);
  localparam int BEAT_DEPTH = 2;
  localparam logic [COUNT_W-1:0] FULL_BEAT = COUNT_W'(OUT_BYTES);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [RETURN_SLOT_W-1:0] return_slot_t;

  typedef struct packed {
    module_id_t  module_id;
    cell_bytes_t bytes;
    logic        last;
  } cell_tag_t;

  typedef struct packed {
    module_id_t       module_id;
    logic             last;
    count_t           count;
    logic [OUT_W-1:0] data;
  } beat_t;

  localparam int TAG_W = $bits(cell_tag_t);
  localparam int BEAT_W = $bits(beat_t);

  // Return buffer
  cell_tag_t                               cell_tag;
  logic         [               TAG_W-1:0] tag_bits;
  cell_tag_t                               tag_head;
  logic                                    tag_full;
  logic                                    tag_empty;
  logic         [      RETURN_COUNT_W-1:0] tag_count;
  return_slot_t                            write_slot_r;
  return_slot_t                            read_slot_r;
  logic                                    loaded_r;
  logic                                    cell_read;
  return_slot_t                            cell_read_slot;
  logic         [              CELL_W-1:0] cell_data;
  logic                                    cell_done;

  // Chunk stage
  chunk_t                                  chunk_index_r;
  cell_bytes_t                             chunk_offset;
  cell_bytes_t                             chunk_remaining;
  logic                                    chunk_last_of_cell;
  count_t                                  chunk_bytes;
  logic         [               OUT_W-1:0] chunk_slice;
  logic         [               OUT_W-1:0] chunk_masked;
  logic                                    chunk_take;
  logic                                    chunk_valid_r;
  logic         [               OUT_W-1:0] chunk_data_r;
  count_t                                  chunk_bytes_r;
  logic                                    chunk_last_r;
  module_id_t                              chunk_module_r;
  logic                                    chunk_consume;

  // Merge stage
  count_t                                  residue_bytes_r;
  logic         [               OUT_W-1:0] residue_r;
  logic                                    flush_r;
  module_id_t                              flush_module_r;
  logic         [             2*OUT_W-1:0] shifted;
  logic         [               OUT_W-1:0] merged;
  logic         [               COUNT_W:0] total;
  logic                                    beat_push;
  beat_t                                   beat_in;
  logic                                    beat_full;
  logic                                    beat_empty;
  logic         [              BEAT_W-1:0] beat_bits;
  beat_t                                   beat_out;
  logic         [$clog2(BEAT_DEPTH+1)-1:0] unused_beat_count;

  if (N_CHUNKS * OUT_BYTES != CELL_BYTES || OUT_BYTES != 2 ** OUT_SHIFT) begin : g_bad_width
    $error("OUT_BYTES must be a power of two that divides the cell");
  end

  if (RETURN_DEPTH != 2 ** RETURN_SLOT_W) begin : g_bad_depth
    $error("RETURN_DEPTH must be a power of two");
  end

  // Keep the tags in a FIFO and the cells in a RAM beside it
  assign cell_tag.module_id = i_cell.module_id;
  assign cell_tag.bytes = i_cell.bytes;
  assign cell_tag.last = i_cell.last;

  mns_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(RETURN_DEPTH)
  ) u_tags (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_cell_valid),
      .i_push_data(cell_tag),
      .o_full     (tag_full),
      .i_pop      (cell_done),
      .o_pop_data (tag_bits),
      .o_empty    (tag_empty),
      .o_count    (tag_count)
  );

  mns_ram_1r1w #(
      .DEPTH(RETURN_DEPTH),
      .WIDTH(CELL_W)
  ) u_cells (
      .i_clk         (i_clk),
      .i_wr_en       (i_cell_valid),
      .i_wr_addr     (write_slot_r),
      .i_wr_data     (i_cell.data),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (cell_read),
      .i_rd_addr     (cell_read_slot),
      .o_rd_data     (cell_data)
  );

  assign o_cell_pop = cell_done;

  // Read the head cell ahead of its chunks, the next one as the last chunk goes
  assign cell_done = chunk_take && chunk_last_of_cell;
  assign cell_read = (!loaded_r && !tag_empty) || (cell_done && tag_count > RETURN_COUNT_W'(1));
  assign cell_read_slot = loaded_r ? read_slot_r + 1'b1 : read_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r <= '0;
      read_slot_r  <= '0;
      loaded_r     <= 1'b0;
    end else begin
      if (i_cell_valid) begin
        write_slot_r <= write_slot_r + 1'b1;
      end
      if (cell_done) begin
        read_slot_r <= read_slot_r + 1'b1;
        loaded_r    <= cell_read;
      end else if (cell_read) begin
        loaded_r <= 1'b1;
      end
    end
  end

  // Cut the head cell into output-sized chunks
  assign tag_head = cell_tag_t'(tag_bits);
  assign chunk_offset = CELL_BYTES_W'({chunk_index_r, {OUT_SHIFT{1'b0}}});
  assign chunk_remaining = tag_head.bytes - chunk_offset;
  assign chunk_last_of_cell = chunk_remaining <= CELL_BYTES_W'(OUT_BYTES);
  assign chunk_bytes = chunk_last_of_cell ? COUNT_W'(chunk_remaining) : FULL_BEAT;
  assign chunk_slice = cell_data[chunk_index_r*OUT_W+:OUT_W];

  always_comb begin
    for (int byte_index = 0; byte_index < OUT_BYTES; byte_index++) begin
      chunk_masked[byte_index*8+:8] = COUNT_W'(byte_index) < chunk_bytes ?
          chunk_slice[byte_index*8+:8] : 8'h00;
    end
  end

  assign chunk_take = loaded_r && (!chunk_valid_r || chunk_consume);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
      chunk_index_r <= '0;
    end else if (chunk_take) begin
      chunk_valid_r <= 1'b1;
      chunk_index_r <= chunk_last_of_cell ? '0 : chunk_index_r + 1'b1;
    end else if (chunk_consume) begin
      chunk_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chunk_take) begin
      chunk_data_r   <= chunk_masked;
      chunk_bytes_r  <= chunk_bytes;
      chunk_last_r   <= chunk_last_of_cell && tag_head.last;
      chunk_module_r <= tag_head.module_id;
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
    if (flush_r) begin
      beat_push         = !beat_full;
      beat_in.module_id = flush_module_r;
      beat_in.last      = 1'b1;
      beat_in.count     = residue_bytes_r;
      beat_in.data      = residue_r;
    end else if (chunk_valid_r) begin
      beat_in.module_id = chunk_module_r;
      beat_in.data      = merged;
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
      flush_module_r  <= '0;
    end else if (flush_r) begin
      if (beat_push) begin
        residue_bytes_r <= '0;
        residue_r       <= '0;
        flush_r         <= 1'b0;
      end
    end else if (chunk_consume) begin
      flush_module_r <= chunk_module_r;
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
      .i_pop      (o_tx_tvalid && i_tx_tready),
      .o_pop_data (beat_bits),
      .o_empty    (beat_empty),
      .o_count    (unused_beat_count)
  );

  assign beat_out = beat_t'(beat_bits);
  assign o_tx_tvalid = !beat_empty;
  assign o_tx_tdata = beat_out.data;
  assign o_tx_tlast = beat_out.last;
  assign o_tx_tdest = beat_out.module_id;

  always_comb begin
    for (int byte_index = 0; byte_index < OUT_BYTES; byte_index++) begin
      o_tx_tkeep[byte_index] = COUNT_W'(byte_index) < beat_out.count;
    end
  end

`ifndef SYNTHESIS
  a_cell_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |-> !tag_full);
  a_chunk_inside_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loaded_r |-> chunk_offset < tag_head.bytes);
  a_tx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid && $stable(
      o_tx_tdata
  ) && $stable(
      o_tx_tkeep
  ) && $stable(
      o_tx_tlast
  ) && $stable(
      o_tx_tdest
  ));
  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_push |-> beat_in.count != '0 && (beat_in.last || beat_in.count == FULL_BEAT));
  a_residue_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) residue_bytes_r < FULL_BEAT);
`endif

endmodule
