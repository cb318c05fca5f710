// Parser netlist in place of the RTL

module mns_parser
  import mns_pkg::*;
  import mns_parser_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  ahead_t                       i_ahead,
    input  logic          [WINDOW_W-1:0] i_window,
    input  hv_side_t                     i_side,
    output ahead_t                       o_ahead,
    output hv_t                          o_hv,
    output hv_side_t                     o_side,
    output logic                         o_hc_wr_en,
    output hc_slot_t                     o_hc_wr_slot,
    output logic          [WINDOW_W-1:0] o_hc_wr_window,
    output parse_record_t                o_hc_wr_record,
    input  cfg_wr_t                      i_cfg,
    input  scrub_req_t                   i_scrub,
    output scrub_rsp_t                   o_scrub,
    output ecc_ev_t                      o_ecc,
    output logic                         o_init_done
);

  // Connect every port by its own name. The netlist's flattened vectors have
  // the widths of the RTL's packed types.
  mns_parser_netlist u_netlist (.*);

endmodule
