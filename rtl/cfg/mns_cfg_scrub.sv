// SECDED scrubber

module mns_cfg_scrub
  import mns_pkg::*;
  import mns_stage_pkg::*;
  import mns_cfg_pkg::*;
#(
    parameter int N_ECC_SOURCES = 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_init_done,
    input  logic                           i_write,
    input  logic       [  AXIL_ADDR_W-1:2] i_write_addr,
    input  logic       [  AXIL_DATA_W-1:0] i_write_data,
    input  logic       [  AXIL_STRB_W-1:0] i_write_strb,
    input  logic       [  AXIL_ADDR_W-1:2] i_read_addr,
    output logic       [  AXIL_DATA_W-1:0] o_read_value,
    output scrub_req_t                     o_scrub_req,
    input  scrub_rsp_t                     i_scrub_rsp,
    output logic                           o_slot_valid,
    output maint_t                         o_slot,
    output logic                           o_slot_egress,
    input  logic                           i_slot_taken,
    input  ecc_ev_t    [N_ECC_SOURCES-1:0] i_ecc,
    output logic                           o_corrected,
    output logic                           o_double,
    output module_id_t                     o_double_module,
    output logic                           o_pass_done
);

  localparam int SCRUB_ROW_W = CFG_INDEX_W;
  localparam int LAST_STAGE_CLASS = N_SCRUB_CLASSES - 1;
  localparam int FIRST_STAGE_CLASS = 3;
  localparam int WAIT_W = $clog2(SCRUB_STATEFUL_WAIT + 1);
  localparam logic [OVERLAY_ADDR_W-1:0] LAST_SEGMENT_ROW = OVERLAY_ADDR_W'(OVERLAY_ROWS - 1);
  localparam logic [STATEFUL_ADDR_W-1:0] LAST_WORD = STATEFUL_ADDR_W'(STATEFUL_ROWS - 1);
  localparam logic [EGRESS_STATEFUL_ADDR_W-1:0] LAST_EGRESS_WORD =
      EGRESS_STATEFUL_ADDR_W'(EGRESS_STATEFUL_ROWS - 1);
  localparam int FIRST_EGRESS_CLASS = 1;

  // Rows of each class, the stateful class counted per array
  localparam int CLASS_ROWS[N_SCRUB_CLASSES] = '{
      4096,
      OVERLAY_ROWS,
      OVERLAY_ROWS,
      OVERLAY_ROWS,
      OVERLAY_ROWS,
      OVERLAY_ROWS,
      VLIW_ROWS,
      2 * BUCKETS,
      ACTION_ROWS,
      STATEFUL_ROWS
  };

  // Rows of each egress class, class 0 has no egress RAM
  localparam int EGRESS_CLASS_ROWS[N_SCRUB_CLASSES] = '{
      1,
      OVERLAY_ROWS,
      OVERLAY_ROWS,
      OVERLAY_ROWS,
      OVERLAY_ROWS,
      OVERLAY_ROWS,
      VLIW_ROWS,
      2 * EGRESS_BUCKETS,
      EGRESS_ACTION_ROWS,
      EGRESS_STATEFUL_ROWS
  };

  typedef enum logic [3:0] {
    S_IDLE,
    S_SELECT,
    S_WAIT,
    S_TABLE,
    S_SLOT,
    S_STATEFUL,
    S_OWNER_REQUEST,
    S_OWNER_WAIT,
    S_REPORT,
    S_NEXT,
    S_END
  } state_t;

  typedef logic [AXIL_DATA_W-1:0] word_t;

  // Registers
  logic                                                         enable_r;
  logic                                                         stop_r;
  logic            [                                15:0]       interval_r;
  logic            [                 N_SCRUB_CLASSES-1:0]       class_select_r;
  logic            [                        N_STAGES-1:0]       stage_select_r;
  logic            [                     SCRUB_ROW_W-1:0]       row_limit_r;
  logic            [                                31:0]       pass_count_r;
  logic            [                                31:0]       pass_cycles_r;
  logic            [                                31:0]       pass_timer_r;
  word_t                                                        last_r;
  logic            [                 N_SCRUB_CLASSES-1:0][31:0] corrected_count_r;
  logic            [                 N_SCRUB_CLASSES-1:0][31:0] uncorrectable_count_r;
  logic            [N_SCRUB_CLASSES-1:FIRST_EGRESS_CLASS]       egress_class_select_r;
  logic            [                 N_EGRESS_STAGES-1:0]       egress_stage_select_r;
  logic            [N_SCRUB_CLASSES-1:FIRST_EGRESS_CLASS][31:0] egress_corrected_count_r;
  logic            [N_SCRUB_CLASSES-1:FIRST_EGRESS_CLASS][31:0] egress_uncorrectable_count_r;
  // Scrubber fields end at bit 23
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                                                        write_mask;
  word_t                                                        write_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  // Walk
  state_t                                                       state_r;
  logic                                                         egress_r;
  scrub_class_t                                                 class_r;
  logic            [                         STAGE_W-1:0]       stage_r;
  logic            [                     SCRUB_ROW_W-1:0]       row_r;
  logic            [                                15:0]       since_issue_r;
  logic            [                                15:0]       interval;
  logic            [                          WAIT_W-1:0]       wait_r;
  logic                                                         found_single_r;
  logic                                                         found_double_r;
  module_id_t                                                   owner_r;
  logic            [                  OVERLAY_ADDR_W-1:0]       segment_row_r;
  logic                                                         selected;
  logic            [                     SCRUB_ROW_W-1:0]       last_row;
  logic                                                         row_last;
  logic            [                     SCRUB_ROW_W-1:0]       row_next;
  logic                                                         stage_class;
  logic                                                         class_last;
  logic                                                         stage_last;
  logic                                                         word_last;
  scrub_req_t                                                   request_r;
  scrub_rsp_t                                                   answer_r;
  logic            [                   N_ECC_SOURCES-1:0]       event_single;
  logic            [                   N_ECC_SOURCES-1:0]       event_double;
  logic                                                         event_single_r;
  logic                                                         event_double_r;
  // The owner search needs only the ranges of a segment entry
  /* verilator lint_off UNUSEDSIGNAL */
  segment_t                                                     segment;
  egress_segment_t                                              egress_segment;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                         segment_holds;
  logic                                                         lookup_corrected;
  logic                                                         report;
  scrub_class_t                                                 report_class;
  logic            [                     SCRUB_ROW_W-1:0]       report_row;
  module_id_t                                                   report_owner;
  logic                                                         report_double;
  logic                                                         corrected_r;
  logic                                                         double_r;
  logic                                                         pass_done_r;

  // Register writes with byte strobes
  for (genvar lane = 0; lane < AXIL_STRB_W; lane++) begin : g_strobe
    assign write_mask[lane*8+:8] = {8{i_write_strb[lane]}};
  end

  assign write_bits = i_write_data & write_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r              <= 1'b0;
      interval_r            <= 16'(SCRUB_INTERVAL_RESET);
      class_select_r        <= '1;
      stage_select_r        <= '1;
      row_limit_r           <= '1;
      egress_class_select_r <= SCRUB_EGRESS_SELECT_RESET[N_SCRUB_CLASSES-1:FIRST_EGRESS_CLASS];
      egress_stage_select_r <= SCRUB_EGRESS_SELECT_RESET[16+:N_EGRESS_STAGES];
    end else if (i_write) begin
      unique case ({
        i_write_addr, 2'b00
      })
        REG_SCRUB_CONTROL: begin
          enable_r <= (enable_r & ~write_mask[0]) | write_bits[0];
        end
        REG_SCRUB_INTERVAL: begin
          interval_r <= (interval_r & ~write_mask[15:0]) | write_bits[15:0];
        end
        REG_SCRUB_SELECT: begin
          class_select_r <= (class_select_r & ~write_mask[N_SCRUB_CLASSES-1:0]) |
              write_bits[N_SCRUB_CLASSES-1:0];
          stage_select_r <= (stage_select_r & ~write_mask[16+:N_STAGES]) | write_bits[16+:N_STAGES];
        end
        REG_SCRUB_ROW_LIMIT: begin
          row_limit_r <= (row_limit_r & ~write_mask[SCRUB_ROW_W-1:0]) | write_bits[SCRUB_ROW_W-1:0];
        end
        REG_SCRUB_EGRESS_SELECT: begin
          egress_class_select_r <=
              (egress_class_select_r & ~write_mask[N_SCRUB_CLASSES-1:FIRST_EGRESS_CLASS]) |
              write_bits[N_SCRUB_CLASSES-1:FIRST_EGRESS_CLASS];
          egress_stage_select_r <= (egress_stage_select_r & ~write_mask[16+:N_EGRESS_STAGES]) |
              write_bits[16+:N_EGRESS_STAGES];
        end
        default: begin
        end
      endcase
    end
  end

  // A write that clears the enable ends the pass, even if it is set again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
    end else if (state_r == S_IDLE) begin
      stop_r <= 1'b0;
    end else if (i_write && {i_write_addr, 2'b00} == REG_SCRUB_CONTROL && i_write_strb[0] &&
                 !i_write_data[0]) begin
      stop_r <= 1'b1;
    end
  end

  // Position of the walk
  // The egress classes follow the ingress ones in a pass
  assign stage_class = 32'(class_r) >= FIRST_STAGE_CLASS;
  assign class_last = 32'(class_r) == LAST_STAGE_CLASS;
  assign stage_last = egress_r ? 32'(stage_r) == N_EGRESS_STAGES - 1 : 32'(stage_r) == N_STAGES - 1;

  always_comb begin
    if (egress_r) begin
      selected = class_r != SCRUB_VLAN_MAP && egress_class_select_r[class_r] &&
          (!stage_class || egress_stage_select_r[EGRESS_STAGE_W'(stage_r)]);
    end else begin
      selected = class_select_r[class_r] && (!stage_class || stage_select_r[stage_r]);
    end
  end

  assign interval = interval_r < 16'(SCRUB_INTERVAL_MIN) ? 16'(SCRUB_INTERVAL_MIN) : interval_r;

  always_comb begin
    last_row = egress_r ? SCRUB_ROW_W'(EGRESS_CLASS_ROWS[class_r] - 1) :
        SCRUB_ROW_W'(CLASS_ROWS[class_r] - 1);
    if (row_limit_r < last_row) begin
      last_row = row_limit_r;
    end
  end

  // A stateful word index carries the ALU in bit 15, or in bit 13 at egress,
  // and each array is walked alone
  always_comb begin
    if (egress_r) begin
      word_last = row_r[EGRESS_STATEFUL_ADDR_W-1:0] == LAST_EGRESS_WORD ||
          SCRUB_ROW_W'(row_r[EGRESS_STATEFUL_ADDR_W-1:0]) >= row_limit_r;
    end else begin
      word_last = row_r[STATEFUL_ADDR_W-1:0] == LAST_WORD ||
          SCRUB_ROW_W'(row_r[STATEFUL_ADDR_W-1:0]) >= row_limit_r;
    end
  end

  always_comb begin
    if (class_r == SCRUB_STATEFUL) begin
      row_last = word_last && (egress_r ? row_r[EGRESS_STATEFUL_ADDR_W] : row_r[STATEFUL_ADDR_W]);
      if (word_last) begin
        row_next = egress_r ? SCRUB_ROW_W'(1) << EGRESS_STATEFUL_ADDR_W :
            SCRUB_ROW_W'(1) << STATEFUL_ADDR_W;
      end else begin
        row_next = row_r + SCRUB_ROW_W'(1);
      end
    end else begin
      row_last = row_r >= last_row;
      row_next = row_r + SCRUB_ROW_W'(1);
    end
  end

  // Stateful results from the stage of the word, with no module
  for (genvar source = 0; source < N_ECC_SOURCES; source++) begin : g_event
    logic match;
    assign match = ecc_is_stateful_scrub(
        i_ecc[source].module_valid, i_ecc[source].ram
    ) && i_ecc[source].ram == ({RAM_STAGE_TAG, stage_r, RAM_STATEFUL} |
                               (egress_r ? RAM_EGRESS : '0)) && i_ecc[source].row == row_r;
    assign event_single[source] = match && i_ecc[source].single_bit;
    assign event_double[source] = match && i_ecc[source].double_bit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_single_r <= 1'b0;
      event_double_r <= 1'b0;
      answer_r       <= '0;
    end else begin
      event_single_r <= event_single != '0;
      event_double_r <= event_double != '0;
      answer_r       <= i_scrub_rsp;
    end
  end

  // Owner search, a segment entry holds the row of the class being walked
  assign segment = segment_t'(answer_r.data[SEGMENT_W-1:0]);
  assign egress_segment = egress_segment_t'(answer_r.data[EGRESS_SEGMENT_W-1:0]);

  function automatic logic holds_index(int index, int base, int count);
    return index >= base && index < base + count;
  endfunction

  always_comb begin
    segment_holds = 1'b0;
    if (egress_r) begin
      unique case (class_r)
        SCRUB_BUCKET: begin
          segment_holds = holds_index(
            int'(row_r[EGRESS_BUCKET_W-1:0]),
            int'(egress_segment.exact_base),
            int'(egress_segment.exact_count)
          );
        end
        SCRUB_ACTION: begin
          if (32'(row_r) < EGRESS_ACTION_STASH_FIRST) begin
            segment_holds = holds_index(
              int'(row_r[SLOT_SEL_W+:EGRESS_BUCKET_W]),
              int'(egress_segment.exact_base),
              int'(egress_segment.exact_count)
            );
          end else if (32'(row_r) < EGRESS_ACTION_TERNARY_FIRST) begin
            segment_holds = holds_index(
              int'(row_r) - EGRESS_ACTION_STASH_FIRST,
              int'(egress_segment.stash_base),
              int'(egress_segment.stash_count)
            );
          end else begin
            segment_holds = holds_index(
              int'(row_r) - EGRESS_ACTION_TERNARY_FIRST,
              int'(egress_segment.ternary_base),
              int'(egress_segment.ternary_count)
            );
          end
        end
        SCRUB_STATEFUL: begin
          segment_holds = holds_index(
            int'(row_r[EGRESS_STATEFUL_ADDR_W-1:0]),
            int'(egress_segment.stateful[row_r[EGRESS_STATEFUL_ADDR_W]].offset),
            int'(egress_segment.stateful[row_r[EGRESS_STATEFUL_ADDR_W]].range)
          );
        end
        default: begin
          segment_holds = 1'b0;
        end
      endcase
    end else begin
      unique case (class_r)
        SCRUB_BUCKET: begin
          segment_holds = holds_index(int'(row_r[BUCKET_W-1:0]), int'(segment.exact_base),
                                      int'(segment.exact_count));
        end
        SCRUB_ACTION: begin
          if (32'(row_r) < ACTION_STASH_FIRST) begin
            segment_holds = holds_index(int'(row_r[SLOT_SEL_W+:BUCKET_W]), int'(segment.exact_base),
                                        int'(segment.exact_count));
          end else if (32'(row_r) < ACTION_TERNARY_FIRST) begin
            segment_holds = holds_index(int'(row_r) - ACTION_STASH_FIRST, int'(segment.stash_base),
                                        int'(segment.stash_count));
          end else begin
            segment_holds = holds_index(
              int'(row_r) - ACTION_TERNARY_FIRST,
              int'(segment.ternary_base),
              int'(segment.ternary_count)
            );
          end
        end
        SCRUB_STATEFUL: begin
          segment_holds = holds_index(
            int'(row_r[STATEFUL_ADDR_W-1:0]),
            int'(segment.stateful[row_r[STATEFUL_ADDR_W]].offset),
            int'(segment.stateful[row_r[STATEFUL_ADDR_W]].range)
          );
        end
        default: begin
          segment_holds = 1'b0;
        end
      endcase
    end
  end

  // Walk the rows one at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      egress_r       <= 1'b0;
      class_r        <= SCRUB_VLAN_MAP;
      stage_r        <= '0;
      row_r          <= '0;
      since_issue_r  <= '1;
      wait_r         <= '0;
      found_single_r <= 1'b0;
      found_double_r <= 1'b0;
      owner_r        <= '0;
      segment_row_r  <= '0;
      request_r      <= '0;
    end else begin
      request_r <= '0;
      if (since_issue_r != '1) begin
        since_issue_r <= since_issue_r + 16'(1);
      end

      unique case (state_r)
        S_IDLE: begin
          if (enable_r && i_init_done) begin
            egress_r <= 1'b0;
            class_r <= SCRUB_VLAN_MAP;
            stage_r <= '0;
            row_r <= '0;
            state_r <= S_SELECT;
          end
        end

        S_SELECT: begin
          if (selected) begin
            state_r <= S_WAIT;
          end else if (stage_class && !stage_last) begin
            stage_r <= stage_r + STAGE_W'(1);
          end else if (class_last && (egress_r || egress_class_select_r == '0)) begin
            // No egress class selected ends the pass with the ingress walk
            state_r <= S_END;
          end else if (class_last) begin
            egress_r <= 1'b1;
            class_r  <= scrub_class_t'(FIRST_EGRESS_CLASS);
            stage_r  <= '0;
          end else begin
            class_r <= scrub_class_t'(class_r + 4'd1);
            stage_r <= '0;
          end
        end

        S_WAIT: begin
          found_single_r <= 1'b0;
          found_double_r <= 1'b0;
          if (!enable_r || stop_r) begin
            state_r <= S_IDLE;
          end else if (since_issue_r >= interval) begin
            since_issue_r <= 16'(1);
            if (class_r == SCRUB_STATEFUL) begin
              state_r <= S_SLOT;
            end else begin
              request_r.valid     <= 1'b1;
              request_r.egress    <= egress_r;
              request_r.ram_class <= class_r;
              request_r.stage     <= stage_r;
              request_r.row       <= row_r;
              state_r             <= S_TABLE;
            end
          end
        end

        S_TABLE: begin
          if (answer_r.valid) begin
            found_single_r <= answer_r.single_bit;
            found_double_r <= answer_r.double_bit;
            unique case (class_r)
              SCRUB_VLAN_MAP: owner_r <= module_id_t'(OPERATOR_MODULE);
              SCRUB_VLIW:     owner_r <= module_id_t'(row_r[VLIW_ADDR_W-1:ACTION_INDEX_W+1]);
              default:        owner_r <= module_id_t'(row_r[OVERLAY_ADDR_W-1:1]);
            endcase
            segment_row_r <= '0;
            if (answer_r.single_bit || answer_r.double_bit) begin
              state_r <= class_r == SCRUB_BUCKET || class_r == SCRUB_ACTION ?
                  S_OWNER_REQUEST : S_REPORT;
            end else begin
              state_r <= S_NEXT;
            end
          end
        end

        S_SLOT: begin
          if (i_slot_taken) begin
            wait_r  <= WAIT_W'(SCRUB_STATEFUL_WAIT);
            state_r <= S_STATEFUL;
          end
        end

        S_STATEFUL: begin
          found_single_r <= found_single_r || event_single_r;
          found_double_r <= found_double_r || event_double_r;
          segment_row_r  <= '0;
          if (wait_r == '0) begin
            state_r <= found_single_r || found_double_r ? S_OWNER_REQUEST : S_NEXT;
          end else begin
            wait_r <= wait_r - WAIT_W'(1);
          end
        end

        S_OWNER_REQUEST: begin
          request_r.valid     <= 1'b1;
          request_r.egress    <= egress_r;
          request_r.ram_class <= SCRUB_SEGMENT;
          request_r.stage     <= stage_r;
          request_r.row       <= SCRUB_ROW_W'(segment_row_r);
          state_r             <= S_OWNER_WAIT;
        end

        // A segment entry that reads with a double-bit error is passed over
        S_OWNER_WAIT: begin
          if (answer_r.valid) begin
            if (!answer_r.double_bit && segment_holds) begin
              owner_r <= module_id_t'(segment_row_r[OVERLAY_ADDR_W-1:1]);
              state_r <= S_REPORT;
            end else if (segment_row_r == LAST_SEGMENT_ROW) begin
              owner_r <= module_id_t'(OPERATOR_MODULE);
              state_r <= S_REPORT;
            end else begin
              segment_row_r <= segment_row_r + OVERLAY_ADDR_W'(1);
              state_r       <= S_OWNER_REQUEST;
            end
          end
        end

        S_REPORT: begin
          state_r <= S_NEXT;
        end

        S_NEXT: begin
          if (!enable_r || stop_r) begin
            state_r <= S_IDLE;
          end else if (!row_last) begin
            row_r   <= row_next;
            state_r <= S_WAIT;
          end else begin
            row_r   <= '0;
            state_r <= S_SELECT;
            if (stage_class && !stage_last) begin
              stage_r <= stage_r + STAGE_W'(1);
            end else if (class_last && (egress_r || egress_class_select_r == '0)) begin
              state_r <= S_END;
            end else if (class_last) begin
              egress_r <= 1'b1;
              class_r  <= scrub_class_t'(FIRST_EGRESS_CLASS);
              stage_r  <= '0;
            end else begin
              class_r <= scrub_class_t'(class_r + 4'd1);
              stage_r <= '0;
            end
          end
        end

        S_END: begin
          state_r <= S_IDLE;
        end

        default: begin
          state_r <= S_IDLE;
        end
      endcase
    end
  end

  // Results to count. A segment entry that the owner lookup corrects is
  // counted here, because the walk would later find it clean. A double-bit
  // entry is only passed over, and the walk counts it when it reads the entry.
  assign lookup_corrected = state_r == S_OWNER_WAIT && answer_r.valid && answer_r.single_bit &&
      !answer_r.double_bit;
  assign report = state_r == S_REPORT || lookup_corrected;
  assign report_class = lookup_corrected ? SCRUB_SEGMENT : class_r;
  assign report_row = lookup_corrected ? SCRUB_ROW_W'(segment_row_r) : row_r;
  assign report_owner = lookup_corrected ? module_id_t'(segment_row_r[OVERLAY_ADDR_W-1:1]) : owner_r;
  assign report_double = !lookup_corrected && found_double_r;

  // Counters, log and pass length
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_count_r            <= '0;
      uncorrectable_count_r        <= '0;
      egress_corrected_count_r     <= '0;
      egress_uncorrectable_count_r <= '0;
      last_r                       <= '0;
      pass_count_r                 <= '0;
      pass_cycles_r                <= '0;
      pass_timer_r                 <= '0;
      corrected_r                  <= 1'b0;
      double_r                     <= 1'b0;
      pass_done_r                  <= 1'b0;
    end else begin
      corrected_r <= report && !report_double;
      double_r    <= report && report_double;
      pass_done_r <= state_r == S_END;

      if (report) begin
        if (egress_r && report_double) begin
          egress_uncorrectable_count_r[report_class] <=
              egress_uncorrectable_count_r[report_class] + 32'(1);
        end else if (egress_r) begin
          egress_corrected_count_r[report_class] <= egress_corrected_count_r[report_class] + 32'(1);
        end else if (report_double) begin
          uncorrectable_count_r[report_class] <= uncorrectable_count_r[report_class] + 32'(1);
        end else begin
          corrected_count_r[report_class] <= corrected_count_r[report_class] + 32'(1);
        end
        last_r                                  <= '0;
        last_r[SCRUB_LAST_VALID]                <= 1'b1;
        last_r[SCRUB_LAST_DOUBLE]               <= report_double;
        last_r[SCRUB_LAST_EGRESS]               <= egress_r;
        last_r[SCRUB_LAST_MODULE_LSB+:MODULE_W] <= report_owner;
        last_r[SCRUB_LAST_STAGE_LSB+:STAGE_W]   <= stage_r;
        last_r[SCRUB_LAST_CLASS_LSB+:4]         <= report_class;
        last_r[SCRUB_ROW_W-1:0]                 <= report_row;
      end

      if (state_r == S_IDLE) begin
        pass_timer_r <= '0;
      end else if (pass_timer_r != '1) begin
        pass_timer_r <= pass_timer_r + 32'(1);
      end

      if (state_r == S_END) begin
        pass_count_r  <= pass_count_r + 32'(1);
        pass_cycles_r <= pass_timer_r;
      end
    end
  end

  // Register values
  always_comb begin
    o_read_value = '0;
    unique case ({
      i_read_addr, 2'b00
    })
      REG_SCRUB_CONTROL:     o_read_value[0] = enable_r;
      REG_SCRUB_INTERVAL:    o_read_value[15:0] = interval_r;
      REG_SCRUB_SELECT: begin
        o_read_value[N_SCRUB_CLASSES-1:0] = class_select_r;
        o_read_value[16+:N_STAGES] = stage_select_r;
      end
      REG_SCRUB_ROW_LIMIT:   o_read_value[SCRUB_ROW_W-1:0] = row_limit_r;
      REG_SCRUB_STATUS: begin
        o_read_value[SCRUB_STATUS_ACTIVE] = state_r != S_IDLE;
        o_read_value[SCRUB_STATUS_OWNER] = state_r == S_OWNER_REQUEST || state_r == S_OWNER_WAIT;
        o_read_value[SCRUB_STATUS_CLASS_LSB+:4] = class_r;
        o_read_value[SCRUB_STATUS_STAGE_LSB+:STAGE_W] = stage_r;
        o_read_value[SCRUB_STATUS_EGRESS] = egress_r;
      end
      REG_SCRUB_EGRESS_SELECT: begin
        o_read_value[N_SCRUB_CLASSES-1:FIRST_EGRESS_CLASS] = egress_class_select_r;
        o_read_value[16+:N_EGRESS_STAGES] = egress_stage_select_r;
      end
      REG_SCRUB_PASS_COUNT:  o_read_value = pass_count_r;
      REG_SCRUB_PASS_CYCLES: o_read_value = pass_cycles_r;
      REG_SCRUB_LAST:        o_read_value = last_r;
      default: begin
        for (int index = 0; index < N_SCRUB_CLASSES; index++) begin
          if ({i_read_addr, 2'b00} == REG_SCRUB_CORRECTED + AXIL_ADDR_W'(4 * index)) begin
            o_read_value = corrected_count_r[index];
          end
          if ({i_read_addr, 2'b00} == REG_SCRUB_UNCORRECTABLE + AXIL_ADDR_W'(4 * index)) begin
            o_read_value = uncorrectable_count_r[index];
          end
        end
        for (int index = FIRST_EGRESS_CLASS; index < N_SCRUB_CLASSES; index++) begin
          if ({i_read_addr, 2'b00} == REG_SCRUB_EGRESS_CORRECTED + AXIL_ADDR_W'(4 * index)) begin
            o_read_value = egress_corrected_count_r[index];
          end
          if ({i_read_addr, 2'b00} == REG_SCRUB_EGRESS_UNCORRECTABLE + AXIL_ADDR_W'(4 * index)) begin
            o_read_value = egress_uncorrectable_count_r[index];
          end
        end
      end
    endcase
  end

  // Stateful slot, the ALU in bit 15 of the word index or in bit 13 at egress
  always_comb begin
    o_slot       = '0;
    o_slot.op    = MAINT_SCRUB;
    o_slot.stage = stage_r;
    if (egress_r) begin
      o_slot.alu  = row_r[EGRESS_STATEFUL_ADDR_W];
      o_slot.addr = STATEFUL_ADDR_W'(row_r[EGRESS_STATEFUL_ADDR_W-1:0]);
    end else begin
      o_slot.alu  = row_r[STATEFUL_ADDR_W];
      o_slot.addr = row_r[STATEFUL_ADDR_W-1:0];
    end
  end

  assign o_slot_valid    = state_r == S_SLOT;
  assign o_slot_egress   = egress_r;
  assign o_scrub_req     = request_r;
  assign o_corrected     = corrected_r;
  assign o_double        = double_r;
  assign o_double_module = owner_r;
  assign o_pass_done     = pass_done_r;

`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_scrub_req.valid |-> state_r == S_TABLE || state_r == S_OWNER_WAIT);
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_slot_valid && !i_slot_taken |=> o_slot_valid && $stable(
      o_slot
  ));
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   answer_r.valid |-> state_r == S_TABLE || state_r == S_OWNER_WAIT);
  a_owner_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_double |-> 32'(o_double_module) <= OPERATOR_MODULE);
`endif

endmodule
