// Interrupts and ECC logging

module mns_cfg_irq
  import mns_pkg::*;
  import mns_cfg_pkg::*;
#(
    parameter int N_ECC_SOURCES = 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  ecc_ev_t    [N_ECC_SOURCES-1:0] i_ecc,
    input  logic       [    N_MODULES-1:0] i_commit_done,
    input  logic                           i_mgmt_error,
    input  logic                           i_sync,
    input  logic                           i_scrub_corrected,
    input  logic                           i_scrub_double,
    input  module_id_t                     i_scrub_module,
    input  logic                           i_scrub_pass,
    input  logic       [        N_IRQ-1:0] i_irq_status_clear,
    input  logic                           i_irq_enable_write,
    input  logic       [        N_IRQ-1:0] i_irq_enable_data,
    input  logic       [    N_MODULES-1:0] i_commit_done_clear,
    input  logic       [    N_MODULES-1:0] i_ecc_double_clear,
    output logic       [        N_IRQ-1:0] o_irq_status,
    output logic       [        N_IRQ-1:0] o_irq_enable,
    output logic       [    N_MODULES-1:0] o_commit_done_flags,
    output logic       [    N_MODULES-1:0] o_ecc_double_flags,
    output logic       [             31:0] o_ecc_corrected_count,
    output ecc_log_t                       o_ecc_log,
    output logic                           o_irq
);

  localparam int SOURCE_COUNT_W = $clog2(N_ECC_SOURCES + 2);

  ecc_ev_t  [ N_ECC_SOURCES-1:0] ecc_r;
  logic     [ N_ECC_SOURCES-1:0] ecc_valid_r;
  logic     [SOURCE_COUNT_W-1:0] corrected;
  logic     [     N_MODULES-1:0] double_modules;
  logic                          any_double;
  logic                          any_corrected;
  ecc_log_t                      first_double;
  logic     [         N_IRQ-1:0] cause;

  logic     [         N_IRQ-1:0] irq_status_r;
  logic     [         N_IRQ-1:0] irq_enable_r;
  logic     [     N_MODULES-1:0] commit_done_r;
  logic     [     N_MODULES-1:0] ecc_double_r;
  logic     [              31:0] corrected_count_r;
  ecc_log_t                      ecc_log_r;
  logic                          irq_r;

  // Register ECC reports, leaving stateful scrub results to the scrubber
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_valid_r <= '0;
    end else begin
      for (int source = 0; source < N_ECC_SOURCES; source++) begin
        ecc_valid_r[source] <= (i_ecc[source].single_bit || i_ecc[source].double_bit) &&
            !ecc_is_stateful_scrub(i_ecc[source].module_valid, i_ecc[source].ram);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ecc_r <= i_ecc;
  end

  // Count corrections and collect double-bit modules
  always_comb begin
    corrected      = '0;
    double_modules = '0;
    any_double     = 1'b0;
    first_double   = '0;
    for (int source = N_ECC_SOURCES - 1; source >= 0; source--) begin
      if (ecc_valid_r[source] && ecc_r[source].double_bit) begin
        any_double                = 1'b1;
        first_double.valid        = 1'b1;
        first_double.module_valid = ecc_r[source].module_valid;
        first_double.module_id    = ecc_r[source].module_id;
        first_double.ram          = ecc_r[source].ram;
        first_double.row          = ecc_r[source].row;
        if (ecc_r[source].module_valid &&
            ecc_r[source].module_id <= module_id_t'(OPERATOR_MODULE)) begin
          double_modules[module_index_t'(ecc_r[source].module_id)] = 1'b1;
        end
      end else if (ecc_valid_r[source]) begin
        corrected = corrected + 1'b1;
      end
    end

    // Scrubber results, the owner already found
    if (i_scrub_corrected) begin
      corrected = corrected + 1'b1;
    end
    if (i_scrub_double && i_scrub_module <= module_id_t'(OPERATOR_MODULE)) begin
      double_modules[module_index_t'(i_scrub_module)] = 1'b1;
    end
  end

  assign any_corrected = corrected != '0;

  // Collect interrupt causes
  always_comb begin
    cause                    = '0;
    cause[IRQ_COMMIT_DONE]   = i_commit_done != '0;
    cause[IRQ_ECC_DOUBLE]    = any_double || i_scrub_double;
    cause[IRQ_ECC_CORRECTED] = any_corrected;
    cause[IRQ_MGMT_ERROR]    = i_mgmt_error;
    cause[IRQ_SYNC]          = i_sync;
    cause[IRQ_SCRUB_PASS]    = i_scrub_pass;
  end

  // Update flags, a new event wins over a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r      <= '0;
      irq_enable_r      <= '0;
      commit_done_r     <= '0;
      ecc_double_r      <= '0;
      corrected_count_r <= '0;
      ecc_log_r         <= '0;
      irq_r             <= 1'b0;
    end else begin
      irq_status_r      <= (irq_status_r & ~i_irq_status_clear) | cause;
      commit_done_r     <= (commit_done_r & ~i_commit_done_clear) | i_commit_done;
      ecc_double_r      <= (ecc_double_r & ~i_ecc_double_clear) | double_modules;
      corrected_count_r <= corrected_count_r + 32'(corrected);
      if (any_double) begin
        ecc_log_r <= first_double;
      end
      if (i_irq_enable_write) begin
        irq_enable_r <= i_irq_enable_data;
      end
      irq_r <= (irq_status_r & irq_enable_r) != '0;
    end
  end

  assign o_irq_status          = irq_status_r;
  assign o_irq_enable          = irq_enable_r;
  assign o_commit_done_flags   = commit_done_r;
  assign o_ecc_double_flags    = ecc_double_r;
  assign o_ecc_corrected_count = corrected_count_r;
  assign o_ecc_log             = ecc_log_r;
  assign o_irq                 = irq_r;

`ifndef SYNTHESIS
  // Skip the cycle after a reset, whose past lies in the reset
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_irq == ($past(
      irq_status_r & irq_enable_r
  ) != '0));
  a_status_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> $past(
      irq_status_r & ~i_irq_status_clear
  ) == ($past(
      irq_status_r & ~i_irq_status_clear
  ) & irq_status_r));
`endif

endmodule
