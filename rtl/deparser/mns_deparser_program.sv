// Deparser program overlay

module mns_deparser_program
  import mns_pkg::*;
  import mns_deparser_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  ahead_t   i_read,
    // Stage field and data bits past the program row are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_wr_t  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output program_t o_program,
    output logic     o_double,
    output ecc_ev_t  o_ecc,
    output logic     o_init_done
);

  localparam logic [PROGRAM_ADDR_W-1:0] LAST_ROW = PROGRAM_ADDR_W'(PROGRAM_ROWS - 1);

  logic                            cfg_valid_r;
  cfg_res_t                        cfg_res_r;
  module_id_t                      cfg_module_r;
  logic                            cfg_bank_r;
  logic       [   CFG_INDEX_W-1:0] cfg_index_r;
  logic                            cfg_single_r;
  logic                            cfg_double_r;
  logic       [ PROGRAM_ROW_W-1:0] cfg_data_r;
  logic                            init_busy_r;
  logic       [PROGRAM_ADDR_W-1:0] init_row_r;
  logic                            init_done_r;

  logic                            cfg_write;
  logic                            write_en;
  logic       [PROGRAM_ADDR_W-1:0] write_row;
  logic       [ PROGRAM_ROW_W-1:0] write_data;
  logic       [PROGRAM_CODE_W-1:0] write_code;
  logic       [PROGRAM_CODE_W-1:0] inject;

  logic                            read_en;
  logic       [PROGRAM_ADDR_W-1:0] read_row;
  logic                            read_valid_r;
  module_id_t                      read_module_r;
  logic                            read_bank_r;
  logic       [PROGRAM_CODE_W-1:0] read_code;
  logic       [ PROGRAM_ROW_W-1:0] read_data;
  logic                            read_single;
  logic                            read_double;

  program_t                        program_r;
  logic                            double_r;
  ecc_ev_t                         ecc_nxt;
  ecc_ev_t                         ecc_r;

  // Register the configuration bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_valid_r <= 1'b0;
    end else begin
      cfg_valid_r <= i_cfg.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_res_r    <= i_cfg.res;
    cfg_module_r <= i_cfg.module_id;
    cfg_bank_r   <= i_cfg.bank;
    cfg_index_r  <= i_cfg.index;
    cfg_single_r <= i_cfg.inject_single;
    cfg_double_r <= i_cfg.inject_double;
    cfg_data_r   <= i_cfg.data[PROGRAM_ROW_W-1:0];
  end

  // Sweep every row after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_row_r  <= '0;
      init_done_r <= 1'b0;
    end else if (init_busy_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (init_row_r == LAST_ROW) begin
        init_busy_r <= 1'b0;
        init_done_r <= 1'b1;
      end
    end
  end

  // Decode configuration writes, one row per module and bank
  assign cfg_write = cfg_valid_r && !init_busy_r && cfg_res_r == RES_DEPARSE &&
      cfg_module_r < module_id_t'(N_MODULES) && cfg_index_r == '0;
  assign write_en = init_busy_r || cfg_write;
  assign write_row = init_busy_r ? init_row_r : {cfg_module_r, cfg_bank_r};
  assign write_data = init_busy_r ? '0 : cfg_data_r;

  mns_secded_enc #(
      .DATA_W(PROGRAM_ROW_W)
  ) u_enc (
      .i_data(write_data),
      .o_code(write_code)
  );

  // Apply error injection to configuration writes only
  always_comb begin
    inject = '0;
    if (!init_busy_r) begin
      inject[0] = cfg_single_r || cfg_double_r;
      inject[1] = cfg_double_r;
    end
  end

  // Read the row of the module ahead of its vector
  assign read_en  = i_read.valid && i_read.module_id < module_id_t'(N_MODULES);
  assign read_row = {i_read.module_id, i_read.bank};

  mns_ram_1r1w #(
      .DEPTH(PROGRAM_ROWS),
      .WIDTH(PROGRAM_CODE_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write_en),
      .i_wr_addr(write_row),
      .i_wr_data(write_code ^ inject),
      .i_rd_en  (read_en),
      .i_rd_addr(read_row),
      .o_rd_data(read_code)
  );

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

  // Correct the row
  mns_secded_dec #(
      .DATA_W(PROGRAM_ROW_W)
  ) u_dec (
      .i_code  (read_code),
      .o_data  (read_data),
      .o_single(read_single),
      .o_double(read_double)
  );

  always_comb begin
    ecc_nxt = '0;
    if (read_valid_r && (read_single || read_double)) begin
      ecc_nxt.single_bit   = read_single;
      ecc_nxt.double_bit   = read_double;
      ecc_nxt.module_id    = read_module_r;
      ecc_nxt.module_valid = 1'b1;
      ecc_nxt.ram          = RAM_ID_PROGRAM;
      ecc_nxt.row          = CFG_INDEX_W'({read_module_r, read_bank_r});
    end
  end

  // Hand the row over as the vector arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      double_r <= 1'b0;
      ecc_r    <= '0;
    end else begin
      double_r <= read_valid_r && read_double;
      ecc_r    <= ecc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      program_r <= program_t'(read_data);
    end
  end

  assign o_program   = program_r;
  assign o_double    = double_r;
  assign o_ecc       = ecc_r;
  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  a_no_write_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_busy_r |-> !(cfg_valid_r && cfg_res_r == RES_DEPARSE));
  a_ecc_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ecc_r.single_bit && ecc_r.double_bit));
  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r);
`endif

endmodule
