// Stage netlist in place of one stage's RTL

module mns_stage
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int STAGE_ID = 0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  ahead_t     i_ahead,
    input  hv_t        i_hv,
    input  hv_side_t   i_side,
    input  cfg_wr_t    i_cfg,
    input  scrub_req_t i_scrub,
    output scrub_rsp_t o_scrub,
    output ahead_t     o_ahead,
    output hv_t        o_hv,
    output hv_side_t   o_side,
    output ecc_ev_t    o_ecc,
    output logic       o_init_done
);

  // The netlist of make synth has the default STAGE_ID built in, so it takes
  // that one instance, and the other stages keep their RTL
  localparam int NETLIST_STAGE_ID = 0;

  // Connect every port by its own name
  if (STAGE_ID == NETLIST_STAGE_ID) begin : g_netlist
    mns_stage_netlist u_netlist (.*);
  end else begin : g_rtl
    mns_stage_rtl #(.STAGE_ID(STAGE_ID)) u_rtl (.*);
  end

endmodule
