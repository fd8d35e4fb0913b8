// Omphacite-TSN time synchronization core
//
// One instance serves every port of the chip. Taps on each port's XGMII
// timestamp gPTP event messages against the local clock, the peer delay
// units run their exchanges through a frame builder per port, and the shared
// arithmetic unit turns timestamps into link delays and rate ratios. The
// clock unit keeps the local and the synchronized clock and drives the
// synchronized time to every port. It has its own reset, so a reset of the
// rest of the core leaves both clocks running.
module omp_tsync
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter type apb_req_t = omp_apb_req_t,
    parameter type apb_rsp_t = omp_apb_rsp_t,
    parameter type msg_req_t = omp_fab_tx_req_t,
    parameter type msg_rsp_t = omp_fab_tx_rsp_t,
    parameter type xgmii_t = omp_xgmii_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              time_rst_n,
    input  apb_req_t                          apb_req_i,
    output apb_rsp_t                          apb_rsp_o,
    output omp_time_t                         ptp_time_o,
    output msg_req_t      [CFG.num_ports-1:0] msg_req_o,
    input  msg_rsp_t      [CFG.num_ports-1:0] msg_rsp_i,
    input  xgmii_t        [CFG.num_ports-1:0] xgmii_tx_i,
    input  logic          [CFG.num_ports-1:0] tx_ce_i,
    input  omp_ts_phase_t [CFG.num_ports-1:0] tx_phase_i,
    input  xgmii_t        [CFG.num_ports-1:0] xgmii_rx_i,
    input  logic          [CFG.num_ports-1:0] rx_ce_i,
    input  omp_ts_phase_t [CFG.num_ports-1:0] rx_phase_i,
    output logic                              irq_o
);

  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumReq = num_requesters(CFG.num_ports);
  localparam int unsigned TickWidth = $clog2(CFG.tick_cycles);

  // Resets. Each reset is taken in on the clock, when it falls as well as
  // when it rises, whatever the other reset is doing. Cleared between edges,
  // a strobe to the clock unit's request registers, or ptp_time_o and the
  // clocks that the ports, taps and servo sample, could change inside the
  // capture window of the registers that take them. The synchronizers
  // therefore have no clear of their own, so at power-up the core and the
  // clock unit enter reset at the second edge with both resets low.
  logic [1:0] rst_core_q;
  logic [1:0] rst_time_q;
  logic       rst_core_n;
  logic       rst_time_n;

  always_ff @(posedge clk) begin
    rst_core_q <= {rst_core_q[0], rst_n};
    rst_time_q <= {rst_time_q[0], time_rst_n};
  end

  assign rst_core_n = rst_core_q[1];
  assign rst_time_n = rst_time_q[1];

  // Interval tick, 2^-16 s of the nominal clock
  logic [TickWidth-1:0] tick_count_q;
  logic                 tick_q;

  always_ff @(posedge clk or negedge rst_core_n) begin
    if (!rst_core_n) begin
      tick_count_q <= '0;
      tick_q       <= 1'b0;
    end else begin
      tick_q <= tick_count_q == TickWidth'(CFG.tick_cycles - 1);
      if (tick_count_q == TickWidth'(CFG.tick_cycles - 1)) begin
        tick_count_q <= '0;
      end else begin
        tick_count_q <= tick_count_q + 1'b1;
      end
    end
  end

  // Registers
  omp_ts_ctrl_t                       ctrl;
  omp_ts_port_ctrl_t   [NumPorts-1:0] port_ctrl;
  omp_ts_inc_load_t                   inc_load;
  omp_ts_trim_t                       trim;
  omp_ts_step_t                       host_step;
  omp_ts_now_t                        now;
  omp_ts_clock_info_t                 clock_info;
  omp_ts_pdelay_info_t [NumPorts-1:0] pdelay_info;
  omp_ts_pd_evt_t      [NumPorts-1:0] pd_evt;
  omp_ts_rx_evt_t      [NumPorts-1:0] rx_evt;
  omp_ts_tx_evt_t      [NumPorts-1:0] tx_evt;
  omp_ts_tx_msg_evt_t  [NumPorts-1:0] tx_msg_evt;
  omp_ts_servo_ctrl_t                 servo_ctrl;
  omp_ts_sync_info_t                  sync_info;
  omp_ts_sync_evt_t    [NumPorts-1:0] sync_evt;
  omp_ts_servo_info_t                 servo_info;
  omp_ts_servo_evt_t                  servo_evt;
  omp_ts_sync_result_t                sync_result;

  omp_ts_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i        (clk),
      .rst_ni       (rst_core_n),
      .time_rst_ni  (rst_time_n),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .ctrl_o       (ctrl),
      .port_ctrl_o  (port_ctrl),
      .inc_load_o   (inc_load),
      .trim_o       (trim),
      .host_step_o  (host_step),
      .now_i        (now),
      .clock_info_i (clock_info),
      .pdelay_info_i(pdelay_info),
      .pd_evt_i     (pd_evt),
      .rx_evt_i     (rx_evt),
      .tx_evt_i     (tx_evt),
      .tx_msg_evt_i (tx_msg_evt),
      .servo_ctrl_o (servo_ctrl),
      .sync_info_i  (sync_info),
      .sync_evt_i   (sync_evt),
      .servo_info_i (servo_info),
      .servo_evt_i  (servo_evt),
      .irq_o        (irq_o)
  );

  // Arithmetic unit and its requesters
  omp_ts_job_req_t [NumReq-1:0] job_req;
  omp_ts_job_rsp_t [NumReq-1:0] job_rsp;

  omp_ts_arith #(
      .CFG   (CFG),
      .NumReq(NumReq)
  ) u_arith (
      .clk_i (clk),
      .rst_ni(rst_core_n),
      .req_i (job_req),
      .rsp_o (job_rsp)
  );

  // Rate and steps of the synchronized clock
  omp_ts_rate_load_t rate_load;
  omp_ts_step_t      clock_step;

  omp_ts_servo #(
      .CFG(CFG)
  ) u_servo (
      .clk_i        (clk),
      .rst_ni       (rst_core_n),
      .time_rst_ni  (rst_time_n),
      .ctrl_i       (ctrl),
      .trim_i       (trim),
      .host_step_i  (host_step),
      .inc_load_i   (inc_load),
      .clock_info_i (clock_info),
      .servo_ctrl_i (servo_ctrl),
      .sync_result_i(sync_result),
      .sync_info_i  (sync_info),
      .job_o        (job_req[req_servo(NumPorts)]),
      .job_i        (job_rsp[req_servo(NumPorts)]),
      .rate_o       (rate_load),
      .step_o       (clock_step),
      .info_o       (servo_info),
      .evt_o        (servo_evt)
  );

  // Clocks
  omp_ts_clock #(
      .CFG(CFG)
  ) u_clock (
      .clk_i      (clk),
      .rst_ni     (rst_time_n),
      .inc_load_i (inc_load),
      .rate_load_i(rate_load),
      .step_i     (clock_step),
      .now_o      (now),
      .ptp_time_o (ptp_time_o),
      .info_o     (clock_info)
  );

  // Sync and Follow_Up of every port
  omp_ts_rx_msg_t  [NumPorts-1:0] rx_msg;
  omp_ts_slot_t    [NumPorts-1:0] sync_slot;
  omp_ts_egress_t  [NumPorts-1:0] sync_egress;
  omp_ts_msg_req_t [NumPorts-1:0] sync_msg_req;
  logic            [NumPorts-1:0] sync_msg_ack;
  omp_ts_job_req_t [NumPorts-1:0] master_job_req;
  omp_ts_job_rsp_t [NumPorts-1:0] master_job_rsp;

  omp_ts_sync #(
      .CFG(CFG)
  ) u_sync (
      .clk_i        (clk),
      .rst_ni       (rst_core_n),
      .time_rst_ni  (rst_time_n),
      .ctrl_i       (ctrl),
      .servo_ctrl_i (servo_ctrl),
      .port_ctrl_i  (port_ctrl),
      .tick_i       (tick_q),
      .clock_info_i (clock_info),
      .msg_i        (rx_msg),
      .pdelay_info_i(pdelay_info),
      .slot_o       (sync_slot),
      .egress_i     (sync_egress),
      .msg_req_o    (sync_msg_req),
      .msg_ack_i    (sync_msg_ack),
      .master_job_o (master_job_req),
      .master_job_i (master_job_rsp),
      .slave_job_o  (job_req[req_slave(NumPorts)]),
      .slave_job_i  (job_rsp[req_slave(NumPorts)]),
      .result_o     (sync_result),
      .info_o       (sync_info),
      .evt_o        (sync_evt)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_master_places
    assign job_req[req_master(NumPorts, p)] = master_job_req[p];
    assign master_job_rsp[p]                = job_rsp[req_master(NumPorts, p)];
  end

  // Per port: taps, peer delay and frame builder
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    omp_ts_slot_t    [ NumSlots-1:0] slot;
    omp_ts_egress_t  [ NumSlots-1:0] egress;
    omp_ts_msg_req_t [NumMsgSrc-1:0] msg_req;
    logic            [NumMsgSrc-1:0] msg_ack;

    omp_ts_rx_tap #(
        .CFG    (CFG),
        .xgmii_t(xgmii_t)
    ) u_rx_tap (
        .clk_i      (clk),
        .rst_ni     (rst_core_n),
        .ctrl_i     (ctrl),
        .port_ctrl_i(port_ctrl[p]),
        .now_i      (now),
        .xgmii_i    (xgmii_rx_i[p]),
        .ce_i       (rx_ce_i[p]),
        .phase_i    (rx_phase_i[p]),
        .msg_o      (rx_msg[p]),
        .evt_o      (rx_evt[p])
    );

    omp_ts_tx_tap #(
        .CFG    (CFG),
        .xgmii_t(xgmii_t)
    ) u_tx_tap (
        .clk_i      (clk),
        .rst_ni     (rst_core_n),
        .ctrl_i     (ctrl),
        .port_ctrl_i(port_ctrl[p]),
        .now_i      (now),
        .xgmii_i    (xgmii_tx_i[p]),
        .ce_i       (tx_ce_i[p]),
        .phase_i    (tx_phase_i[p]),
        .slot_i     (slot),
        .egress_o   (egress),
        .evt_o      (tx_evt[p])
    );

    omp_ts_pdelay #(
        .CFG      (CFG),
        .PortIndex(p)
    ) u_pdelay (
        .clk_i          (clk),
        .rst_ni         (rst_core_n),
        .ctrl_i         (ctrl),
        .port_ctrl_i    (port_ctrl[p]),
        .tick_i         (tick_q),
        .msg_i          (rx_msg[p]),
        .req_slot_o     (slot[SlotPdelayReq]),
        .req_egress_i   (egress[SlotPdelayReq]),
        .resp_slot_o    (slot[SlotPdelayResp]),
        .resp_egress_i  (egress[SlotPdelayResp]),
        .initiator_req_o(msg_req[SrcInitiator]),
        .initiator_ack_i(msg_ack[SrcInitiator]),
        .responder_req_o(msg_req[SrcResponder]),
        .responder_ack_i(msg_ack[SrcResponder]),
        .job_o          (job_req[req_pdelay(p)]),
        .job_i          (job_rsp[req_pdelay(p)]),
        .info_o         (pdelay_info[p]),
        .evt_o          (pd_evt[p])
    );

    assign msg_req[SrcSync] = sync_msg_req[p];
    assign sync_msg_ack[p]  = msg_ack[SrcSync];
    assign slot[SlotSync]   = sync_slot[p];
    assign sync_egress[p]   = egress[SlotSync];

    omp_ts_msg_tx #(
        .CFG      (CFG),
        .PortIndex(p),
        .msg_req_t(msg_req_t),
        .msg_rsp_t(msg_rsp_t)
    ) u_msg_tx (
        .clk_i      (clk),
        .rst_ni     (rst_core_n),
        .ctrl_i     (ctrl),
        .port_ctrl_i(port_ctrl[p]),
        .req_i      (msg_req),
        .ack_o      (msg_ack),
        .msg_o      (msg_req_o[p]),
        .msg_i      (msg_rsp_i[p]),
        .evt_o      (tx_msg_evt[p])
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_ports >= 1 && CFG.num_ports <= MaxPorts)
    else $fatal(1, "num_ports must be 1 to %0d", MaxPorts);
    assert (CFG.window_depth >= 2 && CFG.window_depth <= MaxWindow)
    else $fatal(1, "window_depth must be 2 to %0d", MaxWindow);
  end
`endif

endmodule
