// Buffer admission checker

module mns_buffer_admission_check
  import mns_pkg::*;
  import mns_buffer_pkg::*;
(
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic                                           i_admit_valid,
    input cell_count_t                                    i_admit_cells,
    input admit_result_t                                  i_admit_result,
    input bank_count_t   [       N_BANKS-1:0]             i_bank_count,
    input logic          [     N_WRITERS-1:0]             i_write_want,
    input logic          [     N_WRITERS-1:0][BANK_W-1:0] i_write_bank,
    input logic          [       N_BANKS-1:0]             i_bank_take,
    input logic          [WRITER_COUNT_W-1:0]             i_take_count,
    input cell_return_t                                   i_end_return,
    input cell_return_t                                   i_header_return,
    input logic                                           i_free_valid,
    input logic          [        BANK_W-1:0]             i_free_bank,
    input cell_count_t                                    i_free_cells,
    input cell_count_t                                    i_reserved_cells,
    input cell_count_t                                    i_held_cells
);

  // Cells of every bank subset, for the supply rule
  localparam int N_SUBSETS = 1 << N_BANKS;

  bank_count_t               held_rows_r      [  N_BANKS];
  int                        free_sum;
  int                        min_free;
  int                        returned;
  int                        subset_free      [N_SUBSETS];
  int                        subset_size      [N_SUBSETS];
  int                        subset_slack     [N_SUBSETS];
  logic        [N_BANKS-1:0] named_banks;

  // Previous cycle
  logic                      started_r = 1'b0;
  logic                      checked_r;
  logic                      request_r;
  int                        cells_r;
  int                        pool_r;
  int                        reserved_r;
  int                        reserved_left_r;

  // Sum the free lists and the returns
  always_comb begin
    free_sum = 0;
    min_free = int'(i_bank_count[0]);
    for (int bank = 0; bank < N_BANKS; bank++) begin
      free_sum += int'(i_bank_count[bank]);
      if (int'(i_bank_count[bank]) < min_free) begin
        min_free = int'(i_bank_count[bank]);
      end
    end
    returned = (i_end_return.valid ? int'(i_end_return.cells) : 0) +
        (i_header_return.valid ? int'(i_header_return.cells) : 0);
  end

  // Free cells of each subset of banks, and the slack the writes of one
  // cycle may take from the smallest banks
  always_comb begin
    for (int subset = 0; subset < N_SUBSETS; subset++) begin
      subset_free[subset] = 0;
      subset_size[subset] = 0;
      for (int bank = 0; bank < N_BANKS; bank++) begin
        if (subset[bank]) begin
          subset_free[subset] += int'(i_bank_count[bank]);
          subset_size[subset] += 1;
        end
      end
      case (subset_size[subset])
        1: subset_slack[subset] = 3;
        2: subset_slack[subset] = 4;
        3: subset_slack[subset] = 3;
        default: subset_slack[subset] = 0;
      endcase
    end
  end

  // Banks named by the writers
  always_comb begin
    named_banks = '0;
    for (int writer = 0; writer < N_WRITERS; writer++) begin
      if (i_write_want[writer]) begin
        named_banks[i_write_bank[writer]] = 1'b1;
      end
    end
  end

  // Book rows taken and freed per bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bank = 0; bank < N_BANKS; bank++) begin
        held_rows_r[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < N_BANKS; bank++) begin
        held_rows_r[bank] <= held_rows_r[bank] +
            bank_count_t'(i_write_want[WRITER_HEADER0] && i_write_bank[WRITER_HEADER0] == BANK_W'(bank)) +
            bank_count_t'(i_write_want[WRITER_HEADER1] && i_write_bank[WRITER_HEADER1] == BANK_W'(bank)) +
            bank_count_t'(i_write_want[WRITER_PAYLOAD] && i_write_bank[WRITER_PAYLOAD] == BANK_W'(bank)) -
            bank_count_t'(i_free_valid && i_free_bank == BANK_W'(bank));
      end
    end
  end

  // Keep the request and the counts of the cycle before
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    checked_r <= i_rst_n;
    request_r <= i_rst_n && i_admit_valid;
    cells_r <= int'(i_admit_cells);
    pool_r <= 4 * min_free;
    reserved_r <= int'(i_reserved_cells);
    reserved_left_r <= int'(i_reserved_cells) - int'(i_take_count) - returned;
  end

  // Start from reset, then follow the rules of the writers and the release path
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_write_want[WRITER_HEADER1] || i_write_want[WRITER_HEADER0]);
      assume (int'(i_take_count) + returned <= int'(i_reserved_cells));
      assume (!i_free_valid || held_rows_r[i_free_bank] != '0);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // Free cells not reserved, reserved and held cells make up the buffer
      assert (int'(i_free_cells) + int'(i_reserved_cells) + int'(i_held_cells) == N_CELLS);

      // Reserved cells stay on the free lists until they are taken
      assert (int'(i_free_cells) + int'(i_reserved_cells) == free_sum);
      assert (int'(i_reserved_cells) <= free_sum);

      // Every bank holds its rows, free or taken
      for (int bank = 0; bank < N_BANKS; bank++) begin
        assert (int'(i_bank_count[bank]) + int'(held_rows_r[bank]) == BANK_ROWS);
      end

      // Bank supply, the k smallest banks as every subset of k banks. All four
      // banks are the rule above.
      for (int subset = 1; subset < N_SUBSETS - 1; subset++) begin
        assert (4 * subset_free[subset] + subset_slack[subset] >=
            subset_size[subset] * int'(i_reserved_cells));
      end

      // Every writer finds a cell in a bank of its own, in this cycle
      for (int writer = 0; writer < N_WRITERS; writer++) begin
        assert (!i_write_want[writer] || i_bank_count[i_write_bank[writer]] != '0);
        for (int other = writer + 1; other < N_WRITERS; other++) begin
          assert (!(i_write_want[writer] && i_write_want[other]) ||
              i_write_bank[writer] != i_write_bank[other]);
        end
      end
      assert (i_bank_take == named_banks);

      // A request is full exactly when it does not fit four times the smallest bank
      if (checked_r && request_r) begin
        assert ((i_admit_result == ADMIT_FULL) == (reserved_r + cells_r > pool_r));
      end

      // A grant is reserved from the next cycle
      if (checked_r) begin
        assert (int'(i_reserved_cells) == reserved_left_r +
            (request_r && i_admit_result == ADMIT_OK ? cells_r : 0));
      end
    end
  end

endmodule
