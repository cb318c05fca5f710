// SECDED encoder stand-in for proofs

module mns_secded_enc #(
    parameter int DATA_W = 64
) (
    input  logic [                          DATA_W-1:0] i_data,
    output logic [DATA_W+mns_pkg::ecc_bits(DATA_W)-1:0] o_code
);

  // Check bits zero, data bits in place
  assign o_code = {{mns_pkg::ecc_bits(DATA_W) {1'b0}}, i_data};

endmodule
