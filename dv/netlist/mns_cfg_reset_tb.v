// Configuration controller netlist out of reset

`timescale 1ns / 1ps

module mns_cfg_reset_tb;

  localparam integer RUN_CYCLES = 2000;
  localparam integer ECC_W = 363;
  localparam integer INIT_W = 13;

  reg              clk;
  reg              rst_n;

  wire             mgmt_tready;
  wire             axil_awready;
  wire             axil_wready;
  wire             axil_bvalid;
  wire    [   1:0] axil_bresp;
  wire             axil_arready;
  wire             axil_rvalid;
  wire    [  31:0] axil_rdata;
  wire    [   1:0] axil_rresp;
  wire             irq;
  wire    [1060:0] cfg;
  wire    [  32:0] active_bank;
  wire    [  32:0] drop_mode;
  wire             maint_valid;
  wire    [  54:0] maint;
  wire    [  23:0] scrub_req;
  wire             init_done;

  wire    [  82:0] control;

  mns_cfg u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_mgmt_tvalid          (1'b0),
      .o_mgmt_tready          (mgmt_tready),
      .i_mgmt_tdata           (64'd0),
      .i_mgmt_tlast           (1'b0),
      .i_mgmt_tuser           (1'b0),
      .i_axil_awvalid         (1'b0),
      .o_axil_awready         (axil_awready),
      .i_axil_awaddr          (16'd0),
      .i_axil_awprot          (3'd0),
      .i_axil_wvalid          (1'b0),
      .o_axil_wready          (axil_wready),
      .i_axil_wdata           (32'd0),
      .i_axil_wstrb           (4'd0),
      .o_axil_bvalid          (axil_bvalid),
      .i_axil_bready          (1'b1),
      .o_axil_bresp           (axil_bresp),
      .i_axil_arvalid         (1'b0),
      .o_axil_arready         (axil_arready),
      .i_axil_araddr          (16'd0),
      .i_axil_arprot          (3'd0),
      .o_axil_rvalid          (axil_rvalid),
      .i_axil_rready          (1'b1),
      .o_axil_rdata           (axil_rdata),
      .o_axil_rresp           (axil_rresp),
      .o_irq                  (irq),
      .o_cfg                  (cfg),
      .o_active_bank          (active_bank),
      .o_drop_mode            (drop_mode),
      .o_maint_valid          (maint_valid),
      .o_maint                (maint),
      .i_maint_ready          (1'b1),
      .o_scrub_req            (scrub_req),
      .i_scrub_rsp            (131'd0),
      .i_rx_event             (21'd0),
      .i_tx_event             (21'd0),
      .i_drop_event_ingress   (12'd0),
      .i_drop_event_pipe      (12'd0),
      .i_ecc                  ({ECC_W{1'b0}}),
      .i_unit_init_done       ({INIT_W{1'b1}}),
      .o_init_done            (init_done),
      .i_buffer_free_cells    (14'd0),
      .i_buffer_reserved_cells(14'd0),
      .i_buffer_held_cells    (14'd0)
  );

  // Valid, ready and response outputs, the bank and mode of every module,
  // and the maintenance opcode in the top two bits of its slot
  assign control = {
    mgmt_tready,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_bresp,
    axil_arready,
    axil_rvalid,
    axil_rresp,
    irq,
    cfg[1060],
    maint_valid,
    maint[54:53],
    scrub_req[23],
    init_done,
    active_bank,
    drop_mode
  };

  // Report the first control output seen unknown
  task report_unknown(input integer at_cycle);
    begin
      if (^{mgmt_tready, axil_awready, axil_wready, axil_bvalid} === 1'bx)
        $display("cycle %0d: a stream or write channel ready or valid is unknown", at_cycle);
      if (^{axil_arready, axil_rvalid, irq, init_done} === 1'bx)
        $display("cycle %0d: a read channel signal, o_irq or o_init_done is unknown", at_cycle);
      if (^{cfg[1060], maint_valid, maint[54:53], scrub_req[23]} === 1'bx)
        $display("cycle %0d: a configuration, maintenance or scrub valid is unknown", at_cycle);
      if (^{active_bank, drop_mode} === 1'bx)
        $display("cycle %0d: o_active_bank or o_drop_mode is unknown", at_cycle);
    end
  endtask

`define MNS_RESET_INIT_DONE init_done
`define MNS_RESET_REPORT_UNKNOWN report_unknown
`include "reset_check.vh"

endmodule
