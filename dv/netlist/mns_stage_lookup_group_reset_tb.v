// Stage lookup group netlist out of reset

`timescale 1ns / 1ps

module mns_stage_lookup_group_reset_tb;

  localparam integer RUN_CYCLES = 500;

  // Widths of the reduced sizes, the only sizes the group is laid out at
  localparam integer HV_W = 176;
  localparam integer ACTION_W = 11;
  localparam integer ROW_W = 464;

  localparam integer SWEEP_CYCLES = 20;

  reg                 clk;
  reg                 rst_n;
  reg                 tables_init_done;

  wire [       230:0] key;
  wire                predicate;
  wire                ternary_hit;
  wire [         1:0] ternary_index;
  wire                ternary_violation;
  wire [         8:0] wr_en;
  wire [ACTION_W-1:0] wr_row;
  wire [   ROW_W-1:0] wr_data;
  wire                inject_single;
  wire                inject_double;
  wire                init_done;

  wire [        14:0] control;

  mns_stage_lookup_group u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_key_hv              ({HV_W{1'b0}}),
      .i_key_module_id       (6'd0),
      .i_key_key_extract     (104'd0),
      .i_key_key_mask        (225'd0),
      .o_key_key             (key),
      .o_key_predicate       (predicate),
      .i_ternary_live        (1'b0),
      .i_ternary_key         (231'd0),
      .i_ternary_base        (2'd0),
      .i_ternary_count       (3'd0),
      .i_ternary_wr_en       (1'b0),
      .i_ternary_wr_row      (2'd0),
      .i_ternary_wr_data     (457'd0),
      .o_ternary_hit         (ternary_hit),
      .o_ternary_index       (ternary_index),
      .o_ternary_violation   (ternary_violation),
      .i_cfg_cfg             (1062'd0),
      .i_cfg_tables_init_done(tables_init_done),
      .o_cfg_wr_en           (wr_en),
      .o_cfg_wr_row          (wr_row),
      .o_cfg_wr_data         (wr_data),
      .o_cfg_wr_inject_single(inject_single),
      .o_cfg_wr_inject_double(inject_double),
      .o_cfg_init_done       (init_done)
  );

  // Report the table sweeps done a few cycles after reset, as the stage's
  // RAMs do, so that the decoder's own flag must come from its reset
  initial begin
    tables_init_done = 1'b0;
    @(posedge rst_n);
    repeat (SWEEP_CYCLES) @(posedge clk);
    tables_init_done = 1'b1;
  end

  // Predicate, ternary flags, table write enables and error injects, and
  // the initialization flag
  assign control = {
    predicate, ternary_hit, ternary_violation, wr_en, inject_single, inject_double, init_done
  };

  // Check that nothing hits or writes a table without a request
  task check_idle(output reg failed);
    begin
      failed = {ternary_hit, ternary_violation, wr_en, inject_single, inject_double} !== 13'd0;
      if (failed) $display("FAIL: idle lookup group shows activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_INIT_DONE init_done
`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
