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
  localparam int TREE_W = WIDTH - 1;
  localparam int LEVELS = $clog2(WIDTH);

  logic             shift_out;
  logic [WIDTH-1:0] addend;
  logic             carry_in;
  logic [WIDTH-1:0] bit_propagate;
  logic [WIDTH-1:0] carry;
  logic [WIDTH-1:0] sum;

  // One adder for add and subtract
  assign addend = i_op == ALU_SUB ? ~i_b : i_b;
  assign carry_in = i_op == ALU_SUB;
  assign bit_propagate = i_a ^ addend;

  // Build the carries with a Kogge-Stone prefix tree, log2(WIDTH) levels deep
  // with a fanout of two. A sum written with + or as a carry select is
  // mapped to a ripple or incrementer chain that misses the slow corner at
  // 64 bits. The tree leaves out the top bit, whose carry out is not used,
  // and folds the carry in into bit 0. Each level is one vector expression,
  // so that the simulation model stays small.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    // Keep the group generate nets, so that ABC maps the tree as written.
    // Without them its area recovery folds the carries back into a chain
    // that it rates inside the 2,500 ps target but that fails after
    // buffering.
    (* keep *)logic [TREE_W-1:0] group_generate;
    logic [TREE_W-1:0] group_propagate;

    if (level == 0) begin : g_bits
      assign group_propagate = bit_propagate[TREE_W-1:0];
      assign group_generate = (i_a[TREE_W-1:0] & addend[TREE_W-1:0])
          | TREE_W'(bit_propagate[0] & carry_in);
    end else begin : g_merge
      localparam int SPAN = 1 << (level - 1);

      // Join each bit with the group SPAN bits below it, and pass the low
      // SPAN bits through
      assign group_generate = g_level[level-1].group_generate
          | (g_level[level-1].group_propagate & (g_level[level-1].group_generate << SPAN));
      assign group_propagate = g_level[level-1].group_propagate
          & ((g_level[level-1].group_propagate << SPAN) | TREE_W'({SPAN{1'b1}}));
    end
  end

  // Add the carries into the sum
  assign carry = {g_level[LEVELS].group_generate, carry_in};
  assign sum = bit_propagate ^ carry;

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
