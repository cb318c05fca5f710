// Editor push length checker binding

bind mns_deparser mns_deparser_push_check u_push_check (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (u_editor.i_push)
);
