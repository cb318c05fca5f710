// Counter RAM with read-modify-write

module mns_cfg_counter_bank
  import mns_cfg_pkg::*;
#(
    parameter int ROWS  = 33,
    parameter int LANES = 1,
    parameter int INC_W = 14
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_sweep_valid,
    input  logic [$clog2(ROWS)-1:0]                i_sweep_row,
    input  logic                                   i_event_valid,
    input  logic [$clog2(ROWS)-1:0]                i_event_row,
    input  logic [       LANES-1:0][    INC_W-1:0] i_event_inc,
    input  logic                                   i_read_valid,
    input  logic [$clog2(ROWS)-1:0]                i_read_row,
    output logic [       LANES-1:0][COUNTER_W-1:0] o_read_data
);

  localparam int ROW_W = $clog2(ROWS);
  localparam int DATA_W = LANES * COUNTER_W;

  typedef logic [LANES-1:0][COUNTER_W-1:0] row_data_t;
  typedef logic [LANES-1:0][INC_W-1:0] row_inc_t;

  // Update pipeline, read issued in the event cycle
  logic                  read_valid_r;
  logic      [ROW_W-1:0] read_row_r;
  row_inc_t              read_inc_r;
  row_data_t             update_data;

  logic                  add_valid_r;
  logic      [ROW_W-1:0] add_row_r;
  row_inc_t              add_inc_r;
  row_data_t             add_base_r;
  row_data_t             add_base_nxt;
  row_data_t             sum;

  logic                  last_valid_r;
  logic      [ROW_W-1:0] last_row_r;
  row_data_t             last_data_r;

  // Shared write port
  logic                  write_en;
  logic      [ROW_W-1:0] write_row;
  row_data_t             write_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      add_valid_r  <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_event_valid;
      add_valid_r  <= read_valid_r;
      last_valid_r <= add_valid_r;
    end
  end

  // Forward the two writes the RAM read cannot see yet
  always_comb begin
    if (add_valid_r && add_row_r == read_row_r) begin
      add_base_nxt = sum;
    end else if (last_valid_r && last_row_r == read_row_r) begin
      add_base_nxt = last_data_r;
    end else begin
      add_base_nxt = update_data;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign sum[lane] = add_base_r[lane] + COUNTER_W'(add_inc_r[lane]);
  end

  always_ff @(posedge i_clk) begin
    read_row_r  <= i_event_row;
    read_inc_r  <= i_event_inc;
    add_row_r   <= read_row_r;
    add_inc_r   <= read_inc_r;
    add_base_r  <= add_base_nxt;
    last_row_r  <= add_row_r;
    last_data_r <= sum;
  end

  // Write sums, or zeros during the sweep
  assign write_en   = i_sweep_valid || add_valid_r;
  assign write_row  = i_sweep_valid ? i_sweep_row : add_row_r;
  assign write_data = i_sweep_valid ? '0 : sum;

  mns_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(DATA_W)
  ) u_update_ram (
      .i_clk         (i_clk),
      .i_wr_en       (write_en),
      .i_wr_addr     (write_row),
      .i_wr_data     (write_data),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (i_event_valid),
      .i_rd_addr     (i_event_row),
      .o_rd_data     (update_data)
  );

  // Copy that serves register reads, so events never delay them
  mns_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(DATA_W)
  ) u_read_ram (
      .i_clk         (i_clk),
      .i_wr_en       (write_en),
      .i_wr_addr     (write_row),
      .i_wr_data     (write_data),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (i_read_valid),
      .i_rd_addr     (i_read_row),
      .o_rd_data     (o_read_data)
  );

`ifndef SYNTHESIS
  a_no_event_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sweep_valid |-> !i_event_valid && !read_valid_r && !add_valid_r);
  a_event_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid |-> 32'(i_event_row) < ROWS);
  a_read_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> 32'(i_read_row) < ROWS);
`endif

endmodule
