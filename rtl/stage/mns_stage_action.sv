// Action RAM

module mns_stage_action
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int DEPTH  = ACTION_ROWS,
    parameter int ADDR_W = ACTION_ADDR_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_rd_en,
    input  logic        [ADDR_W-1:0] i_rd_row,
    input  logic                     i_wr_en,
    input  logic        [ADDR_W-1:0] i_wr_row,
    input  action_row_t              i_wr_data,
    input  logic                     i_wr_inject_single,
    input  logic                     i_wr_inject_double,
    input  logic                     i_scrub_en,
    input  logic        [ADDR_W-1:0] i_scrub_row,
    output logic                     o_scrub_valid,
    output logic                     o_scrub_single,
    output logic                     o_scrub_double,
    output action_row_t              o_row,
    output stage_ecc_t               o_ecc,
    output logic                     o_init_done
);

  logic        [ADDR_W-1:0] rd_row_r;
  logic                     single_bit;
  logic                     double_bit;
  // Rows are corrected in place, their data is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  action_row_t              scrub_data;
  /* verilator lint_on UNUSEDSIGNAL */

  mns_ecc_ram #(
      .DEPTH(DEPTH),
      .DATA_W(ACTION_ROW_W),
      .SWEEP_TILES(1'b1)
  ) u_ram (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (i_wr_en),
      .i_wr_addr         (i_wr_row),
      .i_wr_data         (i_wr_data),
      .i_wr_inject_single(i_wr_inject_single),
      .i_wr_inject_double(i_wr_inject_double),
      .i_rd_en           (i_rd_en),
      .i_rd_addr         (i_rd_row),
      .o_rd_data         (o_row),
      .o_rd_single       (single_bit),
      .o_rd_double       (double_bit),
      .i_scrub_en        (i_scrub_en),
      .i_scrub_addr      (i_scrub_row),
      .o_scrub_valid     (o_scrub_valid),
      .o_scrub_single    (o_scrub_single),
      .o_scrub_double    (o_scrub_double),
      .o_scrub_data      (scrub_data),
      .o_init_done       (o_init_done)
  );

  always_ff @(posedge i_clk) begin
    rd_row_r <= i_rd_row;
  end

  assign o_ecc = ecc_merge('0, single_bit, double_bit, RAM_ACTION, CFG_INDEX_W'(rd_row_r));

endmodule
