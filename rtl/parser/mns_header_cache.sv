// Header cache

module mns_header_cache
  import mns_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_wr_en,
    input  hc_slot_t                     i_wr_slot,
    input  logic          [WINDOW_W-1:0] i_wr_window,
    input  window_len_t                  i_wr_window_len,
    input  parse_record_t                i_wr_record,
    input  logic                         i_rd_en,
    input  hc_slot_t                     i_rd_slot,
    output logic          [WINDOW_W-1:0] o_rd_window,
    output window_len_t                  o_rd_window_len,
    output parse_record_t                o_rd_record
);

  localparam int RECORD_W = $bits(parse_record_t);
  localparam int ENTRY_W = WINDOW_W + WINDOW_LEN_W + RECORD_W;

  logic [ENTRY_W-1:0] rd_entry;

  // Delay line entry, no ECC because the slot is rewritten every 128 cycles
  mns_ram_1r1w #(
      .DEPTH(HC_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk         (i_clk),
      .i_wr_en       (i_wr_en),
      .i_wr_addr     (i_wr_slot),
      .i_wr_data     ({i_wr_record, i_wr_window_len, i_wr_window}),
      .i_wr_all_tiles(1'b0),
      .i_rd_en       (i_rd_en),
      .i_rd_addr     (i_rd_slot),
      .o_rd_data     (rd_entry)
  );

  assign o_rd_window = rd_entry[WINDOW_W-1:0];
  assign o_rd_window_len = rd_entry[WINDOW_W+:WINDOW_LEN_W];
  assign o_rd_record = rd_entry[WINDOW_W+WINDOW_LEN_W+:RECORD_W];

`ifndef SYNTHESIS
  a_no_same_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_en && i_rd_en && i_wr_slot == i_rd_slot));
`endif

endmodule
