// Stateful address range check

module mns_stage_range
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int DEPTH  = STATEFUL_ROWS,
    parameter int ADDR_W = STATEFUL_ADDR_W
) (
    input  logic                                           i_clk,
    input  hv_t                                            i_hv,
    input  stateful_segment_t [N_STATEFUL-1:0]             i_segment,
    output logic              [N_STATEFUL-1:0]             o_violation,
    output logic              [N_STATEFUL-1:0][ADDR_W-1:0] o_address
);

  logic [N_STATEFUL-1:0][STATEFUL_RANGE_W:0] address;
  logic [N_STATEFUL-1:0]                     violation;
  logic [N_STATEFUL-1:0]                     violation_r;
  logic [N_STATEFUL-1:0][        ADDR_W-1:0] address_r;

  // Index from the named container, checked against range and array end
  for (genvar alu = 0; alu < N_STATEFUL; alu++) begin : g_alu
    stateful_segment_t        segment;
    logic              [63:0] index;

    assign segment = i_segment[alu];
    assign index = word_read(i_hv, segment.container);
    assign address[alu] = (STATEFUL_RANGE_W + 1)'(segment.offset) +
        (STATEFUL_RANGE_W + 1)'(index[STATEFUL_RANGE_W-1:0]);
    assign violation[alu] = index >= 64'(segment.range) ||
        address[alu] >= (STATEFUL_RANGE_W + 1)'(DEPTH);
  end

  always_ff @(posedge i_clk) begin
    violation_r <= violation;
    for (int alu = 0; alu < N_STATEFUL; alu++) begin
      address_r[alu] <= address[alu][ADDR_W-1:0];
    end
  end

  assign o_violation = violation_r;
  assign o_address   = address_r;

endmodule
