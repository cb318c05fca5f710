// Stage overlay bank checker binding

// Key extractor, key mask and segment rows are read one cycle after the
// module arrives, the instruction row when the vector is in cycle 6. The instruction read
// enable is left out because it follows the match result, which would pull
// the match tables into the proof, so its row is checked in every cycle that
// holds a packet.
bind mns_stage mns_bank_check #(
    .N_READS        (2),
    .AHEAD_IN       (mns_pkg::T_AHEAD_STAGE),
    .READ_CYCLE     ({8'(mns_pkg::T_AHEAD_STAGE + 6), 8'(1)}),
    .EGRESS         (EGRESS),
    .AHEAD_OUT      (1'b1),
    .AHEAD_OUT_CYCLE(mns_pkg::STAGE_LATENCY),
    .SIDE_OUT_CYCLE (mns_pkg::STAGE_LATENCY + mns_pkg::T_AHEAD_STAGE)
) u_bank_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ahead      (i_ahead),
    .i_side       (i_side),
    .i_read_en    ({1'b0, u_overlay.rd_en}),
    .i_read_module({
      mns_pkg::module_id_t'(u_vliw.i_rd_row[mns_stage_pkg::VLIW_ADDR_W-1:mns_stage_pkg::ACTION_INDEX_W+1]),
      mns_pkg::module_id_t'(u_overlay.rd_row[mns_stage_pkg::OVERLAY_ADDR_W-1:1])
    }),
    .i_read_bank  ({u_vliw.i_rd_row[mns_stage_pkg::ACTION_INDEX_W], u_overlay.rd_row[0]}),
    .i_out_ahead  (o_ahead),
    .i_out_valid  (o_side.valid),
    .i_out_side   (o_side)
);
