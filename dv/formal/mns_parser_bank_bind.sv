// Parser overlay bank checker binding

// The program row is read one cycle after the module arrives, the module
// goes on to stage 0 one cycle earlier than it came, and the vector leaves
// PARSER_LATENCY cycles after it came in
bind mns_parser mns_bank_check #(
    .N_READS        (1),
    .READ_CYCLE     (8'(1)),
    .EGRESS         (EGRESS),
    .AHEAD_OUT      (1'b1),
    .AHEAD_OUT_CYCLE(mns_pkg::PARSER_LATENCY + mns_pkg::T_AHEAD - mns_pkg::T_AHEAD_STAGE),
    .SIDE_OUT_CYCLE (mns_pkg::PARSER_LATENCY + mns_pkg::T_AHEAD)
) u_bank_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ahead      (i_ahead),
    .i_side       (i_side),
    .i_read_en    (u_program.read_en),
    .i_read_module(mns_pkg::module_id_t'(u_program.read_row[mns_parser_pkg::PROGRAM_ADDR_W-1:1])),
    .i_read_bank  (u_program.read_row[0]),
    .i_out_ahead  (o_ahead),
    .i_out_valid  (o_side.valid),
    .i_out_side   (o_side)
);
