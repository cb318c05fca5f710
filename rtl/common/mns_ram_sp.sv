// Single-port RAM wrapper

module mns_ram_sp #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 256
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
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
  localparam bit USE_MACRO = MACROS_ENABLED && DEPTH * WIDTH > FLOP_MAX_BITS;

  // Candidate fakeram7 macros, area in units of 0.01 um2
  localparam int N_MACROS = 4;
  localparam int RAM_64X21 = 0;
  localparam int RAM_256X32 = 1;
  localparam int RAM_2048X39 = 2;
  localparam int RAM_256X256 = 3;
  localparam int MACRO_DEPTH[N_MACROS] = '{64, 256, 2048, 256};
  localparam int MACRO_WIDTH[N_MACROS] = '{21, 32, 39, 256};
  localparam int MACRO_AREA[N_MACROS] = '{6171, 35112, 338698, 279300};

  // Pick the macro that tiles the array in the least area
  function automatic int pick_macro();
    int best;
    longint best_area;
    longint area;
    int tiles;
    best = 0;
    best_area = 0;
    for (int macro = 0; macro < N_MACROS; macro++) begin
      tiles = ((DEPTH + MACRO_DEPTH[macro] - 1) / MACRO_DEPTH[macro]) *
          ((WIDTH + MACRO_WIDTH[macro] - 1) / MACRO_WIDTH[macro]);
      area = longint'(tiles) * longint'(MACRO_AREA[macro]);
      if (macro == 0 || area < best_area) begin
        best = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int MACRO = pick_macro();
  localparam int TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = ADDR_W > TILE_ADDR_W ? ADDR_W - TILE_ADDR_W : 1;

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("mns_ram_sp needs DEPTH >= 2 and WIDTH >= 1");
  end

  if (USE_MACRO) begin : g_macro
    // The wrapper relies on a fakeram output holding its last read through
    // write and idle cycles. A macro that drives data during writes would
    // need a hold register here.
    logic [    TILE_ADDR_W-1:0] tile_addr;
    logic [          ROW_W-1:0] row_sel;
    logic [          ROW_W-1:0] rd_row_r;
    logic [           ROWS-1:0] row_en;
    logic [COLS*TILE_WIDTH-1:0] wr_data_padded;
    logic [COLS*TILE_WIDTH-1:0] rd_data_rows   [ROWS];

    // Split row and tile address
    if (ADDR_W > TILE_ADDR_W) begin : g_rows
      assign tile_addr = i_addr[TILE_ADDR_W-1:0];
      assign row_sel   = i_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(i_addr);
      assign row_sel   = '0;
    end

    assign wr_data_padded = (COLS * TILE_WIDTH)'(i_wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_en[row] = i_en && row_sel == ROW_W'(row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          RAM_64X21: begin : g_ram_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en[row]),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rd_data_rows[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM_256X32: begin : g_ram_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en[row]),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rd_data_rows[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM_2048X39: begin : g_ram_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en[row]),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rd_data_rows[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          RAM_256X256: begin : g_ram_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en[row]),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rd_data_rows[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_no_macro
            $error("mns_ram_sp has no macro %0d", MACRO);
          end
        endcase
      end
    end

    // Keep the row of the last read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rd_row_r <= row_sel;
      end
    end

    assign o_rd_data = rd_data_rows[rd_row_r][WIDTH-1:0];
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rd_data_r <= mem_r[i_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

`ifndef SYNTHESIS
  // The first edge is skipped because the driving flops may still hold
  // their random power-up state while reset is applied. The check is built
  // only where the address can reach past the last row.
  if (DEPTH < 2 ** ADDR_W) begin : g_address_check
    a_addr_range :
    assert property (@(posedge i_clk) (##1 i_en) |-> 32'(i_addr) < DEPTH);
  end
`endif

endmodule
