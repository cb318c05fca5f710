// Operand crossbar input

module mns_stage_operand
  import mns_stage_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int N_SOURCES = 16
) (
    input  logic     [    N_SOURCES-1:0][WIDTH-1:0] i_containers,
    input  logic     [ACTION_DATA_W-1:0]            i_action_data,
    input  operand_t                                i_sel,
    output logic     [        WIDTH-1:0]            o_value
);

  localparam int N_SLICES = ACTION_DATA_W / WIDTH;

  logic [       N_SLICES-1:0][WIDTH-1:0] slices;
  logic [OPERAND_INDEX_W-1:0]            index;

  assign slices = i_action_data;
  assign index  = i_sel[OPERAND_INDEX_W-1:0];

  // Immediate, container or action data slice; anything else reads zero
  always_comb begin
    o_value = '0;
    if (i_sel[OPERAND_IMMEDIATE_BIT]) begin
      o_value = WIDTH'(i_sel[IMMEDIATE_W-1:0]);
    end else if (i_sel[OPERAND_SLICE_BIT]) begin
      if (32'(index) < N_SLICES) begin
        o_value = slices[index];
      end
    end else if (32'(index) < N_SOURCES) begin
      o_value = i_containers[index];
    end
  end

endmodule
