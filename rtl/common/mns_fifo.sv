// Flop FIFO, first word fall-through

module mns_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_push_data,
    output logic                       o_full,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_pop_data,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] data_r     [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               full_r;
  logic               full_nxt;
  logic               empty_r;
  logic               empty_nxt;
  logic               push_ok;
  logic               pop_ok;

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("mns_fifo needs DEPTH >= 2 and WIDTH >= 1");
  end

  assign push_ok = i_push && !full_r;
  assign pop_ok  = i_pop && !empty_r;

  // Advance pointers and count
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push_ok) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop_ok) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push_ok && !pop_ok) begin
      count_nxt = count_r + 1'b1;
    end else if (pop_ok && !push_ok) begin
      count_nxt = count_r - 1'b1;
    end
    full_nxt  = count_nxt == FULL_COUNT;
    empty_nxt = count_nxt == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      full_r   <= 1'b0;
      empty_r  <= 1'b1;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      full_r   <= full_nxt;
      empty_r  <= empty_nxt;
    end
  end

  // Store data
  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      data_r[wr_ptr_r] <= i_push_data;
    end
  end

  assign o_pop_data = data_r[rd_ptr_r];
  assign o_full     = full_r;
  assign o_empty    = empty_r;
  assign o_count    = count_r;

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);
  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT);
  a_flags_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      full_r == (count_r == FULL_COUNT) && empty_r == (count_r == '0));
  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_ptr_r == rd_ptr_r) == (count_r == '0 || count_r == FULL_COUNT));
`endif

endmodule
