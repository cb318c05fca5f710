// Stage scrub requests and answers

module mns_stage_scrub
  import mns_pkg::*;
  import mns_stage_pkg::*;
#(
    parameter int STAGE_ID       = 0,
    parameter bit EGRESS         = 1'b0,
    parameter int BUCKET_INDEX_W = BUCKET_W,
    parameter int ROW_ADDR_W     = ACTION_ADDR_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  scrub_req_t                    i_scrub,
    output logic       [             2:0] o_overlay_en,
    output logic                          o_vliw_en,
    output logic       [  EXACT_WAYS-1:0] o_bucket_en,
    output logic                          o_action_en,
    output logic       [  ROW_ADDR_W-1:0] o_row,
    input  logic                          i_answer_valid,
    input  logic                          i_answer_single,
    input  logic                          i_answer_double,
    input  logic       [SCRUB_DATA_W-1:0] i_answer_data,
    output scrub_rsp_t                    o_scrub
);

  // Rows of stage tables fit the action row address
  /* verilator lint_off UNUSEDSIGNAL */
  scrub_req_t request_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       here;
  scrub_rsp_t answer_r;

  // Register the bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= '0;
    end else begin
      request_r <= i_scrub;
    end
  end

  // Route the request to the RAM of its class
  assign here = request_r.valid && request_r.egress == EGRESS &&
      request_r.stage == STAGE_W'(STAGE_ID);

  always_comb begin
    o_overlay_en = '0;
    o_vliw_en    = 1'b0;
    o_bucket_en  = '0;
    o_action_en  = 1'b0;
    if (here) begin
      unique case (request_r.ram_class)
        SCRUB_KEY_EXTRACT: o_overlay_en[0] = 1'b1;
        SCRUB_KEY_MASK:    o_overlay_en[1] = 1'b1;
        SCRUB_SEGMENT:     o_overlay_en[2] = 1'b1;
        SCRUB_VLIW:        o_vliw_en = 1'b1;
        SCRUB_BUCKET:      o_bucket_en[request_r.row[BUCKET_INDEX_W]] = 1'b1;
        SCRUB_ACTION:      o_action_en = 1'b1;
        default:           o_overlay_en = '0;
      endcase
    end
  end

  assign o_row = request_r.row[ROW_ADDR_W-1:0];

  // Answer one cycle after the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_r <= '0;
    end else begin
      answer_r.valid      <= i_answer_valid;
      answer_r.single_bit <= i_answer_single;
      answer_r.double_bit <= i_answer_double;
      answer_r.data       <= i_answer_valid ? i_answer_data : '0;
    end
  end

  assign o_scrub = answer_r;

`ifndef SYNTHESIS
  a_answer_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_answer_single || i_answer_double) |-> i_answer_valid);
`endif

endmodule
