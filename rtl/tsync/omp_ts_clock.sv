module omp_ts_clock
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  omp_ts_inc_load_t   inc_load_i,
    input  omp_ts_rate_load_t  rate_load_i,
    input  omp_ts_step_t       step_i,
    output omp_ts_now_t        now_o,
    output omp_time_t          ptp_time_o,
    output omp_ts_clock_info_t info_o
);
  // STUB: body to come
  assign now_o = '0;
  assign ptp_time_o = '0;
  assign info_o = '0;
endmodule
