// Match key build

module mns_stage_key
  import mns_pkg::*;
  import mns_stage_pkg::*;
(
    input  logic         i_clk,
    input  hv_t          i_hv,
    input  module_id_t   i_module_id,
    input  key_extract_t i_key_extract,
    input  key_t         i_key_mask,
    output lookup_key_t  o_key,
    output logic         o_predicate
);

  logic        [      63:0]       operand_a;
  logic        [      63:0]       operand_b;
  logic                           equal;
  logic                           less;
  logic                           predicate;
  key_t                           key;
  lookup_key_t                    key_r;
  logic                           predicate_r;

  logic        [N_WIDE-1:0][31:0] wide;

  // Pick a 32-bit word, W then M
  function automatic logic [31:0] wide_read(logic [N_WIDE-1:0][31:0] words, logic [4:0] sel);
    logic [31:0] value;
    value = '0;
    if (32'(sel) < N_WIDE) begin
      value = words[sel];
    end
    return value;
  endfunction

  // Pick a 16-bit container; a selector past the last one reads zero
  function automatic logic [15:0] half_read(logic [N_H-1:0][15:0] containers, logic [3:0] sel);
    logic [15:0] value;
    value = '0;
    if (32'(sel) < N_H) begin
      value = containers[H_INDEX_W'(sel)];
    end
    return value;
  endfunction

  // Pick a 64-bit container; a selector past the last one reads zero
  function automatic logic [63:0] double_read(logic [N_D-1:0][63:0] containers, logic [2:0] sel);
    logic [63:0] value;
    value = '0;
    if (32'(sel) < N_D) begin
      value = containers[D_INDEX_W'(sel)];
    end
    return value;
  endfunction

  assign wide = {i_hv.m, i_hv.w};

  // Compare two words or a word and a constant
  assign operand_a = word_read(i_hv, i_key_extract.pred_a);
  assign operand_b = i_key_extract.pred_b_const ? i_key_extract.pred_const : word_read(
      i_hv, i_key_extract.pred_b
  );
  assign equal = operand_a == operand_b;
  assign less = operand_a < operand_b;

  always_comb begin
    unique case (i_key_extract.pred_op)
      PRED_FALSE: predicate = 1'b0;
      PRED_EQ:    predicate = equal;
      PRED_NE:    predicate = !equal;
      PRED_LT:    predicate = less;
      PRED_GE:    predicate = !less;
      PRED_GT:    predicate = !less && !equal;
      PRED_LE:    predicate = less || equal;
      PRED_TRUE:  predicate = 1'b1;
    endcase
  end

  // Extract the six containers and mask
  always_comb begin
    key = '0;
    key[KEY_H0_LSB+:16] = half_read(i_hv.h, i_key_extract.h0_sel);
    key[KEY_H1_LSB+:16] = half_read(i_hv.h, i_key_extract.h1_sel);
    key[KEY_W0_LSB+:32] = wide_read(wide, i_key_extract.w0_sel);
    key[KEY_W1_LSB+:32] = wide_read(wide, i_key_extract.w1_sel);
    key[KEY_D0_LSB+:64] = double_read(i_hv.d, i_key_extract.d0_sel);
    key[KEY_D1_LSB+:64] = double_read(i_hv.d, i_key_extract.d1_sel);
    key[KEY_PREDICATE] = predicate;
    key = key & i_key_mask;
  end

  always_ff @(posedge i_clk) begin
    key_r       <= {i_module_id, key};
    predicate_r <= predicate;
  end

  assign o_key       = key_r;
  assign o_predicate = predicate_r;

endmodule
