// Management record order checker

module mns_cfg_decoder_check
  import mns_pkg::*;
  import mns_cfg_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_mgmt_tvalid,
    input logic                                 i_mgmt_tready,
    input logic           [  RECORD_WORD_W-1:0] i_mgmt_tdata,
    input logic                                 i_mgmt_tlast,
    input logic                                 i_mgmt_tuser,
    input logic                                 i_record_valid,
    input record_header_t                       i_record_header,
    input logic           [     CFG_DATA_W-1:0] i_record_data,
    input logic                                 i_record_take
`ifdef FORMAL,
    // Decoder registers, read by the proof only
    input logic                                 i_in_valid,
    input logic           [  RECORD_WORD_W-1:0] i_in_data,
    input logic                                 i_in_last,
    input logic                                 i_in_start,
    input logic           [                1:0] i_state,
    input record_header_t                       i_header,
    input logic           [RECORD_LENGTH_W-1:0] i_words_left,
    input logic           [   WORD_INDEX_W-1:0] i_word_index,
    input logic           [     CFG_DATA_W-1:0] i_buffer,
    input logic                                 i_offered
`endif
);

  typedef enum logic [1:0] {
    FRAME_DISCARD = 2'd0,
    FRAME_HEADER  = 2'd1,
    FRAME_DATA    = 2'd2
  } frame_t;

  // Framing after each accepted word. After a word that completes a record,
  // header and data hold that record.
  typedef struct packed {
    frame_t                     frame;
    record_header_t             header;
    logic [RECORD_LENGTH_W-1:0] words_left;
    logic [CFG_DATA_W-1:0]      data;
    logic                       complete;
  } framing_t;

  // Rows of each resource code, zero for an unknown code
  function automatic int unsigned table_depth(logic [7:0] code);
    case (code)
      8'h01:   return 4096;
      8'h02:   return 64;
      8'h03:   return 4;
      8'h04:   return 1;
      8'h05:   return 1;
      8'h06:   return 1;
      8'h07:   return 1;
      8'h08:   return 4;
      8'h10:   return 16;
      8'h11:   return 32;
      8'h20:   return 1;
      8'h21:   return 1;
      8'h22:   return 1;
      8'h23:   return 16;
      8'h24:   return 2048;
      8'h25:   return 16;
      8'h26:   return 256;
      8'h27:   return 8464;
      8'h28:   return 65536;
      8'h30:   return 1;
      default: return 0;
    endcase
  endfunction

  // Check a header word against the record rules
  function automatic logic header_ok(record_header_t header);
    logic ok;
    ok = header.opcode >= 4'd1 && header.opcode <= 4'd5 && header.zero_high == '0 &&
        header.zero_mid == '0 && header.zero_low == '0 &&
        32'(header.module_id) <= OPERATOR_MODULE && 32'(header.length) <= CFG_WORDS_MAX;
    if (header.opcode == 4'd1) begin
      if (table_depth(header.res) == 0 || 32'(header.index) >= table_depth(header.res)) begin
        ok = 1'b0;
      end
    end else if (header.length != '0) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  // Apply one accepted word to the framing
  function automatic framing_t frame_step(framing_t previous, logic [RECORD_WORD_W-1:0] word,
                                          logic last, logic start);
    framing_t       result;
    record_header_t header;
    int             position;

    header         = record_header_t'(word);
    result          = previous;
    result.complete = 1'b0;
    if (start) begin
      result.header     = header;
      result.words_left = header.length;
      result.data       = '0;
      if (!header_ok(header) || (header.length == '0) != last) begin
        result.frame = FRAME_DISCARD;
      end else if (header.length == '0) begin
        result.frame    = FRAME_HEADER;
        result.complete = 1'b1;
      end else begin
        result.frame = FRAME_DATA;
      end
    end else if (previous.frame == FRAME_DATA) begin
      position = 32'(previous.header.length) - 32'(previous.words_left);
      result.data[position*64+:64] = word;
      result.words_left = previous.words_left - 1'b1;
      if ((previous.words_left == RECORD_LENGTH_W'(1)) != last) begin
        result.frame = FRAME_DISCARD;
      end else if (last) begin
        result.frame    = FRAME_HEADER;
        result.complete = 1'b1;
      end
    end else begin
      result.frame = FRAME_DISCARD;
    end
    return result;
  endfunction

  logic                 accept;
  framing_t             framing_r;
  framing_t             framing_next;
  logic                 complete;

  // Records complete and not yet taken, oldest first
  logic           [1:0] outstanding_r;
  logic           [1:0] since_complete_r;
  record_header_t       queue_header_r   [2];
  logic [CFG_DATA_W-1:0] queue_data_r    [2];
  logic                 head_matches;
  logic                 offered_in_time;

  assign accept = i_mgmt_tvalid && i_mgmt_tready;
  assign framing_next = frame_step(framing_r, i_mgmt_tdata, i_mgmt_tlast, i_mgmt_tuser);
  assign complete = accept && framing_next.complete;

  // Follow the framing of the stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      framing_r.frame    <= FRAME_DISCARD;
      framing_r.complete <= 1'b0;
    end else if (accept) begin
      framing_r <= framing_next;
    end
  end

  // Queue the complete records until they are taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r    <= '0;
      since_complete_r <= '1;
    end else begin
      outstanding_r    <= outstanding_r + 2'(complete) - 2'(i_record_take);
      since_complete_r <= complete ? 2'd1 : since_complete_r == '1 ? since_complete_r :
          since_complete_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_record_take) begin
      queue_header_r[0] <= queue_header_r[1];
      queue_data_r[0]   <= queue_data_r[1];
    end
    if (complete) begin
      if (outstanding_r - 2'(i_record_take) == '0) begin
        queue_header_r[0] <= framing_next.header;
        queue_data_r[0]   <= framing_next.data;
      end else begin
        queue_header_r[1] <= framing_next.header;
        queue_data_r[1]   <= framing_next.data;
      end
    end
  end

  assign head_matches = i_record_header == queue_header_r[0] && i_record_data == queue_data_r[0];
  assign offered_in_time = i_record_valid ||
      !(outstanding_r == 2'd2 || (outstanding_r == 2'd1 && since_complete_r >= 2'd2));

`ifdef FORMAL
  logic                     started_r = 1'b0;
  logic                     accepted_r;
  framing_t                 framing_before_r;
  logic [RECORD_WORD_W-1:0] word_r;
  logic                     last_r;
  logic                     start_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    accepted_r <= i_rst_n && accept;
    if (accept) begin
      framing_before_r <= framing_r;
      word_r           <= i_mgmt_tdata;
      last_r           <= i_mgmt_tlast;
      start_r          <= i_mgmt_tuser;
    end
  end

  // Start from reset, and take a record only while it is offered
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_record_take || i_record_valid);
    end
  end

  // The decoder's assembly registers hold this framing
  function automatic logic assembly_is(framing_t framing);
    if (i_state != framing.frame) begin
      return 1'b0;
    end
    if (framing.frame != FRAME_DATA) begin
      return 1'b1;
    end
    return i_header == framing.header && i_words_left == framing.words_left &&
        i_buffer == framing.data &&
        32'(i_word_index) == 32'(framing.header.length) - 32'(framing.words_left);
  endfunction

  always_comb begin
    if (started_r && i_rst_n) begin
      // Only complete records are offered, oldest first and unchanged
      assert (!i_record_valid || (outstanding_r != '0 && head_matches));
      assert (outstanding_r <= 2'd2);

      // Complete records are offered without delay
      assert (offered_in_time);

`ifndef MNS_FORMAL_PROPERTIES_ONLY
      // Induction strengthening, left out when a broken copy is checked so that
      // the counterexample names a property
      assert (i_offered == i_record_valid);
      assert (framing_r.frame != 2'd3);
      assert (framing_r.frame != FRAME_DATA || (framing_r.words_left != '0 &&
              framing_r.words_left <= framing_r.header.length &&
              32'(framing_r.header.length) <= CFG_WORDS_MAX));
      if (i_in_valid) begin
        assert (accepted_r || i_offered);
        assert (i_in_data == word_r && i_in_last == last_r && i_in_start == start_r);
        assert (assembly_is(framing_before_r));
        assert (framing_r == frame_step(framing_before_r, word_r, last_r, start_r));
        assert (framing_before_r.frame != 2'd3);
        assert (framing_before_r.frame != FRAME_DATA || (framing_before_r.words_left != '0 &&
                framing_before_r.words_left <= framing_before_r.header.length &&
                32'(framing_before_r.header.length) <= CFG_WORDS_MAX));
        assert (32'(outstanding_r) == 32'(i_offered) + 32'(framing_r.complete));
        if (framing_r.complete) begin
          assert (i_offered ?
              queue_header_r[1] == framing_r.header && queue_data_r[1] == framing_r.data :
              queue_header_r[0] == framing_r.header && queue_data_r[0] == framing_r.data);
        end
        if (accepted_r && framing_r.complete) begin
          assert (since_complete_r == 2'd1);
        end
      end else begin
        assert (assembly_is(framing_r));
        assert (32'(outstanding_r) == 32'(i_offered));
      end
      if (i_offered) begin
        assert (i_state == FRAME_HEADER);
      end
`endif
    end
  end
`else
  a_take_needs_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_take |-> i_record_valid);
  a_record_complete_and_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid |-> outstanding_r != '0 && head_matches);
  a_two_records_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= 2'd2);
  a_record_offered_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offered_in_time);
`endif

endmodule
