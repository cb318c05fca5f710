// Packet buffer netlist in place of the RTL

module mns_buffer
  import mns_pkg::*;
  import mns_buffer_pkg::*;
#(
    parameter int N_PORTS = 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  cfg_wr_t                                i_cfg,
    // Admission
    input  logic                                   i_admit_valid,
    input  module_id_t                             i_admit_module,
    input  cell_count_t                            i_admit_cells,
    input  port_t                                  i_admit_port,
    output admit_result_t                          o_admit_result,
    // Payload words
    input  logic                                   i_payload_valid,
    input  port_t                                  i_payload_port,
    input  logic          [            WORD_W-1:0] i_payload_data,
    input  logic          [      WORD_COUNT_W-1:0] i_payload_bytes,
    input  logic                                   i_payload_last,
    // End of a long packet
    input  logic                                   i_end_valid,
    input  port_t                                  i_end_port,
    input  module_id_t                             i_end_module,
    input  logic                                   i_end_keep,
    output cell_t                                  o_end_payload_head,
    output logic          [                   5:0] o_end_payload_cells,
    // Header from the deparser
    input  logic                                   i_header_valid,
    input  logic                                   i_header_release,
    input  logic          [HEADER_MAX_BYTES*8-1:0] i_header_data,
    input  logic          [      HEADER_LEN_W-1:0] i_header_len,
    input  logic          [         BRIDGED_W-1:0] i_header_bridged,
    input  hv_side_t                               i_header_side,
    input  port_t                                  i_header_port,
    // Descriptor to egress
    output logic                                   o_enq_valid,
    output enq_t                                   o_enq,
    // Cell reads, port 0 the egress launch and port 1 the output join
    input  logic          [      N_READ_PORTS-1:0] i_read_valid,
    input  cell_t         [      N_READ_PORTS-1:0] i_read_cell,
    input  logic          [      N_READ_PORTS-1:0] i_read_release,
    input  module_id_t    [      N_READ_PORTS-1:0] i_read_module,
    output logic          [      N_READ_PORTS-1:0] o_read_ready,
    output logic          [      N_READ_PORTS-1:0] o_read_data_valid,
    output logic          [            CELL_W-1:0] o_read_data,
    output cell_t                                  o_read_next,
    // Cell counts
    output cell_count_t                            o_free_cells,
    output cell_count_t                            o_reserved_cells,
    output cell_count_t                            o_held_cells,
    output cell_count_t   [         N_MODULES-1:0] o_module_usage,
    output logic                                   o_init_done
);

  // Connect every port by its own name. The netlist's flattened vectors have
  // the widths of the RTL's packed types.
  mns_buffer_netlist u_netlist (.*);

endmodule
