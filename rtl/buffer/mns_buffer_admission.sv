// Admission and cell accounting

module mns_buffer_admission
  import mns_pkg::*;
  import mns_buffer_pkg::*;
#(
    parameter int N_PORTS = 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Stage, bank and data bits past the quota row are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_wr_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Admission request, answered in the next cycle
    input  logic                               i_admit_valid,
    input  module_id_t                         i_admit_module,
    input  cell_count_t                        i_admit_cells,
    input  port_t                              i_admit_port,
    output admit_result_t                      o_admit_result,
    // Free cells per bank
    input  bank_count_t   [       N_BANKS-1:0] i_bank_count,
    // Cells taken by the writers this cycle
    input  logic          [WRITER_COUNT_W-1:0] i_take_count,
    // Reservations returned
    input  cell_return_t                       i_end_return,
    input  cell_return_t                       i_header_return,
    // Cell freed by the release path
    input  logic                               i_free_valid,
    input  module_id_t                         i_free_module,
    // Cell counts
    output cell_count_t                        o_free_cells,
    output cell_count_t                        o_reserved_cells,
    output cell_count_t                        o_held_cells,
    // Reserved plus held cells of each module
    output cell_count_t   [     N_MODULES-1:0] o_module_usage
);

  localparam int DEMAND_W = CELL_COUNT_W + 1;
  localparam int SCALED_W = CELL_COUNT_W + ALPHA_BIAS + (1 << ALPHA_SHIFT_W);
  localparam cell_count_t ALL_CELLS = cell_count_t'(N_CELLS);

  // Registered configuration write
  logic                          cfg_valid_r;
  module_index_t                 cfg_module_r;
  quota_t                        cfg_quota_r;

  // Per-module quota and usage
  quota_t                        quota_r          [N_MODULES];
  cell_count_t                   usage_r          [N_MODULES];
  cell_count_t                   usage_nxt        [N_MODULES];
  cell_count_t                   usage_returned   [N_MODULES];
  cell_count_t                   usage_charged    [N_MODULES];
  logic          [N_MODULES-1:0] admit_here;

  // Global counts
  cell_count_t                   free_total_r;
  cell_count_t                   reserved_r;
  cell_count_t                   held_r;
  cell_count_t                   unreserved;
  cell_count_t                   reserved_left;
  cell_count_t                   reserved_charged;

  // Admission terms
  logic                          module_known;
  quota_t                        quota;
  cell_count_t                   usage;
  bank_count_t                   min_count;
  logic          [ DEMAND_W-1:0] global_demand;
  logic          [ DEMAND_W-1:0] module_demand;
  logic          [ DEMAND_W-1:0] pool;
  logic          [ SCALED_W-1:0] scaled_demand;
  logic          [ SCALED_W-1:0] scaled_free;
  logic                          fits_buffer;
  logic                          fits_quota;
  logic                          fits_threshold;
  admit_result_t                 result;
  logic                          admit;
  admit_result_t                 result_r;

  // Register the configuration bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_valid_r <= 1'b0;
    end else begin
      cfg_valid_r <= i_cfg.valid && !i_cfg.egress && i_cfg.res == RES_BUFFER_QUOTA &&
          i_cfg.index == '0 && 32'(i_cfg.module_id) < N_MODULES;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_module_r            <= module_index_t'(i_cfg.module_id);
    cfg_quota_r.cells       <= i_cfg.data[QUOTA_CELLS_LSB+:CELL_COUNT_W];
    cfg_quota_r.alpha_shift <= i_cfg.data[QUOTA_ALPHA_LSB+:ALPHA_SHIFT_W];
  end

  // Quota rows, every cell and the largest alpha after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int module_index = 0; module_index < N_MODULES; module_index++) begin
        quota_r[module_index].cells       <= ALL_CELLS;
        quota_r[module_index].alpha_shift <= ALPHA_SHIFT_MAX;
      end
    end else if (cfg_valid_r) begin
      quota_r[cfg_module_r] <= cfg_quota_r;
    end
  end

  // Smallest bank
  always_comb begin
    min_count = i_bank_count[0];
    for (int bank = 1; bank < N_BANKS; bank++) begin
      if (i_bank_count[bank] < min_count) begin
        min_count = i_bank_count[bank];
      end
    end
  end

  // Global rule: reservations stay within four times the smallest bank
  assign pool = DEMAND_W'({min_count, 2'b00});
  assign global_demand = DEMAND_W'(reserved_r) + DEMAND_W'(i_admit_cells);
  assign fits_buffer = global_demand <= pool;

  // Module rules: static quota and alpha times the unreserved free cells
  assign module_known = 32'(i_admit_module) < N_MODULES;
  assign quota = module_known ? quota_r[module_index_t'(i_admit_module)] : '0;
  assign usage = module_known ? usage_r[module_index_t'(i_admit_module)] : '0;
  assign unreserved = free_total_r - reserved_r;
  assign module_demand = DEMAND_W'(usage) + DEMAND_W'(i_admit_cells);
  assign fits_quota = module_known && module_demand <= DEMAND_W'(quota.cells);
  assign scaled_demand = SCALED_W'(module_demand) << ALPHA_BIAS;
  assign scaled_free = SCALED_W'(unreserved) << quota.alpha_shift;
  assign fits_threshold = scaled_demand <= scaled_free;

  always_comb begin
    if (!fits_buffer) begin
      result = ADMIT_FULL;
    end else if (!fits_quota || !fits_threshold) begin
      result = ADMIT_QUOTA;
    end else begin
      result = ADMIT_OK;
    end
  end

  assign admit = i_admit_valid && result == ADMIT_OK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= ADMIT_OK;
    end else if (i_admit_valid) begin
      result_r <= result;
    end
  end

  assign o_admit_result = result_r;

  // Charge and credit each module. The returns and the charged sum are
  // formed beside the admission decision, which only selects one of them.
  always_comb begin
    for (int module_index = 0; module_index < N_MODULES; module_index++) begin
      usage_returned[module_index] = usage_r[module_index];
      if (i_end_return.valid && i_end_return.module_id == MODULE_W'(module_index)) begin
        usage_returned[module_index] = usage_returned[module_index] - i_end_return.cells;
      end
      if (i_header_return.valid && i_header_return.module_id == MODULE_W'(module_index)) begin
        usage_returned[module_index] = usage_returned[module_index] - i_header_return.cells;
      end
      if (i_free_valid && i_free_module == MODULE_W'(module_index)) begin
        usage_returned[module_index] = usage_returned[module_index] - 1'b1;
      end
      usage_charged[module_index] = usage_returned[module_index] + i_admit_cells;
      admit_here[module_index] = i_admit_module == MODULE_W'(module_index);
      usage_nxt[module_index] = admit && admit_here[module_index] ? usage_charged[module_index] :
          usage_returned[module_index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int module_index = 0; module_index < N_MODULES; module_index++) begin
        usage_r[module_index] <= '0;
      end
    end else begin
      for (int module_index = 0; module_index < N_MODULES; module_index++) begin
        usage_r[module_index] <= usage_nxt[module_index];
      end
    end
  end

  // Move cells between free, reserved and held, the admission last
  assign reserved_left = reserved_r - cell_count_t'(i_take_count) -
      (i_end_return.valid ? i_end_return.cells : '0) -
      (i_header_return.valid ? i_header_return.cells : '0);
  assign reserved_charged = reserved_left + i_admit_cells;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_total_r <= ALL_CELLS;
      reserved_r   <= '0;
      held_r       <= '0;
    end else begin
      free_total_r <= free_total_r - cell_count_t'(i_take_count) + cell_count_t'(i_free_valid);
      reserved_r   <= admit ? reserved_charged : reserved_left;
      held_r       <= held_r + cell_count_t'(i_take_count) - cell_count_t'(i_free_valid);
    end
  end

  assign o_free_cells     = unreserved;
  assign o_reserved_cells = reserved_r;
  assign o_held_cells     = held_r;

  always_comb begin
    for (int module_index = 0; module_index < N_MODULES; module_index++) begin
      o_module_usage[module_index] = usage_r[module_index];
    end
  end

`ifndef SYNTHESIS
  int bank_sum;
  int usage_sum;
  int sorted_count[N_BANKS];
  int reserved;
  int returned;
  logic bank_invariant;
  logic usage_in_range;
  logic booked_d;
  logic request_d;
  logic full_d;
  int reserved_left_d;
  int cells_d;

  // Sort the bank counts and sum the module usage
  always_comb begin
    int swap;
    swap = 0;
    bank_sum = 0;
    for (int bank = 0; bank < N_BANKS; bank++) begin
      sorted_count[bank] = int'(i_bank_count[bank]);
      bank_sum += int'(i_bank_count[bank]);
    end
    for (int pass = 0; pass < N_BANKS - 1; pass++) begin
      for (int bank = 0; bank < N_BANKS - 1 - pass; bank++) begin
        if (sorted_count[bank] > sorted_count[bank+1]) begin
          swap = sorted_count[bank];
          sorted_count[bank] = sorted_count[bank+1];
          sorted_count[bank+1] = swap;
        end
      end
    end
    reserved = int'(reserved_r);
    returned = (i_end_return.valid ? int'(i_end_return.cells) : 0) +
        (i_header_return.valid ? int'(i_header_return.cells) : 0);
    bank_invariant =
        4 * sorted_count[0] >= reserved - 3 &&
        4 * (sorted_count[0] + sorted_count[1]) >= 2 * reserved - 4 &&
        4 * (sorted_count[0] + sorted_count[1] + sorted_count[2]) >= 3 * reserved - 3 &&
        bank_sum >= reserved;
    usage_sum = 0;
    usage_in_range = 1'b1;
    for (int module_index = 0; module_index < N_MODULES; module_index++) begin
      usage_sum += int'(usage_r[module_index]);
      if (usage_r[module_index] > ALL_CELLS) begin
        usage_in_range = 1'b0;
      end
    end
  end

  // Expected answer and reservations of the next cycle. A request is full
  // exactly when it does not fit four times the smallest bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      booked_d  <= 1'b0;
      request_d <= 1'b0;
    end else begin
      booked_d  <= 1'b1;
      request_d <= i_admit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    full_d          <= reserved + int'(i_admit_cells) > 4 * sorted_count[0];
    reserved_left_d <= reserved - int'(i_take_count) - returned;
    cells_d         <= int'(i_admit_cells);
  end

  a_cells_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(o_free_cells) + 32'(o_reserved_cells) + 32'(o_held_cells) == N_CELLS);
  a_reservations_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_total_r >= reserved_r);
  a_free_matches_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_sum == int'(free_total_r));
  a_usage_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      usage_sum == int'(reserved_r) + int'(held_r) && usage_in_range);
  a_bank_invariant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_invariant);
  // Writers take and return only reserved cells
  a_takes_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_take_count) + returned <= reserved);
  a_full_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_d |-> (o_admit_result == ADMIT_FULL) == full_d);
  a_reservation_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      booked_d |-> reserved == reserved_left_d + (request_d && o_admit_result == ADMIT_OK ? cells_d : 0));
  a_admit_cells_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_admit_valid |-> i_admit_cells != '0 && i_admit_cells <= cell_count_t'(LONG_RESERVE_CELLS));
  a_admit_port_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_admit_valid |-> 32'(i_admit_port) < N_PORTS);
`endif

endmodule
