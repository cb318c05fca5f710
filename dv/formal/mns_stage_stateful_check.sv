// Stateful forwarding checker

module mns_stage_stateful_check
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int ADDR_W = STATEFUL_ADDR_W,
    parameter int WORDS  = STATEFUL_WORDS
) (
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
    input logic                       i_single,
    input logic                       i_double,
    input logic [ADDR_W-1:0] i_addr,
    input logic                       i_init_done
`ifdef FORMAL
    ,
    // Array and write-back state, read by the proof only
    input logic                       i_write_valid,
    input logic [ADDR_W-1:0] i_write_addr,
    input logic [               31:0] i_write_value,
    input logic                       i_write_inject_single,
    input logic                       i_write_inject_double,
    input logic [               38:0] i_ram          [WORDS],
    input logic                       i_init_busy,
    input logic [ADDR_W-1:0] i_sweep_row,
    input logic                       i_scrub_pending,
    input logic                       i_scrub_read,
    input logic                       i_writeback_pending,
    input logic                       i_read_valid,
    input logic [               38:0] i_read_code,
    input logic [ADDR_W-1:0] i_addr_pipe    [7],
    input logic [               31:0] i_read_data    [5],
    input logic [                5:0] i_read_single,
    input logic [                5:0] i_read_double,
    input logic                       i_early_hit,
    input logic [               31:0] i_early_value,
    input logic [  FORWARD_DEPTH-2:0] i_window_valid,
    input logic [ADDR_W-1:0] i_window_addr  [FORWARD_DEPTH-1],
    input logic [               31:0] i_window_value [FORWARD_DEPTH-1]
`endif
);

  localparam int VALUE_W = 32;
  localparam int READ_AGE = 7;

  // Error a word holds in the RAM, as the injection path writes it
  typedef enum logic [1:0] {
    WORD_CLEAN  = 2'd0,
    WORD_SINGLE = 2'd1,
    WORD_DOUBLE = 2'd2
  } word_error_t;

  logic [       READ_AGE-1:0] read_live_r;
  logic [        VALUE_W-1:0] word_r        [WORDS];
  word_error_t                error_r       [WORDS];
  logic [  FORWARD_DEPTH-1:0] recent_valid_r;
  logic [ADDR_W-1:0] recent_addr_r [FORWARD_DEPTH];
  logic                       read_live;
  logic                       recent_hit;
  logic                       from_ram;
  logic [        VALUE_W-1:0] expected_old;
  logic [        VALUE_W-1:0] expected_new;
  logic                       expected_write;
  logic                       expected_scrub;
  word_error_t                maint_error;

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
  assign maint_error = i_maint_inject_double ? WORD_DOUBLE :
      i_maint_inject_single ? WORD_SINGLE : WORD_CLEAN;

  // A read takes the word from the RAM unless one of the last FORWARD_DEPTH
  // writes was to the same word, because those had not reached the RAM when
  // it was read.
  always_comb begin
    recent_hit = 1'b0;
    for (int age = 0; age < FORWARD_DEPTH; age++) begin
      if (recent_valid_r[age] && recent_addr_r[age] == i_addr) begin
        recent_hit = 1'b1;
      end
    end
  end

  assign from_ram = read_live && !recent_hit;
  assign expected_scrub = i_scrub && from_ram && error_r[i_addr] == WORD_SINGLE;

  // Apply every update in arrival order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < WORDS; word++) begin
        word_r[word]  <= '0;
        error_r[word] <= WORD_CLEAN;
      end
    end else if (i_maint_write) begin
      word_r[i_addr]  <= i_maint_data;
      error_r[i_addr] <= maint_error;
    end else if (expected_write) begin
      word_r[i_addr]  <= expected_new;
      error_r[i_addr] <= WORD_CLEAN;
    end else if (expected_scrub) begin
      error_r[i_addr] <= WORD_CLEAN;
    end
  end

  // Keep the words of the last writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= '0;
    end else begin
      recent_valid_r <= {recent_valid_r[FORWARD_DEPTH-2:0],
                         i_maint_write || expected_write || expected_scrub};
    end
  end

  always_ff @(posedge i_clk) begin
    recent_addr_r[0] <= i_addr;
    for (int age = 1; age < FORWARD_DEPTH; age++) begin
      recent_addr_r[age] <= recent_addr_r[age-1];
    end
  end

