// Global settings, the servo's settings, state and counters, and the
// interrupt registers
module omp_ts_regs_global
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter int unsigned IndexWidth = 6,
    parameter int unsigned DataWidth = 32
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   write_i,
    input  logic                                   read_i,
    input  logic               [   IndexWidth-1:0] index_i,
    input  logic               [    DataWidth-1:0] wdata_i,
    output logic               [    DataWidth-1:0] rdata_o,
    output logic                                   hit_o,
    output logic                                   error_o,
    output omp_ts_ctrl_t                           ctrl_o,
    output omp_ts_servo_ctrl_t                     servo_ctrl_o,
    input  omp_ts_sync_info_t                      sync_info_i,
    input  omp_ts_servo_info_t                     servo_info_i,
    input  omp_ts_servo_evt_t                      servo_evt_i,
    input  logic               [CFG.num_ports-1:0] as_capable_change_i,
    input  logic                                   sync_timeout_i,
    output logic                                   irq_o
);

  // Word indices
  localparam logic [IndexWidth-1:0] IdxId = 6'h00;
  localparam logic [IndexWidth-1:0] IdxVersion = 6'h01;
  localparam logic [IndexWidth-1:0] IdxCtrl = 6'h02;
  localparam logic [IndexWidth-1:0] IdxClockIdHi = 6'h03;
  localparam logic [IndexWidth-1:0] IdxClockIdLo = 6'h04;
  localparam logic [IndexWidth-1:0] IdxSyncCtrl = 6'h05;
  localparam logic [IndexWidth-1:0] IdxPdCtrl = 6'h06;
  localparam logic [IndexWidth-1:0] IdxPdDelayThresh = 6'h07;
  localparam logic [IndexWidth-1:0] IdxRateBound = 6'h08;
  localparam logic [IndexWidth-1:0] IdxIrqStatus = 6'h09;
  localparam logic [IndexWidth-1:0] IdxIrqEnable = 6'h0A;
  localparam logic [IndexWidth-1:0] IdxServoKp = 6'h28;
  localparam logic [IndexWidth-1:0] IdxServoKi = 6'h29;
  localparam logic [IndexWidth-1:0] IdxStepThresh = 6'h2A;
  localparam logic [IndexWidth-1:0] IdxLockThresh = 6'h2B;
  localparam logic [IndexWidth-1:0] IdxUnlockThresh = 6'h2C;
  localparam logic [IndexWidth-1:0] IdxSyncTimeout = 6'h2D;
  localparam logic [IndexWidth-1:0] IdxServoStatus = 6'h2E;
  localparam logic [IndexWidth-1:0] IdxOffsetLo = 6'h2F;
  localparam logic [IndexWidth-1:0] IdxOffsetHi = 6'h30;
  localparam logic [IndexWidth-1:0] IdxRateRatioLo = 6'h31;
  localparam logic [IndexWidth-1:0] IdxRateRatioHi = 6'h32;
  localparam logic [IndexWidth-1:0] IdxServoSteps = 6'h33;
  localparam logic [IndexWidth-1:0] IdxServoStale = 6'h34;

  localparam int unsigned OffsetWidth = $bits(servo_info_i.offset);
  localparam int unsigned OffsetHiWidth = OffsetWidth - DataWidth;
  localparam int unsigned RateHiWidth = RateWidth - DataWidth;
  localparam int unsigned NumServoCounters = 2;

  // Interrupt bits above the ports' own
  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned IrqWidth = 11;
  localparam int unsigned IrqLockChange = 8;
  localparam int unsigned IrqHoldoverChange = 9;
  localparam int unsigned IrqSyncTimeout = 10;
  localparam logic [IrqWidth-1:0] IrqMask = IrqWidth'((1 << NumPorts) - 1) |
      IrqWidth'(1 << IrqLockChange) | IrqWidth'(1 << IrqHoldoverChange) |
      IrqWidth'(1 << IrqSyncTimeout);

  localparam logic [DataWidth-1:0] IdValue = 32'h4F4D_5453;
  localparam logic [DataWidth-1:0] VersionValue = 32'h0000_0001;

  // Register layouts
  typedef struct packed {
    logic [12:0]        reserved1;
    logic [TcWidth-1:0] ptp_tc;
    logic [7:0]         domain;
    logic [6:0]         reserved0;
    logic               grandmaster;
  } ctrl_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  egress_timeout;
    logic [3:0]  allowed_lost;
    logic [3:0]  window;
  } pd_ctrl_reg_t;

  typedef struct packed {
    logic [24:0]          reserved1;
    logic [PortWidth-1:0] slave_port;
    logic                 reserved0;
    logic                 slave_valid;
    logic                 holdover;
    logic                 locked;
  } servo_status_reg_t;

  localparam logic [DataWidth-1:0] CtrlMask = 32'h0007_FF01;
  localparam logic [DataWidth-1:0] PdCtrlMask = 32'h0000_FFFF;

  // Reset values
  localparam ctrl_reg_t CtrlReset = 32'h0007_0000;
  localparam logic signed [7:0] LogSyncIntervalReset = -8'sd3;
  localparam logic [3:0] AllowedLostReset = 4'd3;
  localparam logic [7:0] EgressTimeoutReset = 8'd4;
  localparam logic [DataWidth-1:0] DelayThreshReset = 32'd10_000;
  localparam logic [DataWidth-1:0] RateBoundReset = 32'd1_099_511_628;

  // 1000 ppm in 2^-41
  localparam logic [DataWidth-1:0] RateBoundMax = 32'd2_199_023_256;

  ctrl_reg_t ctrl_q;
  logic [63:0] clock_id_q;
  logic signed [7:0] log_sync_interval_q;
  pd_ctrl_reg_t pd_ctrl_q;
  logic [DataWidth-1:0] delay_thresh_q;
  logic [DataWidth-1:0] rate_bound_q;
  logic [IrqWidth-1:0] irq_status_q;
  logic [IrqWidth-1:0] irq_enable_q;
  logic [IrqWidth-1:0] irq_status_d;
  logic [IrqWidth-1:0] irq_enable_d;
  logic [IrqWidth-1:0] irq_clear;
  logic [IrqWidth-1:0] irq_events;
  logic irq_q;

  omp_ts_servo_ctrl_t servo_ctrl_q;
  logic [OffsetHiWidth-1:0] offset_hi_q;
  logic offset_latched_q;
  logic [RateHiWidth-1:0] rate_ratio_hi_q;
  logic rate_ratio_latched_q;
  servo_status_reg_t servo_status;

  logic [NumServoCounters-1:0] counter_events;
  logic [NumServoCounters-1:0] counter_clear;
  logic [NumServoCounters-1:0][DataWidth-1:0] counts;

  pd_ctrl_reg_t pd_ctrl_write;
  logic sync_ctrl_refused;
  logic pd_ctrl_refused;
  logic rate_bound_refused;
  logic sync_timeout_refused;
  logic refused;

  // Value checks
  assign pd_ctrl_write = pd_ctrl_reg_t'(wdata_i & PdCtrlMask);
  assign sync_ctrl_refused = !log_interval_legal(wdata_i[7:0]);
  assign pd_ctrl_refused = pd_ctrl_write.window < 4'd2 ||
      pd_ctrl_write.window > 4'(CFG.window_depth) || pd_ctrl_write.egress_timeout == '0;
  assign rate_bound_refused = wdata_i > RateBoundMax;
  assign sync_timeout_refused = wdata_i[7:0] == '0;

  always_comb begin
    case (index_i)
      IdxSyncCtrl: refused = sync_ctrl_refused;
      IdxPdCtrl: refused = pd_ctrl_refused;
      IdxRateBound: refused = rate_bound_refused;
      IdxSyncTimeout: refused = sync_timeout_refused;
      default: refused = 1'b0;
    endcase
  end

  assign error_o = write_i && refused;

  // Settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q                     <= CtrlReset;
      clock_id_q                 <= '0;
      log_sync_interval_q        <= LogSyncIntervalReset;
      pd_ctrl_q                  <= '0;
      pd_ctrl_q.window           <= 4'(CFG.window_depth);
      pd_ctrl_q.allowed_lost     <= AllowedLostReset;
      pd_ctrl_q.egress_timeout   <= EgressTimeoutReset;
      delay_thresh_q             <= DelayThreshReset;
      rate_bound_q               <= RateBoundReset;
      servo_ctrl_q.kp            <= ServoKpDefault;
      servo_ctrl_q.ki            <= ServoKiDefault;
      servo_ctrl_q.step_thresh   <= StepThreshDefault;
      servo_ctrl_q.lock_thresh   <= LockThreshDefault;
      servo_ctrl_q.unlock_thresh <= UnlockThreshDefault;
      servo_ctrl_q.sync_timeout  <= SyncTimeoutDefault;
    end else if (write_i && !refused) begin
      case (index_i)
        IdxCtrl: ctrl_q <= ctrl_reg_t'(wdata_i & CtrlMask);
        IdxClockIdHi: clock_id_q[63:32] <= wdata_i;
        IdxClockIdLo: clock_id_q[31:0] <= wdata_i;
        IdxSyncCtrl: log_sync_interval_q <= wdata_i[7:0];
        IdxPdCtrl: pd_ctrl_q <= pd_ctrl_write;
        IdxPdDelayThresh: delay_thresh_q <= wdata_i;
        IdxRateBound: rate_bound_q <= wdata_i;
        IdxServoKp: servo_ctrl_q.kp <= wdata_i;
        IdxServoKi: servo_ctrl_q.ki <= wdata_i;
        IdxStepThresh: servo_ctrl_q.step_thresh <= wdata_i;
        IdxLockThresh: servo_ctrl_q.lock_thresh <= wdata_i;
        IdxUnlockThresh: servo_ctrl_q.unlock_thresh <= wdata_i;
        IdxSyncTimeout: servo_ctrl_q.sync_timeout <= wdata_i[7:0];
        default: ;
      endcase
    end
  end

  // High halves latched by a read of the low half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_hi_q          <= '0;
      offset_latched_q     <= 1'b0;
      rate_ratio_hi_q      <= '0;
      rate_ratio_latched_q <= 1'b0;
    end else if (read_i) begin
      case (index_i)
        IdxOffsetLo: begin
          offset_hi_q      <= servo_info_i.offset[OffsetWidth-1:DataWidth];
          offset_latched_q <= 1'b1;
        end
        IdxOffsetHi:    offset_latched_q <= 1'b0;
        IdxRateRatioLo: begin
          rate_ratio_hi_q      <= sync_info_i.rate_ratio[RateWidth-1:DataWidth];
          rate_ratio_latched_q <= 1'b1;
        end
        IdxRateRatioHi: rate_ratio_latched_q <= 1'b0;
        default:        ;
      endcase
    end
  end

  // Servo counters in offset order
  assign counter_events = {servo_evt_i.stale, servo_evt_i.stepped};

  always_comb begin
    for (int unsigned n = 0; n < NumServoCounters; n++) begin
      counter_clear[n] = write_i && index_i == IdxServoSteps + IndexWidth'(n);
    end
  end

  omp_regs_counters #(
      .Count(NumServoCounters),
      .Width(DataWidth)
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(counter_events),
      .clear_i(counter_clear),
      .value_o(counts)
  );

  // Interrupts. The output is registered from the next status and enable,
  // so it equals their AND-OR in every cycle.
  always_comb begin
    irq_events                    = '0;
    irq_events[NumPorts-1:0]      = as_capable_change_i;
    irq_events[IrqLockChange]     = servo_evt_i.lock_change;
    irq_events[IrqHoldoverChange] = servo_evt_i.holdover_change;
    irq_events[IrqSyncTimeout]    = sync_timeout_i;
  end

  assign irq_clear = write_i && index_i == IdxIrqStatus ? wdata_i[IrqWidth-1:0] & IrqMask : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_events;
  assign irq_enable_d = write_i && index_i == IdxIrqEnable ? wdata_i[IrqWidth-1:0] & IrqMask :
      irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Read
  always_comb begin
    servo_status             = '0;
    servo_status.locked      = servo_info_i.locked;
    servo_status.holdover    = servo_info_i.holdover;
    servo_status.slave_valid = sync_info_i.slave_valid;
    servo_status.slave_port  = sync_info_i.slave_port;
  end

  always_comb begin
    rdata_o = '0;
    hit_o   = 1'b1;
    case (index_i)
      IdxId: rdata_o = IdValue;
      IdxVersion: rdata_o = VersionValue;
      IdxCtrl: rdata_o = ctrl_q;
      IdxClockIdHi: rdata_o = clock_id_q[63:32];
      IdxClockIdLo: rdata_o = clock_id_q[31:0];
      IdxSyncCtrl: rdata_o = DataWidth'(unsigned'(log_sync_interval_q));
      IdxPdCtrl: rdata_o = pd_ctrl_q;
      IdxPdDelayThresh: rdata_o = delay_thresh_q;
      IdxRateBound: rdata_o = rate_bound_q;
      IdxIrqStatus: rdata_o = DataWidth'(irq_status_q);
      IdxIrqEnable: rdata_o = DataWidth'(irq_enable_q);
      IdxServoKp: rdata_o = servo_ctrl_q.kp;
      IdxServoKi: rdata_o = servo_ctrl_q.ki;
      IdxStepThresh: rdata_o = servo_ctrl_q.step_thresh;
      IdxLockThresh: rdata_o = servo_ctrl_q.lock_thresh;
      IdxUnlockThresh: rdata_o = servo_ctrl_q.unlock_thresh;
      IdxSyncTimeout: rdata_o = DataWidth'(servo_ctrl_q.sync_timeout);
      IdxServoStatus: rdata_o = servo_status;
      IdxOffsetLo: rdata_o = servo_info_i.offset[DataWidth-1:0];
      IdxOffsetHi:
      rdata_o = offset_latched_q ? offset_hi_q : servo_info_i.offset[OffsetWidth-1:DataWidth];
      IdxRateRatioLo: rdata_o = sync_info_i.rate_ratio[DataWidth-1:0];
      IdxRateRatioHi:
      rdata_o = DataWidth'(rate_ratio_latched_q ? rate_ratio_hi_q :
                                                  sync_info_i.rate_ratio[RateWidth-1:DataWidth]);
      IdxServoSteps: rdata_o = counts[0];
      IdxServoStale: rdata_o = counts[1];
      default: hit_o = 1'b0;
    endcase
  end

  always_comb begin
    ctrl_o                   = '0;
    ctrl_o.grandmaster       = ctrl_q.grandmaster;
    ctrl_o.domain            = ctrl_q.domain;
    ctrl_o.ptp_tc            = ctrl_q.ptp_tc;
    ctrl_o.clock_id          = clock_id_q;
    ctrl_o.log_sync_interval = log_sync_interval_q;
    ctrl_o.window            = pd_ctrl_q.window;
    ctrl_o.allowed_lost      = pd_ctrl_q.allowed_lost;
    ctrl_o.egress_timeout    = pd_ctrl_q.egress_timeout;
    ctrl_o.delay_thresh      = delay_thresh_q;
    ctrl_o.rate_bound        = rate_bound_q;
  end

  assign servo_ctrl_o = servo_ctrl_q;

  logic unused_inputs;
  assign unused_inputs = sync_info_i.holdover;

`ifndef SYNTHESIS
  // verilog_format: off
  settings_legal_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      log_interval_legal(log_sync_interval_q) && pd_ctrl_q.window >= 4'd2 &&
      pd_ctrl_q.window <= 4'(CFG.window_depth) && pd_ctrl_q.egress_timeout != '0 &&
      rate_bound_q <= RateBoundMax && servo_ctrl_q.sync_timeout != '0);
  irq_follows_status_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      irq_o == |(irq_status_q & irq_enable_q));
  irq_event_sets_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      irq_events != '0 |=> (irq_status_q & $past(irq_events)) == $past(irq_events));
  irq_bits_in_mask_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      ((irq_status_q | irq_enable_q) & ~IrqMask) == '0);
  // verilog_format: on
`endif

endmodule
