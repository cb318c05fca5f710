// Bank sampling checker binding

bind mns_ingress mns_ingress_bank_check u_bank_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_active_bank(i_active_bank),
    .i_ahead      (o_ahead),
    .i_side       (o_side)
);
