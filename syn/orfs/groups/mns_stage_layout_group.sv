// Stage layout group

module mns_stage_layout_group
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int STAGE_ID         = 0,
    parameter bit EGRESS           = 1'b0,
    parameter int STATEFUL_DEPTH   = STATEFUL_ROWS,
    parameter int STATEFUL_INDEX_W = STATEFUL_ADDR_W
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  scrub_req_t                                                  i_scrub_scrub,
    output logic              [              2:0]                       o_scrub_overlay_en,
    output logic                                                        o_scrub_vliw_en,
    output logic              [   EXACT_WAYS-1:0]                       o_scrub_bucket_en,
    output logic                                                        o_scrub_action_en,
    output logic              [ACTION_ADDR_W-1:0]                       o_scrub_row,
    input  logic                                                        i_scrub_answer_valid,
    input  logic                                                        i_scrub_answer_single,
    input  logic                                                        i_scrub_answer_double,
    input  logic              [ SCRUB_DATA_W-1:0]                       i_scrub_answer_data,
    output scrub_rsp_t                                                  o_scrub_scrub,
    input  hv_t                                                         i_range_hv,
    input  stateful_segment_t [   N_STATEFUL-1:0]                       i_range_segment,
    output logic              [   N_STATEFUL-1:0]                       o_range_violation,
    output logic              [   N_STATEFUL-1:0][STATEFUL_INDEX_W-1:0] o_range_address,
    input  logic                                                        i_stash_live,
    input  lookup_key_t                                                 i_stash_key,
    input  logic              [  STASH_SEL_W-1:0]                       i_stash_base,
    input  logic              [    STASH_SEL_W:0]                       i_stash_count,
    input  logic                                                        i_stash_wr_en,
    input  logic              [  STASH_SEL_W-1:0]                       i_stash_wr_row,
    input  slot_t                                                       i_stash_wr_data,
    output logic                                                        o_stash_hit,
    output logic              [  STASH_SEL_W-1:0]                       o_stash_index,
    output logic                                                        o_stash_violation,
    input  hv_t                                                         i_crossbar_hv,
    input  logic              [ACTION_DATA_W-1:0]                       i_crossbar_action_data,
    input  alu_vliw_t                                                   i_crossbar_vliw,
    input  operand_t          [   N_STATEFUL-1:0]                       i_crossbar_stateful_sel,
    output operands_t                                                   o_crossbar_operands,
    output logic              [   N_STATEFUL-1:0][                31:0] o_crossbar_stateful_operands
);

  mns_stage_scrub #(
      .STAGE_ID(STAGE_ID),
      .EGRESS  (EGRESS)
  ) u_scrub (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_scrub        (i_scrub_scrub),
      .o_overlay_en   (o_scrub_overlay_en),
      .o_vliw_en      (o_scrub_vliw_en),
      .o_bucket_en    (o_scrub_bucket_en),
      .o_action_en    (o_scrub_action_en),
      .o_row          (o_scrub_row),
      .i_answer_valid (i_scrub_answer_valid),
      .i_answer_single(i_scrub_answer_single),
      .i_answer_double(i_scrub_answer_double),
      .i_answer_data  (i_scrub_answer_data),
      .o_scrub        (o_scrub_scrub)
  );

  mns_stage_range #(
      .DEPTH (STATEFUL_DEPTH),
      .ADDR_W(STATEFUL_INDEX_W)
  ) u_range (
      .i_clk      (i_clk),
      .i_hv       (i_range_hv),
      .i_segment  (i_range_segment),
      .o_violation(o_range_violation),
      .o_address  (o_range_address)
  );

  mns_stage_stash u_stash (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_live     (i_stash_live),
      .i_key      (i_stash_key),
      .i_base     (i_stash_base),
      .i_count    (i_stash_count),
      .i_wr_en    (i_stash_wr_en),
      .i_wr_row   (i_stash_wr_row),
      .i_wr_data  (i_stash_wr_data),
      .o_hit      (o_stash_hit),
      .o_index    (o_stash_index),
      .o_violation(o_stash_violation)
  );

  mns_stage_crossbar u_crossbar (
      .i_clk              (i_clk),
      .i_hv               (i_crossbar_hv),
      .i_action_data      (i_crossbar_action_data),
      .i_vliw             (i_crossbar_vliw),
      .i_stateful_sel     (i_crossbar_stateful_sel),
      .o_operands         (o_crossbar_operands),
      .o_stateful_operands(o_crossbar_stateful_operands)
  );

endmodule
