// VLIW RAM netlist out of reset

`timescale 1ns / 1ps

module mns_stage_vliw_reset_tb;

  localparam integer RUN_CYCLES = 2000;

  // Row address and VLIW row widths of the stage package
`ifdef MNS_LAYOUT_SMALL
  localparam integer ADDR_W = 7;
  localparam integer VLIW_W = 106;
`else
  localparam integer ADDR_W = 11;
  localparam integer VLIW_W = 880;
`endif

  reg               clk;
  reg               rst_n;

  wire              scrub_valid;
  wire              scrub_single;
  wire              scrub_double;
  wire [VLIW_W-1:0] vliw;
  wire [      20:0] ecc;
  wire              init_done;

  wire [       5:0] control;

  mns_stage_vliw u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_rd_en           (1'b0),
      .i_rd_row          ({ADDR_W{1'b0}}),
      .i_wr_en           (1'b0),
      .i_wr_row          ({ADDR_W{1'b0}}),
      .i_wr_data         ({VLIW_W{1'b0}}),
      .i_wr_inject_single(1'b0),
      .i_wr_inject_double(1'b0),
      .i_scrub_en        (1'b0),
      .i_scrub_row       ({ADDR_W{1'b0}}),
      .o_scrub_valid     (scrub_valid),
      .o_scrub_single    (scrub_single),
      .o_scrub_double    (scrub_double),
      .o_vliw            (vliw),
      .o_ecc             (ecc),
      .o_init_done       (init_done)
  );

  // Scrub answer and its flags, the two error flags of the ECC event and
  // the initialization flag
  assign control = {scrub_valid, scrub_single, scrub_double, ecc[20:19], init_done};

  // Check that nothing answers or flags an error without a read
  task check_idle(output reg failed);
    begin
      failed = control[5:1] !== 5'd0;
      if (failed) $display("FAIL: idle VLIW RAM shows activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_INIT_DONE init_done
`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