`ifdef FORMAL
  logic started_r = 1'b0;
  logic [38:0] word_code[WORDS];
  logic [38:0] zero_code;

  // A write to the word among the last writes, from age first + 1 up to age last
  function automatic logic written(logic [ADDR_W-1:0] addr, int first, int last);
    logic hit;
    hit = 1'b0;
    for (int age = 0; age < FORWARD_DEPTH; age++) begin
      if (age >= first && age < last && recent_valid_r[age] && recent_addr_r[age] == addr) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Code bits that the injection path flips
  function automatic logic [38:0] error_flip(word_error_t error);
    return 39'(error == WORD_DOUBLE ? 2'b11 : error == WORD_SINGLE ? 2'b01 : 2'b00);
  endfunction

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start from reset, then follow the rules of the stage
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (32'(i_use) + 32'(i_scrub) + 32'(i_maint_write) <= 1);
    if (i_use && i_double) begin
      assume (!i_commit);
    end
    if (!i_rst_n || !i_init_done) begin
      assume (!i_read_en && !i_use && !i_scrub && !i_maint_write);
    end
    if (i_use || i_scrub) begin
      assume (read_live);
    end
  end

  // Check bits of every word as the sequence leaves it
  for (genvar word = 0; word < WORDS; word++) begin : g_code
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
      if (read_live && !i_double) begin
        assert (i_old == expected_old);
      end
      if (read_live && !i_double && i_use) begin
        assert (i_new == expected_new);
      end

      // Errors are flagged for a word taken from the RAM only, as written
      assert (i_single == (from_ram && error_r[i_addr] == WORD_SINGLE));
      assert (i_double == (from_ram && error_r[i_addr] == WORD_DOUBLE));

`ifndef MNS_FORMAL_PROPERTIES_ONLY
      // Induction strengthening, left out when a broken copy is checked so that
      // the counterexample names a property
      assert (!i_scrub_pending && !i_scrub_read && !i_writeback_pending);
      if (i_init_busy) begin
        assert (read_live_r == '0 && recent_valid_r == '0);
      end

      // Write-back and window hold the last writes, the newest of each word
      // with its value
      assert (i_write_valid == recent_valid_r[0]);
      if (i_write_valid) begin
        assert (i_write_addr == recent_addr_r[0]);
      end
      for (int age = 1; age < FORWARD_DEPTH; age++) begin
        assert (i_window_valid[age-1] == recent_valid_r[age]);
        if (recent_valid_r[age]) begin
          assert (i_window_addr[age-1] == recent_addr_r[age]);
          if (!written(recent_addr_r[age], 0, age)) begin
            assert (i_window_value[age-1] == word_r[recent_addr_r[age]]);
          end
        end
      end

      // Reads in flight hold the word as the sequence leaves it, unless it
      // was written after the read
      assert (i_read_valid == read_live_r[0]);
      if (read_live_r[0] && !written(i_addr_pipe[0], 0, 2)) begin
        assert (i_read_code == (word_code[i_addr_pipe[0]] ^ error_flip(error_r[i_addr_pipe[0]])));
      end
      for (int stage = 0; stage < 6; stage++) begin
        if (!read_live_r[stage+1]) begin
          assert (!i_read_single[stage] && !i_read_double[stage]);
        end else if (!written(i_addr_pipe[stage+1], 0, stage + 3)) begin
          assert (i_read_single[stage] == (error_r[i_addr_pipe[stage+1]] == WORD_SINGLE));
          assert (i_read_double[stage] == (error_r[i_addr_pipe[stage+1]] == WORD_DOUBLE));
          if (stage < 5 && error_r[i_addr_pipe[stage+1]] != WORD_DOUBLE) begin
            assert (i_read_data[stage] == word_r[i_addr_pipe[stage+1]]);
          end
        end
      end
      assert (i_early_hit == written(i_addr, 1, FORWARD_DEPTH));
      if (i_early_hit && !written(i_addr, 0, 1)) begin
        assert (i_early_value == word_r[i_addr]);
      end
      if (!i_early_hit && read_live && !written(i_addr, 0, FORWARD_DEPTH) &&
          error_r[i_addr] != WORD_DOUBLE) begin
        assert (i_early_value == word_r[i_addr]);
      end
      for (int word = 0; word < WORDS; word++) begin
        assert (error_r[word] != word_error_t'(2'd3));
        if (i_init_busy) begin
          assert (word_r[word] == '0);
          assert (error_r[word] == WORD_CLEAN);
          assert (!i_write_valid);
          if (word < 32'(i_sweep_row)) begin
            assert (i_ram[word] == zero_code);
          end
        end else if (i_write_valid && i_write_addr == ADDR_W'(word)) begin
          assert (i_write_value == word_r[word]);
          assert (i_write_inject_double == (error_r[word] == WORD_DOUBLE));
          if (error_r[word] != WORD_DOUBLE) begin
            assert (i_write_inject_single == (error_r[word] == WORD_SINGLE));
          end
        end else begin
          assert (i_ram[word] == (word_code[word] ^ error_flip(error_r[word])));
        end
      end
`endif
    end
  end
`else
  a_read_before_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_use || i_scrub |-> read_live);
  a_no_commit_on_double :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_use && i_double |-> !i_commit);
  a_old_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_live && !i_double |-> i_old == expected_old);
  a_new_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_live && !i_double && i_use |-> i_new == expected_new);
  a_single_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_single == (from_ram && error_r[i_addr] == WORD_SINGLE));
  a_double_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_double == (from_ram && error_r[i_addr] == WORD_DOUBLE));
`endif

endmodule
