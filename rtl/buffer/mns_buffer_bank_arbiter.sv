// Bank choice for cell writes

module mns_buffer_bank_arbiter
  import mns_pkg::*;
  import mns_buffer_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Free cells per bank
    input  bank_count_t [     N_BANKS-1:0]             i_count,
    // Cells wanted this cycle, by writer
    input  logic        [   N_WRITERS-1:0]             i_want,
    // Banks the read ports asked for last cycle
    input  logic        [N_READ_PORTS-1:0]             i_last_read_valid,
    input  logic        [N_READ_PORTS-1:0][BANK_W-1:0] i_last_read_bank,
    // Bank of each writer
    output logic        [   N_WRITERS-1:0][BANK_W-1:0] o_bank,
    output logic        [     N_BANKS-1:0]             o_bank_written
);

  localparam int RANK_W = BANK_W;

  logic [  N_BANKS-1:0]              reader_on;
  logic [  N_BANKS-1:0][ RANK_W-1:0] rank;
  logic [N_WRITERS-1:0][ RANK_W-1:0] writer_rank;
  logic [N_WRITERS-1:0][N_BANKS-1:0] writer_onehot;

  // Mark the banks of last cycle's reads. A refused read comes again, so the
  // writers avoid it on a tie. The reads of this cycle come from ports and
  // would reach the free-list macros through the ranks.
  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      reader_on[bank] = 1'b0;
      for (int port = 0; port < N_READ_PORTS; port++) begin
        if (i_last_read_valid[port] && i_last_read_bank[port] == BANK_W'(bank)) begin
          reader_on[bank] = 1'b1;
        end
      end
    end
  end

  // Rank banks by free count, ties away from the reader, then by index
  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      rank[bank] = '0;
      for (int other = 0; other < N_BANKS; other++) begin
        if (other != bank) begin
          if (i_count[other] > i_count[bank]) begin
            rank[bank] = rank[bank] + 1'b1;
          end else if (i_count[other] == i_count[bank]) begin
            if (reader_on[bank] && !reader_on[other]) begin
              rank[bank] = rank[bank] + 1'b1;
            end else if (reader_on[bank] == reader_on[other] && other < bank) begin
              rank[bank] = rank[bank] + 1'b1;
            end
          end
        end
      end
    end
  end

  // Header cells take the first ranks, the payload cell the next
  assign writer_rank[WRITER_HEADER0] = RANK_W'(0);
  assign writer_rank[WRITER_HEADER1] = RANK_W'(1);
  assign writer_rank[WRITER_PAYLOAD] = RANK_W'(i_want[WRITER_HEADER0]) +
      RANK_W'(i_want[WRITER_HEADER1]);

  // Match writers to banks
  always_comb begin
    o_bank_written = '0;
    for (int writer = 0; writer < N_WRITERS; writer++) begin
      o_bank[writer] = '0;
      for (int bank = 0; bank < N_BANKS; bank++) begin
        writer_onehot[writer][bank] = i_want[writer] && rank[bank] == writer_rank[writer];
        if (rank[bank] == writer_rank[writer]) begin
          o_bank[writer] = BANK_W'(bank);
        end
      end
      o_bank_written = o_bank_written | writer_onehot[writer];
    end
  end

`ifndef SYNTHESIS
  logic [N_WRITERS-1:0] writer_empty;
  logic [N_WRITERS-1:0] writer_passed_over;
  logic [  N_BANKS-1:0] named_banks;

  // Flag a writer on an empty bank, or on a bank with fewer cells than an unused one
  always_comb begin
    named_banks = '0;
    for (int writer = 0; writer < N_WRITERS; writer++) begin
      if (i_want[writer]) begin
        named_banks[o_bank[writer]] = 1'b1;
      end
      writer_empty[writer] = i_want[writer] && i_count[o_bank[writer]] == '0;
      writer_passed_over[writer] = 1'b0;
      for (int bank = 0; bank < N_BANKS; bank++) begin
        if (i_want[writer] && !o_bank_written[bank] && i_count[bank] > i_count[o_bank[writer]]) begin
          writer_passed_over[writer] = 1'b1;
        end
      end
    end
  end

  a_header_cells_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_want[WRITER_HEADER1] |-> i_want[WRITER_HEADER0]);
  a_writers_distinct_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_bank_written
  ) == $countones(
      i_want
  ));
  a_takes_named_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_written == named_banks);
  a_writer_finds_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writer_empty == '0);
  a_most_free_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writer_passed_over == '0);
  a_ranks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rank[0] != rank[1] && rank[0] != rank[2] && rank[0] != rank[3] &&
      rank[1] != rank[2] && rank[1] != rank[3] && rank[2] != rank[3]);
`endif

endmodule
