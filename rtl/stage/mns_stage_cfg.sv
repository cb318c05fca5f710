// Stage configuration writes and init flag

module mns_stage_cfg
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int STAGE_ID        = 0,
    parameter bit EGRESS          = 1'b0,
    parameter int EXACT_BUCKETS   = BUCKETS,
    parameter int STASH_ENTRIES   = STASH_DEPTH,
    parameter int TERNARY_ENTRIES = TERNARY_DEPTH,
    parameter int ACTION_DEPTH    = ACTION_ROWS,
    parameter int ROW_ADDR_W      = ACTION_ADDR_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_wr_t                  i_cfg,
    input  logic                     i_tables_init_done,
    output logic    [  N_TABLES-1:0] o_wr_en,
    output logic    [ROW_ADDR_W-1:0] o_wr_row,
    output logic    [ ROW_MAX_W-1:0] o_wr_data,
    output logic                     o_wr_inject_single,
    output logic                     o_wr_inject_double,
    output logic                     o_init_done
);

  typedef struct packed {
    cfg_res_t               res;
    module_id_t             module_id;
    logic                   bank;
    logic [CFG_INDEX_W-1:0] index;
    logic                   inject_single;
    logic                   inject_double;
    logic [ROW_MAX_W-1:0]   data;
  } cfg_row_t;

  localparam int BUCKET_INDEX_W = $clog2(EXACT_BUCKETS);

  cfg_row_t                      cfg_r;
  logic                          cfg_valid_r;
  logic                          init_busy_r;
  logic     [      N_TABLES-1:0] cfg_table;
  logic     [    ROW_ADDR_W-1:0] cfg_row;
  logic                          module_ok;
  logic     [OVERLAY_ADDR_W-1:0] overlay_row;

  // Register the bus, keeping only this stage's writes of its own pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_valid_r <= 1'b0;
    end else begin
      cfg_valid_r <= i_cfg.valid && i_cfg.egress == EGRESS && i_cfg.stage == STAGE_W'(STAGE_ID);
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_r.res           <= i_cfg.res;
    cfg_r.module_id     <= i_cfg.module_id;
    cfg_r.bank          <= i_cfg.bank;
    cfg_r.index         <= i_cfg.index;
    cfg_r.inject_single <= i_cfg.inject_single;
    cfg_r.inject_double <= i_cfg.inject_double;
    cfg_r.data          <= i_cfg.data[ROW_MAX_W-1:0];
  end

  // Register the init flags of the table RAMs, which sweep their own rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
    end else if (i_tables_init_done) begin
      init_busy_r <= 1'b0;
    end
  end

  // Decode the resource
  assign module_ok   = 32'(cfg_r.module_id) < N_MODULES;
  assign overlay_row = {module_index_t'(cfg_r.module_id), cfg_r.bank};

  always_comb begin
    cfg_table = '0;
    cfg_row   = '0;
    unique case (cfg_r.res)
      RES_KEY_EXTRACT: begin
        cfg_table[TABLE_KEY_EXTRACT] = module_ok;
        cfg_row = ROW_ADDR_W'(overlay_row);
      end
      RES_KEY_MASK: begin
        cfg_table[TABLE_KEY_MASK] = module_ok;
        cfg_row = ROW_ADDR_W'(overlay_row);
      end
      RES_SEGMENT: begin
        cfg_table[TABLE_SEGMENT] = module_ok;
        cfg_row = ROW_ADDR_W'(overlay_row);
      end
      RES_VLIW: begin
        cfg_table[TABLE_VLIW] = module_ok && 32'(cfg_r.index) < N_ACTIONS;
        cfg_row = ROW_ADDR_W'({overlay_row, cfg_r.index[ACTION_INDEX_W-1:0]});
      end
      RES_EXACT_BUCKET: begin
        cfg_table[TABLE_BUCKET_0] = 32'(cfg_r.index) < EXACT_BUCKETS;
        cfg_table[TABLE_BUCKET_1] = 32'(cfg_r.index) >= EXACT_BUCKETS &&
            32'(cfg_r.index) < 2 * EXACT_BUCKETS;
        cfg_row = ROW_ADDR_W'(cfg_r.index[BUCKET_INDEX_W-1:0]);
      end
      RES_STASH: begin
        cfg_table[TABLE_STASH] = 32'(cfg_r.index) < STASH_ENTRIES;
        cfg_row = cfg_r.index[ROW_ADDR_W-1:0];
      end
      RES_TERNARY: begin
        cfg_table[TABLE_TERNARY] = 32'(cfg_r.index) < TERNARY_ENTRIES;
        cfg_row = cfg_r.index[ROW_ADDR_W-1:0];
      end
      RES_ACTION: begin
        cfg_table[TABLE_ACTION] = 32'(cfg_r.index) < ACTION_DEPTH;
        cfg_row = cfg_r.index[ROW_ADDR_W-1:0];
      end
      default: begin
        cfg_table = '0;
      end
    endcase
  end

  // Drive one row write per cycle
  assign o_wr_en            = cfg_valid_r ? cfg_table : '0;
  assign o_wr_row           = cfg_row;
  assign o_wr_data          = cfg_r.data;
  assign o_wr_inject_single = cfg_valid_r && cfg_r.inject_single;
  assign o_wr_inject_double = cfg_valid_r && cfg_r.inject_double;
  assign o_init_done        = !init_busy_r;

`ifndef SYNTHESIS
  a_no_write_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_busy_r |-> !cfg_valid_r);
  a_one_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_en));
`endif

endmodule
