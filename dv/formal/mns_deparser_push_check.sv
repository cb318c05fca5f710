// Editor push length checker

module mns_deparser_push_check
  import mns_pkg::*;
  import mns_deparser_pkg::*;
(
    input logic                  i_clk,
    input logic [PUSH_LEN_W-1:0] i_push
);

  // Cycles from power-up until the packet pipeline holds only clamped lengths
  localparam int FILL_CYCLES = 5;

  logic [2:0] age_r = '0;

  always_ff @(posedge i_clk) begin
    if (32'(age_r) < FILL_CYCLES) begin
      age_r <= age_r + 1'b1;
    end
  end

  // Check the length that reaches the editor, whatever the program row holds
  always_comb begin
    if (32'(age_r) >= FILL_CYCLES) begin
      assert (32'(i_push) <= TEMPLATE_BYTES);
    end
  end

endmodule
