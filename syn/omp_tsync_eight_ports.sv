// Time synchronization core at eight ports, for synthesis only
module omp_tsync_eight_ports
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = '{
        num_ports: 8,
        window_depth: OmpTsDefaultCfg.window_depth,
        tick_cycles: OmpTsDefaultCfg.tick_cycles,
        clock_period_ps: OmpTsDefaultCfg.clock_period_ps
    }
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  time_rst_n,
    input  omp_apb_req_t                          apb_req_i,
    output omp_apb_rsp_t                          apb_rsp_o,
    output omp_time_t                             ptp_time_o,
    output omp_fab_tx_req_t [CFG.num_ports-1:0]   msg_req_o,
    input  omp_fab_tx_rsp_t [CFG.num_ports-1:0]   msg_rsp_i,
    input  omp_xgmii_t      [CFG.num_ports-1:0]   xgmii_tx_i,
    input  logic            [CFG.num_ports-1:0]   tx_ce_i,
    input  omp_ts_phase_t   [CFG.num_ports-1:0]   tx_phase_i,
    input  omp_xgmii_t      [CFG.num_ports-1:0]   xgmii_rx_i,
    input  logic            [CFG.num_ports-1:0]   rx_ce_i,
    input  omp_ts_phase_t   [CFG.num_ports-1:0]   rx_phase_i,
    output logic                                  irq_o
);

  omp_tsync #(
      .CFG(CFG)
  ) u_tsync (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_rst_n(time_rst_n),
      .apb_req_i (apb_req_i),
      .apb_rsp_o (apb_rsp_o),
      .ptp_time_o(ptp_time_o),
      .msg_req_o (msg_req_o),
      .msg_rsp_i (msg_rsp_i),
      .xgmii_tx_i(xgmii_tx_i),
      .tx_ce_i   (tx_ce_i),
      .tx_phase_i(tx_phase_i),
      .xgmii_rx_i(xgmii_rx_i),
      .rx_ce_i   (rx_ce_i),
      .rx_phase_i(rx_phase_i),
      .irq_o     (irq_o)
  );

endmodule
