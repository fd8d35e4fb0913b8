// Settings, peer delay status and event counters of one port
module omp_ts_regs_port
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter int unsigned IndexWidth = 6,
    parameter int unsigned DataWidth  = 32
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 write_i,
    input  logic                                 read_i,
    input  logic                [IndexWidth-1:0] index_i,
    input  logic                [ DataWidth-1:0] wdata_i,
    output logic                [ DataWidth-1:0] rdata_o,
    output logic                                 hit_o,
    output logic                                 error_o,
    input  logic                                 other_slave_i,
    output omp_ts_port_ctrl_t                    port_ctrl_o,
    input  omp_ts_pdelay_info_t                  pdelay_info_i,
    input  omp_ts_pd_evt_t                       pd_evt_i,
    input  omp_ts_rx_evt_t                       rx_evt_i,
    input  omp_ts_tx_evt_t                       tx_evt_i,
    input  omp_ts_tx_msg_evt_t                   tx_msg_evt_i,
    input  omp_ts_sync_evt_t                     sync_evt_i
);

  // Word indices
  localparam logic [IndexWidth-1:0] IdxPortCtrl = 6'h00;
  localparam logic [IndexWidth-1:0] IdxMacHi = 6'h01;
  localparam logic [IndexWidth-1:0] IdxMacLo = 6'h02;
  localparam logic [IndexWidth-1:0] IdxRxLatency = 6'h03;
  localparam logic [IndexWidth-1:0] IdxTxLatency = 6'h04;
  localparam logic [IndexWidth-1:0] IdxPdStatus = 6'h05;
  localparam logic [IndexWidth-1:0] IdxNrr = 6'h06;
  localparam logic [IndexWidth-1:0] IdxLinkDelayLo = 6'h07;
  localparam logic [IndexWidth-1:0] IdxLinkDelayHi = 6'h08;
  localparam logic [IndexWidth-1:0] IdxCounters = 6'h20;

  localparam int unsigned NumCounters = 27;
  localparam int unsigned DelayWidth = $bits(pdelay_info_i.mean_link_delay);
  localparam int unsigned DelayHiWidth = DelayWidth - DataWidth;
  localparam int unsigned MacHiWidth = 16;

  // Register layouts
  typedef struct packed {
    logic [15:0] reserved1;
    logic [7:0]  log_pdelay_interval;
    logic [3:0]  reserved0;
    logic [1:0]  speed;
    logic [1:0]  role;
  } port_ctrl_reg_t;

  typedef struct packed {
    logic [15:0] lost;
    logic [12:0] reserved;
    logic        delay_valid;
    logic        nrr_valid;
    logic        as_capable;
  } pd_status_reg_t;

  localparam logic [DataWidth-1:0] PortCtrlMask = 32'h0000_FF0F;
  localparam port_ctrl_reg_t PortCtrlReset = 32'h0000_0008;
  localparam logic [1:0] SpeedRefused = 2'd3;

  port_ctrl_reg_t port_ctrl_q;
  port_ctrl_reg_t port_ctrl_write;
  logic [47:0] mac_q;
  omp_ts_latency_t rx_latency_q;
  omp_ts_latency_t tx_latency_q;
  logic [DelayHiWidth-1:0] delay_hi_q;
  logic delay_latched_q;
  pd_status_reg_t pd_status;
  logic refused;

  logic [NumCounters-1:0] counter_events;
  logic [NumCounters-1:0] counter_clear;
  logic [NumCounters-1:0] counter_events_q;
  logic [NumCounters-1:0] counter_clear_q;
  logic [NumCounters-1:0][DataWidth-1:0] counts;

  // The counter read indexes a full power of two, so no read passes the end
  localparam int unsigned CounterSlots = 32;
  localparam int unsigned CounterIndexWidth = $clog2(CounterSlots);
  logic [CounterSlots-1:0][DataWidth-1:0] count_slots;

  assign count_slots = {{(CounterSlots - NumCounters) {DataWidth'(0)}}, counts};

  // Value checks
  assign port_ctrl_write = port_ctrl_reg_t'(wdata_i & PortCtrlMask);
  assign refused = index_i == IdxPortCtrl && (port_ctrl_write.speed == SpeedRefused ||
      !log_interval_legal(
      port_ctrl_write.log_pdelay_interval
  ) || (port_ctrl_write.role == RoleSlave && other_slave_i));
  assign error_o = write_i && refused;

  // Settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_ctrl_q  <= PortCtrlReset;
      mac_q        <= '0;
      rx_latency_q <= '0;
      tx_latency_q <= '0;
    end else if (write_i && !refused) begin
      case (index_i)
        IdxPortCtrl: port_ctrl_q <= port_ctrl_write;
        IdxMacHi: mac_q[47:DataWidth] <= wdata_i[MacHiWidth-1:0];
        IdxMacLo: mac_q[DataWidth-1:0] <= wdata_i;
        IdxRxLatency: rx_latency_q <= wdata_i;
        IdxTxLatency: tx_latency_q <= wdata_i;
        default: ;
      endcase
    end
  end

  // The high half of the link delay is latched by a read of the low half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_hi_q      <= '0;
      delay_latched_q <= 1'b0;
    end else if (read_i && index_i == IdxLinkDelayLo) begin
      delay_hi_q      <= pdelay_info_i.mean_link_delay[DelayWidth-1:DataWidth];
      delay_latched_q <= 1'b1;
    end else if (read_i && index_i == IdxLinkDelayHi) begin
      delay_latched_q <= 1'b0;
    end
  end

  // Counters in offset order
  always_comb begin
    counter_events = {
      sync_evt_i.job_error,
      sync_evt_i.egress_timeout,
      sync_evt_i.sync_timeout,
      sync_evt_i.fu_timeout,
      sync_evt_i.fu_no_match,
      pd_evt_i.bad_correction,
      pd_evt_i.egress_timeout,
      pd_evt_i.nrr_range,
      pd_evt_i.delay_high,
      pd_evt_i.multiple,
      pd_evt_i.lost,
      pd_evt_i.no_match,
      tx_evt_i.unmatched,
      tx_evt_i.stamped,
      tx_msg_evt_i.sent_pdelay_resp_fu,
      tx_msg_evt_i.sent_pdelay_resp,
      tx_msg_evt_i.sent_pdelay_req,
      tx_msg_evt_i.sent_follow_up,
      tx_msg_evt_i.sent_sync,
      rx_evt_i.unknown_type,
      rx_evt_i.short_frame,
      rx_evt_i.fcs_error,
      rx_evt_i.rx_pdelay_resp_fu,
      rx_evt_i.rx_pdelay_resp,
      rx_evt_i.rx_pdelay_req,
      rx_evt_i.rx_follow_up,
      rx_evt_i.rx_sync
    };
    for (int unsigned n = 0; n < NumCounters; n++) begin
      counter_clear[n] = write_i && index_i == IdxCounters + IndexWidth'(n);
    end
  end

  // Events and clears reach the counters one cycle late, both together. The
  // sent events come straight from msg_rsp_i, and the count behind them
  // missed the clock at eight ports. Delaying the clears as well keeps the
  // rule for an event in the first access cycle of a clearing write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_events_q <= '0;
      counter_clear_q  <= '0;
    end else begin
      counter_events_q <= counter_events;
      counter_clear_q  <= counter_clear;
    end
  end

  omp_regs_counters #(
      .Count(NumCounters),
      .Width(DataWidth)
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(counter_events_q),
      .clear_i(counter_clear_q),
      .value_o(counts)
  );

  logic unused_evt;
  assign unused_evt = pd_evt_i.as_capable_change ^ pd_evt_i.exchange_done;

  // Read
  always_comb begin
    pd_status             = '0;
    pd_status.as_capable  = pdelay_info_i.as_capable;
    pd_status.nrr_valid   = pdelay_info_i.nrr_valid;
    pd_status.delay_valid = pdelay_info_i.delay_valid;
    pd_status.lost        = pdelay_info_i.lost_count;
  end

  always_comb begin
    rdata_o = '0;
    hit_o   = 1'b1;
    case (index_i) inside
      IdxPortCtrl: rdata_o = port_ctrl_q;
      IdxMacHi: rdata_o = DataWidth'(mac_q[47:DataWidth]);
      IdxMacLo: rdata_o = mac_q[DataWidth-1:0];
      IdxRxLatency: rdata_o = rx_latency_q;
      IdxTxLatency: rdata_o = tx_latency_q;
      IdxPdStatus: rdata_o = pd_status;
      IdxNrr: rdata_o = pdelay_info_i.nrr;
      IdxLinkDelayLo: rdata_o = pdelay_info_i.mean_link_delay[DataWidth-1:0];
      IdxLinkDelayHi:
      rdata_o = DataWidth'(delay_latched_q ? delay_hi_q :
                                             pdelay_info_i.mean_link_delay[DelayWidth-1:DataWidth]);
      [IdxCounters : IdxCounters + IndexWidth'(NumCounters - 1)]:
      rdata_o = count_slots[index_i[CounterIndexWidth-1:0]];
      default: hit_o = 1'b0;
    endcase
  end

  always_comb begin
    port_ctrl_o                     = '0;
    port_ctrl_o.role                = omp_ts_role_e'(port_ctrl_q.role);
    port_ctrl_o.speed               = omp_speed_e'(port_ctrl_q.speed);
    port_ctrl_o.mac                 = mac_q;
    port_ctrl_o.rx_latency          = rx_latency_q;
    port_ctrl_o.tx_latency          = tx_latency_q;
    port_ctrl_o.log_pdelay_interval = port_ctrl_q.log_pdelay_interval;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  settings_legal_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      port_ctrl_q.speed != SpeedRefused && log_interval_legal(port_ctrl_q.log_pdelay_interval));
  no_second_slave_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      port_ctrl_q.role == RoleSlave && !$past(port_ctrl_q.role == RoleSlave) |->
      !$past(other_slave_i));
  // verilog_format: on
`endif

endmodule
