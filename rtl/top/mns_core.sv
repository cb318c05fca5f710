// Minas-RMT core

module mns_core
  import mns_pkg::*;
#(
    parameter int N_PORTS   = 1,
    parameter int N_OUTPUTS = 1,
    parameter int OUT_BYTES = 128
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Receive words from the port stage
    input  rx_word_t                               i_word,
    input  rx_head_t                               i_next_head,
    output logic                                   o_init_done,
    // Transmit streams
    output logic       [            N_OUTPUTS-1:0] o_tx_tvalid,
    input  logic       [            N_OUTPUTS-1:0] i_tx_tready,
    output logic       [N_OUTPUTS*OUT_BYTES*8-1:0] o_tx_tdata,
    output logic       [  N_OUTPUTS*OUT_BYTES-1:0] o_tx_tkeep,
    output logic       [            N_OUTPUTS-1:0] o_tx_tlast,
    output logic       [            N_OUTPUTS-1:0] o_tx_tuser,
    output logic       [   N_OUTPUTS*MODULE_W-1:0] o_tx_tdest,
    // Host credits
    input  logic                                   i_credit_valid,
    output logic                                   o_credit_ready,
    input  module_id_t                             i_credit_queue,
    input  logic       [                     15:0] i_credit_count,
    // Management stream
    input  logic                                   i_mgmt_tvalid,
    output logic                                   o_mgmt_tready,
    input  logic       [                     63:0] i_mgmt_tdata,
    input  logic                                   i_mgmt_tlast,
    input  logic                                   i_mgmt_tuser,
    // AXI4-Lite
    input  logic                                   i_axil_awvalid,
    output logic                                   o_axil_awready,
    input  logic       [                     15:0] i_axil_awaddr,
    input  logic       [                      2:0] i_axil_awprot,
    input  logic                                   i_axil_wvalid,
    output logic                                   o_axil_wready,
    input  logic       [                     31:0] i_axil_wdata,
    input  logic       [                      3:0] i_axil_wstrb,
    output logic                                   o_axil_bvalid,
    input  logic                                   i_axil_bready,
    output logic       [                      1:0] o_axil_bresp,
    input  logic                                   i_axil_arvalid,
    output logic                                   o_axil_arready,
    input  logic       [                     15:0] i_axil_araddr,
    input  logic       [                      2:0] i_axil_arprot,
    output logic                                   o_axil_rvalid,
    input  logic                                   i_axil_rready,
    output logic       [                     31:0] o_axil_rdata,
    output logic       [                      1:0] o_axil_rresp,
    output logic                                   o_irq
);

  // Egress units are numbered after the ingress ones on the ECC, init and
  // scrub buses: egress parser, egress deparser, then the egress stages
  localparam int N_ECC_SOURCES = N_STAGES + 5 + N_EGRESS_STAGES;
  localparam int N_INIT_SOURCES = N_STAGES + 8 + N_EGRESS_STAGES;
  localparam int N_SCRUB_UNITS = N_STAGES + 5 + N_EGRESS_STAGES;
  localparam int ECC_EGRESS_FIRST = N_STAGES + 3;
  localparam int INIT_EGRESS_FIRST = N_STAGES + 5;
  localparam int INIT_LANDING = INIT_EGRESS_FIRST + 2 + N_EGRESS_STAGES;
  localparam int SCRUB_EGRESS_FIRST = N_STAGES + 3;

  // Egress stage sizes, cut to the reduced ingress sizes under MNS_LAYOUT_SMALL
  localparam int EGRESS_EXACT_BUCKETS = mns_stage_pkg::BUCKETS < 256 ? mns_stage_pkg::BUCKETS : 256;
  localparam int EGRESS_STASH_ENTRIES =
      mns_stage_pkg::STASH_DEPTH < 16 ? mns_stage_pkg::STASH_DEPTH : 16;
  localparam int EGRESS_TERNARY_ENTRIES =
      mns_stage_pkg::TERNARY_DEPTH < 64 ? mns_stage_pkg::TERNARY_DEPTH : 64;
  localparam int EGRESS_STATEFUL_DEPTH =
      mns_stage_pkg::STATEFUL_ROWS < 8192 ? mns_stage_pkg::STATEFUL_ROWS : 8192;

  // Buffer read ports
  localparam int READ_LAUNCH = 0;
  localparam int READ_JOIN = 1;
  localparam int N_READ_PORTS = 2;

  // Configuration and module state
  cfg_wr_t                                cfg_bus;
  logic          [         N_MODULES-1:0] active_bank;
  logic          [         N_MODULES-1:0] drop_mode;
  logic                                   maint_valid;
  maint_t                                 maint;
  logic                                   maint_ready;
  logic                                   egress_maint_valid;
  maint_t                                 egress_maint;
  logic                                   egress_maint_ready;

  // Scrub bus: ingress, parser, deparser, the stages, then the egress
  // parser, the egress deparser and the egress stages
  scrub_req_t                             scrub_req;
  scrub_req_t                             scrub_req_r;
  scrub_rsp_t    [     N_SCRUB_UNITS-1:0] scrub_rsp;
  scrub_rsp_t                             scrub_rsp_any;
  scrub_rsp_t                             scrub_rsp_r;

  // Events
  count_ev_t                              rx_event;
  count_ev_t                              tx_event;
  drop_ev_t                               ingress_drop_event;
  drop_ev_t                               pipe_drop_event;
  drop_ev_t                               egress_drop_event;
  ecc_ev_t       [     N_ECC_SOURCES-1:0] ecc_event;
  logic          [    N_INIT_SOURCES-1:0] unit_init_done;
  bank_ev_t                               bank_enter;
  bank_ev_t                               bank_leave_ingress;
  bank_ev_t                               bank_leave_egress;

  // Header path
  ahead_t        [            N_STAGES:0] stage_ahead;
  hv_t           [            N_STAGES:0] stage_hv;
  hv_side_t      [            N_STAGES:0] stage_side;
  ahead_t                                 launch_ahead;
  logic          [          WINDOW_W-1:0] launch_window;
  window_len_t                            launch_window_len;
  hv_side_t                               launch_side;

  // Ingress to buffer
  logic                                   admit_valid;
  module_id_t                             admit_module;
  cell_count_t                            admit_cells;
  port_t                                  admit_port;
  admit_result_t                          admit_result;
  logic                                   payload_valid;
  port_t                                  payload_port;
  logic          [            WORD_W-1:0] payload_data;
  logic          [      WORD_COUNT_W-1:0] payload_bytes;
  logic                                   payload_last;
  logic                                   end_valid;
  port_t                                  end_port;
  module_id_t                             end_module;
  logic                                   end_keep;
  cell_t                                  end_payload_head;
  logic          [                   5:0] end_payload_cells;

  // Header cache
  logic                                   hc_wr_en;
  hc_slot_t                               hc_wr_slot;
  logic          [          WINDOW_W-1:0] hc_wr_window;
  window_len_t                            hc_wr_window_len;
  parse_record_t                          hc_wr_record;
  logic                                   hc_rd_en;
  hc_slot_t                               hc_rd_slot;
  logic          [          WINDOW_W-1:0] hc_rd_window;
  window_len_t                            hc_rd_window_len;
  parse_record_t                          hc_rd_record;

  // Deparser to header writer
  logic                                   header_valid;
  logic                                   header_release;
  logic          [HEADER_MAX_BYTES*8-1:0] header_data;
  logic          [      HEADER_LEN_W-1:0] header_len;
  hv_side_t                               header_side;
  port_t                                  header_port;
  logic          [         BRIDGED_W-1:0] header_bridged;

  // Header writer to egress
  logic                                   enq_valid;
  enq_t                                   enq;

  // Buffer read ports, 0 for the egress launch and 1 for the output join
  logic          [      N_READ_PORTS-1:0] read_valid;
  cell_t         [      N_READ_PORTS-1:0] read_cell;
  logic          [      N_READ_PORTS-1:0] read_release;
  module_id_t    [      N_READ_PORTS-1:0] read_module;
  logic          [      N_READ_PORTS-1:0] read_ready;
  logic          [      N_READ_PORTS-1:0] read_data_valid;
  logic          [            CELL_W-1:0] read_data;
  cell_t                                  read_next;

  // Buffer status
  cell_count_t                            free_cells;
  cell_count_t                            reserved_cells;
  cell_count_t                            held_cells;
  cell_count_t   [         N_MODULES-1:0] module_usage;

  // Egress launch to the egress parser
  ahead_t                                 egress_launch_ahead;
  logic          [          WINDOW_W-1:0] egress_launch_window;
  window_len_t                            egress_launch_window_len;
  hv_side_t                               egress_launch_side;
  egress_meta_t                           egress_launch_meta;

  // Egress header path
  ahead_t        [     N_EGRESS_STAGES:0] egress_stage_ahead;
  hv_t           [     N_EGRESS_STAGES:0] egress_stage_hv;
  hv_side_t      [     N_EGRESS_STAGES:0] egress_stage_side;

  // Egress header cache
  logic                                   egress_hc_wr_en;
  hc_slot_t                               egress_hc_wr_slot;
  logic          [          WINDOW_W-1:0] egress_hc_wr_window;
  window_len_t                            egress_hc_wr_window_len;
  parse_record_t                          egress_hc_wr_record;
  logic                                   egress_hc_rd_en;
  hc_slot_t                               egress_hc_rd_slot;
  logic          [          WINDOW_W-1:0] egress_hc_rd_window;
  window_len_t                            egress_hc_rd_window_len;
  parse_record_t                          egress_hc_rd_record;

  // Egress deparser to the landing buffer
  logic                                   egress_header_valid;
  logic                                   egress_header_release;
  logic          [HEADER_MAX_BYTES*8-1:0] egress_header_data;
  logic          [      HEADER_LEN_W-1:0] egress_header_len;
  hv_side_t                               egress_header_side;
  port_t                                  egress_header_port_unused;
  logic          [         BRIDGED_W-1:0] egress_header_bridged_unused;

  // Landing buffer to the scheduler
  land_ev_t                               land_event;
  logic          [         N_OUTPUTS-1:0] slot_free;

  // Ingress front end
  mns_ingress #(
      .N_PORTS(N_PORTS)
  ) u_ingress (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_word             (i_word),
      .i_next_head        (i_next_head),
      .i_cfg              (cfg_bus),
      .i_scrub            (scrub_req_r),
      .o_scrub            (scrub_rsp[0]),
      .i_active_bank      (active_bank),
      .i_drop_mode        (drop_mode),
      .i_maint_valid      (maint_valid),
      .i_maint            (maint),
      .o_maint_ready      (maint_ready),
      .o_ahead            (launch_ahead),
      .o_window           (launch_window),
      .o_window_len       (launch_window_len),
      .o_side             (launch_side),
      .o_admit_valid      (admit_valid),
      .o_admit_module     (admit_module),
      .o_admit_cells      (admit_cells),
      .o_admit_port       (admit_port),
      .i_admit_result     (admit_result),
      .o_payload_valid    (payload_valid),
      .o_payload_port     (payload_port),
      .o_payload_data     (payload_data),
      .o_payload_bytes    (payload_bytes),
      .o_payload_last     (payload_last),
      .o_end_valid        (end_valid),
      .o_end_port         (end_port),
      .o_end_module       (end_module),
      .o_end_keep         (end_keep),
      .i_end_payload_head (end_payload_head),
      .i_end_payload_cells(end_payload_cells),
      .o_rx_event         (rx_event),
      .o_drop_event       (ingress_drop_event),
      .o_ecc              (ecc_event[0]),
      .o_init_done        (unit_init_done[0])
  );

  // Parser and header cache
  mns_parser #(
      .EGRESS(1'b0)
  ) u_parser (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ahead           (launch_ahead),
      .i_window          (launch_window),
      .i_window_len      (launch_window_len),
      .i_side            (launch_side),
      .i_meta            ('0),
      .o_ahead           (stage_ahead[0]),
      .o_hv              (stage_hv[0]),
      .o_side            (stage_side[0]),
      .o_hc_wr_en        (hc_wr_en),
      .o_hc_wr_slot      (hc_wr_slot),
      .o_hc_wr_window    (hc_wr_window),
      .o_hc_wr_window_len(hc_wr_window_len),
      .o_hc_wr_record    (hc_wr_record),
      .i_cfg             (cfg_bus),
      .i_scrub           (scrub_req_r),
      .o_scrub           (scrub_rsp[1]),
      .o_ecc             (ecc_event[1]),
      .o_init_done       (unit_init_done[1])
  );

  mns_header_cache u_header_cache (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_en        (hc_wr_en),
      .i_wr_slot      (hc_wr_slot),
      .i_wr_window    (hc_wr_window),
      .i_wr_window_len(hc_wr_window_len),
      .i_wr_record    (hc_wr_record),
      .i_rd_en        (hc_rd_en),
      .i_rd_slot      (hc_rd_slot),
      .o_rd_window    (hc_rd_window),
      .o_rd_window_len(hc_rd_window_len),
      .o_rd_record    (hc_rd_record)
  );

  // Scrub bus, one register each way. Only the addressed unit answers, so
  // the answers are ORed.
  always_comb begin
    scrub_rsp_any = '0;
    for (int unit = 0; unit < N_SCRUB_UNITS; unit++) begin
      scrub_rsp_any = scrub_rsp_any | scrub_rsp[unit];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_req_r <= '0;
      scrub_rsp_r <= '0;
    end else begin
      scrub_req_r <= scrub_req;
      scrub_rsp_r <= scrub_rsp_any;
    end
  end

  // Match-action stages
  for (genvar stage = 0; stage < N_STAGES; stage++) begin : g_stage
    mns_stage #(
        .STAGE_ID(stage),
        .EGRESS  (1'b0)
    ) u_stage (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ahead    (stage_ahead[stage]),
        .i_hv       (stage_hv[stage]),
        .i_side     (stage_side[stage]),
        .i_cfg      (cfg_bus),
        .i_scrub    (scrub_req_r),
        .o_scrub    (scrub_rsp[3+stage]),
        .o_ahead    (stage_ahead[stage+1]),
        .o_hv       (stage_hv[stage+1]),
        .o_side     (stage_side[stage+1]),
        .o_ecc      (ecc_event[3+stage]),
        .o_init_done(unit_init_done[5+stage])
    );
  end

  // Deparser
  mns_deparser #(
      .N_OUTPUTS(N_OUTPUTS),
      .EGRESS   (1'b0)
  ) u_deparser (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ahead         (stage_ahead[N_STAGES]),
      .i_hv            (stage_hv[N_STAGES]),
      .i_side          (stage_side[N_STAGES]),
      .i_cfg           (cfg_bus),
      .i_scrub         (scrub_req_r),
      .o_scrub         (scrub_rsp[2]),
      .o_hc_rd_en      (hc_rd_en),
      .o_hc_rd_slot    (hc_rd_slot),
      .i_hc_window     (hc_rd_window),
      .i_hc_window_len (hc_rd_window_len),
      .i_hc_record     (hc_rd_record),
      .o_header_valid  (header_valid),
      .o_header_release(header_release),
      .o_header_data   (header_data),
      .o_header_len    (header_len),
      .o_header_side   (header_side),
      .o_header_port   (header_port),
      .o_header_bridged(header_bridged),
      .o_drop_event    (pipe_drop_event),
      .o_ecc           (ecc_event[2]),
      .o_init_done     (unit_init_done[2])
  );

  // Bank count events. A packet counts from its ingress launch, and one
  // dropped in the ingress pipeline stops counting at its release request.
  always_comb begin
    bank_enter                   = '0;
    bank_enter.valid             = launch_side.valid && !launch_side.drop;
    bank_enter.module_id         = launch_side.module_id;
    bank_enter.bank              = launch_side.bank;

    bank_leave_ingress           = '0;
    bank_leave_ingress.valid     = header_valid && header_release;
    bank_leave_ingress.module_id = header_side.module_id;
    bank_leave_ingress.bank      = header_side.bank;
  end

  // Packet buffer
  mns_buffer #(
      .N_PORTS(N_PORTS)
  ) u_buffer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg_bus),
      .i_admit_valid      (admit_valid),
      .i_admit_module     (admit_module),
      .i_admit_cells      (admit_cells),
      .i_admit_port       (admit_port),
      .o_admit_result     (admit_result),
      .i_payload_valid    (payload_valid),
      .i_payload_port     (payload_port),
      .i_payload_data     (payload_data),
      .i_payload_bytes    (payload_bytes),
      .i_payload_last     (payload_last),
      .i_end_valid        (end_valid),
      .i_end_port         (end_port),
      .i_end_module       (end_module),
      .i_end_keep         (end_keep),
      .o_end_payload_head (end_payload_head),
      .o_end_payload_cells(end_payload_cells),
      .i_header_valid     (header_valid),
      .i_header_release   (header_release),
      .i_header_data      (header_data),
      .i_header_len       (header_len),
      .i_header_side      (header_side),
      .i_header_port      (header_port),
      .i_header_bridged   (header_bridged),
      .o_enq_valid        (enq_valid),
      .o_enq              (enq),
      .i_read_valid       (read_valid),
      .i_read_cell        (read_cell),
      .i_read_release     (read_release),
      .i_read_module      (read_module),
      .o_read_ready       (read_ready),
      .o_read_data_valid  (read_data_valid),
      .o_read_data        (read_data),
      .o_read_next        (read_next),
      .o_free_cells       (free_cells),
      .o_reserved_cells   (reserved_cells),
      .o_held_cells       (held_cells),
      .o_module_usage     (module_usage),
      .o_init_done        (unit_init_done[3])
  );

  // Egress scheduler and launch
  mns_egress #(
      .N_OUTPUTS(N_OUTPUTS)
  ) u_egress (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_done         (o_init_done),
      .i_cfg               (cfg_bus),
      .i_enq_valid         (enq_valid),
      .i_enq               (enq),
      .i_credit_valid      (i_credit_valid),
      .o_credit_ready      (o_credit_ready),
      .i_credit_queue      (i_credit_queue),
      .i_credit_count      (i_credit_count),
      .i_drop_mode         (drop_mode),
      .o_read_valid        (read_valid[READ_LAUNCH]),
      .o_read_cell         (read_cell[READ_LAUNCH]),
      .o_read_release      (read_release[READ_LAUNCH]),
      .o_read_module       (read_module[READ_LAUNCH]),
      .i_read_ready        (read_ready[READ_LAUNCH]),
      .i_read_data_valid   (read_data_valid[READ_LAUNCH]),
      .i_read_data         (read_data),
      .i_module_usage      (module_usage),
      .i_egress_maint_valid(egress_maint_valid),
      .i_egress_maint      (egress_maint),
      .o_egress_maint_ready(egress_maint_ready),
      .o_ahead             (egress_launch_ahead),
      .o_window            (egress_launch_window),
      .o_window_len        (egress_launch_window_len),
      .o_side              (egress_launch_side),
      .o_meta              (egress_launch_meta),
      .i_land              (land_event),
      .i_slot_free         (slot_free),
      .o_init_done         (unit_init_done[4])
  );

  // Egress parser and its header cache
  mns_parser #(
      .EGRESS(1'b1)
  ) u_egress_parser (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ahead           (egress_launch_ahead),
      .i_window          (egress_launch_window),
      .i_window_len      (egress_launch_window_len),
      .i_side            (egress_launch_side),
      .i_meta            (egress_launch_meta),
      .o_ahead           (egress_stage_ahead[0]),
      .o_hv              (egress_stage_hv[0]),
      .o_side            (egress_stage_side[0]),
      .o_hc_wr_en        (egress_hc_wr_en),
      .o_hc_wr_slot      (egress_hc_wr_slot),
      .o_hc_wr_window    (egress_hc_wr_window),
      .o_hc_wr_window_len(egress_hc_wr_window_len),
      .o_hc_wr_record    (egress_hc_wr_record),
      .i_cfg             (cfg_bus),
      .i_scrub           (scrub_req_r),
      .o_scrub           (scrub_rsp[SCRUB_EGRESS_FIRST]),
      .o_ecc             (ecc_event[ECC_EGRESS_FIRST]),
      .o_init_done       (unit_init_done[INIT_EGRESS_FIRST])
  );

  mns_header_cache u_egress_header_cache (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_en        (egress_hc_wr_en),
      .i_wr_slot      (egress_hc_wr_slot),
      .i_wr_window    (egress_hc_wr_window),
      .i_wr_window_len(egress_hc_wr_window_len),
      .i_wr_record    (egress_hc_wr_record),
      .i_rd_en        (egress_hc_rd_en),
      .i_rd_slot      (egress_hc_rd_slot),
      .o_rd_window    (egress_hc_rd_window),
      .o_rd_window_len(egress_hc_rd_window_len),
      .o_rd_record    (egress_hc_rd_record)
  );

  // Egress match-action stages
  for (genvar stage = 0; stage < N_EGRESS_STAGES; stage++) begin : g_egress_stage
    mns_stage #(
        .STAGE_ID       (stage),
        .EGRESS         (1'b1),
        .EXACT_BUCKETS  (EGRESS_EXACT_BUCKETS),
        .STASH_ENTRIES  (EGRESS_STASH_ENTRIES),
        .TERNARY_ENTRIES(EGRESS_TERNARY_ENTRIES),
        .STATEFUL_DEPTH (EGRESS_STATEFUL_DEPTH)
    ) u_stage (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ahead    (egress_stage_ahead[stage]),
        .i_hv       (egress_stage_hv[stage]),
        .i_side     (egress_stage_side[stage]),
        .i_cfg      (cfg_bus),
        .i_scrub    (scrub_req_r),
        .o_scrub    (scrub_rsp[SCRUB_EGRESS_FIRST+2+stage]),
        .o_ahead    (egress_stage_ahead[stage+1]),
        .o_hv       (egress_stage_hv[stage+1]),
        .o_side     (egress_stage_side[stage+1]),
        .o_ecc      (ecc_event[ECC_EGRESS_FIRST+2+stage]),
        .o_init_done(unit_init_done[INIT_EGRESS_FIRST+2+stage])
    );
  end

  // Egress deparser. Its output port and bridged word have no use at egress.
  mns_deparser #(
      .N_OUTPUTS(N_OUTPUTS),
      .EGRESS   (1'b1)
  ) u_egress_deparser (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ahead         (egress_stage_ahead[N_EGRESS_STAGES]),
      .i_hv            (egress_stage_hv[N_EGRESS_STAGES]),
      .i_side          (egress_stage_side[N_EGRESS_STAGES]),
      .i_cfg           (cfg_bus),
      .i_scrub         (scrub_req_r),
      .o_scrub         (scrub_rsp[SCRUB_EGRESS_FIRST+1]),
      .o_hc_rd_en      (egress_hc_rd_en),
      .o_hc_rd_slot    (egress_hc_rd_slot),
      .i_hc_window     (egress_hc_rd_window),
      .i_hc_window_len (egress_hc_rd_window_len),
      .i_hc_record     (egress_hc_rd_record),
      .o_header_valid  (egress_header_valid),
      .o_header_release(egress_header_release),
      .o_header_data   (egress_header_data),
      .o_header_len    (egress_header_len),
      .o_header_side   (egress_header_side),
      .o_header_port   (egress_header_port_unused),
      .o_header_bridged(egress_header_bridged_unused),
      .o_drop_event    (egress_drop_event),
      .o_ecc           (ecc_event[ECC_EGRESS_FIRST+1]),
      .o_init_done     (unit_init_done[INIT_EGRESS_FIRST+1])
  );

  // Landing buffer and output join
  mns_landing #(
      .N_OUTPUTS(N_OUTPUTS),
      .OUT_BYTES(OUT_BYTES)
  ) u_landing (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_header_valid   (egress_header_valid),
      .i_header_release (egress_header_release),
      .i_header_data    (egress_header_data),
      .i_header_len     (egress_header_len),
      .i_header_side    (egress_header_side),
      .o_land           (land_event),
      .o_slot_free      (slot_free),
      .o_bank_leave     (bank_leave_egress),
      .o_read_valid     (read_valid[READ_JOIN]),
      .o_read_cell      (read_cell[READ_JOIN]),
      .o_read_release   (read_release[READ_JOIN]),
      .o_read_module    (read_module[READ_JOIN]),
      .i_read_ready     (read_ready[READ_JOIN]),
      .i_read_data_valid(read_data_valid[READ_JOIN]),
      .i_read_data      (read_data),
      .i_read_next      (read_next),
      .o_tx_tvalid      (o_tx_tvalid),
      .i_tx_tready      (i_tx_tready),
      .o_tx_tdata       (o_tx_tdata),
      .o_tx_tkeep       (o_tx_tkeep),
      .o_tx_tlast       (o_tx_tlast),
      .o_tx_tuser       (o_tx_tuser),
      .o_tx_tdest       (o_tx_tdest),
      .o_tx_event       (tx_event),
      .o_init_done      (unit_init_done[INIT_LANDING])
  );

  // Configuration controller
  mns_cfg #(
      .N_ECC_SOURCES (N_ECC_SOURCES),
      .N_INIT_SOURCES(N_INIT_SOURCES)
  ) u_cfg (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_mgmt_tvalid          (i_mgmt_tvalid),
      .o_mgmt_tready          (o_mgmt_tready),
      .i_mgmt_tdata           (i_mgmt_tdata),
      .i_mgmt_tlast           (i_mgmt_tlast),
      .i_mgmt_tuser           (i_mgmt_tuser),
      .i_axil_awvalid         (i_axil_awvalid),
      .o_axil_awready         (o_axil_awready),
      .i_axil_awaddr          (i_axil_awaddr),
      .i_axil_awprot          (i_axil_awprot),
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
      .i_axil_arprot          (i_axil_arprot),
      .o_axil_rvalid          (o_axil_rvalid),
      .i_axil_rready          (i_axil_rready),
      .o_axil_rdata           (o_axil_rdata),
      .o_axil_rresp           (o_axil_rresp),
      .o_irq                  (o_irq),
      .o_cfg                  (cfg_bus),
      .o_active_bank          (active_bank),
      .o_drop_mode            (drop_mode),
      .o_maint_valid          (maint_valid),
      .o_maint                (maint),
      .i_maint_ready          (maint_ready),
      .o_egress_maint_valid   (egress_maint_valid),
      .o_egress_maint         (egress_maint),
      .i_egress_maint_ready   (egress_maint_ready),
      .o_scrub_req            (scrub_req),
      .i_scrub_rsp            (scrub_rsp_r),
      .i_rx_event             (rx_event),
      .i_tx_event             (tx_event),
      .i_drop_event_ingress   (ingress_drop_event),
      .i_drop_event_pipe      (pipe_drop_event),
      .i_drop_event_egress    (egress_drop_event),
      .i_bank_enter           (bank_enter),
      .i_bank_leave_ingress   (bank_leave_ingress),
      .i_bank_leave_egress    (bank_leave_egress),
      .i_ecc                  (ecc_event),
      .i_unit_init_done       (unit_init_done),
      .o_init_done            (o_init_done),
      .i_buffer_free_cells    (free_cells),
      .i_buffer_reserved_cells(reserved_cells),
      .i_buffer_held_cells    (held_cells)
  );

