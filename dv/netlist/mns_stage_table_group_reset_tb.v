// Stage table group netlist out of reset

`timescale 1ns / 1ps

module mns_stage_table_group_reset_tb;

  localparam integer RUN_CYCLES = 2000;

  // Widths of the reduced sizes, the only sizes the group is laid out at.
  // The egress stage narrows the segment row and the stateful address.
`ifdef MNS_RESET_EGRESS
  localparam integer SEGMENT_W = 83;
  localparam integer STATEFUL_W = 13;
`else
  localparam integer SEGMENT_W = 103;
  localparam integer STATEFUL_W = 15;
`endif
  localparam integer KEY_W = 225;
  localparam integer KEY_EXTRACT_W = 104;
  localparam integer ACTION_W = 11;
  localparam integer ACTION_ROW_W = 132;
  localparam integer DELAY_W = 322;

  reg                      clk;
  reg                      rst_n;

  wire                     overlay_scrub_valid;
  wire                     overlay_scrub_single;
  wire                     overlay_scrub_double;
  wire [    SEGMENT_W-1:0] overlay_scrub_segment;
  wire [KEY_EXTRACT_W-1:0] key_extract;
  wire [        KEY_W-1:0] key_mask;
  wire [    SEGMENT_W-1:0] segment;
  wire [             20:0] overlay_ecc;
  wire                     overlay_init_done;
  wire                     action_scrub_valid;
  wire                     action_scrub_single;
  wire                     action_scrub_double;
  wire [ ACTION_ROW_W-1:0] action_row;
  wire [             20:0] action_ecc;
  wire                     action_init_done;
  wire [             31:0] stateful_old;
  wire [             31:0] stateful_new;
  wire                     stateful_single;
  wire                     stateful_double;
  wire [   STATEFUL_W-1:0] stateful_addr;
  wire                     stateful_init_done;
  wire [      DELAY_W-1:0] delay_data;

  wire [             14:0] control;

  mns_stage_table_group u_dut (
      .i_clk                         (clk),
      .i_rst_n                       (rst_n),
      .i_overlay_ahead               (9'd0),
      .i_overlay_wr_key_extract      (1'b0),
      .i_overlay_wr_key_mask         (1'b0),
      .i_overlay_wr_segment          (1'b0),
      .i_overlay_wr_row              (3'd0),
      .i_overlay_wr_data             ({KEY_W{1'b0}}),
      .i_overlay_wr_inject_single    (1'b0),
      .i_overlay_wr_inject_double    (1'b0),
      .i_overlay_scrub_en            (3'd0),
      .i_overlay_scrub_row           (3'd0),
      .o_overlay_scrub_valid         (overlay_scrub_valid),
      .o_overlay_scrub_single        (overlay_scrub_single),
      .o_overlay_scrub_double        (overlay_scrub_double),
      .o_overlay_scrub_segment       (overlay_scrub_segment),
      .o_overlay_key_extract         (key_extract),
      .o_overlay_key_mask            (key_mask),
      .o_overlay_segment             (segment),
      .o_overlay_ecc                 (overlay_ecc),
      .o_overlay_init_done           (overlay_init_done),
      .i_action_rd_en                (1'b0),
      .i_action_rd_row               ({ACTION_W{1'b0}}),
      .i_action_wr_en                (1'b0),
      .i_action_wr_row               ({ACTION_W{1'b0}}),
      .i_action_wr_data              ({ACTION_ROW_W{1'b0}}),
      .i_action_wr_inject_single     (1'b0),
      .i_action_wr_inject_double     (1'b0),
      .i_action_scrub_en             (1'b0),
      .i_action_scrub_row            ({ACTION_W{1'b0}}),
      .o_action_scrub_valid          (action_scrub_valid),
      .o_action_scrub_single         (action_scrub_single),
      .o_action_scrub_double         (action_scrub_double),
      .o_action_row                  (action_row),
      .o_action_ecc                  (action_ecc),
      .o_action_init_done            (action_init_done),
      .i_stateful_read_en            (1'b0),
      .i_stateful_read_addr          ({STATEFUL_W{1'b0}}),
      .i_stateful_use                (1'b0),
      .i_stateful_scrub              (1'b0),
      .i_stateful_maint_write        (1'b0),
      .i_stateful_op                 (3'd0),
      .i_stateful_operand            (32'd0),
      .i_stateful_predicate          (1'b0),
      .i_stateful_maint_data         (32'd0),
      .i_stateful_maint_inject_single(1'b0),
      .i_stateful_maint_inject_double(1'b0),
      .i_stateful_commit             (1'b0),
      .o_stateful_old                (stateful_old),
      .o_stateful_new                (stateful_new),
      .o_stateful_single             (stateful_single),
      .o_stateful_double             (stateful_double),
      .o_stateful_addr               (stateful_addr),
      .o_stateful_init_done          (stateful_init_done),
      .i_delay_wr_addr               (3'd0),
      .i_delay_wr_data               ({DELAY_W{1'b0}}),
      .i_delay_rd_addr               (3'd0),
      .o_delay_rd_data               (delay_data)
  );

  // Scrub answers and their flags, the error flags of the ECC events and of
  // the stateful word, and the three initialization flags
  assign control = {
    overlay_scrub_valid,
    overlay_scrub_single,
    overlay_scrub_double,
    overlay_ecc[20:19],
    action_scrub_valid,
    action_scrub_single,
    action_scrub_double,
    action_ecc[20:19],
    stateful_single,
    stateful_double,
    overlay_init_done,
    action_init_done,
    stateful_init_done
  };

  // Check that nothing answers or flags an error without a read
  task check_idle(output reg failed);
    begin
      failed = control[14:3] !== 12'd0;
      if (failed) $display("FAIL: idle stage tables show activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_INIT_DONE (overlay_init_done & action_init_done & stateful_init_done)
`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
