// Reset checker on every time synchronization core
bind omp_tsync omp_ts_reset_check u_reset_check (
    .clk_i      (clk),
    .rst_core_ni(rst_core_n),
    .rst_time_ni(rst_time_n),
    .apb_req_i  (apb_req_i),
    .sync_result_valid_i(sync_result.valid),
    .inc_load_i (inc_load),
    .rate_load_i(rate_load),
    .step_i     (clock_step),
    .info_i     (clock_info),
    .ptp_time_i (ptp_time_o)
);
