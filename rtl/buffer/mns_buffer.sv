// Packet buffer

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

  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(BANK_ROWS - 1);

  // Init sweep
  logic                                            sweep_valid_r;
  logic         [           ROW_W-1:0]             sweep_row_r;
  logic                                            init_done_r;

  // Free lists
  logic         [         N_BANKS-1:0]             bank_take;
  logic         [         N_BANKS-1:0]             bank_put;
  logic         [         N_BANKS-1:0][ ROW_W-1:0] bank_head;
  bank_count_t  [         N_BANKS-1:0]             bank_count;
  logic         [         N_BANKS-1:0]             bank_ready;

  // Writers
  logic         [       N_WRITERS-1:0]             write_want;
  logic         [       N_WRITERS-1:0][CELL_W-1:0] write_data;
  logic         [       N_WRITERS-1:0][BANK_W-1:0] write_bank;
  cell_t        [       N_WRITERS-1:0]             write_cell;
  logic         [  WRITER_COUNT_W-1:0]             take_count;
  logic         [MAX_HEADER_CELLS-1:0]             header_want;
  logic         [MAX_HEADER_CELLS-1:0][CELL_W-1:0] header_cell_data;
  logic                                            payload_want;
  logic         [          CELL_W-1:0]             payload_cell_data;

  // Links
  logic                                            link_valid;
  cell_t                                           link_addr;
  cell_t                                           link_data;

  // Reader
  logic         [    N_READ_PORTS-1:0]             last_read_valid_r;
  logic         [    N_READ_PORTS-1:0][BANK_W-1:0] last_read_bank_r;
  logic                                            store_read;
  cell_t                                           store_cell;
  logic         [          CELL_W-1:0]             store_data;
  logic                                            read_release_valid;
  release_t                                        read_release;
  logic                                            release_full;

  // Returns and releases
  cell_return_t                                    end_return;
  cell_return_t                                    header_return;
  logic                                            end_chain_valid;
  chain_t                                          end_chain;
  logic                                            header_chain_valid;
  chain_t                                          header_chain;
  logic                                            free_valid;
  release_t                                        free_cell;

  // Sweep every row of every bank, then wait for the free lists to prefetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_valid_r <= 1'b1;
      sweep_row_r   <= '0;
      init_done_r   <= 1'b0;
    end else begin
      if (sweep_valid_r) begin
        sweep_row_r <= sweep_row_r + 1'b1;
        if (sweep_row_r == LAST_ROW) begin
          sweep_valid_r <= 1'b0;
        end
      end
      init_done_r <= bank_ready == '1;
    end
  end

  assign o_init_done = init_done_r;

  // Free list per bank
  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_free_list
    assign bank_put[bank] = free_valid && free_cell.cell_id.bank == BANK_W'(bank);

    mns_buffer_free_list u_free_list (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_sweep_valid(sweep_valid_r),
        .i_sweep_row  (sweep_row_r),
        .i_sweep_done (!sweep_valid_r),
        .i_take       (bank_take[bank]),
        .o_head       (bank_head[bank]),
        .i_put        (bank_put[bank]),
        .i_put_row    (free_cell.cell_id.row),
        .o_count      (bank_count[bank]),
        .o_ready      (bank_ready[bank])
    );
  end

  // Writers of this cycle
  assign write_want[WRITER_HEADER0] = header_want[0];
  assign write_want[WRITER_HEADER1] = header_want[1];
  assign write_want[WRITER_PAYLOAD] = payload_want;
  assign write_data[WRITER_HEADER0] = header_cell_data[0];
  assign write_data[WRITER_HEADER1] = header_cell_data[1];
  assign write_data[WRITER_PAYLOAD] = payload_cell_data;

  // Keep the read requests of last cycle for the bank choice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_read_valid_r <= '0;
    end else begin
      last_read_valid_r <= i_read_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < N_READ_PORTS; port++) begin
      last_read_bank_r[port] <= i_read_cell[port].bank;
    end
  end

  // Choose a bank for each writer
  mns_buffer_bank_arbiter u_bank_arbiter (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_count          (bank_count),
      .i_want           (write_want),
      .i_last_read_valid(last_read_valid_r),
      .i_last_read_bank (last_read_bank_r),
      .o_bank           (write_bank),
      .o_bank_written   (bank_take)
  );

  // Hand each writer the head of its bank's free list
  always_comb begin
    take_count = '0;
    for (int writer = 0; writer < N_WRITERS; writer++) begin
      write_cell[writer].bank = write_bank[writer];
      write_cell[writer].row = bank_head[write_bank[writer]];
      take_count = take_count + WRITER_COUNT_W'(write_want[writer]);
    end
  end

  // Cell banks
  mns_buffer_cell_store u_cell_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_valid(sweep_valid_r),
      .i_sweep_row  (sweep_row_r),
      .i_write_valid(write_want),
      .i_write_bank (write_bank),
      .i_write_data (write_data),
      .i_bank_row   (bank_head),
      .i_read_valid (store_read),
      .i_read_cell  (store_cell),
      .o_read_data  (store_data)
  );

  // Payload writer
  mns_buffer_payload_writer #(
      .N_PORTS(N_PORTS)
  ) u_payload_writer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_payload_valid    (i_payload_valid),
      .i_payload_port     (i_payload_port),
      .i_payload_data     (i_payload_data),
      .i_payload_bytes    (i_payload_bytes),
      .i_payload_last     (i_payload_last),
      .i_end_valid        (i_end_valid),
      .i_end_port         (i_end_port),
      .i_end_module       (i_end_module),
      .i_end_keep         (i_end_keep),
      .o_end_payload_head (o_end_payload_head),
      .o_end_payload_cells(o_end_payload_cells),
      .o_cell_want        (payload_want),
      .o_cell_data        (payload_cell_data),
      .i_cell             (write_cell[WRITER_PAYLOAD]),
      .o_link_valid       (link_valid),
      .o_link_addr        (link_addr),
      .o_link_data        (link_data),
      .o_return           (end_return),
      .o_chain_valid      (end_chain_valid),
      .o_chain            (end_chain)
  );

  // Header writer
  mns_buffer_header_writer u_header_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_header_valid  (i_header_valid),
      .i_header_release(i_header_release),
      .i_header_data   (i_header_data),
      .i_header_len    (i_header_len),
      .i_header_bridged(i_header_bridged),
      .i_header_side   (i_header_side),
      .i_header_port   (i_header_port),
      .o_cell_want     (header_want),
      .o_cell_data     (header_cell_data),
      .i_cell          (write_cell[WRITER_HEADER1:WRITER_HEADER0]),
      .o_enq_valid     (o_enq_valid),
      .o_enq           (o_enq),
      .o_return        (header_return),
      .o_chain_valid   (header_chain_valid),
      .o_chain         (header_chain)
  );

  // Reader ports
  mns_buffer_reader u_reader (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (init_done_r),
      .i_read_valid     (i_read_valid),
      .i_read_cell      (i_read_cell),
      .i_read_release   (i_read_release),
      .i_read_module    (i_read_module),
      .o_read_ready     (o_read_ready),
      .i_bank_written   (bank_take),
      .i_release_full   (release_full),
      .o_store_read     (store_read),
      .o_store_cell     (store_cell),
      .i_store_data     (store_data),
      .i_link_valid     (link_valid),
      .i_link_addr      (link_addr),
      .i_link_data      (link_data),
      .o_release_valid  (read_release_valid),
      .o_release        (read_release),
      .o_read_data_valid(o_read_data_valid),
      .o_read_data      (o_read_data),
      .o_read_next      (o_read_next)
  );

  // Release path
  mns_buffer_release u_release (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cell_valid        (read_release_valid),
      .i_cell              (read_release),
      .o_cell_full         (release_full),
      .i_header_chain_valid(header_chain_valid),
      .i_header_chain      (header_chain),
      .i_end_chain_valid   (end_chain_valid),
      .i_end_chain         (end_chain),
      .i_link_valid        (link_valid),
      .i_link_addr         (link_addr),
      .i_link_data         (link_data),
      .o_free_valid        (free_valid),
      .o_free              (free_cell)
  );

  // Admission and accounting
  mns_buffer_admission #(
      .N_PORTS(N_PORTS)
  ) u_admission (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_admit_valid   (i_admit_valid),
      .i_admit_module  (i_admit_module),
      .i_admit_cells   (i_admit_cells),
      .i_admit_port    (i_admit_port),
      .o_admit_result  (o_admit_result),
      .i_bank_count    (bank_count),
      .i_take_count    (take_count),
      .i_end_return    (end_return),
      .i_header_return (header_return),
      .i_free_valid    (free_valid),
      .i_free_module   (free_cell.module_id),
      .o_free_cells    (o_free_cells),
      .o_reserved_cells(o_reserved_cells),
      .o_held_cells    (o_held_cells),
      .o_module_usage  (o_module_usage)
  );

