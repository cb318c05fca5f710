// Cell banks

module mns_buffer_cell_store
  import mns_pkg::*;
  import mns_buffer_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Init sweep
    input  logic                              i_sweep_valid,
    input  logic  [    ROW_W-1:0]             i_sweep_row,
    // Writes, each on its own bank at that bank's free-list head
    input  logic  [N_WRITERS-1:0]             i_write_valid,
    input  logic  [N_WRITERS-1:0][BANK_W-1:0] i_write_bank,
    input  logic  [N_WRITERS-1:0][CELL_W-1:0] i_write_data,
    input  logic  [  N_BANKS-1:0][ ROW_W-1:0] i_bank_row,
    // Read, data in the second cycle after
    input  logic                              i_read_valid,
    input  cell_t                             i_read_cell,
    output logic  [   CELL_W-1:0]             o_read_data
);

  logic                                 sweep_valid_r;
  logic  [    ROW_W-1:0]                sweep_row_r;
  logic  [N_WRITERS-1:0]                write_valid_r;
  logic  [N_WRITERS-1:0][   BANK_W-1:0] write_bank_r;
  logic  [N_WRITERS-1:0][   CELL_W-1:0] write_data_r;
  logic  [  N_BANKS-1:0][    ROW_W-1:0] bank_row_r;
  logic                                 read_valid_r;
  cell_t                                read_cell_r;

  logic  [  N_BANKS-1:0][N_WRITERS-1:0] write_select;
  logic  [  N_BANKS-1:0]                bank_write;
  logic  [  N_BANKS-1:0]                bank_read;
  logic  [  N_BANKS-1:0][    ROW_W-1:0] bank_addr;
  logic  [  N_BANKS-1:0][   CELL_W-1:0] bank_wr_data;
  logic  [   CELL_W-1:0]                bank_rd_data  [N_BANKS];
  logic  [   BANK_W-1:0]                read_bank_r;

  // Register every access and make it in the next cycle. The read request
  // comes from a port and steers the writers' banks, and no port may reach
  // a macro pin without a flop. Reads and writes move together, so their
  // order is kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_valid_r <= 1'b0;
      write_valid_r <= '0;
      read_valid_r  <= 1'b0;
    end else begin
      sweep_valid_r <= i_sweep_valid;
      write_valid_r <= i_write_valid;
      read_valid_r  <= i_read_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_row_r  <= i_sweep_row;
    write_bank_r <= i_write_bank;
    write_data_r <= i_write_data;
    bank_row_r   <= i_bank_row;
    read_cell_r  <= i_read_cell;
  end

  // Steer each writer to its bank. No writer runs during the sweep, so the
  // sweep writes the zero that the steering leaves.
  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      bank_wr_data[bank] = '0;
      for (int writer = 0; writer < N_WRITERS; writer++) begin
        write_select[bank][writer] = write_valid_r[writer] && write_bank_r[writer] == BANK_W'(bank);
        if (write_select[bank][writer]) begin
          bank_wr_data[bank] = bank_wr_data[bank] | write_data_r[writer];
        end
      end
      bank_write[bank] = |write_select[bank];
      bank_read[bank]  = read_valid_r && read_cell_r.bank == BANK_W'(bank);
      if (sweep_valid_r) begin
        bank_addr[bank] = sweep_row_r;
      end else if (bank_write[bank]) begin
        bank_addr[bank] = bank_row_r[bank];
      end else begin
        bank_addr[bank] = read_cell_r.row;
      end
    end
  end

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    mns_ram_sp #(
        .DEPTH(BANK_ROWS),
        .WIDTH(CELL_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_en     (sweep_valid_r || bank_write[bank] || bank_read[bank]),
        .i_we     (sweep_valid_r || bank_write[bank]),
        .i_addr   (bank_addr[bank]),
        .i_wr_data(bank_wr_data[bank]),
        .o_rd_data(bank_rd_data[bank])
    );
  end

  // Select the bank read last cycle
  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      read_bank_r <= read_cell_r.bank;
    end
  end

  assign o_read_data = bank_rd_data[read_bank_r];

`ifndef SYNTHESIS
  a_one_writer_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      write_select[0]
  ) <= 1 && $countones(
      write_select[1]
  ) <= 1 && $countones(
      write_select[2]
  ) <= 1 && $countones(
      write_select[3]
  ) <= 1);
  a_read_not_on_written_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_read & bank_write) == '0);
  a_no_access_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_valid_r |-> !read_valid_r && write_valid_r == '0);
`endif

endmodule
