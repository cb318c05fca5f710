// Egress netlist in place of the RTL

module mns_egress
  import mns_pkg::*;
  import mns_egress_pkg::*;
#(
    parameter int N_OUTPUTS = 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_init_done,
    input  cfg_wr_t                      i_cfg,
    // Enqueue from the header writer
    input  logic                         i_enq_valid,
    input  enq_t                         i_enq,
    // Host credits, NIC build only
    input  logic                         i_credit_valid,
    output logic                         o_credit_ready,
    input  module_id_t                   i_credit_queue,
    input  logic         [         15:0] i_credit_count,
    input  logic         [N_MODULES-1:0] i_drop_mode,
    // Buffer read port 0, header cell 0
    output logic                         o_read_valid,
    output cell_t                        o_read_cell,
    output logic                         o_read_release,
    output module_id_t                   o_read_module,
    input  logic                         i_read_ready,
    input  logic                         i_read_data_valid,
    input  logic         [   CELL_W-1:0] i_read_data,
    input  cell_count_t  [N_MODULES-1:0] i_module_usage,
    // Egress maintenance slots
    input  logic                         i_egress_maint_valid,
    input  maint_t                       i_egress_maint,
    output logic                         o_egress_maint_ready,
    // Launch into the egress parser
    output ahead_t                       o_ahead,
    output logic         [ WINDOW_W-1:0] o_window,
    output window_len_t                  o_window_len,
    output hv_side_t                     o_side,
    output egress_meta_t                 o_meta,
    // Landing
    input  land_ev_t                     i_land,
    input  logic         [N_OUTPUTS-1:0] i_slot_free,
    output logic                         o_init_done
);

  // Connect every port by its own name. The netlist's flattened vectors have
  // the widths of the RTL's packed types.
  mns_egress_netlist u_netlist (.*);

endmodule
