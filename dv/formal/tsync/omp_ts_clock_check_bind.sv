// Clock checker on every clock unit
bind omp_ts_clock omp_ts_clock_check #(
    .CFG(CFG)
) u_clock_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .inc_load_i  (inc_load_i),
    .rate_load_i (rate_load_i),
    .step_i      (step_i),
    .local_time_i(local_time),
    .sync_time_i (sync_time),
    .steps_i     (steps_q),
    .ptp_time_i  (ptp_time_o)
);
