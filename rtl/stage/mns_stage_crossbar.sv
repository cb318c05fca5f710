// Operand crossbar

module mns_stage_crossbar
  import mns_pkg::*;
  import mns_stage_pkg::*;
(
    input  logic                                i_clk,
    input  hv_t                                 i_hv,
    input  logic      [ACTION_DATA_W-1:0]       i_action_data,
    input  alu_vliw_t                           i_vliw,
    input  operand_t  [   N_STATEFUL-1:0]       i_stateful_sel,
    output operands_t                           o_operands,
    output logic      [   N_STATEFUL-1:0][31:0] o_stateful_operands
);

  logic      [    N_WIDE-1:0][31:0] wide;
  operands_t                        operands;
  operands_t                        operands_r;
  logic      [N_STATEFUL-1:0][31:0] stateful_operands;
  logic      [N_STATEFUL-1:0][31:0] stateful_operands_r;

  // W0-W15 then M0-M7 share the 32-bit sources
  assign wide = {i_hv.m, i_hv.w};

  for (genvar alu = 0; alu < N_H; alu++) begin : g_h
    assign operands.h_op[alu] = i_vliw.h[alu].op;

    mns_stage_operand #(
        .WIDTH    (16),
        .N_SOURCES(N_H)
    ) u_a (
        .i_containers (i_hv.h),
        .i_action_data(i_action_data),
        .i_sel        (i_vliw.h[alu].a),
        .o_value      (operands.h_a[alu])
    );

    mns_stage_operand #(
        .WIDTH    (16),
        .N_SOURCES(N_H)
    ) u_b (
        .i_containers (i_hv.h),
        .i_action_data(i_action_data),
        .i_sel        (i_vliw.h[alu].b),
        .o_value      (operands.h_b[alu])
    );
  end

  for (genvar alu = 0; alu < N_W; alu++) begin : g_w
    assign operands.w_op[alu] = i_vliw.w[alu].op;

    mns_stage_operand #(
        .WIDTH    (32),
        .N_SOURCES(N_WIDE)
    ) u_a (
        .i_containers (wide),
        .i_action_data(i_action_data),
        .i_sel        (i_vliw.w[alu].a),
        .o_value      (operands.w_a[alu])
    );

    mns_stage_operand #(
        .WIDTH    (32),
        .N_SOURCES(N_WIDE)
    ) u_b (
        .i_containers (wide),
        .i_action_data(i_action_data),
        .i_sel        (i_vliw.w[alu].b),
        .o_value      (operands.w_b[alu])
    );
  end

  for (genvar alu = 0; alu < N_D; alu++) begin : g_d
    assign operands.d_op[alu] = i_vliw.d[alu].op;

    mns_stage_operand #(
        .WIDTH    (64),
        .N_SOURCES(N_D)
    ) u_a (
        .i_containers (i_hv.d),
        .i_action_data(i_action_data),
        .i_sel        (i_vliw.d[alu].a),
        .o_value      (operands.d_a[alu])
    );

    mns_stage_operand #(
        .WIDTH    (64),
        .N_SOURCES(N_D)
    ) u_b (
        .i_containers (i_hv.d),
        .i_action_data(i_action_data),
        .i_sel        (i_vliw.d[alu].b),
        .o_value      (operands.d_b[alu])
    );
  end

  for (genvar alu = 0; alu < N_WRITABLE_M; alu++) begin : g_m
    assign operands.m_op[alu] = i_vliw.m[alu].op;

    mns_stage_operand #(
        .WIDTH    (32),
        .N_SOURCES(N_WIDE)
    ) u_a (
        .i_containers (wide),
        .i_action_data(i_action_data),
        .i_sel        (i_vliw.m[alu].a),
        .o_value      (operands.m_a[alu])
    );

    mns_stage_operand #(
        .WIDTH    (32),
        .N_SOURCES(N_WIDE)
    ) u_b (
        .i_containers (wide),
        .i_action_data(i_action_data),
        .i_sel        (i_vliw.m[alu].b),
        .o_value      (operands.m_b[alu])
    );
  end

  for (genvar alu = 0; alu < N_STATEFUL; alu++) begin : g_stateful
    mns_stage_operand #(
        .WIDTH    (32),
        .N_SOURCES(N_WIDE)
    ) u_operand (
        .i_containers (wide),
        .i_action_data(i_action_data),
        .i_sel        (i_stateful_sel[alu]),
        .o_value      (stateful_operands[alu])
    );
  end

  always_ff @(posedge i_clk) begin
    operands_r          <= operands;
    stateful_operands_r <= stateful_operands;
  end

  assign o_operands          = operands_r;
  assign o_stateful_operands = stateful_operands_r;

endmodule
