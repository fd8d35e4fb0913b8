module omp_ts_arith
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter int unsigned NumReq = num_requesters(CFG.num_ports)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  omp_ts_job_req_t [NumReq-1:0] req_i,
    output omp_ts_job_rsp_t [NumReq-1:0] rsp_o
);
  // STUB: body to come
  assign rsp_o = '0;
endmodule
