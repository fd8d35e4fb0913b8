// Sync unit of the time synchronization core
//
// The Slave side pairs the Slave port's Sync and Follow_Up records and turns
// each pair into a servo result. Each port has a Master side that sends Sync
// and Follow_Up, at every sync interval as grandmaster, or after each Sync
// received at the Slave port in bridge mode.
module omp_ts_sync
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    time_rst_ni,
    input  omp_ts_ctrl_t                            ctrl_i,
    input  omp_ts_servo_ctrl_t                      servo_ctrl_i,
    input  omp_ts_port_ctrl_t   [CFG.num_ports-1:0] port_ctrl_i,
    input  logic                                    tick_i,
    input  omp_ts_clock_info_t                      clock_info_i,
    input  omp_ts_rx_msg_t      [CFG.num_ports-1:0] msg_i,
    input  omp_ts_pdelay_info_t [CFG.num_ports-1:0] pdelay_info_i,
    output omp_ts_slot_t        [CFG.num_ports-1:0] slot_o,
    input  omp_ts_egress_t      [CFG.num_ports-1:0] egress_i,
    output omp_ts_msg_req_t     [CFG.num_ports-1:0] msg_req_o,
    input  logic                [CFG.num_ports-1:0] msg_ack_i,
    output omp_ts_job_req_t     [CFG.num_ports-1:0] master_job_o,
    input  omp_ts_job_rsp_t     [CFG.num_ports-1:0] master_job_i,
    output omp_ts_job_req_t                         slave_job_o,
    input  omp_ts_job_rsp_t                         slave_job_i,
    output omp_ts_sync_result_t                     result_o,
    output omp_ts_sync_info_t                       info_o,
    output omp_ts_sync_evt_t    [CFG.num_ports-1:0] evt_o
);

  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned IntervalWidth = TickLog + LogIntervalMax;

  // Sync interval as the low bits of a tick count
  function automatic logic [IntervalWidth-1:0] interval_mask(input logic signed [7:0] log_interval);
    logic [IntervalWidth-1:0] mask;
    for (int b = 0; b < IntervalWidth; b++) begin
      mask[b] = b < TickLog + int'(log_interval);
    end
    return mask;
  endfunction

  logic [IntervalWidth-1:0] interval_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_mask_q <= '0;
    end else begin
      interval_mask_q <= interval_mask(ctrl_i.log_sync_interval);
    end
  end

  // Free-running sync interval of the grandmaster
  logic [IntervalWidth-1:0] interval_ticks_q;
  logic                     interval_end_q;
  logic                     interval_done;

  assign interval_done = tick_i && (interval_ticks_q & interval_mask_q) == interval_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_ticks_q <= '0;
      interval_end_q   <= 1'b0;
    end else begin
      interval_end_q <= interval_done;
      if (interval_done) begin
        interval_ticks_q <= '0;
      end else if (tick_i) begin
        interval_ticks_q <= interval_ticks_q + 1'b1;
      end
    end
  end

  // Slave port
  logic                            slave_sync;
  logic                            slave_send;
  logic                            receipt_valid;
  omp_ts_msg_req_t                 receipt_follow_up;
  omp_ts_job_req_t                 receipt_job;
  omp_ts_sync_evt_t [NumPorts-1:0] slave_evt;

  omp_ts_sync_slave #(
      .CFG          (CFG),
      .IntervalWidth(IntervalWidth)
  ) u_slave (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl_i),
      .servo_ctrl_i       (servo_ctrl_i),
      .port_ctrl_i        (port_ctrl_i),
      .tick_i             (tick_i),
      .interval_mask_i    (interval_mask_q),
      .msg_i              (msg_i),
      .pdelay_info_i      (pdelay_info_i),
      .job_o              (slave_job_o),
      .job_i              (slave_job_i),
      .sync_o             (slave_sync),
      .send_o             (slave_send),
      .receipt_valid_o    (receipt_valid),
      .receipt_follow_up_o(receipt_follow_up),
      .receipt_job_o      (receipt_job),
      .result_o           (result_o),
      .info_o             (info_o),
      .evt_o              (slave_evt)
  );

  // Rate for the grandmaster's Follow_Up
  //
  // y comes from the clock unit. We delay it by three cycles and give 0
  // while the clock unit's reset shows through our synchronizer, which is
  // two cycles after the clock unit enters it.
  localparam int unsigned RateOffsetWidth = 32;
  localparam int unsigned RateDelay = 3;

  function automatic logic signed [RateOffsetWidth-1:0] saturate_rate(input omp_ts_rate_t rate);
    logic [RateWidth-RateOffsetWidth:0] top;
    top = rate[RateWidth-1:RateOffsetWidth-1];
    if (top == '0 || top == '1) begin
      return rate[RateOffsetWidth-1:0];
    end
    return rate[RateWidth-1] ? {1'b1, {(RateOffsetWidth - 1) {1'b0}}} :
        {1'b0, {(RateOffsetWidth - 1) {1'b1}}};
  endfunction

  logic                                                   clock_running;
  logic        [      RateDelay-1:0][RateOffsetWidth-1:0] rate_delay_q;
  logic signed [RateOffsetWidth-1:0]                      follow_up_rate;

  omp_sync u_clock_running (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (time_rst_ni),
      .q_o   (clock_running)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_delay_q <= '0;
    end else begin
      rate_delay_q <= {rate_delay_q[RateDelay-2:0], saturate_rate(clock_info_i.rate)};
    end
  end

  assign follow_up_rate = clock_running ? signed'(rate_delay_q[RateDelay-1]) : '0;

  logic unused_clock_info;
  assign unused_clock_info = ^{clock_info_i.local_inc, clock_info_i.sync_inc, clock_info_i.steps};

  // Master ports
  logic trigger;
  logic abandon;

  assign trigger = ctrl_i.grandmaster ? interval_end_q : slave_send;
  assign abandon = !ctrl_i.grandmaster && slave_sync && !slave_send;

  for (genvar p = 0; p < NumPorts; p++) begin : g_master
    omp_ts_sync_evt_t master_evt;

    omp_ts_sync_master #(
        .CFG(CFG)
    ) u_master (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .ctrl_i             (ctrl_i),
        .port_ctrl_i        (port_ctrl_i[p]),
        .pdelay_info_i      (pdelay_info_i[p]),
        .rate_offset_i      (follow_up_rate),
        .tick_i             (tick_i),
        .trigger_i          (trigger),
        .abandon_i          (abandon),
        .receipt_valid_i    (receipt_valid),
        .receipt_follow_up_i(receipt_follow_up),
        .receipt_job_i      (receipt_job),
        .slot_o             (slot_o[p]),
        .egress_i           (egress_i[p]),
        .msg_req_o          (msg_req_o[p]),
        .msg_ack_i          (msg_ack_i[p]),
        .job_o              (master_job_o[p]),
        .job_i              (master_job_i[p]),
        .evt_o              (master_evt)
    );

    assign evt_o[p] = slave_evt[p] | master_evt;
  end

endmodule
