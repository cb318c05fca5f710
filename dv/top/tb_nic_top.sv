// NIC top testbench wrapper

module tb_nic_top (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          rx_tvalid,
    output logic          rx_tready,
    input  logic [1023:0] rx_tdata,
    input  logic [ 127:0] rx_tkeep,
    input  logic          rx_tlast,
    input  logic [   1:0] rx_tuser,
    output logic          tx_tvalid,
    input  logic          tx_tready,
    output logic [1023:0] tx_tdata,
    output logic [ 127:0] tx_tkeep,
    output logic          tx_tlast,
    output logic          tx_tuser,
    output logic [   5:0] tx_tdest,
    input  logic          credit_tvalid,
    output logic          credit_tready,
    input  logic [  31:0] credit_tdata,
    input  logic          mgmt_tvalid,
    output logic          mgmt_tready,
    input  logic [  63:0] mgmt_tdata,
    input  logic          mgmt_tlast,
    input  logic          mgmt_tuser,
    input  logic          axil_awvalid,
    output logic          axil_awready,
    input  logic [  15:0] axil_awaddr,
    input  logic [   2:0] axil_awprot,
    input  logic          axil_wvalid,
    output logic          axil_wready,
    input  logic [  31:0] axil_wdata,
    input  logic [   3:0] axil_wstrb,
    output logic          axil_bvalid,
    input  logic          axil_bready,
    output logic [   1:0] axil_bresp,
    input  logic          axil_arvalid,
    output logic          axil_arready,
    input  logic [  15:0] axil_araddr,
    input  logic [   2:0] axil_arprot,
    output logic          axil_rvalid,
    input  logic          axil_rready,
    output logic [  31:0] axil_rdata,
    output logic [   1:0] axil_rresp,
    output logic          irq
);

  mns_nic_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rx_tvalid    (rx_tvalid),
      .o_rx_tready    (rx_tready),
      .i_rx_tdata     (rx_tdata),
      .i_rx_tkeep     (rx_tkeep),
      .i_rx_tlast     (rx_tlast),
      .i_rx_tuser     (rx_tuser),
      .o_tx_tvalid    (tx_tvalid),
      .i_tx_tready    (tx_tready),
      .o_tx_tdata     (tx_tdata),
      .o_tx_tkeep     (tx_tkeep),
      .o_tx_tlast     (tx_tlast),
      .o_tx_tuser     (tx_tuser),
      .o_tx_tdest     (tx_tdest),
      .i_credit_tvalid(credit_tvalid),
      .o_credit_tready(credit_tready),
      .i_credit_tdata (credit_tdata),
      .i_mgmt_tvalid  (mgmt_tvalid),
      .o_mgmt_tready  (mgmt_tready),
      .i_mgmt_tdata   (mgmt_tdata),
      .i_mgmt_tlast   (mgmt_tlast),
      .i_mgmt_tuser   (mgmt_tuser),
      .i_axil_awvalid (axil_awvalid),
      .o_axil_awready (axil_awready),
      .i_axil_awaddr  (axil_awaddr),
      .i_axil_awprot  (axil_awprot),
      .i_axil_wvalid  (axil_wvalid),
      .o_axil_wready  (axil_wready),
      .i_axil_wdata   (axil_wdata),
      .i_axil_wstrb   (axil_wstrb),
      .o_axil_bvalid  (axil_bvalid),
      .i_axil_bready  (axil_bready),
      .o_axil_bresp   (axil_bresp),
      .i_axil_arvalid (axil_arvalid),
      .o_axil_arready (axil_arready),
      .i_axil_araddr  (axil_araddr),
      .i_axil_arprot  (axil_arprot),
      .o_axil_rvalid  (axil_rvalid),
      .i_axil_rready  (axil_rready),
      .o_axil_rdata   (axil_rdata),
      .o_axil_rresp   (axil_rresp),
      .o_irq          (irq)
  );

  // Egress launch probe: the sideband, metadata and window that enter the
  // egress parser, two cycles after the launch
  mns_pkg::hv_side_t              egress_side;
  mns_pkg::egress_meta_t          egress_meta;
  logic                           egress_launch;
  logic                  [   5:0] egress_module;
  logic                  [   1:0] egress_output;
  logic                           egress_credit;
  logic                           egress_drop;
  logic                  [  31:0] egress_delay;
  logic                  [  13:0] egress_usage;
  logic                  [2047:0] egress_window;

  assign egress_side   = u_dut.u_core.u_egress.o_side;
  assign egress_meta   = u_dut.u_core.u_egress.o_meta;
  assign egress_window = u_dut.u_core.u_egress.o_window;
  assign egress_launch = egress_side.valid;
  assign egress_module = egress_side.module_id;
  assign egress_output = egress_side.egress_desc.out_port;
  assign egress_credit = egress_side.egress_desc.credit_spent;
  assign egress_drop   = egress_side.drop;
  assign egress_delay  = egress_meta.delay;
  assign egress_usage  = 14'(egress_meta.usage);

endmodule
