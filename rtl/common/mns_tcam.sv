// Ternary match array

module mns_tcam #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 231
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic                     i_wr_valid,
    input  logic [        WIDTH-1:0] i_wr_value,
    input  logic [        WIDTH-1:0] i_wr_mask,
    input  logic                     i_search_en,
    input  logic [        WIDTH-1:0] i_search_key,
    output logic [        DEPTH-1:0] o_hit
);

  // Entries are flops because the PDK has no TCAM macro.
  logic [DEPTH-1:0] valid_r;
  logic [WIDTH-1:0] value_r [DEPTH];
  logic [WIDTH-1:0] mask_r  [DEPTH];
  logic [DEPTH-1:0] hit_nxt;
  logic [DEPTH-1:0] hit_r;

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("mns_tcam needs DEPTH >= 2 and WIDTH >= 1");
  end

  // Write entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_wr_en) begin
      valid_r[i_wr_addr] <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      value_r[i_wr_addr] <= i_wr_value;
      mask_r[i_wr_addr]  <= i_wr_mask;
    end
  end

  // Compare every entry, a same-cycle write is seen by the next search
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    assign hit_nxt[entry] = valid_r[entry] && ((i_search_key ^ value_r[entry]) & mask_r[entry]) == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else if (i_search_en) begin
      hit_r <= hit_nxt;
    end
  end

  assign o_hit = hit_r;

`ifndef SYNTHESIS
  if (DEPTH < 2 ** $clog2(DEPTH)) begin : g_address_check
    a_wr_addr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_addr) < DEPTH);
  end
  a_hit_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hit_nxt & ~valid_r) == '0);
`endif

endmodule
