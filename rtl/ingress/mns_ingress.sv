// Ingress front end

module mns_ingress
  import mns_pkg::*;
  import mns_ingress_pkg::*;
#(
    parameter int N_PORTS = 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  rx_word_t                         i_word,
    input  rx_head_t                         i_next_head,
    input  cfg_wr_t                          i_cfg,
    input  scrub_req_t                       i_scrub,
    output scrub_rsp_t                       o_scrub,
    input  logic          [   N_MODULES-1:0] i_active_bank,
    input  logic          [   N_MODULES-1:0] i_drop_mode,
    // Maintenance slots
    input  logic                             i_maint_valid,
    input  maint_t                           i_maint,
    output logic                             o_maint_ready,
    // Parser
    output ahead_t                           o_ahead,
    output logic          [    WINDOW_W-1:0] o_window,
    output window_len_t                      o_window_len,
    output hv_side_t                         o_side,
    // Buffer admission
    output logic                             o_admit_valid,
    output module_id_t                       o_admit_module,
    output cell_count_t                      o_admit_cells,
    output port_t                            o_admit_port,
    input  admit_result_t                    i_admit_result,
    // Buffer payload
    output logic                             o_payload_valid,
    output port_t                            o_payload_port,
    output logic          [      WORD_W-1:0] o_payload_data,
    output logic          [WORD_COUNT_W-1:0] o_payload_bytes,
    output logic                             o_payload_last,
    // Buffer end of packet
    output logic                             o_end_valid,
    output port_t                            o_end_port,
    output module_id_t                       o_end_module,
    output logic                             o_end_keep,
    input  cell_t                            i_end_payload_head,
    input  logic          [             5:0] i_end_payload_cells,
    // Events
    output count_ev_t                        o_rx_event,
    output drop_ev_t                         o_drop_event,
    output ecc_ev_t                          o_ecc,
    output logic                             o_init_done
);

  localparam int PORT_INDEX_W = N_PORTS > 1 ? $clog2(N_PORTS) : 1;
  localparam module_id_t OPERATOR_ID = module_id_t'(OPERATOR_MODULE);
  localparam cell_count_t LONG_CELLS = cell_count_t'(LONG_RESERVE_CELLS);
  localparam logic [1:0] TWO_HEADER_CELLS = 2'd2;
  localparam int CUT_FIFO_DEPTH = N_PORTS > 1 ? N_PORTS : 2;
  localparam int CUT_ENTRY_W = MODULE_W + LEN_W;

  typedef logic [PORT_INDEX_W-1:0] port_index_t;

  // Builds with fewer ports use only the low port bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic port_index_t port_index(input port_t port);
    return N_PORTS > 1 ? port_index_t'(port) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tables and status
  logic                                        init_done;
  logic                                        vlan_rd_en;
  logic         [                   VID_W-1:0] vlan_vid;
  map_row_t                                    vlan_row;
  logic                                        vlan_double;
  vni_row_t     [             VNI_ENTRIES-1:0] vni_map;
  map_row_t     [                 N_PORTS-1:0] port_default;
  logic         [               N_MODULES-1:0] module_enable;
  logic                                        reserved_enable;
  logic         [                        15:0] reserved_port;
  logic                                        policer_write;
  module_id_t                                  policer_module;
  policer_row_t                                policer_row;

  // Cycle 0
  logic                                        first0;
  logic         [                  WORD_W-1:0] data0;
  logic         [            WORD_COUNT_W-1:0] bytes0;
  port_t                                       port0;

  // Cycle 1
  slot_t                                       slot1;
  logic         [                  WORD_W-1:0] data1;
  logic         [                WINDOW_W-1:0] window1;
  class_t                                      class_fresh;
  class_t                                      class_r           [N_PORTS];
  port_index_t                                 index1;
  class_t                                      class1;
  class_t                                      held_class1;
  module_id_t                                  cut_module1;
  logic                                        end1;
  logic                                        long_start1;
  logic                                        payload1;
  logic                                        enable1;
  logic                                        reload1;
  logic                                        long_request1;
  logic                                        grant1;
  logic                                        maint_accept;

  // Long reservations per port
  logic                                        early_disabled_r  [N_PORTS];
  logic                                        early_reload_r    [N_PORTS];
  logic                                        grant_r           [N_PORTS];
  logic                                        refuse_r          [N_PORTS];
  logic                                        refuse_full_r     [N_PORTS];
  logic                                        answer_long_r;
  port_t                                       answer_port_r;

  // Cycle 2
  logic                                        s2_end_r;
  logic                                        s2_short_r;
  logic                                        s2_long_r;
  logic                                        s2_deferred_r;
  port_t                                       s2_port_r;
  module_id_t                                  s2_module_r;
  drop_reason_t                                s2_class_reason_r;
  logic                                        s2_reserved_hit_r;
  logic                                        s2_error_r;
  logic                                        s2_runt_r;
  logic                                        s2_oversize_r;
  len_t                                        s2_length_r;
  logic         [                         1:0] s2_header_cells_r;
  logic                                        s2_cut_r;
  logic                                        s2_cut_long_r;
  module_id_t                                  s2_cut_module_r;
  len_t                                        s2_cut_length_r;
  logic                                        s2_stray_r;
  logic                                        s2_maint_valid_r;
  maint_t                                      s2_maint_r;
  logic         [                WINDOW_W-1:0] s2_window_r;
  logic                                        ahead_valid_r;
  module_id_t                                  ahead_module_r;

  port_index_t                                 index2;
  logic                                        disabled2;
  logic                                        reloading2;
  drop_reason_t                                early_reason2;
  logic                                        pps_pass;
  logic                                        bps_pass;
  drop_reason_t                                policed_reason2;
  drop_reason_t                                reason2;
  logic                                        short_request2;
  logic                                        claim2;
  logic                                        ahead_bank;
  logic                                        long_end2;
  logic                                        cut_end2;

  // Admission request
  logic                                        admit_valid;
  logic                                        admit_long;

  // Payload and end registers
  logic                                        payload_valid_r;
  port_t                                       payload_port_r;
  logic         [                  WORD_W-1:0] payload_data_r;
  logic         [            WORD_COUNT_W-1:0] payload_bytes_r;
  logic                                        payload_last_r;
  logic                                        end_valid_r;
  port_t                                       end_port_r;
  module_id_t                                  end_module_r;
  logic                                        end_keep_r;

  // Cycle 3
  logic                                        s3_end_r;
  logic                                        s3_waiting_r;
  logic                                        s3_long_r;
  port_t                                       s3_port_r;
  module_id_t                                  s3_module_r;
  drop_reason_t                                s3_reason_r;
  len_t                                        s3_length_r;
  logic         [                         1:0] s3_header_cells_r;
  logic                                        s3_bank_r;
  logic                                        s3_cut_r;
  module_id_t                                  s3_cut_module_r;
  len_t                                        s3_cut_length_r;
  logic                                        s3_stray_r;
  logic                                        s3_maint_valid_r;
  maint_t                                      s3_maint_r;
  logic         [                WINDOW_W-1:0] s3_window_r;

  drop_reason_t                                reason3;
  logic                                        launch3;
  hv_side_t                                    side_nxt;

  // Launch registers
  logic         [                WINDOW_W-1:0] window_r;
  window_len_t                                 window_len_r;
  hv_side_t                                    side_r;
  logic                                        side_long_r;

  // Events
  logic                                        primary3;
  logic                                        cut_push;
  logic                                        cut_pop;
  logic                                        cut_full;
  logic                                        cut_empty;
  logic         [             CUT_ENTRY_W-1:0] cut_head;
  logic         [$clog2(CUT_FIFO_DEPTH+1)-1:0] cut_count;
  count_ev_t                                   rx_event_nxt;
  drop_ev_t                                    drop_event_nxt;
  count_ev_t                                   rx_event_r;
  drop_ev_t                                    drop_event_r;

  // Configuration tables
  mns_ingress_tables #(
      .N_PORTS(N_PORTS)
  ) u_tables (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_scrub          (i_scrub),
      .o_scrub          (o_scrub),
      .i_vlan_rd_en     (vlan_rd_en),
      .i_vlan_vid       (vlan_vid),
      .o_vlan_row       (vlan_row),
      .o_vlan_double    (vlan_double),
      .o_vni_map        (vni_map),
      .o_port_default   (port_default),
      .o_module_enable  (module_enable),
      .o_reserved_enable(reserved_enable),
      .o_reserved_port  (reserved_port),
      .o_policer_write  (policer_write),
      .o_policer_module (policer_module),
      .o_policer_row    (policer_row),
      .o_ecc            (o_ecc),
      .o_init_done      (init_done)
  );

  // Track frames per port
  mns_ingress_frame #(
      .N_PORTS(N_PORTS)
  ) u_frame (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (init_done),
      .i_word       (i_word),
      .o_first      (first0),
      .o_data       (data0),
      .o_bytes      (bytes0),
      .o_port       (port0),
      .o_slot       (slot1),
      .o_slot_data  (data1),
      .o_slot_window(window1)
  );

  // Classify first words
  mns_ingress_classify #(
      .N_PORTS(N_PORTS)
  ) u_classify (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (init_done),
      .i_next_head    (i_next_head),
      .i_first        (first0),
      .i_data         (data0),
      .i_bytes        (bytes0),
      .i_port         (port_index(port0)),
      .o_vlan_rd_en   (vlan_rd_en),
      .o_vlan_vid     (vlan_vid),
      .i_vlan_row     (vlan_row),
      .i_vlan_double  (vlan_double),
      .i_vni_map      (vni_map),
      .i_port_default (port_default),
      .i_reserved_on  (reserved_enable),
      .i_reserved_port(reserved_port),
      .o_class        (class_fresh)
  );

  // Cycle 1: frame classification
  assign index1      = port_index(slot1.port);
  assign class1      = slot1.first ? class_fresh : class_r[index1];
  assign held_class1 = class_r[index1];
  assign cut_module1 = held_class1.module_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < N_PORTS; port++) begin
        class_r[port] <= '0;
      end
    end else if (slot1.valid && slot1.first) begin
      class_r[index1] <= class_fresh;
    end
  end

  // Cycle 1: slot roles
  assign end1 = slot1.valid && slot1.last;
  assign long_start1 = slot1.valid && slot1.index == INDEX_SECOND && !slot1.last;
  assign payload1 = slot1.valid && slot1.index == INDEX_PAYLOAD;

  // Cycle 1: checks known at the second word of a long frame. They read the
  // held classification, which is the same at that word, to keep the VNI match
  // off the admission path into the buffer.
  assign enable1 = module_enable[module_index_t'(held_class1.module_id)];
  assign reload1 = i_drop_mode[module_index_t'(held_class1.module_id)];
  assign long_request1 = long_start1 && held_class1.reason == DROP_NONE && enable1 && !reload1 &&
      !held_class1.reserved_hit;

  // Cycle 1: send payload words under a granted reservation
  assign grant1 = answer_long_r && answer_port_r == slot1.port ? i_admit_result == ADMIT_OK :
      grant_r[index1];

  // Stop the payload of a frame that will be dropped as oversize or MAC error,
  // because a short beat before the last may not reach the buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      payload_valid_r <= 1'b0;
    end else begin
      payload_valid_r <= payload1 && grant1 && !slot1.oversize && !slot1.error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      payload_port_r  <= '0;
      payload_bytes_r <= '0;
      payload_last_r  <= 1'b0;
    end else if (payload1) begin
      payload_port_r  <= slot1.port;
      payload_bytes_r <= slot1.bytes;
      payload_last_r  <= slot1.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (payload1) begin
      payload_data_r <= data1;
    end
  end

  // Cycle 1: module ahead, or a maintenance slot in a cycle without a frame end
  assign o_maint_ready = init_done && !end1;
  assign maint_accept  = i_maint_valid && o_maint_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_valid_r  <= 1'b0;
      ahead_module_r <= '0;
    end else begin
      ahead_valid_r  <= end1 || maint_accept;
      ahead_module_r <= end1 ? class1.module_id : OPERATOR_ID;
    end
  end

  // Sample the bank as the module goes ahead
  assign ahead_bank        = i_active_bank[module_index_t'(ahead_module_r)];
  assign o_ahead.bypass    = 1'b0;
  assign o_ahead.valid     = ahead_valid_r;
  assign o_ahead.module_id = ahead_module_r;
  assign o_ahead.bank      = ahead_bank;

  // Cycle 2 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_end_r         <= 1'b0;
      s2_short_r       <= 1'b0;
      s2_deferred_r    <= 1'b0;
      s2_cut_r         <= 1'b0;
      s2_stray_r       <= 1'b0;
      s2_maint_valid_r <= 1'b0;
    end else begin
      s2_end_r         <= end1;
      s2_short_r       <= end1 && !slot1.long_frame;
      s2_deferred_r    <= long_request1 && claim2;
      s2_cut_r         <= slot1.valid && slot1.cut;
      s2_stray_r       <= slot1.stray_event;
      s2_maint_valid_r <= maint_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_long_r         <= '0;
      s2_port_r         <= '0;
      s2_module_r       <= '0;
      s2_class_reason_r <= DROP_NONE;
      s2_reserved_hit_r <= '0;
      s2_error_r        <= '0;
      s2_runt_r         <= '0;
      s2_oversize_r     <= '0;
      s2_length_r       <= '0;
      s2_header_cells_r <= '0;
      s2_cut_long_r     <= '0;
      s2_cut_module_r   <= '0;
      s2_cut_length_r   <= '0;
      s2_maint_r        <= '0;
    end else begin
      s2_long_r         <= slot1.long_frame;
      s2_port_r         <= slot1.port;
      s2_module_r       <= class1.module_id;
      s2_class_reason_r <= class1.reason;
      s2_reserved_hit_r <= class1.reserved_hit;
      s2_error_r        <= slot1.error;
      s2_runt_r         <= slot1.length < len_t'(MIN_STREAM_BYTES);
      s2_oversize_r     <= slot1.oversize;
      s2_length_r       <= slot1.length;
      s2_header_cells_r <= slot1.length > len_t'(ONE_CELL_MAX_BYTES) ? 2'd2 : 2'd1;
      s2_cut_long_r     <= slot1.cut_long;
      s2_cut_module_r   <= cut_module1;
      s2_cut_length_r   <= slot1.cut_length;
      s2_maint_r        <= i_maint;
    end
  end

  always_ff @(posedge i_clk) begin
    if (end1) begin
      s2_window_r <= window1;
    end
  end

  // Cycle 2: checks in order, the first failure names the reason
  assign index2 = port_index(s2_port_r);
  assign disabled2  = !module_enable[module_index_t'(s2_module_r)] || (s2_long_r && early_disabled_r[index2]);
  assign reloading2 = i_drop_mode[module_index_t'(s2_module_r)] || (s2_long_r && early_reload_r[index2]);

  always_comb begin
    early_reason2 = DROP_NONE;
    if (s2_class_reason_r != DROP_NONE) begin
      early_reason2 = s2_class_reason_r;
    end else if (disabled2) begin
      early_reason2 = DROP_MODULE_DISABLED;
    end else if (reloading2) begin
      early_reason2 = DROP_MODULE_RELOAD;
    end else if (s2_reserved_hit_r) begin
      early_reason2 = DROP_RESERVED_PORT;
    end else if (s2_error_r) begin
      early_reason2 = DROP_MAC_ERROR;
    end else if (s2_runt_r) begin
      early_reason2 = DROP_RUNT;
    end else if (s2_oversize_r) begin
      early_reason2 = DROP_OVERSIZE;
    end
  end

  mns_ingress_policer u_policer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (policer_write),
      .i_write_module(policer_module),
      .i_write_row   (policer_row),
      .i_next_length (slot1.length),
      .i_check_module(s2_module_r),
      .i_check_length(s2_length_r),
      .i_apply       (s2_end_r && early_reason2 == DROP_NONE),
      .o_pps_pass    (pps_pass),
      .o_bps_pass    (bps_pass)
  );

  always_comb begin
    policed_reason2 = early_reason2;
    if (early_reason2 == DROP_NONE && !pps_pass) begin
      policed_reason2 = DROP_PPS_POLICER;
    end else if (early_reason2 == DROP_NONE && !bps_pass) begin
      policed_reason2 = DROP_BPS_POLICER;
    end
  end

  // A long frame carries the answer it got at its second word
  always_comb begin
    reason2 = policed_reason2;
    if (s2_long_r && policed_reason2 == DROP_NONE && refuse_r[index2]) begin
      reason2 = refuse_full_r[index2] ? DROP_BUFFER_FULL : DROP_BUFFER_QUOTA;
    end
  end

  // Admission, the cycle 2 slot has the port before a long request in cycle 1
  assign short_request2 = s2_short_r && policed_reason2 == DROP_NONE;
  assign claim2         = s2_short_r || s2_deferred_r;
  assign admit_valid    = claim2 ? short_request2 || s2_deferred_r : long_request1;
  assign admit_long     = claim2 ? s2_deferred_r : long_request1;

  assign o_admit_valid  = admit_valid;
  assign o_admit_module = claim2 ? s2_module_r : held_class1.module_id;
  assign o_admit_cells  = admit_long ? LONG_CELLS : cell_count_t'(s2_header_cells_r);
  assign o_admit_port   = claim2 ? s2_port_r : slot1.port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_long_r <= 1'b0;
    end else begin
      answer_long_r <= admit_valid && admit_long;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_port_r <= '0;
    end else begin
      answer_port_r <= o_admit_port;
    end
  end

  // Long reservation state, cleared at the second word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < N_PORTS; port++) begin
        early_disabled_r[port] <= 1'b0;
        early_reload_r[port]   <= 1'b0;
        grant_r[port]          <= 1'b0;
        refuse_r[port]         <= 1'b0;
        refuse_full_r[port]    <= 1'b0;
      end
    end else begin
      if (long_start1) begin
        early_disabled_r[index1] <= !enable1;
        early_reload_r[index1]   <= reload1;
        grant_r[index1]          <= 1'b0;
        refuse_r[index1]         <= 1'b0;
        refuse_full_r[index1]    <= 1'b0;
      end
      if (answer_long_r) begin
        grant_r[port_index(answer_port_r)]       <= i_admit_result == ADMIT_OK;
        refuse_r[port_index(answer_port_r)]      <= i_admit_result != ADMIT_OK;
        refuse_full_r[port_index(answer_port_r)] <= i_admit_result != ADMIT_QUOTA;
      end
    end
  end

  // Cycle 2: end of a granted long frame, or of one cut short
  assign long_end2 = s2_end_r && s2_long_r && grant_r[index2];
  assign cut_end2  = s2_cut_r && s2_cut_long_r && grant_r[index2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= 1'b0;
    end else begin
      end_valid_r <= long_end2 || cut_end2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_port_r   <= '0;
      end_module_r <= '0;
      end_keep_r   <= '0;
    end else begin
      end_port_r   <= s2_port_r;
      end_module_r <= long_end2 ? s2_module_r : s2_cut_module_r;
      end_keep_r   <= long_end2 && reason2 == DROP_NONE;
    end
  end

  // Cycle 3 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_end_r         <= 1'b0;
      s3_waiting_r     <= 1'b0;
      s3_cut_r         <= 1'b0;
      s3_stray_r       <= 1'b0;
      s3_maint_valid_r <= 1'b0;
    end else begin
      s3_end_r         <= s2_end_r;
      s3_waiting_r     <= short_request2;
      s3_cut_r         <= s2_cut_r;
      s3_stray_r       <= s2_stray_r;
      s3_maint_valid_r <= s2_maint_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_long_r         <= '0;
      s3_port_r         <= '0;
      s3_module_r       <= '0;
      s3_reason_r       <= DROP_NONE;
      s3_length_r       <= '0;
      s3_header_cells_r <= '0;
      s3_bank_r         <= '0;
      s3_cut_module_r   <= '0;
      s3_cut_length_r   <= '0;
      s3_maint_r        <= '0;
    end else begin
      s3_long_r         <= s2_long_r;
      s3_port_r         <= s2_port_r;
      s3_module_r       <= s2_module_r;
      s3_reason_r       <= reason2;
      s3_length_r       <= s2_length_r;
      s3_header_cells_r <= s2_long_r ? TWO_HEADER_CELLS : s2_header_cells_r;
      s3_bank_r         <= ahead_bank;
      s3_cut_module_r   <= s2_cut_module_r;
      s3_cut_length_r   <= s2_cut_length_r;
      s3_maint_r        <= s2_maint_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_end_r) begin
      s3_window_r <= s2_window_r;
    end
  end

  // Cycle 3: admission answer of a short frame
  always_comb begin
    reason3 = s3_reason_r;
    if (s3_waiting_r && i_admit_result == ADMIT_QUOTA) begin
      reason3 = DROP_BUFFER_QUOTA;
    end else if (s3_waiting_r && i_admit_result != ADMIT_OK) begin
      reason3 = DROP_BUFFER_FULL;
    end
  end

  assign launch3 = s3_end_r && reason3 == DROP_NONE;

  always_comb begin
    side_nxt                   = '0;
    side_nxt.valid             = launch3;
    side_nxt.module_id         = s3_module_r;
    side_nxt.bank              = s3_bank_r;
    side_nxt.desc.header_cells = s3_header_cells_r;
    side_nxt.desc.length       = s3_length_r;
    side_nxt.desc.in_port      = s3_port_r;
    side_nxt.reason            = DROP_NONE;
    if (s3_maint_valid_r) begin
      side_nxt.maint = s3_maint_r;
    end
  end

  // Launch registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r      <= '0;
      side_long_r <= 1'b0;
    end else begin
      side_r      <= side_nxt;
      side_long_r <= launch3 && s3_long_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch3) begin
      window_r <= s3_window_r;
      window_len_r <= s3_length_r > len_t'(WINDOW_BYTES) ? window_len_t'(WINDOW_BYTES) :
          window_len_t'(s3_length_r);
    end
  end

  // The buffer answers the end request of a long frame in the launch cycle
  always_comb begin
    o_side = side_r;
    if (side_long_r) begin
      o_side.desc.payload_head  = i_end_payload_head;
      o_side.desc.payload_cells = i_end_payload_cells;
    end
  end

  assign o_window     = window_r;
  assign o_window_len = window_len_r;

  // Events, a cut frame waits for a slot without its own events
  assign primary3     = s3_end_r || s3_stray_r;
  assign cut_push     = s3_cut_r && primary3;
  assign cut_pop      = !primary3 && !s3_cut_r && !cut_empty;

  mns_fifo #(
      .WIDTH(CUT_ENTRY_W),
      .DEPTH(CUT_FIFO_DEPTH)
  ) u_cut_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (cut_push),
      .i_push_data({s3_cut_module_r, s3_cut_length_r}),
      .o_full     (cut_full),
      .i_pop      (cut_pop),
      .o_pop_data (cut_head),
      .o_empty    (cut_empty),
      .o_count    (cut_count)
  );

  always_comb begin
    rx_event_nxt   = '0;
    drop_event_nxt = '0;
    if (s3_end_r) begin
      rx_event_nxt.valid       = 1'b1;
      rx_event_nxt.module_id   = s3_module_r;
      rx_event_nxt.bytes       = s3_length_r;
      drop_event_nxt.valid     = !launch3;
      drop_event_nxt.module_id = s3_module_r;
      drop_event_nxt.reason    = reason3;
    end else if (s3_stray_r) begin
      drop_event_nxt.valid     = 1'b1;
      drop_event_nxt.module_id = OPERATOR_ID;
      drop_event_nxt.reason    = DROP_MAC_ERROR;
    end else if (s3_cut_r) begin
      rx_event_nxt.valid       = 1'b1;
      rx_event_nxt.module_id   = s3_cut_module_r;
      rx_event_nxt.bytes       = s3_cut_length_r;
      drop_event_nxt.valid     = 1'b1;
      drop_event_nxt.module_id = s3_cut_module_r;
      drop_event_nxt.reason    = DROP_MAC_ERROR;
    end else if (!cut_empty) begin
      rx_event_nxt.valid       = 1'b1;
      rx_event_nxt.module_id   = cut_head[LEN_W+:MODULE_W];
      rx_event_nxt.bytes       = cut_head[LEN_W-1:0];
      drop_event_nxt.valid     = 1'b1;
      drop_event_nxt.module_id = cut_head[LEN_W+:MODULE_W];
      drop_event_nxt.reason    = DROP_MAC_ERROR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_event_r   <= '0;
      drop_event_r <= '0;
    end else begin
      rx_event_r   <= rx_event_nxt;
      drop_event_r <= drop_event_nxt;
    end
  end

  // Outputs
  assign o_payload_valid = payload_valid_r;
  assign o_payload_port  = payload_port_r;
  assign o_payload_data  = payload_data_r;
  assign o_payload_bytes = payload_bytes_r;
  assign o_payload_last  = payload_last_r;
  assign o_end_valid     = end_valid_r;
  assign o_end_port      = end_port_r;
  assign o_end_module    = end_module_r;
  assign o_end_keep      = end_keep_r;
  assign o_rx_event      = rx_event_r;
  assign o_drop_event    = drop_event_r;
  assign o_init_done     = init_done;

`ifndef SYNTHESIS
  // Module of every granted long reservation, oldest first per port
  localparam int GRANT_DEPTH = 4;
  localparam int GRANT_W = $clog2(GRANT_DEPTH);

  module_id_t                answer_module_r;
  module_id_t                grant_module_r  [N_PORTS] [GRANT_DEPTH];
  logic        [GRANT_W-1:0] grant_head_r    [N_PORTS];
  logic        [  GRANT_W:0] grant_count_r   [N_PORTS];
  logic                      long_granted;
  port_index_t               grant_index;
  port_index_t               end_index;

  assign long_granted = answer_long_r && i_admit_result == ADMIT_OK;
  assign grant_index  = port_index(answer_port_r);
  assign end_index    = port_index(o_end_port);

  always_ff @(posedge i_clk) begin
    answer_module_r <= o_admit_module;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < N_PORTS; port++) begin
        grant_head_r[port]  <= '0;
        grant_count_r[port] <= '0;
      end
    end else begin
      for (int port = 0; port < N_PORTS; port++) begin
        grant_count_r[port] <= grant_count_r[port] +
            (GRANT_W + 1)'(long_granted && grant_index == port_index_t'(port)) -
            (GRANT_W + 1)'(o_end_valid && end_index == port_index_t'(port));
        if (o_end_valid && end_index == port_index_t'(port)) begin
          grant_head_r[port] <= grant_head_r[port] + 1'b1;
        end
      end
      if (long_granted) begin
        grant_module_r[grant_index][GRANT_W'(grant_head_r[grant_index] +
            GRANT_W'(grant_count_r[grant_index]))] <= answer_module_r;
      end
    end
  end

  a_end_books_own_module :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_valid |-> grant_count_r[end_index] != '0 &&
      o_end_module == grant_module_r[end_index][grant_head_r[end_index]]);
  a_grants_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      long_granted |-> grant_count_r[grant_index] < (GRANT_W + 1)'(2));
  a_launch_follows_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_side.valid |-> $past(
      o_ahead.valid, T_AHEAD
  ) && $past(
      o_ahead.module_id, T_AHEAD
  ) == o_side.module_id && $past(
      o_ahead.bank, T_AHEAD
  ) == o_side.bank);
  a_maint_follows_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_side.maint.op != MAINT_NONE |-> !o_side.valid && $past(
      o_ahead.valid, T_AHEAD
  ));
  a_maint_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_valid && !o_maint_ready |=> i_maint_valid);
  a_long_request_held_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) long_start1 |-> !slot1.first);
  a_admit_single_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(short_request2 && s2_deferred_r));
  a_deferred_not_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s2_deferred_r && s2_end_r));
  a_grant_known_before_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      payload1 |-> !(s2_deferred_r && s2_port_r == slot1.port));
  a_launch_long_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_end_r && s2_long_r && reason2 == DROP_NONE |-> grant_r[index2]);
  a_short_payload_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_payload_valid && o_payload_bytes != WORD_COUNT_W'(WORD_BYTES) |-> o_payload_last);
  a_end_after_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_valid |-> !(o_payload_valid && o_payload_port == o_end_port));
  a_cut_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_push |-> !cut_full);
  a_cut_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cut_count) <= N_PORTS);
  a_one_launch_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_side.valid |-> o_side.maint.op == MAINT_NONE);
`endif

endmodule
