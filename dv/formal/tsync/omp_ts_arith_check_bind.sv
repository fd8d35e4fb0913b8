// Queue checker on every arithmetic unit
bind omp_ts_arith_queue omp_ts_arith_check #(
    .NumReq(NumReq)
) u_arith_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (valid_i),
    .urgent_i     (urgent_i),
    .answer_i     (answer_i),
    .enable_i     (enable_i),
    .grant_valid_i(grant_valid_o),
    .grant_i      (grant_o),
    .held_i       (held_o),
    .waiting_i    (waiting_o)
);
