// Minas-RMT switch build

module mns_switch_top
  import mns_pkg::*;
  import mns_switch_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Receive ports
    input  logic [           SWITCH_PORTS-1:0] i_rx_tvalid,
    output logic [           SWITCH_PORTS-1:0] o_rx_tready,
    input  logic [    SWITCH_PORTS*BEAT_W-1:0] i_rx_tdata,
    input  logic [SWITCH_PORTS*BEAT_BYTES-1:0] i_rx_tkeep,
    input  logic [           SWITCH_PORTS-1:0] i_rx_tlast,
    input  logic [    SWITCH_PORTS*USER_W-1:0] i_rx_tuser,
    // Transmit ports
    output logic [           SWITCH_PORTS-1:0] o_tx_tvalid,
    input  logic [           SWITCH_PORTS-1:0] i_tx_tready,
    output logic [    SWITCH_PORTS*BEAT_W-1:0] o_tx_tdata,
    output logic [SWITCH_PORTS*BEAT_BYTES-1:0] o_tx_tkeep,
    output logic [           SWITCH_PORTS-1:0] o_tx_tlast,
    output logic [           SWITCH_PORTS-1:0] o_tx_tuser,
    output logic [  SWITCH_PORTS*MODULE_W-1:0] o_tx_tdest,
    // Management stream
    input  logic                               i_mgmt_tvalid,
    output logic                               o_mgmt_tready,
    input  logic [                       63:0] i_mgmt_tdata,
    input  logic                               i_mgmt_tlast,
    input  logic                               i_mgmt_tuser,
    // AXI4-Lite
    input  logic                               i_axil_awvalid,
    output logic                               o_axil_awready,
    input  logic [                       15:0] i_axil_awaddr,
    input  logic [                        2:0] i_axil_awprot,
    input  logic                               i_axil_wvalid,
    output logic                               o_axil_wready,
    input  logic [                       31:0] i_axil_wdata,
    input  logic [                        3:0] i_axil_wstrb,
    output logic                               o_axil_bvalid,
    input  logic                               i_axil_bready,
    output logic [                        1:0] o_axil_bresp,
    input  logic                               i_axil_arvalid,
    output logic                               o_axil_arready,
    input  logic [                       15:0] i_axil_araddr,
    input  logic [                        2:0] i_axil_arprot,
    output logic                               o_axil_rvalid,
    input  logic                               i_axil_rready,
    output logic [                       31:0] o_axil_rdata,
    output logic [                        1:0] o_axil_rresp,
    output logic                               o_irq
);

  rx_word_t rx_word;
  rx_head_t rx_next_head;
  logic     init_done;
  logic     credit_ready_unused;

  // Port stage
  mns_switch_port u_port (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_done(init_done),
      .i_rx_tvalid(i_rx_tvalid),
      .o_rx_tready(o_rx_tready),
      .i_rx_tdata (i_rx_tdata),
      .i_rx_tkeep (i_rx_tkeep),
      .i_rx_tlast (i_rx_tlast),
      .i_rx_tuser (i_rx_tuser),
      .o_word     (rx_word),
      .o_next_head(rx_next_head)
  );

  // Core, with no host credits on the switch build
  mns_core #(
      .N_PORTS  (SWITCH_PORTS),
      .N_OUTPUTS(SWITCH_PORTS),
      .OUT_BYTES(BEAT_BYTES)
  ) u_core (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_word        (rx_word),
      .i_next_head   (rx_next_head),
      .o_init_done   (init_done),
      .o_tx_tvalid   (o_tx_tvalid),
      .i_tx_tready   (i_tx_tready),
      .o_tx_tdata    (o_tx_tdata),
      .o_tx_tkeep    (o_tx_tkeep),
      .o_tx_tlast    (o_tx_tlast),
      .o_tx_tuser    (o_tx_tuser),
      .o_tx_tdest    (o_tx_tdest),
      .i_credit_valid(1'b0),
      .o_credit_ready(credit_ready_unused),
      .i_credit_queue('0),
      .i_credit_count('0),
      .i_mgmt_tvalid (i_mgmt_tvalid),
      .o_mgmt_tready (o_mgmt_tready),
      .i_mgmt_tdata  (i_mgmt_tdata),
      .i_mgmt_tlast  (i_mgmt_tlast),
      .i_mgmt_tuser  (i_mgmt_tuser),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_irq         (o_irq)
  );

endmodule
