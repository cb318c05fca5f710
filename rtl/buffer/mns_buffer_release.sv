// Release path

module mns_buffer_release
  import mns_pkg::*;
  import mns_buffer_pkg::*;
#(
    parameter int CELL_QUEUE_DEPTH  = 16,
    parameter int CHAIN_QUEUE_DEPTH = 8
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    // Cells read with release
    input  logic     i_cell_valid,
    input  release_t i_cell,
    output logic     o_cell_full,
    // Chains of dropped packets
    input  logic     i_header_chain_valid,
    input  chain_t   i_header_chain,
    input  logic     i_end_chain_valid,
    input  chain_t   i_end_chain,
    // Payload links, for the walker's copy
    input  logic     i_link_valid,
    input  cell_t    i_link_addr,
    input  cell_t    i_link_data,
    // One freed cell per cycle
    output logic     o_free_valid,
    output release_t o_free
);

  localparam int CELL_ENTRY_W = $bits(release_t);
  localparam int CHAIN_ENTRY_W = $bits(chain_t);
  localparam int CELL_COUNT_Q_W = $clog2(CELL_QUEUE_DEPTH + 1);
  localparam int CHAIN_COUNT_Q_W = $clog2(CHAIN_QUEUE_DEPTH + 1);
  localparam int N_CHAIN_SOURCES = 2;
  localparam int SOURCE_HEADER = 0;
  localparam int SOURCE_END = 1;

  // Queued single cells
  logic                                                    cell_pop;
  logic                                                    cell_empty;
  logic         [   CELL_ENTRY_W-1:0]                      cell_entry;
  logic         [ CELL_COUNT_Q_W-1:0]                      cell_count;

  // Queued chains
  logic         [N_CHAIN_SOURCES-1:0]                      chain_push;
  chain_t       [N_CHAIN_SOURCES-1:0]                      chain_in;
  logic         [N_CHAIN_SOURCES-1:0]                      chain_pop;
  logic         [N_CHAIN_SOURCES-1:0]                      chain_full;
  logic         [N_CHAIN_SOURCES-1:0]                      chain_empty;
  chain_t       [N_CHAIN_SOURCES-1:0]                      chain_out;
  // The chain queues are checked through their flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [N_CHAIN_SOURCES-1:0][CHAIN_COUNT_Q_W-1:0] chain_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    prefer_end_r;
  logic                                                    load;
  logic                                                    load_end;
  chain_t                                                  next_chain;

  // Walker
  logic                                                    walk_active_r;
  logic                                                    walk_follow_r;
  cell_t                                                   walk_cell_r;
  chain_cells_t                                            walk_left_r;
  module_id_t                                              walk_module_r;
  cell_t                                                   walk_cell;
  logic                                                    walk_last;
  logic                                                    link_read;
  cell_t                                                   link_rd_data;

  // Freed cell
  logic                                                    free_valid_r;
  release_t                                                free_r;

  // Queue cells read with release
  mns_fifo #(
      .WIDTH(CELL_ENTRY_W),
      .DEPTH(CELL_QUEUE_DEPTH)
  ) u_cell_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_cell_valid),
      .i_push_data(i_cell),
      .o_full     (o_cell_full),
      .i_pop      (cell_pop),
      .o_pop_data (cell_entry),
      .o_empty    (cell_empty),
      .o_count    (cell_count)
  );

  // Queue chains from each source
  assign chain_push[SOURCE_HEADER] = i_header_chain_valid;
  assign chain_in[SOURCE_HEADER]   = i_header_chain;
  assign chain_push[SOURCE_END]    = i_end_chain_valid;
  assign chain_in[SOURCE_END]      = i_end_chain;

  for (genvar source = 0; source < N_CHAIN_SOURCES; source++) begin : g_chain
    logic [CHAIN_ENTRY_W-1:0] entry;

    mns_fifo #(
        .WIDTH(CHAIN_ENTRY_W),
        .DEPTH(CHAIN_QUEUE_DEPTH)
    ) u_chain_queue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (chain_push[source]),
        .i_push_data(chain_in[source]),
        .o_full     (chain_full[source]),
        .i_pop      (chain_pop[source]),
        .o_pop_data (entry),
        .o_empty    (chain_empty[source]),
        .o_count    (chain_count[source])
    );

    assign chain_out[source] = entry;
  end

  // Follow the link read last cycle once past the head
  assign walk_cell = walk_follow_r ? link_rd_data : walk_cell_r;
  assign walk_last = walk_left_r == chain_cells_t'(1);
  assign link_read = walk_active_r && !walk_last;

  mns_ram_1r1w #(
      .DEPTH(N_CELLS),
      .WIDTH(CELL_ID_W)
  ) u_link (
      .i_clk         (i_clk),
      .i_wr_en       (i_link_valid),
      .i_wr_addr     (i_link_addr),
      .i_wr_data     (i_link_data),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (link_read),
      .i_rd_addr     (walk_cell),
      .o_rd_data     (link_rd_data)
  );

  // Start the next chain when the walker is idle or on its last cell
  assign load = (!walk_active_r || walk_last) && chain_empty != '1;
  assign load_end = !chain_empty[SOURCE_END] && (prefer_end_r || chain_empty[SOURCE_HEADER]);
  assign next_chain = load_end ? chain_out[SOURCE_END] : chain_out[SOURCE_HEADER];
  assign chain_pop[SOURCE_END] = load && load_end;
  assign chain_pop[SOURCE_HEADER] = load && !load_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_active_r <= 1'b0;
      walk_follow_r <= 1'b0;
      walk_left_r   <= '0;
      prefer_end_r  <= 1'b0;
    end else if (load) begin
      walk_active_r <= 1'b1;
      walk_follow_r <= 1'b0;
      walk_left_r   <= next_chain.cells;
      prefer_end_r  <= !load_end;
    end else if (walk_active_r) begin
      walk_active_r <= !walk_last;
      walk_follow_r <= 1'b1;
      walk_left_r   <= walk_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      walk_cell_r   <= next_chain.head;
      walk_module_r <= next_chain.module_id;
    end
  end

  // Free one cell per cycle, the walker first because its sources cannot wait
  assign cell_pop = !walk_active_r && !cell_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= walk_active_r || !cell_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_active_r) begin
      free_r.cell_id   <= walk_cell;
      free_r.module_id <= walk_module_r;
    end else if (!cell_empty) begin
      free_r <= cell_entry;
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free = free_r;

`ifndef SYNTHESIS
  a_cell_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cell_valid |-> cell_count < CELL_COUNT_Q_W'(CELL_QUEUE_DEPTH));
  a_chain_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (chain_push & chain_full) == '0);
  a_chain_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_header_chain_valid |-> i_header_chain.cells != '0) and
      (i_end_chain_valid |-> i_end_chain.cells != '0));
  // A link read in the cycle of its write would return the old link
  a_link_written_before_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_read && i_link_valid |-> i_link_addr != walk_cell);
`endif

endmodule
