// Deparser program RAM netlist out of reset

`timescale 1ns / 1ps

module mns_deparser_program_reset_tb;

  localparam integer RUN_CYCLES = 1000;

  // Widths of the reduced sizes, the only sizes the block is laid out at
  localparam integer CFG_W = 1062;
  localparam integer SCRUB_REQ_W = 25;
  localparam integer PROGRAM_W = 559;

  reg                  clk;
  reg                  rst_n;

  wire [        130:0] scrub_rsp;
  wire [PROGRAM_W-1:0] program_row;
  wire                 program_double;
  wire [         32:0] ecc;
  wire                 init_done;

  wire [          6:0] control;

  mns_deparser_program u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_read     (9'd0),
      .i_cfg      ({CFG_W{1'b0}}),
      .i_scrub    ({SCRUB_REQ_W{1'b0}}),
      .o_scrub    (scrub_rsp),
      .o_program  (program_row),
      .o_double   (program_double),
      .o_ecc      (ecc),
      .o_init_done(init_done)
  );

  // Scrub answer and its flags, the double-error drop, the two error flags
  // of the ECC event and the initialization flag
  assign control = {scrub_rsp[130:128], program_double, ecc[32:31], init_done};

  // Check that nothing answers or flags an error without a read
  task check_idle(output reg failed);
    begin
      failed = control[6:1] !== 6'd0;
      if (failed)
        $display("FAIL: idle deparser program shows activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_INIT_DONE init_done
`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
