// Ingress netlist out of reset

`timescale 1ns / 1ps

module mns_ingress_reset_tb;

  localparam integer RUN_CYCLES = 6000;

`include "unit_sizes.vh"

  reg                 clk;
  reg                 rst_n;

  wire   [     130:0] scrub_rsp;
  wire                maint_ready;
  wire   [       7:0] ahead;
  wire   [    2047:0] window;
  wire   [SIDE_W-1:0] side;
  wire                admit_valid;
  wire   [       5:0] admit_module;
  wire   [      13:0] admit_cells;
  wire   [       1:0] admit_port;
  wire                payload_valid;
  wire   [       1:0] payload_port;
  wire   [    1023:0] payload_data;
  wire   [       7:0] payload_bytes;
  wire                payload_last;
  wire                end_valid;
  wire   [       1:0] end_port;
  wire   [       5:0] end_module;
  wire                end_keep;
  wire   [      20:0] rx_event;
  wire   [      11:0] drop_event;
  wire   [      32:0] ecc;
  wire                init_done;

  wire   [      11:0] control;

  mns_ingress u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_word             (1038'd0),
      .i_next_head        (42'd0),
      .i_cfg              (1061'd0),
      .i_scrub            (24'd0),
      .o_scrub            (scrub_rsp),
      .i_active_bank      ({MODULES{1'b0}}),
      .i_drop_mode        ({MODULES{1'b0}}),
      .i_maint_valid      (1'b0),
      .i_maint            (55'd0),
      .o_maint_ready      (maint_ready),
      .o_ahead            (ahead),
      .o_window           (window),
      .o_side             (side),
      .o_admit_valid      (admit_valid),
      .o_admit_module     (admit_module),
      .o_admit_cells      (admit_cells),
      .o_admit_port       (admit_port),
      .i_admit_result     (2'd0),
      .o_payload_valid    (payload_valid),
      .o_payload_port     (payload_port),
      .o_payload_data     (payload_data),
      .o_payload_bytes    (payload_bytes),
      .o_payload_last     (payload_last),
      .o_end_valid        (end_valid),
      .o_end_port         (end_port),
      .o_end_module       (end_module),
      .o_end_keep         (end_keep),
      .i_end_payload_head ({CELL_W{1'b0}}),
      .i_end_payload_cells(6'd0),
      .o_rx_event         (rx_event),
      .o_drop_event       (drop_event),
      .o_ecc              (ecc),
      .o_init_done        (init_done)
  );

  // Valid and ready outputs, the valid bit at the top of each record, the
  // two error flags of the ECC event and the initialization flag
  assign control = {
    scrub_rsp[130],
    maint_ready,
    ahead[7],
    side[SIDE_W-1],
    admit_valid,
    payload_valid,
    end_valid,
    rx_event[20],
    drop_event[11],
    ecc[32:31],
    init_done
  };

  // Check that nothing is launched, admitted or counted without a word
  task check_idle(output reg failed);
    begin
      failed = {ahead[7], side[SIDE_W-1], admit_valid, payload_valid, end_valid, rx_event[20],
                drop_event[11]} !== 7'd0;
      if (failed) $display("FAIL: idle ingress shows activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_INIT_DONE init_done
`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
