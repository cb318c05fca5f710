// Configuration controller netlist in place of the RTL

module mns_cfg
  import mns_pkg::*;
  import mns_cfg_pkg::*;
#(
    parameter int N_ECC_SOURCES  = 1,
    parameter int N_INIT_SOURCES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Management stream
    input  logic                     i_mgmt_tvalid,
    output logic                     o_mgmt_tready,
    input  logic [RECORD_WORD_W-1:0] i_mgmt_tdata,
    input  logic                     i_mgmt_tlast,
    input  logic                     i_mgmt_tuser,

    // AXI4-Lite slave
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic                   o_irq,

    // Configuration outputs
    output cfg_wr_t                    o_cfg,
    output logic       [N_MODULES-1:0] o_active_bank,
    output logic       [N_MODULES-1:0] o_drop_mode,
    output logic                       o_maint_valid,
    output maint_t                     o_maint,
    input  logic                       i_maint_ready,
    output scrub_req_t                 o_scrub_req,
    input  scrub_rsp_t                 i_scrub_rsp,

    // Events and status from the units
    input  count_ev_t                        i_rx_event,
    input  count_ev_t                        i_tx_event,
    input  drop_ev_t                         i_drop_event_ingress,
    input  drop_ev_t                         i_drop_event_pipe,
    input  ecc_ev_t     [ N_ECC_SOURCES-1:0] i_ecc,
    input  logic        [N_INIT_SOURCES-1:0] i_unit_init_done,
    output logic                             o_init_done,
    input  cell_count_t                      i_buffer_free_cells,
    input  cell_count_t                      i_buffer_reserved_cells,
    input  cell_count_t                      i_buffer_held_cells
);

  // Connect every port by its own name. The netlist's flattened vectors have
  // the widths of the RTL's packed types.
  mns_cfg_netlist u_netlist (.*);

endmodule
