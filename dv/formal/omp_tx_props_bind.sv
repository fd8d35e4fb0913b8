// Transmit properties bound into the top for simulation
bind omp_tsn_port omp_tx_props #(
    .CheckSteps(1'b1)
) u_tx_props (
    .clk_i               (clk),
    .rst_ni              (rst_core_n),
    .cmd_i               (sel_cmd),
    .preempt_active_i    (mm_stat.preempt_active),
    .add_frag_size_i     (mm_ctrl.add_frag_size),
    .express_chan_valid_i(chans[omp_pkg::MacExpress].valid),
    .tx_ce_i             (tx_ce_i),
    .xgmii_i             (xgmii_tx_o),
    .wire_gates_i        (wire_gates),
    .ptp_time_i          (ptp_time_i)
);
