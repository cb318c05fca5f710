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
  localparam int HALF = WIDTH / 2;

  logic             shift_out;
  logic [WIDTH-1:0] addend;
  logic             carry_in;
  logic [WIDTH-1:0] sum;

  // One adder for add and subtract
  assign addend   = i_op == ALU_SUB ? ~i_b : i_b;
  assign carry_in = i_op == ALU_SUB;

  if (WIDTH > 32) begin : g_carry_select
    // Add the upper half for both carries, because a 64-bit ripple adder
    // does not fit the cycle at the slow corner
    logic [  HALF:0] low;
    logic [HALF-1:0] high_0;
    logic [HALF-1:0] high_1;

    assign low = {1'b0, i_a[HALF-1:0]} + {1'b0, addend[HALF-1:0]} + (HALF + 1)'(carry_in);
    assign high_0 = i_a[WIDTH-1:HALF] + addend[WIDTH-1:HALF];
    assign high_1 = i_a[WIDTH-1:HALF] + addend[WIDTH-1:HALF] + HALF'(1);
    assign sum = {low[HALF] ? high_1 : high_0, low[HALF-1:0]};
  end else begin : g_ripple
    assign sum = i_a + addend + WIDTH'(carry_in);
  end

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
