// Cell reader port

module mns_buffer_reader
  import mns_pkg::*;
  import mns_buffer_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_init_done,
    // Read request from egress
    input  logic                    i_read_valid,
    input  cell_t                   i_read_cell,
    input  logic                    i_read_release,
    input  module_id_t              i_read_module,
    output logic                    o_read_ready,
    // Bank not written this cycle, release queue full
    input  logic                    i_bank_clear,
    input  logic                    i_release_full,
    // Cell store read, data in the second cycle after
    output logic                    o_store_read,
    input  logic       [CELL_W-1:0] i_store_data,
    // Payload links, for the reader's copy
    input  logic                    i_link_valid,
    input  cell_t                   i_link_addr,
    input  cell_t                   i_link_data,
    // Cell to free after the read
    output logic                    o_release_valid,
    output release_t                o_release,
    // Returned data
    output logic                    o_read_data_valid,
    output logic       [CELL_W-1:0] o_read_data,
    output cell_t                   o_read_next
);

  logic  taken;
  logic  taken_r;
  cell_t read_cell_r;
  logic  data_valid_r;

  // Take the read unless a writer holds the bank or the release queue is full
  assign taken = i_read_valid && i_init_done && i_bank_clear && !(i_read_release && i_release_full);
  assign o_read_ready = taken;
  assign o_store_read = taken;

  mns_ram_1r1w #(
      .DEPTH(N_CELLS),
      .WIDTH(CELL_ID_W)
  ) u_link (
      .i_clk         (i_clk),
      .i_wr_en       (i_link_valid),
      .i_wr_addr     (i_link_addr),
      .i_wr_data     (i_link_data),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (taken_r),
      .i_rd_addr     (read_cell_r),
      .o_rd_data     (o_read_next)
  );

  // Queue the cell for release
  assign o_release_valid     = taken && i_read_release;
  assign o_release.cell_id   = i_read_cell;
  assign o_release.module_id = i_read_module;

  // Read the link in the next cycle, as the cell store does, and pass both
  // RAM outputs on in the cycle after
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r      <= 1'b0;
      data_valid_r <= 1'b0;
    end else begin
      taken_r      <= taken;
      data_valid_r <= taken_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_cell_r <= i_read_cell;
  end

  assign o_read_data_valid = data_valid_r;
  assign o_read_data = i_store_data;

`ifndef SYNTHESIS
  a_ready_only_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_ready |-> i_read_valid);
  a_data_after_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken |-> ##BUFFER_READ_LATENCY o_read_data_valid);
  a_read_module_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid |-> 32'(i_read_module) < N_MODULES);
  a_no_link_race :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken_r && i_link_valid |-> i_link_addr != read_cell_r);
`endif

endmodule
