// Payload writer

module mns_buffer_payload_writer
  import mns_pkg::*;
  import mns_buffer_pkg::*;
#(
    parameter int N_PORTS = 1,
    parameter int CHAIN_QUEUE_DEPTH = 4
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Payload words
    input  logic                            i_payload_valid,
    input  port_t                           i_payload_port,
    input  logic         [      WORD_W-1:0] i_payload_data,
    input  logic         [WORD_COUNT_W-1:0] i_payload_bytes,
    input  logic                            i_payload_last,
    // End of a long packet
    input  logic                            i_end_valid,
    input  port_t                           i_end_port,
    input  module_id_t                      i_end_module,
    input  logic                            i_end_keep,
    output cell_t                           o_end_payload_head,
    output chain_cells_t                    o_end_payload_cells,
    // Cell write, granted in the same cycle
    output logic                            o_cell_want,
    output logic         [      CELL_W-1:0] o_cell_data,
    input  cell_t                           i_cell,
    // Chain link, one cycle after the cell is taken
    output logic                            o_link_valid,
    output cell_t                           o_link_addr,
    output cell_t                           o_link_data,
    // Reservation returned at the end
    output cell_return_t                    o_return,
    // Chain of a dropped packet
    output logic                            o_chain_valid,
    output chain_t                          o_chain
);

  localparam int PORT_INDEX_W = N_PORTS > 1 ? $clog2(N_PORTS) : 1;
  localparam int CHAIN_W = CELL_ID_W + CHAIN_CELLS_W;
  localparam int CHAIN_COUNT_W = $clog2(CHAIN_QUEUE_DEPTH + 1);
  localparam chain_cells_t MAX_CELLS = chain_cells_t'(MAX_PAYLOAD_CELLS);

  typedef struct packed {
    cell_t        head;
    chain_cells_t cells;
  } port_chain_t;

  // Registered word
  logic                                               word_valid_r;
  logic         [PORT_INDEX_W-1:0]                    word_port_r;
  logic         [      WORD_W-1:0]                    word_data_r;
  logic                                               word_last_r;
  logic         [      WORD_W-1:0]                    word_mask;

  // Per-port chain state
  logic         [     N_PORTS-1:0]                    half_valid_r;
  logic         [      WORD_W-1:0]                    half_data_r  [N_PORTS];
  cell_t                                              head_r       [N_PORTS];
  cell_t                                              prev_r       [N_PORTS];
  chain_cells_t                                       cells_r      [N_PORTS];
  logic                                               cell_write;
  logic                                               half_store;
  port_chain_t                                        done_chain;

  // Finished chains waiting for their end request
  logic         [     N_PORTS-1:0]                    chain_push;
  logic         [     N_PORTS-1:0]                    chain_pop;
  logic         [     N_PORTS-1:0]                    chain_full;
  logic         [     N_PORTS-1:0]                    chain_empty;
  port_chain_t                                        chain_head   [N_PORTS];
  // The chain queues are checked through their flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [     N_PORTS-1:0][CHAIN_COUNT_W-1:0] chain_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registered end request
  logic                                               end_valid_r;
  logic         [PORT_INDEX_W-1:0]                    end_port_r;
  module_id_t                                         end_module_r;
  logic                                               end_keep_r;
  logic                                               end_open;
  port_chain_t                                        end_chain;

  // Link write
  logic                                               link_valid_r;
  cell_t                                              link_addr_r;
  cell_t                                              link_data_r;

  // Clear bytes past the end of a short word
  always_comb begin
    for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
      word_mask[byte_index*8+:8] = {8{WORD_COUNT_W'(byte_index) < i_payload_bytes}};
    end
  end

  // Register the word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= i_payload_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_payload_valid) begin
      word_port_r <= PORT_INDEX_W'(i_payload_port);
      word_data_r <= i_payload_data & word_mask;
      word_last_r <= i_payload_last;
    end
  end

  // Write a cell on its second word or on the last word
  assign cell_write = word_valid_r && (half_valid_r[word_port_r] || word_last_r) &&
      cells_r[word_port_r] < MAX_CELLS;
  assign half_store = word_valid_r && !half_valid_r[word_port_r] && !word_last_r;

  assign o_cell_want = cell_write;
  assign o_cell_data = half_valid_r[word_port_r] ? {word_data_r, half_data_r[word_port_r]} :
      {{WORD_W{1'b0}}, word_data_r};

  // Close the chain on the last word
  always_comb begin
    done_chain.head  = head_r[word_port_r];
    done_chain.cells = cells_r[word_port_r];
    if (cell_write) begin
      done_chain.cells = cells_r[word_port_r] + 1'b1;
      if (cells_r[word_port_r] == '0) begin
        done_chain.head = i_cell;
      end
    end
  end

  // Advance the port's chain, or close an open one at its end request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= '0;
      for (int port = 0; port < N_PORTS; port++) begin
        cells_r[port] <= '0;
      end
    end else begin
      if (word_valid_r) begin
        if (word_last_r) begin
          half_valid_r[word_port_r] <= 1'b0;
          cells_r[word_port_r]      <= '0;
        end else begin
          half_valid_r[word_port_r] <= half_store;
          if (cell_write) begin
            cells_r[word_port_r] <= cells_r[word_port_r] + 1'b1;
          end
        end
      end
      if (end_open) begin
        half_valid_r[end_port_r] <= 1'b0;
        cells_r[end_port_r]      <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (half_store) begin
      half_data_r[word_port_r] <= word_data_r;
    end
    if (cell_write) begin
      prev_r[word_port_r] <= i_cell;
      if (cells_r[word_port_r] == '0) begin
        head_r[word_port_r] <= i_cell;
      end
    end
  end

  // Link the previous cell to the new one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= 1'b0;
    end else begin
      link_valid_r <= cell_write && cells_r[word_port_r] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cell_write) begin
      link_addr_r <= prev_r[word_port_r];
      link_data_r <= i_cell;
    end
  end

  assign o_link_valid = link_valid_r;
  assign o_link_addr  = link_addr_r;
  assign o_link_data  = link_data_r;

  // Register the end request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= 1'b0;
    end else begin
      end_valid_r <= i_end_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_end_valid) begin
      end_port_r   <= PORT_INDEX_W'(i_end_port);
      end_module_r <= i_end_module;
      end_keep_r   <= i_end_keep;
    end
  end

  // Queue finished chains per port
  for (genvar port = 0; port < N_PORTS; port++) begin : g_port
    logic [CHAIN_W-1:0] chain_data;

    assign chain_push[port] = word_valid_r && word_last_r && word_port_r == PORT_INDEX_W'(port);
    assign chain_pop[port] = end_valid_r && end_port_r == PORT_INDEX_W'(port) && !chain_empty[port];

    mns_fifo #(
        .WIDTH(CHAIN_W),
        .DEPTH(CHAIN_QUEUE_DEPTH)
    ) u_chain_queue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (chain_push[port]),
        .i_push_data(done_chain),
        .o_full     (chain_full[port]),
        .i_pop      (chain_pop[port]),
        .o_pop_data (chain_data),
        .o_empty    (chain_empty[port]),
        .o_count    (chain_count[port])
    );

    assign chain_head[port] = chain_data;
  end

  // Answer the end request and return the unused reservation. A cut or
  // oversize packet stops its payload without a last word, so its end request
  // takes the port's open chain and drops a half-built cell.
  assign end_open = end_valid_r && chain_empty[end_port_r];
  assign end_chain.head = end_open ? head_r[end_port_r] : chain_head[end_port_r].head;
  assign end_chain.cells = end_open ? cells_r[end_port_r] : chain_head[end_port_r].cells;
  assign o_end_payload_head = end_chain.head;
  assign o_end_payload_cells = end_chain.cells;

  always_comb begin
    o_return.valid     = end_valid_r;
    o_return.module_id = end_module_r;
    if (end_keep_r) begin
      o_return.cells = cell_count_t'(TRIM_RETURN_BASE) - cell_count_t'(end_chain.cells);
    end else begin
      o_return.cells = cell_count_t'(LONG_RESERVE_CELLS) - cell_count_t'(end_chain.cells);
    end
  end

  // Hand a dropped packet's chain to the release path
  assign o_chain_valid     = end_valid_r && !end_keep_r && end_chain.cells != '0;
  assign o_chain.head      = end_chain.head;
  assign o_chain.cells     = end_chain.cells;
  assign o_chain.module_id = end_module_r;

`ifndef SYNTHESIS
  a_payload_port_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_payload_valid |-> 32'(i_payload_port) < N_PORTS);
  a_end_port_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid |-> 32'(i_end_port) < N_PORTS);
  a_short_word_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_payload_valid && i_payload_bytes != WORD_COUNT_W'(WORD_BYTES) |-> i_payload_last);
  a_word_bytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_payload_valid |-> i_payload_bytes != '0 && i_payload_bytes <= WORD_COUNT_W'(WORD_BYTES));
  a_chain_within_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_valid_r && (half_valid_r[word_port_r] || word_last_r) |-> cells_r[word_port_r] < MAX_CELLS);
  a_chain_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (chain_push & chain_full) == '0);
  a_kept_end_finds_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_valid_r && end_keep_r |-> !end_open);
  a_open_end_after_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_open && word_valid_r |-> word_port_r != end_port_r);
`endif

endmodule
