// Free list ownership checker

module mns_buffer_free_list_check
  import mns_pkg::*;
  import mns_buffer_pkg::*;
#(
    parameter int PREFETCH = 3
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_sweep_valid,
    input logic        [                ROW_W-1:0] i_sweep_row,
    input logic                                    i_sweep_done,
    input logic                                    i_take,
    input logic        [                ROW_W-1:0] i_head,
    input logic                                    i_put,
    input logic        [                ROW_W-1:0] i_put_row,
    input bank_count_t                             i_count,
    input logic                                    i_ready
`ifdef FORMAL
    ,
    // List storage, read by the proof only
    input logic        [                ROW_W-1:0] i_ring            [BANK_ROWS],
    input logic        [                ROW_W-1:0] i_ring_head,
    input logic        [                ROW_W-1:0] i_ring_tail,
    input bank_count_t                             i_ring_count,
    input logic                                    i_inflight,
    input logic        [                ROW_W-1:0] i_inflight_row,
    input logic        [                ROW_W-1:0] i_prefetch        [PREFETCH],
    input logic        [$clog2(PREFETCH + 1)-1:0] i_prefetch_count
`endif
);

  localparam bank_count_t ALL_ROWS = bank_count_t'(BANK_ROWS);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(BANK_ROWS - 1);

  logic        [BANK_ROWS-1:0] held_r;
  bank_count_t                 held_count_r;
  logic                        sweep_valid_r;
  logic        [    ROW_W-1:0] sweep_row_r;

  // Mark rows taken and returned
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= '0;
      held_count_r <= '0;
    end else begin
      if (i_take) begin
        held_r[i_head] <= 1'b1;
      end
      if (i_put) begin
        held_r[i_put_row] <= 1'b0;
      end
      held_count_r <= held_count_r + bank_count_t'(i_take) - bank_count_t'(i_put);
    end
  end

  // Expected init sweep, every row once in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_valid_r <= 1'b1;
      sweep_row_r   <= '0;
    end else if (sweep_valid_r) begin
      sweep_row_r <= sweep_row_r + 1'b1;
      if (sweep_row_r == LAST_ROW) begin
        sweep_valid_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start from reset, then follow the rules of the buffer
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (i_sweep_valid == sweep_valid_r);
      assume (i_sweep_row == sweep_row_r);
      assume (i_sweep_done == !sweep_valid_r);
      assume (!(i_take || i_put) || i_ready);
      assume (!i_take || i_count != '0);
      assume (!i_put || held_r[i_put_row]);
    end
  end

  // Copies of each row on the list, in the ring, in flight or staged
  logic        [  ROW_W:0] row_copies[BANK_ROWS];
  logic        [ROW_W-1:0] ring_offset;
  bank_count_t             held_rows;
  bank_count_t             staged_rows;
  bank_count_t             staged_least;

  // Rows ready for a take in this or the next cycle
  assign staged_rows = bank_count_t'(i_prefetch_count) + bank_count_t'(i_inflight);
  assign staged_least = i_count < bank_count_t'(2) ? i_count : bank_count_t'(2);

  always_comb begin
    held_rows = '0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      held_rows = held_rows + bank_count_t'(held_r[row]);
      row_copies[row] = '0;
      if (sweep_valid_r && ROW_W'(row) >= sweep_row_r) begin
        row_copies[row] = row_copies[row] + 1'b1;
      end
      if (i_inflight && i_inflight_row == ROW_W'(row)) begin
        row_copies[row] = row_copies[row] + 1'b1;
      end
      for (int slot = 0; slot < PREFETCH; slot++) begin
        if (slot < 32'(i_prefetch_count) && i_prefetch[slot] == ROW_W'(row)) begin
          row_copies[row] = row_copies[row] + 1'b1;
        end
      end
      for (int position = 0; position < BANK_ROWS; position++) begin
        ring_offset = ROW_W'(position);
        ring_offset = ring_offset - i_ring_head;
        if (bank_count_t'(ring_offset) < i_ring_count && i_ring[position] == ROW_W'(row) &&
            !(sweep_valid_r && ROW_W'(position) >= sweep_row_r)) begin
          row_copies[row] = row_copies[row] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // No row handed out while held
      assert (!i_take || !held_r[i_head]);

      // Free count is every row not held
      assert (i_count == ALL_ROWS - held_count_r);

      // Every row is on the list once or held, never both
      for (int row = 0; row < BANK_ROWS; row++) begin
        assert (row_copies[row] == (held_r[row] ? '0 : (ROW_W + 1)'(1)));
      end

`ifndef MNS_FORMAL_PROPERTIES_ONLY
      // Induction strengthening, left out when a broken copy is checked so that
      // the counterexample names a property
      assert (held_count_r == held_rows);
      assert (!i_ready || staged_rows >= staged_least);
      assert (32'(i_prefetch_count) <= PREFETCH);
      assert (i_ring_count <= ALL_ROWS);
      assert (ROW_W'(i_ring_tail - i_ring_head) == ROW_W'(i_ring_count));
      assert (!sweep_valid_r || (held_r == '0 && i_ring_head == '0 && i_ring_count == ALL_ROWS &&
          i_prefetch_count == '0 && !i_inflight && !i_ready));
`endif
    end
  end
`else
  a_sweep_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sweep_valid == sweep_valid_r && i_sweep_done == !sweep_valid_r &&
      (!sweep_valid_r || i_sweep_row == sweep_row_r));
  a_idle_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take || i_put |-> i_ready);
  a_take_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> i_count != '0);
  a_put_held_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_put |-> held_r[i_put_row]);
  a_take_free_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !held_r[i_head]);
  a_count_is_free_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count == ALL_ROWS - held_count_r);
`endif

endmodule