`ifndef SYNTHESIS
  logic [N_SCRUB_UNITS-1:0] scrub_answered;

  for (genvar unit = 0; unit < N_SCRUB_UNITS; unit++) begin : g_scrub_answered
    assign scrub_answered[unit] = scrub_rsp[unit].valid;
  end

  // Only the addressed unit answers, so the OR of the answers is exact
  a_one_scrub_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(scrub_answered));

  a_buffer_cells_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_cells) + 32'(reserved_cells) + 32'(held_cells) == N_CELLS);

  // The egress pipeline leaves the bypass flags and the egress fields of
  // ingress packets clear
  a_ingress_no_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !launch_ahead.bypass && !launch_side.bypass && launch_side.egress_desc == '0);

  // Each landed header comes from a launch 60 cycles earlier. A register
  // chain keeps the launches, because Verilator handles a $past of that
  // depth poorly.
  logic [EGRESS_LANDING_LATENCY-2:0] launch_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_history_r <= '0;
    end else begin
      launch_history_r <= {launch_history_r[EGRESS_LANDING_LATENCY-3:0], egress_launch_ahead.valid};
    end
  end

  a_egress_landing_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      egress_header_valid |-> launch_history_r[EGRESS_LANDING_LATENCY-2]);
`endif

endmodule
