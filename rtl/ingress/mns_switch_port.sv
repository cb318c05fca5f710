// Switch receive port stage

module mns_switch_port
  import mns_pkg::*;
  import mns_switch_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_init_done,
    input  logic     [           SWITCH_PORTS-1:0] i_rx_tvalid,
    output logic     [           SWITCH_PORTS-1:0] o_rx_tready,
    input  logic     [    SWITCH_PORTS*BEAT_W-1:0] i_rx_tdata,
    input  logic     [SWITCH_PORTS*BEAT_BYTES-1:0] i_rx_tkeep,
    input  logic     [           SWITCH_PORTS-1:0] i_rx_tlast,
    input  logic     [    SWITCH_PORTS*USER_W-1:0] i_rx_tuser,
    output rx_word_t                               o_word,
    output rx_head_t                               o_next_head
);

  localparam logic [BEAT_COUNT_W-1:0] FULL_BEAT = BEAT_COUNT_W'(BEAT_BYTES);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);

  // Slot counter
  port_t                                             slot_r;
  port_t                                             next_slot;

  // Beats at the ports
  logic         [SWITCH_PORTS-1:0][      BEAT_W-1:0] beat_data;
  logic         [SWITCH_PORTS-1:0][  BEAT_BYTES-1:0] beat_keep;
  logic         [SWITCH_PORTS-1:0][BEAT_COUNT_W-1:0] beat_bytes;
  logic         [SWITCH_PORTS-1:0]                   beat_start;
  logic         [SWITCH_PORTS-1:0]                   beat_error;

  // Packing state per port
  logic         [SWITCH_PORTS-1:0][WORD_BUFFERS-1:0] full_r;
  logic         [SWITCH_PORTS-1:0][WORD_BUFFERS-1:0] full_nxt;
  logic         [SWITCH_PORTS-1:0]                   write_r;
  logic         [SWITCH_PORTS-1:0]                   read_r;
  logic         [SWITCH_PORTS-1:0][      LANE_W-1:0] lane_r;
  logic         [SWITCH_PORTS-1:0]                   open_r;

  // Handshake and word boundaries per port
  logic         [SWITCH_PORTS-1:0]                   load_cycle;
  logic         [SWITCH_PORTS-1:0]                   first_beat;
  logic         [SWITCH_PORTS-1:0]                   drained;
  logic         [SWITCH_PORTS-1:0]                   ready;
  logic         [SWITCH_PORTS-1:0]                   accept;
  logic         [SWITCH_PORTS-1:0]                   close;
  logic         [SWITCH_PORTS-1:0]                   cut_close;
  logic         [SWITCH_PORTS-1:0]                   load;
  rx_word_t     [SWITCH_PORTS-1:0]                   offer;

  rx_word_t                                          word_r;

  // Word buffers are flops written a lane at a time, packed so that no tool
  // takes them for a memory
  packed_word_t [SWITCH_PORTS-1:0][WORD_BUFFERS-1:0] buffer_r;

  // Slice the port buses
  always_comb begin
    for (int port = 0; port < SWITCH_PORTS; port++) begin
      beat_data[port]  = i_rx_tdata[port*BEAT_W+:BEAT_W];
      beat_keep[port]  = i_rx_tkeep[port*BEAT_BYTES+:BEAT_BYTES];
      beat_start[port] = i_rx_tuser[port*USER_W+USER_START];
      beat_error[port] = i_rx_tuser[port*USER_W+USER_ERROR];
    end
  end

  // Count the leading kept bytes of each beat
  always_comb begin
    for (int port = 0; port < SWITCH_PORTS; port++) begin
      beat_bytes[port] = FULL_BEAT;
      for (int byte_pos = BEAT_BYTES - 1; byte_pos >= 0; byte_pos--) begin
        if (!beat_keep[port][byte_pos]) begin
          beat_bytes[port] = BEAT_COUNT_W'(byte_pos);
        end
      end
    end
  end

  // Take a first beat only in the cycle that loads the port's next slot and
  // only with the older words leaving, so its word always follows five
  // cycles later. A start beat inside a frame is a first beat as well, which
  // makes tready depend on tvalid and tuser within the cycle.
  always_comb begin
    for (int port = 0; port < SWITCH_PORTS; port++) begin
      load_cycle[port] = next_slot == port_t'(port);
      first_beat[port] = !open_r[port] || (i_rx_tvalid[port] && beat_start[port]);
      drained[port]    = lane_r[port] == '0 && !(&full_r[port]);
      ready[port]      = i_rst_n && i_init_done;
      if (first_beat[port]) begin
        ready[port] = ready[port] && load_cycle[port] && drained[port];
      end else begin
        ready[port] = ready[port] && !full_r[port][write_r[port]];
      end
      accept[port] = i_rx_tvalid[port] && ready[port];
    end
  end

  // Find word boundaries and loads
  always_comb begin
    for (int port = 0; port < SWITCH_PORTS; port++) begin
      close[port] = accept[port] && (lane_r[port] == LAST_LANE || i_rx_tlast[port] ||
          beat_bytes[port] != FULL_BEAT);
      cut_close[port] = i_rx_tvalid[port] && beat_start[port] && open_r[port] && lane_r[port] != '0;
      load[port] = load_cycle[port] && full_r[port][read_r[port]];
    end
  end

  assign o_rx_tready = ready;

  // Mark buffers complete and free
  always_comb begin
    for (int port = 0; port < SWITCH_PORTS; port++) begin
      full_nxt[port] = full_r[port];
      if (close[port] || cut_close[port]) begin
        full_nxt[port][write_r[port]] = 1'b1;
      end
      if (load[port]) begin
        full_nxt[port][read_r[port]] = 1'b0;
      end
    end
  end

  // Packing control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < SWITCH_PORTS; port++) begin
        full_r[port] <= '0;
        lane_r[port] <= '0;
      end
      write_r <= '0;
      read_r  <= '0;
      open_r  <= '0;
    end else begin
      for (int port = 0; port < SWITCH_PORTS; port++) begin
        full_r[port] <= full_nxt[port];
        if (close[port] || cut_close[port]) begin
          write_r[port] <= !write_r[port];
          lane_r[port]  <= '0;
        end else if (accept[port]) begin
          lane_r[port] <= lane_r[port] + 1'b1;
        end
        if (load[port]) begin
          read_r[port] <= !read_r[port];
        end
        if (accept[port]) begin
          open_r[port] <= !i_rx_tlast[port];
        end
      end
    end
  end

  // Write each beat into its lane
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < SWITCH_PORTS; port++) begin
      for (int buffer = 0; buffer < WORD_BUFFERS; buffer++) begin
        if (accept[port] && write_r[port] == 1'(buffer)) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (lane_r[port] == LANE_W'(lane)) begin
              buffer_r[port][buffer].data[lane] <= beat_data[port];
            end
          end
          buffer_r[port][buffer].bytes <=
              WORD_COUNT_W'({lane_r[port], BYTE_SHIFT_W'(0)}) + WORD_COUNT_W'(beat_bytes[port]);
          buffer_r[port][buffer].last <= i_rx_tlast[port];
          buffer_r[port][buffer].error <= i_rx_tlast[port] && beat_error[port];
          if (lane_r[port] == '0) begin
            buffer_r[port][buffer].start <= beat_start[port];
          end
        end
      end
    end
  end

  // Offer the oldest complete word of each port
  always_comb begin
    for (int port = 0; port < SWITCH_PORTS; port++) begin
      offer[port].valid = full_r[port][read_r[port]];
      offer[port].start = buffer_r[port][read_r[port]].start;
      offer[port].last  = buffer_r[port][read_r[port]].last;
      offer[port].bytes = buffer_r[port][read_r[port]].bytes;
      offer[port].port  = port_t'(port);
      offer[port].error = buffer_r[port][read_r[port]].error;
      offer[port].data  = buffer_r[port][read_r[port]].data;
    end
  end

  // Rotate the slots, the register holds the next slot's port
  assign next_slot = slot_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r       <= '0;
      word_r.valid <= 1'b0;
    end else begin
      slot_r       <= next_slot;
      word_r.valid <= offer[next_slot].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer[next_slot].valid) begin
      word_r.start <= offer[next_slot].start;
      word_r.last  <= offer[next_slot].last;
      word_r.bytes <= offer[next_slot].bytes;
      word_r.port  <= offer[next_slot].port;
      word_r.error <= offer[next_slot].error;
      word_r.data  <= offer[next_slot].data;
    end
  end

  assign o_word = word_r;

  // Pass the head of the next word on a cycle early, so that ingress can
  // register its VLAN read
  assign o_next_head.valid = offer[next_slot].valid;
  assign o_next_head.start = offer[next_slot].start;
  assign o_next_head.bytes = offer[next_slot].bytes;
  assign o_next_head.tag = offer[next_slot].data[8*RX_TAG_POS+:8*RX_TAG_BYTES];

`ifndef SYNTHESIS
  a_word_in_own_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word.valid |-> o_word.port == slot_r);
  a_word_bytes_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word.valid |-> o_word.bytes <= WORD_COUNT_W'(WORD_BYTES));

  for (genvar port = 0; port < SWITCH_PORTS; port++) begin : g_assert
    a_hold_until_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rx_tvalid[port] && !o_rx_tready[port] |=>
        i_rx_tvalid[port] && $stable(
        beat_start[port]
    ) && $stable(
        i_rx_tlast[port]
    ));
    a_keep_contiguous :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept[port] |-> (beat_keep[port] & (beat_keep[port] + 1'b1)) == '0);
    a_no_overwrite :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept[port] || cut_close[port] |-> !full_r[port][write_r[port]]);
    a_first_beat_at_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept[port] && first_beat[port] |-> load_cycle[port] && lane_r[port] == '0);
    a_start_in_first_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept[port] && beat_start[port] |-> lane_r[port] == '0);
    a_full_buffer_not_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        full_r[port][write_r[port]] |-> lane_r[port] == '0);
    a_complete_word_leaves_in_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        full_r[port][read_r[port]] |-> ##[0:3] load[port]);
  end
`endif

endmodule
