// Buffer read layout group

module mns_buffer_read_group
  import mns_pkg::*;
  import mns_buffer_pkg::*;
#(
    parameter int N_PORTS = 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_reader_init_done,
    input  logic          [  N_READ_PORTS-1:0] i_reader_read_valid,
    input  cell_t         [  N_READ_PORTS-1:0] i_reader_read_cell,
    input  logic          [  N_READ_PORTS-1:0] i_reader_read_release,
    input  module_id_t    [  N_READ_PORTS-1:0] i_reader_read_module,
    output logic          [  N_READ_PORTS-1:0] o_reader_read_ready,
    input  logic          [       N_BANKS-1:0] i_reader_bank_written,
    input  logic                               i_reader_release_full,
    output logic                               o_reader_store_read,
    output cell_t                              o_reader_store_cell,
    input  logic          [        CELL_W-1:0] i_reader_store_data,
    input  logic                               i_reader_link_valid,
    input  cell_t                              i_reader_link_addr,
    input  cell_t                              i_reader_link_data,
    output logic                               o_reader_release_valid,
    output release_t                           o_reader_release,
    output logic          [  N_READ_PORTS-1:0] o_reader_read_data_valid,
    output logic          [        CELL_W-1:0] o_reader_read_data,
    output cell_t                              o_reader_read_next,
    input  logic                               i_release_cell_valid,
    input  release_t                           i_release_cell,
    output logic                               o_release_cell_full,
    input  logic                               i_release_header_chain_valid,
    input  chain_t                             i_release_header_chain,
    input  logic                               i_release_end_chain_valid,
    input  chain_t                             i_release_end_chain,
    input  logic                               i_release_link_valid,
    input  cell_t                              i_release_link_addr,
    input  cell_t                              i_release_link_data,
    output logic                               o_release_free_valid,
    output release_t                           o_release_free,
    input  cfg_wr_t                            i_admission_cfg,
    input  logic                               i_admission_admit_valid,
    input  module_id_t                         i_admission_admit_module,
    input  cell_count_t                        i_admission_admit_cells,
    input  port_t                              i_admission_admit_port,
    output admit_result_t                      o_admission_admit_result,
    input  bank_count_t   [       N_BANKS-1:0] i_admission_bank_count,
    input  logic          [WRITER_COUNT_W-1:0] i_admission_take_count,
    input  cell_return_t                       i_admission_end_return,
    input  cell_return_t                       i_admission_header_return,
    input  logic                               i_admission_free_valid,
    input  module_id_t                         i_admission_free_module,
    output cell_count_t                        o_admission_free_cells,
    output cell_count_t                        o_admission_reserved_cells,
    output cell_count_t                        o_admission_held_cells,
    output cell_count_t   [     N_MODULES-1:0] o_admission_module_usage
);

  mns_buffer_reader u_reader (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_reader_init_done),
      .i_read_valid     (i_reader_read_valid),
      .i_read_cell      (i_reader_read_cell),
      .i_read_release   (i_reader_read_release),
      .i_read_module    (i_reader_read_module),
      .o_read_ready     (o_reader_read_ready),
      .i_bank_written   (i_reader_bank_written),
      .i_release_full   (i_reader_release_full),
      .o_store_read     (o_reader_store_read),
      .o_store_cell     (o_reader_store_cell),
      .i_store_data     (i_reader_store_data),
      .i_link_valid     (i_reader_link_valid),
      .i_link_addr      (i_reader_link_addr),
      .i_link_data      (i_reader_link_data),
      .o_release_valid  (o_reader_release_valid),
      .o_release        (o_reader_release),
      .o_read_data_valid(o_reader_read_data_valid),
      .o_read_data      (o_reader_read_data),
      .o_read_next      (o_reader_read_next)
  );

  mns_buffer_release u_release (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cell_valid        (i_release_cell_valid),
      .i_cell              (i_release_cell),
      .o_cell_full         (o_release_cell_full),
      .i_header_chain_valid(i_release_header_chain_valid),
      .i_header_chain      (i_release_header_chain),
      .i_end_chain_valid   (i_release_end_chain_valid),
      .i_end_chain         (i_release_end_chain),
      .i_link_valid        (i_release_link_valid),
      .i_link_addr         (i_release_link_addr),
      .i_link_data         (i_release_link_data),
      .o_free_valid        (o_release_free_valid),
      .o_free              (o_release_free)
  );

  mns_buffer_admission #(
      .N_PORTS(N_PORTS)
  ) u_admission (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_admission_cfg),
      .i_admit_valid   (i_admission_admit_valid),
      .i_admit_module  (i_admission_admit_module),
      .i_admit_cells   (i_admission_admit_cells),
      .i_admit_port    (i_admission_admit_port),
      .o_admit_result  (o_admission_admit_result),
      .i_bank_count    (i_admission_bank_count),
      .i_take_count    (i_admission_take_count),
      .i_end_return    (i_admission_end_return),
      .i_header_return (i_admission_header_return),
      .i_free_valid    (i_admission_free_valid),
      .i_free_module   (i_admission_free_module),
      .o_free_cells    (o_admission_free_cells),
      .o_reserved_cells(o_admission_reserved_cells),
      .o_held_cells    (o_admission_held_cells),
      .o_module_usage  (o_admission_module_usage)
  );

endmodule
