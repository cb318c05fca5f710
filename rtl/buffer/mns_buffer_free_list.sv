// Bank free list

module mns_buffer_free_list
  import mns_pkg::*;
  import mns_buffer_pkg::*;
#(
    parameter int PREFETCH = 3
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Init sweep
    input  logic                    i_sweep_valid,
    input  logic        [ROW_W-1:0] i_sweep_row,
    input  logic                    i_sweep_done,
    // Take a row
    input  logic                    i_take,
    output logic        [ROW_W-1:0] o_head,
    // Return a row
    input  logic                    i_put,
    input  logic        [ROW_W-1:0] i_put_row,
    // Rows on the list
    output bank_count_t             o_count,
    output logic                    o_ready
);

  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH + 1);
  localparam bank_count_t ALL_ROWS = bank_count_t'(BANK_ROWS);
  localparam logic [PREFETCH_COUNT_W-1:0] PREFETCH_FULL = PREFETCH_COUNT_W'(PREFETCH);

  // Rows held in the RAM ring
  logic        [           ROW_W-1:0] ram_head_r;
  logic        [           ROW_W-1:0] ram_tail_r;
  bank_count_t                        ram_count_r;
  logic                               ram_write;
  logic        [           ROW_W-1:0] ram_wr_addr;
  logic        [           ROW_W-1:0] ram_wr_data;
  logic                               ram_read;
  logic        [           ROW_W-1:0] ram_rd_data;

  // Rows prefetched into flops
  logic        [           ROW_W-1:0] prefetch_r         [PREFETCH];
  logic        [           ROW_W-1:0] prefetch_nxt       [PREFETCH];
  logic        [PREFETCH_COUNT_W-1:0] prefetch_count_r;
  logic        [PREFETCH_COUNT_W-1:0] prefetch_count_nxt;
  logic        [PREFETCH_COUNT_W-1:0] kept;
  logic        [PREFETCH_COUNT_W-1:0] occupied;
  logic                               inflight_r;
  logic                               bypass;

  bank_count_t                        count_r;
  logic                               ready_r;
  logic        [      BANK_COUNT_W:0] staged_rows;

  // Slots after this cycle's take and arrival
  assign kept = prefetch_count_r - PREFETCH_COUNT_W'(i_take);
  assign occupied = kept + PREFETCH_COUNT_W'(inflight_r);

  // Refill the prefetch from the ring, or straight from a return
  assign ram_read = i_sweep_done && ram_count_r != '0 && occupied < PREFETCH_FULL;
  assign bypass = i_put && ram_count_r == '0 && occupied < PREFETCH_FULL;
  assign ram_write = i_put && !bypass;

  // Sweep fills the ring with every row
  assign ram_wr_addr = i_sweep_valid ? i_sweep_row : ram_tail_r;
  assign ram_wr_data = i_sweep_valid ? i_sweep_row : i_put_row;

  // Force the macro, because the reduced layout sizes bring the ring under
  // the flop limit and it must stay on the same macros as at full size
  mns_ram_1r1w #(
      .DEPTH      (BANK_ROWS),
      .WIDTH      (ROW_W),
      .FORCE_MACRO(1'b1)
  ) u_ring (
      .i_clk         (i_clk),
      .i_wr_en       (i_sweep_valid || ram_write),
      .i_wr_addr     (ram_wr_addr),
      .i_wr_data     (ram_wr_data),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (ram_read),
      .i_rd_addr     (ram_head_r),
      .o_rd_data     (ram_rd_data)
  );

  // Shift out the taken row, then append the arrival and the bypass
  always_comb begin
    for (int slot = 0; slot < PREFETCH; slot++) begin
      if (i_take && slot < PREFETCH - 1) begin
        prefetch_nxt[slot] = prefetch_r[slot+1];
      end else begin
        prefetch_nxt[slot] = prefetch_r[slot];
      end
      if (inflight_r && PREFETCH_COUNT_W'(slot) == kept) begin
        prefetch_nxt[slot] = ram_rd_data;
      end
      if (bypass && PREFETCH_COUNT_W'(slot) == occupied) begin
        prefetch_nxt[slot] = i_put_row;
      end
    end
    prefetch_count_nxt = occupied + PREFETCH_COUNT_W'(bypass);
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < PREFETCH; slot++) begin
      prefetch_r[slot] <= prefetch_nxt[slot];
    end
  end

  // Ready once two rows are staged after the sweep
  assign staged_rows = (BANK_COUNT_W + 1)'(prefetch_count_r) + (BANK_COUNT_W + 1)'(inflight_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else if (i_sweep_done && staged_rows >= (BANK_COUNT_W + 1)'(2)) begin
      ready_r <= 1'b1;
    end
  end

  // Ring pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_head_r       <= '0;
      ram_tail_r       <= '0;
      ram_count_r      <= ALL_ROWS;
      inflight_r       <= 1'b0;
      prefetch_count_r <= '0;
      count_r          <= ALL_ROWS;
    end else begin
      ram_head_r       <= ram_head_r + ROW_W'(ram_read);
      ram_tail_r       <= ram_tail_r + ROW_W'(ram_write);
      ram_count_r      <= ram_count_r + bank_count_t'(ram_write) - bank_count_t'(ram_read);
      inflight_r       <= ram_read;
      prefetch_count_r <= prefetch_count_nxt;
      count_r          <= count_r + bank_count_t'(i_put) - bank_count_t'(i_take);
    end
  end

  assign o_head  = prefetch_r[0];
  assign o_count = count_r;
  assign o_ready = ready_r;

`ifndef SYNTHESIS
  a_take_has_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> prefetch_count_r != '0);
  a_no_put_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_put |-> count_r != ALL_ROWS);
  a_idle_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ready_r |-> !i_take && !i_put);
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (BANK_COUNT_W + 1)'(count_r) == staged_rows + (BANK_COUNT_W + 1)'(ram_count_r));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= ALL_ROWS);
  // Two staged rows keep one ready for a take in every cycle
  a_prefetch_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r |-> staged_rows >= (count_r < bank_count_t'(2) ? (BANK_COUNT_W + 1)'(count_r) :
          (BANK_COUNT_W + 1)'(2)));
  a_ring_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_read && ram_write |-> ram_head_r != ram_tail_r);
`endif

endmodule
