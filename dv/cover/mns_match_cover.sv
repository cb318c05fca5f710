// Match cover points

module mns_match_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,
    input logic i_exact_hit,
    input logic i_stash_hit,
    input logic i_ternary_hit
);

  c_exact_hit : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_live && i_exact_hit);
  c_stash_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_live && !i_exact_hit && i_stash_hit);
  c_ternary_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_live && !i_exact_hit && !i_stash_hit && i_ternary_hit);
  c_no_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_live && !i_exact_hit && !i_stash_hit && !i_ternary_hit);

endmodule
