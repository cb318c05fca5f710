// ALU array and vector update

module mns_stage_alu_array
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter bit EGRESS = 1'b0
) (
    input  logic                               i_clk,
    input  logic                               i_apply,
    input  hv_t                                i_hv,
    input  logic      [N_CONTAINERS-1:0]       i_written,
    input  operands_t                          i_operands,
    input  logic      [  N_STATEFUL-1:0]       i_stateful_write,
    input  logic      [  N_STATEFUL-1:0][ 4:0] i_stateful_dst,
    input  logic      [  N_STATEFUL-1:0][31:0] i_stateful_value,
    output hv_t                                o_hv,
    output logic      [N_CONTAINERS-1:0]       o_written
);

  logic [         N_H-1:0][         15:0] h_result;
  logic [         N_W-1:0][         31:0] w_result;
  logic [         N_D-1:0][         63:0] d_result;
  logic [N_WRITABLE_M-1:0][         31:0] m_result;
  logic [         N_H-1:0]                h_write;
  logic [         N_W-1:0]                w_write;
  logic [         N_D-1:0]                d_write;
  logic [N_WRITABLE_M-1:0]                m_write;
  hv_t                                    hv;
  logic [N_CONTAINERS-1:0]                written;
  hv_t                                    hv_r;
  logic [N_CONTAINERS-1:0]                written_r;
  logic [  N_STATEFUL-1:0][M_INDEX_W-1:0] m_dst;
  logic [         N_M-1:0]                m_writable;

  for (genvar alu = 0; alu < N_H; alu++) begin : g_h
    mns_stage_alu #(
        .WIDTH(16)
    ) u_alu (
        .i_op    (i_operands.h_op[alu]),
        .i_a     (i_operands.h_a[alu]),
        .i_b     (i_operands.h_b[alu]),
        .o_result(h_result[alu]),
        .o_write (h_write[alu])
    );
  end

  for (genvar alu = 0; alu < N_W; alu++) begin : g_w
    mns_stage_alu #(
        .WIDTH(32)
    ) u_alu (
        .i_op    (i_operands.w_op[alu]),
        .i_a     (i_operands.w_a[alu]),
        .i_b     (i_operands.w_b[alu]),
        .o_result(w_result[alu]),
        .o_write (w_write[alu])
    );
  end

  for (genvar alu = 0; alu < N_D; alu++) begin : g_d
    mns_stage_alu #(
        .WIDTH(64)
    ) u_alu (
        .i_op    (i_operands.d_op[alu]),
        .i_a     (i_operands.d_a[alu]),
        .i_b     (i_operands.d_b[alu]),
        .o_result(d_result[alu]),
        .o_write (d_write[alu])
    );
  end

  for (genvar alu = 0; alu < N_WRITABLE_M; alu++) begin : g_m
    mns_stage_alu #(
        .WIDTH(32)
    ) u_alu (
        .i_op    (i_operands.m_op[alu]),
        .i_a     (i_operands.m_a[alu]),
        .i_b     (i_operands.m_b[alu]),
        .o_result(m_result[alu]),
        .o_write (m_write[alu])
    );
  end

  // Mark the M words an action may write. M0 never is, and at egress M3
  // and M4 carry the queueing delay and buffer usage.
  always_comb begin
    m_writable = '1;
    m_writable[0] = 1'b0;
    for (int index = 0; index < N_M; index++) begin
      if (EGRESS && (index == M_EGRESS_DELAY || index == M_EGRESS_USAGE)) begin
        m_writable[index] = 1'b0;
      end
    end
  end

  // Write results back and mark written containers
  always_comb begin
    hv      = i_hv;
    written = i_written;
    for (int index = 0; index < N_H; index++) begin
      if (i_apply && h_write[index]) begin
        hv.h[index] = h_result[index];
        written[FIRST_H+index] = 1'b1;
      end
    end
    for (int index = 0; index < N_W; index++) begin
      if (i_apply && w_write[index]) begin
        hv.w[index] = w_result[index];
        written[FIRST_W+index] = 1'b1;
      end
    end
    for (int index = 0; index < N_D; index++) begin
      if (i_apply && d_write[index]) begin
        hv.d[index] = d_result[index];
        written[FIRST_D+index] = 1'b1;
      end
    end
    for (int index = 0; index < N_WRITABLE_M; index++) begin
      if (i_apply && m_write[index] && m_writable[index+1]) begin
        hv.m[index+1] = m_result[index];
      end
    end

    // Stateful returns land last, over any ALU result. The destination counts
    // W then M like a 32-bit operand.
    for (int alu = 0; alu < N_STATEFUL; alu++) begin
      m_dst[alu] = M_INDEX_W'(i_stateful_dst[alu] - 5'(N_W));
      if (i_stateful_write[alu] && 32'(i_stateful_dst[alu]) < N_W) begin
        hv.w[W_INDEX_W'(i_stateful_dst[alu])] = i_stateful_value[alu];
        written[FIRST_W+32'(W_INDEX_W'(i_stateful_dst[alu]))] = 1'b1;
      end else if (i_stateful_write[alu] && 32'(i_stateful_dst[alu]) > N_W &&
                   32'(i_stateful_dst[alu]) < N_WIDE && m_writable[m_dst[alu]]) begin
        hv.m[m_dst[alu]] = i_stateful_value[alu];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hv_r      <= hv;
    written_r <= written;
  end

  assign o_hv      = hv_r;
  assign o_written = written_r;

endmodule
