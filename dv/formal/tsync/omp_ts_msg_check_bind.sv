// Stream checker on every frame builder
bind omp_ts_msg_tx omp_ts_msg_check u_msg_check (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req_i (req_i),
    .ack_i (ack_o),
    .msg_i (msg_o),
    .rsp_i (msg_i)
);
