// Exact match, two hash ways of bucketized slots

module mns_stage_exact
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter  int DEPTH      = BUCKETS,
    parameter  int ROW_ADDR_W = ACTION_ADDR_W,
    localparam int INDEX_W    = $clog2(DEPTH)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_live,
    input  lookup_key_t                    i_key,
    input  logic        [     INDEX_W-1:0] i_base,
    input  logic        [       INDEX_W:0] i_count,
    input  logic        [  EXACT_WAYS-1:0] i_wr_en,
    input  logic        [     INDEX_W-1:0] i_wr_row,
    input  logic        [BUCKET_ROW_W-1:0] i_wr_data,
    input  logic                           i_wr_inject_single,
    input  logic                           i_wr_inject_double,
    input  logic        [  EXACT_WAYS-1:0] i_scrub_en,
    input  logic        [     INDEX_W-1:0] i_scrub_row,
    output logic                           o_scrub_valid,
    output logic                           o_scrub_single,
    output logic                           o_scrub_double,
    output logic                           o_violation,
    output logic                           o_hit,
    output logic        [  ROW_ADDR_W-1:0] o_action_row,
    output stage_ecc_t                     o_ecc,
    output logic                           o_init_done
);

  localparam logic [2:0] WAY_RAM[EXACT_WAYS] = '{RAM_BUCKET_0, RAM_BUCKET_1};

  logic        [     INDEX_W:0]                   bucket_mask;
  logic        [EXACT_WAYS-1:0]                   bucket_over;
  logic        [EXACT_WAYS-1:0][       INDEX_W:0] bucket;
  logic        [EXACT_WAYS-1:0][     INDEX_W-1:0] bucket_r;
  logic        [EXACT_WAYS-1:0][     INDEX_W-1:0] bucket_read_r;
  logic                                           read_r;
  logic                                           read_data_r;
  logic                                           violation_r;
  lookup_key_t                                    key_r;
  lookup_key_t                                    key_read_r;
  logic                                           read;
  logic        [EXACT_WAYS-1:0][BUCKET_ROW_W-1:0] row;
  logic        [EXACT_WAYS-1:0][BUCKET_ROW_W-1:0] row_r;
  logic        [EXACT_WAYS-1:0]                   single_bit;
  logic        [EXACT_WAYS-1:0]                   double_bit;
  logic        [EXACT_WAYS-1:0]                   single_bit_r;
  logic        [EXACT_WAYS-1:0]                   double_bit_r;
  logic        [EXACT_WAYS-1:0][       SLOTS-1:0] slot_hit;
  stage_ecc_t                                     ecc;
  logic        [EXACT_WAYS-1:0]                   scrub_valid;
  logic        [EXACT_WAYS-1:0]                   scrub_single;
  logic        [EXACT_WAYS-1:0]                   scrub_double;
  // Bucket rows are corrected in place, their data is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [EXACT_WAYS-1:0][BUCKET_ROW_W-1:0] scrub_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [EXACT_WAYS-1:0]                   init_done;

  // Hash to buckets inside the module's partition, one bit wider than a bucket number
  assign bucket_mask = i_count - (INDEX_W + 1)'(1);

  for (genvar way = 0; way < EXACT_WAYS; way++) begin : g_hash
    logic [INDEX_W-1:0] hash;

    mns_stage_hash #(
        .WAY  (way),
        .WIDTH(INDEX_W)
    ) u_hash (
        .i_key (i_key),
        .o_hash(hash)
    );

    assign bucket[way] = (INDEX_W + 1)'(i_base) + ((INDEX_W + 1)'(hash) & bucket_mask);

    // Flag a bucket past the table
    assign bucket_over[way] = bucket[way][INDEX_W];
  end

  assign read = i_live && i_count != '0 && bucket_over == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r       <= 1'b0;
      read_data_r  <= 1'b0;
      violation_r  <= 1'b0;
      single_bit_r <= '0;
      double_bit_r <= '0;
    end else begin
      read_r       <= read;
      read_data_r  <= read_r;
      violation_r  <= i_live && i_count != '0 && bucket_over != '0;
      single_bit_r <= single_bit;
      double_bit_r <= double_bit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int way = 0; way < EXACT_WAYS; way++) begin
      bucket_r[way] <= bucket[way][INDEX_W-1:0];
    end
    key_r <= i_key;
  end

  // Read both bucket rows straight from the hash, correct them in cycle 2
  for (genvar way = 0; way < EXACT_WAYS; way++) begin : g_way
    mns_ecc_ram #(
        .DEPTH (DEPTH),
        .DATA_W(BUCKET_ROW_W)
    ) u_bucket (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_wr_en           (i_wr_en[way]),
        .i_wr_addr         (i_wr_row),
        .i_wr_data         (i_wr_data),
        .i_wr_inject_single(i_wr_inject_single),
        .i_wr_inject_double(i_wr_inject_double),
        .i_rd_en           (read),
        .i_rd_addr         (bucket[way][INDEX_W-1:0]),
        .o_rd_data         (row[way]),
        .o_rd_single       (single_bit[way]),
        .o_rd_double       (double_bit[way]),
        .i_scrub_en        (i_scrub_en[way]),
        .i_scrub_addr      (i_scrub_row),
        .o_scrub_valid     (scrub_valid[way]),
        .o_scrub_single    (scrub_single[way]),
        .o_scrub_double    (scrub_double[way]),
        .o_scrub_data      (scrub_data[way]),
        .o_init_done       (init_done[way])
    );

    // Compare the four slots
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      slot_t entry;
      assign entry = row_r[way][slot*SLOT_W+:SLOT_W];
      assign slot_hit[way][slot] = entry.valid && entry.key == key_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r         <= row;
    bucket_read_r <= bucket_r;
    key_read_r    <= key_r;
  end

  // One way answers a scrub request
  assign o_scrub_valid  = scrub_valid != '0;
  assign o_scrub_single = scrub_single != '0;
  assign o_scrub_double = scrub_double != '0;

  // Way 0 before way 1, lower slot first
  always_comb begin
    o_hit        = 1'b0;
    o_action_row = '0;
    for (int way = EXACT_WAYS - 1; way >= 0; way--) begin
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (slot_hit[way][slot]) begin
          o_hit        = 1'b1;
          o_action_row = ROW_ADDR_W'({way[0], bucket_read_r[way], slot[SLOT_SEL_W-1:0]});
        end
      end
    end
    o_hit = o_hit && read_data_r && double_bit_r == '0;
  end

  always_comb begin
    ecc = '0;
    for (int way = 0; way < EXACT_WAYS; way++) begin
      ecc = ecc_merge(ecc, single_bit_r[way], double_bit_r[way], WAY_RAM[way],
                      CFG_INDEX_W'(bucket_read_r[way]));
    end
  end

  assign o_violation = violation_r;
  assign o_ecc       = ecc;
  assign o_init_done = init_done == '1;

`ifndef SYNTHESIS
  a_flags_need_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (single_bit_r != '0 || double_bit_r != '0) |-> read_data_r);
  a_read_or_violation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_r && violation_r));
`endif

endmodule
