module omp_ts_msg_tx
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter int unsigned PortIndex = 0,
    parameter type msg_req_t = omp_fab_tx_req_t,
    parameter type msg_rsp_t = omp_fab_tx_rsp_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  omp_ts_ctrl_t                     ctrl_i,
    input  omp_ts_port_ctrl_t                port_ctrl_i,
    input  omp_ts_msg_req_t  [NumMsgSrc-1:0] req_i,
    output logic             [NumMsgSrc-1:0] ack_o,
    output msg_req_t                         msg_o,
    input  msg_rsp_t                         msg_i,
    output omp_ts_tx_msg_evt_t               evt_o
);
  // STUB: body to come
  assign ack_o = '0;
  assign msg_o = '0;
  assign evt_o = '0;
endmodule
