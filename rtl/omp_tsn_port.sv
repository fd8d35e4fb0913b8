// Omphacite-TSN bridge port
//
// Frames from the fabric get their R-tags, are queued per class, gated by the
// 802.1Qbv schedule of the gate list engine and sent through the 802.3br MAC
// merge sublayer to the XGMII transmit interface. Received mPackets are split
// into express frames and reassembled preemptable frames, identified as
// streams, passed through stream gates and FRER recovery, and buffered on
// their way to the fabric. Every register is reached through the APB slave.
module omp_tsn_port
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter type apb_req_t = omp_apb_req_t,
    parameter type apb_rsp_t = omp_apb_rsp_t,
    parameter type fab_tx_req_t = omp_fab_tx_req_t,
    parameter type fab_tx_rsp_t = omp_fab_tx_rsp_t,
    parameter type fab_rx_req_t = omp_fab_rx_req_t,
    parameter type fab_rx_rsp_t = omp_fab_rx_rsp_t,
    parameter type xgmii_t = omp_xgmii_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  apb_req_t                     apb_req_i,
    output apb_rsp_t                     apb_rsp_o,
    input  omp_time_t                    ptp_time_i,
    input  fab_tx_req_t                  fab_tx_req_i,
    output fab_tx_rsp_t                  fab_tx_rsp_o,
    output fab_rx_req_t                  fab_rx_req_o,
    input  fab_rx_rsp_t                  fab_rx_rsp_i,
    output xgmii_t                       xgmii_tx_o,
    input  logic                         tx_ce_i,
    output logic        [NumClasses-1:0] tx_gate_state_o,
    input  xgmii_t                       xgmii_rx_i,
    input  logic                         rx_ce_i,
    output logic                         irq_o
);

  logic rst_core_n;

  omp_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_core_n)
  );

  // Registers
  omp_eq_ctrl_t   eq_ctrl;
  omp_eq_evt_t    eq_evt;
  omp_sel_ctrl_t  sel_ctrl;
  omp_sel_evt_t   sel_evt;
  omp_mm_ctrl_t   mm_ctrl;
  omp_mm_info_t   mm_info;
  omp_mm_evt_t    mm_evt;
  omp_gcl_ctrl_t  gcl_ctrl;
  omp_gcl_info_t  gcl_info;
  omp_gcl_evt_t   gcl_evt;
  omp_cls_evt_t   cls_evt;
  omp_tbl_req_t   [NumWindows-1:0] tbl_req;
  omp_tbl_rsp_t   [NumWindows-1:0] tbl_rsp;
  omp_mmrx_evt_t  mmrx_evt;
  omp_ib_ctrl_t   ib_ctrl;
  omp_ib_evt_t    ib_evt;

  omp_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i     (clk),
      .rst_ni    (rst_core_n),
      .apb_req_i (apb_req_i),
      .apb_rsp_o (apb_rsp_o),
      .eq_ctrl_o (eq_ctrl),
      .eq_evt_i  (eq_evt),
      .sel_ctrl_o(sel_ctrl),
      .sel_evt_i (sel_evt),
      .mm_ctrl_o (mm_ctrl),
      .mm_info_i (mm_info),
      .mm_evt_i  (mm_evt),
      .gcl_ctrl_o(gcl_ctrl),
      .gcl_info_i(gcl_info),
      .gcl_evt_i (gcl_evt),
      .mmrx_evt_i(mmrx_evt),
      .ib_ctrl_o (ib_ctrl),
      .ib_evt_i  (ib_evt),
      .cls_evt_i (cls_evt),
      .tbl_o     (tbl_req),
      .tbl_i     (tbl_rsp),
      .irq_o     (irq_o)
  );

  // Gate list engine
  omp_gate_view_t                  gate_view;
  logic           [NumClasses-1:0] wire_gates;
  omp_cc_req_t    [NumCcPorts-1:0] cc_req;
  omp_cc_rsp_t    [NumCcPorts-1:0] cc_rsp;

  omp_gcl_engine #(
      .CFG(CFG)
  ) u_gcl_engine (
      .clk_i       (clk),
      .rst_ni      (rst_core_n),
      .ctrl_i      (gcl_ctrl),
      .speed_i     (sel_ctrl.speed),
      .ptp_time_i  (ptp_time_i),
      .tbl_req_i   (tbl_req[WinGcl]),
      .tbl_rsp_o   (tbl_rsp[WinGcl]),
      .cc_req_o    (cc_req[0]),
      .cc_rsp_i    (cc_rsp[0]),
      .gate_o      (gate_view),
      .wire_gates_o(wire_gates),
      .info_o      (gcl_info),
      .evt_o       (gcl_evt)
  );

  omp_cfg_change #(
      .CFG(CFG)
  ) u_cfg_change (
      .clk_i (clk),
      .rst_ni(rst_core_n),
      .req_i (cc_req),
      .rsp_o (cc_rsp)
  );

  assign tx_gate_state_o = wire_gates;

  logic        verify_req;
  logic        verify_rsp;

  // Sequence generation ahead of the queues
  fab_tx_req_t eq_fab_req;
  logic        eq_fab_len_carry;
  fab_tx_rsp_t eq_fab_rsp;

  omp_frer_gen #(
      .CFG      (CFG),
      .fab_req_t(fab_tx_req_t),
      .fab_rsp_t(fab_tx_rsp_t)
  ) u_frer_gen (
      .clk_i         (clk),
      .rst_ni        (rst_core_n),
      .fab_req_i     (fab_tx_req_i),
      .fab_rsp_o     (fab_tx_rsp_o),
      .eq_req_o      (eq_fab_req),
      .eq_len_carry_o(eq_fab_len_carry),
      .eq_rsp_i      (eq_fab_rsp),
      .tbl_req_i     (tbl_req[WinFrerGen]),
      .tbl_rsp_o     (tbl_rsp[WinFrerGen])
  );

  // Egress queues
  omp_head_t     [NumClasses-1:0] heads;
  omp_start_t    [   NumMacs-1:0] starts;
  omp_chan_t     [   NumMacs-1:0] chans;
  omp_chan_ctl_t [   NumMacs-1:0] chan_ctls;

  omp_eq_mgr #(
      .CFG      (CFG),
      .fab_req_t(fab_tx_req_t),
      .fab_rsp_t(fab_tx_rsp_t)
  ) u_eq_mgr (
      .clk_i          (clk),
      .rst_ni         (rst_core_n),
      .ctrl_i         (eq_ctrl),
      .fab_req_i      (eq_fab_req),
      .fab_len_carry_i(eq_fab_len_carry),
      .fab_rsp_o      (eq_fab_rsp),
      .head_o         (heads),
      .start_i        (starts),
      .chan_o         (chans),
      .chan_ctl_i     (chan_ctls),
      .evt_o          (eq_evt)
  );

  // Transmission selection
  omp_sel_cmd_t sel_cmd;
  omp_mm_stat_t mm_stat;

  omp_tx_sel #(
      .CFG(CFG)
  ) u_tx_sel (
      .clk_i     (clk),
      .rst_ni    (rst_core_n),
      .ctrl_i    (sel_ctrl),
      .ptp_time_i(ptp_time_i),
      .gate_i    (gate_view),
      .head_i    (heads),
      .mm_stat_i (mm_stat),
      .start_o   (starts),
      .cmd_o     (sel_cmd),
      .evt_o     (sel_evt)
  );

  // MAC merge transmit
  omp_mm_tx #(
      .CFG    (CFG),
      .xgmii_t(xgmii_t)
  ) u_mm_tx (
      .clk_i       (clk),
      .rst_ni      (rst_core_n),
      .ctrl_i      (mm_ctrl),
      .cmd_i       (sel_cmd),
      .stat_o      (mm_stat),
      .hold_i      (gate_view.hold),
      .wire_gates_i(wire_gates),
      .chan_i      (chans),
      .chan_ctl_o  (chan_ctls),
      .verify_req_i(verify_req),
      .verify_rsp_i(verify_rsp),
      .tx_ce_i     (tx_ce_i),
      .xgmii_tx_o  (xgmii_tx_o),
      .info_o      (mm_info),
      .evt_o       (mm_evt)
  );

  // MAC merge receive
  omp_rx_word_t [NumMacs-1:0] rx_words;
  omp_rx_tap_t  [NumMacs-1:0] rx_taps;
  omp_hdr_t     [NumMacs-1:0] rx_hdrs;

  omp_mm_rx #(
      .CFG    (CFG),
      .xgmii_t(xgmii_t)
  ) u_mm_rx (
      .clk_i       (clk),
      .rst_ni      (rst_core_n),
      .xgmii_rx_i  (xgmii_rx_i),
      .rx_ce_i     (rx_ce_i),
      .words_o     (rx_words),
      .taps_o      (rx_taps),
      .verify_req_o(verify_req),
      .verify_rsp_o(verify_rsp),
      .evt_o       (mmrx_evt)
  );

  // Header parsers, one per MAC
  for (genvar m = 0; m < NumMacs; m++) begin : g_parse
    omp_ing_parse u_ing_parse (
        .clk_i (clk),
        .rst_ni(rst_core_n),
        .tap_i (rx_taps[m]),
        .hdr_o (rx_hdrs[m])
    );
  end

  // Stream identification, stream gates and recovery
  omp_ing_dec_t     [NumMacs-1:0] rx_decs;
  omp_ing_end_t     [NumMacs-1:0] rx_ends;
  omp_ing_verdict_t               rx_verdict;

  omp_ing_cls #(
      .CFG(CFG)
  ) u_ing_cls (
      .clk_i           (clk),
      .rst_ni          (rst_core_n),
      .ptp_time_i      (ptp_time_i),
      .time_step_i     (gcl_evt.time_step),
      .tap_i           (rx_taps),
      .hdr_i           (rx_hdrs),
      .dec_o           (rx_decs),
      .end_i           (rx_ends),
      .verdict_o       (rx_verdict),
      .cc_req_o        (cc_req[1]),
      .cc_rsp_i        (cc_rsp[1]),
      .cam_tbl_req_i   (tbl_req[WinCam]),
      .cam_tbl_rsp_o   (tbl_rsp[WinCam]),
      .filter_tbl_req_i(tbl_req[WinFilter]),
      .filter_tbl_rsp_o(tbl_rsp[WinFilter]),
      .sg_tbl_req_i    (tbl_req[WinStreamGate]),
      .sg_tbl_rsp_o    (tbl_rsp[WinStreamGate]),
      .frer_tbl_req_i  (tbl_req[WinFrerRcv]),
      .frer_tbl_rsp_o  (tbl_rsp[WinFrerRcv]),
      .evt_o           (cls_evt)
  );

  // Ingress buffer
  omp_ing_buf #(
      .CFG      (CFG),
      .fab_req_t(fab_rx_req_t),
      .fab_rsp_t(fab_rx_rsp_t)
  ) u_ing_buf (
      .clk_i    (clk),
      .rst_ni   (rst_core_n),
      .ctrl_i   (ib_ctrl),
      .words_i  (rx_words),
      .dec_i    (rx_decs),
      .end_o    (rx_ends),
      .verdict_i(rx_verdict),
      .fab_req_o(fab_rx_req_o),
      .fab_rsp_i(fab_rx_rsp_i),
      .evt_o    (ib_evt)
  );

endmodule
