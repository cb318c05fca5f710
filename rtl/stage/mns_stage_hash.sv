// H3 bucket hash of one way

module mns_stage_hash
  import mns_stage_pkg::*;
#(
    parameter int WAY   = 0,
    parameter int WIDTH = HASH_W
) (
    input  lookup_key_t             i_key,
    output logic        [WIDTH-1:0] o_hash
);

  // XOR the key bits picked by each column
  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    assign o_hash[bit_index] = ^(i_key & mns_h3_pkg::H3_COLUMNS[WAY][bit_index]);
  end

endmodule
