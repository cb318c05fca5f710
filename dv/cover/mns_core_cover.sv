// Core cover points

module mns_core_cover
  import mns_pkg::*;
#(
    parameter int N_OUTPUTS     = 1,
    parameter int N_ECC_SOURCES = N_STAGES + 3
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input drop_ev_t                           i_ingress_drop,
    input drop_ev_t                           i_pipe_drop,
    input logic          [     N_MODULES-1:0] i_active_bank,
    input logic          [     N_MODULES-1:0] i_drop_mode,
    input hv_side_t      [        N_STAGES:0] i_side,
    input logic          [    2*N_STAGES-1:0] i_stateful_use,
    input ecc_ev_t       [ N_ECC_SOURCES-1:0] i_ecc,
    input logic                               i_admit_valid,
    input admit_result_t                      i_admit_result,
    input logic          [     N_OUTPUTS-1:0] i_tx_tvalid,
    input logic          [     N_OUTPUTS-1:0] i_tx_tready,
    input logic                               i_credit_valid,
    input logic                               i_credit_ready,
    input logic                               i_maint_valid,
    input logic                               i_maint_ready,
    input maint_t                             i_maint,
    input scrub_rsp_t                         i_scrub_rsp,
    input logic                               i_axil_arvalid,
    input logic                               i_axil_arready,
    input logic                               i_axil_awvalid,
    input logic                               i_axil_awready,
    input logic                               i_mgmt_tvalid,
    input logic                               i_mgmt_tready
);

  logic [N_DROP_REASONS-1:0] drop_seen;
  logic [     N_MODULES-1:0] active_bank_r;
  logic [     N_MODULES-1:0] flipped;
  logic                      commit_in_flight;
  logic                      live;
  logic                      live_r;
  logic                      ecc_single;
  logic                      ecc_double;
  logic                      reset_seen_r;
  logic                      running_r;
  logic                      first_cycle_r;
  logic                      mgmt_ready_seen_r;
  logic                      credit_ready_seen_r;

  // Decode the drop events of both sources
  always_comb begin
    drop_seen = '0;
    if (i_ingress_drop.valid) begin
      drop_seen[i_ingress_drop.reason] = 1'b1;
    end
    if (i_pipe_drop.valid) begin
      drop_seen[i_pipe_drop.reason] = 1'b1;
    end
  end

  // Find a bank flip while the module has packets in the stages
  always_ff @(posedge i_clk) begin
    active_bank_r <= i_active_bank;
  end

  assign flipped = i_active_bank ^ active_bank_r;

  always_comb begin
    commit_in_flight = 1'b0;
    live = 1'b0;
    for (int stage = 1; stage <= N_STAGES; stage++) begin
      if (i_side[stage].valid) begin
        live = 1'b1;
        if (int'(i_side[stage].module_id) < N_MODULES && flipped[i_side[stage].module_id]) begin
          commit_in_flight = 1'b1;
        end
      end
    end
  end

  // Merge the error events of every RAM source
  always_comb begin
    ecc_single = 1'b0;
    ecc_double = 1'b0;
    for (int source = 0; source < N_ECC_SOURCES; source++) begin
      ecc_single |= i_ecc[source].single_bit;
      ecc_double |= i_ecc[source].double_bit;
    end
  end

  // The flops start from random values, so the reset covers count only
  // after the first reset has been seen, which an initial value marks.
  initial reset_seen_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
    running_r     <= i_rst_n;
    live_r        <= live;
    first_cycle_r <= reset_seen_r && !i_rst_n;
  end

  // Mark each stream's first ready cycle after reset, which comes after
  // INIT_DONE because both streams stay closed during the sweep.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      mgmt_ready_seen_r   <= 1'b0;
      credit_ready_seen_r <= 1'b0;
    end else begin
      mgmt_ready_seen_r   <= mgmt_ready_seen_r || i_mgmt_tready;
      credit_ready_seen_r <= credit_ready_seen_r || i_credit_ready;
    end
  end

  // Drop reasons
  c_drop_unclassified :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_UNCLASSIFIED]);
  c_drop_module_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_MODULE_DISABLED]);
  c_drop_module_reload :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_MODULE_RELOAD]);
  c_drop_reserved_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_RESERVED_PORT]);
  c_drop_mac_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_MAC_ERROR]);
  c_drop_runt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_RUNT]);
  c_drop_oversize :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_OVERSIZE]);
  c_drop_pps_policer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_PPS_POLICER]);
  c_drop_bps_policer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_BPS_POLICER]);
  c_drop_buffer_quota :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_BUFFER_QUOTA]);
  c_drop_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_BUFFER_FULL]);
  c_drop_parse_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_PARSE_ERROR]);
  c_drop_partition :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_PARTITION]);
  c_drop_stateful_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_STATEFUL_RANGE]);
  c_drop_ecc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_ECC]);
  c_drop_program :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_PROGRAM]);
  c_drop_invalid_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_seen[DROP_INVALID_PORT]);

  // Both stateful ALUs of every stage
  c_stage0_alu0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[0]);
  c_stage0_alu1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[1]);
  c_stage1_alu0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[2]);
  c_stage1_alu1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[3]);
  c_stage2_alu0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[4]);
  c_stage2_alu1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[5]);
  c_stage3_alu0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[6]);
  c_stage3_alu1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[7]);
  c_stage4_alu0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[8]);
  c_stage4_alu1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[9]);
  c_stage5_alu0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[10]);
  c_stage5_alu1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[11]);
  c_stage6_alu0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[12]);
  c_stage6_alu1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[13]);
  c_stage7_alu0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[14]);
  c_stage7_alu1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stateful_use[15]);

  // Commit and drop mode
  c_commit_with_packets_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_in_flight);
  c_drop_mode_on : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_mode != '0);

  // Buffer admission
  c_admit_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_admit_valid && i_admit_result == ADMIT_OK);
  c_admit_quota :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_admit_valid && i_admit_result == ADMIT_QUOTA);
  c_admit_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_admit_valid && i_admit_result == ADMIT_FULL);

  // Egress backpressure and credits
  c_tx_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_tx_tvalid & ~i_tx_tready) != '0);
  c_credit_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_credit_valid && i_credit_ready);

  // Maintenance slots and SECDED
  c_maint_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_valid && i_maint_ready && i_maint.op == MAINT_WRITE);
  c_maint_scrub :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_valid && i_maint_ready && i_maint.op == MAINT_SCRUB);
  c_ecc_single_bit : cover property (@(posedge i_clk) disable iff (!i_rst_n) ecc_single);
  c_ecc_double_bit : cover property (@(posedge i_clk) disable iff (!i_rst_n) ecc_double);
  c_scrub_single_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_scrub_rsp.valid && i_scrub_rsp.single_bit);
  c_scrub_double_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_scrub_rsp.valid && i_scrub_rsp.double_bit);

  // Reset in mid-traffic and a transfer in the first cycle each port is ready
  c_reset_with_packets_in_flight :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && running_r && live_r);
  c_first_cycle_axil_read :
  cover property (@(posedge i_clk) i_rst_n && first_cycle_r && i_axil_arvalid && i_axil_arready);
  c_first_cycle_axil_write :
  cover property (@(posedge i_clk) i_rst_n && first_cycle_r && i_axil_awvalid && i_axil_awready);
  c_first_cycle_management :
  cover property (@(posedge i_clk)
      i_rst_n && reset_seen_r && !mgmt_ready_seen_r && i_mgmt_tvalid && i_mgmt_tready);
  c_first_cycle_credit :
  cover property (@(posedge i_clk)
      i_rst_n && reset_seen_r && !credit_ready_seen_r && i_credit_valid && i_credit_ready);

endmodule
