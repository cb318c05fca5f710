// Exact-match stash

module mns_stage_stash
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter  int DEPTH   = STASH_DEPTH,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_live,
    input  lookup_key_t                   i_key,
    input  logic        [STASH_SEL_W-1:0] i_base,
    input  logic        [  STASH_SEL_W:0] i_count,
    input  logic                          i_wr_en,
    input  logic        [    INDEX_W-1:0] i_wr_row,
    input  slot_t                         i_wr_data,
    output logic                          o_hit,
    output logic        [    INDEX_W-1:0] o_index,
    output logic                          o_violation
);

  logic        [    DEPTH-1:0] entry_valid_r;
  lookup_key_t                 entry_key_r   [DEPTH];
  logic        [    DEPTH-1:0] in_range;
  logic        [    DEPTH-1:0] match_r;
  logic        [STASH_SEL_W:0] base_r;
  logic        [STASH_SEL_W:0] limit_r;
  logic        [STASH_SEL_W:0] base_hit_r;
  logic        [STASH_SEL_W:0] limit_hit_r;
  logic                        hit_r;
  logic        [  INDEX_W-1:0] index_r;
  logic                        hit;
  logic        [  INDEX_W-1:0] index;

  // Entries in flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else if (i_wr_en) begin
      entry_valid_r[i_wr_row] <= i_wr_data.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      entry_key_r[i_wr_row] <= i_wr_data.key;
    end
  end

  // Compare every entry of the packet's own range
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    localparam logic [STASH_SEL_W:0] INDEX = (STASH_SEL_W + 1)'(entry);
    // An entry below the base wraps to a distance beyond any count
    assign in_range[entry] = INDEX - (STASH_SEL_W + 1)'(i_base) < i_count;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        match_r[entry] <= i_live && in_range[entry] && entry_valid_r[entry] &&
            entry_key_r[entry] == i_key;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    base_r  <= (STASH_SEL_W + 1)'(i_base);
    limit_r <= (STASH_SEL_W + 1)'(i_base) + i_count;
  end

  // Lowest index wins
  always_comb begin
    hit   = 1'b0;
    index = '0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (match_r[entry]) begin
        hit   = 1'b1;
        index = INDEX_W'(entry);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
    end else begin
      hit_r <= hit;
    end
  end

  always_ff @(posedge i_clk) begin
    index_r     <= index;
    base_hit_r  <= base_r;
    limit_hit_r <= limit_r;
  end

  // Recheck the winner against the range it was masked with
  assign o_hit = hit_r;
  assign o_index = index_r;
  assign o_violation = hit_r && ((STASH_SEL_W + 1)'(index_r) < base_hit_r ||
                                 (STASH_SEL_W + 1)'(index_r) >= limit_hit_r);

endmodule
