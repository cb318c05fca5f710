// Configuration controller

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
    output logic                       o_egress_maint_valid,
    output maint_t                     o_egress_maint,
    input  logic                       i_egress_maint_ready,
    output scrub_req_t                 o_scrub_req,
    input  scrub_rsp_t                 i_scrub_rsp,

    // Events and status from the units
    input  count_ev_t                        i_rx_event,
    input  count_ev_t                        i_tx_event,
    input  drop_ev_t                         i_drop_event_ingress,
    input  drop_ev_t                         i_drop_event_pipe,
    input  drop_ev_t                         i_drop_event_egress,
    input  bank_ev_t                         i_bank_enter,
    input  bank_ev_t                         i_bank_leave_ingress,
    input  bank_ev_t                         i_bank_leave_egress,
    input  ecc_ev_t     [ N_ECC_SOURCES-1:0] i_ecc,
    input  logic        [N_INIT_SOURCES-1:0] i_unit_init_done,
    output logic                             o_init_done,
    input  cell_count_t                      i_buffer_free_cells,
    input  cell_count_t                      i_buffer_reserved_cells,
    input  cell_count_t                      i_buffer_held_cells
);

  // Decoder to sequencer
  logic                                   record_valid;
  record_header_t                         record_header;
  logic           [       CFG_DATA_W-1:0] record_data;
  logic                                   record_take;
  logic                                   decoder_busy;
  logic                                   decoder_error;
  logic           [                 31:0] decoder_error_count;
  logic           [    RECORD_WORD_W-1:0] decoder_error_header;
  mgmt_error_t                            decoder_error_cause;
  logic                                   mgmt_error;
  logic           [                 31:0] mgmt_error_count;
  logic           [    RECORD_WORD_W-1:0] mgmt_error_header;
  mgmt_error_t                            mgmt_error_cause;

  // Holds in front of the sequencer
  logic                                   sequencer_valid;
  logic                                   sequencer_take;
  logic                                   sequencer_free;
  logic                                   sequencer_inject_armed;
  logic                                   sequencer_inject_used;
  logic                                   egress_inject_used;
  logic           [BANK_HOLD_LIMIT_W-1:0] hold_limit;
  logic                                   banks_busy;

  // Sequencer status. Its pending flags end with the drain, while those of
  // u_banks also wait for the old bank's packets, so only the latter are used.
  logic           [        N_MODULES-1:0] unused_sequencer_pending;
  logic           [        N_MODULES-1:0] sequencer_commit_done;
  logic           [        N_MODULES-1:0] commit_pending;
  logic           [        N_MODULES-1:0] commit_done;
  logic                                   sync;
  logic           [                 31:0] sync_count;
  logic                                   sequencer_busy;

  // Control
  logic                                   mgmt_pause;
  logic                                   inject_armed;
  logic           [                  7:0] inject_res;
  logic           [          STAGE_W-1:0] inject_stage;
  logic                                   inject_egress;
  logic                                   inject_single;
  logic                                   inject_double;
  logic                                   inject_used;
  logic                                   sweep_done;

  // Interrupt block
  logic           [            N_IRQ-1:0] irq_status;
  logic           [            N_IRQ-1:0] irq_enable;
  logic           [            N_IRQ-1:0] irq_status_clear;
  logic                                   irq_enable_write;
  logic           [            N_IRQ-1:0] irq_enable_data;
  logic           [        N_MODULES-1:0] commit_done_flags;
  logic           [        N_MODULES-1:0] commit_done_clear;
  logic           [        N_MODULES-1:0] ecc_double_flags;
  logic           [        N_MODULES-1:0] ecc_double_clear;
  logic           [                 31:0] ecc_corrected_count;
  ecc_log_t                               ecc_log;

  // Scrubber
  logic                                   write_go;
  logic           [      AXIL_ADDR_W-1:2] write_addr;
  logic           [      AXIL_DATA_W-1:0] write_data;
  logic           [      AXIL_STRB_W-1:0] write_strb;
  logic           [      AXIL_ADDR_W-1:2] read_addr;
  logic           [      AXIL_DATA_W-1:0] scrub_value;
  logic                                   sequencer_maint_valid;
  maint_t                                 sequencer_maint;
  logic                                   slot_valid;
  maint_t                                 slot;
  logic                                   slot_taken;
  logic                                   slot_egress;
  logic                                   banks_maint_valid;
  maint_t                                 banks_maint;
  logic                                   scrub_corrected;
  logic                                   scrub_double;
  module_id_t                             scrub_module;
  logic                                   scrub_pass;

  // Counter reads
  logic                                   counter_read_valid;
  module_id_t                             counter_read_module;
  logic           [  COUNTER_INDEX_W-1:0] counter_read_index;
  logic           [        COUNTER_W-1:0] counter_read_data;

  // Protection bits carry no meaning for this slave
  logic                                   unused_prot;
  assign unused_prot = ^{i_axil_awprot, i_axil_arprot};

  mns_cfg_decoder u_decoder (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (o_init_done && !mgmt_pause),
      .i_mgmt_tvalid  (i_mgmt_tvalid),
      .o_mgmt_tready  (o_mgmt_tready),
      .i_mgmt_tdata   (i_mgmt_tdata),
      .i_mgmt_tlast   (i_mgmt_tlast),
      .i_mgmt_tuser   (i_mgmt_tuser),
      .o_record_valid (record_valid),
      .o_record_header(record_header),
      .o_record_data  (record_data),
      .i_record_take  (record_take),
      .o_error        (decoder_error),
      .o_error_count  (decoder_error_count),
      .o_error_header (decoder_error_header),
      .o_error_cause  (decoder_error_cause),
      .o_busy         (decoder_busy)
  );

  mns_cfg_banks u_banks (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_record_valid         (record_valid),
      .i_record_header        (record_header),
      .i_record_data          (record_data),
      .o_record_take          (record_take),
      .o_sequencer_valid      (sequencer_valid),
      .i_sequencer_take       (sequencer_take),
      .i_sequencer_free       (sequencer_free),
      .i_active_bank          (o_active_bank),
      .i_sequencer_commit_done(sequencer_commit_done),
      .i_inject_armed         (inject_armed),
      .i_inject_res           (inject_res),
      .i_inject_stage         (inject_stage),
      .i_inject_egress        (inject_egress),
      .i_inject_single        (inject_single),
      .i_inject_double        (inject_double),
      .o_inject_used          (egress_inject_used),
      .o_egress_maint_valid   (banks_maint_valid),
      .o_egress_maint         (banks_maint),
      .i_egress_maint_ready   (i_egress_maint_ready),
      .i_bank_enter           (i_bank_enter),
      .i_bank_leave_ingress   (i_bank_leave_ingress),
      .i_bank_leave_egress    (i_bank_leave_egress),
      .i_hold_limit           (hold_limit),
      .o_commit_pending       (commit_pending),
      .o_commit_done          (commit_done),
      .i_decoder_error        (decoder_error),
      .i_decoder_error_count  (decoder_error_count),
      .i_decoder_error_header (decoder_error_header),
      .i_decoder_error_cause  (decoder_error_cause),
      .o_error                (mgmt_error),
      .o_error_count          (mgmt_error_count),
      .o_error_header         (mgmt_error_header),
      .o_error_cause          (mgmt_error_cause),
      .o_busy                 (banks_busy)
  );

  // Injection selects one pipeline, so the sequencer sees it armed only for a record of that one
  assign sequencer_inject_armed = inject_armed && inject_egress == record_header.egress;
  assign inject_used = sequencer_inject_used || egress_inject_used;

  mns_cfg_sequencer u_sequencer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_record_valid  (sequencer_valid),
      .i_record_header (record_header),
      .i_record_data   (record_data),
      .o_record_take   (sequencer_take),
      .o_free          (sequencer_free),
      .i_inject_armed  (sequencer_inject_armed),
      .i_inject_res    (inject_res),
      .i_inject_stage  (inject_stage),
      .i_inject_single (inject_single),
      .i_inject_double (inject_double),
      .o_inject_used   (sequencer_inject_used),
      .o_cfg           (o_cfg),
      .o_maint_valid   (sequencer_maint_valid),
      .o_maint         (sequencer_maint),
      .i_maint_ready   (i_maint_ready),
      .o_active_bank   (o_active_bank),
      .o_drop_mode     (o_drop_mode),
      .o_commit_pending(unused_sequencer_pending),
      .o_commit_done   (sequencer_commit_done),
      .o_sync          (sync),
      .o_sync_count    (sync_count),
      .o_busy          (sequencer_busy)
  );

  mns_cfg_regs u_regs (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_axil_awvalid         (i_axil_awvalid),
      .o_axil_awready         (o_axil_awready),
      .i_axil_awaddr          (i_axil_awaddr),
      .i_axil_wvalid          (i_axil_wvalid),
      .o_axil_wready          (o_axil_wready),
      .i_axil_wdata           (i_axil_wdata),
      .i_axil_wstrb           (i_axil_wstrb),
      .o_axil_bvalid          (o_axil_bvalid),
      .i_axil_bready          (i_axil_bready),
      .o_axil_bresp           (o_axil_bresp),
      .i_axil_arvalid         (i_axil_arvalid),
      .o_axil_arready         (o_axil_arready),
      .i_axil_araddr          (i_axil_araddr),
      .o_axil_rvalid          (o_axil_rvalid),
      .i_axil_rready          (i_axil_rready),
      .o_axil_rdata           (o_axil_rdata),
      .o_axil_rresp           (o_axil_rresp),
      .o_mgmt_pause           (mgmt_pause),
      .o_inject_armed         (inject_armed),
      .o_inject_res           (inject_res),
      .o_inject_stage         (inject_stage),
      .o_inject_egress        (inject_egress),
      .o_inject_single        (inject_single),
      .o_inject_double        (inject_double),
      .i_inject_used          (inject_used),
      .o_hold_limit           (hold_limit),
      .o_write_go             (write_go),
      .o_write_addr           (write_addr),
      .o_write_data           (write_data),
      .o_write_strb           (write_strb),
      .o_read_addr            (read_addr),
      .i_scrub_value          (scrub_value),
      .i_init_done            (o_init_done),
      .i_busy                 (decoder_busy || sequencer_busy || banks_busy),
      .i_active_bank          (o_active_bank),
      .i_drop_mode            (o_drop_mode),
      .i_commit_pending       (commit_pending),
      .i_sync_count           (sync_count),
      .i_mgmt_error_count     (mgmt_error_count),
      .i_mgmt_error_header    (mgmt_error_header),
      .i_mgmt_error_cause     (mgmt_error_cause),
      .i_buffer_free_cells    (i_buffer_free_cells),
      .i_buffer_reserved_cells(i_buffer_reserved_cells),
      .i_buffer_held_cells    (i_buffer_held_cells),
      .i_irq_status           (irq_status),
      .i_irq_enable           (irq_enable),
      .i_commit_done_flags    (commit_done_flags),
      .i_ecc_double_flags     (ecc_double_flags),
      .i_ecc_corrected_count  (ecc_corrected_count),
      .i_ecc_log              (ecc_log),
      .o_irq_status_clear     (irq_status_clear),
      .o_irq_enable_write     (irq_enable_write),
      .o_irq_enable_data      (irq_enable_data),
      .o_commit_done_clear    (commit_done_clear),
      .o_ecc_double_clear     (ecc_double_clear),
      .o_counter_read_valid   (counter_read_valid),
      .o_counter_read_module  (counter_read_module),
      .o_counter_read_index   (counter_read_index),
      .i_counter_read_data    (counter_read_data)
  );

  mns_cfg_irq #(
      .N_ECC_SOURCES(N_ECC_SOURCES)
  ) u_irq (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ecc                (i_ecc),
      .i_commit_done        (commit_done),
      .i_mgmt_error         (mgmt_error),
      .i_sync               (sync),
      .i_scrub_corrected    (scrub_corrected),
      .i_scrub_double       (scrub_double),
      .i_scrub_module       (scrub_module),
      .i_scrub_pass         (scrub_pass),
      .i_irq_status_clear   (irq_status_clear),
      .i_irq_enable_write   (irq_enable_write),
      .i_irq_enable_data    (irq_enable_data),
      .i_commit_done_clear  (commit_done_clear),
      .i_ecc_double_clear   (ecc_double_clear),
      .o_irq_status         (irq_status),
      .o_irq_enable         (irq_enable),
      .o_commit_done_flags  (commit_done_flags),
      .o_ecc_double_flags   (ecc_double_flags),
      .o_ecc_corrected_count(ecc_corrected_count),
      .o_ecc_log            (ecc_log),
      .o_irq                (o_irq)
  );

  // A stateful write takes its maintenance port ahead of a scrub slot
  assign o_maint_valid = sequencer_maint_valid || (slot_valid && !slot_egress);
  assign o_maint = sequencer_maint_valid ? sequencer_maint : slot;
  assign o_egress_maint_valid = banks_maint_valid || (slot_valid && slot_egress);
  assign o_egress_maint = banks_maint_valid ? banks_maint : slot;
  assign slot_taken = slot_valid && (slot_egress ? !banks_maint_valid && i_egress_maint_ready :
      !sequencer_maint_valid && i_maint_ready);

  mns_cfg_scrub #(
      .N_ECC_SOURCES(N_ECC_SOURCES)
  ) u_scrub (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (o_init_done),
      .i_write        (write_go),
      .i_write_addr   (write_addr),
      .i_write_data   (write_data),
      .i_write_strb   (write_strb),
      .i_read_addr    (read_addr),
      .o_read_value   (scrub_value),
      .o_scrub_req    (o_scrub_req),
      .i_scrub_rsp    (i_scrub_rsp),
      .o_slot_valid   (slot_valid),
      .o_slot         (slot),
      .o_slot_egress  (slot_egress),
      .i_slot_taken   (slot_taken),
      .i_ecc          (i_ecc),
      .o_corrected    (scrub_corrected),
      .o_double       (scrub_double),
      .o_double_module(scrub_module),
      .o_pass_done    (scrub_pass)
  );

  mns_cfg_counters u_counters (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rx_event          (i_rx_event),
      .i_tx_event          (i_tx_event),
      .i_drop_event_ingress(i_drop_event_ingress),
      .i_drop_event_pipe   (i_drop_event_pipe),
      .i_drop_event_egress (i_drop_event_egress),
      .i_read_valid        (counter_read_valid),
      .i_read_module       (counter_read_module),
      .i_read_index        (counter_read_index),
      .o_read_data         (counter_read_data),
      .o_sweep_done        (sweep_done)
  );

  mns_cfg_init #(
      .N_INIT_SOURCES(N_INIT_SOURCES)
  ) u_init (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_unit_init_done(i_unit_init_done),
      .i_sweep_done    (sweep_done),
      .o_init_done     (o_init_done)
  );

endmodule
