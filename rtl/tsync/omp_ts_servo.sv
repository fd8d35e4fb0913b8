module omp_ts_servo
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  omp_ts_ctrl_t       ctrl_i,
    input  omp_ts_trim_t       trim_i,
    input  omp_ts_step_t       host_step_i,
    input  omp_ts_inc_load_t   inc_load_i,
    input  omp_ts_clock_info_t clock_info_i,
    output omp_ts_job_req_t    job_o,
    input  omp_ts_job_rsp_t    job_i,
    output omp_ts_rate_load_t  rate_o,
    output omp_ts_step_t       step_o
);
  // STUB: body to come
  assign job_o = '0;
  assign rate_o = '0;
  assign step_o = '0;
endmodule
