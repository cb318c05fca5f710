// Parser testbench top

module tb_parser
  import mns_pkg::*;
#(
    parameter bit EGRESS = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  ahead_t                       i_ahead,
    input  logic          [WINDOW_W-1:0] i_window,
    input  window_len_t                  i_window_len,
    input  hv_side_t                     i_side,
    input  egress_meta_t                 i_meta,
    output ahead_t                       o_ahead,
    output hv_t                          o_hv,
    output hv_side_t                     o_side,
    input  cfg_wr_t                      i_cfg,
    input  scrub_req_t                   i_scrub,
    output scrub_rsp_t                   o_scrub,
    output ecc_ev_t                      o_ecc,
    output logic                         o_init_done,
    input  logic                         i_rd_en,
    input  hc_slot_t                     i_rd_slot,
    output logic          [WINDOW_W-1:0] o_rd_window,
    output window_len_t                  o_rd_window_len,
    output parse_record_t                o_rd_record
);

  logic                         hc_wr_en;
  hc_slot_t                     hc_wr_slot;
  logic          [WINDOW_W-1:0] hc_wr_window;
  window_len_t                  hc_wr_window_len;
  parse_record_t                hc_wr_record;

  mns_parser #(
      .EGRESS(EGRESS)
  ) u_parser (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ahead           (i_ahead),
      .i_window          (i_window),
      .i_window_len      (i_window_len),
      .i_side            (i_side),
      .i_meta            (i_meta),
      .o_ahead           (o_ahead),
      .o_hv              (o_hv),
      .o_side            (o_side),
      .o_hc_wr_en        (hc_wr_en),
      .o_hc_wr_slot      (hc_wr_slot),
      .o_hc_wr_window    (hc_wr_window),
      .o_hc_wr_window_len(hc_wr_window_len),
      .o_hc_wr_record    (hc_wr_record),
      .i_cfg             (i_cfg),
      .i_scrub           (i_scrub),
      .o_scrub           (o_scrub),
      .o_ecc             (o_ecc),
      .o_init_done       (o_init_done)
  );

  mns_header_cache u_cache (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_en        (hc_wr_en),
      .i_wr_slot      (hc_wr_slot),
      .i_wr_window    (hc_wr_window),
      .i_wr_window_len(hc_wr_window_len),
      .i_wr_record    (hc_wr_record),
      .i_rd_en        (i_rd_en),
      .i_rd_slot      (i_rd_slot),
      .o_rd_window    (o_rd_window),
      .o_rd_window_len(o_rd_window_len),
      .o_rd_record    (o_rd_record)
  );

endmodule
