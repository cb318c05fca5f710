// Landing slot checker

module mns_landing_slot_check
  import mns_pkg::*;
#(
    parameter int N_OUTPUTS = 1
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_header_valid,
    input logic                 i_header_release,
    input hv_side_t             i_header_side,
    input logic [N_OUTPUTS-1:0] i_slot_free,
    // Join reads of the landing RAM and headers handed to the output streams
    input logic                 i_fetch_valid,
    input logic [(N_OUTPUTS > 1 ? $clog2(N_OUTPUTS) : 1)-1:0] i_fetch_output,
    input logic [LANDING_SLOT_W-1:0] i_fetch_slot,
    input logic [N_OUTPUTS-1:0] i_header_push,
    input logic [N_OUTPUTS-1:0] i_end_valid
`ifdef FORMAL
    ,
    // Landing register, marks and rings, read by the proof only
    input logic                 i_land_valid,
    input egress_desc_t         i_land_egress,
    input logic [LANDING_SLOTS-1:0] i_landed,
    input logic [$clog2(LANDING_SLOTS/N_OUTPUTS)-1:0] i_ring [N_OUTPUTS],
    input logic                 i_fetch_valid_r,
    input logic [(N_OUTPUTS > 1 ? $clog2(N_OUTPUTS) : 1)-1:0] i_fetch_output_r,
    input logic [N_OUTPUTS-1:0] i_slot_free_r
`endif
);

  localparam int OUTPUT_SLOTS = LANDING_SLOTS / N_OUTPUTS;
  localparam int RING_W = $clog2(OUTPUT_SLOTS);
  localparam int HELD_W = $clog2(OUTPUT_SLOTS + 1);

  typedef logic [RING_W-1:0] ring_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic [LANDING_SLOT_W-1:0] slot_t;

  // Per output: slots landed and not yet freed, landed and not yet read, and
  // headers in the output stream, with the ring positions of the next landing and read
  held_t                held_r       [N_OUTPUTS];
  held_t                stored_r     [N_OUTPUTS];
  held_t                streamed_r   [N_OUTPUTS];
  ring_t                land_ring_r  [N_OUTPUTS];
  ring_t                fetch_ring_r [N_OUTPUTS];

  // Landing write of the cycle after the deparser output
  logic                 land_q_r;
  port_t                land_port_q_r;
  slot_t                land_slot_q_r;

  logic                 fetch_grant;
  int                   fetch_output;
  logic                 land_rule;
  logic                 fetch_rule;
  logic [N_OUTPUTS-1:0] free_rule;
  logic [N_OUTPUTS-1:0] end_rule;

  function automatic slot_t slot_of(input int out, input ring_t ring);
    return LANDING_SLOT_W'(out * OUTPUT_SLOTS) + LANDING_SLOT_W'(ring);
  endfunction

  assign fetch_grant  = i_fetch_valid;
  assign fetch_output = 32'(i_fetch_output);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_q_r <= 1'b0;
    end else begin
      land_q_r <= i_header_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    land_port_q_r <= i_header_side.egress_desc.out_port;
    land_slot_q_r <= i_header_side.egress_desc.slot;
  end

  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_output
    logic land_here;
    logic write_here;
    logic fetch_here;

    assign land_here = i_header_valid && 32'(i_header_side.egress_desc.out_port) == out;
    assign write_here = land_q_r && 32'(land_port_q_r) == out;
    assign fetch_here = fetch_grant && fetch_output == out;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r[out]       <= '0;
        stored_r[out]     <= '0;
        streamed_r[out]   <= '0;
        land_ring_r[out]  <= '0;
        fetch_ring_r[out] <= '0;
      end else begin
        held_r[out] <= held_r[out] + held_t'(land_here) - held_t'(i_slot_free[out]);
        stored_r[out] <= stored_r[out] + held_t'(write_here) - held_t'(fetch_here);
        streamed_r[out] <= streamed_r[out] + held_t'(i_header_push[out]) - held_t'(i_end_valid[out]);
        if (land_here) begin
          land_ring_r[out] <= land_ring_r[out] + 1'b1;
        end
        if (fetch_here) begin
          fetch_ring_r[out] <= fetch_ring_r[out] + 1'b1;
        end
      end
    end

    // A slot is freed once, after its packet landed
    assign free_rule[out] = !i_slot_free[out] || held_r[out] != '0;

    // A packet ends only after its header went into the stream
    assign end_rule[out] = !i_end_valid[out] || streamed_r[out] != '0;
  end

  // The launch reserves each output's slots in ring order and never more than it owns
  always_comb begin
    land_rule = !i_header_release || i_header_valid;
    for (int out = 0; out < N_OUTPUTS; out++) begin
      if (i_header_valid && 32'(i_header_side.egress_desc.out_port) == out &&
          (i_header_side.egress_desc.slot != slot_of(out, land_ring_r[out]) ||
           32'(held_r[out]) >= OUTPUT_SLOTS)) begin
        land_rule = 1'b0;
      end
    end
    if (i_header_valid && 32'(i_header_side.egress_desc.out_port) >= N_OUTPUTS) begin
      land_rule = 1'b0;
    end
  end

  // The join reads the next slot of the output in ring order, only after it landed
  assign fetch_rule = !fetch_grant || (fetch_output < N_OUTPUTS && i_fetch_slot == slot_of(fetch_output, fetch_ring_r[fetch_output]) &&
      stored_r[fetch_output] != '0);

`ifdef FORMAL
  logic started_r = 1'b0;
  logic state_rule;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Tie the landing register, the marks and the rings to the counts, so that the induction closes
  always_comb begin
    state_rule = i_land_valid == land_q_r && (!land_q_r ||
        (i_land_egress.slot == land_slot_q_r && i_land_egress.out_port == land_port_q_r));
    if (land_q_r && 32'(land_port_q_r) >= N_OUTPUTS) begin
      state_rule = 1'b0;
    end
    for (int out = 0; out < N_OUTPUTS; out++) begin
      int waiting;
      int reading;
      waiting = 32'(land_q_r && 32'(land_port_q_r) == out);
      reading = 32'(i_fetch_valid_r && 32'(i_fetch_output_r) == out);
      if (i_ring[out] != fetch_ring_r[out] ||
          land_ring_r[out] != RING_W'(32'(fetch_ring_r[out]) + 32'(stored_r[out]) + waiting) ||
          32'(held_r[out]) != waiting + 32'(stored_r[out]) + reading + 32'(streamed_r[out]) +
          32'(i_slot_free_r[out]) || 32'(held_r[out]) > OUTPUT_SLOTS) begin
        state_rule = 1'b0;
      end
      if (land_q_r && 32'(land_port_q_r) == out &&
          land_slot_q_r != slot_of(out, RING_W'(32'(fetch_ring_r[out]) + 32'(stored_r[out])))) begin
        state_rule = 1'b0;
      end
      for (int index = 0; index < OUTPUT_SLOTS; index++) begin
        if (i_landed[slot_of(out, RING_W'(32'(fetch_ring_r[out]) + index))] != (index < 32'(stored_r[out]))) begin
          state_rule = 1'b0;
        end
      end
    end
  end

  // Start from reset, then take landings as the launch reserves them and packet ends as the streams make them
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (land_rule);
      assume (&end_rule);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (fetch_rule);
      assert (&free_rule);
`ifndef MNS_FORMAL_PROPERTIES_ONLY
      assert (state_rule);
`endif
    end
  end
`else
  a_land_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_rule);
  a_fetch_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_rule);
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_check
    a_free_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_rule[out]);
    a_end_after_header :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) end_rule[out]);
  end
`endif

endmodule
