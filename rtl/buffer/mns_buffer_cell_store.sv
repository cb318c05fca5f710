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
    // Read, data in the next cycle
    input  logic                              i_read_valid,
    input  cell_t                             i_read_cell,
    output logic  [   CELL_W-1:0]             o_read_data
);

  logic [N_BANKS-1:0][N_WRITERS-1:0] write_select;
  logic [N_BANKS-1:0]                bank_write;
  logic [N_BANKS-1:0]                bank_read;
  logic [N_BANKS-1:0][    ROW_W-1:0] bank_addr;
  logic [N_BANKS-1:0][   CELL_W-1:0] bank_wr_data;
  logic [ CELL_W-1:0]                bank_rd_data [N_BANKS];
  logic [ BANK_W-1:0]                read_bank_r;

  // Steer each writer to its bank. No writer runs during the sweep, so the
  // sweep writes the zero that the steering leaves.
  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      bank_wr_data[bank] = '0;
      for (int writer = 0; writer < N_WRITERS; writer++) begin
        write_select[bank][writer] = i_write_valid[writer] && i_write_bank[writer] == BANK_W'(bank);
        if (write_select[bank][writer]) begin
          bank_wr_data[bank] = bank_wr_data[bank] | i_write_data[writer];
        end
      end
      bank_write[bank] = |write_select[bank];
      bank_read[bank]  = i_read_valid && i_read_cell.bank == BANK_W'(bank);
      if (i_sweep_valid) begin
        bank_addr[bank] = i_sweep_row;
      end else if (bank_write[bank]) begin
        bank_addr[bank] = i_bank_row[bank];
      end else begin
        bank_addr[bank] = i_read_cell.row;
      end
    end
  end

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    mns_ram_sp #(
        .DEPTH(BANK_ROWS),
        .WIDTH(CELL_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_en     (i_sweep_valid || bank_write[bank] || bank_read[bank]),
        .i_we     (i_sweep_valid || bank_write[bank]),
        .i_addr   (bank_addr[bank]),
        .i_wr_data(bank_wr_data[bank]),
        .o_rd_data(bank_rd_data[bank])
    );
  end

  // Select the bank read last cycle
  always_ff @(posedge i_clk) begin
    if (i_read_valid) begin
      read_bank_r <= i_read_cell.bank;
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
      i_sweep_valid |-> !i_read_valid && i_write_valid == '0);
`endif

endmodule
