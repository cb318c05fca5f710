// Reset at the start of a proof

module mns_reset_start (
    input logic i_clk,
    input logic i_rst_n
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Hold reset in the first cycle only, so that later resets of any length are explored
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

endmodule
