// Deparser program overlay

module mns_deparser_program
  import mns_pkg::*;
  import mns_deparser_pkg::*;
#(
    parameter bit EGRESS = 1'b0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  ahead_t     i_read,
    // Stage field and data bits past the program row are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_wr_t    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scrub_req_t i_scrub,
    output scrub_rsp_t o_scrub,
    output program_t   o_program,
    output logic       o_double,
    output ecc_ev_t    o_ecc,
    output logic       o_init_done
);

  logic                            cfg_valid_r;
  cfg_res_t                        cfg_res_r;
  module_id_t                      cfg_module_r;
  logic                            cfg_bank_r;
  logic       [   CFG_INDEX_W-1:0] cfg_index_r;
  logic                            cfg_single_r;
  logic                            cfg_double_r;
  logic       [ PROGRAM_ROW_W-1:0] cfg_data_r;
  logic                            init_done;

  logic                            cfg_write;
  logic       [PROGRAM_ADDR_W-1:0] write_row;

  logic                            read_en;
  logic       [PROGRAM_ADDR_W-1:0] read_row;
  logic                            read_valid_r;
  module_id_t                      read_module_r;
  logic                            read_bank_r;
  logic       [ PROGRAM_ROW_W-1:0] read_data;
  logic                            read_single;
  logic                            read_double;

  program_t                        program_r;
  logic                            double_r;
  ecc_ev_t                         ecc_nxt;
  ecc_ev_t                         ecc_r;

  // Program rows are corrected in place, their data is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  scrub_req_t                      scrub_r;
  logic       [ PROGRAM_ROW_W-1:0] scrub_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            scrub_en;
  logic                            scrub_valid;
  logic                            scrub_single;
  logic                            scrub_double;
  scrub_rsp_t                      scrub_answer_r;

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
    cfg_data_r   <= i_cfg.data[PROGRAM_ROW_W-1:0];
  end

  // Decode configuration writes, one row per module and bank
  assign cfg_write = cfg_valid_r && init_done && cfg_res_r == RES_DEPARSE &&
      cfg_module_r < module_id_t'(N_MODULES) && cfg_index_r == '0;
  assign write_row = PROGRAM_ADDR_W'({cfg_module_r, cfg_bank_r});

  // Register scrub requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_r <= '0;
    end else begin
      scrub_r <= i_scrub;
    end
  end

  assign scrub_en = scrub_r.valid && scrub_r.egress == EGRESS && scrub_r.ram_class == SCRUB_DEPARSER;

  // Read the row of the module ahead of its vector, none for a bypassed packet
  assign read_en = i_read.valid && !i_read.bypass && i_read.module_id < module_id_t'(N_MODULES);
  assign read_row = PROGRAM_ADDR_W'({i_read.module_id, i_read.bank});

  mns_ecc_ram #(
      .DEPTH (PROGRAM_ROWS),
      .DATA_W(PROGRAM_ROW_W)
  ) u_ram (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (cfg_write),
      .i_wr_addr         (write_row),
      .i_wr_data         (cfg_data_r),
      .i_wr_inject_single(cfg_single_r),
      .i_wr_inject_double(cfg_double_r),
      .i_rd_en           (read_en),
      .i_rd_addr         (read_row),
      .o_rd_data         (read_data),
      .o_rd_single       (read_single),
      .o_rd_double       (read_double),
      .i_scrub_en        (scrub_en),
      .i_scrub_addr      (scrub_r.row[PROGRAM_ADDR_W-1:0]),
      .o_scrub_valid     (scrub_valid),
      .o_scrub_single    (scrub_single),
      .o_scrub_double    (scrub_double),
      .o_scrub_data      (scrub_data),
      .o_init_done       (init_done)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_answer_r <= '0;
    end else begin
      scrub_answer_r.valid      <= scrub_valid;
      scrub_answer_r.single_bit <= scrub_single;
      scrub_answer_r.double_bit <= scrub_double;
    end
  end

  assign o_scrub = scrub_answer_r;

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

  always_comb begin
    ecc_nxt = '0;
    if (read_valid_r && (read_single || read_double)) begin
      ecc_nxt.single_bit   = read_single;
      ecc_nxt.double_bit   = read_double;
      ecc_nxt.module_id    = read_module_r;
      ecc_nxt.module_valid = 1'b1;
      ecc_nxt.ram          = EGRESS ? RAM_ID_PROGRAM | RAM_EGRESS : RAM_ID_PROGRAM;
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
  assign o_init_done = init_done;

`ifndef SYNTHESIS
  a_no_write_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !(cfg_valid_r && cfg_res_r == RES_DEPARSE));
  a_ecc_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ecc_r.single_bit && ecc_r.double_bit));
  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |=> init_done);
`endif

endmodule
