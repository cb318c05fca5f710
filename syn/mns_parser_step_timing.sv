// Parse step timing harness

module mns_parser_step_timing
  import mns_pkg::*;
  import mns_parser_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  walk_t                             i_walk,
    input  window_select_t                    i_select,
    input  pos_t                              i_limit,
    input  program_t                          i_program,
    input  successors_t                       i_successors,
    input  logic           [    WINDOW_W-1:0] i_window,
    input  parse_record_t                     i_record,
    input  logic           [N_CONTAINERS-1:0] i_extracted,
    output walk_t                             o_walk,
    output window_select_t                    o_select,
    output parse_record_t                     o_record,
    output logic           [N_CONTAINERS-1:0] o_extracted
);

  walk_t                             walk_r;
  pos_t                              limit_r;
  window_select_t                    select_r;
  program_t                          program_r;
  successors_t                       successors_r;
  logic           [    WINDOW_W-1:0] window_r;
  parse_record_t                     record_r;
  logic           [N_CONTAINERS-1:0] extracted_r;

  // Register every input, as the previous step and the carry stages do
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= '0;
    end else begin
      walk_r <= i_walk;
    end
  end

  always_ff @(posedge i_clk) begin
    limit_r      <= i_limit;
    select_r     <= i_select;
    program_r    <= i_program;
    successors_r <= i_successors;
    window_r     <= i_window;
    record_r     <= i_record;
    extracted_r  <= i_extracted;
  end

  mns_parser_step #(
      .STEP(1)
  ) u_step (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_walk      (walk_r),
      .i_select    (select_r),
      .i_limit     (limit_r),
      .i_program   (program_r),
      .i_successors(successors_r),
      .i_window    (window_r),
      .i_record    (record_r),
      .i_extracted (extracted_r),
      .o_walk      (o_walk),
      .o_select    (o_select),
      .o_record    (o_record),
      .o_extracted (o_extracted)
  );

endmodule
