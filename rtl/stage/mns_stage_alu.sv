// Container ALU

module mns_stage_alu
  import mns_stage_pkg::*;
#(
    parameter int WIDTH = 32
) (
    input  logic [ALU_OP_W-1:0] i_op,
    input  logic [   WIDTH-1:0] i_a,
    input  logic [   WIDTH-1:0] i_b,
    output logic [   WIDTH-1:0] o_result,
    output logic                o_write
);

  localparam int SHIFT_W = $clog2(WIDTH);
  localparam int LEVELS = $clog2(WIDTH);

  logic             shift_out;
  logic [WIDTH-1:0] addend;
  logic             carry_in;
  logic [WIDTH-1:0] carry;
  logic [WIDTH-1:0] sum;
  logic [WIDTH-1:0] carry_propagate[LEVELS+1];

  // Keep the group generate nets, so that ABC maps the tree as written.
  // Without them its area recovery folds the carries back into a chain that
  // it rates inside the 2,500 ps target but that fails after buffering.
  (* keep *)logic [WIDTH-1:0] carry_generate [LEVELS+1];

  // One adder for add and subtract
  assign addend = i_op == ALU_SUB ? ~i_b : i_b;
  assign carry_in = i_op == ALU_SUB;

  // Bit generate and propagate, carry in folded into bit 0
  assign carry_propagate[0] = i_a ^ addend;
  assign carry_generate[0] = (i_a & addend) | WIDTH'(carry_propagate[0][0] & carry_in);

  // Build the carries with a Kogge-Stone prefix tree, log2(WIDTH) levels deep
  // with a fanout of two. A sum written with + or as a carry select is
  // mapped to a ripple or incrementer chain that misses the slow corner at
  // 64 bits.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << level;

    for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
      if (bit_index >= SPAN) begin : g_merge
        assign carry_generate[level+1][bit_index] = carry_generate[level][bit_index]
            | (carry_propagate[level][bit_index] & carry_generate[level][bit_index-SPAN]);
        assign carry_propagate[level+1][bit_index] = carry_propagate[level][bit_index]
            & carry_propagate[level][bit_index-SPAN];
      end else begin : g_pass
        assign carry_generate[level+1][bit_index]  = carry_generate[level][bit_index];
        assign carry_propagate[level+1][bit_index] = carry_propagate[level][bit_index];
      end
    end
  end

  // Add the carries into the sum
  assign carry = {carry_generate[LEVELS][WIDTH-2:0], carry_in};
  assign sum = carry_propagate[0] ^ carry;

  // Shifts by the width or more give zero
  assign shift_out = i_b >= WIDTH'(WIDTH);

  always_comb begin
    o_write = 1'b1;
    unique case (i_op)
      ALU_SET: o_result = i_a;
      ALU_ADD: o_result = sum;
      ALU_SUB: o_result = sum;
      ALU_AND: o_result = i_a & i_b;
      ALU_OR:  o_result = i_a | i_b;
      ALU_XOR: o_result = i_a ^ i_b;
      ALU_SHL: o_result = shift_out ? '0 : i_a << i_b[SHIFT_W-1:0];
      ALU_SHR: o_result = shift_out ? '0 : i_a >> i_b[SHIFT_W-1:0];
      default: begin
        o_result = i_a;
        o_write  = 1'b0;
      end
    endcase
  end

endmodule
