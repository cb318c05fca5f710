// Egress scheduler and cell reader

module mns_egress
  import mns_pkg::*;
  import mns_egress_pkg::*;
#(
    parameter int N_OUTPUTS = 1,
    parameter int OUT_BYTES = 128
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_init_done,
    input  cfg_wr_t                                i_cfg,
    // Enqueue from the header writer
    input  logic                                   i_enq_valid,
    input  enq_t                                   i_enq,
    // Buffer read port
    output logic                                   o_read_valid,
    output cell_t                                  o_read_cell,
    output logic                                   o_read_release,
    output module_id_t                             o_read_module,
    input  logic                                   i_read_ready,
    input  logic                                   i_read_data_valid,
    input  logic       [               CELL_W-1:0] i_read_data,
    input  cell_t                                  i_read_next,
    // Transmit streams
    output logic       [            N_OUTPUTS-1:0] o_tx_tvalid,
    input  logic       [            N_OUTPUTS-1:0] i_tx_tready,
    output logic       [N_OUTPUTS*OUT_BYTES*8-1:0] o_tx_tdata,
    output logic       [  N_OUTPUTS*OUT_BYTES-1:0] o_tx_tkeep,
    output logic       [            N_OUTPUTS-1:0] o_tx_tlast,
    output logic       [   N_OUTPUTS*MODULE_W-1:0] o_tx_tdest,
    // Host credits, NIC build only
    input  logic                                   i_credit_valid,
    output logic                                   o_credit_ready,
    input  module_id_t                             i_credit_queue,
    input  logic       [                     15:0] i_credit_count,
    output count_ev_t                              o_tx_event,
    output logic                                   o_init_done
);

  localparam int OUT_W = OUT_BYTES * 8;
  localparam int ISSUE_DEPTH = 4;
  localparam int RETURN_DEPTH = N_OUTPUTS == 1 ? 8 : 4;
  localparam int ISSUE_W = $bits(issue_t);

  logic                         cfg_valid_r;
  cfg_res_t                     cfg_res_r;
  module_id_t                   cfg_module_r;
  logic       [CFG_INDEX_W-1:0] cfg_index_r;
  quantum_t                     cfg_quantum_r;
  logic                         unused_cfg;
  logic                         quantum_wr    [N_OUTPUTS];
  logic                         init_done_r;

  logic                         enq_valid_r;
  enq_t                         enq_r;
  desc_row_t                    enq_desc;
  entry_t                       enq_entry;

  logic                         deq_valid     [N_OUTPUTS];
  module_id_t                   deq_queue     [N_OUTPUTS];
  logic       [   N_QUEUES-1:0] credit_ok     [N_OUTPUTS];
  logic       [  N_OUTPUTS-1:0] issue_valid;
  issue_t     [  N_OUTPUTS-1:0] issue_head;
  logic       [  N_OUTPUTS-1:0] issue_pop;
  logic       [  N_OUTPUTS-1:0] cell_valid;
  cell_data_t                   cell_data;
  logic       [  N_OUTPUTS-1:0] cell_pop;

  if (N_OUTPUTS < 1 || N_OUTPUTS > N_PORTS_MAX) begin : g_bad_outputs
    $error("N_OUTPUTS must be 1 to %0d", N_PORTS_MAX);
  end

  // Register the configuration bus and the enqueue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_valid_r <= 1'b0;
      enq_valid_r <= 1'b0;
      init_done_r <= 1'b0;
    end else begin
      cfg_valid_r <= i_cfg.valid;
      enq_valid_r <= i_enq_valid;
      init_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_res_r     <= i_cfg.res;
    cfg_module_r  <= i_cfg.module_id;
    cfg_index_r   <= i_cfg.index;
    cfg_quantum_r <= i_cfg.data[QUANTUM_W-1:0];
    enq_r         <= i_enq;
  end

  // Quanta are flops without check bits, and they are not banked
  assign unused_cfg = ^{i_cfg.stage, i_cfg.bank, i_cfg.inject_single, i_cfg.inject_double,
                        i_cfg.data[CFG_DATA_W-1:QUANTUM_W]};

  // Queues hold no table, so there is nothing to sweep
  assign o_init_done = init_done_r;

  // Split the descriptor between the lists and the descriptor RAM
  assign enq_entry.first_cell = enq_r.header_cell[0];
  assign enq_entry.length = enq_r.length;
  assign enq_desc.header_cell = enq_r.header_cell[1];
  assign enq_desc.header_len = enq_r.header_len;
  assign enq_desc.payload_head = enq_r.payload_head;
  assign enq_desc.payload_cells = enq_r.payload_cells;

  // Credits on the host output only
  if (N_OUTPUTS == 1) begin : g_credits
    mns_egress_credits u_credits (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_init_done   (i_init_done),
        .i_credit_valid(i_credit_valid),
        .o_credit_ready(o_credit_ready),
        .i_credit_queue(i_credit_queue),
        .i_credit_count(i_credit_count),
        .i_spend_valid (deq_valid[0]),
        .i_spend_queue (deq_queue[0]),
        .o_credit_ok   (credit_ok[0])
    );
  end else begin : g_no_credits
    logic unused_credit;

    assign unused_credit  = ^{i_credit_valid, i_credit_queue, i_credit_count, i_init_done};
    assign o_credit_ready = 1'b0;
    for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_credit_ok
      assign credit_ok[out] = '1;
    end
  end

  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_output
    logic                               enq_here;
    logic   [             N_QUEUES-1:0] head_valid;
    entry_t [             N_QUEUES-1:0] head_entry;
    entry_t                             deq_entry;
    issue_t                             issue_in;
    logic                               issue_full;
    logic                               issue_empty;
    logic   [              ISSUE_W-1:0] issue_bits;
    logic   [$clog2(ISSUE_DEPTH+1)-1:0] unused_issue_count;

    assign enq_here = enq_valid_r && (N_OUTPUTS == 1 || 32'(enq_r.port) == out);
    assign quantum_wr[out] = cfg_valid_r && cfg_res_r == RES_DWRR_QUANTUM &&
        32'(cfg_index_r) == out && cfg_module_r < QUEUE_LIMIT;

    mns_egress_queues u_queues (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enq_valid (enq_here),
        .i_enq_queue (enq_r.module_id),
        .i_enq_entry (enq_entry),
        .i_deq_valid (deq_valid[out]),
        .i_deq_queue (deq_queue[out]),
        .o_head_valid(head_valid),
        .o_head_entry(head_entry),
        .o_deq_entry (deq_entry)
    );

    mns_egress_dwrr u_dwrr (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_quantum_wr   (quantum_wr[out]),
        .i_quantum_queue(cfg_module_r),
        .i_quantum      (cfg_quantum_r),
        .i_head_valid   (head_valid),
        .i_head_entry   (head_entry),
        .i_credit_ok    (credit_ok[out]),
        .i_issue_ready  (!issue_full),
        .o_deq_valid    (deq_valid[out]),
        .o_deq_queue    (deq_queue[out])
    );

    // Scheduled packets wait here for the cell reader
    assign issue_in.module_id = deq_queue[out];
    assign issue_in.entry = deq_entry;

    mns_fifo #(
        .WIDTH(ISSUE_W),
        .DEPTH(ISSUE_DEPTH)
    ) u_issue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (deq_valid[out]),
        .i_push_data(issue_in),
        .o_full     (issue_full),
        .i_pop      (issue_pop[out]),
        .o_pop_data (issue_bits),
        .o_empty    (issue_empty),
        .o_count    (unused_issue_count)
    );

    assign issue_valid[out] = !issue_empty;
    assign issue_head[out]  = issue_t'(issue_bits);

    mns_egress_stream #(
        .OUT_BYTES   (OUT_BYTES),
        .RETURN_DEPTH(RETURN_DEPTH)
    ) u_stream (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cell_valid(cell_valid[out]),
        .i_cell      (cell_data),
        .o_cell_pop  (cell_pop[out]),
        .o_tx_tvalid (o_tx_tvalid[out]),
        .i_tx_tready (i_tx_tready[out]),
        .o_tx_tdata  (o_tx_tdata[out*OUT_W+:OUT_W]),
        .o_tx_tkeep  (o_tx_tkeep[out*OUT_BYTES+:OUT_BYTES]),
        .o_tx_tlast  (o_tx_tlast[out]),
        .o_tx_tdest  (o_tx_tdest[out*MODULE_W+:MODULE_W])
    );
  end

  mns_egress_reader #(
      .N_OUTPUTS   (N_OUTPUTS),
      .RETURN_DEPTH(RETURN_DEPTH)
  ) u_reader (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_desc_wr_valid  (enq_valid_r),
      .i_desc_wr_cell   (enq_r.header_cell[0]),
      .i_desc_wr_row    (enq_desc),
      .i_issue_valid    (issue_valid),
      .i_issue          (issue_head),
      .o_issue_pop      (issue_pop),
      .o_read_valid     (o_read_valid),
      .o_read_cell      (o_read_cell),
      .o_read_release   (o_read_release),
      .o_read_module    (o_read_module),
      .i_read_ready     (i_read_ready),
      .i_read_data_valid(i_read_data_valid),
      .i_read_data      (i_read_data),
      .i_read_next      (i_read_next),
      .o_cell_valid     (cell_valid),
      .o_cell           (cell_data),
      .i_cell_pop       (cell_pop),
      .o_tx_event       (o_tx_event)
  );

`ifndef SYNTHESIS
  a_enq_module_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid |-> i_enq.module_id < QUEUE_LIMIT);
  a_enq_output_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid |-> 32'(i_enq.port) < N_OUTPUTS);
  a_enq_header_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid |-> i_enq.header_len != '0 && i_enq.header_len <= HEADER_LEN_W'(HEADER_MAX_BYTES));
  a_enq_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid |-> i_enq.length >= len_t'(i_enq.header_len));
`endif

endmodule
