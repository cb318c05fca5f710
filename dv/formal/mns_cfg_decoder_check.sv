// Management decoder checker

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
    input logic                                 i_record_take,
    input logic                                 i_error,
    input logic           [               31:0] i_error_count,
    input logic           [  RECORD_WORD_W-1:0] i_error_header,
    input mgmt_error_t                          i_error_cause,
    input logic                                 i_busy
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

  typedef struct packed {
    logic [31:0]              count;
    logic [RECORD_WORD_W-1:0] header;
    mgmt_error_t              cause;
  } error_log_t;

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

  // Rows of each egress resource code, zero for a code without an egress table
  function automatic int unsigned egress_table_depth(logic [7:0] code);
    case (code)
      8'h04:   return 1;
      8'h10:   return 16;
      8'h11:   return 32;
      8'h20:   return 1;
      8'h21:   return 1;
      8'h22:   return 1;
      8'h23:   return 16;
      8'h24:   return 512;
      8'h25:   return 16;
      8'h26:   return 64;
      8'h27:   return 2128;
      8'h28:   return 16384;
      8'h30:   return 1;
      default: return 0;
    endcase
  endfunction

  // Cause of a malformed header word, lowest code first
  function automatic mgmt_error_t header_cause(record_header_t header, logic last);
    logic        write;
    int unsigned depth;
    write = header.opcode == 4'd1;
    depth = header.egress ? egress_table_depth(header.res) : table_depth(header.res);
    if (header.opcode < 4'd1 || header.opcode > 4'd5) begin
      return MGMT_BAD_OPCODE;
    end
    if (header.zero_high != '0 || header.zero_mid != '0 || header.zero_low != '0) begin
      return MGMT_RESERVED_BITS;
    end
    if (32'(header.module_id) > OPERATOR_MODULE) begin
      return MGMT_BAD_MODULE;
    end
    if (write && depth == 0) begin
      return MGMT_BAD_RESOURCE;
    end
    if (32'(header.length) > CFG_WORDS_MAX || (!write && header.length != '0)) begin
      return MGMT_BAD_LENGTH;
    end
    if (write && 32'(header.index) >= depth) begin
      return MGMT_BAD_INDEX;
    end
    if (header.length != '0 && last) begin
      return MGMT_EARLY_LAST;
    end
    if (header.length == '0 && !last) begin
      return MGMT_MISSING_LAST;
    end
    if (write && header.egress && header.res >= 8'h20 && header.res <= 8'h28 &&
        header.stage > 3'd3) begin
      return MGMT_EGRESS_STAGE;
    end
    return MGMT_OK;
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
      if (header_cause(header, last) != MGMT_OK) begin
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

  // Error log after one accepted word, with both errors of a start word
  // inside a record counted and the header's error kept
  function automatic error_log_t log_step(error_log_t previous, framing_t framing,
                                          logic [RECORD_WORD_W-1:0] word, logic last, logic start);
    error_log_t  result;
    mgmt_error_t cause;
    logic        partial;

    result = previous;
    if (start) begin
      partial      = framing.frame == FRAME_DATA;
      cause        = header_cause(record_header_t'(word), last);
      result.count = previous.count + 32'(partial) + 32'(cause != MGMT_OK);
      if (cause != MGMT_OK) begin
        result.cause  = cause;
        result.header = word;
      end else if (partial) begin
        result.cause  = MGMT_START_IN_RECORD;
        result.header = framing.header;
      end
    end else if (framing.frame == FRAME_DATA) begin
      if ((framing.words_left == RECORD_LENGTH_W'(1)) != last) begin
        result.count  = previous.count + 1'b1;
        result.cause  = last ? MGMT_EARLY_LAST : MGMT_MISSING_LAST;
        result.header = framing.header;
      end
    end else if (framing.frame == FRAME_HEADER) begin
      result.count  = previous.count + 1'b1;
      result.cause  = MGMT_MISSING_START;
      result.header = word;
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

  // Error log after every accepted word and before the last one
  error_log_t           log_r;
  error_log_t           log_before_r;
  error_log_t           log_seen;
  logic                 log_shown_r;
  logic                 accepted_r;
  logic                 count_valid_r;
  logic          [31:0] count_seen_r;
  logic                 log_in_order;
  logic                 error_flagged;
  logic                 work_left;
  logic                 idle;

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

  // Log the errors of each accepted word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_r        <= '0;
      log_before_r <= '0;
      log_shown_r  <= 1'b0;
    end else if (accept) begin
      log_r        <= log_step(log_r, framing_r, i_mgmt_tdata, i_mgmt_tlast, i_mgmt_tuser);
      log_before_r <= log_r;
      log_shown_r  <= 1'b0;
    end else if (log_seen == log_r) begin
      log_shown_r <= 1'b1;
    end
  end

  // Keep the last cycle's word and count
  always_ff @(posedge i_clk) begin
    accepted_r    <= i_rst_n && accept;
    count_valid_r <= i_rst_n;
    count_seen_r  <= i_error_count;
  end

  assign log_seen = '{count: i_error_count, header: i_error_header, cause: i_error_cause};

  // The log may trail the stream by the last word until it first shows it
  assign log_in_order = log_seen == log_r || (!log_shown_r && log_seen == log_before_r);
  assign error_flagged = i_error == (i_error_count != count_seen_r);

  // Busy while a record is received or waits or an error is not yet logged.
  // A word accepted in the last cycle may keep it set while it is checked.
  assign work_left = framing_r.frame == FRAME_DATA || outstanding_r != '0 || log_seen != log_r;
  assign idle = !accepted_r && framing_r.frame != FRAME_DATA && outstanding_r == '0;

`ifdef FORMAL
  logic                     started_r = 1'b0;
  framing_t                 framing_before_r;
  logic [RECORD_WORD_W-1:0] word_r;
  logic                     last_r;
  logic                     start_r;
  logic                     busy_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    busy_r    <= i_busy;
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

      // Error log, its flag and the busy flag
      a_error_log_in_order : assert (log_in_order);
      if (count_valid_r) begin
        a_error_flagged : assert (error_flagged);
      end
      if (work_left) begin
        a_busy_while_work : assert (i_busy);
      end
      if (idle) begin
        a_idle_when_done : assert (!i_busy);
      end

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
      if (i_in_valid) begin
        assert (log_seen == log_before_r && (!log_shown_r || log_r == log_before_r));
        assert (log_r == log_step(log_before_r, framing_before_r, word_r, last_r, start_r));
      end else begin
        assert (log_seen == log_r);
      end
`endif
    end
  end

  // Each cause logged, two errors of one word, the log overwritten, an error
  // waiting behind a record, and busy rising and falling
  for (genvar code = 1; code <= 10; code++) begin : g_cause
    always_comb begin
      if (started_r && i_rst_n) begin
        c_logged : cover (i_error && i_error_cause == mgmt_error_t'(code));
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n && count_valid_r) begin
      c_two_errors : cover (i_error_count == count_seen_r + 32'd2);
      c_third_error : cover (i_error && i_error_count == 32'd3);
      c_log_held : cover (accepted_r && i_error_count != '0 && log_r == log_before_r &&
                          log_seen == log_r);
      c_error_behind_record : cover (log_seen == log_before_r && log_r != log_before_r &&
                                     i_record_valid && !i_record_take);
      c_busy_rises : cover (!busy_r && i_busy);
      c_busy_falls : cover (busy_r && !i_busy);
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
  a_error_log_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_in_order);
  a_error_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_valid_r |-> error_flagged);
  a_busy_while_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) work_left |-> i_busy);
  a_idle_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle |-> !i_busy);
`endif

endmodule
