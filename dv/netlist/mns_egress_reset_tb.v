// Egress netlist out of reset

`timescale 1ns / 1ps

module mns_egress_reset_tb;

  localparam integer RUN_CYCLES = 500;

`include "unit_sizes.vh"

  // Widths of the egress launch ports, full and reduced sizes
  localparam integer CFG_W = 1062;
  localparam integer MAINT_W = 55;
  localparam integer LAND_W = 20;
  localparam integer META_W = 78;
`ifdef MNS_LAYOUT_SMALL
  localparam integer ENQ_BITS = 100;
  localparam integer SIDE_BITS = 146;
  localparam integer SIDE_VALID = 115;
`else
  localparam integer ENQ_BITS = 109;
  localparam integer SIDE_BITS = 226;
  localparam integer SIDE_VALID = 192;
`endif

  reg                  clk;
  reg                  rst_n;

  wire                 read_valid;
  wire [   CELL_W-1:0] read_cell;
  wire                 read_release;
  wire [          5:0] read_module;
  wire                 credit_ready;
  wire                 maint_ready;
  wire [          8:0] ahead;
  wire [       2047:0] window;
  wire [          8:0] window_len;
  wire [SIDE_BITS-1:0] side;
  wire [   META_W-1:0] meta;
  wire                 init_done;

  wire [          5:0] control;

  mns_egress u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_init_done         (1'b1),
      .i_cfg               ({CFG_W{1'b0}}),
      .i_enq_valid         (1'b0),
      .i_enq               ({ENQ_BITS{1'b0}}),
      .i_credit_valid      (1'b0),
      .o_credit_ready      (credit_ready),
      .i_credit_queue      (6'd0),
      .i_credit_count      (16'd0),
      .i_drop_mode         ({MODULES{1'b0}}),
      .o_read_valid        (read_valid),
      .o_read_cell         (read_cell),
      .o_read_release      (read_release),
      .o_read_module       (read_module),
      .i_read_ready        (1'b1),
      .i_read_data_valid   (1'b0),
      .i_read_data         (2048'd0),
      .i_module_usage      ({MODULES * 14{1'b0}}),
      .i_egress_maint_valid(1'b0),
      .i_egress_maint      ({MAINT_W{1'b0}}),
      .o_egress_maint_ready(maint_ready),
      .o_ahead             (ahead),
      .o_window            (window),
      .o_window_len        (window_len),
      .o_side              (side),
      .o_meta              (meta),
      .i_land              ({LAND_W{1'b0}}),
      .i_slot_free         (1'b0),
      .o_init_done         (init_done)
  );

  // Valid and ready outputs, the launch valid bits of the ahead record and
  // the sideband, and the initialization flag
  assign control = {read_valid, credit_ready, maint_ready, ahead[7], side[SIDE_VALID], init_done};

  // Check that nothing is read or launched
  task check_idle(output reg failed);
    begin
      failed = read_valid !== 1'b0 || ahead[7] !== 1'b0 || side[SIDE_VALID] !== 1'b0 || init_done !== 1'b1;
      if (failed) $display("FAIL: idle egress shows read %b, launch %b %b, init done %b",
                           read_valid, ahead[7], side[SIDE_VALID], init_done);
    end
  endtask

`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
