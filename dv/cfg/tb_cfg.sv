// Configuration controller testbench top

module tb_cfg
  import mns_pkg::*;
#(
    parameter int N_ECC_SOURCES  = 4,
    parameter int N_INIT_SOURCES = 3
) (
    input logic clk,
    input logic rst_n,

    // Management stream
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,
    input  logic [63:0] s_axis_tdata,
    input  logic        s_axis_tlast,
    input  logic        s_axis_tuser,

    // AXI4-Lite
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        irq,

    // Configuration bus, flattened
    output logic                   cfg_valid,
    output logic                   cfg_egress,
    output logic [            7:0] cfg_res,
    output logic [    STAGE_W-1:0] cfg_stage,
    output logic [   MODULE_W-1:0] cfg_module,
    output logic                   cfg_bank,
    output logic [CFG_INDEX_W-1:0] cfg_index,
    output logic                   cfg_inject_single,
    output logic                   cfg_inject_double,
    output logic [ CFG_DATA_W-1:0] cfg_data,
    output logic [  N_MODULES-1:0] active_bank,
    output logic [  N_MODULES-1:0] drop_mode,

    // Maintenance slot, flattened
    output logic                       maint_valid,
    input  logic                       maint_ready,
    output logic [                1:0] maint_op,
    output logic [        STAGE_W-1:0] maint_stage,
    output logic                       maint_alu,
    output logic [STATEFUL_ADDR_W-1:0] maint_addr,
    output logic [               31:0] maint_data,
    output logic                       maint_inject_single,
    output logic                       maint_inject_double,

    // Egress maintenance slot, flattened
    output logic                       egress_maint_valid,
    input  logic                       egress_maint_ready,
    output logic [                1:0] egress_maint_op,
    output logic [        STAGE_W-1:0] egress_maint_stage,
    output logic                       egress_maint_alu,
    output logic [STATEFUL_ADDR_W-1:0] egress_maint_addr,
    output logic [               31:0] egress_maint_data,
    output logic                       egress_maint_inject_single,
    output logic                       egress_maint_inject_double,

    // Scrub bus
    output logic                    scrub_req_valid,
    output logic                    scrub_req_egress,
    output logic [             3:0] scrub_req_class,
    output logic [     STAGE_W-1:0] scrub_req_stage,
    output logic [ CFG_INDEX_W-1:0] scrub_req_row,
    input  logic                    scrub_rsp_valid,
    input  logic                    scrub_rsp_single,
    input  logic                    scrub_rsp_double,
    input  logic [SCRUB_DATA_W-1:0] scrub_rsp_data,

    // Events
    input  logic                                       rx_valid,
    input  logic [      MODULE_W-1:0]                  rx_module,
    input  logic [         LEN_W-1:0]                  rx_bytes,
    input  logic                                       tx_valid,
    input  logic [      MODULE_W-1:0]                  tx_module,
    input  logic [         LEN_W-1:0]                  tx_bytes,
    input  logic                                       drop_ingress_valid,
    input  logic [      MODULE_W-1:0]                  drop_ingress_module,
    input  logic [               4:0]                  drop_ingress_reason,
    input  logic                                       drop_pipe_valid,
    input  logic [      MODULE_W-1:0]                  drop_pipe_module,
    input  logic [               4:0]                  drop_pipe_reason,
    input  logic                                       drop_egress_valid,
    input  logic [      MODULE_W-1:0]                  drop_egress_module,
    input  logic [               4:0]                  drop_egress_reason,
    input  logic [               2:0]                  bank_valid,
    input  logic [               2:0][   MODULE_W-1:0] bank_module,
    input  logic [               2:0]                  bank_bank,
    input  logic [ N_ECC_SOURCES-1:0]                  ecc_single,
    input  logic [ N_ECC_SOURCES-1:0]                  ecc_double,
    input  logic [ N_ECC_SOURCES-1:0]                  ecc_module_valid,
    input  logic [ N_ECC_SOURCES-1:0][   MODULE_W-1:0] ecc_module,
    input  logic [ N_ECC_SOURCES-1:0][   RAM_ID_W-1:0] ecc_ram,
    input  logic [ N_ECC_SOURCES-1:0][CFG_INDEX_W-1:0] ecc_row,
    input  logic [N_INIT_SOURCES-1:0]                  unit_init_done,
    output logic                                       init_done,
    input  logic [  CELL_COUNT_W-1:0]                  buffer_free_cells,
    input  logic [  CELL_COUNT_W-1:0]                  buffer_reserved_cells,
    input  logic [  CELL_COUNT_W-1:0]                  buffer_held_cells
);

  cfg_wr_t                        cfg;
  maint_t                         maint;
  maint_t                         egress_maint;
  drop_ev_t                       drop_event_egress;
  bank_ev_t   [              2:0] bank_event;
  scrub_req_t                     scrub_req;
  scrub_rsp_t                     scrub_rsp;
  count_ev_t                      rx_event;
  count_ev_t                      tx_event;
  drop_ev_t                       drop_event_ingress;
  drop_ev_t                       drop_event_pipe;
  ecc_ev_t    [N_ECC_SOURCES-1:0] ecc;

  // Pack events
  assign rx_event = '{valid: rx_valid, module_id: rx_module, bytes: rx_bytes};
  assign tx_event = '{valid: tx_valid, module_id: tx_module, bytes: tx_bytes};
  assign drop_event_ingress = '{
          valid: drop_ingress_valid,
          module_id: drop_ingress_module,
          reason: drop_reason_t'(drop_ingress_reason)
      };
  assign drop_event_pipe = '{
          valid: drop_pipe_valid,
          module_id: drop_pipe_module,
          reason: drop_reason_t'(drop_pipe_reason)
      };

  assign drop_event_egress = '{
          valid: drop_egress_valid,
          module_id: drop_egress_module,
          reason: drop_reason_t'(drop_egress_reason)
      };

  // Bank events: 0 enter, 1 ingress leave, 2 egress leave
  for (genvar port = 0; port < 3; port++) begin : g_bank
    assign bank_event[port] = '{
            valid: bank_valid[port],
            module_id: bank_module[port],
            bank: bank_bank[port]
        };
  end

  for (genvar source = 0; source < N_ECC_SOURCES; source++) begin : g_ecc
    assign ecc[source] = '{
            single_bit: ecc_single[source],
            double_bit: ecc_double[source],
            module_id: ecc_module[source],
            module_valid: ecc_module_valid[source],
            ram: ecc_ram[source],
            row: ecc_row[source]
        };
  end

  assign scrub_rsp = '{
          valid: scrub_rsp_valid,
          single_bit: scrub_rsp_single,
          double_bit: scrub_rsp_double,
          data: scrub_rsp_data
      };

  // Unpack outputs
  assign scrub_req_valid = scrub_req.valid;
  assign scrub_req_egress = scrub_req.egress;
  assign scrub_req_class = scrub_req.ram_class;
  assign scrub_req_stage = scrub_req.stage;
  assign scrub_req_row = scrub_req.row;
  assign cfg_valid = cfg.valid;
  assign cfg_egress = cfg.egress;
  assign cfg_res = cfg.res;
  assign cfg_stage = cfg.stage;
  assign cfg_module = cfg.module_id;
  assign cfg_bank = cfg.bank;
  assign cfg_index = cfg.index;
  assign cfg_inject_single = cfg.inject_single;
  assign cfg_inject_double = cfg.inject_double;
  assign cfg_data = cfg.data;
  assign maint_op = maint.op;
  assign maint_stage = maint.stage;
  assign maint_alu = maint.alu;
  assign maint_addr = maint.addr;
  assign maint_data = maint.data;
  assign maint_inject_single = maint.inject_single;
  assign maint_inject_double = maint.inject_double;
  assign egress_maint_op = egress_maint.op;
  assign egress_maint_stage = egress_maint.stage;
  assign egress_maint_alu = egress_maint.alu;
  assign egress_maint_addr = egress_maint.addr;
  assign egress_maint_data = egress_maint.data;
  assign egress_maint_inject_single = egress_maint.inject_single;
  assign egress_maint_inject_double = egress_maint.inject_double;

  mns_cfg #(
      .N_ECC_SOURCES (N_ECC_SOURCES),
      .N_INIT_SOURCES(N_INIT_SOURCES)
  ) u_cfg (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_mgmt_tvalid          (s_axis_tvalid),
      .o_mgmt_tready          (s_axis_tready),
      .i_mgmt_tdata           (s_axis_tdata),
      .i_mgmt_tlast           (s_axis_tlast),
      .i_mgmt_tuser           (s_axis_tuser),
      .i_axil_awvalid         (s_axil_awvalid),
      .o_axil_awready         (s_axil_awready),
      .i_axil_awaddr          (s_axil_awaddr),
      .i_axil_awprot          (s_axil_awprot),
      .i_axil_wvalid          (s_axil_wvalid),
      .o_axil_wready          (s_axil_wready),
      .i_axil_wdata           (s_axil_wdata),
      .i_axil_wstrb           (s_axil_wstrb),
      .o_axil_bvalid          (s_axil_bvalid),
      .i_axil_bready          (s_axil_bready),
      .o_axil_bresp           (s_axil_bresp),
      .i_axil_arvalid         (s_axil_arvalid),
      .o_axil_arready         (s_axil_arready),
      .i_axil_araddr          (s_axil_araddr),
      .i_axil_arprot          (s_axil_arprot),
      .o_axil_rvalid          (s_axil_rvalid),
      .i_axil_rready          (s_axil_rready),
      .o_axil_rdata           (s_axil_rdata),
      .o_axil_rresp           (s_axil_rresp),
      .o_irq                  (irq),
      .o_cfg                  (cfg),
      .o_active_bank          (active_bank),
      .o_drop_mode            (drop_mode),
      .o_maint_valid          (maint_valid),
      .o_maint                (maint),
      .i_maint_ready          (maint_ready),
      .o_egress_maint_valid   (egress_maint_valid),
      .o_egress_maint         (egress_maint),
      .i_egress_maint_ready   (egress_maint_ready),
      .o_scrub_req            (scrub_req),
      .i_scrub_rsp            (scrub_rsp),
      .i_rx_event             (rx_event),
      .i_tx_event             (tx_event),
      .i_drop_event_ingress   (drop_event_ingress),
      .i_drop_event_pipe      (drop_event_pipe),
      .i_drop_event_egress    (drop_event_egress),
      .i_bank_enter           (bank_event[0]),
      .i_bank_leave_ingress   (bank_event[1]),
      .i_bank_leave_egress    (bank_event[2]),
      .i_ecc                  (ecc),
      .i_unit_init_done       (unit_init_done),
      .o_init_done            (init_done),
      .i_buffer_free_cells    (buffer_free_cells),
      .i_buffer_reserved_cells(buffer_reserved_cells),
      .i_buffer_held_cells    (buffer_held_cells)
  );

endmodule
