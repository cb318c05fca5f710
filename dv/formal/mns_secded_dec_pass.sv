// SECDED decoder stand-in for proofs

module mns_secded_dec #(
    parameter int DATA_W = 64
) (
    input  logic [DATA_W+mns_pkg::ecc_bits(DATA_W)-1:0] i_code,
    output logic [                          DATA_W-1:0] o_data,
    output logic                                        o_single,
    output logic                                        o_double
);

  // Any nonzero check bit counts as a double-bit error
  assign o_data   = i_code[DATA_W-1:0];
  assign o_single = 1'b0;
  assign o_double = i_code[DATA_W+:mns_pkg::ecc_bits(DATA_W)] != '0;

endmodule
