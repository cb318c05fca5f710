// Header writer

module mns_buffer_header_writer
  import mns_pkg::*;
  import mns_buffer_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Header or release request from the deparser
    input  logic                                              i_header_valid,
    input  logic                                              i_header_release,
    input  logic         [HEADER_MAX_BYTES*8-1:0]             i_header_data,
    input  logic         [      HEADER_LEN_W-1:0]             i_header_len,
    input  logic         [         BRIDGED_W-1:0]             i_header_bridged,
    // Only the module, the bank and the descriptor of the sideband are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  hv_side_t                                          i_header_side,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_t                                             i_header_port,
    // Cell writes, granted in the same cycle
    output logic         [  MAX_HEADER_CELLS-1:0]             o_cell_want,
    output logic         [  MAX_HEADER_CELLS-1:0][CELL_W-1:0] o_cell_data,
    input  cell_t        [  MAX_HEADER_CELLS-1:0]             i_cell,
    // Descriptor for egress
    output logic                                              o_enq_valid,
    output enq_t                                              o_enq,
    // Header cells reserved and not used
    output cell_return_t                                      o_return,
    // Payload chain of a dropped packet
    output logic                                              o_chain_valid,
    output chain_t                                            o_chain
);

  localparam int HEADER_W = HEADER_MAX_BYTES * 8;
  localparam logic [HEADER_LEN_W-1:0] ONE_CELL_BYTES = HEADER_LEN_W'(CELL_BYTES);
  localparam len_t WINDOW_LEN = len_t'(WINDOW_BYTES);

  logic                          valid_r;
  logic                          release_r;
  logic       [    HEADER_W-1:0] data_r;
  logic       [    HEADER_W-1:0] data_mask;
  logic       [HEADER_LEN_W-1:0] len_r;
  module_id_t                    module_r;
  logic                          bank_r;
  logic       [   BRIDGED_W-1:0] bridged_r;
  cell_t                         payload_head_r;
  logic       [             5:0] payload_cells_r;
  logic       [             1:0] header_cells_r;
  len_t                          length_r;
  port_t                         port_r;
  logic                          two_cells;
  logic       [             1:0] used_cells;
  len_t                          tail_bytes;
  enq_t                          enq_nxt;
  logic                          enq_valid_r;
  enq_t                          enq_r;

  // Clear bytes past the header
  always_comb begin
    for (int byte_index = 0; byte_index < HEADER_MAX_BYTES; byte_index++) begin
      data_mask[byte_index*8+:8] = {8{HEADER_LEN_W'(byte_index) < i_header_len}};
    end
  end

  // Register the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_header_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_header_valid) begin
      release_r       <= i_header_release;
      data_r          <= i_header_data & data_mask;
      len_r           <= i_header_len;
      module_r        <= i_header_side.module_id;
      bank_r          <= i_header_side.bank;
      bridged_r       <= i_header_bridged;
      payload_head_r  <= i_header_side.desc.payload_head;
      payload_cells_r <= i_header_side.desc.payload_cells;
      header_cells_r  <= i_header_side.desc.header_cells;
      length_r        <= i_header_side.desc.length;
      port_r          <= i_header_port;
    end
  end

  // Take one cell, or two for a header past 256 bytes, both in this cycle
  assign two_cells = len_r > ONE_CELL_BYTES;
  assign o_cell_want[0] = valid_r && !release_r;
  assign o_cell_want[1] = valid_r && !release_r && two_cells;
  assign o_cell_data[0] = data_r[CELL_W-1:0];
  assign o_cell_data[1] = CELL_W'(data_r[HEADER_W-1:CELL_W]);
  assign used_cells = {1'b0, o_cell_want[0]} + {1'b0, o_cell_want[1]};

  // Build the descriptor
  assign tail_bytes = length_r > WINDOW_LEN ? length_r - WINDOW_LEN : '0;

  always_comb begin
    enq_nxt.bank           = bank_r;
    enq_nxt.bridged        = bridged_r;
    enq_nxt.module_id      = module_r;
    enq_nxt.port           = port_r;
    enq_nxt.header_cell[0] = i_cell[0];
    enq_nxt.header_cell[1] = two_cells ? i_cell[1] : '0;
    enq_nxt.header_len     = len_r;
    enq_nxt.payload_head   = payload_head_r;
    enq_nxt.payload_cells  = payload_cells_r;
    enq_nxt.length         = len_t'(len_r) + tail_bytes;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r <= 1'b0;
    end else begin
      enq_valid_r <= valid_r && !release_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r && !release_r) begin
      enq_r <= enq_nxt;
    end
  end

  assign o_enq_valid = enq_valid_r;
  assign o_enq = enq_r;

  // Return the spare reservation, or all of it on a release
  assign o_return.valid = valid_r;
  assign o_return.module_id = module_r;
  assign o_return.cells = cell_count_t'(header_cells_r) - cell_count_t'(used_cells);

  // Free a dropped packet's payload
  assign o_chain_valid = valid_r && release_r && payload_cells_r != '0;
  assign o_chain.head = payload_head_r;
  assign o_chain.cells = payload_cells_r;
  assign o_chain.module_id = module_r;

`ifndef SYNTHESIS
  a_header_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_header_valid && !i_header_release |->
      i_header_len != '0 && i_header_len <= HEADER_LEN_W'(HEADER_MAX_BYTES));
  a_cells_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r |-> used_cells <= header_cells_r);
  a_module_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_header_valid |-> 32'(i_header_side.module_id) < N_MODULES);
`endif

endmodule