`ifndef SYNTHESIS
  // Cells taken and not yet back on a free list
  logic [N_CELLS-1:0] held_r;
  logic [N_CELLS-1:0] held_nxt;
  logic               take_of_held;
  logic               put_of_free;
  logic [N_BANKS-1:0] bank_rows_kept;

  always_comb begin
    held_nxt = held_r;
    take_of_held = 1'b0;
    put_of_free = 1'b0;
    for (int writer = 0; writer < N_WRITERS; writer++) begin
      if (write_want[writer]) begin
        take_of_held = take_of_held || held_r[write_cell[writer]];
        held_nxt[write_cell[writer]] = 1'b1;
      end
    end
    if (free_valid) begin
      put_of_free = !held_r[free_cell.cell_id];
      held_nxt[free_cell.cell_id] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt;
    end
  end

  // Every row of a bank is on its free list or held
  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      bank_rows_kept[bank] =
          $countones(held_r[bank*BANK_ROWS+:BANK_ROWS]) + 32'(bank_count[bank]) == BANK_ROWS;
    end
  end

  a_take_only_free_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take_of_held);
  a_free_only_held_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !put_of_free);
  // A read or a descriptor in cycle t needs its cells written before t
  a_read_of_written_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_read |-> held_r[store_cell]);
  a_enq_of_written_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enq_valid |-> held_r[o_enq.header_cell[0]] &&
      (o_enq.header_len <= HEADER_LEN_W'(CELL_BYTES) || held_r[o_enq.header_cell[1]]) &&
      (o_enq.payload_cells == '0 || held_r[o_enq.payload_head]));
  a_writers_wait_for_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> write_want == '0 && !i_admit_valid && !i_header_valid && !i_end_valid);
  a_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(held_r) == 32'(o_held_cells));
  a_bank_rows_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_rows_kept == '1);

  // Packet module of every reservation, taken cell and link
  localparam int RESERVE_DEPTH = 8;
  localparam int RESERVE_W = $clog2(RESERVE_DEPTH);
  localparam int PORT_INDEX_W = N_PORTS > 1 ? $clog2(N_PORTS) : 1;

  logic                           admit_valid_d;
  module_id_t                     admit_module_d;
  cell_count_t                    admit_cells_d;
  logic        [PORT_INDEX_W-1:0] admit_port_d;
  logic                           word_valid_d;
  logic        [PORT_INDEX_W-1:0] word_port_d;
  logic                           word_last_d;
  logic                           end_valid_d;
  logic        [PORT_INDEX_W-1:0] end_port_d;
  module_id_t                     end_module_d;
  module_id_t                     header_module_d;

  module_id_t                     reserve_module_r   [  N_PORTS] [RESERVE_DEPTH];
  logic        [   RESERVE_W-1:0] reserve_head_r     [  N_PORTS];
  logic        [     RESERVE_W:0] reserve_count_r    [  N_PORTS];
  logic        [     RESERVE_W:0] closed_r           [  N_PORTS];
  module_id_t                     owner_r            [  N_CELLS];
  logic        [     N_CELLS-1:0] linked_r;
  logic        [     N_CELLS-1:0] has_next_r;
  logic        [     N_CELLS-1:0] release_pending_r;
  int                             module_reserved_r  [N_MODULES];
  int                             module_owned_r     [N_MODULES];

  logic                           long_grant;
  module_id_t                     payload_module;
  module_id_t                     end_reserve_module;
  module_id_t                     free_owner;
  logic                           reserve_short;
  logic                           usage_mismatch;
  int                             module_reserved_nxt[N_MODULES];
  int                             module_owned_nxt   [N_MODULES];

  // Register the requests as the writers see them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_valid_d <= 1'b0;
      word_valid_d  <= 1'b0;
      end_valid_d   <= 1'b0;
    end else begin
      admit_valid_d <= i_admit_valid;
      word_valid_d  <= i_payload_valid;
      end_valid_d   <= i_end_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    admit_module_d  <= i_admit_module;
    admit_cells_d   <= i_admit_cells;
    admit_port_d    <= PORT_INDEX_W'(i_admit_port);
    word_port_d     <= PORT_INDEX_W'(i_payload_port);
    word_last_d     <= i_payload_last;
    end_port_d      <= PORT_INDEX_W'(i_end_port);
    end_module_d    <= i_end_module;
    header_module_d <= i_header_side.module_id;
  end

  // A payload cell belongs to the oldest long reservation of its port whose
  // chain is still open, and an end request to the oldest one
  assign long_grant = admit_valid_d && o_admit_result == ADMIT_OK &&
      admit_cells_d == cell_count_t'(LONG_RESERVE_CELLS);
  assign payload_module = reserve_module_r[word_port_d][RESERVE_W'(reserve_head_r[word_port_d] +
      RESERVE_W'(closed_r[word_port_d]))];
  assign end_reserve_module = reserve_module_r[end_port_d][reserve_head_r[end_port_d]];
  assign free_owner = owner_r[free_cell.cell_id];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < N_PORTS; port++) begin
        reserve_head_r[port]  <= '0;
        reserve_count_r[port] <= '0;
        closed_r[port]        <= '0;
      end
    end else begin
      for (int port = 0; port < N_PORTS; port++) begin
        reserve_count_r[port] <= reserve_count_r[port] +
            (RESERVE_W + 1)'(long_grant && admit_port_d == PORT_INDEX_W'(port)) -
            (RESERVE_W + 1)'(end_valid_d && end_port_d == PORT_INDEX_W'(port));
        closed_r[port] <= closed_r[port] +
            (RESERVE_W + 1)'(word_valid_d && word_last_d && word_port_d == PORT_INDEX_W'(port)) -
            (RESERVE_W + 1)'(end_valid_d && end_port_d == PORT_INDEX_W'(port) &&
            closed_r[port] != '0);
        if (end_valid_d && end_port_d == PORT_INDEX_W'(port)) begin
          reserve_head_r[port] <= reserve_head_r[port] + 1'b1;
        end
      end
      if (long_grant) begin
        reserve_module_r[admit_port_d][RESERVE_W'(reserve_head_r[admit_port_d] +
            RESERVE_W'(reserve_count_r[admit_port_d]))] <= admit_module_d;
      end
    end
  end

  // Owner, links and pending release of every cell
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r          <= '0;
      has_next_r        <= '0;
      release_pending_r <= '0;
    end else begin
      if (free_valid) begin
        linked_r[free_cell.cell_id]          <= 1'b0;
        has_next_r[free_cell.cell_id]        <= 1'b0;
        release_pending_r[free_cell.cell_id] <= 1'b0;
      end
      if (link_valid) begin
        has_next_r[link_addr] <= 1'b1;
        linked_r[link_data]   <= 1'b1;
      end
      if (read_release_valid) begin
        release_pending_r[read_release.cell_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_want[0]) begin
      owner_r[write_cell[WRITER_HEADER0]] <= header_module_d;
    end
    if (header_want[1]) begin
      owner_r[write_cell[WRITER_HEADER1]] <= header_module_d;
    end
    if (payload_want) begin
      owner_r[write_cell[WRITER_PAYLOAD]] <= payload_module;
    end
  end

  // Book grants, takes, returns and frees to the packet's own module
  always_comb begin
    reserve_short  = 1'b0;
    usage_mismatch = 1'b0;
    for (int module_index = 0; module_index < N_MODULES; module_index++) begin
      module_reserved_nxt[module_index] = module_reserved_r[module_index];
      module_owned_nxt[module_index]    = module_owned_r[module_index];
      if (admit_valid_d && o_admit_result == ADMIT_OK &&
          admit_module_d == MODULE_W'(module_index)) begin
        module_reserved_nxt[module_index] += int'(admit_cells_d);
        usage_mismatch = usage_mismatch || int'(u_admission.usage_r[module_index]) !=
            module_reserved_r[module_index] + module_owned_r[module_index] + int'(admit_cells_d);
      end else begin
        usage_mismatch = usage_mismatch || int'(u_admission.usage_r[module_index]) !=
            module_reserved_r[module_index] + module_owned_r[module_index];
      end
      if (header_module_d == MODULE_W'(module_index)) begin
        module_reserved_nxt[module_index] -= int'(header_want[0]) + int'(header_want[1]);
        module_owned_nxt[module_index] += int'(header_want[0]) + int'(header_want[1]);
        if (header_return.valid) begin
          module_reserved_nxt[module_index] -= int'(header_return.cells);
        end
      end
      if (payload_want && payload_module == MODULE_W'(module_index)) begin
        module_reserved_nxt[module_index] -= 1;
        module_owned_nxt[module_index] += 1;
      end
      if (end_return.valid && end_reserve_module == MODULE_W'(module_index)) begin
        module_reserved_nxt[module_index] -= int'(end_return.cells);
      end
      if (free_valid && free_owner == MODULE_W'(module_index)) begin
        module_owned_nxt[module_index] -= 1;
      end
      reserve_short = reserve_short || module_reserved_nxt[module_index] < 0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int module_index = 0; module_index < N_MODULES; module_index++) begin
        module_reserved_r[module_index] <= 0;
        module_owned_r[module_index]    <= 0;
      end
    end else begin
      for (int module_index = 0; module_index < N_MODULES; module_index++) begin
        module_reserved_r[module_index] <= module_reserved_nxt[module_index];
        module_owned_r[module_index]    <= module_owned_nxt[module_index];
      end
    end
  end

  a_end_books_own_module :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_valid_d |-> reserve_count_r[end_port_d] != '0 && end_module_d == end_reserve_module);
  a_payload_under_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      payload_want |-> closed_r[word_port_d] < reserve_count_r[word_port_d]);
  a_takes_within_own_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !reserve_short);
  a_quota_charge_matches_owners :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !usage_mismatch);
  a_free_credits_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid |-> free_cell.module_id == free_owner);
  a_release_read_by_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_release_valid |-> read_release.module_id == owner_r[read_release.cell_id]);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_release_valid |-> !release_pending_r[read_release.cell_id]);
  a_take_not_pending_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (payload_want |-> !release_pending_r[write_cell[WRITER_PAYLOAD]]) and
      (header_want[0] |-> !release_pending_r[write_cell[WRITER_HEADER0]]) and
      (header_want[1] |-> !release_pending_r[write_cell[WRITER_HEADER1]]));
  a_link_into_one_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_valid |-> held_r[link_addr] && held_r[link_data] && !has_next_r[link_addr] &&
      !linked_r[link_data] && owner_r[link_addr] == owner_r[link_data]);
`endif

endmodule
