// Prefix sums of window words

module mns_deparser_prefix
  import mns_deparser_pkg::*;
#(
    parameter int IN_W = 17
) (
    input  logic                                  i_clk,
    // Cycle N
    input  logic [WINDOW_WORDS-1:0][    IN_W-1:0] i_word,
    // Cycle N + 2, element p is the sum of words 0 to p - 1
    output logic [  WINDOW_WORDS:0][PREFIX_W-1:0] o_prefix
);

  localparam int BLOCK_WORDS = 8;
  localparam int BLOCK_LEVELS = $clog2(BLOCK_WORDS);
  localparam int N_BLOCKS = WINDOW_WORDS / BLOCK_WORDS;
  localparam int TOP_LEVELS = $clog2(N_BLOCKS);
  localparam int LOCAL_W = IN_W + BLOCK_LEVELS;

  typedef logic [BLOCK_WORDS-1:0][LOCAL_W-1:0] block_scan_t;
  typedef logic [N_BLOCKS-1:0][PREFIX_W-1:0] top_scan_t;

  block_scan_t [  N_BLOCKS-1:0]               local_sum;
  block_scan_t [  N_BLOCKS-1:0]               local_sum_r;
  top_scan_t                                  block_sum;
  logic        [WINDOW_WORDS:0][PREFIX_W-1:0] prefix;
  logic        [WINDOW_WORDS:0][PREFIX_W-1:0] prefix_r;

  if (WINDOW_WORDS % BLOCK_WORDS != 0) begin : g_bad_blocks
    $error("mns_deparser_prefix needs whole blocks");
  end

  // Scan inside each block, Kogge-Stone
  always_comb begin
    block_scan_t level;
    block_scan_t next;
    for (int block = 0; block < N_BLOCKS; block++) begin
      for (int index = 0; index < BLOCK_WORDS; index++) begin
        level[index] = LOCAL_W'(i_word[block*BLOCK_WORDS+index]);
      end
      for (int step = 0; step < BLOCK_LEVELS; step++) begin
        next = level;
        for (int index = 1 << step; index < BLOCK_WORDS; index++) begin
          next[index] = level[index] + level[index-(1<<step)];
        end
        level = next;
      end
      local_sum[block] = level;
    end
  end

  always_ff @(posedge i_clk) begin
    local_sum_r <= local_sum;
  end

  // Scan the block totals and add each block's base
  always_comb begin
    top_scan_t level;
    top_scan_t next;
    for (int block = 0; block < N_BLOCKS; block++) begin
      level[block] = PREFIX_W'(local_sum_r[block][BLOCK_WORDS-1]);
    end
    for (int step = 0; step < TOP_LEVELS; step++) begin
      next = level;
      for (int block = 1 << step; block < N_BLOCKS; block++) begin
        next[block] = level[block] + level[block-(1<<step)];
      end
      level = next;
    end
    block_sum = level;
  end

  always_comb begin
    logic [PREFIX_W-1:0] base;
    for (int block = 0; block < N_BLOCKS; block++) begin
      base = block == 0 ? '0 : block_sum[block-1];
      prefix[block*BLOCK_WORDS] = base;
      for (int index = 1; index < BLOCK_WORDS; index++) begin
        prefix[block*BLOCK_WORDS+index] = base + PREFIX_W'(local_sum_r[block][index-1]);
      end
    end
    prefix[WINDOW_WORDS] = block_sum[N_BLOCKS-1];
  end

  always_ff @(posedge i_clk) begin
    prefix_r <= prefix;
  end

  assign o_prefix = prefix_r;

endmodule
