// Parser walk group netlist out of reset

`timescale 1ns / 1ps

module mns_parser_walk_group_reset_tb;

  localparam integer RUN_CYCLES = 1000;

  // Widths of the reduced sizes, the only sizes the group is laid out at
  localparam integer CFG_W = 1062;
  localparam integer SCRUB_REQ_W = 25;
  localparam integer PROGRAM_W = 332;
  localparam integer SELECT_W = 512;
  localparam integer WALK_W = 34;
  localparam integer RECORD_W = 66;
  localparam integer SUCCESSORS_W = 64;

  reg                  clk;
  reg                  rst_n;

  wire [        130:0] scrub_rsp;
  wire [PROGRAM_W-1:0] program_row;
  wire [ SELECT_W-1:0] first_select;
  wire                 program_double;
  wire [         32:0] ecc;
  wire                 init_done;
  wire [   WALK_W-1:0] walk0;
  wire [ SELECT_W-1:0] select0;
  wire [ RECORD_W-1:0] record0;
  wire [          2:0] extracted0;
  wire [   WALK_W-1:0] walk1;
  wire [ SELECT_W-1:0] select1;
  wire [ RECORD_W-1:0] record1;
  wire [          2:0] extracted1;

  wire [         18:0] control;

  mns_parser_walk_group u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_program_read        (9'd0),
      .i_program_cfg         ({CFG_W{1'b0}}),
      .i_program_scrub       ({SCRUB_REQ_W{1'b0}}),
      .o_program_scrub       (scrub_rsp),
      .o_program_program     (program_row),
      .o_program_first_select(first_select),
      .o_program_double      (program_double),
      .o_program_ecc         (ecc),
      .o_program_init_done   (init_done),
      .i_step0_walk          ({WALK_W{1'b0}}),
      .i_step0_select        ({SELECT_W{1'b0}}),
      .i_step0_limit         (9'd0),
      .i_step0_program       ({PROGRAM_W{1'b0}}),
      .i_step0_successors    ({SUCCESSORS_W{1'b0}}),
      .i_step0_window        (2048'd0),
      .i_step0_record        ({RECORD_W{1'b0}}),
      .i_step0_extracted     (3'd0),
      .o_step0_walk          (walk0),
      .o_step0_select        (select0),
      .o_step0_record        (record0),
      .o_step0_extracted     (extracted0),
      .i_step1_walk          ({WALK_W{1'b0}}),
      .i_step1_select        ({SELECT_W{1'b0}}),
      .i_step1_limit         (9'd0),
      .i_step1_program       ({PROGRAM_W{1'b0}}),
      .i_step1_successors    ({SUCCESSORS_W{1'b0}}),
      .i_step1_window        (2048'd0),
      .i_step1_record        ({RECORD_W{1'b0}}),
      .i_step1_extracted     (3'd0),
      .o_step1_walk          (walk1),
      .o_step1_select        (select1),
      .o_step1_record        (record1),
      .o_step1_extracted     (extracted1)
  );

  // Scrub answer and its flags, the double-error drop, the two error flags
  // of the ECC event, the initialization flag, and of each step the active,
  // accepted and error bits of the walk and the extracted containers
  assign control = {
    scrub_rsp[130:128],
    program_double,
    ecc[32:31],
    init_done,
    walk0[WALK_W-1-:3],
    extracted0,
    walk1[WALK_W-1-:3],
    extracted1
  };

  // Check that nothing answers, flags an error or walks without a packet
  task check_idle(output reg failed);
    begin
      failed = control[18:13] !== 6'd0 || control[11:0] !== 12'd0;
      if (failed) $display("FAIL: idle parser walk shows activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_INIT_DONE init_done
`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
