// Per-module packet counters

module mns_cfg_counters
  import mns_pkg::*;
  import mns_cfg_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  count_ev_t                        i_rx_event,
    input  count_ev_t                        i_tx_event,
    input  drop_ev_t                         i_drop_event_ingress,
    input  drop_ev_t                         i_drop_event_pipe,
    input  drop_ev_t                         i_drop_event_egress,
    input  logic                             i_read_valid,
    input  module_id_t                       i_read_module,
    input  logic       [COUNTER_INDEX_W-1:0] i_read_index,
    output logic       [      COUNTER_W-1:0] o_read_data,
    output logic                             o_sweep_done
);

  localparam int TRAFFIC_ROWS = N_MODULES;
  localparam int INGRESS_ROWS = N_MODULES * N_INGRESS_REASONS;
  localparam int PIPE_ROWS = N_MODULES * N_PIPE_REASONS;
  localparam int TRAFFIC_ROW_W = $clog2(TRAFFIC_ROWS);
  localparam int INGRESS_ROW_W = $clog2(INGRESS_ROWS);
  localparam int CTR_ECC_DROP = CTR_DROP_BASE + ECC_REASON;
  localparam int ECC_ROW_W = $clog2(N_MODULES);
  localparam int PIPE_ROW_W = $clog2(PIPE_ROWS);
  localparam int EGRESS_ROWS = N_MODULES * N_EGRESS_REASONS;
  localparam int EGRESS_ROW_W = $clog2(EGRESS_ROWS);
  localparam int SWEEP_ROW_W = INGRESS_ROW_W;

  typedef enum logic [2:0] {
    SEL_NONE    = 3'd0,
    SEL_RX      = 3'd1,
    SEL_TX      = 3'd2,
    SEL_INGRESS = 3'd3,
    SEL_PIPE    = 3'd4,
    SEL_EGRESS  = 3'd5
  } bank_select_t;

  // Init sweep
  logic                                            sweep_active_r;
  logic         [  SWEEP_ROW_W-1:0]                sweep_row_r;
  logic                                            sweep_done_r;

  // Registered events
  count_ev_t                                       rx_r;
  count_ev_t                                       tx_r;
  drop_ev_t                                        ingress_r;
  drop_ev_t                                        pipe_r;
  drop_ev_t                                        egress_r;
  logic                                            egress_valid;
  logic         [ EGRESS_ROW_W-1:0]                egress_row;
  logic         [ EGRESS_ROW_W-1:0]                egress_reason_row;
  logic         [ EGRESS_ROW_W-1:0]                read_egress_row;
  logic         [    COUNTER_W-1:0]                egress_data;
  logic                                            rx_valid;
  logic                                            tx_valid;
  logic                                            ingress_valid;
  logic                                            pipe_valid;
  logic                                            ingress_ecc_valid;
  logic                                            pipe_ecc_valid;
  logic         [INGRESS_ROW_W-1:0]                ingress_row;
  logic         [   PIPE_ROW_W-1:0]                pipe_row;

  // Register read select
  bank_select_t                                    read_select;
  bank_select_t                                    read_select_r;
  logic                                            read_high_lane;
  logic                                            read_high_lane_r;
  logic         [INGRESS_ROW_W-1:0]                read_ingress_row;
  logic         [   PIPE_ROW_W-1:0]                read_pipe_row;
  logic         [              1:0][COUNTER_W-1:0] rx_data;
  logic         [              1:0][COUNTER_W-1:0] tx_data;
  logic         [    COUNTER_W-1:0]                ingress_data;
  logic         [    COUNTER_W-1:0]                pipe_data;

  // ECC drop counts, taken from both event ports
  logic                                            ingress_ecc_r;
  module_id_t                                      ingress_ecc_module_r;
  logic                                            pipe_ecc_r;
  module_id_t                                      pipe_ecc_module_r;
  logic         [    N_MODULES-1:0]                ingress_ecc_hit_r;
  logic         [    N_MODULES-1:0]                pipe_ecc_hit_r;
  logic         [    COUNTER_W-1:0]                ecc_count_r          [N_MODULES];
  logic         [    COUNTER_W-1:0]                ecc_data_r;
  logic                                            read_ecc;
  logic                                            read_ecc_r;

  // Zero every row after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r <= 1'b1;
      sweep_row_r    <= '0;
      sweep_done_r   <= 1'b0;
    end else if (sweep_active_r) begin
      sweep_row_r <= sweep_row_r + 1'b1;
      if (sweep_row_r == SWEEP_ROW_W'(INGRESS_ROWS - 1)) begin
        sweep_active_r <= 1'b0;
        sweep_done_r   <= 1'b1;
      end
    end
  end

  // Register events, ignoring them until the sweep is done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_r      <= '0;
      tx_r      <= '0;
      ingress_r <= '0;
      pipe_r    <= '0;
      egress_r  <= '0;
    end else begin
      rx_r            <= i_rx_event;
      rx_r.valid      <= i_rx_event.valid && sweep_done_r;
      tx_r            <= i_tx_event;
      tx_r.valid      <= i_tx_event.valid && sweep_done_r;
      ingress_r       <= i_drop_event_ingress;
      ingress_r.valid <= i_drop_event_ingress.valid && sweep_done_r;
      pipe_r          <= i_drop_event_pipe;
      pipe_r.valid    <= i_drop_event_pipe.valid && sweep_done_r;
      egress_r        <= i_drop_event_egress;
      egress_r.valid  <= i_drop_event_egress.valid && sweep_done_r;
    end
  end

  // Map events to rows, module-major, and ignore events out of range
  assign rx_valid = rx_r.valid && rx_r.module_id <= module_id_t'(OPERATOR_MODULE);
  assign tx_valid = tx_r.valid && tx_r.module_id <= module_id_t'(OPERATOR_MODULE);
  assign ingress_valid = ingress_r.valid && ingress_r.module_id <= module_id_t'(OPERATOR_MODULE) &&
      ingress_r.reason >= drop_reason_t'(FIRST_INGRESS_REASON) &&
      ingress_r.reason < drop_reason_t'(FIRST_INGRESS_REASON + N_INGRESS_REASONS);
  assign pipe_valid = pipe_r.valid && pipe_r.module_id <= module_id_t'(OPERATOR_MODULE) &&
      pipe_r.reason >= drop_reason_t'(FIRST_PIPE_REASON) &&
      pipe_r.reason < drop_reason_t'(FIRST_PIPE_REASON + N_PIPE_REASONS) &&
      pipe_r.reason != drop_reason_t'(ECC_REASON);
  assign ingress_ecc_valid = ingress_r.valid && ingress_r.module_id <= module_id_t'(OPERATOR_MODULE) &&
      ingress_r.reason == drop_reason_t'(ECC_REASON);
  assign pipe_ecc_valid = pipe_r.valid && pipe_r.module_id <= module_id_t'(OPERATOR_MODULE) &&
      pipe_r.reason == drop_reason_t'(ECC_REASON);
  assign egress_valid = egress_r.valid && egress_r.module_id <= module_id_t'(OPERATOR_MODULE) &&
      (egress_r.reason == drop_reason_t'(EGRESS_RELOAD_REASON) ||
       (egress_r.reason >= drop_reason_t'(FIRST_EGRESS_PIPE_REASON) &&
        egress_r.reason <= drop_reason_t'(LAST_EGRESS_PIPE_REASON)));

  // Module reloading takes the first egress row, reasons 12 to 16 the rest
  assign egress_reason_row = egress_r.reason == drop_reason_t'(EGRESS_RELOAD_REASON) ? '0 :
      EGRESS_ROW_W'(egress_r.reason) - EGRESS_ROW_W'(FIRST_EGRESS_PIPE_REASON - 1);
  assign egress_row = EGRESS_ROW_W'(egress_r.module_id) * EGRESS_ROW_W'(N_EGRESS_REASONS) +
      egress_reason_row;

  assign ingress_row = INGRESS_ROW_W'(ingress_r.module_id) * INGRESS_ROW_W'(N_INGRESS_REASONS) +
      INGRESS_ROW_W'(ingress_r.reason) - INGRESS_ROW_W'(FIRST_INGRESS_REASON);
  assign pipe_row = PIPE_ROW_W'(pipe_r.module_id) * PIPE_ROW_W'(N_PIPE_REASONS) +
      PIPE_ROW_W'(pipe_r.reason) - PIPE_ROW_W'(FIRST_PIPE_REASON);

  // Select the bank for a register read
  always_comb begin
    read_select    = SEL_NONE;
    read_high_lane = 1'b0;
    if (i_read_valid && i_read_module <= module_id_t'(OPERATOR_MODULE)) begin
      if (i_read_index == COUNTER_INDEX_W'(CTR_RX_PACKETS)) begin
        read_select = SEL_RX;
      end else if (i_read_index == COUNTER_INDEX_W'(CTR_RX_BYTES)) begin
        read_select    = SEL_RX;
        read_high_lane = 1'b1;
      end else if (i_read_index == COUNTER_INDEX_W'(CTR_TX_PACKETS)) begin
        read_select = SEL_TX;
      end else if (i_read_index == COUNTER_INDEX_W'(CTR_TX_BYTES)) begin
        read_select    = SEL_TX;
        read_high_lane = 1'b1;
      end else if (i_read_index < COUNTER_INDEX_W'(CTR_FIRST_PIPE_DROP)) begin
        read_select = SEL_INGRESS;
      end else if (i_read_index < COUNTER_INDEX_W'(CTR_FIRST_EGRESS_DROP)) begin
        read_select = SEL_PIPE;
      end else if (i_read_index < COUNTER_INDEX_W'(N_COUNTERS)) begin
        read_select = SEL_EGRESS;
      end
    end
  end

  assign read_ecc = read_select == SEL_PIPE && i_read_index == COUNTER_INDEX_W'(CTR_ECC_DROP);

  assign read_ingress_row = INGRESS_ROW_W'(i_read_module) * INGRESS_ROW_W'(N_INGRESS_REASONS) +
      INGRESS_ROW_W'(i_read_index) - INGRESS_ROW_W'(CTR_FIRST_INGRESS_DROP);
  assign read_pipe_row = PIPE_ROW_W'(i_read_module) * PIPE_ROW_W'(N_PIPE_REASONS) +
      PIPE_ROW_W'(i_read_index) - PIPE_ROW_W'(CTR_FIRST_PIPE_DROP);

  assign read_egress_row = EGRESS_ROW_W'(i_read_module) * EGRESS_ROW_W'(N_EGRESS_REASONS) +
      EGRESS_ROW_W'(i_read_index) - EGRESS_ROW_W'(CTR_FIRST_EGRESS_DROP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_select_r    <= SEL_NONE;
      read_high_lane_r <= 1'b0;
      read_ecc_r       <= 1'b0;
    end else begin
      read_select_r    <= sweep_done_r ? read_select : SEL_NONE;
      read_high_lane_r <= read_high_lane;
      read_ecc_r       <= read_ecc;
    end
  end

  // Received packets and bytes
  mns_cfg_counter_bank #(
      .ROWS (TRAFFIC_ROWS),
      .LANES(2),
      .INC_W(LEN_W)
  ) u_rx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_valid(sweep_active_r && sweep_row_r < SWEEP_ROW_W'(TRAFFIC_ROWS)),
      .i_sweep_row  (TRAFFIC_ROW_W'(sweep_row_r)),
      .i_event_valid(rx_valid),
      .i_event_row  (TRAFFIC_ROW_W'(rx_r.module_id)),
      .i_event_inc  ({rx_r.bytes, LEN_W'(1)}),
      .i_read_valid (read_select == SEL_RX),
      .i_read_row   (TRAFFIC_ROW_W'(i_read_module)),
      .o_read_data  (rx_data)
  );

  // Transmitted packets and bytes
  mns_cfg_counter_bank #(
      .ROWS (TRAFFIC_ROWS),
      .LANES(2),
      .INC_W(LEN_W)
  ) u_tx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_valid(sweep_active_r && sweep_row_r < SWEEP_ROW_W'(TRAFFIC_ROWS)),
      .i_sweep_row  (TRAFFIC_ROW_W'(sweep_row_r)),
      .i_event_valid(tx_valid),
      .i_event_row  (TRAFFIC_ROW_W'(tx_r.module_id)),
      .i_event_inc  ({tx_r.bytes, LEN_W'(1)}),
      .i_read_valid (read_select == SEL_TX),
      .i_read_row   (TRAFFIC_ROW_W'(i_read_module)),
      .o_read_data  (tx_data)
  );

  // Drops seen by ingress and admission
  mns_cfg_counter_bank #(
      .ROWS (INGRESS_ROWS),
      .LANES(1),
      .INC_W(1)
  ) u_drop_ingress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_valid(sweep_active_r),
      .i_sweep_row  (sweep_row_r),
      .i_event_valid(ingress_valid),
      .i_event_row  (ingress_row),
      .i_event_inc  (1'b1),
      .i_read_valid (read_select == SEL_INGRESS),
      .i_read_row   (read_ingress_row),
      .o_read_data  (ingress_data)
  );

  // Count ECC drops of both ports in flops, because the ingress and the
  // pipeline can each drop a packet for an ECC error in the same cycle. The
  // two stages before the count make it visible to reads in the same cycle
  // as a count in the RAMs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ingress_ecc_r <= 1'b0;
      pipe_ecc_r    <= 1'b0;
    end else begin
      ingress_ecc_r <= ingress_ecc_valid;
      pipe_ecc_r    <= pipe_ecc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ingress_ecc_module_r <= ingress_r.module_id;
    pipe_ecc_module_r    <= pipe_r.module_id;
  end

  for (genvar module_index = 0; module_index < N_MODULES; module_index++) begin : g_ecc
    logic count_ingress;
    logic count_pipe;

    assign count_ingress = ingress_ecc_hit_r[module_index];
    assign count_pipe = pipe_ecc_hit_r[module_index];

    // Decode the module
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ingress_ecc_hit_r[module_index] <= 1'b0;
        pipe_ecc_hit_r[module_index]    <= 1'b0;
      end else begin
        ingress_ecc_hit_r[module_index] <= ingress_ecc_r &&
            ingress_ecc_module_r == MODULE_W'(module_index);
        pipe_ecc_hit_r[module_index] <= pipe_ecc_r && pipe_ecc_module_r == MODULE_W'(module_index);
      end
    end

    // Add one or two
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ecc_count_r[module_index] <= '0;
      end else if (count_ingress || count_pipe) begin
        ecc_count_r[module_index] <= ecc_count_r[module_index] +
            COUNTER_W'({count_ingress && count_pipe, count_ingress != count_pipe});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_ecc) begin
      ecc_data_r <= ecc_count_r[ECC_ROW_W'(i_read_module)];
    end
  end

  // Drops after launch
  mns_cfg_counter_bank #(
      .ROWS (PIPE_ROWS),
      .LANES(1),
      .INC_W(1)
  ) u_drop_pipe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_valid(sweep_active_r && sweep_row_r < SWEEP_ROW_W'(PIPE_ROWS)),
      .i_sweep_row  (PIPE_ROW_W'(sweep_row_r)),
      .i_event_valid(pipe_valid),
      .i_event_row  (pipe_row),
      .i_event_inc  (1'b1),
      .i_read_valid (read_select == SEL_PIPE),
      .i_read_row   (read_pipe_row),
      .o_read_data  (pipe_data)
  );

  // Drops in the egress pipeline
  mns_cfg_counter_bank #(
      .ROWS (EGRESS_ROWS),
      .LANES(1),
      .INC_W(1)
  ) u_drop_egress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_valid(sweep_active_r && sweep_row_r < SWEEP_ROW_W'(EGRESS_ROWS)),
      .i_sweep_row  (EGRESS_ROW_W'(sweep_row_r)),
      .i_event_valid(egress_valid),
      .i_event_row  (egress_row),
      .i_event_inc  (1'b1),
      .i_read_valid (read_select == SEL_EGRESS),
      .i_read_row   (read_egress_row),
      .o_read_data  (egress_data)
  );

  // Return the selected word
  always_comb begin
    case (read_select_r)
      SEL_RX:      o_read_data = rx_data[read_high_lane_r];
      SEL_TX:      o_read_data = tx_data[read_high_lane_r];
      SEL_INGRESS: o_read_data = ingress_data;
      SEL_PIPE:    o_read_data = read_ecc_r ? ecc_data_r : pipe_data;
      SEL_EGRESS:  o_read_data = egress_data;
      default:     o_read_data = '0;
    endcase
  end

  assign o_sweep_done = sweep_done_r;

`ifndef SYNTHESIS
  a_sweep_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sweep_done |=> o_sweep_done && !sweep_active_r);
  a_read_select_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_select != SEL_NONE |-> i_read_valid);
`endif

endmodule
