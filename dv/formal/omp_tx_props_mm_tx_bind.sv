// Transmit properties bound into the MAC merge unit testbench
//
// The testbench plays selection and closes a gate under a frame on purpose to
// check the overrun event, so only the express wait is checked here.
bind tb_mm_tx omp_tx_props #(
    .CFG      (Cfg),
    .CheckGate(1'b0)
) u_tx_props (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .cmd_i               (cmd),
    .preempt_active_i    (stat.preempt_active),
    .add_frag_size_i     (ctrl.add_frag_size),
    .express_chan_valid_i(chan[omp_pkg::MacExpress].valid),
    .tx_ce_i             (tx_ce),
    .xgmii_i             (xgmii),
    .wire_gates_i        (gates),
    .ptp_time_i          ('0)
);
