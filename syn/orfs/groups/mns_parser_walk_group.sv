// Parser walk layout group

module mns_parser_walk_group
  import mns_pkg::*;
  import mns_parser_pkg::*;
#(
    parameter bit EGRESS = 1'b0
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  ahead_t                            i_program_read,
    input  cfg_wr_t                           i_program_cfg,
    input  scrub_req_t                        i_program_scrub,
    output scrub_rsp_t                        o_program_scrub,
    output program_t                          o_program_program,
    output window_select_t                    o_program_first_select,
    output logic                              o_program_double,
    output ecc_ev_t                           o_program_ecc,
    output logic                              o_program_init_done,
    input  walk_t                             i_step0_walk,
    input  window_select_t                    i_step0_select,
    input  pos_t                              i_step0_limit,
    input  program_t                          i_step0_program,
    input  successors_t                       i_step0_successors,
    input  logic           [    WINDOW_W-1:0] i_step0_window,
    input  parse_record_t                     i_step0_record,
    input  logic           [N_CONTAINERS-1:0] i_step0_extracted,
    output walk_t                             o_step0_walk,
    output window_select_t                    o_step0_select,
    output parse_record_t                     o_step0_record,
    output logic           [N_CONTAINERS-1:0] o_step0_extracted,
    input  walk_t                             i_step1_walk,
    input  window_select_t                    i_step1_select,
    input  pos_t                              i_step1_limit,
    input  program_t                          i_step1_program,
    input  successors_t                       i_step1_successors,
    input  logic           [    WINDOW_W-1:0] i_step1_window,
    input  parse_record_t                     i_step1_record,
    input  logic           [N_CONTAINERS-1:0] i_step1_extracted,
    output walk_t                             o_step1_walk,
    output window_select_t                    o_step1_select,
    output parse_record_t                     o_step1_record,
    output logic           [N_CONTAINERS-1:0] o_step1_extracted
);

  mns_parser_program #(
      .EGRESS(EGRESS)
  ) u_program (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_read        (i_program_read),
      .i_cfg         (i_program_cfg),
      .i_scrub       (i_program_scrub),
      .o_scrub       (o_program_scrub),
      .o_program     (o_program_program),
      .o_first_select(o_program_first_select),
      .o_double      (o_program_double),
      .o_ecc         (o_program_ecc),
      .o_init_done   (o_program_init_done)
  );

  // The two parse steps of the reduced sizes
  mns_parser_step #(
      .STEP(0)
  ) u_step0 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_walk      (i_step0_walk),
      .i_select    (i_step0_select),
      .i_limit     (i_step0_limit),
      .i_program   (i_step0_program),
      .i_successors(i_step0_successors),
      .i_window    (i_step0_window),
      .i_record    (i_step0_record),
      .i_extracted (i_step0_extracted),
      .o_walk      (o_step0_walk),
      .o_select    (o_step0_select),
      .o_record    (o_step0_record),
      .o_extracted (o_step0_extracted)
  );

  mns_parser_step #(
      .STEP(1)
  ) u_step1 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_walk      (i_step1_walk),
      .i_select    (i_step1_select),
      .i_limit     (i_step1_limit),
      .i_program   (i_step1_program),
      .i_successors(i_step1_successors),
      .i_window    (i_step1_window),
      .i_record    (i_step1_record),
      .i_extracted (i_step1_extracted),
      .o_walk      (o_step1_walk),
      .o_select    (o_step1_select),
      .o_record    (o_step1_record),
      .o_extracted (o_step1_extracted)
  );

endmodule
