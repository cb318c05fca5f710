// Management stream decoder

module mns_cfg_decoder
  import mns_pkg::*;
  import mns_stage_pkg::*;
  import mns_cfg_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_enable,
    input  logic                               i_mgmt_tvalid,
    output logic                               o_mgmt_tready,
    input  logic           [RECORD_WORD_W-1:0] i_mgmt_tdata,
    input  logic                               i_mgmt_tlast,
    input  logic                               i_mgmt_tuser,
    output logic                               o_record_valid,
    output record_header_t                     o_record_header,
    output logic           [   CFG_DATA_W-1:0] o_record_data,
    input  logic                               i_record_take,
    output logic                               o_error,
    output logic           [             31:0] o_error_count,
    output logic           [RECORD_WORD_W-1:0] o_error_header,
    output mgmt_error_t                        o_error_cause,
    output logic                               o_busy
);

  typedef enum logic [1:0] {
    ST_DISCARD = 2'd0,
    ST_HEADER  = 2'd1,
    ST_DATA    = 2'd2
  } state_t;

  // Input word register
  logic                                       in_valid_r;
  logic           [  RECORD_WORD_W-1:0]       in_data_r;
  logic                                       in_last_r;
  logic                                       in_start_r;
  logic                                       accept;
  logic                                       advance;

  // Record assembly
  state_t                                     state_r;
  state_t                                     state_nxt;
  record_header_t                             header_r;
  record_header_t                             header_nxt;
  logic           [RECORD_LENGTH_W-1:0]       words_left_r;
  logic           [RECORD_LENGTH_W-1:0]       words_left_nxt;
  logic           [   WORD_INDEX_W-1:0]       word_index_r;
  logic           [   WORD_INDEX_W-1:0]       word_index_nxt;
  logic           [  CFG_WORDS_MAX-1:0][63:0] buffer_r;
  logic           [  CFG_WORDS_MAX-1:0][63:0] buffer_nxt;

  // Completed record
  logic                                       record_valid_r;
  logic                                       record_valid_nxt;
  record_header_t                             record_header_r;
  record_header_t                             record_header_nxt;

  // Header checks on the input word
  record_header_t                             in_header;
  mgmt_error_t                                field_error;
  logic           [        DEPTH_W-1:0]       depth;
  logic                                       opcode_known;
  logic                                       is_write;
  logic                                       word_missing;
  logic                                       stage_missing;

  // Error log
  logic                                       partial_error;
  mgmt_error_t                                header_error;
  logic           [               31:0]       error_count_r;
  logic           [  RECORD_WORD_W-1:0]       error_header_r;
  mgmt_error_t                                error_cause_r;
  logic                                       error_r;

  assign advance = in_valid_r && !(record_valid_r && !i_record_take);
  assign accept = i_mgmt_tvalid && o_mgmt_tready;
  assign o_mgmt_tready = i_rst_n && i_enable && (!in_valid_r || advance);

  // Register the stream word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (accept) begin
      in_valid_r <= 1'b1;
    end else if (advance) begin
      in_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_data_r  <= i_mgmt_tdata;
      in_last_r  <= i_mgmt_tlast;
      in_start_r <= i_mgmt_tuser;
    end
  end

  // Check header fields
  assign in_header = record_header_t'(in_data_r);

  always_comb begin
    if (in_header.egress) begin
      depth = egress_resource_depth(in_header.res);
    end else begin
      depth = resource_depth(in_header.res);
    end
  end

  assign is_write = in_header.opcode == 4'(OP_WRITE);

  // Stateful rows are numbered by ALU and word, so a word that the array does
  // not hold is checked apart from the depth
  always_comb begin
    if (in_header.egress) begin
      word_missing = in_header.res == RES_STATEFUL &&
          32'(in_header.index[EGRESS_STATEFUL_ADDR_W-1:0]) >= EGRESS_STATEFUL_ROWS;
    end else begin
      word_missing = in_header.res == RES_STATEFUL &&
          32'(in_header.index[STATEFUL_ADDR_W-1:0]) >= STATEFUL_ROWS;
    end
  end

  // Egress stage resources exist in stages 0 to 3 only
  assign stage_missing = in_header.egress && 32'(in_header.stage) >= N_EGRESS_STAGES &&
      in_header.res >= RES_KEY_EXTRACT && in_header.res <= RES_STATEFUL;

  always_comb begin
    case (in_header.opcode)
      4'(OP_WRITE), 4'(OP_COMMIT), 4'(OP_DROP_ON), 4'(OP_DROP_OFF), 4'(OP_SYNC): begin
        opcode_known = 1'b1;
      end
      default: begin
        opcode_known = 1'b0;
      end
    endcase
  end

  always_comb begin
    field_error = MGMT_OK;
    if (!opcode_known) begin
      field_error = MGMT_BAD_OPCODE;
    end else if (in_header.zero_high != '0 || in_header.zero_mid != '0 ||
                 in_header.zero_low != '0) begin
      field_error = MGMT_RESERVED_BITS;
    end else if (in_header.module_id > module_id_t'(OPERATOR_MODULE)) begin
      field_error = MGMT_BAD_MODULE;
    end else if (is_write && depth == '0) begin
      field_error = MGMT_BAD_RESOURCE;
    end else if (in_header.length > RECORD_LENGTH_W'(CFG_WORDS_MAX) ||
                 (!is_write && in_header.length != '0)) begin
      field_error = MGMT_BAD_LENGTH;
    end else if (is_write && (DEPTH_W'(in_header.index) >= depth || word_missing)) begin
      field_error = MGMT_BAD_INDEX;
    end
  end

  // Frame records
  always_comb begin
    state_nxt         = state_r;
    header_nxt        = header_r;
    words_left_nxt    = words_left_r;
    word_index_nxt    = word_index_r;
    buffer_nxt        = buffer_r;
    record_valid_nxt  = record_valid_r && !i_record_take;
    record_header_nxt = record_header_r;
    partial_error     = 1'b0;
    header_error      = MGMT_OK;

    if (advance) begin
      if (in_start_r) begin
        // A start word always opens a new record
        partial_error = state_r == ST_DATA;
        // Framing causes 7 and 8 rank below the field checks and above cause 11
        if (field_error != MGMT_OK) begin
          header_error = field_error;
          state_nxt    = ST_DISCARD;
        end else if (in_header.length == '0 && !in_last_r) begin
          header_error = MGMT_MISSING_LAST;
          state_nxt    = ST_DISCARD;
        end else if (in_header.length != '0 && in_last_r) begin
          header_error = MGMT_EARLY_LAST;
          state_nxt    = ST_DISCARD;
        end else if (is_write && stage_missing) begin
          header_error = MGMT_EGRESS_STAGE;
          state_nxt    = ST_DISCARD;
        end else if (in_header.length == '0) begin
          record_valid_nxt  = 1'b1;
          record_header_nxt = in_header;
          buffer_nxt        = '0;
          state_nxt         = ST_HEADER;
        end else begin
          header_nxt     = in_header;
          words_left_nxt = in_header.length;
          word_index_nxt = '0;
          buffer_nxt     = '0;
          state_nxt      = ST_DATA;
        end
      end else begin
        case (state_r)
          ST_HEADER: begin
            header_error = MGMT_MISSING_START;
            state_nxt    = ST_DISCARD;
          end
          ST_DATA: begin
            buffer_nxt[word_index_r] = in_data_r;
            word_index_nxt           = word_index_r + 1'b1;
            words_left_nxt           = words_left_r - 1'b1;
            if (words_left_r == RECORD_LENGTH_W'(1)) begin
              if (in_last_r) begin
                record_valid_nxt  = 1'b1;
                record_header_nxt = header_r;
                state_nxt         = ST_HEADER;
              end else begin
                header_error = MGMT_MISSING_LAST;
                state_nxt    = ST_DISCARD;
              end
            end else if (in_last_r) begin
              header_error = MGMT_EARLY_LAST;
              state_nxt    = ST_DISCARD;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_DISCARD;
      record_valid_r <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      record_valid_r <= record_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    header_r        <= header_nxt;
    words_left_r    <= words_left_nxt;
    word_index_r    <= word_index_nxt;
    buffer_r        <= buffer_nxt;
    record_header_r <= record_header_nxt;
  end

  // Log malformed records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r        <= 1'b0;
      error_count_r  <= '0;
      error_header_r <= '0;
      error_cause_r  <= MGMT_OK;
    end else begin
      error_r       <= partial_error || header_error != MGMT_OK;
      error_count_r <= error_count_r + 32'(partial_error) + 32'(header_error != MGMT_OK);
      if (header_error != MGMT_OK) begin
        error_cause_r <= header_error;
        if (header_error == MGMT_MISSING_START || in_start_r) begin
          error_header_r <= in_data_r;
        end else begin
          error_header_r <= header_r;
        end
      end else if (partial_error) begin
        error_cause_r  <= MGMT_START_IN_RECORD;
        error_header_r <= header_r;
      end
    end
  end

  assign o_record_valid  = record_valid_r;
  assign o_record_header = record_header_r;
  assign o_record_data   = buffer_r;
  assign o_error         = error_r;
  assign o_error_count   = error_count_r;
  assign o_error_header  = error_header_r;
  assign o_error_cause   = error_cause_r;
  assign o_busy          = in_valid_r || state_r == ST_DATA || record_valid_r;

`ifndef SYNTHESIS
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mgmt_tvalid && !o_mgmt_tready |=> i_mgmt_tvalid && $stable(
      i_mgmt_tdata
  ) && $stable(
      i_mgmt_tlast
  ) && $stable(
      i_mgmt_tuser
  ));
  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_record_valid && !i_record_take |=> o_record_valid && $stable(
      o_record_header
  ) && $stable(
      o_record_data
  ));
  a_take_needs_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_take |-> o_record_valid);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_mgmt_tready);
  a_record_well_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_record_valid |-> o_record_header.length <= RECORD_LENGTH_W'(CFG_WORDS_MAX));
  a_data_words_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_DATA |-> words_left_r != '0 &&
      32'(words_left_r) + 32'(word_index_r) <= CFG_WORDS_MAX);
`endif

endmodule
