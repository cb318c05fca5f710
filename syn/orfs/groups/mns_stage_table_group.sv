// Stage table layout group

module mns_stage_table_group
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter bit EGRESS           = 1'b0,
    parameter int SEGMENT_ROW_W    = SEGMENT_W,
    parameter int ACTION_DEPTH     = ACTION_ROWS,
    parameter int ROW_ADDR_W       = ACTION_ADDR_W,
    parameter int STATEFUL_DEPTH   = STATEFUL_ROWS,
    parameter int STATEFUL_INDEX_W = STATEFUL_ADDR_W,
    parameter int DELAY_DEPTH      = 8,
    parameter int DELAY_W          = $bits(hv_side_t) + HV_W
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  ahead_t                                 i_overlay_ahead,
    input  logic                                   i_overlay_wr_key_extract,
    input  logic                                   i_overlay_wr_key_mask,
    input  logic                                   i_overlay_wr_segment,
    input  logic         [     OVERLAY_ADDR_W-1:0] i_overlay_wr_row,
    input  logic         [              KEY_W-1:0] i_overlay_wr_data,
    input  logic                                   i_overlay_wr_inject_single,
    input  logic                                   i_overlay_wr_inject_double,
    input  logic         [                    2:0] i_overlay_scrub_en,
    input  logic         [     OVERLAY_ADDR_W-1:0] i_overlay_scrub_row,
    output logic                                   o_overlay_scrub_valid,
    output logic                                   o_overlay_scrub_single,
    output logic                                   o_overlay_scrub_double,
    output logic         [      SEGMENT_ROW_W-1:0] o_overlay_scrub_segment,
    output key_extract_t                           o_overlay_key_extract,
    output key_t                                   o_overlay_key_mask,
    output logic         [      SEGMENT_ROW_W-1:0] o_overlay_segment,
    output stage_ecc_t                             o_overlay_ecc,
    output logic                                   o_overlay_init_done,
    input  logic                                   i_action_rd_en,
    input  logic         [      ACTION_ADDR_W-1:0] i_action_rd_row,
    input  logic                                   i_action_wr_en,
    input  logic         [      ACTION_ADDR_W-1:0] i_action_wr_row,
    input  action_row_t                            i_action_wr_data,
    input  logic                                   i_action_wr_inject_single,
    input  logic                                   i_action_wr_inject_double,
    input  logic                                   i_action_scrub_en,
    input  logic         [      ACTION_ADDR_W-1:0] i_action_scrub_row,
    output logic                                   o_action_scrub_valid,
    output logic                                   o_action_scrub_single,
    output logic                                   o_action_scrub_double,
    output action_row_t                            o_action_row,
    output stage_ecc_t                             o_action_ecc,
    output logic                                   o_action_init_done,
    input  logic                                   i_stateful_read_en,
    input  logic         [   STATEFUL_INDEX_W-1:0] i_stateful_read_addr,
    input  logic                                   i_stateful_use,
    input  logic                                   i_stateful_scrub,
    input  logic                                   i_stateful_maint_write,
    input  logic         [                    2:0] i_stateful_op,
    input  logic         [                   31:0] i_stateful_operand,
    input  logic                                   i_stateful_predicate,
    input  logic         [                   31:0] i_stateful_maint_data,
    input  logic                                   i_stateful_maint_inject_single,
    input  logic                                   i_stateful_maint_inject_double,
    input  logic                                   i_stateful_commit,
    output logic         [                   31:0] o_stateful_old,
    output logic         [                   31:0] o_stateful_new,
    output logic                                   o_stateful_single,
    output logic                                   o_stateful_double,
    output logic         [   STATEFUL_INDEX_W-1:0] o_stateful_addr,
    output logic                                   o_stateful_init_done,
    input  logic         [$clog2(DELAY_DEPTH)-1:0] i_delay_wr_addr,
    input  logic         [            DELAY_W-1:0] i_delay_wr_data,
    input  logic         [$clog2(DELAY_DEPTH)-1:0] i_delay_rd_addr,
    output logic         [            DELAY_W-1:0] o_delay_rd_data
);

  mns_stage_overlay #(
      .EGRESS       (EGRESS),
      .SEGMENT_ROW_W(SEGMENT_ROW_W)
  ) u_overlay (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ahead           (i_overlay_ahead),
      .i_wr_key_extract  (i_overlay_wr_key_extract),
      .i_wr_key_mask     (i_overlay_wr_key_mask),
      .i_wr_segment      (i_overlay_wr_segment),
      .i_wr_row          (i_overlay_wr_row),
      .i_wr_data         (i_overlay_wr_data),
      .i_wr_inject_single(i_overlay_wr_inject_single),
      .i_wr_inject_double(i_overlay_wr_inject_double),
      .i_scrub_en        (i_overlay_scrub_en),
      .i_scrub_row       (i_overlay_scrub_row),
      .o_scrub_valid     (o_overlay_scrub_valid),
      .o_scrub_single    (o_overlay_scrub_single),
      .o_scrub_double    (o_overlay_scrub_double),
      .o_scrub_segment   (o_overlay_scrub_segment),
      .o_key_extract     (o_overlay_key_extract),
      .o_key_mask        (o_overlay_key_mask),
      .o_segment         (o_overlay_segment),
      .o_ecc             (o_overlay_ecc),
      .o_init_done       (o_overlay_init_done)
  );

  mns_stage_action #(
      .DEPTH (ACTION_DEPTH),
      .ADDR_W(ROW_ADDR_W)
  ) u_action (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_en           (i_action_rd_en),
      .i_rd_row          (i_action_rd_row),
      .i_wr_en           (i_action_wr_en),
      .i_wr_row          (i_action_wr_row),
      .i_wr_data         (i_action_wr_data),
      .i_wr_inject_single(i_action_wr_inject_single),
      .i_wr_inject_double(i_action_wr_inject_double),
      .i_scrub_en        (i_action_scrub_en),
      .i_scrub_row       (i_action_scrub_row),
      .o_scrub_valid     (o_action_scrub_valid),
      .o_scrub_single    (o_action_scrub_single),
      .o_scrub_double    (o_action_scrub_double),
      .o_row             (o_action_row),
      .o_ecc             (o_action_ecc),
      .o_init_done       (o_action_init_done)
  );

  mns_stage_stateful #(
      .DEPTH (STATEFUL_DEPTH),
      .ADDR_W(STATEFUL_INDEX_W)
  ) u_stateful (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_read_en            (i_stateful_read_en),
      .i_read_addr          (i_stateful_read_addr),
      .i_use                (i_stateful_use),
      .i_scrub              (i_stateful_scrub),
      .i_maint_write        (i_stateful_maint_write),
      .i_op                 (i_stateful_op),
      .i_operand            (i_stateful_operand),
      .i_predicate          (i_stateful_predicate),
      .i_maint_data         (i_stateful_maint_data),
      .i_maint_inject_single(i_stateful_maint_inject_single),
      .i_maint_inject_double(i_stateful_maint_inject_double),
      .i_commit             (i_stateful_commit),
      .o_old                (o_stateful_old),
      .o_new                (o_stateful_new),
      .o_single             (o_stateful_single),
      .o_double             (o_stateful_double),
      .o_addr               (o_stateful_addr),
      .o_init_done          (o_stateful_init_done)
  );

  // The stage writes and reads its delay RAM in every cycle
  mns_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(DELAY_W)
  ) u_delay (
      .i_clk         (i_clk),
      .i_wr_en       (1'b1),
      .i_wr_addr     (i_delay_wr_addr),
      .i_wr_data     (i_delay_wr_data),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (1'b1),
      .i_rd_addr     (i_delay_rd_addr),
      .o_rd_data     (o_delay_rd_data)
  );

endmodule
