module omp_ts_pdelay
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter int unsigned PortIndex = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  omp_ts_ctrl_t        ctrl_i,
    input  omp_ts_port_ctrl_t   port_ctrl_i,
    input  logic                tick_i,
    input  omp_ts_rx_msg_t      msg_i,
    output omp_ts_slot_t        req_slot_o,
    input  omp_ts_egress_t      req_egress_i,
    output omp_ts_slot_t        resp_slot_o,
    input  omp_ts_egress_t      resp_egress_i,
    output omp_ts_msg_req_t     initiator_req_o,
    input  logic                initiator_ack_i,
    output omp_ts_msg_req_t     responder_req_o,
    input  logic                responder_ack_i,
    output omp_ts_job_req_t     job_o,
    input  omp_ts_job_rsp_t     job_i,
    output omp_ts_pdelay_info_t info_o,
    output omp_ts_pd_evt_t      evt_o
);
  // STUB: body to come
  assign req_slot_o = '0;
  assign resp_slot_o = '0;
  assign initiator_req_o = '0;
  assign responder_req_o = '0;
  assign job_o = '0;
  assign info_o = '0;
  assign evt_o = '0;
endmodule
