// Stateful forwarding checker

module mns_stage_stateful_check
  import mns_pkg::*;
  import mns_stage_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_read_en,
    input logic                       i_use,
    input logic                       i_scrub,
    input logic                       i_maint_write,
    input logic [                2:0] i_op,
    input logic [               31:0] i_operand,
    input logic                       i_predicate,
    input logic [               31:0] i_maint_data,
    input logic                       i_maint_inject_single,
    input logic                       i_maint_inject_double,
    input logic                       i_commit,
    input logic [               31:0] i_old,
    input logic [               31:0] i_new,
    input logic                       i_double,
    input logic [STATEFUL_ADDR_W-1:0] i_addr,
    input logic                       i_init_done
`ifdef FORMAL
    ,
    // Array and write-back state, read by the proof only
    input logic                       i_write_valid,
    input logic [STATEFUL_ADDR_W-1:0] i_write_addr,
    input logic [               31:0] i_write_value,
    input logic [               38:0] i_ram          [STATEFUL_WORDS],
    input logic                       i_init_busy,
    input logic [STATEFUL_ADDR_W-1:0] i_sweep_row,
    input logic                       i_scrub_pending,
    input logic                       i_scrub_read,
    input logic                       i_writeback_pending
`endif
);

  localparam int VALUE_W = 32;
  localparam int READ_AGE = 7;

  logic [       READ_AGE-1:0] read_live_r;
  logic [        VALUE_W-1:0] word_r      [STATEFUL_WORDS];
  logic                       read_live;
  logic [        VALUE_W-1:0] expected_old;
  logic [        VALUE_W-1:0] expected_new;
  logic                       expected_write;

  // Sequential execution of one operation
  function automatic logic [VALUE_W-1:0] execute(logic [2:0] op, logic [VALUE_W-1:0] old,
                                                  logic [VALUE_W-1:0] operand, logic predicate);
    logic [VALUE_W:0] wide;
    wide = (VALUE_W + 1)'(old) + (VALUE_W + 1)'(operand);
    case (op)
      STATEFUL_ADD: return old + operand;
      STATEFUL_SAT_ADD: return wide[VALUE_W] ? {VALUE_W{1'b1}} : wide[VALUE_W-1:0];
      STATEFUL_MIN: return operand < old ? operand : old;
      STATEFUL_MAX: return operand > old ? operand : old;
      STATEFUL_COND_WRITE: return predicate ? operand : old;
      default: return old;
    endcase
  endfunction

  // Follow the reads made after the init sweep to cycle 8
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_live_r <= '0;
    end else begin
      read_live_r <= {read_live_r[READ_AGE-2:0], i_read_en && i_init_done};
    end
  end

  assign read_live = read_live_r[READ_AGE-1];
  assign expected_old = word_r[i_addr];
  assign expected_new = execute(i_op, expected_old, i_operand, i_predicate);
  assign expected_write = i_use && i_commit && i_op != STATEFUL_NONE && i_op <= STATEFUL_COND_WRITE;

  // Apply every update in arrival order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < STATEFUL_WORDS; word++) begin
        word_r[word] <= '0;
      end
    end else if (i_maint_write) begin
      word_r[i_addr] <= i_maint_data;
    end else if (expected_write) begin
      word_r[i_addr] <= expected_new;
    end
  end

`ifdef FORMAL
  logic started_r = 1'b0;
  logic [38:0] word_code[STATEFUL_WORDS];
  logic [38:0] zero_code;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start from reset, then follow the rules of the stage
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_maint_inject_single && !i_maint_inject_double);
    assume (32'(i_use) + 32'(i_scrub) + 32'(i_maint_write) <= 1);
    if (!i_rst_n || !i_init_done) begin
      assume (!i_read_en && !i_use && !i_scrub && !i_maint_write);
    end
    if (i_use || i_scrub) begin
      assume (read_live);
    end
  end

  // Check bits of every word as the sequence leaves it
  for (genvar word = 0; word < STATEFUL_WORDS; word++) begin : g_code
    mns_secded_enc #(
        .DATA_W(VALUE_W)
    ) u_enc (
        .i_data(word_r[word]),
        .o_code(word_code[word])
    );
  end

  mns_secded_enc #(
      .DATA_W(VALUE_W)
  ) u_zero (
      .i_data('0),
      .o_code(zero_code)
  );

  always_comb begin
    if (started_r && i_rst_n) begin
      // Old and new values of sequential execution
      if (read_live) begin
        assert (i_old == expected_old);
      end
      if (read_live && i_use) begin
        assert (i_new == expected_new);
      end

`ifndef MNS_FORMAL_PROPERTIES_ONLY
      // Induction strengthening, left out when a broken copy is checked so that
      // the counterexample names a property
      assert (!i_scrub_pending && !i_scrub_read && !i_writeback_pending);
      for (int word = 0; word < STATEFUL_WORDS; word++) begin
        if (i_init_busy) begin
          assert (word_r[word] == '0);
          assert (!i_write_valid);
          if (word < 32'(i_sweep_row)) begin
            assert (i_ram[word] == zero_code);
          end
        end else if (i_write_valid && i_write_addr == STATEFUL_ADDR_W'(word)) begin
          assert (i_write_value == word_r[word]);
        end else begin
          assert (i_ram[word] == word_code[word]);
        end
      end
`endif
    end
  end
`else
  a_read_before_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_use || i_scrub |-> read_live);
  a_old_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_live && !i_double |-> i_old == expected_old);
  a_new_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_live && !i_double && i_use |-> i_new == expected_new);
`endif

endmodule
