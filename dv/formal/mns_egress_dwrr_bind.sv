// DWRR checker binding

`ifdef FORMAL
// Short packets and small quanta keep the proof's bound to 18 decision cycles
bind mns_egress_dwrr mns_egress_dwrr_check #(
    .LENGTH_MIN (1024),
    .LENGTH_MAX (2048),
    .QUANTUM_MIN(1024),
    .QUANTUM_MAX(2048)
) u_dwrr_check (
`else
bind mns_egress_dwrr mns_egress_dwrr_check u_dwrr_check (
`endif
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_quantum_wr   (i_quantum_wr),
    .i_quantum_queue(i_quantum_queue),
    .i_head_valid   (i_head_valid),
    .i_head_entry   (i_head_entry),
    .i_credit_ok    (i_credit_ok),
    .i_issue_ready  (i_issue_ready),
    .i_land_valid   (i_land_valid),
    .i_deq_valid    (o_deq_valid),
    .i_deq_queue    (o_deq_queue),
    .i_current      (current_r),
    .i_quanta       (quantum_r),
    .i_deficit      (deficit_r)
);
