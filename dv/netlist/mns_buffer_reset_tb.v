// Packet buffer netlist out of reset

`timescale 1ns / 1ps

module mns_buffer_reset_tb;

  localparam integer RUN_CYCLES = 3000;

`include "unit_sizes.vh"

  reg                 clk;
  reg                 rst_n;

  wire   [       1:0] admit_result;
  wire   [CELL_W-1:0] end_payload_head;
  wire   [       5:0] end_payload_cells;
  wire                enq_valid;
  wire   [ ENQ_W-1:0] enq;
  wire                read_ready;
  wire                read_data_valid;
  wire   [    2047:0] read_data;
  wire   [CELL_W-1:0] read_next;
  wire   [      13:0] free_cells;
  wire   [      13:0] reserved_cells;
  wire   [      13:0] held_cells;
  wire                init_done;

  wire   [      47:0] control;

  mns_buffer u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (1061'd0),
      .i_admit_valid      (1'b0),
      .i_admit_module     (6'd0),
      .i_admit_cells      (14'd0),
      .i_admit_port       (2'd0),
      .o_admit_result     (admit_result),
      .i_payload_valid    (1'b0),
      .i_payload_port     (2'd0),
      .i_payload_data     (1024'd0),
      .i_payload_bytes    (8'd0),
      .i_payload_last     (1'b0),
      .i_end_valid        (1'b0),
      .i_end_port         (2'd0),
      .i_end_module       (6'd0),
      .i_end_keep         (1'b0),
      .o_end_payload_head (end_payload_head),
      .o_end_payload_cells(end_payload_cells),
      .i_header_valid     (1'b0),
      .i_header_release   (1'b0),
      .i_header_data      (2560'd0),
      .i_header_len       (9'd0),
      .i_header_side      ({SIDE_W{1'b0}}),
      .i_header_port      (2'd0),
      .o_enq_valid        (enq_valid),
      .o_enq              (enq),
      .i_read_valid       (1'b0),
      .i_read_cell        ({CELL_W{1'b0}}),
      .i_read_release     (1'b0),
      .i_read_module      (6'd0),
      .o_read_ready       (read_ready),
      .o_read_data_valid  (read_data_valid),
      .o_read_data        (read_data),
      .o_read_next        (read_next),
      .o_free_cells       (free_cells),
      .o_reserved_cells   (reserved_cells),
      .o_held_cells       (held_cells),
      .o_init_done        (init_done)
  );

  // Valid and ready outputs, the admission result, the initialization flag
  // and the three cell counts
  assign control = {
    admit_result,
    enq_valid,
    read_ready,
    read_data_valid,
    init_done,
    free_cells,
    reserved_cells,
    held_cells
  };

  // Check every cell free once the sweep is done, and nothing queued
  task check_idle(output reg failed);
    begin
      failed = 1'b1;
      if (free_cells !== N_CELLS || reserved_cells !== 0 || held_cells !== 0)
        $display("FAIL: %0d free, %0d reserved and %0d held cells, expected %0d free", free_cells,
                 reserved_cells, held_cells, N_CELLS);
      else if (enq_valid !== 1'b0 || read_data_valid !== 1'b0)
        $display("FAIL: idle buffer shows enqueue %b, read data %b", enq_valid, read_data_valid);
      else failed = 1'b0;
    end
  endtask

`define MNS_RESET_INIT_DONE init_done
`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
