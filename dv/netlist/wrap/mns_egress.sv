// Egress netlist in place of the RTL

module mns_egress
  import mns_pkg::*;
  import mns_egress_pkg::*;
#(
    parameter int N_OUTPUTS = 1,
    parameter int OUT_BYTES = 128
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_init_done,
    input  cfg_wr_t                                i_cfg,
    // Enqueue from the header writer
    input  logic                                   i_enq_valid,
    input  enq_t                                   i_enq,
    // Buffer read port
    output logic                                   o_read_valid,
    output cell_t                                  o_read_cell,
    output logic                                   o_read_release,
    output module_id_t                             o_read_module,
    input  logic                                   i_read_ready,
    input  logic                                   i_read_data_valid,
    input  logic       [               CELL_W-1:0] i_read_data,
    input  cell_t                                  i_read_next,
    // Transmit streams
    output logic       [            N_OUTPUTS-1:0] o_tx_tvalid,
    input  logic       [            N_OUTPUTS-1:0] i_tx_tready,
    output logic       [N_OUTPUTS*OUT_BYTES*8-1:0] o_tx_tdata,
    output logic       [  N_OUTPUTS*OUT_BYTES-1:0] o_tx_tkeep,
    output logic       [            N_OUTPUTS-1:0] o_tx_tlast,
    output logic       [   N_OUTPUTS*MODULE_W-1:0] o_tx_tdest,
    // Host credits, NIC build only
    input  logic                                   i_credit_valid,
    output logic                                   o_credit_ready,
    input  module_id_t                             i_credit_queue,
    input  logic       [                     15:0] i_credit_count,
    output count_ev_t                              o_tx_event,
    output logic                                   o_init_done
);

  // Connect every port by its own name. The netlist's flattened vectors have
  // the widths of the RTL's packed types.
  mns_egress_netlist u_netlist (.*);

endmodule
