// Editor push length checker

module mns_deparser_push_check
  import mns_pkg::*;
  import mns_deparser_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [PUSH_LEN_W-1:0] i_push
);

  // Cycles until the packet pipeline, which has no reset, holds only clamped lengths
  localparam int FILL_CYCLES = 5;

`ifdef FORMAL
  logic [2:0] age_r = '0;
  logic       unused_reset;

  assign unused_reset = i_rst_n;

  // Count the cycles since power-up, saturating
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
`else
  logic [2:0] age_r;

  // Count the cycles since reset, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (32'(age_r) < FILL_CYCLES) begin
      age_r <= age_r + 1'b1;
    end
  end

  a_push_in_template :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(age_r) >= FILL_CYCLES |-> 32'(i_push) <= TEMPLATE_BYTES);
`endif

endmodule
