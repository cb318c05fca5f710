// Stateful ALU cover points

module mns_stateful_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_use,
    input logic       i_commit,
    input logic [2:0] i_op,
    input logic       i_predicate,
    input logic       i_carry,
    input logic       i_late_hit,
    input logic       i_early_hit,
    input logic       i_maint_write,
    input logic       i_scrub,
    input logic       i_single
);

  logic update;

  assign update = i_use && i_commit;

  // Operations
  c_op_add : cover property (@(posedge i_clk) disable iff (!i_rst_n) update && i_op == 3'd1);
  c_op_saturating_add : cover property (@(posedge i_clk) disable iff (!i_rst_n) update && i_op == 3'd2);
  c_op_min : cover property (@(posedge i_clk) disable iff (!i_rst_n) update && i_op == 3'd3);
  c_op_max : cover property (@(posedge i_clk) disable iff (!i_rst_n) update && i_op == 3'd4);
  c_op_cond_write_true :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) update && i_op == 3'd5 && i_predicate);
  c_op_cond_write_false :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) update && i_op == 3'd5 && !i_predicate);
  c_op_read_6 : cover property (@(posedge i_clk) disable iff (!i_rst_n) update && i_op == 3'd6);
  c_op_read_7 : cover property (@(posedge i_clk) disable iff (!i_rst_n) update && i_op == 3'd7);
  c_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) update && i_op == 3'd2 && i_carry);
  c_update_not_committed : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_use && !i_commit);

  // Forwarding from the previous update and from an older one
  c_forward_previous : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_use && i_late_hit);
  c_forward_older :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_use && i_early_hit && !i_late_hit);

  // Maintenance slots
  c_word_written : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_write);
  c_word_scrubbed : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_scrub);
  c_word_corrected : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_scrub && i_single);

endmodule
