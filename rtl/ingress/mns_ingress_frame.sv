// Ingress frame tracker

module mns_ingress_frame
  import mns_pkg::*;
  import mns_ingress_pkg::*;
#(
    parameter int N_PORTS = 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  rx_word_t                    i_word,
    // First word of a frame, cycle 0
    output logic                        o_first,
    output logic     [      WORD_W-1:0] o_data,
    output logic     [WORD_COUNT_W-1:0] o_bytes,
    output port_t                       o_port,
    // Word slot, cycle 1
    output slot_t                       o_slot,
    output logic     [      WORD_W-1:0] o_slot_data,
    output logic     [    WINDOW_W-1:0] o_slot_window
);

  localparam int PORT_INDEX_W = N_PORTS > 1 ? $clog2(N_PORTS) : 1;
  localparam logic [WORD_COUNT_W-1:0] FULL_WORD = WORD_COUNT_W'(WORD_BYTES);
  localparam int SUM_W = LEN_W + 1;

  typedef logic [PORT_INDEX_W-1:0] port_index_t;

  port_state_t                    state_r      [N_PORTS];
  logic        [WORD_INDEX_W-1:0] index_r      [N_PORTS];
  len_t                           length_r     [N_PORTS];
  logic                           error_r      [N_PORTS];
  logic                           long_r       [N_PORTS];
  logic        [      WORD_W-1:0] first_word_r [N_PORTS];
  logic        [      WORD_W-1:0] second_word_r[N_PORTS];

  port_index_t                    port_index;
  port_state_t                    state;
  logic                           word_valid;
  logic                           frame_word;
  logic                           first;
  logic                           stray;
  logic        [  WORD_BYTES-1:0] byte_keep;
  logic        [      WORD_W-1:0] data_masked;
  logic        [WORD_INDEX_W-1:0] index;
  logic        [WORD_INDEX_W-1:0] index_next;
  len_t                           length_base;
  logic        [       SUM_W-1:0] length_sum;
  len_t                           length;
  logic                           partial;
  logic                           error;
  logic                           long_frame;
  slot_t                          slot;

  slot_t                          slot_r;
  logic        [      WORD_W-1:0] slot_data_r;
  port_index_t                    slot_index;

  // Pick the port state
  assign port_index = N_PORTS > 1 ? port_index_t'(i_word.port) : '0;
  assign state      = state_r[port_index];
  assign word_valid = i_enable && i_word.valid;

  // Classify the word against the port state
  assign first      = word_valid && i_word.start;
  assign frame_word = word_valid && (i_word.start || state == PORT_FRAME);
  assign stray      = word_valid && !i_word.start && state != PORT_FRAME;

  // Zero the bytes past the word's count
  for (genvar byte_pos = 0; byte_pos < WORD_BYTES; byte_pos++) begin : g_keep
    assign byte_keep[byte_pos] = WORD_COUNT_W'(byte_pos) < i_word.bytes;
    assign data_masked[8*byte_pos+:8] = byte_keep[byte_pos] ? i_word.data[8*byte_pos+:8] : 8'h00;
  end

  // Update the frame counters
  assign index       = first ? INDEX_FIRST : index_r[port_index];
  assign index_next  = index == INDEX_PAYLOAD ? INDEX_PAYLOAD : index + 1'b1;
  assign length_base = first ? '0 : length_r[port_index];
  assign length_sum  = SUM_W'(length_base) + SUM_W'(i_word.bytes);
  assign length      = length_sum[LEN_W] ? LEN_SATURATE : length_sum[LEN_W-1:0];

  // A short word before the last one breaks the frame
  assign partial     = !i_word.last && i_word.bytes != FULL_WORD;
  assign error       = (!first && error_r[port_index]) || partial || (i_word.last && i_word.error);
  assign long_frame  = (!first && long_r[port_index]) || (index == INDEX_SECOND && !i_word.last);

  // Describe the slot
  always_comb begin
    slot             = '0;
    slot.valid       = frame_word;
    slot.first       = first;
    slot.last        = i_word.last;
    slot.cut         = first && state == PORT_FRAME;
    slot.stray_event = stray && state == PORT_IDLE;
    slot.index       = index;
    slot.long_frame  = long_frame;
    slot.error       = error;
    slot.oversize    = length > len_t'(MAX_STREAM_BYTES);
    slot.length      = length;
    slot.bytes       = i_word.bytes;
    slot.port        = i_word.port;
    slot.cut_length  = length_r[port_index];
    slot.cut_long    = long_r[port_index];
  end

  // Per-port frame state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < N_PORTS; port++) begin
        state_r[port]  <= PORT_IDLE;
        index_r[port]  <= INDEX_FIRST;
        length_r[port] <= '0;
        error_r[port]  <= 1'b0;
        long_r[port]   <= 1'b0;
      end
    end else if (frame_word) begin
      state_r[port_index]  <= i_word.last ? PORT_IDLE : PORT_FRAME;
      index_r[port_index]  <= index_next;
      length_r[port_index] <= length;
      error_r[port_index]  <= error;
      long_r[port_index]   <= long_frame;
    end else if (stray) begin
      state_r[port_index] <= i_word.last ? PORT_IDLE : PORT_DISCARD;
    end
  end

  // Hold the first two words of each port
  always_ff @(posedge i_clk) begin
    if (frame_word && index == INDEX_FIRST) begin
      first_word_r[port_index] <= data_masked;
    end
    if (frame_word && index == INDEX_SECOND) begin
      second_word_r[port_index] <= data_masked;
    end
  end

  // Slot register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_data_r <= data_masked;
  end

  // Window of a frame ending in the slot, taken before the port's next
  // first word can replace it
  assign slot_index = N_PORTS > 1 ? port_index_t'(slot_r.port) : '0;
  assign o_slot_window = {
    slot_r.index == INDEX_FIRST ? {WORD_W{1'b0}} : second_word_r[slot_index],
    first_word_r[slot_index]
  };

  assign o_first = first;
  assign o_data = data_masked;
  assign o_bytes = i_word.bytes;
  assign o_port = i_word.port;
  assign o_slot = slot_r;
  assign o_slot_data = slot_data_r;

`ifndef SYNTHESIS
  a_port_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word.valid |-> 32'(i_word.port) < N_PORTS);
  a_no_word_before_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word.valid |-> i_enable);
  a_bytes_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word.valid |-> i_word.bytes <= FULL_WORD);
  a_slot_one_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot_r.valid && slot_r.stray_event));
  a_cut_is_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r.cut |-> slot_r.first);
`endif

endmodule
