// SECDED encoder and decoder pair

module tb_secded #(
    parameter int DATA_W = 64
) (
    input  logic [                          DATA_W-1:0] i_data,
    input  logic [DATA_W+mns_pkg::ecc_bits(DATA_W)-1:0] i_flip,
    output logic [DATA_W+mns_pkg::ecc_bits(DATA_W)-1:0] o_code,
    output logic [                          DATA_W-1:0] o_data,
    output logic                                        o_single,
    output logic                                        o_double
);

  mns_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(i_data),
      .o_code(o_code)
  );

  // Corrupt the stored word on its way to the decoder
  mns_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (o_code ^ i_flip),
      .o_data  (o_data),
      .o_single(o_single),
      .o_double(o_double)
  );

endmodule
