// Service checker on every arithmetic unit
bind omp_ts_arith omp_ts_service_check #(
    .NumReq(NumReq)
) u_service_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req_i),
    .rsp_i  (rsp_o),
    .load_i (load),
    .grant_i(grant)
);
