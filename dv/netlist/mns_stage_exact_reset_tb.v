// Exact match netlist out of reset

`timescale 1ns / 1ps

module mns_stage_exact_reset_tb;

  localparam integer RUN_CYCLES = 3000;

  // Bucket index, bucket row and action row widths of the stage package
`ifdef MNS_LAYOUT_SMALL
  localparam integer INDEX_W = 8;
  localparam integer ROW_W = 464;
  localparam integer ACTION_W = 11;
`else
  localparam integer INDEX_W = 10;
  localparam integer ROW_W = 928;
  localparam integer ACTION_W = 14;
`endif

  reg                 clk;
  reg                 rst_n;

  wire                scrub_valid;
  wire                scrub_single;
  wire                scrub_double;
  wire                violation;
  wire                hit;
  wire [ACTION_W-1:0] action_row;
  wire [        20:0] ecc;
  wire                init_done;

  wire [         7:0] control;

  mns_stage_exact u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_live            (1'b0),
      .i_key             (231'd0),
      .i_base            ({INDEX_W{1'b0}}),
      .i_count           ({(INDEX_W + 1) {1'b0}}),
      .i_wr_en           (2'd0),
      .i_wr_row          ({INDEX_W{1'b0}}),
      .i_wr_data         ({ROW_W{1'b0}}),
      .i_wr_inject_single(1'b0),
      .i_wr_inject_double(1'b0),
      .i_scrub_en        (2'd0),
      .i_scrub_row       ({INDEX_W{1'b0}}),
      .o_scrub_valid     (scrub_valid),
      .o_scrub_single    (scrub_single),
      .o_scrub_double    (scrub_double),
      .o_violation       (violation),
      .o_hit             (hit),
      .o_action_row      (action_row),
      .o_ecc             (ecc),
      .o_init_done       (init_done)
  );

  // Scrub answer and its flags, violation, hit, the two error flags of the
  // ECC event and the initialization flag
  assign control = {scrub_valid, scrub_single, scrub_double, violation, hit, ecc[20:19], init_done};

  // Check that nothing answers or hits without a lookup
  task check_idle(output reg failed);
    begin
      failed = control[7:1] !== 7'd0;
      if (failed) $display("FAIL: idle exact match shows activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_INIT_DONE init_done
`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
