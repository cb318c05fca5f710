// Deparser overlay bank checker binding

// The program row is read one cycle after the module arrives, and the
// header leaves DEPARSER_LATENCY cycles after the vector came in
bind mns_deparser mns_bank_check #(
    .N_READS        (1),
    .AHEAD_IN       (mns_pkg::T_AHEAD_STAGE),
    .READ_CYCLE     (8'(1)),
    .EGRESS         (EGRESS),
    .AHEAD_OUT      (1'b0),
    .AHEAD_OUT_CYCLE(0),
    .SIDE_OUT_CYCLE (mns_pkg::DEPARSER_LATENCY + mns_pkg::T_AHEAD_STAGE)
) u_bank_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ahead      (i_ahead),
    .i_side       (i_side),
    .i_read_en    (u_program.read_en),
    .i_read_module(mns_pkg::module_id_t'(u_program.read_row[mns_deparser_pkg::PROGRAM_ADDR_W-1:1])),
    .i_read_bank  (u_program.read_row[0]),
    .i_out_ahead  ('0),
    .i_out_valid  (o_header_valid),
    .i_out_side   (o_header_side)
);
