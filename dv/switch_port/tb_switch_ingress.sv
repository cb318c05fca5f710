// Switch port stage and ingress testbench top

module tb_switch_ingress
  import mns_pkg::*;
  import mns_switch_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Receive ports
    input  logic          [           SWITCH_PORTS-1:0] i_rx_tvalid,
    output logic          [           SWITCH_PORTS-1:0] o_rx_tready,
    input  logic          [    SWITCH_PORTS*BEAT_W-1:0] i_rx_tdata,
    input  logic          [SWITCH_PORTS*BEAT_BYTES-1:0] i_rx_tkeep,
    input  logic          [           SWITCH_PORTS-1:0] i_rx_tlast,
    input  logic          [    SWITCH_PORTS*USER_W-1:0] i_rx_tuser,
    output rx_word_t                                    o_word,
    // Configuration and module state
    input  cfg_wr_t                                     i_cfg,
    input  scrub_req_t                                  i_scrub,
    output scrub_rsp_t                                  o_scrub,
    input  logic          [              N_MODULES-1:0] i_active_bank,
    input  logic          [              N_MODULES-1:0] i_drop_mode,
    input  logic                                        i_maint_valid,
    input  maint_t                                      i_maint,
    output logic                                        o_maint_ready,
    // Parser
    output ahead_t                                      o_ahead,
    output logic          [               WINDOW_W-1:0] o_window,
    output window_len_t                                 o_window_len,
    output hv_side_t                                    o_side,
    // Buffer
    output logic                                        o_admit_valid,
    output module_id_t                                  o_admit_module,
    output cell_count_t                                 o_admit_cells,
    output port_t                                       o_admit_port,
    input  admit_result_t                               i_admit_result,
    output logic                                        o_payload_valid,
    output port_t                                       o_payload_port,
    output logic          [                 WORD_W-1:0] o_payload_data,
    output logic          [           WORD_COUNT_W-1:0] o_payload_bytes,
    output logic                                        o_payload_last,
    output logic                                        o_end_valid,
    output port_t                                       o_end_port,
    output module_id_t                                  o_end_module,
    output logic                                        o_end_keep,
    input  cell_t                                       i_end_payload_head,
    input  logic          [                        5:0] i_end_payload_cells,
    // Events
    output count_ev_t                                   o_rx_event,
    output drop_ev_t                                    o_drop_event,
    output ecc_ev_t                                     o_ecc,
    output logic                                        o_init_done
);

  rx_word_t word;
  rx_head_t next_head;

  mns_switch_port u_port (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_done(o_init_done),
      .i_rx_tvalid(i_rx_tvalid),
      .o_rx_tready(o_rx_tready),
      .i_rx_tdata (i_rx_tdata),
      .i_rx_tkeep (i_rx_tkeep),
      .i_rx_tlast (i_rx_tlast),
      .i_rx_tuser (i_rx_tuser),
      .o_word     (word),
      .o_next_head(next_head)
  );

  assign o_word = word;

  mns_ingress #(
      .N_PORTS(SWITCH_PORTS)
  ) u_ingress (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_word             (word),
      .i_next_head        (next_head),
      .i_cfg              (i_cfg),
      .i_scrub            (i_scrub),
      .o_scrub            (o_scrub),
      .i_active_bank      (i_active_bank),
      .i_drop_mode        (i_drop_mode),
      .i_maint_valid      (i_maint_valid),
      .i_maint            (i_maint),
      .o_maint_ready      (o_maint_ready),
      .o_ahead            (o_ahead),
      .o_window           (o_window),
      .o_window_len       (o_window_len),
      .o_side             (o_side),
      .o_admit_valid      (o_admit_valid),
      .o_admit_module     (o_admit_module),
      .o_admit_cells      (o_admit_cells),
      .o_admit_port       (o_admit_port),
      .i_admit_result     (i_admit_result),
      .o_payload_valid    (o_payload_valid),
      .o_payload_port     (o_payload_port),
      .o_payload_data     (o_payload_data),
      .o_payload_bytes    (o_payload_bytes),
      .o_payload_last     (o_payload_last),
      .o_end_valid        (o_end_valid),
      .o_end_port         (o_end_port),
      .o_end_module       (o_end_module),
      .o_end_keep         (o_end_keep),
      .i_end_payload_head (i_end_payload_head),
      .i_end_payload_cells(i_end_payload_cells),
      .o_rx_event         (o_rx_event),
      .o_drop_event       (o_drop_event),
      .o_ecc              (o_ecc),
      .o_init_done        (o_init_done)
  );

endmodule
