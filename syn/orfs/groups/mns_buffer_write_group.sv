// Buffer write layout group

module mns_buffer_write_group
  import mns_pkg::*;
  import mns_buffer_pkg::*;
#(
    parameter int N_PORTS = 1
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_payload_payload_valid,
    input  port_t                                             i_payload_payload_port,
    input  logic         [            WORD_W-1:0]             i_payload_payload_data,
    input  logic         [      WORD_COUNT_W-1:0]             i_payload_payload_bytes,
    input  logic                                              i_payload_payload_last,
    input  logic                                              i_payload_end_valid,
    input  port_t                                             i_payload_end_port,
    input  module_id_t                                        i_payload_end_module,
    input  logic                                              i_payload_end_keep,
    output cell_t                                             o_payload_end_payload_head,
    output chain_cells_t                                      o_payload_end_payload_cells,
    output logic                                              o_payload_cell_want,
    output logic         [            CELL_W-1:0]             o_payload_cell_data,
    input  cell_t                                             i_payload_cell,
    output logic                                              o_payload_link_valid,
    output cell_t                                             o_payload_link_addr,
    output cell_t                                             o_payload_link_data,
    output cell_return_t                                      o_payload_return,
    output logic                                              o_payload_chain_valid,
    output chain_t                                            o_payload_chain,
    input  logic                                              i_header_header_valid,
    input  logic                                              i_header_header_release,
    input  logic         [HEADER_MAX_BYTES*8-1:0]             i_header_header_data,
    input  logic         [      HEADER_LEN_W-1:0]             i_header_header_len,
    input  logic         [         BRIDGED_W-1:0]             i_header_header_bridged,
    input  hv_side_t                                          i_header_header_side,
    input  port_t                                             i_header_header_port,
    output logic         [  MAX_HEADER_CELLS-1:0]             o_header_cell_want,
    output logic         [  MAX_HEADER_CELLS-1:0][CELL_W-1:0] o_header_cell_data,
    input  cell_t        [  MAX_HEADER_CELLS-1:0]             i_header_cell,
    output logic                                              o_header_enq_valid,
    output enq_t                                              o_header_enq,
    output cell_return_t                                      o_header_return,
    output logic                                              o_header_chain_valid,
    output chain_t                                            o_header_chain,
    input  bank_count_t  [           N_BANKS-1:0]             i_arbiter_count,
    input  logic         [         N_WRITERS-1:0]             i_arbiter_want,
    input  logic         [      N_READ_PORTS-1:0]             i_arbiter_last_read_valid,
    input  logic         [      N_READ_PORTS-1:0][BANK_W-1:0] i_arbiter_last_read_bank,
    output logic         [         N_WRITERS-1:0][BANK_W-1:0] o_arbiter_bank,
    output logic         [           N_BANKS-1:0]             o_arbiter_bank_written,
    input  logic                                              i_free_list_sweep_valid,
    input  logic         [             ROW_W-1:0]             i_free_list_sweep_row,
    input  logic                                              i_free_list_sweep_done,
    input  logic                                              i_free_list_take,
    output logic         [             ROW_W-1:0]             o_free_list_head,
    input  logic                                              i_free_list_put,
    input  logic         [             ROW_W-1:0]             i_free_list_put_row,
    output bank_count_t                                       o_free_list_count,
    output logic                                              o_free_list_ready
);

  mns_buffer_payload_writer #(
      .N_PORTS(N_PORTS)
  ) u_payload_writer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_payload_valid    (i_payload_payload_valid),
      .i_payload_port     (i_payload_payload_port),
      .i_payload_data     (i_payload_payload_data),
      .i_payload_bytes    (i_payload_payload_bytes),
      .i_payload_last     (i_payload_payload_last),
      .i_end_valid        (i_payload_end_valid),
      .i_end_port         (i_payload_end_port),
      .i_end_module       (i_payload_end_module),
      .i_end_keep         (i_payload_end_keep),
      .o_end_payload_head (o_payload_end_payload_head),
      .o_end_payload_cells(o_payload_end_payload_cells),
      .o_cell_want        (o_payload_cell_want),
      .o_cell_data        (o_payload_cell_data),
      .i_cell             (i_payload_cell),
      .o_link_valid       (o_payload_link_valid),
      .o_link_addr        (o_payload_link_addr),
      .o_link_data        (o_payload_link_data),
      .o_return           (o_payload_return),
      .o_chain_valid      (o_payload_chain_valid),
      .o_chain            (o_payload_chain)
  );

  mns_buffer_header_writer u_header_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_header_valid  (i_header_header_valid),
      .i_header_release(i_header_header_release),
      .i_header_data   (i_header_header_data),
      .i_header_len    (i_header_header_len),
      .i_header_bridged(i_header_header_bridged),
      .i_header_side   (i_header_header_side),
      .i_header_port   (i_header_header_port),
      .o_cell_want     (o_header_cell_want),
      .o_cell_data     (o_header_cell_data),
      .i_cell          (i_header_cell),
      .o_enq_valid     (o_header_enq_valid),
      .o_enq           (o_header_enq),
      .o_return        (o_header_return),
      .o_chain_valid   (o_header_chain_valid),
      .o_chain         (o_header_chain)
  );

  mns_buffer_bank_arbiter u_bank_arbiter (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_count          (i_arbiter_count),
      .i_want           (i_arbiter_want),
      .i_last_read_valid(i_arbiter_last_read_valid),
      .i_last_read_bank (i_arbiter_last_read_bank),
      .o_bank           (o_arbiter_bank),
      .o_bank_written   (o_arbiter_bank_written)
  );

  // One of the four equal bank free lists
  mns_buffer_free_list u_free_list (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_valid(i_free_list_sweep_valid),
      .i_sweep_row  (i_free_list_sweep_row),
      .i_sweep_done (i_free_list_sweep_done),
      .i_take       (i_free_list_take),
      .o_head       (o_free_list_head),
      .i_put        (i_free_list_put),
      .i_put_row    (i_free_list_put_row),
      .o_count      (o_free_list_count),
      .o_ready      (o_free_list_ready)
  );

endmodule
