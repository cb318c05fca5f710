// Egress netlist out of reset

`timescale 1ns / 1ps

module mns_egress_reset_tb;

  localparam integer RUN_CYCLES = 500;

`include "unit_sizes.vh"

  reg             clk;
  reg             rst_n;

  wire            read_valid;
  wire   [CELL_W-1:0] read_cell;
  wire            read_release;
  wire   [   5:0] read_module;
  wire            tx_tvalid;
  wire   [1023:0] tx_tdata;
  wire   [ 127:0] tx_tkeep;
  wire            tx_tlast;
  wire   [   5:0] tx_tdest;
  wire            credit_ready;
  wire   [  20:0] tx_event;
  wire            init_done;

  wire   [   4:0] control;

  mns_egress u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init_done      (1'b1),
      .i_cfg            (1061'd0),
      .i_enq_valid      (1'b0),
      .i_enq            ({ENQ_W{1'b0}}),
      .o_read_valid     (read_valid),
      .o_read_cell      (read_cell),
      .o_read_release   (read_release),
      .o_read_module    (read_module),
      .i_read_ready     (1'b1),
      .i_read_data_valid(1'b0),
      .i_read_data      (2048'd0),
      .i_read_next      ({CELL_W{1'b0}}),
      .o_tx_tvalid      (tx_tvalid),
      .i_tx_tready      (1'b1),
      .o_tx_tdata       (tx_tdata),
      .o_tx_tkeep       (tx_tkeep),
      .o_tx_tlast       (tx_tlast),
      .o_tx_tdest       (tx_tdest),
      .i_credit_valid   (1'b0),
      .o_credit_ready   (credit_ready),
      .i_credit_queue   (6'd0),
      .i_credit_count   (16'd0),
      .o_tx_event       (tx_event),
      .o_init_done      (init_done)
  );

  // Valid and ready outputs, the transmit event valid in the top bit of its
  // record, and the initialization flag
  assign control = {read_valid, tx_tvalid, credit_ready, tx_event[20], init_done};

  // Check that nothing queued is sent or read
  task check_idle(output reg failed);
    begin
      failed = read_valid !== 1'b0 || tx_tvalid !== 1'b0 || init_done !== 1'b1;
      if (failed) $display("FAIL: idle egress shows read %b, transmit %b, init done %b",
                           read_valid, tx_tvalid, init_done);
    end
  endtask

`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
