// Stage lookup layout group

module mns_stage_lookup_group
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int STAGE_ID = 0,
    parameter bit EGRESS   = 1'b0
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  hv_t                                i_key_hv,
    input  module_id_t                         i_key_module_id,
    input  key_extract_t                       i_key_key_extract,
    input  key_t                               i_key_key_mask,
    output lookup_key_t                        o_key_key,
    output logic                               o_key_predicate,
    input  logic                               i_ternary_live,
    input  lookup_key_t                        i_ternary_key,
    input  logic           [TERNARY_SEL_W-1:0] i_ternary_base,
    input  logic           [  TERNARY_SEL_W:0] i_ternary_count,
    input  logic                               i_ternary_wr_en,
    input  logic           [TERNARY_SEL_W-1:0] i_ternary_wr_row,
    input  ternary_entry_t                     i_ternary_wr_data,
    output logic                               o_ternary_hit,
    output logic           [TERNARY_SEL_W-1:0] o_ternary_index,
    output logic                               o_ternary_violation,
    input  cfg_wr_t                            i_cfg_cfg,
    input  logic                               i_cfg_tables_init_done,
    output logic           [     N_TABLES-1:0] o_cfg_wr_en,
    output logic           [ACTION_ADDR_W-1:0] o_cfg_wr_row,
    output logic           [    ROW_MAX_W-1:0] o_cfg_wr_data,
    output logic                               o_cfg_wr_inject_single,
    output logic                               o_cfg_wr_inject_double,
    output logic                               o_cfg_init_done
);

  mns_stage_key u_key (
      .i_clk        (i_clk),
      .i_hv         (i_key_hv),
      .i_module_id  (i_key_module_id),
      .i_key_extract(i_key_key_extract),
      .i_key_mask   (i_key_key_mask),
      .o_key        (o_key_key),
      .o_predicate  (o_key_predicate)
  );

  mns_stage_ternary u_ternary (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_live     (i_ternary_live),
      .i_key      (i_ternary_key),
      .i_base     (i_ternary_base),
      .i_count    (i_ternary_count),
      .i_wr_en    (i_ternary_wr_en),
      .i_wr_row   (i_ternary_wr_row),
      .i_wr_data  (i_ternary_wr_data),
      .o_hit      (o_ternary_hit),
      .o_index    (o_ternary_index),
      .o_violation(o_ternary_violation)
  );

  mns_stage_cfg #(
      .STAGE_ID(STAGE_ID),
      .EGRESS  (EGRESS)
  ) u_cfg (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg_cfg),
      .i_tables_init_done(i_cfg_tables_init_done),
      .o_wr_en           (o_cfg_wr_en),
      .o_wr_row          (o_cfg_wr_row),
      .o_wr_data         (o_cfg_wr_data),
      .o_wr_inject_single(o_cfg_wr_inject_single),
      .o_wr_inject_double(o_cfg_wr_inject_double),
      .o_init_done       (o_cfg_init_done)
  );

endmodule
