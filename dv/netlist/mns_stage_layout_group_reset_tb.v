// Stage layout group netlist out of reset

`timescale 1ns / 1ps

module mns_stage_layout_group_reset_tb;

  localparam integer RUN_CYCLES = 2000;

  // Widths of the reduced sizes, the only sizes the group is laid out at.
  // The egress stage narrows the stateful address.
  localparam integer ACTION_W = 11;
  localparam integer HV_W = 176;
`ifdef MNS_RESET_EGRESS
  localparam integer STATEFUL_W = 13;
`else
  localparam integer STATEFUL_W = 15;
`endif

  reg                     clk;
  reg                     rst_n;

  wire [             2:0] overlay_en;
  wire                    vliw_en;
  wire [             1:0] bucket_en;
  wire                    action_en;
  wire [    ACTION_W-1:0] scrub_row;
  wire [           130:0] scrub_rsp;
  wire [             1:0] range_violation;
  wire [2*STATEFUL_W-1:0] range_address;
  wire                    stash_hit;
  wire                    stash_index;
  wire                    stash_violation;
  wire [           303:0] operands;
  wire [            63:0] stateful_operands;

  wire [            11:0] control;

  // Look up the empty stash in every cycle. Its entry valid bits are the
  // only state of the group that idle inputs do not reload, so a missing
  // reset shows only in a lookup.
  mns_stage_layout_group u_dut (
      .i_clk                       (clk),
      .i_rst_n                     (rst_n),
      .i_scrub_scrub               (25'd0),
      .o_scrub_overlay_en          (overlay_en),
      .o_scrub_vliw_en             (vliw_en),
      .o_scrub_bucket_en           (bucket_en),
      .o_scrub_action_en           (action_en),
      .o_scrub_row                 (scrub_row),
      .i_scrub_answer_valid        (1'b0),
      .i_scrub_answer_single       (1'b0),
      .i_scrub_answer_double       (1'b0),
      .i_scrub_answer_data         (128'd0),
      .o_scrub_scrub               (scrub_rsp),
      .i_range_hv                  ({HV_W{1'b0}}),
      .i_range_segment             (74'd0),
      .o_range_violation           (range_violation),
      .o_range_address             (range_address),
      .i_stash_live                (1'b1),
      .i_stash_key                 (231'd0),
      .i_stash_base                (1'b0),
      .i_stash_count               (2'd2),
      .i_stash_wr_en               (1'b0),
      .i_stash_wr_row              (1'b0),
      .i_stash_wr_data             (232'd0),
      .o_stash_hit                 (stash_hit),
      .o_stash_index               (stash_index),
      .o_stash_violation           (stash_violation),
      .i_crossbar_hv               ({HV_W{1'b0}}),
      .i_crossbar_action_data      (128'd0),
      .i_crossbar_vliw             (72'd0),
      .i_crossbar_stateful_sel     (14'd0),
      .o_crossbar_operands         (operands),
      .o_crossbar_stateful_operands(stateful_operands)
  );

  // Scrub enables and the valid bit of the scrub answer, the range flags and
  // the stash flags
  assign control = {
    overlay_en,
    vliw_en,
    bucket_en,
    action_en,
    scrub_rsp[130],
    range_violation,
    stash_hit,
    stash_violation
  };

  // Check that nothing answers without a request and no lookup hits
  task check_idle(output reg failed);
    begin
      failed = {scrub_rsp[130], stash_hit, stash_violation} !== 3'd0;
      if (failed) $display("FAIL: idle stage group shows activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
