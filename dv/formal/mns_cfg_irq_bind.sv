// Interrupt block reset binding

bind mns_cfg_irq mns_reset_start u_reset_start (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
);
