// Egress scheduler and launch

module mns_egress
  import mns_pkg::*;
  import mns_egress_pkg::*;
#(
    parameter int N_OUTPUTS = 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_init_done,
    input  cfg_wr_t                      i_cfg,
    // Enqueue from the header writer
    input  logic                         i_enq_valid,
    input  enq_t                         i_enq,
    // Host credits, NIC build only
    input  logic                         i_credit_valid,
    output logic                         o_credit_ready,
    input  module_id_t                   i_credit_queue,
    input  logic         [         15:0] i_credit_count,
    input  logic         [N_MODULES-1:0] i_drop_mode,
    // Buffer read port 0, header cell 0
    output logic                         o_read_valid,
    output cell_t                        o_read_cell,
    output logic                         o_read_release,
    output module_id_t                   o_read_module,
    input  logic                         i_read_ready,
    input  logic                         i_read_data_valid,
    input  logic         [   CELL_W-1:0] i_read_data,
    input  cell_count_t  [N_MODULES-1:0] i_module_usage,
    // Egress maintenance slots
    input  logic                         i_egress_maint_valid,
    input  maint_t                       i_egress_maint,
    output logic                         o_egress_maint_ready,
    // Launch into the egress parser
    output ahead_t                       o_ahead,
    output logic         [ WINDOW_W-1:0] o_window,
    output window_len_t                  o_window_len,
    output hv_side_t                     o_side,
    output egress_meta_t                 o_meta,
    // Landing
    input  land_ev_t                     i_land,
    input  logic         [N_OUTPUTS-1:0] i_slot_free,
    output logic                         o_init_done
);

  localparam int OUTPUT_W = $clog2(N_OUTPUTS) > 0 ? $clog2(N_OUTPUTS) : 1;
  localparam int OUTPUT_SLOTS = LANDING_SLOTS / N_OUTPUTS;
  localparam int RING_W = $clog2(OUTPUT_SLOTS);
  localparam int FREE_W = $clog2(OUTPUT_SLOTS + 1);
  localparam int ISSUE_W = $bits(issue_t);
  localparam int DESC_W = $bits(desc_row_t);
  localparam bit USE_CREDITS = N_OUTPUTS == 1;
  localparam module_id_t OPERATOR_ID = MODULE_W'(OPERATOR_MODULE);
  localparam header_len_t WINDOW_HEADER_BYTES = HEADER_LEN_W'(WINDOW_BYTES);
  localparam logic [FREE_W-1:0] FREE_ALL = FREE_W'(OUTPUT_SLOTS);

  typedef logic [OUTPUT_W-1:0] output_t;
  typedef logic [RING_W-1:0] ring_t;
  typedef logic [FREE_W-1:0] free_t;

  // Configuration
  logic                            cfg_valid_r;
  logic                            cfg_egress_r;
  cfg_res_t                        cfg_res_r;
  module_id_t                      cfg_module_r;
  logic                            cfg_bank_r;
  logic         [ CFG_INDEX_W-1:0] cfg_index_r;
  quantum_t                        cfg_quantum_r;
  logic                            unused_cfg;
  logic                            quantum_wr       [N_OUTPUTS];
  logic                            enable_wr;
  logic         [    N_QUEUES-1:0] enable_r         [        2];
  logic                            init_done_r;

  // Enqueue and cycle counter
  cycle_t                          cycle_r;
  logic                            enq_valid_r;
  enq_t                            enq_r;
  cycle_t                          enq_cycle_r;
  desc_row_t                       enq_desc;
  entry_t                          enq_entry;
  logic         [    N_QUEUES-1:0] drop_mode_r;

  // Scheduling
  logic                            deq_valid        [N_OUTPUTS];
  module_id_t                      deq_queue        [N_OUTPUTS];
  logic         [    N_QUEUES-1:0] credit_ok        [N_OUTPUTS];
  logic         [   N_OUTPUTS-1:0] issue_valid;
  issue_t       [   N_OUTPUTS-1:0] issue_head;
  logic         [   N_OUTPUTS-1:0] issue_pop;

  // Launch selection and descriptor read
  logic                            select_valid;
  output_t                         select_output;
  output_t                         launch_pointer_r;
  logic                            load;
  logic         [      DESC_W-1:0] desc_rd_data;

  // Launch candidate
  logic                            cand_valid_r;
  logic                            cand_first_r;
  output_t                         cand_output_r;
  issue_t                          cand_r;
  desc_row_t                       cand_row;
  desc_row_t                       row_r;

  // Launch in cycle K - 1, when the buffer takes the read
  issue_t                          launch_issue;
  output_t                         launch_output;
  logic                            launch_taken;
  logic                            launch_direct;
  logic                            drop_now;
  logic                            enable_now;
  logic                            enable_forward;
  logic                            pass_now;
  ahead_t                          ahead_nxt;
  ahead_t                          ahead_r;

  // Maintenance slots
  logic                            maint_ready_r;
  logic                            maint_take;
  logic                            maint_slot_r;
  maint_t                          maint_r;

  // Launch pipeline, K, K + 1 and K + 2
  logic                            k_valid_r;
  logic                            k_direct_r;
  logic                            k_maint_r;
  logic                            k_drop_r;
  logic                            k_pass_r;
  output_t                         k_output_r;
  issue_t                          k_issue_r;
  desc_row_t                       k_row_r;
  maint_t                          k_maint_slot_r;
  desc_row_t                       k_row;
  logic                            s1_valid_r;
  logic                            s1_maint_r;
  logic                            s1_drop_r;
  logic                            s1_pass_r;
  output_t                         s1_output_r;
  issue_t                          s1_issue_r;
  desc_row_t                       s1_row_r;
  maint_t                          s1_maint_slot_r;
  hc_slot_t                        hc_slot_r;
  hv_side_t                        side_nxt;
  egress_meta_t                    meta_nxt;
  window_len_t                     window_len_nxt;
  logic         [WINDOW_BYTES-1:0] mask_nxt;
  logic         [    WINDOW_W-1:0] window_nxt;
  hv_side_t                        side_r;
  egress_meta_t                    meta_r;
  window_len_t                     window_len_r;
  logic         [    WINDOW_W-1:0] window_r;

  if (N_OUTPUTS < 1 || N_OUTPUTS > N_PORTS_MAX || LANDING_SLOTS % N_OUTPUTS != 0) begin : g_bad_outputs
    $error("N_OUTPUTS must be 1 to %0d and divide the landing slots", N_PORTS_MAX);
  end

  // Round robin pick of the first requester at or after a pointer
  function automatic output_t pick(input logic [N_OUTPUTS-1:0] request, input output_t pointer);
    output_t choice;
    logic    found;
    int      index;
    choice = pointer;
    found  = 1'b0;
    for (int step = 0; step < N_OUTPUTS; step++) begin
      index = 32'(pointer) + step;
      if (index >= N_OUTPUTS) begin
        index = index - N_OUTPUTS;
      end
      if (!found && request[index]) begin
        choice = OUTPUT_W'(index);
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  function automatic output_t after(input output_t grant);
    return 32'(grant) == N_OUTPUTS - 1 ? '0 : grant + 1'b1;
  endfunction

  // Register the configuration bus, the enqueue and drop mode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_valid_r <= 1'b0;
      enq_valid_r <= 1'b0;
      init_done_r <= 1'b0;
      cycle_r     <= '0;
      drop_mode_r <= '0;
    end else begin
      cfg_valid_r <= i_cfg.valid;
      enq_valid_r <= i_enq_valid;
      init_done_r <= 1'b1;
      cycle_r     <= cycle_r + 1'b1;
      drop_mode_r <= i_drop_mode;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_egress_r  <= i_cfg.egress;
    cfg_res_r     <= i_cfg.res;
    cfg_module_r  <= i_cfg.module_id;
    cfg_bank_r    <= i_cfg.bank;
    cfg_index_r   <= i_cfg.index;
    cfg_quantum_r <= i_cfg.data[QUANTUM_W-1:0];
    enq_r         <= i_enq;
    enq_cycle_r   <= cycle_r;
  end

  // Quanta and enables are flops without check bits
  assign unused_cfg = ^{i_cfg.stage, i_cfg.inject_single, i_cfg.inject_double,
                        i_cfg.data[CFG_DATA_W-1:QUANTUM_W]};

  // Egress enable rows, one per module and bank
  assign enable_wr = cfg_valid_r && cfg_egress_r && cfg_res_r == RES_MODULE_ENABLE &&
      cfg_index_r == '0 && cfg_module_r < QUEUE_LIMIT;

  for (genvar bank = 0; bank < 2; bank++) begin : g_enable
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        enable_r[bank] <= '0;
      end else if (enable_wr && cfg_bank_r == 1'(bank)) begin
        enable_r[bank][module_index_t'(cfg_module_r)] <= cfg_quantum_r[0];
      end
    end
  end

  // Queues hold no table, so there is nothing to sweep
  assign o_init_done = init_done_r;

  // Split the descriptor between the lists and the descriptor RAM
  assign enq_entry.bank = enq_r.bank;
  assign enq_entry.first_cell = enq_r.header_cell[0];
  assign enq_entry.length = enq_r.length;
  assign enq_desc.bridged = enq_r.bridged;
  assign enq_desc.enq_cycle = enq_cycle_r;
  assign enq_desc.header_cell = enq_r.header_cell[1];
  assign enq_desc.header_len = enq_r.header_len;
  assign enq_desc.payload_head = enq_r.payload_head;
  assign enq_desc.payload_cells = enq_r.payload_cells;

  // Credits on the host output only, none spent in drop mode
  if (USE_CREDITS) begin : g_credits
    logic                spend;
    logic [N_QUEUES-1:0] host_credit_ok;
    logic                unused_land_port;

    assign spend = deq_valid[0] && !drop_mode_r[module_index_t'(deq_queue[0])];

    mns_egress_credits u_credits (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_init_done      (i_init_done),
        .i_credit_valid   (i_credit_valid),
        .o_credit_ready   (o_credit_ready),
        .i_credit_queue   (i_credit_queue),
        .i_credit_count   (i_credit_count),
        .i_give_back_valid(i_land.valid && i_land.credit),
        .i_give_back_queue(i_land.module_id),
        .i_spend_valid    (spend),
        .i_spend_queue    (deq_queue[0]),
        .o_credit_ok      (host_credit_ok)
    );

    assign credit_ok[0] = host_credit_ok | drop_mode_r;
    assign unused_land_port = ^i_land.out_port;
  end else begin : g_no_credits
    logic unused_credit;

    assign unused_credit = ^{i_credit_valid, i_credit_queue, i_credit_count, i_init_done, i_land.credit};
    assign o_credit_ready = 1'b0;
    for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_credit_ok
      assign credit_ok[out] = '1;
    end
  end

  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_output
    logic                                    enq_here;
    logic                                    land_here;
    logic   [                  N_QUEUES-1:0] head_valid;
    entry_t [                  N_QUEUES-1:0] head_entry;
    entry_t                                  deq_entry;
    issue_t                                  issue_in;
    logic                                    issue_full;
    logic                                    issue_empty;
    logic   [                   ISSUE_W-1:0] issue_bits;
    logic   [$clog2(ISSUE_FIFO_DEPTH+1)-1:0] unused_issue_count;
    free_t                                   free_r;
    ring_t                                   ring_r;
    logic                                    decide;

    assign enq_here = enq_valid_r && (N_OUTPUTS == 1 || 32'(enq_r.port) == out);
    assign land_here = i_land.valid && (N_OUTPUTS == 1 || 32'(i_land.out_port) == out);
    assign quantum_wr[out] = cfg_valid_r && !cfg_egress_r && cfg_res_r == RES_DWRR_QUANTUM &&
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

    // Decide only with room in the issue FIFO and a free landing slot
    assign decide = !issue_full && free_r != '0;

    mns_egress_dwrr u_dwrr (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_quantum_wr     (quantum_wr[out]),
        .i_quantum_queue  (cfg_module_r),
        .i_quantum        (cfg_quantum_r),
        .i_head_valid     (head_valid),
        .i_head_entry     (head_entry),
        .i_credit_ok      (credit_ok[out]),
        .i_issue_ready    (decide),
        .i_land_valid     (land_here),
        .i_land_queue     (i_land.module_id),
        .i_land_correction(i_land.correction),
        .o_deq_valid      (deq_valid[out]),
        .o_deq_queue      (deq_queue[out])
    );

    // Reserve landing slots in ring order, a freed slot counts from the next cycle
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        free_r <= FREE_ALL;
        ring_r <= '0;
      end else begin
        free_r <= free_r - free_t'(deq_valid[out]) + free_t'(i_slot_free[out]);
        if (deq_valid[out]) begin
          ring_r <= ring_r + 1'b1;
        end
      end
    end

    // Issued packets wait here for the launch
    assign issue_in.module_id = deq_queue[out];
    assign issue_in.entry = deq_entry;
    assign issue_in.issue_cycle = cycle_r;
    assign issue_in.usage = i_module_usage[module_index_t'(deq_queue[out])];
    assign issue_in.credit_spent = USE_CREDITS && !drop_mode_r[module_index_t'(deq_queue[out])];
    assign issue_in.slot = LANDING_SLOT_W'(out * OUTPUT_SLOTS) + LANDING_SLOT_W'(ring_r);

    mns_fifo #(
        .WIDTH(ISSUE_W),
        .DEPTH(ISSUE_FIFO_DEPTH)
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
    assign issue_pop[out]   = load && select_output == OUTPUT_W'(out);

`ifndef SYNTHESIS
    a_free_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r <= FREE_ALL);
    a_slot_free_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_free[out] |-> free_r != FREE_ALL);
    a_issue_with_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_valid[out] |-> free_r != '0 && !issue_full);
`endif
  end

  // Pick the next issued packet round robin over the outputs. Its row is
  // read in every cycle in which it waits, because the candidate keeps its
  // own row from its first cycle on.
  assign select_valid = |issue_valid;
  assign select_output = pick(issue_valid, launch_pointer_r);
  assign load = select_valid && (!cand_valid_r || launch_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_pointer_r <= '0;
    end else if (load) begin
      launch_pointer_r <= after(select_output);
    end
  end

  // Descriptors by first header cell
  mns_ram_1r1w #(
      .DEPTH(N_CELLS),
      .WIDTH(DESC_W)
  ) u_desc (
      .i_clk         (i_clk),
      .i_wr_en       (enq_valid_r),
      .i_wr_addr     (enq_r.header_cell[0]),
      .i_wr_data     (enq_desc),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (select_valid),
      .i_rd_addr     (issue_head[select_output].entry.first_cell),
      .o_rd_data     (desc_rd_data)
  );

  // Hold the candidate until the buffer takes its header cell 0 read. A
  // packet taken from its FIFO goes straight to the read port when no
  // candidate waits, and becomes the candidate only if the read is refused.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_first_r <= 1'b0;
    end else begin
      cand_first_r <= load;
      if (load) begin
        cand_valid_r <= !launch_direct;
      end else if (launch_taken) begin
        cand_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cand_r        <= issue_head[select_output];
      cand_output_r <= select_output;
    end
  end

  assign cand_row = cand_first_r ? desc_row_t'(desc_rd_data) : row_r;

  always_ff @(posedge i_clk) begin
    row_r <= cand_row;
  end

  // Launch the candidate first, else the selected FIFO head
  assign launch_issue = cand_valid_r ? cand_r : issue_head[select_output];
  assign launch_output = cand_valid_r ? cand_output_r : select_output;

  // Present the read, except in the cycle after a maintenance slot is taken
  assign o_read_valid = (cand_valid_r || select_valid) && !maint_slot_r;
  assign o_read_cell = launch_issue.entry.first_cell;
  assign o_read_release = o_read_valid;
  assign o_read_module = launch_issue.module_id;
  assign launch_taken = o_read_valid && i_read_ready;

  assign launch_direct = launch_taken && !cand_valid_r;

  // Decide the treatment when the read is taken. An enable row written in
  // this cycle is forwarded, so that a row on the bus in t still counts
  // from the launch in t + 2.
  assign drop_now = i_drop_mode[module_index_t'(launch_issue.module_id)];
  assign enable_forward = enable_wr && cfg_bank_r == launch_issue.entry.bank &&
      cfg_module_r == launch_issue.module_id;
  assign enable_now = enable_forward ? cfg_quantum_r[0] :
      enable_r[launch_issue.entry.bank][module_index_t'(launch_issue.module_id)];
  assign pass_now = !enable_now;

  assign ahead_nxt.bypass = launch_taken && (drop_now || pass_now);
  assign ahead_nxt.valid = launch_taken || maint_slot_r;
  assign ahead_nxt.module_id = maint_slot_r ? OPERATOR_ID : launch_issue.module_id;
  assign ahead_nxt.bank = !maint_slot_r && launch_issue.entry.bank;

  // Cycle K, the ahead record leaves from a flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r   <= '0;
      k_valid_r <= 1'b0;
      k_maint_r <= 1'b0;
    end else begin
      ahead_r   <= ahead_nxt;
      k_valid_r <= launch_taken;
      k_maint_r <= maint_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    k_direct_r     <= launch_direct;
    k_drop_r       <= drop_now;
    k_pass_r       <= pass_now;
    k_output_r     <= launch_output;
    k_issue_r      <= launch_issue;
    k_row_r        <= cand_row;
    k_maint_slot_r <= maint_r;
  end

  assign o_ahead = ahead_r;

  // A packet launched straight from its FIFO gets its row from the RAM now
  assign k_row   = k_direct_r ? desc_row_t'(desc_rd_data) : k_row_r;

  // Take a maintenance slot as soon as it is offered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_ready_r <= 1'b0;
      maint_slot_r  <= 1'b0;
    end else begin
      maint_ready_r <= i_init_done;
      maint_slot_r  <= maint_take;
    end
  end

  assign o_egress_maint_ready = maint_ready_r;
  assign maint_take = i_egress_maint_valid && maint_ready_r;

  always_ff @(posedge i_clk) begin
    if (maint_take) begin
      maint_r <= i_egress_maint;
    end
  end

  // Cycle K + 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_maint_r <= 1'b0;
    end else begin
      s1_valid_r <= k_valid_r;
      s1_maint_r <= k_maint_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_drop_r       <= k_drop_r;
    s1_pass_r       <= k_pass_r;
    s1_output_r     <= k_output_r;
    s1_issue_r      <= k_issue_r;
    s1_row_r        <= k_row;
    s1_maint_slot_r <= k_maint_slot_r;
  end

  // Build the sideband, metadata and window
  assign window_len_nxt = s1_row_r.header_len > WINDOW_HEADER_BYTES ?
      WINDOW_LEN_W'(WINDOW_BYTES) : WINDOW_LEN_W'(s1_row_r.header_len);

  always_comb begin
    for (int index = 0; index < WINDOW_BYTES; index++) begin
      mask_nxt[index] = s1_valid_r && index < 32'(window_len_nxt);
    end
  end

  // Mask header cell 0 past the window length before its register
  always_comb begin
    for (int index = 0; index < WINDOW_BYTES; index++) begin
      window_nxt[index*8+:8] = mask_nxt[index] ? i_read_data[index*8+:8] : 8'h00;
    end
  end

  always_comb begin
    side_nxt = '0;
    meta_nxt = '0;
    if (s1_valid_r) begin
      side_nxt.valid = 1'b1;
      side_nxt.module_id = s1_issue_r.module_id;
      side_nxt.bank = s1_issue_r.entry.bank;
      side_nxt.desc.payload_head = s1_row_r.payload_head;
      side_nxt.desc.payload_cells = s1_row_r.payload_cells;
      side_nxt.desc.header_cells = s1_row_r.header_len > WINDOW_HEADER_BYTES ? 2'd2 : 2'd1;
      side_nxt.desc.length = s1_issue_r.entry.length;
      side_nxt.drop = s1_drop_r;
      side_nxt.reason = s1_drop_r ? DROP_MODULE_RELOAD : DROP_NONE;
      side_nxt.bypass = s1_pass_r && !s1_drop_r;
      side_nxt.egress_desc.out_port = PORT_W'(s1_output_r);
      side_nxt.egress_desc.slot = s1_issue_r.slot;
      side_nxt.egress_desc.header_len = s1_row_r.header_len;
      side_nxt.egress_desc.header_cell1 = s1_row_r.header_cell;
      side_nxt.egress_desc.credit_spent = s1_issue_r.credit_spent;
      meta_nxt.bridged = s1_row_r.bridged;
      meta_nxt.delay = s1_issue_r.issue_cycle - s1_row_r.enq_cycle;
      meta_nxt.usage = s1_issue_r.usage;
    end
    if (s1_maint_r) begin
      side_nxt.maint = s1_maint_slot_r;
    end
    side_nxt.slot = hc_slot_r;
  end

  // Cycle K + 2, the header cache slot advances on each launch and maintenance slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hc_slot_r    <= '0;
      side_r       <= '0;
      meta_r       <= '0;
      window_len_r <= '0;
    end else begin
      if (s1_valid_r || s1_maint_r) begin
        hc_slot_r <= hc_slot_r + 1'b1;
      end
      side_r       <= side_nxt;
      meta_r       <= meta_nxt;
      window_len_r <= s1_valid_r ? window_len_nxt : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    window_r <= window_nxt;
  end

  assign o_window = window_r;
  assign o_window_len = window_len_r;
  assign o_side = side_r;
  assign o_meta = meta_r;

`ifndef SYNTHESIS
  // Rows whose header cell 0 is still held, for the check below
  logic row_live_r[N_CELLS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int row = 0; row < N_CELLS; row++) begin
        row_live_r[row] <= 1'b0;
      end
    end else begin
      if (launch_taken) begin
        row_live_r[launch_issue.entry.first_cell] <= 1'b0;
      end
      if (enq_valid_r) begin
        row_live_r[enq_r.header_cell[0]] <= 1'b1;
      end
    end
  end

  a_row_read_before_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select_valid |-> row_live_r[issue_head[select_output].entry.first_cell]);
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
  a_enq_cell_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enq_valid_r |-> !row_live_r[enq_r.header_cell[0]]);
  a_land_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_land.valid |-> i_land.module_id < QUEUE_LIMIT && 32'(i_land.out_port) < N_OUTPUTS);
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_valid && !i_read_ready |=> cand_valid_r && $stable(
      o_read_cell
  ));
  a_data_with_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_data_valid == s1_valid_r);
  a_maint_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_egress_maint_valid && !o_egress_maint_ready |=> i_egress_maint_valid);
  a_no_launch_after_maint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_take |=> !launch_taken);
`endif

endmodule
