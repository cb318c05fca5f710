// Buffer read group netlist out of reset

`timescale 1ns / 1ps

module mns_buffer_read_group_reset_tb;

  localparam integer RUN_CYCLES = 1000;

  // Widths of the reduced sizes, the only sizes the group is laid out at
  localparam integer MODULES = 3;
  localparam integer N_CELLS = 1024;
  localparam integer CELL_ID_W = 10;
  localparam integer RELEASE_W = 16;
  localparam integer RETURN_W = 21;
  localparam integer CHAIN_W = 22;
  localparam integer COUNT_W = 9;
  localparam integer CELLS_W = 14;
  localparam integer CFG_W = 1062;

  reg                        clk;
  reg                        rst_n;

  wire [                1:0] read_ready;
  wire                       store_read;
  wire [      CELL_ID_W-1:0] store_cell;
  wire                       release_valid;
  wire [      RELEASE_W-1:0] release_cell;
  wire [                1:0] read_data_valid;
  wire [             2047:0] read_data;
  wire [      CELL_ID_W-1:0] read_next;
  wire                       cell_full;
  wire                       free_valid;
  wire [      RELEASE_W-1:0] free_cell;
  wire [                1:0] admit_result;
  wire [        CELLS_W-1:0] free_cells;
  wire [        CELLS_W-1:0] reserved_cells;
  wire [        CELLS_W-1:0] held_cells;
  wire [MODULES*CELLS_W-1:0] module_usage;

  wire [               51:0] control;

  mns_buffer_read_group u_dut (
      .i_clk                       (clk),
      .i_rst_n                     (rst_n),
      .i_reader_init_done          (1'b1),
      .i_reader_read_valid         (2'd0),
      .i_reader_read_cell          ({2 * CELL_ID_W{1'b0}}),
      .i_reader_read_release       (2'd0),
      .i_reader_read_module        (12'd0),
      .o_reader_read_ready         (read_ready),
      .i_reader_bank_written       (4'd0),
      .i_reader_release_full       (1'b0),
      .o_reader_store_read         (store_read),
      .o_reader_store_cell         (store_cell),
      .i_reader_store_data         (2048'd0),
      .i_reader_link_valid         (1'b0),
      .i_reader_link_addr          ({CELL_ID_W{1'b0}}),
      .i_reader_link_data          ({CELL_ID_W{1'b0}}),
      .o_reader_release_valid      (release_valid),
      .o_reader_release            (release_cell),
      .o_reader_read_data_valid    (read_data_valid),
      .o_reader_read_data          (read_data),
      .o_reader_read_next          (read_next),
      .i_release_cell_valid        (1'b0),
      .i_release_cell              ({RELEASE_W{1'b0}}),
      .o_release_cell_full         (cell_full),
      .i_release_header_chain_valid(1'b0),
      .i_release_header_chain      ({CHAIN_W{1'b0}}),
      .i_release_end_chain_valid   (1'b0),
      .i_release_end_chain         ({CHAIN_W{1'b0}}),
      .i_release_link_valid        (1'b0),
      .i_release_link_addr         ({CELL_ID_W{1'b0}}),
      .i_release_link_data         ({CELL_ID_W{1'b0}}),
      .o_release_free_valid        (free_valid),
      .o_release_free              (free_cell),
      .i_admission_cfg             ({CFG_W{1'b0}}),
      .i_admission_admit_valid     (1'b0),
      .i_admission_admit_module    (6'd0),
      .i_admission_admit_cells     ({CELLS_W{1'b0}}),
      .i_admission_admit_port      (2'd0),
      .o_admission_admit_result    (admit_result),
      .i_admission_bank_count      ({4 * COUNT_W{1'b0}}),
      .i_admission_take_count      (2'd0),
      .i_admission_end_return      ({RETURN_W{1'b0}}),
      .i_admission_header_return   ({RETURN_W{1'b0}}),
      .i_admission_free_valid      (1'b0),
      .i_admission_free_module     (6'd0),
      .o_admission_free_cells      (free_cells),
      .o_admission_reserved_cells  (reserved_cells),
      .o_admission_held_cells      (held_cells),
      .o_admission_module_usage    (module_usage)
  );

  // Read ready and data valids, the store read, the release and free
  // valids, the release queue's full flag, the admission result and the
  // three cell counts
  assign control = {
    read_ready,
    read_data_valid,
    store_read,
    release_valid,
    free_valid,
    cell_full,
    admit_result,
    free_cells,
    reserved_cells,
    held_cells
  };

  // Check that nothing is read or freed, and every cell free
  task check_idle(output reg failed);
    begin
      failed = {read_data_valid, store_read, release_valid, free_valid, cell_full} !== 6'd0 ||
          free_cells !== N_CELLS || reserved_cells !== 0 || held_cells !== 0 || ^module_usage === 1'bx;
      if (failed) $display("FAIL: idle buffer readers show activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
