module omp_ts_regs
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter type apb_req_t = omp_apb_req_t,
    parameter type apb_rsp_t = omp_apb_rsp_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     time_rst_ni,
    input  apb_req_t                                 apb_req_i,
    output apb_rsp_t                                 apb_rsp_o,
    output omp_ts_ctrl_t                             ctrl_o,
    output omp_ts_port_ctrl_t   [CFG.num_ports-1:0]  port_ctrl_o,
    output omp_ts_inc_load_t                         inc_load_o,
    output omp_ts_trim_t                             trim_o,
    output omp_ts_step_t                             host_step_o,
    input  omp_ts_now_t                              now_i,
    input  omp_ts_clock_info_t                       clock_info_i,
    input  omp_ts_pdelay_info_t [CFG.num_ports-1:0]  pdelay_info_i,
    input  omp_ts_pd_evt_t      [CFG.num_ports-1:0]  pd_evt_i,
    input  omp_ts_rx_evt_t      [CFG.num_ports-1:0]  rx_evt_i,
    input  omp_ts_tx_evt_t      [CFG.num_ports-1:0]  tx_evt_i,
    input  omp_ts_tx_msg_evt_t  [CFG.num_ports-1:0]  tx_msg_evt_i,
    output logic                                     irq_o
);
  // STUB: body to come
  assign apb_rsp_o = '0;
  assign ctrl_o = '0;
  assign port_ctrl_o = '0;
  assign inc_load_o = '0;
  assign trim_o = '0;
  assign host_step_o = '0;
  assign irq_o = 1'b0;
endmodule
