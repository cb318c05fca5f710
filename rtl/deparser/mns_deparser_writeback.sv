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

  localparam int LANES = MAX_CONTAINER_BYTES;
  localparam int LANE_W = $clog2(LANES);
  localparam int PICK_LEAVES = 1 << $clog2(N_CONTAINERS);
  localparam int DECODE_W = OFFSET_W / 2;
  localparam int DECODE_SIZE = 1 << DECODE_W;

  typedef logic [LANES-1:0][7:0] lanes_t;

  logic   [N_CONTAINERS-1:0][    OFFSET_W-1:0] offset_r;
  logic   [N_CONTAINERS-1:0]                   enable_r;
  logic   [WINDOW_BYTES-1:0][             7:0] window_c2_r;
  lanes_t [N_CONTAINERS-1:0]                   container_r;
  logic   [WINDOW_BYTES-1:0]                   in_frame_r;

  logic   [N_CONTAINERS-1:0][WINDOW_BYTES-1:0] covered;
  logic   [WINDOW_BYTES-1:0][             7:0] covered_bytes[N_CONTAINERS];
  lanes_t [N_CONTAINERS-1:0]                   rotated;
  logic   [WINDOW_BYTES-1:0]                   select_valid;
  logic   [WINDOW_BYTES-1:0][             7:0] select_data;

  logic   [WINDOW_BYTES-1:0][             7:0] original;
  logic   [WINDOW_BYTES-1:0][             7:0] written;
  logic   [WINDOW_BYTES-1:0][             7:0] old_c3_r;
  logic   [WINDOW_BYTES-1:0][             7:0] new_c3_r;

  if (WINDOW_BYTES != DECODE_SIZE * DECODE_SIZE) begin : g_bad_decode
    $error("mns_deparser_writeback needs a window of 2^OFFSET_W bytes");
  end

  // Register the header cache answer and the containers
  always_ff @(posedge i_clk) begin
    offset_r    <= i_offset;
    enable_r    <= i_enable;
    window_c2_r <= i_window;
    for (int container = 0; container < N_CONTAINERS; container++) begin
      container_r[container] <= '0;
      for (int index = 0; index < container_width(container); index++) begin
        container_r[container][index] <= i_container_bytes[container_base(container)+index];
      end
    end
    for (int position = 0; position < WINDOW_BYTES; position++) begin
      in_frame_r[position] <= HEADER_SPAN_W'(position) < i_frame_bytes;
    end
  end

  // Mark the bytes each container covers, as bits and as byte masks. The run
  // of a container is placed in a pair of rows, and each row takes it through
  // the row decode, because a shift of the whole byte mask costs the
  // simulator a loop over its 64 words for every container in every cycle.
  for (genvar container = 0; container < N_CONTAINERS; container++) begin : g_cover
    localparam int RUN = (1 << container_width(container)) - 1;

    logic [  DECODE_SIZE-1:0]      high;
    logic [  DECODE_SIZE-1:0]      below;
    logic [2*DECODE_SIZE-1:0]      run;
    logic [2*DECODE_SIZE-1:0][7:0] run_bytes;
    logic [ WINDOW_BYTES-1:0]      span;
    logic [ WINDOW_BYTES-1:0][7:0] span_bytes;

    assign high  = DECODE_SIZE'(enable_r[container]) << offset_r[container][OFFSET_W-1:DECODE_W];
    assign below = high << 1;
    assign run   = (2 * DECODE_SIZE)'(RUN) << offset_r[container][DECODE_W-1:0];

    for (genvar column = 0; column < 2 * DECODE_SIZE; column++) begin : g_run_bytes
      assign run_bytes[column] = {8{run[column]}};
    end

    // Take the low half in the offset row and the high half in the row above
    for (genvar row = 0; row < DECODE_SIZE; row++) begin : g_row
      assign span[row*DECODE_SIZE+:DECODE_SIZE] =
          ({DECODE_SIZE{high[row]}} & run[DECODE_SIZE-1:0]) |
          ({DECODE_SIZE{below[row]}} & run[2*DECODE_SIZE-1:DECODE_SIZE]);
      assign span_bytes[row*DECODE_SIZE+:DECODE_SIZE] =
          ({(DECODE_SIZE * 8) {high[row]}} & run_bytes[DECODE_SIZE-1:0]) |
          ({(DECODE_SIZE * 8) {below[row]}} & run_bytes[2*DECODE_SIZE-1:DECODE_SIZE]);
    end

    assign covered[container] = span;
    assign covered_bytes[container] = span_bytes;
  end

  // Rotate each container so that its bytes sit in the lanes of their window bytes
  for (genvar container = 0; container < N_CONTAINERS; container++) begin : g_rotate
    always_comb begin
      lanes_t next;
      rotated[container] = container_r[container];
      for (int level = 0; level < LANE_W; level++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          next[lane] = rotated[container][(lane+LANES-(1<<level))%LANES];
        end
        if (offset_r[container][level]) begin
          rotated[container] = next;
        end
      end
    end
  end

  // Pick one container byte per window byte, the highest container wins.
  // Each node of the tree selects for the whole window at once through the
  // byte masks of its right branch, because a tree per window byte costs the
  // simulator some two hundred statements per byte in every cycle. A node
  // whose right branch holds no container is left out, as it passes its
  // left branch through.
  always_comb begin
    logic [WINDOW_BYTES-1:0]      node_valid[N_CONTAINERS];
    logic [WINDOW_BYTES-1:0][7:0] node_mask [N_CONTAINERS];
    logic [WINDOW_BYTES-1:0][7:0] node_data [N_CONTAINERS];
    for (int container = 0; container < N_CONTAINERS; container++) begin
      node_valid[container] = covered[container];
      node_mask[container]  = covered_bytes[container];
      node_data[container]  = {(WINDOW_BYTES / LANES) {rotated[container]}};
    end
    for (int span = 1; span < PICK_LEAVES; span = span * 2) begin
      for (int node = 0; node + span < N_CONTAINERS; node = node + 2 * span) begin
        node_data[node] = (node_data[node] & ~node_mask[node+span]) |
            (node_data[node+span] & node_mask[node+span]);
        node_valid[node] = node_valid[node] | node_valid[node+span];
        node_mask[node] = node_mask[node] | node_mask[node+span];
      end
    end
    select_valid = node_valid[0];
    select_data  = node_data[0];
  end

  // Write the selected bytes and clear the bytes past the frame
  always_comb begin
    for (int position = 0; position < WINDOW_BYTES; position++) begin
      original[position] = in_frame_r[position] ? window_c2_r[position] : '0;
      if (!in_frame_r[position]) begin
        written[position] = '0;
      end else if (select_valid[position]) begin
        written[position] = select_data[position];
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
