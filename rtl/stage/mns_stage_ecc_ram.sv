// Table RAM with SECDED

module mns_stage_ecc_ram #(
    parameter int DEPTH  = 64,
    parameter int DATA_W = 32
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
    output logic                     o_rd_double
);

  localparam int CODE_W = DATA_W + mns_pkg::ecc_bits(DATA_W);

  logic [CODE_W-1:0] wr_code;
  logic [CODE_W-1:0] wr_code_injected;
  logic [       1:0] flip;
  logic [CODE_W-1:0] rd_code;
  logic              rd_single;
  logic              rd_double;
  logic              rd_valid_r;

  // Encode and inject
  mns_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(i_wr_data),
      .o_code(wr_code)
  );

  // Flip bit 0 for a single error, bits 0 and 1 for a double
  assign flip = {i_wr_inject_double, i_wr_inject_single || i_wr_inject_double};
  assign wr_code_injected = wr_code ^ CODE_W'(flip);

  mns_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(wr_code_injected),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(rd_code)
  );

  // Decode the row read last cycle
  mns_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (rd_code),
      .o_data  (o_rd_data),
      .o_single(rd_single),
      .o_double(rd_double)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_en;
    end
  end

  assign o_rd_single = rd_valid_r && rd_single;
  assign o_rd_double = rd_valid_r && rd_double;

`ifndef SYNTHESIS
  a_one_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rd_single && o_rd_double));
`endif

endmodule
