// Two-port RAM wrapper

module mns_ram_1r1w #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64,
    parameter bit FORCE_MACRO = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_wr_all_tiles,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;

`ifdef SYNTHESIS
  localparam bit MACROS_ENABLED = 1'b1;
`elsif MNS_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  // Arrays under the flop limit can still ask for a macro, such as many
  // small overlays that would otherwise add up to a large flop area. The
  // proofs define MNS_FLOP_TABLES to keep such arrays in flops, because
  // their checkers read the rows.
`ifdef MNS_FLOP_TABLES
  localparam bit FORCE_ALLOWED = 1'b0;
`else
  localparam bit FORCE_ALLOWED = 1'b1;
`endif
  localparam bit USE_MACRO = MACROS_ENABLED &&
      ((FORCE_ALLOWED && FORCE_MACRO) || DEPTH * WIDTH > FLOP_MAX_BITS);

  // Macro indices of the package's table
  localparam int RF_32X46 = 0;
  localparam int RF_64X64 = 1;
  localparam int RF_128X64 = 2;

  localparam int MACRO = mns_pkg::ram_macro(DEPTH, WIDTH);
  localparam int TILE_DEPTH = mns_pkg::RAM_MACRO_DEPTH[MACRO];
  localparam int TILE_WIDTH = mns_pkg::RAM_MACRO_WIDTH[MACRO];
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = ADDR_W > TILE_ADDR_W ? ADDR_W - TILE_ADDR_W : 1;

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("mns_ram_1r1w needs DEPTH >= 2 and WIDTH >= 1");
  end

  if (USE_MACRO) begin : g_macro
    // Each tile is a true two-port fakeregfile, so a read and a write of any
    // two rows proceed in the same cycle and a same-row pair reads old data.
    logic [    TILE_ADDR_W-1:0] tile_wr_addr;
    logic [    TILE_ADDR_W-1:0] tile_rd_addr;
    logic [          ROW_W-1:0] wr_row;
    logic [          ROW_W-1:0] rd_row;
    logic [          ROW_W-1:0] rd_row_r;
    logic [           ROWS-1:0] row_wr_en;
    logic [           ROWS-1:0] row_rd_en;
    logic [COLS*TILE_WIDTH-1:0] wr_data_padded;
    logic [COLS*TILE_WIDTH-1:0] rd_data_rows   [ROWS];

    // Split row and tile address
    if (ADDR_W > TILE_ADDR_W) begin : g_rows
      assign tile_wr_addr = i_wr_addr[TILE_ADDR_W-1:0];
      assign tile_rd_addr = i_rd_addr[TILE_ADDR_W-1:0];
      assign wr_row = i_wr_addr[ADDR_W-1:TILE_ADDR_W];
      assign rd_row = i_rd_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_wr_addr = TILE_ADDR_W'(i_wr_addr);
      assign tile_rd_addr = TILE_ADDR_W'(i_rd_addr);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign wr_data_padded = (COLS * TILE_WIDTH)'(i_wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_wr_en[row] = i_wr_en && (i_wr_all_tiles || wr_row == ROW_W'(row));
      assign row_rd_en[row] = i_rd_en && rd_row == ROW_W'(row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          RF_32X46: begin : g_rf_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (row_rd_en[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(rd_data_rows[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (row_wr_en[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          RF_64X64: begin : g_rf_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (row_rd_en[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(rd_data_rows[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (row_wr_en[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          RF_128X64: begin : g_rf_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (row_rd_en[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(rd_data_rows[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (row_wr_en[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_no_macro
            $error("mns_ram_1r1w has no macro %0d", MACRO);
          end
        endcase
      end
    end

    // Keep the row of the last read, the macros hold their outputs
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    assign o_rd_data = rd_data_rows[rd_row_r][WIDTH-1:0];
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write one row, or the same row of every tile as the macros would
    always_ff @(posedge i_clk) begin
      if (i_wr_en && i_wr_all_tiles) begin
        // Keep the loop rolled in Verilator. Unrolled, it gives each tile a
        // delayed write of its own that the model clears and tests in every
        // cycle, where a rolled loop queues only the writes made.
        /*verilator unroll_disable*/
        for (int row = 0; row < ROWS; row++) begin
          if (row * TILE_DEPTH + int'(i_wr_addr) < DEPTH) begin
            mem_r[row*TILE_DEPTH+int'(i_wr_addr)] <= i_wr_data;
          end
        end
      end else if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

`ifndef SYNTHESIS
  // The first two edges are skipped because the driving flops may still
  // hold their random power-up state while reset is applied, and the table
  // RAMs gate their sweep and scrub accesses with a registered reset. An
  // address check is built only where the address can reach past its
  // limit, because every assertion costs the simulator a call in each cycle.
  //
  // The skip is counted here in place of a ##2 in each check, which gives
  // the same cycles. Verilator keeps a ring of attempts for every ##2 and
  // reads the assertion controls four more times per cycle for it. The
  // count must start from zero as the first attempt does, and Verilator
  // refuses an initial block beside always_ff, so it uses a plain always.
  if (DEPTH < 2 ** ADDR_W || TILE_DEPTH < 2 ** ADDR_W) begin : g_checks
    logic [1:0] checked_edges_r;

    initial checked_edges_r = 2'd0;

    always @(posedge i_clk) begin
      if (checked_edges_r != 2'd2) begin
        checked_edges_r <= checked_edges_r + 2'd1;
      end
    end

    if (DEPTH < 2 ** ADDR_W) begin : g_address_checks
      a_wr_addr_range :
      assert property (@(posedge i_clk) checked_edges_r == 2'd2 && i_wr_en |-> 32'(i_wr_addr) < DEPTH);
      a_rd_addr_range :
      assert property (@(posedge i_clk) checked_edges_r == 2'd2 && i_rd_en |-> 32'(i_rd_addr) < DEPTH);
    end

    if (TILE_DEPTH < 2 ** ADDR_W) begin : g_tile_check
      a_all_tiles_row :
      assert property (@(posedge i_clk)
          checked_edges_r == 2'd2 && i_wr_en && i_wr_all_tiles |-> 32'(i_wr_addr) < TILE_DEPTH);
    end
  end
`endif

endmodule
