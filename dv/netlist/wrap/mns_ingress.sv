// Ingress netlist in place of the RTL

module mns_ingress
  import mns_pkg::*;
  import mns_ingress_pkg::*;
#(
    parameter int N_PORTS = 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  rx_word_t                         i_word,
    input  rx_head_t                         i_next_head,
    input  cfg_wr_t                          i_cfg,
    input  scrub_req_t                       i_scrub,
    output scrub_rsp_t                       o_scrub,
    input  logic          [   N_MODULES-1:0] i_active_bank,
    input  logic          [   N_MODULES-1:0] i_drop_mode,
    // Maintenance slots
    input  logic                             i_maint_valid,
    input  maint_t                           i_maint,
    output logic                             o_maint_ready,
    // Parser
    output ahead_t                           o_ahead,
    output logic          [    WINDOW_W-1:0] o_window,
    output window_len_t                      o_window_len,
    output hv_side_t                         o_side,
    // Buffer admission
    output logic                             o_admit_valid,
    output module_id_t                       o_admit_module,
    output cell_count_t                      o_admit_cells,
    output port_t                            o_admit_port,
    input  admit_result_t                    i_admit_result,
    // Buffer payload
    output logic                             o_payload_valid,
    output port_t                            o_payload_port,
    output logic          [      WORD_W-1:0] o_payload_data,
    output logic          [WORD_COUNT_W-1:0] o_payload_bytes,
    output logic                             o_payload_last,
    // Buffer end of packet
    output logic                             o_end_valid,
    output port_t                            o_end_port,
    output module_id_t                       o_end_module,
    output logic                             o_end_keep,
    input  cell_t                            i_end_payload_head,
    input  logic          [             5:0] i_end_payload_cells,
    // Events
    output count_ev_t                        o_rx_event,
    output drop_ev_t                         o_drop_event,
    output ecc_ev_t                          o_ecc,
    output logic                             o_init_done
);

  // Connect every port by its own name. The netlist's flattened vectors have
  // the widths of the RTL's packed types.
  mns_ingress_netlist u_netlist (.*);

endmodule
