// Container write-back

module mns_deparser_writeback
  import mns_pkg::*;
  import mns_deparser_pkg::*;
(
    input  logic                                     i_clk,
    // Cycle 1, the header cache answer
    input  logic [   WINDOW_BYTES-1:0][         7:0] i_window,
    input  logic [   N_CONTAINERS-1:0][OFFSET_W-1:0] i_offset,
    input  logic [   N_CONTAINERS-1:0]               i_enable,
    input  logic [CONTAINER_BYTES-1:0][         7:0] i_container_bytes,
    input  logic [  HEADER_SPAN_W-1:0]               i_frame_bytes,
    // Cycle 3
    output logic [   WINDOW_BYTES-1:0][         7:0] o_old,
    output logic [   WINDOW_BYTES-1:0][         7:0] o_new
);

  localparam int PICK_LEAVES = 1 << $clog2(N_CONTAINERS);

  typedef struct packed {
    logic                              valid;
    logic [CONTAINER_BYTE_INDEX_W-1:0] index;
  } pick_t;

  logic [   WINDOW_BYTES-1:0]                             select_valid;
  logic [   WINDOW_BYTES-1:0][CONTAINER_BYTE_INDEX_W-1:0] select_index;

  logic [   WINDOW_BYTES-1:0]                             select_valid_r;
  logic [   WINDOW_BYTES-1:0][CONTAINER_BYTE_INDEX_W-1:0] select_index_r;
  logic [   WINDOW_BYTES-1:0][                       7:0] window_c2_r;
  logic [CONTAINER_BYTES-1:0][                       7:0] container_bytes_r;
  logic [   WINDOW_BYTES-1:0]                             in_frame_r;

  logic [   WINDOW_BYTES-1:0][                       7:0] original;
  logic [   WINDOW_BYTES-1:0][                       7:0] written;
  logic [   WINDOW_BYTES-1:0][                       7:0] old_c3_r;
  logic [   WINDOW_BYTES-1:0][                       7:0] new_c3_r;

  // Pick the container byte for every window byte, the highest container wins
  for (genvar position = 0; position < WINDOW_BYTES; position++) begin : g_select
    pick_t [PICK_LEAVES-1:0] leaf;
    pick_t                   winner;

    // Each container covers a byte at most once
    always_comb begin
      leaf = '0;
      for (int container = 0; container < N_CONTAINERS; container++) begin
        for (int index = 0; index < container_width(container); index++) begin
          if (position >= index && i_enable[container] &&
              i_offset[container] == OFFSET_W'(position - index)) begin
            leaf[container].valid = 1'b1;
            leaf[container].index = CONTAINER_BYTE_INDEX_W'(container_base(container) + index);
          end
        end
      end
    end

    // Balanced tree, the upper half of each pair has the higher numbers
    always_comb begin
      pick_t [PICK_LEAVES-1:0] level;
      level = leaf;
      for (int span = 1; span < PICK_LEAVES; span = span * 2) begin
        for (int node = 0; node < PICK_LEAVES; node = node + 2 * span) begin
          if (level[node+span].valid) begin
            level[node] = level[node+span];
          end
        end
      end
      winner = level[0];
    end

    assign select_valid[position] = winner.valid;
    assign select_index[position] = winner.index;
  end

  always_ff @(posedge i_clk) begin
    select_valid_r    <= select_valid;
    select_index_r    <= select_index;
    window_c2_r       <= i_window;
    container_bytes_r <= i_container_bytes;
    for (int position = 0; position < WINDOW_BYTES; position++) begin
      in_frame_r[position] <= HEADER_SPAN_W'(position) < i_frame_bytes;
    end
  end

  // Write the selected bytes and clear the bytes past the frame
  always_comb begin
    for (int position = 0; position < WINDOW_BYTES; position++) begin
      original[position] = in_frame_r[position] ? window_c2_r[position] : '0;
      if (!in_frame_r[position]) begin
        written[position] = '0;
      end else if (select_valid_r[position]) begin
        written[position] = container_bytes_r[select_index_r[position]];
      end else begin
        written[position] = window_c2_r[position];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    old_c3_r <= original;
    new_c3_r <= written;
  end

  assign o_old = old_c3_r;
  assign o_new = new_c3_r;

endmodule
