// SECDED encoder

module mns_secded_enc #(
    parameter int DATA_W = 64
) (
    input  logic [                          DATA_W-1:0] i_data,
    output logic [DATA_W+mns_pkg::ecc_bits(DATA_W)-1:0] o_code
);

  localparam int ECC_W = mns_pkg::ecc_bits(DATA_W);
  localparam int HAMMING_W = ECC_W - 1;

  // Data bits covered by a check bit. Data bits take the Hamming positions
  // from 3 upward that are not powers of two.
  function automatic logic [DATA_W-1:0] check_mask(int check);
    logic [DATA_W-1:0] mask;
    int position;
    position = 3;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      if ((position & (position - 1)) == 0) begin
        position++;
      end
      mask[data_bit] = ((position >> check) & 1) != 0;
      position++;
    end
    return mask;
  endfunction

  logic [HAMMING_W-1:0] hamming;
  logic                 overall;

  if (DATA_W < 1 || DATA_W > 2048) begin : g_bad_width
    $error("mns_secded_enc supports DATA_W from 1 to 2048");
  end

  // Compute check bits
  for (genvar check = 0; check < HAMMING_W; check++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(check);
    assign hamming[check] = ^(i_data & MASK);
  end

  assign overall = ^{hamming, i_data};

  // Zero data encodes to an all-zero code word, so a row cleared by the
  // init sweep decodes clean.
  assign o_code  = {overall, hamming, i_data};

`ifndef SYNTHESIS
  always_comb begin
    a_even_parity : assert final (!(^o_code));
  end
`endif

endmodule
