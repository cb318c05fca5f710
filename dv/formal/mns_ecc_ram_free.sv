// Table RAM stand-in for proofs

module mns_ecc_ram #(
    parameter int DEPTH       = 64,
    parameter int DATA_W      = 32,
    parameter bit FORCE_MACRO = 1'b0,
    parameter bit SWEEP_TILES = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [       DATA_W-1:0] i_wr_data,
    input  logic                     i_wr_inject_single,
    input  logic                     i_wr_inject_double,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [       DATA_W-1:0] o_rd_data,
    output logic                     o_rd_single,
    output logic                     o_rd_double,
    input  logic                     i_scrub_en,
    input  logic [$clog2(DEPTH)-1:0] i_scrub_addr,
    output logic                     o_scrub_valid,
    output logic                     o_scrub_single,
    output logic                     o_scrub_double,
    output logic [       DATA_W-1:0] o_scrub_data,
    output logic                     o_init_done
);

  // Leave every output undriven, so the proof sets it free in every cycle
  // and no property can rest on the contents of a row

endmodule
