// Table RAM with SECDED and scrub port

module mns_ecc_ram #(
    parameter int DEPTH       = 64,
    parameter int DATA_W      = 32,
    parameter bit FORCE_MACRO = 1'b0,
    parameter bit SWEEP_TILES = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [       DATA_W-1:0] i_wr_data,
    input  logic                     i_wr_inject_single,
    input  logic                     i_wr_inject_double,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [       DATA_W-1:0] o_rd_data,
    output logic                     o_rd_single,
    output logic                     o_rd_double,
    input  logic                     i_scrub_en,
    input  logic [$clog2(DEPTH)-1:0] i_scrub_addr,
    output logic                     o_scrub_valid,
    output logic                     o_scrub_single,
    output logic                     o_scrub_double,
    output logic [       DATA_W-1:0] o_scrub_data,
    output logic                     o_init_done
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CODE_W = DATA_W + mns_pkg::ecc_bits(DATA_W);
  // A sweep of every tile at once visits the rows of one tile only
  localparam int SWEEP_ROWS = SWEEP_TILES ? mns_pkg::ram_tile_depth(DEPTH, CODE_W) : DEPTH;
  localparam logic [ADDR_W-1:0] LAST_ROW = ADDR_W'(SWEEP_ROWS - 1);

  logic              reset_r;
  logic              init_busy_r;
  logic [ADDR_W-1:0] sweep_row_r;

  logic              scrub_pending_r;
  logic [ADDR_W-1:0] scrub_addr_r;
  logic              scrub_read;
  logic              scrub_read_r;
  logic              scrub_written;
  logic              scrub_written_r;
  logic              writeback_pending_r;
  logic [ADDR_W-1:0] writeback_addr_r;
  logic [DATA_W-1:0] writeback_data_r;
  logic              writeback_go;
  logic              writeback_cancel;

  logic              write_request;
  logic              ram_wr_en;
  logic              all_tiles;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic [DATA_W-1:0] ram_wr_data;
  logic [       1:0] flip;
  logic [CODE_W-1:0] wr_code;
  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;
  logic [CODE_W-1:0] rd_code;
  logic [DATA_W-1:0] rd_data;
  logic              rd_single;
  logic              rd_double;
  logic              rd_valid_r;

  // Register reset for the RAM pins, so the reset input reaches no macro
  // pin without a flop. The sweep waits for the registered copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_r <= 1'b1;
    end else begin
      reset_r <= 1'b0;
    end
  end

  // Sweep every row with zero data after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      sweep_row_r <= '0;
    end else if (init_busy_r && !reset_r) begin
      sweep_row_r <= sweep_row_r + ADDR_W'(1);
      if (sweep_row_r == LAST_ROW) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  // Hold a scrub request until the read port is free
  assign scrub_read = !reset_r && scrub_pending_r && !i_rd_en && !init_busy_r &&
      !writeback_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_pending_r <= 1'b0;
      scrub_read_r    <= 1'b0;
    end else begin
      scrub_pending_r <= i_scrub_en || (scrub_pending_r && !scrub_read);
      scrub_read_r    <= scrub_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_scrub_en) begin
      scrub_addr_r <= i_scrub_addr;
    end
  end

  // A write of the row in the cycle of the scrub read is newer than the row read
  assign scrub_written = i_wr_en && i_wr_addr == scrub_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_written_r <= 1'b0;
    end else begin
      scrub_written_r <= scrub_read && scrub_written;
    end
  end

  // Write a corrected row back in a cycle without a configuration write,
  // unless a write of the same row gets there first
  assign writeback_cancel = writeback_pending_r && i_wr_en && i_wr_addr == writeback_addr_r;
  assign writeback_go = writeback_pending_r && !i_wr_en && !init_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writeback_pending_r <= 1'b0;
    end else if (scrub_read_r) begin
      writeback_pending_r <= rd_single && !scrub_written_r && !scrub_written;
    end else if (writeback_go || writeback_cancel) begin
      writeback_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scrub_read_r) begin
      writeback_addr_r <= scrub_addr_r;
      writeback_data_r <= rd_data;
    end
  end

  // Write port: sweep, then configuration, then write-back
  always_comb begin
    if (init_busy_r) begin
      write_request = 1'b1;
      ram_wr_addr   = sweep_row_r;
      ram_wr_data   = '0;
      flip          = '0;
    end else if (i_wr_en) begin
      write_request = 1'b1;
      ram_wr_addr   = i_wr_addr;
      ram_wr_data   = i_wr_data;
      flip          = {i_wr_inject_double, i_wr_inject_single || i_wr_inject_double};
    end else begin
      write_request = writeback_go;
      ram_wr_addr   = writeback_addr_r;
      ram_wr_data   = writeback_data_r;
      flip          = '0;
    end
  end

  // Gate the write with the registered reset, because the sweep and scrub
  // flops hold power-up values until the first edge with reset applied. A
  // write before that edge is harmless, since the sweep rewrites every row.
  // Only the enable reads reset, because Verilator evaluates logic that
  // reads a top-level input again on every input change.
  assign ram_wr_en = !reset_r && write_request;

  mns_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(ram_wr_data),
      .o_code(wr_code)
  );

  assign all_tiles   = SWEEP_TILES && !reset_r && init_busy_r;

  // Read port: packets first, scrub reads in idle cycles
  assign ram_rd_en   = i_rd_en || scrub_read;
  assign ram_rd_addr = i_rd_en ? i_rd_addr : scrub_addr_r;

  mns_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (CODE_W),
      .FORCE_MACRO(FORCE_MACRO)
  ) u_ram (
      .i_clk         (i_clk),
      .i_wr_en       (ram_wr_en),
      .i_wr_addr     (ram_wr_addr),
      .i_wr_data     (wr_code ^ CODE_W'(flip)),
      .i_wr_all_tiles(all_tiles),
      .i_rd_en       (ram_rd_en),
      .i_rd_addr     (ram_rd_addr),
      .o_rd_data     (rd_code)
  );

  // Decode the row read last cycle
  mns_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (rd_code),
      .o_data  (rd_data),
      .o_single(rd_single),
      .o_double(rd_double)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_en;
    end
  end

  assign o_rd_data      = rd_data;
  assign o_rd_single    = rd_valid_r && rd_single;
  assign o_rd_double    = rd_valid_r && rd_double;
  assign o_scrub_valid  = scrub_read_r;
  assign o_scrub_single = scrub_read_r && rd_single;
  assign o_scrub_double = scrub_read_r && rd_double;
  assign o_scrub_data   = rd_data;
  assign o_init_done    = !init_busy_r;

`ifndef SYNTHESIS
  a_one_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rd_single && o_rd_double));
  a_one_scrub_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_scrub_en |-> !scrub_pending_r && !scrub_read_r);
  a_scrub_or_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_valid_r && scrub_read_r));
  a_writeback_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writeback_go |-> !init_busy_r);
`endif

endmodule
