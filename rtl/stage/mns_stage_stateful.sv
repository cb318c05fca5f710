// Stateful ALU and its array

module mns_stage_stateful
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int DEPTH  = STATEFUL_ROWS,
    parameter int ADDR_W = STATEFUL_ADDR_W
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_read_en,
    input  logic [ADDR_W-1:0] i_read_addr,
    input  logic              i_use,
    input  logic              i_scrub,
    input  logic              i_maint_write,
    input  logic [       2:0] i_op,
    input  logic [      31:0] i_operand,
    input  logic              i_predicate,
    input  logic [      31:0] i_maint_data,
    input  logic              i_maint_inject_single,
    input  logic              i_maint_inject_double,
    input  logic              i_commit,
    output logic [      31:0] o_old,
    output logic [      31:0] o_new,
    output logic              o_single,
    output logic              o_double,
    output logic [ADDR_W-1:0] o_addr,
    output logic              o_init_done
);

  localparam int VALUE_W = 32;
  localparam int RAM_ADDR_W = $clog2(DEPTH);
  localparam int READ_DELAY = 6;
  localparam int DATA_DELAY = 5;
  localparam int ADDR_DELAY = 7;

  logic [       ADDR_W-1:0] addr_r                [     ADDR_DELAY];
  logic [      VALUE_W-1:0] read_data_r           [     DATA_DELAY];
  logic [   READ_DELAY-1:0] read_single_r;
  logic [   READ_DELAY-1:0] read_double_r;
  logic [      VALUE_W-1:0] ram_data;
  logic                     ram_single;
  logic                     ram_double;
  logic [FORWARD_DEPTH-2:0] window_valid_r;
  logic [       ADDR_W-1:0] window_addr_r         [FORWARD_DEPTH-1];
  logic [      VALUE_W-1:0] window_value_r        [FORWARD_DEPTH-1];
  logic                     write_valid_r;
  logic [       ADDR_W-1:0] write_addr_r;
  logic [      VALUE_W-1:0] write_value_r;
  logic                     write_inject_single_r;
  logic                     write_inject_double_r;
  logic [       ADDR_W-1:0] addr;
  logic                     early_hit;
  logic [      VALUE_W-1:0] early_value;
  logic                     early_hit_r;
  logic [      VALUE_W-1:0] early_value_r;
  logic                     late_hit;
  logic                     forward_hit;
  logic [      VALUE_W-1:0] old_value;
  logic [        VALUE_W:0] sum;
  logic [      VALUE_W-1:0] new_value;
  logic                     write;
  // Words are scrubbed through maintenance slots, not the RAM's scrub port
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     scrub_valid;
  logic                     scrub_single;
  logic                     scrub_double;
  logic [      VALUE_W-1:0] scrub_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Cycle 1: read the word
  mns_ecc_ram #(
      .DEPTH(DEPTH),
      .DATA_W(VALUE_W),
      .SWEEP_TILES(1'b1)
  ) u_ram (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (write_valid_r),
      .i_wr_addr         (write_addr_r[RAM_ADDR_W-1:0]),
      .i_wr_data         (write_value_r),
      .i_wr_inject_single(write_inject_single_r),
      .i_wr_inject_double(write_inject_double_r),
      .i_rd_en           (i_read_en),
      .i_rd_addr         (i_read_addr[RAM_ADDR_W-1:0]),
      .o_rd_data         (ram_data),
      .o_rd_single       (ram_single),
      .o_rd_double       (ram_double),
      .i_scrub_en        (1'b0),
      .i_scrub_addr      ('0),
      .o_scrub_valid     (scrub_valid),
      .o_scrub_single    (scrub_single),
      .o_scrub_double    (scrub_double),
      .o_scrub_data      (scrub_data),
      .o_init_done       (o_init_done)
  );

  // Carry the address and the corrected word to cycle 8
  always_ff @(posedge i_clk) begin
    addr_r[0] <= i_read_addr;
    for (int stage = 1; stage < ADDR_DELAY; stage++) begin
      addr_r[stage] <= addr_r[stage-1];
    end
    read_data_r[0] <= ram_data;
    for (int stage = 1; stage < DATA_DELAY; stage++) begin
      read_data_r[stage] <= read_data_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_single_r <= '0;
      read_double_r <= '0;
    end else begin
      read_single_r <= {read_single_r[READ_DELAY-2:0], ram_single};
      read_double_r <= {read_double_r[READ_DELAY-2:0], ram_double};
    end
  end

  assign addr = addr_r[ADDR_DELAY-1];

  // Cycle 7: match the older write-backs, which are ages 1 to 7 at cycle 8
  always_comb begin
    early_hit   = 1'b0;
    early_value = read_data_r[DATA_DELAY-1];
    for (int age = FORWARD_DEPTH - 3; age >= 0; age--) begin
      if (window_valid_r[age] && window_addr_r[age] == addr_r[ADDR_DELAY-2]) begin
        early_hit   = 1'b1;
        early_value = window_value_r[age];
      end
    end
    if (write_valid_r && write_addr_r == addr_r[ADDR_DELAY-2]) begin
      early_hit   = 1'b1;
      early_value = write_value_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_hit_r <= 1'b0;
    end else begin
      early_hit_r <= early_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    early_value_r <= early_value;
  end

  // Cycle 8: the write-back in progress is younger still
  assign late_hit    = write_valid_r && write_addr_r == addr;
  assign forward_hit = early_hit_r || late_hit;
  assign old_value   = late_hit ? write_value_r : early_value_r;

  assign sum = {1'b0, old_value} + {1'b0, i_operand};

  always_comb begin
    write = i_use && i_commit;
    unique case (i_op)
      STATEFUL_ADD:        new_value = sum[VALUE_W-1:0];
      STATEFUL_SAT_ADD:    new_value = sum[VALUE_W] ? '1 : sum[VALUE_W-1:0];
      STATEFUL_MIN:        new_value = i_operand < old_value ? i_operand : old_value;
      STATEFUL_MAX:        new_value = i_operand > old_value ? i_operand : old_value;
      STATEFUL_COND_WRITE: new_value = i_predicate ? i_operand : old_value;
      default: begin
        new_value = old_value;
        write     = 1'b0;
      end
    endcase
  end

  // Errors count only for a word taken from the RAM
  assign o_old    = old_value;
  assign o_new    = new_value;
  assign o_single = !forward_hit && read_single_r[READ_DELAY-1];
  assign o_double = !forward_hit && read_double_r[READ_DELAY-1];
  assign o_addr   = addr;

  // Cycle 9: write back and age the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r  <= 1'b0;
      window_valid_r <= '0;
    end else begin
      write_valid_r  <= write || i_maint_write || (i_scrub && o_single);
      window_valid_r <= {window_valid_r[FORWARD_DEPTH-3:0], write_valid_r};
    end
  end

  // A scrub writes back the corrected word as read. The instruction register
  // still holds the last packet's operation, because no VLIW row is read for a slot.
  always_ff @(posedge i_clk) begin
    write_addr_r          <= addr;
    write_value_r         <= i_maint_write ? i_maint_data : i_scrub ? old_value : new_value;
    write_inject_single_r <= i_maint_write && i_maint_inject_single;
    write_inject_double_r <= i_maint_write && i_maint_inject_double;
    window_addr_r[0]      <= write_addr_r;
    window_value_r[0]     <= write_value_r;
    for (int age = 1; age < FORWARD_DEPTH - 1; age++) begin
      window_addr_r[age]  <= window_addr_r[age-1];
      window_value_r[age] <= window_value_r[age-1];
    end
  end

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_use, i_scrub, i_maint_write}
  ));
  a_no_write_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_init_done |-> !write_valid_r);
`endif

endmodule
