// Parse program overlay

module mns_parser_program
  import mns_pkg::*;
  import mns_parser_pkg::*;
#(
    parameter bit EGRESS = 1'b0
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  ahead_t         i_read,
    // Stage field and data bits past the state row are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_wr_t        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scrub_req_t     i_scrub,
    output scrub_rsp_t     o_scrub,
    output program_t       o_program,
    output window_select_t o_first_select,
    output logic           o_double,
    output ecc_ev_t        o_ecc,
    output logic           o_init_done
);

  logic                                 cfg_valid_r;
  cfg_res_t                             cfg_res_r;
  module_id_t                           cfg_module_r;
  logic                                 cfg_bank_r;
  logic            [   CFG_INDEX_W-1:0] cfg_index_r;
  logic                                 cfg_single_r;
  logic                                 cfg_double_r;
  logic            [   STATE_ROW_W-1:0] cfg_data_r;
  logic            [      N_STATES-1:0] state_init_done;
  logic            [ N_TRANSITIONS-1:0] transition_init_done;
  logic                                 init_done;
  logic            [      RAM_ID_W-1:0] ram_state;
  logic            [      RAM_ID_W-1:0] ram_transition;

  logic                                 state_write;
  logic                                 transition_write;
  logic            [PROGRAM_ADDR_W-1:0] write_row;

  // Scrub answers carry data only for the segment entries of the stages
  /* verilator lint_off UNUSEDSIGNAL */
  scrub_req_t                           scrub_r;
  state_row_t      [      N_STATES-1:0] scrub_state_data;
  transition_row_t [ N_TRANSITIONS-1:0] scrub_transition_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 scrub_en;
  logic            [      N_STATES-1:0] scrub_state_valid;
  logic            [      N_STATES-1:0] scrub_state_single;
  logic            [      N_STATES-1:0] scrub_state_double;
  logic            [ N_TRANSITIONS-1:0] scrub_transition_valid;
  logic            [ N_TRANSITIONS-1:0] scrub_transition_single;
  logic            [ N_TRANSITIONS-1:0] scrub_transition_double;
  scrub_rsp_t                           scrub_answer_r;

  logic                                 read_en;
  logic            [PROGRAM_ADDR_W-1:0] read_row;
  logic                                 read_valid_r;
  module_id_t                           read_module_r;
  logic                                 read_bank_r;

  program_t                             program_fix;
  logic            [      N_STATES-1:0] state_single;
  logic            [      N_STATES-1:0] state_double;
  logic            [ N_TRANSITIONS-1:0] transition_single;
  logic            [ N_TRANSITIONS-1:0] transition_double;

  ecc_ev_t                              ecc_nxt;
  program_t                             program_r;
  window_select_t                       first_select_r;
  logic                                 double_r;
  ecc_ev_t                              ecc_r;

  // Register the configuration bus, records of this pipeline only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_valid_r <= 1'b0;
    end else begin
      cfg_valid_r <= i_cfg.valid && i_cfg.egress == EGRESS;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_res_r    <= i_cfg.res;
    cfg_module_r <= i_cfg.module_id;
    cfg_bank_r   <= i_cfg.bank;
    cfg_index_r  <= i_cfg.index;
    cfg_single_r <= i_cfg.inject_single;
    cfg_double_r <= i_cfg.inject_double;
    cfg_data_r   <= i_cfg.data[STATE_ROW_W-1:0];
  end

  // Every RAM sweeps itself after reset
  assign init_done = &{state_init_done, transition_init_done};

  // Decode configuration writes
  assign write_row = PROGRAM_ADDR_W'({cfg_module_r, cfg_bank_r});

  always_comb begin
    state_write = 1'b0;
    transition_write = 1'b0;
    if (cfg_valid_r && init_done && cfg_module_r < module_id_t'(N_MODULES)) begin
      state_write = cfg_res_r == RES_PARSE_STATE && cfg_index_r < CFG_INDEX_W'(N_STATES);
      transition_write = cfg_res_r == RES_PARSE_TRANS && cfg_index_r < CFG_INDEX_W'(N_TRANSITIONS);
    end
  end

  // Register scrub requests, one program row of every RAM at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_r <= '0;
    end else begin
      scrub_r <= i_scrub;
    end
  end

  assign scrub_en = scrub_r.valid && scrub_r.egress == EGRESS && scrub_r.ram_class == SCRUB_PARSER;

  // Read the row of the module ahead of its window, none for a bypassed packet
  assign read_en  = i_read.valid && !i_read.bypass && i_read.module_id < module_id_t'(N_MODULES);
  assign read_row = PROGRAM_ADDR_W'({i_read.module_id, i_read.bank});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= read_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_en) begin
      read_module_r <= i_read.module_id;
      read_bank_r   <= i_read.bank;
    end
  end

  // Name the egress RAMs with the egress bit set
  assign ram_state = EGRESS ? RAM_ID_STATE | RAM_EGRESS : RAM_ID_STATE;
  assign ram_transition = EGRESS ? RAM_ID_TRANSITION | RAM_EGRESS : RAM_ID_TRANSITION;

  // Event row is entry * 128 + module * 2 + bank
  function automatic logic [CFG_INDEX_W-1:0] row_code(logic [TRANSITION_W-1:0] entry);
    return CFG_INDEX_W'({entry, read_module_r, read_bank_r});
  endfunction

  // State rows, forced onto macros because the reduced sizes bring them
  // under the flop limit
  for (genvar state = 0; state < N_STATES; state++) begin : g_state
    mns_ecc_ram #(
        .DEPTH      (PROGRAM_ROWS),
        .DATA_W     (STATE_ROW_W),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_wr_en           (state_write && cfg_index_r[STATE_W-1:0] == STATE_W'(state)),
        .i_wr_addr         (write_row),
        .i_wr_data         (cfg_data_r[STATE_ROW_W-1:0]),
        .i_wr_inject_single(cfg_single_r),
        .i_wr_inject_double(cfg_double_r),
        .i_rd_en           (read_en),
        .i_rd_addr         (read_row),
        .o_rd_data         (program_fix.states[state]),
        .o_rd_single       (state_single[state]),
        .o_rd_double       (state_double[state]),
        .i_scrub_en        (scrub_en),
        .i_scrub_addr      (scrub_r.row[PROGRAM_ADDR_W-1:0]),
        .o_scrub_valid     (scrub_state_valid[state]),
        .o_scrub_single    (scrub_state_single[state]),
        .o_scrub_double    (scrub_state_double[state]),
        .o_scrub_data      (scrub_state_data[state]),
        .o_init_done       (state_init_done[state])
    );
  end

  // Transition rows, each small array on one register file to avoid about
  // 3,500 flops per transition
  for (genvar index = 0; index < N_TRANSITIONS; index++) begin : g_transition
    logic row_write;

    assign row_write = transition_write && cfg_index_r[TRANSITION_W-1:0] == TRANSITION_W'(index);

    mns_ecc_ram #(
        .DEPTH      (PROGRAM_ROWS),
        .DATA_W     (TRANSITION_ROW_W),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_wr_en           (row_write),
        .i_wr_addr         (write_row),
        .i_wr_data         (cfg_data_r[TRANSITION_ROW_W-1:0]),
        .i_wr_inject_single(cfg_single_r),
        .i_wr_inject_double(cfg_double_r),
        .i_rd_en           (read_en),
        .i_rd_addr         (read_row),
        .o_rd_data         (program_fix.transitions[index]),
        .o_rd_single       (transition_single[index]),
        .o_rd_double       (transition_double[index]),
        .i_scrub_en        (scrub_en),
        .i_scrub_addr      (scrub_r.row[PROGRAM_ADDR_W-1:0]),
        .o_scrub_valid     (scrub_transition_valid[index]),
        .o_scrub_single    (scrub_transition_single[index]),
        .o_scrub_double    (scrub_transition_double[index]),
        .o_scrub_data      (scrub_transition_data[index]),
        .o_init_done       (transition_init_done[index])
    );
  end

  // Every RAM reads the scrubbed row in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_answer_r <= '0;
    end else begin
      scrub_answer_r.valid <= scrub_state_valid[0];
      scrub_answer_r.single_bit <= |{scrub_state_single, scrub_transition_single} &&
          !(|{scrub_state_double, scrub_transition_double});
      scrub_answer_r.double_bit <= |{scrub_state_double, scrub_transition_double};
    end
  end

  assign o_scrub = scrub_answer_r;

  // Report one error per read, double before single, states before transitions
  always_comb begin
    ecc_nxt = '0;
    for (int index = N_TRANSITIONS - 1; index >= 0; index--) begin
      if (transition_single[index]) begin
        ecc_nxt.single_bit = 1'b1;
        ecc_nxt.ram = ram_transition;
        ecc_nxt.row = row_code(TRANSITION_W'(index));
      end
    end
    for (int state = N_STATES - 1; state >= 0; state--) begin
      if (state_single[state]) begin
        ecc_nxt.single_bit = 1'b1;
        ecc_nxt.ram = ram_state;
        ecc_nxt.row = row_code(TRANSITION_W'(state));
      end
    end
    for (int index = N_TRANSITIONS - 1; index >= 0; index--) begin
      if (transition_double[index]) begin
        ecc_nxt.single_bit = 1'b0;
        ecc_nxt.double_bit = 1'b1;
        ecc_nxt.ram = ram_transition;
        ecc_nxt.row = row_code(TRANSITION_W'(index));
      end
    end
    for (int state = N_STATES - 1; state >= 0; state--) begin
      if (state_double[state]) begin
        ecc_nxt.single_bit = 1'b0;
        ecc_nxt.double_bit = 1'b1;
        ecc_nxt.ram = ram_state;
        ecc_nxt.row = row_code(TRANSITION_W'(state));
      end
    end
    if (ecc_nxt.single_bit || ecc_nxt.double_bit) begin
      ecc_nxt.module_id = read_module_r;
      ecc_nxt.module_valid = 1'b1;
    end
  end

  // Register the corrected program and the byte selects of state 0
  always_ff @(posedge i_clk) begin
    program_r <= program_fix;
    first_select_r.lookahead <= WINDOW_BYTES'(1) << program_fix.states[0].lookahead_offset;
    first_select_r.field <= WINDOW_BYTES'(1) << program_fix.states[0].len_offset;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      double_r <= 1'b0;
      ecc_r    <= '0;
    end else begin
      double_r <= read_valid_r && |{state_double, transition_double};
      ecc_r    <= read_valid_r ? ecc_nxt : '0;
    end
  end

  assign o_program      = program_r;
  assign o_first_select = first_select_r;
  assign o_double       = double_r;
  assign o_ecc          = ecc_r;
  assign o_init_done    = init_done;

`ifndef SYNTHESIS
  a_no_write_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> !(cfg_valid_r &&
      (cfg_res_r == RES_PARSE_STATE || cfg_res_r == RES_PARSE_TRANS)));

  a_ecc_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ecc_r.single_bit && ecc_r.double_bit));

  a_double_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) double_r == ecc_r.double_bit);

  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |=> init_done);

  a_scrub_rows_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_state_valid == {N_STATES{scrub_state_valid[0]}} &&
      scrub_transition_valid == {N_TRANSITIONS{scrub_state_valid[0]}});
`endif

endmodule
