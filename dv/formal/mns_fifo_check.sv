// FIFO order checker

module mns_fifo_check #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_push,
    input logic [          WIDTH-1:0] i_push_data,
    input logic                       i_full,
    input logic                       i_pop,
    input logic [          WIDTH-1:0] i_pop_data,
    input logic                       i_empty,
    input logic [$clog2(DEPTH+1)-1:0] i_count,
    // Storage, read by the proof only
    input logic [          WIDTH-1:0] i_data          [DEPTH],
    input logic [  $clog2(DEPTH)-1:0] i_rd_ptr,
    input logic [  $clog2(DEPTH)-1:0] i_wr_ptr
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [COUNT_W-1:0] held_r;
  logic               tracked_r;
  logic [  WIDTH-1:0] tracked_data_r;
  logic [COUNT_W-1:0] ahead_r;
  logic               choose;
  logic               track_start;
  logic               tracked_leaves;

  // Pick the word to follow
`ifdef FORMAL
  // Left undriven, so the proof script turns it into a free input
  logic choose_free;
  assign choose = choose_free;
`else
  assign choose = 1'b1;
`endif

  assign track_start = i_push && !tracked_r && choose;
  assign tracked_leaves = tracked_r && i_pop && ahead_r == '0;

  // Count the words held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Follow one word from push to pop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
      ahead_r   <= '0;
    end else if (track_start) begin
      tracked_r <= 1'b1;
      ahead_r   <= held_r - COUNT_W'(i_pop);
    end else if (tracked_leaves) begin
      tracked_r <= 1'b0;
    end else if (tracked_r && i_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      tracked_data_r <= i_push_data;
    end
  end

`ifdef FORMAL
  logic             started_r = 1'b0;
  logic [PTR_W-1:0] tracked_slot;
  logic [PTR_W-1:0] tail_slot;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start from reset, then follow the FIFO rules
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!(i_push && i_full));
      assume (!(i_pop && i_empty));
    end
  end

  // Slots counted from the read pointer, wrapping at DEPTH
  function automatic logic [PTR_W-1:0] slot_after(logic [PTR_W-1:0] base, logic [COUNT_W-1:0] offset);
    logic [PTR_W+COUNT_W-1:0] sum;
    sum = (PTR_W + COUNT_W)'(base) + (PTR_W + COUNT_W)'(offset);
    if (sum >= (PTR_W + COUNT_W)'(DEPTH)) begin
      sum = sum - (PTR_W + COUNT_W)'(DEPTH);
    end
    return PTR_W'(sum);
  endfunction

  assign tracked_slot = slot_after(i_rd_ptr, ahead_r);
  assign tail_slot = slot_after(i_rd_ptr, held_r);

  always_comb begin
    if (started_r && i_rst_n) begin
      // Words held and flags
      assert (i_count == held_r);
      assert (i_empty == (held_r == '0));
      assert (i_full == (held_r == FULL_COUNT));

      // The followed word leaves in its turn and intact
      assert (!(tracked_r && ahead_r == '0) || (!i_empty && i_pop_data == tracked_data_r));

`ifndef MNS_FORMAL_PROPERTIES_ONLY
      // Induction strengthening, left out when a broken copy is checked so that
      // the counterexample names a property
      assert (held_r <= FULL_COUNT);
      assert (!tracked_r || ahead_r < held_r);
      assert (!tracked_r || i_data[tracked_slot] == tracked_data_r);
      assert (32'(i_rd_ptr) < DEPTH && 32'(i_wr_ptr) < DEPTH);
      assert (i_wr_ptr == tail_slot);
`endif
    end
  end
`else
  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !i_full);
  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !i_empty);
  a_count_is_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count == held_r);
  a_empty_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_empty == (held_r == '0));
  a_full_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_full == (held_r == FULL_COUNT));
  a_word_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracked_r && ahead_r == '0 |-> !i_empty && i_pop_data == tracked_data_r);
`endif

endmodule
