// Buffer write group netlist out of reset

`timescale 1ns / 1ps

module mns_buffer_write_group_reset_tb;

  localparam integer RUN_CYCLES = 1000;

  // Widths of the reduced sizes, the only sizes the group is laid out at
  localparam integer CELL_ID_W = 10;
  localparam integer RETURN_W = 21;
  localparam integer CHAIN_W = 22;
  localparam integer ENQ_BITS = 100;
  localparam integer SIDE_BITS = 146;
  localparam integer ROW_W = 8;
  localparam integer COUNT_W = 9;
  localparam integer BANK_ROWS = 256;

  reg                  clk;
  reg                  rst_n;

  wire [CELL_ID_W-1:0] payload_end_head;
  wire [          5:0] payload_end_cells;
  wire                 payload_want;
  wire [       2047:0] payload_data;
  wire                 payload_link_valid;
  wire [CELL_ID_W-1:0] payload_link_addr;
  wire [CELL_ID_W-1:0] payload_link_data;
  wire [ RETURN_W-1:0] payload_return;
  wire                 payload_chain_valid;
  wire [  CHAIN_W-1:0] payload_chain;
  wire [          1:0] header_want;
  wire [       4095:0] header_data;
  wire                 enq_valid;
  wire [ ENQ_BITS-1:0] enq;
  wire [ RETURN_W-1:0] header_return;
  wire                 header_chain_valid;
  wire [  CHAIN_W-1:0] header_chain;
  wire [          5:0] bank;
  wire [          3:0] bank_written;
  wire [    ROW_W-1:0] free_head;
  wire [  COUNT_W-1:0] free_count;
  wire                 free_ready;

  wire [         28:0] control;

  mns_buffer_write_group u_dut (
      .i_clk                      (clk),
      .i_rst_n                    (rst_n),
      .i_payload_payload_valid    (1'b0),
      .i_payload_payload_port     (2'd0),
      .i_payload_payload_data     (1024'd0),
      .i_payload_payload_bytes    (8'd0),
      .i_payload_payload_last     (1'b0),
      .i_payload_end_valid        (1'b0),
      .i_payload_end_port         (2'd0),
      .i_payload_end_module       (6'd0),
      .i_payload_end_keep         (1'b0),
      .o_payload_end_payload_head (payload_end_head),
      .o_payload_end_payload_cells(payload_end_cells),
      .o_payload_cell_want        (payload_want),
      .o_payload_cell_data        (payload_data),
      .i_payload_cell             ({CELL_ID_W{1'b0}}),
      .o_payload_link_valid       (payload_link_valid),
      .o_payload_link_addr        (payload_link_addr),
      .o_payload_link_data        (payload_link_data),
      .o_payload_return           (payload_return),
      .o_payload_chain_valid      (payload_chain_valid),
      .o_payload_chain            (payload_chain),
      .i_header_header_valid      (1'b0),
      .i_header_header_release    (1'b0),
      .i_header_header_data       (2560'd0),
      .i_header_header_len        (9'd0),
      .i_header_header_bridged    (32'd0),
      .i_header_header_side       ({SIDE_BITS{1'b0}}),
      .i_header_header_port       (2'd0),
      .o_header_cell_want         (header_want),
      .o_header_cell_data         (header_data),
      .i_header_cell              ({2 * CELL_ID_W{1'b0}}),
      .o_header_enq_valid         (enq_valid),
      .o_header_enq               (enq),
      .o_header_return            (header_return),
      .o_header_chain_valid       (header_chain_valid),
      .o_header_chain             (header_chain),
      .i_arbiter_count            ({4 * COUNT_W{1'b0}}),
      .i_arbiter_want             (3'd0),
      .i_arbiter_last_read_valid  (2'd0),
      .i_arbiter_last_read_bank   (4'd0),
      .o_arbiter_bank             (bank),
      .o_arbiter_bank_written     (bank_written),
      .i_free_list_sweep_valid    (1'b0),
      .i_free_list_sweep_row      ({ROW_W{1'b0}}),
      .i_free_list_sweep_done     (1'b1),
      .i_free_list_take           (1'b0),
      .o_free_list_head           (free_head),
      .i_free_list_put            (1'b0),
      .i_free_list_put_row        ({ROW_W{1'b0}}),
      .o_free_list_count          (free_count),
      .o_free_list_ready          (free_ready)
  );

  // Cell requests, link, return and chain valids of both writers, the
  // enqueue valid, the bank choice and the free list's count and ready flag
  assign control = {
    payload_want,
    payload_link_valid,
    payload_return[RETURN_W-1],
    payload_chain_valid,
    header_want,
    enq_valid,
    header_return[RETURN_W-1],
    header_chain_valid,
    bank_written,
    bank,
    free_count,
    free_ready
  };

  // Check that nothing is written, queued or freed, and every row of the
  // bank free
  task check_idle(output reg failed);
    begin
      failed = control[28:16] !== 13'd0 || free_count !== BANK_ROWS;
      if (failed) $display("FAIL: idle buffer writers show activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
