// Ternary match and priority

module mns_stage_ternary
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter  int DEPTH   = TERNARY_DEPTH,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_live,
    input  lookup_key_t                        i_key,
    input  logic           [TERNARY_SEL_W-1:0] i_base,
    input  logic           [  TERNARY_SEL_W:0] i_count,
    input  logic                               i_wr_en,
    input  logic           [      INDEX_W-1:0] i_wr_row,
    input  ternary_entry_t                     i_wr_data,
    output logic                               o_hit,
    output logic           [      INDEX_W-1:0] o_index,
    output logic                               o_violation
);

  localparam int GROUP = DEPTH < 16 ? DEPTH : 16;
  localparam int GROUP_SEL_W = $clog2(GROUP);
  localparam int N_GROUPS = DEPTH / GROUP;

  logic [      DEPTH-1:0] tcam_hit;
  logic [      DEPTH-1:0] in_range;
  logic [      DEPTH-1:0] in_range_r;
  logic                   live_r;
  logic [      DEPTH-1:0] candidate;
  logic [   N_GROUPS-1:0] group_any;
  logic [GROUP_SEL_W-1:0] group_first [N_GROUPS];
  logic                   hit;
  logic [    INDEX_W-1:0] index;
  logic                   hit_r;
  logic [    INDEX_W-1:0] index_r;
  logic [TERNARY_SEL_W:0] base_r;
  logic [TERNARY_SEL_W:0] limit_r;
  logic [TERNARY_SEL_W:0] base_hit_r;
  logic [TERNARY_SEL_W:0] limit_hit_r;

  // Entries, module bits always compared
  mns_tcam #(
      .DEPTH(DEPTH),
      .WIDTH(LOOKUP_KEY_W)
  ) u_tcam (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_en     (i_wr_en),
      .i_wr_addr   (i_wr_row),
      .i_wr_valid  (i_wr_data.valid),
      .i_wr_value  (i_wr_data.value),
      .i_wr_mask   ({{MODULE_W{1'b1}}, i_wr_data.mask}),
      .i_search_en (i_live),
      .i_search_key(i_key),
      .o_hit       (tcam_hit)
  );

  // Mask of the packet's own range
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_range
    localparam logic [TERNARY_SEL_W:0] INDEX = (TERNARY_SEL_W + 1)'(entry);
    // An entry below the base wraps to a distance beyond any count
    assign in_range[entry] = INDEX - (TERNARY_SEL_W + 1)'(i_base) < i_count;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= i_live;
    end
  end

  always_ff @(posedge i_clk) begin
    in_range_r <= in_range;
    base_r     <= (TERNARY_SEL_W + 1)'(i_base);
    limit_r    <= (TERNARY_SEL_W + 1)'(i_base) + i_count;
  end

  // Lowest index wins, in groups of up to sixteen
  assign candidate = live_r ? tcam_hit & in_range_r : '0;

  for (genvar group = 0; group < N_GROUPS; group++) begin : g_group
    always_comb begin
      group_any[group]   = candidate[group*GROUP+:GROUP] != '0;
      group_first[group] = '0;
      for (int entry = GROUP - 1; entry >= 0; entry--) begin
        if (candidate[group*GROUP+entry]) begin
          group_first[group] = GROUP_SEL_W'(entry);
        end
      end
    end
  end

  always_comb begin
    hit   = 1'b0;
    index = '0;
    for (int group = N_GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        hit   = 1'b1;
        index = INDEX_W'({GROUP_SEL_W'(group), group_first[group]});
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
  assign o_violation = hit_r && ((TERNARY_SEL_W + 1)'(index_r) < base_hit_r ||
                                 (TERNARY_SEL_W + 1)'(index_r) >= limit_hit_r);

endmodule
