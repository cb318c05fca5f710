// Deparser netlist in place of the RTL

module mns_deparser
  import mns_pkg::*;
  import mns_deparser_pkg::*;
#(
    parameter int N_OUTPUTS = 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  ahead_t                                 i_ahead,
    input  hv_t                                    i_hv,
    input  hv_side_t                               i_side,
    input  cfg_wr_t                                i_cfg,
    input  scrub_req_t                             i_scrub,
    output scrub_rsp_t                             o_scrub,
    output logic                                   o_hc_rd_en,
    output hc_slot_t                               o_hc_rd_slot,
    input  logic          [          WINDOW_W-1:0] i_hc_window,
    input  parse_record_t                          i_hc_record,
    output logic                                   o_header_valid,
    output logic                                   o_header_release,
    output logic          [HEADER_MAX_BYTES*8-1:0] o_header_data,
    output logic          [      HEADER_LEN_W-1:0] o_header_len,
    output hv_side_t                               o_header_side,
    output port_t                                  o_header_port,
    output drop_ev_t                               o_drop_event,
    output ecc_ev_t                                o_ecc,
    output logic                                   o_init_done
);

  // Connect every port by its own name. The netlist's flattened vectors have
  // the widths of the RTL's packed types.
  mns_deparser_netlist u_netlist (.*);

endmodule
