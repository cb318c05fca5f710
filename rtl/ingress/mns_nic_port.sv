// NIC receive port stage

module mns_nic_port
  import mns_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_init_done,
    input  logic                      i_rx_tvalid,
    output logic                      o_rx_tready,
    input  logic     [    WORD_W-1:0] i_rx_tdata,
    input  logic     [WORD_BYTES-1:0] i_rx_tkeep,
    input  logic                      i_rx_tlast,
    input  logic     [           1:0] i_rx_tuser,
    output rx_word_t                  o_word,
    output rx_head_t                  o_next_head
);

  localparam int USER_ERROR = 0;
  localparam int USER_START = 1;

  logic                        accept;
  logic     [WORD_COUNT_W-1:0] keep_bytes;
  rx_word_t                    word_r;

  // Ready only outside reset and after the init sweep
  assign o_rx_tready = i_rst_n && i_init_done;
  assign accept      = i_rx_tvalid && o_rx_tready;

  // Count the leading kept bytes
  always_comb begin
    keep_bytes = WORD_COUNT_W'(WORD_BYTES);
    for (int byte_pos = WORD_BYTES - 1; byte_pos >= 0; byte_pos--) begin
      if (!i_rx_tkeep[byte_pos]) begin
        keep_bytes = WORD_COUNT_W'(byte_pos);
      end
    end
  end

  // Input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r.valid <= 1'b0;
    end else begin
      word_r.valid <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      word_r.start <= i_rx_tuser[USER_START];
      word_r.last  <= i_rx_tlast;
      word_r.bytes <= keep_bytes;
      word_r.port  <= '0;
      word_r.error <= i_rx_tlast && i_rx_tuser[USER_ERROR];
      word_r.data  <= i_rx_tdata;
    end
  end

  assign o_word = word_r;

  // Pass the head of the next word on a cycle early, so that ingress can
  // register its VLAN read
  assign o_next_head.valid = accept;
  assign o_next_head.start = i_rx_tuser[USER_START];
  assign o_next_head.bytes = keep_bytes;
  assign o_next_head.tag = i_rx_tdata[8*RX_TAG_POS+:8*RX_TAG_BYTES];

`ifndef SYNTHESIS
  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_rx_tkeep & (i_rx_tkeep + 1'b1)) == '0);
  a_only_last_partial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && !i_rx_tlast |-> &i_rx_tkeep);
  a_hold_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_tvalid && !o_rx_tready |=> i_rx_tvalid);
`endif

endmodule
