// SECDED decoder

module mns_secded_dec #(
    parameter int DATA_W = 64
) (
    input  logic [DATA_W+mns_pkg::ecc_bits(DATA_W)-1:0] i_code,
    output logic [                          DATA_W-1:0] o_data,
    output logic                                        o_single,
    output logic                                        o_double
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

  // The last data bit sits at the last position of the code
  localparam logic [HAMMING_W-1:0] LAST_POSITION = HAMMING_W'(DATA_W + HAMMING_W);

  logic [   DATA_W-1:0]             data;
  logic [HAMMING_W-1:0]             hamming;
  logic [HAMMING_W-1:0]             syndrome;
  logic [HAMMING_W-1:0][DATA_W-1:0] agree;
  logic [   DATA_W-1:0]             flip;
  logic                             parity_error;
  logic                             beyond_code;
  logic                             correctable;

  if (DATA_W < 1 || DATA_W > 2048) begin : g_bad_width
    $error("mns_secded_dec supports DATA_W from 1 to 2048");
  end

  assign data    = i_code[DATA_W-1:0];
  assign hamming = i_code[DATA_W+:HAMMING_W];

  // Recompute check bits
  for (genvar check = 0; check < HAMMING_W; check++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(check);
    assign syndrome[check] = hamming[check] ^ (^(data & MASK));
    assign agree[check] = syndrome[check] ? MASK : ~MASK;
  end

  // Parity over the whole word, overall bit included
  assign parity_error = ^i_code;

  // Classify, a syndrome past the last position means three or more flips
  if (32'(LAST_POSITION) == (1 << HAMMING_W) - 1) begin : g_full_code
    assign beyond_code = 1'b0;
  end else begin : g_short_code
    assign beyond_code = syndrome > LAST_POSITION;
  end

  assign correctable = parity_error && !beyond_code;
  assign o_single = correctable;
  assign o_double = (!parity_error && syndrome != '0) || (parity_error && beyond_code);

  // Flip the data bit whose position equals the syndrome, the one bit that
  // agrees with it in every check mask
  always_comb begin
    flip = {DATA_W{correctable}};
    for (int check = 0; check < HAMMING_W; check++) begin
      flip &= agree[check];
    end
  end

  assign o_data = data ^ flip;

`ifndef SYNTHESIS
  always_comb begin
    a_one_flag : assert final (!(o_single && o_double));
  end
`endif

endmodule
