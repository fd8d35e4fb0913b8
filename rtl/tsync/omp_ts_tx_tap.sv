module omp_ts_tx_tap
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter type xgmii_t = omp_xgmii_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  omp_ts_ctrl_t                  ctrl_i,
    input  omp_ts_port_ctrl_t             port_ctrl_i,
    input  omp_ts_now_t                   now_i,
    input  xgmii_t                        xgmii_i,
    input  logic                          ce_i,
    input  omp_ts_phase_t                 phase_i,
    input  omp_ts_slot_t   [NumSlots-1:0] slot_i,
    output omp_ts_egress_t [NumSlots-1:0] egress_o,
    output omp_ts_tx_evt_t                evt_o
);
  // STUB: body to come
  assign egress_o = '0;
  assign evt_o = '0;
endmodule
