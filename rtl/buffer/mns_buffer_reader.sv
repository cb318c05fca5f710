// Cell reader ports

module mns_buffer_reader
  import mns_pkg::*;
  import mns_buffer_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_init_done,
    // Read requests, launch and join
    input  logic       [N_READ_PORTS-1:0] i_read_valid,
    input  cell_t      [N_READ_PORTS-1:0] i_read_cell,
    input  logic       [N_READ_PORTS-1:0] i_read_release,
    input  module_id_t [N_READ_PORTS-1:0] i_read_module,
    output logic       [N_READ_PORTS-1:0] o_read_ready,
    // Banks written this cycle, release queue full
    input  logic       [     N_BANKS-1:0] i_bank_written,
    input  logic                          i_release_full,
    // Cell store read, data in the second cycle after
    output logic                          o_store_read,
    output cell_t                         o_store_cell,
    input  logic       [      CELL_W-1:0] i_store_data,
    // Payload links, for the reader's copy
    input  logic                          i_link_valid,
    input  cell_t                         i_link_addr,
    input  cell_t                         i_link_data,
    // Cell to free after the read
    output logic                          o_release_valid,
    output release_t                      o_release,
    // Returned data
    output logic       [N_READ_PORTS-1:0] o_read_data_valid,
    output logic       [      CELL_W-1:0] o_read_data,
    output cell_t                         o_read_next
);

  logic  [N_READ_PORTS-1:0] able;
  logic  [ READ_PORT_W-1:0] pick;
  logic                     taken;
  logic  [ READ_PORT_W-1:0] prefer_r;
  logic                     taken_r;
  logic  [ READ_PORT_W-1:0] port_r;
  cell_t                    read_cell_r;
  logic  [N_READ_PORTS-1:0] data_valid_r;

  // A port may go unless a writer holds its bank or the release queue is full
  always_comb begin
    for (int port = 0; port < N_READ_PORTS; port++) begin
      able[port] = i_read_valid[port] && i_init_done &&
          !i_bank_written[i_read_cell[port].bank] && !(i_read_release[port] && i_release_full);
    end
  end

  // Take one read, the preferred port first when both can go
  always_comb begin
    pick  = able[prefer_r] ? prefer_r : ~prefer_r;
    taken = |able;
    for (int port = 0; port < N_READ_PORTS; port++) begin
      o_read_ready[port] = able[port] && pick == READ_PORT_W'(port);
    end
  end

  // Prefer the other port after every read taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_r <= READ_PORT_W'(READ_PORT_LAUNCH);
    end else if (taken) begin
      prefer_r <= ~pick;
    end
  end

  assign o_store_read = taken;
  assign o_store_cell = i_read_cell[pick];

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
  assign o_release_valid     = taken && i_read_release[pick];
  assign o_release.cell_id   = i_read_cell[pick];
  assign o_release.module_id = i_read_module[pick];

  // Read the link in the next cycle, as the cell store does, and pass both
  // RAM outputs on in the cycle after
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r      <= 1'b0;
      data_valid_r <= '0;
    end else begin
      taken_r <= taken;
      for (int port = 0; port < N_READ_PORTS; port++) begin
        data_valid_r[port] <= taken_r && port_r == READ_PORT_W'(port);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    port_r      <= pick;
    read_cell_r <= o_store_cell;
  end

  assign o_read_data_valid = data_valid_r;
  assign o_read_data = i_store_data;

`ifndef SYNTHESIS
  logic [N_READ_PORTS-1:0] ready_valid;
  logic [N_READ_PORTS-1:0] ready_bank_free;

  always_comb begin
    for (int port = 0; port < N_READ_PORTS; port++) begin
      ready_valid[port] = !o_read_ready[port] || i_read_valid[port];
      ready_bank_free[port] = !o_read_ready[port] || !i_bank_written[i_read_cell[port].bank];
    end
  end

  a_ready_only_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_valid == '1);
  a_ready_bank_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_bank_free == '1);
  a_one_read_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_read_ready));
  // Both ports able: the preferred one goes, and the other one is preferred next
  a_preferred_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) able == '1 |-> o_read_ready[prefer_r]);
  a_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken |=> prefer_r != $past(pick));
  a_launch_data_after_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_ready[READ_PORT_LAUNCH] |-> ##BUFFER_READ_LATENCY
      o_read_data_valid == N_READ_PORTS'(1 << READ_PORT_LAUNCH));
  a_join_data_after_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_ready[READ_PORT_JOIN] |-> ##BUFFER_READ_LATENCY
      o_read_data_valid == N_READ_PORTS'(1 << READ_PORT_JOIN));
  a_read_module_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid |-> 32'(o_release.module_id) < N_MODULES);
  a_no_link_race :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken_r && i_link_valid |-> i_link_addr != read_cell_r);
`endif

endmodule
