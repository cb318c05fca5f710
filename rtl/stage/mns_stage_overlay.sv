// Key extractor, key mask and segment overlays

module mns_stage_overlay
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter bit EGRESS        = 1'b0,
    parameter int SEGMENT_ROW_W = SEGMENT_W
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  ahead_t                            i_ahead,
    input  logic                              i_wr_key_extract,
    input  logic                              i_wr_key_mask,
    input  logic                              i_wr_segment,
    input  logic         [OVERLAY_ADDR_W-1:0] i_wr_row,
    input  logic         [         KEY_W-1:0] i_wr_data,
    input  logic                              i_wr_inject_single,
    input  logic                              i_wr_inject_double,
    input  logic         [               2:0] i_scrub_en,
    input  logic         [OVERLAY_ADDR_W-1:0] i_scrub_row,
    output logic                              o_scrub_valid,
    output logic                              o_scrub_single,
    output logic                              o_scrub_double,
    output logic         [ SEGMENT_ROW_W-1:0] o_scrub_segment,
    output key_extract_t                      o_key_extract,
    output key_t                              o_key_mask,
    output logic         [ SEGMENT_ROW_W-1:0] o_segment,
    output stage_ecc_t                        o_ecc,
    output logic                              o_init_done
);

  logic                              rd_en;
  logic         [OVERLAY_ADDR_W-1:0] rd_row;
  logic         [OVERLAY_ADDR_W-1:0] rd_row_r;
  key_extract_t                      key_extract;
  key_t                              key_mask;
  logic         [ SEGMENT_ROW_W-1:0] segment;
  logic         [               2:0] single_bit;
  logic         [               2:0] double_bit;
  stage_ecc_t                        ecc;
  key_extract_t                      key_extract_r;
  key_t                              key_mask_r;
  logic         [ SEGMENT_ROW_W-1:0] segment_r;
  stage_ecc_t                        ecc_r;
  logic         [               2:0] scrub_valid;
  logic         [               2:0] scrub_single;
  logic         [               2:0] scrub_double;
  // Scrub answers carry data only for the segment owner lookup
  /* verilator lint_off UNUSEDSIGNAL */
  key_extract_t                      scrub_key_extract;
  key_t                              scrub_key_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ SEGMENT_ROW_W-1:0] scrub_segment;
  logic         [               2:0] init_done;

  // Read the rows of the module and bank ahead of the vector, none for a bypassed packet
  assign rd_en = i_ahead.valid && !(EGRESS && i_ahead.bypass) && 32'(i_ahead.module_id) < N_MODULES;
  assign rd_row = {module_index_t'(i_ahead.module_id), i_ahead.bank};

  always_ff @(posedge i_clk) begin
    rd_row_r <= rd_row;
  end

  // Force the overlays onto macros, because at the reduced layout sizes
  // their rows fall under the flop limit of the RAM wrapper
  mns_ecc_ram #(
      .DEPTH      (OVERLAY_ROWS),
      .DATA_W     (KEY_EXTRACT_W),
      .FORCE_MACRO(1'b1)
  ) u_key_extract (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (i_wr_key_extract),
      .i_wr_addr         (i_wr_row),
      .i_wr_data         (i_wr_data[KEY_EXTRACT_W-1:0]),
      .i_wr_inject_single(i_wr_inject_single),
      .i_wr_inject_double(i_wr_inject_double),
      .i_rd_en           (rd_en),
      .i_rd_addr         (rd_row),
      .o_rd_data         (key_extract),
      .o_rd_single       (single_bit[0]),
      .o_rd_double       (double_bit[0]),
      .i_scrub_en        (i_scrub_en[0]),
      .i_scrub_addr      (i_scrub_row),
      .o_scrub_valid     (scrub_valid[0]),
      .o_scrub_single    (scrub_single[0]),
      .o_scrub_double    (scrub_double[0]),
      .o_scrub_data      (scrub_key_extract),
      .o_init_done       (init_done[0])
  );

  mns_ecc_ram #(
      .DEPTH      (OVERLAY_ROWS),
      .DATA_W     (KEY_W),
      .FORCE_MACRO(1'b1)
  ) u_key_mask (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (i_wr_key_mask),
      .i_wr_addr         (i_wr_row),
      .i_wr_data         (i_wr_data[KEY_W-1:0]),
      .i_wr_inject_single(i_wr_inject_single),
      .i_wr_inject_double(i_wr_inject_double),
      .i_rd_en           (rd_en),
      .i_rd_addr         (rd_row),
      .o_rd_data         (key_mask),
      .o_rd_single       (single_bit[1]),
      .o_rd_double       (double_bit[1]),
      .i_scrub_en        (i_scrub_en[1]),
      .i_scrub_addr      (i_scrub_row),
      .o_scrub_valid     (scrub_valid[1]),
      .o_scrub_single    (scrub_single[1]),
      .o_scrub_double    (scrub_double[1]),
      .o_scrub_data      (scrub_key_mask),
      .o_init_done       (init_done[1])
  );

  mns_ecc_ram #(
      .DEPTH      (OVERLAY_ROWS),
      .DATA_W     (SEGMENT_ROW_W),
      .FORCE_MACRO(1'b1)
  ) u_segment (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (i_wr_segment),
      .i_wr_addr         (i_wr_row),
      .i_wr_data         (i_wr_data[SEGMENT_ROW_W-1:0]),
      .i_wr_inject_single(i_wr_inject_single),
      .i_wr_inject_double(i_wr_inject_double),
      .i_rd_en           (rd_en),
      .i_rd_addr         (rd_row),
      .o_rd_data         (segment),
      .o_rd_single       (single_bit[2]),
      .o_rd_double       (double_bit[2]),
      .i_scrub_en        (i_scrub_en[2]),
      .i_scrub_addr      (i_scrub_row),
      .o_scrub_valid     (scrub_valid[2]),
      .o_scrub_single    (scrub_single[2]),
      .o_scrub_double    (scrub_double[2]),
      .o_scrub_data      (scrub_segment),
      .o_init_done       (init_done[2])
  );

  // One RAM answers a scrub request
  assign o_scrub_valid   = scrub_valid != '0;
  assign o_scrub_single  = scrub_single != '0;
  assign o_scrub_double  = scrub_double != '0;
  assign o_scrub_segment = scrub_valid[2] ? scrub_segment : '0;

  // Merge the three reads into one error record
  always_comb begin
    ecc = '0;
    ecc = ecc_merge(ecc, single_bit[0], double_bit[0], RAM_KEY_EXTRACT, CFG_INDEX_W'(rd_row_r));
    ecc = ecc_merge(ecc, single_bit[1], double_bit[1], RAM_KEY_MASK, CFG_INDEX_W'(rd_row_r));
    ecc = ecc_merge(ecc, single_bit[2], double_bit[2], RAM_SEGMENT, CFG_INDEX_W'(rd_row_r));
  end

  // Hold the corrected rows for the vector's first cycle
  always_ff @(posedge i_clk) begin
    key_extract_r <= key_extract;
    key_mask_r    <= key_mask;
    segment_r     <= segment;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r <= ecc;
    end
  end

  assign o_key_extract = key_extract_r;
  assign o_key_mask    = key_mask_r;
  assign o_segment     = segment_r;
  assign o_ecc         = ecc_r;
  assign o_init_done   = init_done == '1;

`ifndef SYNTHESIS
  a_ahead_module :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ahead.valid |-> 32'(i_ahead.module_id) < N_MODULES);
`endif

endmodule
