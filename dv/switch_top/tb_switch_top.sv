// Switch top testbench wrapper

module tb_switch_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         rx0_tvalid,
    output logic         rx0_tready,
    input  logic [255:0] rx0_tdata,
    input  logic [ 31:0] rx0_tkeep,
    input  logic         rx0_tlast,
    input  logic [  1:0] rx0_tuser,
    input  logic         rx1_tvalid,
    output logic         rx1_tready,
    input  logic [255:0] rx1_tdata,
    input  logic [ 31:0] rx1_tkeep,
    input  logic         rx1_tlast,
    input  logic [  1:0] rx1_tuser,
    input  logic         rx2_tvalid,
    output logic         rx2_tready,
    input  logic [255:0] rx2_tdata,
    input  logic [ 31:0] rx2_tkeep,
    input  logic         rx2_tlast,
    input  logic [  1:0] rx2_tuser,
    input  logic         rx3_tvalid,
    output logic         rx3_tready,
    input  logic [255:0] rx3_tdata,
    input  logic [ 31:0] rx3_tkeep,
    input  logic         rx3_tlast,
    input  logic [  1:0] rx3_tuser,
    output logic         tx0_tvalid,
    input  logic         tx0_tready,
    output logic [255:0] tx0_tdata,
    output logic [ 31:0] tx0_tkeep,
    output logic         tx0_tlast,
    output logic         tx0_tuser,
    output logic [  5:0] tx0_tdest,
    output logic         tx1_tvalid,
    input  logic         tx1_tready,
    output logic [255:0] tx1_tdata,
    output logic [ 31:0] tx1_tkeep,
    output logic         tx1_tlast,
    output logic         tx1_tuser,
    output logic [  5:0] tx1_tdest,
    output logic         tx2_tvalid,
    input  logic         tx2_tready,
    output logic [255:0] tx2_tdata,
    output logic [ 31:0] tx2_tkeep,
    output logic         tx2_tlast,
    output logic         tx2_tuser,
    output logic [  5:0] tx2_tdest,
    output logic         tx3_tvalid,
    input  logic         tx3_tready,
    output logic [255:0] tx3_tdata,
    output logic [ 31:0] tx3_tkeep,
    output logic         tx3_tlast,
    output logic         tx3_tuser,
    output logic [  5:0] tx3_tdest,
    input  logic         mgmt_tvalid,
    output logic         mgmt_tready,
    input  logic [ 63:0] mgmt_tdata,
    input  logic         mgmt_tlast,
    input  logic         mgmt_tuser,
    input  logic         axil_awvalid,
    output logic         axil_awready,
    input  logic [ 15:0] axil_awaddr,
    input  logic [  2:0] axil_awprot,
    input  logic         axil_wvalid,
    output logic         axil_wready,
    input  logic [ 31:0] axil_wdata,
    input  logic [  3:0] axil_wstrb,
    output logic         axil_bvalid,
    input  logic         axil_bready,
    output logic [  1:0] axil_bresp,
    input  logic         axil_arvalid,
    output logic         axil_arready,
    input  logic [ 15:0] axil_araddr,
    input  logic [  2:0] axil_arprot,
    output logic         axil_rvalid,
    input  logic         axil_rready,
    output logic [ 31:0] axil_rdata,
    output logic [  1:0] axil_rresp,
    output logic         irq
);

  logic [   3:0] rx_tvalid;
  logic [   3:0] rx_tready;
  logic [1023:0] rx_tdata;
  logic [ 127:0] rx_tkeep;
  logic [   3:0] rx_tlast;
  logic [   7:0] rx_tuser;
  logic [   3:0] tx_tvalid;
  logic [   3:0] tx_tready;
  logic [1023:0] tx_tdata;
  logic [ 127:0] tx_tkeep;
  logic [   3:0] tx_tlast;
  logic [   3:0] tx_tuser;
  logic [  23:0] tx_tdest;

  // Pack the receive ports, port p in the p-th lane
  assign rx_tvalid  = {rx3_tvalid, rx2_tvalid, rx1_tvalid, rx0_tvalid};
  assign rx_tdata   = {rx3_tdata, rx2_tdata, rx1_tdata, rx0_tdata};
  assign rx_tkeep   = {rx3_tkeep, rx2_tkeep, rx1_tkeep, rx0_tkeep};
  assign rx_tlast   = {rx3_tlast, rx2_tlast, rx1_tlast, rx0_tlast};
  assign rx_tuser   = {rx3_tuser, rx2_tuser, rx1_tuser, rx0_tuser};
  assign rx0_tready = rx_tready[0];
  assign rx1_tready = rx_tready[1];
  assign rx2_tready = rx_tready[2];
  assign rx3_tready = rx_tready[3];

  // Unpack the transmit ports
  assign tx_tready  = {tx3_tready, tx2_tready, tx1_tready, tx0_tready};
  assign tx0_tvalid = tx_tvalid[0];
  assign tx1_tvalid = tx_tvalid[1];
  assign tx2_tvalid = tx_tvalid[2];
  assign tx3_tvalid = tx_tvalid[3];
  assign tx0_tdata  = tx_tdata[255:0];
  assign tx1_tdata  = tx_tdata[511:256];
  assign tx2_tdata  = tx_tdata[767:512];
  assign tx3_tdata  = tx_tdata[1023:768];
  assign tx0_tkeep  = tx_tkeep[31:0];
  assign tx1_tkeep  = tx_tkeep[63:32];
  assign tx2_tkeep  = tx_tkeep[95:64];
  assign tx3_tkeep  = tx_tkeep[127:96];
  assign tx0_tlast  = tx_tlast[0];
  assign tx1_tlast  = tx_tlast[1];
  assign tx2_tlast  = tx_tlast[2];
  assign tx3_tlast  = tx_tlast[3];
  assign tx0_tuser  = tx_tuser[0];
  assign tx1_tuser  = tx_tuser[1];
  assign tx2_tuser  = tx_tuser[2];
  assign tx3_tuser  = tx_tuser[3];
  assign tx0_tdest  = tx_tdest[5:0];
  assign tx1_tdest  = tx_tdest[11:6];
  assign tx2_tdest  = tx_tdest[17:12];
  assign tx3_tdest  = tx_tdest[23:18];

  mns_switch_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_tvalid   (rx_tvalid),
      .o_rx_tready   (rx_tready),
      .i_rx_tdata    (rx_tdata),
      .i_rx_tkeep    (rx_tkeep),
      .i_rx_tlast    (rx_tlast),
      .i_rx_tuser    (rx_tuser),
      .o_tx_tvalid   (tx_tvalid),
      .i_tx_tready   (tx_tready),
      .o_tx_tdata    (tx_tdata),
      .o_tx_tkeep    (tx_tkeep),
      .o_tx_tlast    (tx_tlast),
      .o_tx_tuser    (tx_tuser),
      .o_tx_tdest    (tx_tdest),
      .i_mgmt_tvalid (mgmt_tvalid),
      .o_mgmt_tready (mgmt_tready),
      .i_mgmt_tdata  (mgmt_tdata),
      .i_mgmt_tlast  (mgmt_tlast),
      .i_mgmt_tuser  (mgmt_tuser),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (axil_awprot),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (axil_arprot),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_irq         (irq)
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
