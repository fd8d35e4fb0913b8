// Error cases, role and speed changes, and eight ports of the peer delay side
task automatic run_errors_test(input string name, output bit found);
  found = 1'b1;
  err_oscillators();
  if (test_name_is(name, "err_short_frame")) err_short_frame_test();
  else if (test_name_is(name, "err_unknown_type")) err_unknown_type_test();
  else if (test_name_is(name, "err_no_match")) err_no_match_test();
  else if (test_name_is(name, "err_bad_correction")) err_bad_correction_test();
  else if (test_name_is(name, "err_egress_missing")) err_egress_missing_test();
  else if (test_name_is(name, "err_nrr_range_core")) err_nrr_range_core_test();
  else if (test_name_is(name, "err_nrr_range")) err_nrr_range_test();
  else if (test_name_is(name, "err_delay_negative")) err_delay_negative_test();
  else if (test_name_is(name, "role_changes")) err_role_changes_test();
  else if (test_name_is(name, "err_role_sync")) err_role_sync_test();
  else if (test_name_is(name, "err_lost_slave")) err_lost_slave_test();
  else if (test_name_is(name, "err_egress_sync")) err_egress_sync_test();
  else if (test_name_is(name, "err_speed_sync")) err_speed_sync_test();
  else if (test_name_is(name, "err_capable_slave")) err_capable_slave_test();
  else if (test_name_is(name, "speed_change")) err_speed_change_test();
  else if (test_name_is(name, "eight_ports")) err_eight_ports_test();
  else found = 1'b0;
endtask

typedef omp_ts_ref_pkg::pdelay_model err_model_t;
typedef omp_ts_ref_pkg::port_setup err_setup_t;
typedef omp_ts_ref_pkg::ts_wide_t err_wide_t;

// Settings that configure_core writes
localparam int unsigned ErrWindow = 8;
localparam int unsigned ErrAllowedLost = 2;
localparam int unsigned ErrEgressTimeout = 64;
localparam longint unsigned ErrThreshNs = 100000;

localparam int unsigned ErrResponseTarget = 64;
localparam real ErrDelayTarget = 0.05;

// Message frames are logged at their last word, so the model runs this far
// behind the present
localparam longint ErrLogLag = 600;

// A check is compared only if its port saw no event this long before the
// first read, so that the arithmetic has answered, nor during the reads
localparam longint ErrQuietCycles = 800;

// A tick lies at most ErrTickWindow cycles before the offer of a Pdelay_Req
// that met an idle builder. A busy builder adds at most ErrOfferSlack.
localparam longint ErrTickWindow = 8;
localparam longint ErrOfferSlack = 48;

localparam logic [63:0] ErrScriptedClock = 64'h0A0B_0CFF_FE0D_0E2F;
localparam logic [15:0] ErrScriptedPort = 16'd5;
localparam logic [47:0] ErrScriptedMac = 48'h02_00_5E_AA_00_05;

// Register writes that the peer delay side sees from a cycle on
typedef enum int {
  ErrCtrlPort,
  ErrCtrlRxLatency,
  ErrCtrlTxLatency,
  ErrCtrlDomain,
  ErrCtrlTimeout
} err_ctrl_e;

typedef struct {
  longint cycle;
  err_ctrl_e kind;
  omp_ts_role_e role;
  omp_speed_e speed;
  int log_interval;
  logic [31:0] latency;
  logic [7:0] domain;
  int unsigned egress_timeout;
  bit changed;
} err_ctrl_t;

// Test set-up
int err_log_interval;
bit err_active[NumCores][NumPorts];
bit err_linked[NumCores][NumPorts];
int err_link[NumCores][NumPorts];
int err_dir_to[NumCores][NumPorts];
int err_peer_core[NumCores][NumPorts];
bit err_truth[NumCores][NumPorts];

// Model of each port, and where it stands in the port's events
err_model_t err_model[NumCores][NumPorts];
omp_ts_role_e err_model_role[NumCores][NumPorts];
omp_speed_e err_model_speed[NumCores][NumPorts];
logic [31:0] err_rx_latency[NumCores][NumPorts];
logic [31:0] err_tx_latency[NumCores][NumPorts];
int unsigned err_egress_ticks[NumCores][NumPorts];
int unsigned err_msg_next[NumCores][NumPorts];
int unsigned err_tx_next[NumCores][NumPorts];
int unsigned err_rx_next[NumCores][NumPorts];
err_ctrl_t err_ctrl_queue[NumCores][NumPorts][$];
err_ctrl_t err_ctrl_seen[NumCores][NumPorts][$];
longint err_last_event[NumCores][NumPorts];
longint err_advanced_to[NumCores][NumPorts];
ts_ptp_msg err_expect_resp[NumCores][NumPorts];
longint err_resp_trigger[NumCores][NumPorts];
ts_ptp_msg err_expect_fu[NumCores][NumPorts];
longint err_fu_trigger[NumCores][NumPorts];
longint err_timeout_low[NumCores][NumPorts];
longint err_timeout_high[NumCores][NumPorts];
longint err_req_offer[NumCores][NumPorts][$];
logic [15:0] err_done_seq[NumCores][NumPorts][$];
int unsigned err_irq_cleared_at[NumCores][NumPorts];
bit err_irq_unknown[NumCores][NumPorts];
int unsigned err_borderline[NumCores][NumPorts];
longint err_tick_offer[NumCores];
bit err_tick_known[NumCores];

// State at the last change of role or speed
bit err_change_pending[NumCores][NumPorts];
bit err_change_capable[NumCores][NumPorts];
int unsigned err_change_done[NumCores][NumPorts];
int unsigned err_change_count[NumCores][NumPorts];
int unsigned err_change_checks[NumCores][NumPorts];

// Registers read at the last check of each port
logic [31:0] err_seen_status[NumCores][NumPorts];
logic [31:0] err_seen_nrr[NumCores][NumPorts];
logic [31:0] err_seen_count[NumCores][NumPorts][NumCounters];

// Totals
int unsigned err_messages;
int unsigned err_message_errors;
int unsigned err_checkpoints;
int unsigned err_retries;
int unsigned err_resp_count;
int unsigned err_fu_count;
int unsigned err_resp_latency_max;
int unsigned err_fu_latency_max;
int unsigned err_replaced;
int unsigned err_truth_samples;
real err_delay_error_max;

// Set-up

function automatic longint err_interval_cycles();
  return longint'(CoreCfg.tick_cycles) << (16 + err_log_interval);
endfunction

function automatic longint err_random_delay_fs();
  return longint'($urandom_range(100_000, 1_000_000)) * 1000 + longint'($urandom_range(0, 999));
endfunction

// The harness's default of +100 and -100 ppm puts two cores 200.4 ppm
// apart once the periods are rounded to femtoseconds, beyond the ratio
// bound, so these tests run closer oscillators unless told otherwise
function automatic void err_oscillators();
  if (!$test$plusargs("PPM0=")) core_ppm[0] = 60.0;
  if (!$test$plusargs("PPM1=")) core_ppm[1] = -40.0;
  if (!$test$plusargs("PPM2=")) core_ppm[2] = 20.0;
endfunction

function automatic int err_join(input int c_a, input int p_a, input int c_b, input int p_b,
                                input longint delay_ab_fs, input longint delay_ba_fs);
  int l;
  l = link_connect(c_a, p_a, c_b, p_b, delay_ab_fs, delay_ba_fs);
  err_link[c_a][p_a] = l;
  err_link[c_b][p_b] = l;
  err_dir_to[c_a][p_a] = 1;
  err_dir_to[c_b][p_b] = 0;
  err_peer_core[c_a][p_a] = c_b;
  err_peer_core[c_b][p_b] = c_a;
  err_linked[c_a][p_a] = 1'b1;
  err_linked[c_b][p_b] = 1'b1;
  return l;
endfunction

function automatic void err_track(input int c, input int p);
  err_setup_t setup;
  setup = new(core_clock_id(c), p, port_mac(c, p), err_log_interval);
  setup.domain = cfg_domain[c];
  setup.window = ErrWindow;
  setup.allowed_lost = ErrAllowedLost;
  setup.delay_thresh_ns = ErrThreshNs;
  err_model[c][p] = new(setup);
  err_model_role[c][p] = RoleDisabled;
  err_model_speed[c][p] = Speed10G;
  err_egress_ticks[c][p] = ErrEgressTimeout;
  err_msg_next[c][p] = 0;
  err_tx_next[c][p] = 0;
  err_rx_next[c][p] = 0;
  err_last_event[c][p] = -NeverCycle;
  err_advanced_to[c][p] = -NeverCycle;
  err_expect_resp[c][p] = null;
  err_expect_fu[c][p] = null;
  err_timeout_low[c][p] = NeverCycle;
  err_timeout_high[c][p] = NeverCycle;
  err_irq_cleared_at[c][p] = 0;
  err_irq_unknown[c][p] = 1'b0;
  err_borderline[c][p] = 0;
  err_change_pending[c][p] = 1'b0;
  err_change_count[c][p] = 0;
  err_change_checks[c][p] = 0;
endfunction

// Write whose effect the peer delay side sees from the returned cycle on
task automatic err_write(input int c, input logic [15:0] addr, input logic [31:0] data,
                         output longint effect_cycle, output logic slverr);
  logic [31:0] rdata;
  int unsigned wait_states;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  effect_cycle = edge_count[c] + 2;
  apb_access_from(c, 1'b1, addr, data, rdata, slverr, wait_states);
  apb_busy[c] = 1'b0;
endtask

task automatic err_port_write(input int c, input int p, input omp_ts_role_e role,
                              input omp_speed_e speed, input bit refused,
                              output longint effect_cycle);
  err_ctrl_t ctrl;
  logic slverr;
  err_write(c, port_addr(p, PortCtrl), port_ctrl_value(role, speed, err_log_interval), effect_cycle,
            slverr);
  tb_check(slverr === refused, $sformatf(
           "core %0d port %0d: PORT_CTRL write of role %0d speed %0d answered PSLVERR %0b, expected %0b",
           c, p, role, speed, slverr, refused));
  if (slverr !== 1'b0) return;
  if (!err_active[c][p]) return;
  ctrl.cycle = effect_cycle;
  ctrl.kind = ErrCtrlPort;
  ctrl.role = role;
  ctrl.speed = speed;
  ctrl.log_interval = err_log_interval;
  ctrl.changed = 1'b0;
  err_ctrl_queue[c][p].push_back(ctrl);
endtask

task automatic err_latency_write(input int c, input int p, input logic [31:0] rx_latency,
                                 input logic [31:0] tx_latency);
  err_ctrl_t ctrl;
  longint effect_cycle;
  logic slverr;
  err_write(c, port_addr(p, PortRxLatency), rx_latency, effect_cycle, slverr);
  tb_check(slverr === 1'b0, $sformatf("core %0d port %0d: RX_LATENCY write refused", c, p));
  ctrl.cycle = effect_cycle;
  ctrl.kind = ErrCtrlRxLatency;
  ctrl.latency = rx_latency;
  if (err_active[c][p]) err_ctrl_queue[c][p].push_back(ctrl);
  err_write(c, port_addr(p, PortTxLatency), tx_latency, effect_cycle, slverr);
  tb_check(slverr === 1'b0, $sformatf("core %0d port %0d: TX_LATENCY write refused", c, p));
  ctrl.cycle = effect_cycle;
  ctrl.kind = ErrCtrlTxLatency;
  ctrl.latency = tx_latency;
  if (err_active[c][p]) err_ctrl_queue[c][p].push_back(ctrl);
endtask

task automatic err_domain_write(input int c, input logic [7:0] domain);
  err_ctrl_t ctrl;
  longint effect_cycle;
  logic slverr;
  err_write(c, RegCtrl, {13'd0, cfg_ptp_tc[c], domain, 8'd0}, effect_cycle, slverr);
  tb_check(slverr === 1'b0, $sformatf("core %0d: CTRL write refused", c));
  cfg_domain[c] = domain;
  ctrl.cycle = effect_cycle;
  ctrl.kind = ErrCtrlDomain;
  ctrl.domain = domain;
  for (int p = 0; p < NumPorts; p++) if (err_active[c][p]) err_ctrl_queue[c][p].push_back(ctrl);
endtask

task automatic err_timeout_write(input int c, input int unsigned ticks);
  err_ctrl_t ctrl;
  longint effect_cycle;
  logic slverr;
  err_write(c, RegPdCtrl, {16'd0, 8'(ticks), 4'(ErrAllowedLost), 4'(ErrWindow)}, effect_cycle, slverr);
  tb_check(slverr === 1'b0, $sformatf("core %0d: PD_CTRL write refused", c));
  ctrl.cycle = effect_cycle;
  ctrl.kind = ErrCtrlTimeout;
  ctrl.egress_timeout = ticks;
  for (int p = 0; p < NumPorts; p++) if (err_active[c][p]) err_ctrl_queue[c][p].push_back(ctrl);
endtask

task automatic err_port_setup(input int c, input int p, input omp_ts_role_e role) ;
  logic [47:0] mac;
  omp_speed_e speed;
  longint effect_cycle;
  mac = port_mac(c, p);
  speed = port_speed[c][p];
  apb_write(c, port_addr(p, PortMacHi), {16'd0, mac[47:32]});
  apb_write(c, port_addr(p, PortMacLo), mac[31:0]);
  set_latency_model(c, p, speed);
  apb_write(c, port_addr(p, PortRxLatency), cfg_rx_latency[c][p]);
  apb_write(c, port_addr(p, PortTxLatency), cfg_tx_latency[c][p]);
  err_rx_latency[c][p] = cfg_rx_latency[c][p];
  err_tx_latency[c][p] = cfg_tx_latency[c][p];
  err_port_write(c, p, role, speed, 1'b0, effect_cycle);
endtask

// Domain 0, PTP class 6, window 8, two lost exchanges allowed, 64 ticks of
// egress time-out and a threshold of 100 us, then the tracked ports
task automatic err_configure_core(input int c);
  logic [31:0] enable;
  configure_core(c);
  enable = '0;
  for (int p = 0; p < NumPorts; p++) begin
    if (!err_active[c][p]) continue;
    err_track(c, p);
    enable[p] = 1'b1;
  end
  apb_write(c, RegIrqEnable, enable);

  // A linked port left Disabled still has the latencies of its PCS
  for (int p = 0; p < NumPorts; p++) begin
    if (!err_linked[c][p] || err_active[c][p]) continue;
    set_latency_model(c, p, port_speed[c][p]);
    apb_write(c, port_addr(p, PortRxLatency), cfg_rx_latency[c][p]);
    apb_write(c, port_addr(p, PortTxLatency), cfg_tx_latency[c][p]);
  end
  for (int p = 0; p < NumPorts; p++) if (err_active[c][p]) err_port_setup(c, p, RoleMaster);
endtask

task automatic err_bring_up();
  harness_start();
  for (int c = 0; c < num_cores; c++) err_tick_known[c] = 1'b0;
  for (int c = 0; c < num_cores; c++) begin
    fork
      automatic int core = c;
      err_configure_core(core);
    join_none
  end
  wait fork;
endtask

// Two cores joined on port 0, both ports running peer delay
task automatic err_pair_bring_up(input int log_interval);
  err_log_interval = log_interval;
  num_cores = 2;
  void'(err_join(0, 0, 1, 0, err_random_delay_fs(), err_random_delay_fs()));
  err_active[0][0] = 1'b1;
  err_active[1][0] = 1'b1;
  err_truth[0][0] = 1'b1;
  err_truth[1][0] = 1'b1;
  err_bring_up();
endtask

// Events of one port in the order the core sees them: register writes from
// their effect cycle, a responder's time-out, a record at its release, an
// egress stamp at its return and a message at its offer

function automatic longint err_next_msg(input int c, input int p);
  if (err_msg_next[c][p] >= msg_log[c][p].size()) return NeverCycle;
  return msg_log[c][p][err_msg_next[c][p]].offer_cycle;
endfunction

function automatic longint err_next_tx(input int c, input int p);
  if (err_tx_next[c][p] >= tx_frames[c][p].size()) return NeverCycle;
  return tx_frames[c][p][err_tx_next[c][p]].end_cycle + TxStampCycles;
endfunction

function automatic longint err_next_rx(input int c, input int p);
  if (err_rx_next[c][p] >= rx_frames[c][p].size()) return NeverCycle;
  return rx_frames[c][p][err_rx_next[c][p]].end_cycle + RxReleaseCycles;
endfunction

function automatic longint err_next_ctrl(input int c, input int p);
  if (err_ctrl_queue[c][p].size() == 0) return NeverCycle;
  return err_ctrl_queue[c][p][0].cycle;
endfunction

function automatic longint err_next_event(input int c, input int p);
  longint next;
  next = err_next_msg(c, p);
  if (err_next_tx(c, p) < next) next = err_next_tx(c, p);
  if (err_next_rx(c, p) < next) next = err_next_rx(c, p);
  return next;
endfunction

function automatic longint err_next_any(input int c, input int p);
  longint next;
  next = err_next_event(c, p);
  if (err_next_ctrl(c, p) < next) next = err_next_ctrl(c, p);
  if (err_timeout_high[c][p] < next) next = err_timeout_high[c][p];
  return next;
endfunction

function automatic void err_note_borderline(input int c, input int p, input longint cycle,
                                            input string what);
  err_borderline[c][p]++;
  $display("core %0d port %0d cycle %0d: %s meets another event, so their order is not known",
           c, p, cycle, what);
endfunction

// A frame of the port on the wire while a setting changed
function automatic bit err_in_flight(input int c, input int p, input longint cycle);
  for (int i = 0; i < rx_frames[c][p].size(); i++) begin
    if (rx_frames[c][p][i].end_cycle + RxReleaseCycles < cycle - 1) continue;
    if (rx_frames[c][p][i].start_cycle <= cycle + 1) return 1'b1;
  end
  for (int i = 0; i < tx_frames[c][p].size(); i++) begin
    if (tx_frames[c][p][i].end_cycle + TxStampCycles < cycle - 1) continue;
    if (tx_frames[c][p][i].start_cycle <= cycle + 1) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void err_message_check(input int c, input int p, input ts_ptp_msg expected,
                                          input ts_frame frame);
  string difference;
  err_messages++;
  tb_check_count++;
  difference = omp_ts_ref_pkg::compare_messages(expected, frame.ptp, frame.bytes);
  if (difference == "") return;
  err_message_errors++;
  if (err_message_errors <= ReportLimit) begin
    tb_fail($sformatf("core %0d port %0d: %s offered in cycle %0d differs (seen/expected):%s", c, p,
                      frame.ptp.describe(), frame.offer_cycle, difference));
  end else begin
    tb_error_count++;
  end
endfunction

function automatic omp_ts_stamp_t err_frame_stamp(input int c, input int p, input ts_frame frame);
  return omp_ts_ref_pkg::frame_stamp(clock_model[c], frame, (frame.dir == DirTx) ?
                                     err_tx_latency[c][p] : err_rx_latency[c][p]);
endfunction

function automatic bit err_tap_frame(input ts_frame frame, input logic [7:0] domain);
  if (frame.ptp == null || !frame.sfd_ok || frame.error_end || frame.bytes.size() < 19) return 1'b0;
  return frame.ptp.major_sdo_id == MajorSdoId && frame.ptp.version == VersionPtp &&
      frame.ptp.domain == domain;
endfunction

// The earliest phase of an offered Pdelay_Req stands for the core's ticks
function automatic void err_note_offer(input int c, input longint offer_cycle);
  longint delta;
  if (!err_tick_known[c]) begin
    err_tick_offer[c] = offer_cycle;
    err_tick_known[c] = 1'b1;
    return;
  end
  delta = offer_cycle - err_tick_offer[c];
  delta = delta - floor_div(delta, CoreCfg.tick_cycles) * CoreCfg.tick_cycles;
  if (delta > CoreCfg.tick_cycles - 200) err_tick_offer[c] = offer_cycle;
endfunction

// Offer-aligned cycle of tick k, which lies up to ErrTickWindow cycles before
function automatic longint err_aligned(input int c, input longint k);
  return err_tick_offer[c] + k * CoreCfg.tick_cycles;
endfunction

// Index of the first tick that certainly comes after a cycle, and whether
// the one before may come after it too
function automatic longint err_tick_after(input int c, input longint cycle, output bit unsure);
  longint k;
  k = floor_div(cycle + ErrTickWindow - err_tick_offer[c], CoreCfg.tick_cycles) + 1;
  unsure = err_aligned(c, k - 1) - 1 > cycle;
  return k;
endfunction

// The responder gives up at the EGRESS_TIMEOUT-th tick after the builder
// took its Pdelay_Resp
function automatic void err_arm_timeout(input int c, input int p, input longint take_cycle);
  longint k;
  bit unsure;
  err_timeout_low[c][p] = NeverCycle;
  err_timeout_high[c][p] = NeverCycle;
  if (!err_tick_known[c] || !err_model[c][p].response_slot_open) return;
  k = err_tick_after(c, take_cycle, unsure) + longint'(err_egress_ticks[c][p]) - 1;
  err_timeout_low[c][p] = err_aligned(c, unsure ? k - 1 : k) - ErrTickWindow;
  err_timeout_high[c][p] = err_aligned(c, k) - 1;
endfunction

// A change of role or speed ends every exchange of the port
function automatic void err_abandon(input int c, input int p, input longint cycle);
  err_model_t model;
  model = err_model[c][p];
  if (err_expect_resp[c][p] != null || err_expect_fu[c][p] != null) begin
    err_note_borderline(c, p, cycle, "a change with a response still to be offered");
  end
  err_change_capable[c][p] = model.as_capable;
  model.open = 1'b0;
  model.complete = 1'b0;
  model.multiple = 1'b0;
  model.have_t1 = 1'b0;
  model.have_resp = 1'b0;
  model.response_open = 1'b0;
  model.request_slot_open = 1'b0;
  model.response_slot_open = 1'b0;
  model.window_t3.delete();
  model.window_t4.delete();
  model.lost_low = 0;
  model.lost_high = 0;
  model.nrr_valid = 1'b0;
  model.nrr = 0;
  model.delay_valid = 1'b0;
  model.mean_link_delay = 0;
  model.set_as_capable(1'b0);
  err_expect_resp[c][p] = null;
  err_expect_fu[c][p] = null;
  err_timeout_low[c][p] = NeverCycle;
  err_timeout_high[c][p] = NeverCycle;
  err_change_done[c][p] = model.exchanges_done;
  err_change_pending[c][p] = 1'b1;
  err_change_count[c][p]++;
endfunction

function automatic void err_apply_ctrl(input int c, input int p, input err_ctrl_t ctrl);
  err_model_t model;
  bit near;
  model = err_model[c][p];
  near = err_last_event[c][p] >= ctrl.cycle - 2 || err_next_event(c, p) <= ctrl.cycle + 1;
  case (ctrl.kind)
    ErrCtrlPort: begin
      ctrl.changed = ctrl.role != err_model_role[c][p] || ctrl.speed != err_model_speed[c][p];
      if (ctrl.changed) begin
        if (near) err_note_borderline(c, p, ctrl.cycle, "a change of role or speed");
        err_abandon(c, p, ctrl.cycle);
      end
      err_model_role[c][p] = ctrl.role;
      err_model_speed[c][p] = ctrl.speed;
      model.setup.log_pdelay_interval = ctrl.log_interval;
      err_ctrl_seen[c][p].push_back(ctrl);
    end
    ErrCtrlRxLatency, ErrCtrlTxLatency: begin
      if (err_in_flight(c, p, ctrl.cycle)) err_note_borderline(c, p, ctrl.cycle, "a latency write");
      if (ctrl.kind == ErrCtrlRxLatency) err_rx_latency[c][p] = ctrl.latency;
      else err_tx_latency[c][p] = ctrl.latency;
    end
    ErrCtrlDomain: begin
      if (err_in_flight(c, p, ctrl.cycle)) err_note_borderline(c, p, ctrl.cycle, "a domain write");
      model.setup.domain = ctrl.domain;
    end
    default: err_egress_ticks[c][p] = ctrl.egress_timeout;
  endcase
  err_last_event[c][p] = ctrl.cycle;
endfunction

function automatic void err_apply_timeout(input int c, input int p);
  err_model_t model;
  model = err_model[c][p];
  if (model.response_slot_open) begin
    if (err_last_event[c][p] >= err_timeout_low[c][p]) model.maybe_count(CntPdEgressTimeout);
    else model.count(CntPdEgressTimeout);
    model.response_slot_open = 1'b0;
    model.response_open = 1'b0;
  end
  err_last_event[c][p] = err_timeout_high[c][p];
  err_timeout_low[c][p] = NeverCycle;
  err_timeout_high[c][p] = NeverCycle;
endfunction

function automatic void err_apply_msg(input int c, input int p, input ts_frame frame);
  err_model_t model;
  ts_ptp_msg expected;
  int unsigned latency;
  model = err_model[c][p];
  if (frame.ptp == null) begin
    tb_fail($sformatf("core %0d port %0d: message frame that is no gPTP frame: %s", c, p,
                      bytes_hex(frame.bytes)));
    return;
  end
  model.sent(frame.ptp.msg_type);
  case (frame.ptp.msg_type)
    MsgPdelayReq: begin
      tb_check(err_model_role[c][p] != RoleDisabled, $sformatf(
               "core %0d port %0d: Pdelay_Req %0d offered in cycle %0d while Disabled", c, p,
               frame.ptp.seq_id, frame.offer_cycle));
      expected = model.start_exchange();
      err_message_check(c, p, expected, frame);
      err_note_offer(c, frame.offer_cycle);
      err_req_offer[c][p].push_back(frame.offer_cycle);
    end
    MsgPdelayResp: begin
      if (err_expect_resp[c][p] == null) begin
        tb_fail($sformatf("core %0d port %0d: Pdelay_Resp %0d offered in cycle %0d with no request to answer",
                          c, p, frame.ptp.seq_id, frame.offer_cycle));
        return;
      end
      err_message_check(c, p, err_expect_resp[c][p], frame);
      latency = int'(frame.offer_cycle - err_resp_trigger[c][p]);
      err_resp_count++;
      if (latency > err_resp_latency_max) err_resp_latency_max = latency;
      tb_check(latency <= ErrResponseTarget, $sformatf(
               "core %0d port %0d: Pdelay_Resp %0d offered %0d cycles after its record", c, p,
               frame.ptp.seq_id, latency));
      err_expect_resp[c][p] = null;
      err_arm_timeout(c, p, frame.offer_cycle - 1);
    end
    MsgPdelayRespFollowUp: begin
      if (err_expect_fu[c][p] == null) begin
        tb_fail($sformatf(
                "core %0d port %0d: Pdelay_Resp_Follow_Up %0d offered in cycle %0d with no stamp back",
                c, p, frame.ptp.seq_id, frame.offer_cycle));
        return;
      end
      err_message_check(c, p, err_expect_fu[c][p], frame);
      latency = int'(frame.offer_cycle - err_fu_trigger[c][p]);
      err_fu_count++;
      if (latency > err_fu_latency_max) err_fu_latency_max = latency;
      tb_check(latency <= ErrResponseTarget, $sformatf(
               "core %0d port %0d: Pdelay_Resp_Follow_Up %0d offered %0d cycles after its stamp", c,
               p, frame.ptp.seq_id, latency));
      err_expect_fu[c][p] = null;
    end
    default: begin
      tb_fail($sformatf("core %0d port %0d: unexpected message %s", c, p, frame.ptp.describe()));
    end
  endcase
endfunction

function automatic void err_apply_tx(input int c, input int p, input ts_frame frame,
                                     input longint cycle);
  err_model_t model;
  ts_ptp_msg follow_up;
  logic [3:0] kind;
  model = err_model[c][p];
  if (!err_tap_frame(frame, model.setup.domain)) return;
  kind = frame.ptp.msg_type;
  if (kind != MsgPdelayReq && kind != MsgPdelayResp && kind != MsgSync) return;
  if (kind == MsgPdelayResp && err_timeout_low[c][p] <= cycle) begin
    err_note_borderline(c, p, cycle, "an egress stamp near the responder's time-out");
  end
  follow_up = model.transmitted(kind, frame.ptp.seq_id, err_frame_stamp(c, p, frame));
  if (kind == MsgPdelayResp && !model.response_slot_open) begin
    err_timeout_low[c][p] = NeverCycle;
    err_timeout_high[c][p] = NeverCycle;
  end
  if (follow_up == null) return;
  if (err_expect_fu[c][p] != null) begin
    tb_fail($sformatf("core %0d port %0d: no Pdelay_Resp_Follow_Up for %0d before the next stamp",
                      c, p, err_expect_fu[c][p].seq_id));
  end
  err_expect_fu[c][p] = follow_up;
  err_fu_trigger[c][p] = cycle;
endfunction

function automatic void err_apply_rx(input int c, input int p, input ts_frame frame,
                                     input longint cycle);
  err_model_t model;
  omp_ts_ref_pkg::rx_verdict_e verdict;
  int unsigned done_before;
  model = err_model[c][p];
  verdict = omp_ts_ref_pkg::judge_frame(frame, model.setup.domain);
  model.tap_verdict(verdict, (frame.ptp == null) ? 4'h0 : frame.ptp.msg_type);
  if (verdict != omp_ts_ref_pkg::RxRecord) return;
  case (frame.ptp.msg_type)
    MsgPdelayReq: begin
      if (err_model_role[c][p] == RoleDisabled) return;

      // A newer request ends the response in progress without a time-out,
      // unless the time-out's tick may have come first
      if (err_timeout_low[c][p] <= cycle && model.response_slot_open) begin
        model.maybe_count(CntPdEgressTimeout);
      end
      if (err_expect_resp[c][p] != null) err_replaced++;
      err_expect_resp[c][p] = model.receive_request(frame.ptp, err_frame_stamp(c, p, frame));
      err_resp_trigger[c][p] = cycle;
      err_timeout_low[c][p] = NeverCycle;
      err_timeout_high[c][p] = NeverCycle;
    end
    MsgPdelayResp: begin
      if (err_model_role[c][p] == RoleDisabled) model.maybe_count(CntPdNoMatch);
      else model.receive_response(frame.ptp, err_frame_stamp(c, p, frame));
    end
    MsgPdelayRespFollowUp: begin
      if (err_model_role[c][p] == RoleDisabled) begin
        model.maybe_count(CntPdNoMatch);
      end else begin
        done_before = model.exchanges_done;
        model.receive_follow_up(frame.ptp);
        if (model.exchanges_done != done_before) err_done_seq[c][p].push_back(model.open_seq);
      end
    end
    default: ;
  endcase
endfunction

// Applies every event of a port before a cycle
function automatic void err_advance(input int c, input int p, input longint before_cycle);
  forever begin
    longint next_ctrl;
    longint next_timeout;
    longint next_rx;
    longint next_tx;
    longint next_msg;
    next_ctrl = err_next_ctrl(c, p);
    next_timeout = err_timeout_high[c][p];
    next_rx = err_next_rx(c, p);
    next_tx = err_next_tx(c, p);
    next_msg = err_next_msg(c, p);
    if (next_ctrl < before_cycle && next_ctrl <= next_timeout && next_ctrl <= next_rx &&
        next_ctrl <= next_tx && next_ctrl <= next_msg) begin
      err_apply_ctrl(c, p, err_ctrl_queue[c][p].pop_front());
    end else if (next_timeout < before_cycle && next_timeout <= next_rx && next_timeout <= next_tx &&
                 next_timeout <= next_msg) begin
      err_apply_timeout(c, p);
    end else if (next_rx < before_cycle && next_rx <= next_tx && next_rx <= next_msg) begin
      err_apply_rx(c, p, rx_frames[c][p][err_rx_next[c][p]], next_rx);
      err_rx_next[c][p]++;
      err_last_event[c][p] = next_rx;
    end else if (next_tx < before_cycle && next_tx <= next_msg) begin
      err_apply_tx(c, p, tx_frames[c][p][err_tx_next[c][p]], next_tx);
      err_tx_next[c][p]++;
      err_last_event[c][p] = next_tx;
    end else if (next_msg < before_cycle) begin
      err_apply_msg(c, p, msg_log[c][p][err_msg_next[c][p]]);
      err_msg_next[c][p]++;
      err_last_event[c][p] = next_msg;
    end else begin
      break;
    end
  end
  if (before_cycle > err_advanced_to[c][p]) err_advanced_to[c][p] = before_cycle;
endfunction

// Registers against the model

function automatic void err_measure_truth(input int c, input int p, input logic [39:0] delay_word);
  int peer;
  int link;
  real rate_peer;
  real true_delay;
  real error;
  if (!err_truth[c][p] || !err_model[c][p].nrr_valid || !err_model[c][p].delay_valid) return;
  peer = err_peer_core[c][p];
  link = err_link[c][p];
  rate_peer = omp_ts_ref_pkg::clock_rate(LocalIncReset, clock_model[peer].period_fs);
  true_delay = real'(links[link].delay_fs[0] + links[link].delay_fs[1]) / 2.0e6 * rate_peer;
  error = real'($signed(delay_word)) / 65536.0 - true_delay;
  if (error < 0) error = -error;
  err_truth_samples++;
  if (error > err_delay_error_max) err_delay_error_max = error;
  tb_check(error <= ErrDelayTarget, $sformatf(
           "core %0d port %0d: LINK_DELAY %0.6f ns is %0.6f ns off the true %0.6f ns", c, p,
           real'($signed(delay_word)) / 65536.0, error, true_delay));
endfunction

task automatic err_checkpoint_once(input int c, input int p, output bit compared);
  err_model_t model;
  logic [31:0] status;
  logic [31:0] expected_status;
  logic [31:0] nrr_word;
  logic [31:0] delay_low;
  logic [31:0] delay_high;
  logic [39:0] delay_word;
  logic [31:0] counters[NumCounters];
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  logic irq_pin;
  longint first_cycle;
  longint last_cycle;
  bit irq_expected;
  string where;

  // Reads
  first_cycle = edge_count[c];
  reg_read(c, port_addr(p, PortPdStatus), status);
  reg_read(c, port_addr(p, PortNrr), nrr_word);
  reg_read(c, port_addr(p, PortLinkDelayLo), delay_low);
  reg_read(c, port_addr(p, PortLinkDelayHi), delay_high);
  for (int k = 0; k < NumCounters; k++) reg_read(c, counter_addr(p, ts_counter_e'(k)), counters[k]);
  reg_read(c, RegIrqEnable, irq_enable);
  reg_read(c, RegIrqStatus, irq_status);
  irq_pin = irq[c];
  if (irq_status[p]) apb_write(c, RegIrqStatus, 32'(1) << p);
  last_cycle = edge_count[c];
  delay_word = {delay_high[7:0], delay_low};
  err_seen_status[c][p] = status;
  err_seen_nrr[c][p] = nrr_word;
  for (int k = 0; k < NumCounters; k++) err_seen_count[c][p][k] = counters[k];

  // Model up to the first read
  wait_cycles(c, ErrLogLag);
  err_advance(c, p, first_cycle);
  model = err_model[c][p];
  compared = 1'b0;
  if (err_last_event[c][p] > first_cycle - ErrQuietCycles || err_next_any(c, p) <= last_cycle) begin
    err_irq_unknown[c][p] = 1'b1;
    return;
  end
  compared = 1'b1;
  err_checkpoints++;
  where = $sformatf("core %0d port %0d cycle %0d", c, p, first_cycle);

  // Status and results
  expected_status = model.status_low();
  tb_check(status[2:0] == expected_status[2:0], $sformatf(
           "%s: PD_STATUS flags %03b, expected %03b (delay valid, NRR valid, asCapable)", where,
           status[2:0], expected_status[2:0]));
  tb_check(status[15:3] == '0, $sformatf("%s: PD_STATUS 0x%08h has reserved bits set", where, status));
  tb_check(status[31:16] >= model.lost_low && status[31:16] <= model.lost_high, $sformatf(
           "%s: PD_STATUS lost count %0d, expected %0d to %0d", where, status[31:16],
           model.lost_low, model.lost_high));
  if (model.nrr_valid) begin
    tb_check($signed(nrr_word) == model.nrr, $sformatf("%s: NRR %0d, expected %0d", where,
                                                       $signed(nrr_word), model.nrr));
  end else begin
    tb_check(nrr_word == 32'd0, $sformatf("%s: NRR %0d while the ratio is 1", where,
                                          $signed(nrr_word)));
  end
  if (model.delay_valid) begin
    tb_check(delay_word == model.delay_word(), $sformatf(
             "%s: LINK_DELAY %0d (%0.6f ns), expected %0d from t1 %s t2 %s t3 %s t4 %s NRR %0d",
             where, $signed(delay_word), real'($signed(delay_word)) / 65536.0,
             $signed(model.delay_word()), omp_ts_ref_pkg::units_text(model.last_t1),
             omp_ts_ref_pkg::units_text(model.last_t2), omp_ts_ref_pkg::units_text(model.last_t3),
             omp_ts_ref_pkg::units_text(model.last_t4), model.nrr));
    err_measure_truth(c, p, delay_word);
  end

  // Counters
  for (int k = 0; k < NumCounters; k++) begin
    tb_check(counters[k] >= model.counters_low[k] && counters[k] <= model.counters_high[k],
             $sformatf("%s: %s reads %0d, expected %0d to %0d", where,
                       omp_ts_ref_pkg::counter_name(ts_counter_e'(k)), counters[k],
                       model.counters_low[k], model.counters_high[k]));
  end

  // Right after a change of role or speed, before any exchange completes
  if (err_change_pending[c][p] && model.exchanges_done == err_change_done[c][p]) begin
    tb_check(status[2:0] == 3'b000 && nrr_word == 32'd0, $sformatf(
             "%s: PD_STATUS flags %03b and NRR %0d after a change of role or speed", where,
             status[2:0], $signed(nrr_word)));
    if (err_change_capable[c][p] && !err_irq_unknown[c][p]) begin
      tb_check(irq_status[p], $sformatf("%s: asCapable fell at the change, IRQ_STATUS bit %0d is clear",
                                        where, p));
    end
    err_change_checks[c][p]++;
  end
  err_change_pending[c][p] = 1'b0;

  // Interrupt
  if (!err_irq_unknown[c][p]) begin
    irq_expected = model.as_capable_changes > err_irq_cleared_at[c][p];
    tb_check(irq_status[p] == irq_expected, $sformatf(
             "%s: IRQ_STATUS bit %0d is %0b, expected %0b (%0d asCapable changes, %0d before the last clear)",
             where, p, irq_status[p], irq_expected, model.as_capable_changes,
             err_irq_cleared_at[c][p]));
  end
  tb_check(irq_pin === ((irq_status & irq_enable) != 0), $sformatf(
           "%s: irq_o %0b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h", where, irq_pin, irq_status,
           irq_enable));
  err_irq_cleared_at[c][p] = model.as_capable_changes;
  err_irq_unknown[c][p] = 1'b0;
endtask

// A check of a port, tried again later while the port is busy
task automatic err_checkpoint(input int c, input int p);
  bit compared;
  compared = 1'b0;
  for (int i = 0; i < 8 && !compared; i++) begin
    if (i != 0) begin
      err_retries++;
      wait_cycles(c, $urandom_range(300, 1500));
    end
    err_checkpoint_once(c, p, compared);
  end
  tb_check(compared, $sformatf("core %0d port %0d: no quiet moment for a check in eight tries", c, p));
endtask

// Waits for a moment span_us long that is clear of the port's exchanges in
// both directions, as the last ones place them
task automatic err_wait_quiet(input int c, input int p, input real span_us);
  longint bases[$];
  longint interval_fs;
  longint start;
  longint span;
  longint before_fs;
  longint after_fs;
  interval_fs = err_interval_cycles() * clock_model[c].period_fs;
  span = longint'(span_us * 1.0e9);
  before_fs = 1_000_000_000;
  after_fs = (port_speed[c][p] == Speed1G) ? 64'sd9_000_000_000 : 64'sd7_000_000_000;
  for (int i = tx_frames[c][p].size() - 1; i >= 0; i--) begin
    if (tx_frames[c][p][i].is_type(MsgPdelayReq)) begin
      bases.push_back(tx_frames[c][p][i].medium_fs);
      break;
    end
  end
  for (int i = rx_frames[c][p].size() - 1; i >= 0; i--) begin
    if (rx_frames[c][p][i].is_type(MsgPdelayReq)) begin
      bases.push_back(rx_frames[c][p][i].medium_fs);
      break;
    end
  end
  start = now_fs();
  for (int round = 0; round < 8; round++) begin
    bit moved;
    moved = 1'b0;
    foreach (bases[i]) begin
      longint m;
      m = floor_div(start - bases[i], interval_fs);
      for (longint k = m - 1; k <= m + 2; k++) begin
        longint from_fs;
        longint to_fs;
        from_fs = bases[i] + k * interval_fs - before_fs;
        to_fs = bases[i] + k * interval_fs + after_fs;
        if (start < to_fs && start + span > from_fs) begin
          start = to_fs;
          moved = 1'b1;
        end
      end
    end
    if (!moved) break;
  end
  wait_until_fs(start);
endtask

task automatic err_check_all();
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!err_active[c][p]) continue;
      if (err_linked[c][p] && err_log_interval >= -14) err_wait_quiet(c, p, 1.0);
      err_checkpoint(c, p);
    end
  end
endtask

task automatic err_run_intervals(input int unsigned count);
  wait_until_edge(0, edge_count[0] + longint'(count) * err_interval_cycles());
endtask

// Schedule of the Pdelay_Req offers: the first tick after a change that
// leaves the port running, then every interval, and none while Disabled
function automatic void err_check_schedule(input int c, input int p);
  err_ctrl_t starts[$];
  longint interval;
  longint upto;
  int offer;
  int unsigned runs;
  int unsigned offers;
  for (int i = 0; i < err_ctrl_seen[c][p].size(); i++) begin
    if (err_ctrl_seen[c][p][i].changed) starts.push_back(err_ctrl_seen[c][p][i]);
  end
  upto = err_advanced_to[c][p];
  offer = 0;
  runs = 0;
  offers = 0;
  tb_check(err_tick_known[c] || err_req_offer[c][p].size() == 0, $sformatf(
           "core %0d port %0d: no tick found", c, p));
  if (!err_tick_known[c]) return;
  foreach (starts[s]) begin
    longint from;
    longint to;
    longint k;
    longint next_aligned;
    bit unsure;
    int count;
    from = starts[s].cycle;
    to = (s + 1 < starts.size()) ? starts[s+1].cycle : upto;
    interval = longint'(CoreCfg.tick_cycles) << (16 + starts[s].log_interval);
    while (offer < err_req_offer[c][p].size() && err_req_offer[c][p][offer] < from + 2) offer++;
    count = 0;
    if (starts[s].role == RoleDisabled) begin
      while (offer < err_req_offer[c][p].size() && err_req_offer[c][p][offer] < to + 2) begin
        count++;
        offer++;
      end
      tb_check(count == 0, $sformatf("core %0d port %0d: %0d Pdelay_Req offered while Disabled from cycle %0d",
                                     c, p, count, from));
      runs++;
      continue;
    end

    // First exchange at the first tick after the change
    k = err_tick_after(c, from, unsure);
    next_aligned = err_aligned(c, unsure ? k - 1 : k);
    while (offer < err_req_offer[c][p].size() && err_req_offer[c][p][offer] < to + 2) begin
      longint seen;
      seen = err_req_offer[c][p][offer];
      if (count == 0 && unsure && seen >= err_aligned(c, k)) next_aligned = err_aligned(c, k);
      tb_check(seen >= next_aligned && seen <= next_aligned + ErrOfferSlack, $sformatf(
               "core %0d port %0d: Pdelay_Req %0d of the run from cycle %0d offered in cycle %0d, expected %0d to %0d",
               c, p, count, from, seen, next_aligned, next_aligned + ErrOfferSlack));
      next_aligned = next_aligned + interval;
      count++;
      offer++;
    end
    tb_check(next_aligned >= to - ErrTickWindow || next_aligned > upto - ErrOfferSlack, $sformatf(
             "core %0d port %0d: no Pdelay_Req near cycle %0d in the run from cycle %0d to %0d", c,
             p, next_aligned, from, to));
    runs++;
    offers += count;
  end
  $display("core %0d port %0d: %0d Pdelay_Req in %0d runs on the ticks", c, p, offers, runs);
endfunction

// Every port up to the present, with its summary
task automatic err_finish();
  for (int c = 0; c < num_cores; c++) wait_cycles(c, ErrLogLag);
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      err_model_t model;
      if (!err_active[c][p]) continue;
      err_advance(c, p, edge_count[c] - ErrLogLag);
      model = err_model[c][p];
      $display("core %0d port %0d: %0d exchanges started, %0d complete, asCapable %0b, %0d changes, lost %0d to %0d, %0d changes of role or speed",
               c, p, model.exchanges_started, model.exchanges_done, model.as_capable,
               model.as_capable_changes, model.counters_low[CntPdLost],
               model.counters_high[CntPdLost], err_change_count[c][p]);
      tb_check(model.unclear_events == 0, $sformatf(
               "core %0d port %0d: %0d events that the model could not place", c, p,
               model.unclear_events));
      tb_check(err_borderline[c][p] == 0, $sformatf(
               "core %0d port %0d: %0d events too close to a register write to order", c, p,
               err_borderline[c][p]));
      err_check_schedule(c, p);
    end
  end
  $display("peer delay: %0d messages checked, %0d differ; %0d checks compared, %0d tried again; %0d responses replaced",
           err_messages, err_message_errors, err_checkpoints, err_retries, err_replaced);
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (err_active[c][p] && err_change_checks[c][p] != 0) begin
        $display("core %0d port %0d: state right after a change compared %0d times", c, p,
                 err_change_checks[c][p]);
      end
    end
  end
  tb_check(err_messages != 0, "no message was checked");
  tb_check(err_checkpoints != 0, "no check was compared");
  if (err_resp_count != 0) begin
    measure("err_resp_latency", real'(err_resp_latency_max), "cycles", real'(ErrResponseTarget));
  end
  if (err_fu_count != 0) begin
    measure("err_resp_fu_latency", real'(err_fu_latency_max), "cycles", real'(ErrResponseTarget));
  end
endtask

// Scripted frames

function automatic ts_ptp_msg err_message(input logic [3:0] kind, input logic [15:0] seq_id);
  ts_ptp_msg message;
  message = new();
  message.set_type(omp_ts_msg_e'(kind));
  message.src_mac = ErrScriptedMac;
  message.source_clock = ErrScriptedClock;
  message.source_port = ErrScriptedPort;
  message.seq_id = seq_id;
  message.log_interval = (kind == MsgPdelayReq) ? 8'(err_log_interval) : 8'sh7F;
  return message;
endfunction

// Frame of a given size without FCS, with messageLength set unless negative
function automatic void err_raw(input ts_ptp_msg message, input int total, input int length_field,
                                ref byte unsigned bytes[$]);
  message.encode(bytes);
  while (bytes.size() < total) bytes.push_back(8'd0);
  while (bytes.size() > total) void'(bytes.pop_back());
  if (length_field >= 0 && bytes.size() >= 18) begin
    bytes[16] = 8'(length_field >> 8);
    bytes[17] = 8'(length_field);
  end
endfunction

// Sends bytes toward a port over its link. The FCS is added, or added and
// spoiled.
function automatic void err_send(input int c, input int p, input byte unsigned bytes[$],
                                 input bit bad_fcs = 1'b0);
  byte unsigned frame[$];
  frame = bytes;
  append_fcs(frame);
  if (bad_fcs) frame[frame.size()-1] ^= 8'hA5;
  links[err_link[c][p]].inject(err_dir_to[c][p], frame, 1'b0);
endfunction

function automatic void err_send_message(input int c, input int p, input ts_ptp_msg message);
  byte unsigned bytes[$];
  message.encode(bytes);
  while (bytes.size() < MinFrameBytes) bytes.push_back(8'd0);
  err_send(c, p, bytes);
endfunction

// Waits for the next Pdelay_Req of a port on its transmit XGMII, and
// returns at the falling edge of the cycle after its /T/
task automatic err_wait_request(input int c, input int p, output ts_frame frame);
  int index;
  index = tx_frames[c][p].size();
  frame = null;
  while (frame == null) begin
    wait_negedge(c);
    while (index < tx_frames[c][p].size() && frame == null) begin
      if (tx_frames[c][p][index].is_type(MsgPdelayReq) && tx_frames[c][p][index].sfd_ok) begin
        frame = tx_frames[c][p][index];
      end
      index++;
    end
  end
endtask

// Waits for a frame of a type from the peer on a port's receive XGMII
task automatic err_wait_arrival(input int c, input int p, input logic [3:0] kind,
                                output ts_frame frame);
  int index;
  index = rx_frames[c][p].size();
  frame = null;
  while (frame == null) begin
    wait_negedge(c);
    while (index < rx_frames[c][p].size() && frame == null) begin
      if (rx_frames[c][p][index].is_type(omp_ts_msg_e'(kind)) && rx_frames[c][p][index].fcs_ok &&
          rx_frames[c][p][index].sfd_ok &&
          rx_frames[c][p][index].ptp.source_clock == core_clock_id(err_peer_core[c][p])) begin
        frame = rx_frames[c][p][index];
      end
      index++;
    end
  end
endtask

// Messages of a port's stream answering a requester, from a cycle on
function automatic int unsigned err_answers(input int c, input int p, input logic [3:0] kind,
                                            input logic [63:0] clock_id, input longint from_cycle,
                                            input int seq_low, input int seq_high);
  int unsigned count;
  count = 0;
  for (int i = 0; i < msg_log[c][p].size(); i++) begin
    ts_frame frame;
    frame = msg_log[c][p][i];
    if (frame.offer_cycle < from_cycle || !frame.is_type(omp_ts_msg_e'(kind))) continue;
    if (frame.ptp.requesting_clock != clock_id) continue;
    if (int'(frame.ptp.seq_id) >= seq_low && int'(frame.ptp.seq_id) <= seq_high) count++;
  end
  return count;
endfunction

// Change of a counter at the last check since a reading that a test kept
function automatic int err_delta(input logic [31:0] baseline[NumCounters], input int c, input int p,
                                 input ts_counter_e counter);
  return int'(err_seen_count[c][p][counter]) - int'(baseline[counter]);
endfunction

function automatic bit err_done(input int c, input int p, input logic [15:0] seq_id);
  for (int i = 0; i < err_done_seq[c][p].size(); i++) if (err_done_seq[c][p][i] == seq_id) return 1'b1;
  return 1'b0;
endfunction

task automatic err_expect_delta(input logic [31:0] baseline[NumCounters], input int c, input int p,
                                input ts_counter_e counter, input int expected, input string when);
  int seen;
  seen = err_delta(baseline, c, p, counter);
  $display("core %0d port %0d %s: %s +%0d", c, p, when, omp_ts_ref_pkg::counter_name(counter), seen);
  tb_check(seen == expected, $sformatf("core %0d port %0d %s: %s went up by %0d, expected %0d", c,
                                       p, when, omp_ts_ref_pkg::counter_name(counter), seen,
                                       expected));
endtask

// Scripted response to a port's exchange
function automatic ts_ptp_msg err_response(input int c, input int p, input logic [3:0] kind,
                                           input logic [15:0] seq_id);
  ts_ptp_msg message;
  message = err_message(kind, seq_id);
  message.requesting_clock = core_clock_id(c);
  message.requesting_port = 16'(p + 1);
  message.body_sec = 48'd17;
  message.body_ns = 32'd123_456_789;
  message.correction = 64'd4321;
  return message;
endfunction

// Receive tap: short frames and messageLengths

task automatic err_short_frame_test();
  logic [31:0] baseline[NumCounters];
  int expected[NumCounters];
  byte unsigned bytes[$];
  ts_ptp_msg message;
  ts_frame request;
  longint from_cycle;
  logic [15:0] open_seq;

  err_pair_bring_up(-14);
  err_run_intervals(3);
  err_check_all();
  baseline = err_seen_count[0][0];
  foreach (expected[k]) expected[k] = 0;
  from_cycle = edge_count[0];

  // Short responses are aimed at core 0's last exchange, so a record taken
  // from one would show as a second response
  err_wait_request(0, 0, request);
  open_seq = request.ptp.seq_id;
  err_wait_quiet(0, 0, 6.0);

  // Pdelay_Req cut below 14 + messageLength, or with a messageLength below 54
  message = err_message(MsgPdelayReq, 16'h5000);
  err_raw(message, 67, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgPdelayReq, 16'h5001);
  err_raw(message, 40, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgPdelayReq, 16'h5002);
  err_raw(message, 68, 53, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgPdelayReq, 16'h5003);
  err_raw(message, 68, LenSync, bytes);
  err_send(0, 0, bytes);
  expected[CntRxShort] += 4;

  // Responses to the open exchange
  message = err_response(0, 0, MsgPdelayResp, open_seq);
  err_raw(message, 67, -1, bytes);
  err_send(0, 0, bytes);
  message = err_response(0, 0, MsgPdelayResp, open_seq);
  err_raw(message, 68, LenSync, bytes);
  err_send(0, 0, bytes);
  message = err_response(0, 0, MsgPdelayRespFollowUp, open_seq);
  err_raw(message, 68, 53, bytes);
  err_send(0, 0, bytes);
  message = err_response(0, 0, MsgPdelayRespFollowUp, open_seq);
  err_raw(message, 60, -1, bytes);
  err_send(0, 0, bytes);
  expected[CntRxShort] += 4;

  // Sync and Follow_Up, a type the core does not know and an Announce
  message = err_message(MsgSync, 16'h5010);
  err_raw(message, 60, 43, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgSync, 16'h5011);
  err_raw(message, 60, 50, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgFollowUp, 16'h5012);
  err_raw(message, 90, 75, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgFollowUp, 16'h5013);
  err_raw(message, 89, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(4'h1, 16'h5014);
  err_raw(message, 68, 200, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgAnnounce, 16'h5015);
  err_raw(message, 70, 64, bytes);
  err_send(0, 0, bytes);
  expected[CntRxShort] += 6;

  // A bad FCS comes first, and another domain counts nothing
  message = err_message(MsgPdelayReq, 16'h5020);
  err_raw(message, 64, -1, bytes);
  err_send(0, 0, bytes, 1'b1);
  expected[CntRxFcsErr]++;
  message = err_message(MsgPdelayReq, 16'h5021);
  message.domain = 8'd3;
  err_raw(message, 64, -1, bytes);
  err_send(0, 0, bytes);

  wait_us(8.0);
  err_wait_quiet(0, 0, 1.0);
  err_checkpoint(0, 0);
  err_expect_delta(baseline, 0, 0, CntRxShort, expected[CntRxShort], "after short frames");
  err_expect_delta(baseline, 0, 0, CntRxFcsErr, expected[CntRxFcsErr], "after short frames");
  err_expect_delta(baseline, 0, 0, CntRxUnknown, 0, "after short frames");
  err_expect_delta(baseline, 0, 0, CntRxSync, 0, "after short frames");
  err_expect_delta(baseline, 0, 0, CntRxFollowUp, 0, "after short frames");
  err_expect_delta(baseline, 0, 0, CntPdMultiple, 0, "after short frames");
  tb_check(err_answers(0, 0, MsgPdelayResp, ErrScriptedClock, from_cycle, 16'h5000, 16'h50FF) == 0,
           "core 0 answered a short Pdelay_Req");
  tb_check(err_done(0, 0, open_seq), $sformatf("exchange %0d did not complete", open_seq));

  // Lengths at and above the bound give records
  baseline = err_seen_count[0][0];
  from_cycle = edge_count[0];
  err_wait_quiet(0, 0, 6.0);
  message = err_message(MsgPdelayReq, 16'h6000);
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgSync, 16'h6010);
  err_raw(message, 58, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgSync, 16'h6011);
  err_raw(message, 100, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgFollowUp, 16'h6012);
  err_raw(message, 90, -1, bytes);
  err_send(0, 0, bytes);
  wait_us(4.0);
  err_wait_quiet(0, 0, 6.0);
  message = err_message(MsgPdelayReq, 16'h6001);
  err_raw(message, 100, -1, bytes);
  err_send(0, 0, bytes);
  wait_us(4.0);
  err_wait_quiet(0, 0, 6.0);
  message = err_message(MsgPdelayReq, 16'h6002);
  err_raw(message, 74, 60, bytes);
  err_send(0, 0, bytes);
  wait_us(6.0);
  err_wait_quiet(0, 0, 1.0);
  err_checkpoint(0, 0);
  err_expect_delta(baseline, 0, 0, CntRxSync, 2, "after frames of the full length");
  err_expect_delta(baseline, 0, 0, CntRxFollowUp, 1, "after frames of the full length");
  err_expect_delta(baseline, 0, 0, CntRxShort, 0, "after frames of the full length");
  tb_check(err_answers(0, 0, MsgPdelayResp, ErrScriptedClock, from_cycle, 16'h6000, 16'h6002) == 3 &&
           err_answers(0, 0, MsgPdelayRespFollowUp, ErrScriptedClock, from_cycle, 16'h6000, 16'h6002) == 3,
           "core 0 did not answer each Pdelay_Req of the full length once");

  err_run_intervals(2);
  err_check_all();
  err_finish();
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
endtask

// Receive tap: unknown types, host types and frames of another core

task automatic err_unknown_type_test();
  logic [31:0] baseline[NumCounters];
  byte unsigned bytes[$];
  ts_ptp_msg message;
  longint from_cycle;
  logic [3:0] unknown[$];

  err_pair_bring_up(-14);
  err_run_intervals(3);
  err_check_all();
  baseline = err_seen_count[0][0];
  from_cycle = edge_count[0];
  err_wait_quiet(0, 0, 6.0);

  // Unknown types
  unknown = '{4'h1, 4'h9, 4'h4, 4'h5, 4'h6, 4'h7, 4'hE, 4'hF};
  foreach (unknown[i]) begin
    message = err_message(unknown[i], 16'(16'h7000 + i));
    err_raw(message, 68, LenPdelay, bytes);
    err_send(0, 0, bytes);
  end

  // Announce, Signaling and Management go to the host
  message = err_message(MsgAnnounce, 16'h7010);
  err_raw(message, 78, 64, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgSignaling, 16'h7011);
  err_raw(message, 68, LenPdelay, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgManagement, 16'h7012);
  err_raw(message, 68, LenPdelay, bytes);
  err_send(0, 0, bytes);

  // Another domain, majorSdoId or versionPTP, or no gPTP frame at all
  message = err_message(MsgPdelayReq, 16'h7020);
  message.domain = 8'd1;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(4'h9, 16'h7021);
  message.domain = 8'hFF;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgSync, 16'h7022);
  message.major_sdo_id = 4'h0;
  err_raw(message, 60, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(4'h1, 16'h7023);
  message.major_sdo_id = 4'h2;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgPdelayReq, 16'h7024);
  message.version = 4'h1;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgPdelayReq, 16'h7025);
  message.version = 4'h3;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgPdelayReq, 16'h7026);
  message.dst_mac = 48'h011B_1900_0000;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgPdelayReq, 16'h7027);
  message.ether_type = 16'h88F8;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgPdelayReq, 16'h7028);
  err_raw(message, 68, -1, bytes);
  bytes.insert(12, 8'h81);
  bytes.insert(13, 8'h00);
  bytes.insert(14, 8'h00);
  bytes.insert(15, 8'h05);
  err_send(0, 0, bytes);
  message = err_message(4'h9, 16'h7029);
  message.domain = 8'd1;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes, 1'b1);
  message = err_message(MsgPdelayReq, 16'h702A);
  message.domain = 8'd1;
  err_raw(message, 60, -1, bytes);
  err_send(0, 0, bytes);

  // minorVersionPTP is not looked at
  message = err_message(MsgSync, 16'h7030);
  message.minor_version = 4'h0;
  err_raw(message, 60, -1, bytes);
  err_send(0, 0, bytes);

  wait_us(10.0);
  err_wait_quiet(0, 0, 1.0);
  err_checkpoint(0, 0);
  err_expect_delta(baseline, 0, 0, CntRxUnknown, unknown.size(), "after unknown types");
  err_expect_delta(baseline, 0, 0, CntRxShort, 0, "after unknown types");
  err_expect_delta(baseline, 0, 0, CntRxFcsErr, 0, "after unknown types");
  err_expect_delta(baseline, 0, 0, CntRxSync, 1, "after unknown types");
  err_expect_delta(baseline, 0, 0, CntRxFollowUp, 0, "after unknown types");
  tb_check(err_answers(0, 0, MsgPdelayResp, ErrScriptedClock, from_cycle, 16'h7000, 16'h70FF) == 0,
           "core 0 answered a Pdelay_Req of another domain, majorSdoId or version");

  // Domain 0x2A on core 0 alone: its own domain counts, core 1's does not,
  // and the exchanges between them are lost both ways
  err_wait_quiet(0, 0, 4.0);
  err_domain_write(0, 8'h2A);
  baseline = err_seen_count[0][0];
  from_cycle = edge_count[0];
  message = err_message(4'h9, 16'h7100);
  message.domain = 8'h2A;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(4'h9, 16'h7101);
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgSync, 16'h7102);
  err_raw(message, 60, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgPdelayReq, 16'h7103);
  message.domain = 8'h2A;
  err_raw(message, 60, -1, bytes);
  err_send(0, 0, bytes);
  message = err_message(MsgSync, 16'h7104);
  message.domain = 8'h2A;
  err_raw(message, 60, -1, bytes);
  err_send(0, 0, bytes, 1'b1);
  message = err_message(MsgPdelayReq, 16'h7105);
  message.domain = 8'h2A;
  err_raw(message, 68, -1, bytes);
  err_send(0, 0, bytes);
  wait_us(8.0);
  err_wait_quiet(0, 0, 1.0);
  err_checkpoint(0, 0);
  err_expect_delta(baseline, 0, 0, CntRxUnknown, 1, "in domain 0x2A");
  err_expect_delta(baseline, 0, 0, CntRxShort, 1, "in domain 0x2A");
  err_expect_delta(baseline, 0, 0, CntRxFcsErr, 1, "in domain 0x2A");
  err_expect_delta(baseline, 0, 0, CntRxSync, 0, "in domain 0x2A");
  tb_check(err_answers(0, 0, MsgPdelayResp, ErrScriptedClock, from_cycle, 16'h7105, 16'h7105) == 1 &&
           err_answers(0, 0, MsgPdelayRespFollowUp, ErrScriptedClock, from_cycle, 16'h7105, 16'h7105) == 1,
           "core 0 did not answer the Pdelay_Req of its domain 0x2A");
  err_run_intervals(4);
  err_check_all();
  tb_check(err_seen_count[0][0][CntPdLost] > baseline[CntPdLost], "core 0 lost no exchange in another domain than its peer");

  err_wait_quiet(0, 0, 4.0);
  err_domain_write(0, 8'd0);
  err_run_intervals(4);
  err_check_all();
  err_finish();
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
endtask

// Waits for a message of a port's own on its transmit XGMII
task automatic err_wait_sent(input int c, input int p, input logic [3:0] kind,
                             input logic [15:0] seq_id, output ts_frame frame);
  int index;
  index = 0;
  frame = null;
  repeat (20000) begin
    while (index < tx_frames[c][p].size() && frame == null) begin
      if (tx_frames[c][p][index].is_type(omp_ts_msg_e'(kind)) && tx_frames[c][p][index].ptp.seq_id == seq_id) begin
        frame = tx_frames[c][p][index];
      end
      index++;
    end
    if (frame != null) break;
    wait_negedge(c);
  end
endtask

// Peer delay: responses and follow-ups that match nothing

task automatic err_no_match_test();
  logic [31:0] baseline[NumCounters];
  logic [15:0] seqs[$];
  int expected;

  err_pair_bring_up(-14);
  err_run_intervals(3);
  err_check_all();
  baseline = err_seen_count[0][0];
  expected = 0;

  for (int round = 0; round < 3; round++) begin
    ts_frame request;
    ts_frame response;
    ts_ptp_msg message;
    logic [15:0] seq_id;
    err_wait_request(0, 0, request);
    seq_id = request.ptp.seq_id;
    seqs.push_back(seq_id);

    // Ahead of the real response: another sequenceId, another port, another
    // clock, and this core's own clock identity
    message = err_response(0, 0, MsgPdelayResp, (round % 2 == 0) ? seq_id + 16'd1 : seq_id - 16'd1);
    err_send_message(0, 0, message);
    message = err_response(0, 0, MsgPdelayResp, seq_id);
    message.requesting_port = 16'd2;
    err_send_message(0, 0, message);
    message = err_response(0, 0, MsgPdelayResp, seq_id);
    message.requesting_clock[0] = ~message.requesting_clock[0];
    err_send_message(0, 0, message);
    message = err_response(0, 0, MsgPdelayResp, seq_id);
    message.source_clock = core_clock_id(0);
    message.source_port = 16'(1 + round);
    err_send_message(0, 0, message);

    // Between the real response and its follow-up: another sequenceId,
    // another responder, this core's own identity and another port
    err_wait_sent(1, 0, MsgPdelayResp, seq_id, response);
    tb_check(response != null, $sformatf("core 1 sent no Pdelay_Resp %0d", seq_id));
    message = err_response(0, 0, MsgPdelayRespFollowUp, seq_id + 16'd3);
    message.source_clock = core_clock_id(1);
    message.source_port = 16'd1;
    err_send_message(0, 0, message);
    message = err_response(0, 0, MsgPdelayRespFollowUp, seq_id);
    err_send_message(0, 0, message);
    message = err_response(0, 0, MsgPdelayRespFollowUp, seq_id);
    message.source_clock = core_clock_id(0);
    message.source_port = 16'd1;
    err_send_message(0, 0, message);
    message = err_response(0, 0, MsgPdelayRespFollowUp, seq_id);
    message.source_clock = core_clock_id(1);
    message.source_port = 16'd1;
    message.requesting_port = 16'd2;
    err_send_message(0, 0, message);
    expected += 8;
    wait_us(6.0);
  end

  err_wait_quiet(0, 0, 1.0);
  err_checkpoint(0, 0);
  err_expect_delta(baseline, 0, 0, CntPdNoMatch, expected, "after responses that match nothing");
  err_expect_delta(baseline, 0, 0, CntPdMultiple, 0, "after responses that match nothing");
  err_expect_delta(baseline, 0, 0, CntPdLost, 0, "after responses that match nothing");
  foreach (seqs[i]) tb_check(err_done(0, 0, seqs[i]), $sformatf("exchange %0d did not complete", seqs[i]));
  tb_check(err_seen_status[0][0][2:0] == 3'b111, "core 0 port 0 lost asCapable, its ratio or its delay");

  err_run_intervals(2);
  err_check_all();
  err_finish();
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
  if (err_truth_samples != 0) measure("err_no_match_delay_error", err_delay_error_max, "ns", ErrDelayTarget);
endtask

// Peer delay: correctionFields outside 0 to 65535

task automatic err_bad_correction_test();
  logic [31:0] baseline[NumCounters];
  logic [15:0] seqs[$];
  longint bad_resp[$];
  longint bad_follow_up[$];
  int expected;

  err_pair_bring_up(-14);
  err_run_intervals(3);
  err_check_all();
  baseline = err_seen_count[0][0];
  expected = 0;
  bad_resp = '{65536, -1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h0000_0001_0000_0000, 100000, 64'h8000_0000_0000_0000};
  bad_follow_up = '{-65536, 65536, 64'hFFFF_FFFF_0000_0000, 131071, 64'h0000_0000_8000_0000, -2};

  for (int round = 0; round < 3; round++) begin
    ts_frame request;
    ts_frame response;
    ts_ptp_msg message;
    logic [15:0] seq_id;
    err_wait_request(0, 0, request);
    seq_id = request.ptp.seq_id;
    seqs.push_back(seq_id);

    // Responses that would match but for the correctionField, ahead of the real one
    for (int i = 0; i < 2; i++) begin
      message = err_response(0, 0, MsgPdelayResp, seq_id);
      message.correction = bad_resp[2 * round + i];
      err_send_message(0, 0, message);
    end

    // Follow-ups from the real responder, ahead of its own
    err_wait_sent(1, 0, MsgPdelayResp, seq_id, response);
    tb_check(response != null, $sformatf("core 1 sent no Pdelay_Resp %0d", seq_id));
    for (int i = 0; i < 2; i++) begin
      message = err_response(0, 0, MsgPdelayRespFollowUp, seq_id);
      message.source_clock = core_clock_id(1);
      message.source_port = 16'd1;
      message.correction = bad_follow_up[2 * round + i];
      err_send_message(0, 0, message);
    end
    expected += 4;
    wait_us(6.0);
  end

  err_wait_quiet(0, 0, 1.0);
  err_checkpoint(0, 0);
  err_expect_delta(baseline, 0, 0, CntPdBadCorrection, expected, "after correctionFields out of range");
  err_expect_delta(baseline, 0, 0, CntPdNoMatch, 0, "after correctionFields out of range");
  err_expect_delta(baseline, 0, 0, CntPdMultiple, 0, "after correctionFields out of range");
  err_expect_delta(baseline, 0, 0, CntPdLost, 0, "after correctionFields out of range");
  foreach (seqs[i]) tb_check(err_done(0, 0, seqs[i]), $sformatf("exchange %0d did not complete", seqs[i]));
  tb_check(err_seen_status[0][0][2:0] == 3'b111, "core 0 port 0 lost asCapable, its ratio or its delay");

  err_run_intervals(2);
  err_check_all();
  err_finish();
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
  if (err_truth_samples != 0) measure("err_bad_correction_delay_error", err_delay_error_max, "ns", ErrDelayTarget);
endtask

// Egress faults of the port model

localparam int ErrFaultDrop = 0;
localparam int ErrFaultHold = 1;
localparam int ErrFaultPreempt = 2;
localparam int ErrFaultBadFcs = 3;
localparam int ErrFaultErrorEnd = 4;

// A non-gPTP frame in front of the port's queue, so that the core's next
// frame waits in the queue where it can be dropped or held
function automatic void err_filler(input int c, input int p);
  byte unsigned bytes[$];
  for (int i = 0; i < 6; i++) bytes.push_back(8'(48'h02_00_5E_AA_00_FF >> (8 * (5 - i))));
  for (int i = 0; i < 6; i++) bytes.push_back(8'(port_mac(c, p) >> (8 * (5 - i))));
  bytes.push_back(8'h88);
  bytes.push_back(8'hB5);
  while (bytes.size() < 400) bytes.push_back(8'(bytes.size()));
  append_fcs(bytes);
  links[err_link[c][p]].inject(1 - err_dir_to[c][p], bytes, 1'b0);
endfunction

// The next frame of a type that a port's stream gives: dropped by the port
// model, held in its queue until a time, sent as a preemptable mPacket with
// SMD-S0 in place of the SFD, with byte 60 spoiled on the transmit XGMII
// alone (a bad FCS there), or with /E/ in place of byte 60. Returns the
// frame's sequenceId and offer.
task automatic err_egress_fault(input int c, input int p, input int fault, input logic [3:0] kind,
                                input longint hold_cycles, output logic [15:0] seq_id,
                                output longint offer_cycle);
  ts_stream stream;
  ts_frame current;
  bit done;
  done = 1'b0;
  seq_id = '0;
  offer_cycle = -1;
  if (fault == ErrFaultPreempt || fault == ErrFaultBadFcs || fault == ErrFaultErrorEnd) begin

    // The frame has just started: its second word, with the SFD, is next
    repeat (200000) begin
      bit linked;
      wait_negedge(c);
      stream = tx_stream[c][p];
      if (stream.tx_words.size() > 16 && stream.tx_words[0].ctrl == 4'h0 &&
          stream.tx_words[0].data == {Sfd, 24'h55_5555} && stream.tx_words[4].ctrl == 4'h0 &&
          stream.tx_words[4].data[15:0] == 16'hF788 && stream.tx_words[4].data[19:16] == kind) begin
        seq_id = {stream.tx_words[12].data[7:0], stream.tx_words[12].data[15:8]};
        linked = stream.rx_words.size() == stream.tx_words.size() && stream.rx_words[0] == stream.tx_words[0];
        case (fault)
          ErrFaultPreempt: begin
            if (linked) stream.rx_words[0].data[31:24] = SmdS[0];
            stream.tx_words[0].data[31:24] = SmdS[0];
          end
          ErrFaultBadFcs: stream.tx_words[16].data[7:0] = ~stream.tx_words[16].data[7:0];
          default: begin
            if (linked) begin
              stream.rx_words[16].data[7:0] = XgmiiError;
              stream.rx_words[16].ctrl[0] = 1'b1;
            end
            stream.tx_words[16].data[7:0] = XgmiiError;
            stream.tx_words[16].ctrl[0] = 1'b1;
          end
        endcase
        done = 1'b1;
        break;
      end
    end
    for (int i = msg_log[c][p].size() - 1; i >= 0 && done; i--) begin
      if (msg_log[c][p][i].is_type(omp_ts_msg_e'(kind)) && msg_log[c][p][i].ptp.seq_id == seq_id) begin
        offer_cycle = msg_log[c][p][i].offer_cycle;
        break;
      end
    end
  end else begin
    current = null;
    repeat (200000) begin
      wait_negedge(c);
      current = msg_current[c][p];
      if (current != null && current.bytes.size() >= 16 && current.bytes[12] == 8'h88 &&
          current.bytes[13] == 8'hF7 && current.bytes[14][3:0] == kind) begin
        break;
      end
      current = null;
    end
    if (current != null) begin
      offer_cycle = current.offer_cycle;
      err_filler(c, p);
      repeat (2000) begin
        wait_negedge(c);
        stream = tx_stream[c][p];
        foreach (stream.queue[i]) begin
          if (stream.queue[i].kind == FrameCore && frame_ptp_type(stream.queue[i].bytes) == int'(kind)) begin
            seq_id = {stream.queue[i].bytes[44], stream.queue[i].bytes[45]};
            if (fault == ErrFaultDrop) stream.queue.delete(i);
            else stream.queue[i].ready_fs = clock_model[c].edge_fs(offer_cycle + hold_cycles);
            done = 1'b1;
            break;
          end
        end
        if (done) break;
      end
    end
  end
  tb_check(done, $sformatf("core %0d port %0d: no frame of type %0h could be caught in the port model", c,
                           p, kind));
  $display("core %0d port %0d: fault %0d on the frame of type %0h, sequenceId %0d, offered in cycle %0d",
           c, p, fault, kind, seq_id, offer_cycle);
endtask

// Transmit tap and egress slots: event messages that never reach the
// transmit XGMII as express frames, or reach it late

task automatic err_egress_missing_test();
  logic [31:0] baseline[2][NumCounters];
  logic [15:0] seq_id;
  longint offer_cycle;
  int expected[2][NumCounters];
  string step;

  err_pair_bring_up(-14);
  err_run_intervals(3);
  err_check_all();

  for (int k = 0; k < 8; k++) begin
    bit completes;
    completes = 1'b0;
    for (int c = 0; c < 2; c++) begin
      baseline[c] = err_seen_count[c][0];
      for (int i = 0; i < NumCounters; i++) expected[c][i] = 0;
    end
    case (k)
      0: begin
        step = "Pdelay_Req dropped";
        err_egress_fault(0, 0, ErrFaultDrop, MsgPdelayReq, 0, seq_id, offer_cycle);
        expected[0][CntPdLost] = 1;
        expected[0][CntPdEgressTimeout] = 1;
      end
      1: begin
        step = "Pdelay_Req preemptable";
        err_egress_fault(0, 0, ErrFaultPreempt, MsgPdelayReq, 0, seq_id, offer_cycle);
        expected[0][CntPdLost] = 1;
        expected[0][CntPdEgressTimeout] = 1;
      end
      2: begin
        // Held past the next request, which finds its slot taken by it
        step = "Pdelay_Req held past the next tick";
        err_egress_fault(0, 0, ErrFaultHold, MsgPdelayReq, err_interval_cycles() + 60, seq_id,
                         offer_cycle);
        expected[0][CntPdLost] = 1;
        expected[0][CntPdEgressTimeout] = 1;
        expected[0][CntTxUnmatched] = 1;
      end
      3: begin
        step = "Pdelay_Resp dropped with a time-out of 2 ticks";
        err_timeout_write(1, 2);
        err_egress_fault(1, 0, ErrFaultDrop, MsgPdelayResp, 0, seq_id, offer_cycle);
        expected[0][CntPdLost] = 1;
        expected[1][CntPdEgressTimeout] = 1;
      end
      4: begin
        step = "Pdelay_Resp held past its time-out";
        err_egress_fault(1, 0, ErrFaultHold, MsgPdelayResp, 2 * longint'(CoreCfg.tick_cycles) + 2400,
                         seq_id, offer_cycle);
        expected[0][CntPdLost] = 1;
        expected[1][CntPdEgressTimeout] = 1;
        expected[1][CntTxUnmatched] = 1;
      end
      5: begin
        // The next request ends the response before a time-out of 64 ticks
        step = "Pdelay_Resp preemptable with a time-out of 64 ticks";
        err_timeout_write(1, ErrEgressTimeout);
        err_egress_fault(1, 0, ErrFaultPreempt, MsgPdelayResp, 0, seq_id, offer_cycle);
        expected[0][CntPdLost] = 1;
      end
      6: begin
        // The transmit tap does not check the FCS
        step = "Pdelay_Req with a bad FCS on the transmit XGMII";
        err_egress_fault(0, 0, ErrFaultBadFcs, MsgPdelayReq, 0, seq_id, offer_cycle);
        completes = 1'b1;
      end
      default: begin
        step = "Pdelay_Req ending in /E/";
        err_egress_fault(0, 0, ErrFaultErrorEnd, MsgPdelayReq, 0, seq_id, offer_cycle);
        expected[0][CntPdLost] = 1;
        expected[0][CntPdEgressTimeout] = 1;
        expected[1][CntRxFcsErr] = 1;
      end
    endcase
    err_run_intervals(3);
    err_check_all();

    // A held request holds core 0's answers to core 1 as well, so core 1's
    // counts are left to the model then
    for (int c = 0; c < ((k == 2) ? 1 : 2); c++) begin
      err_expect_delta(baseline[c], c, 0, CntPdLost, expected[c][CntPdLost], step);
      err_expect_delta(baseline[c], c, 0, CntPdEgressTimeout, expected[c][CntPdEgressTimeout], step);
      err_expect_delta(baseline[c], c, 0, CntTxUnmatched, expected[c][CntTxUnmatched], step);
      if (k >= 6) err_expect_delta(baseline[c], c, 0, CntRxFcsErr, expected[c][CntRxFcsErr], step);
    end
    tb_check(err_done(0, 0, seq_id) == completes, $sformatf("%s: exchange %0d completed %0b, expected %0b",
                                                            step, seq_id, err_done(0, 0, seq_id), completes));
    tb_check(err_done(0, 0, seq_id + 16'd1), $sformatf("%s: the next exchange %0d did not complete",
                                                       step, seq_id + 16'd1));
  end

  err_run_intervals(2);
  err_check_all();
  err_finish();
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
endtask

// Scripted responder at the far end of a port's link. Its clock is a run
// of segments of true time, each with its stamp at the start (2^-16 ns) and
// its rate offset. It starts 200 us before a whole second.
longint err_script_from[$];
longint err_script_base[$];
real err_script_rate[$];
int err_force_t2[int];
int err_force_t3[int];
longint err_t3_shift_units;
int unsigned err_script_answers;

function automatic longint err_script_units(input longint t_fs);
  int s;
  s = 0;
  foreach (err_script_from[i]) if (err_script_from[i] <= t_fs) s = i;
  return err_script_base[s] + longint'(real'(t_fs - err_script_from[s]) * 65536.0 / 1.0e6 *
                                       (1.0 + err_script_rate[s]));
endfunction

function automatic void err_script_rate_from(input longint t_fs, input real rate);
  longint base;
  base = (err_script_from.size() == 0) ? 64'sd1000_999_800_000 * 65536 : err_script_units(t_fs);
  err_script_from.push_back(t_fs);
  err_script_base.push_back(base);
  err_script_rate.push_back(rate);
endfunction

// Stamp in the body, its fraction in correctionField, or a forced fraction
function automatic void err_script_stamp(input ts_ptp_msg message, input longint units,
                                         input int forced);
  longint whole_ns;
  if (forced >= 0) units = (units & ~longint'(16'hFFFF)) | longint'(forced);
  whole_ns = units >>> 16;
  message.body_sec = 48'(whole_ns / 1_000_000_000);
  message.body_ns = 32'(whole_ns % 1_000_000_000);
  message.correction = units & longint'(16'hFFFF);
endfunction

task automatic err_script_answer(input int c, input int p, input ts_frame request);
  ts_ptp_msg message;
  ts_frame response;
  int link;
  int toward;
  int arrived;
  int index;
  link = err_link[c][p];
  toward = err_dir_to[c][p];
  index = int'(err_script_answers);
  arrived = links[link].frames[toward].size();

  // Pdelay_Resp with the request's arrival as t2
  message = err_message(MsgPdelayResp, request.ptp.seq_id);
  message.requesting_clock = request.ptp.source_clock;
  message.requesting_port = request.ptp.source_port;
  err_script_stamp(message, err_script_units(request.medium_fs),
                   err_force_t2.exists(index) ? err_force_t2[index] : -1);
  err_send_message(c, p, message);

  // t3 is the response's departure, known once it has arrived
  response = null;
  repeat (20000) begin
    wait_edge(c);
    while (arrived < links[link].frames[toward].size() && response == null) begin
      ts_frame frame;
      frame = links[link].frames[toward][arrived];
      arrived++;
      if (frame.is_type(MsgPdelayResp) && frame.ptp.source_clock == ErrScriptedClock &&
          frame.ptp.seq_id == request.ptp.seq_id) begin
        response = frame;
      end
    end
    if (response != null) break;
  end
  if (response == null) begin
    tb_fail($sformatf("the scripted Pdelay_Resp %0d never arrived", request.ptp.seq_id));
    return;
  end
  message = err_message(MsgPdelayRespFollowUp, request.ptp.seq_id);
  message.requesting_clock = request.ptp.source_clock;
  message.requesting_port = request.ptp.source_port;
  err_script_stamp(message, err_script_units(response.send_fs) + err_t3_shift_units,
                   err_force_t3.exists(index) ? err_force_t3[index] : -1);
  err_send_message(c, p, message);
  err_script_answers++;
endtask

task automatic err_script_loop(input int c, input int p);
  int link;
  int toward;
  int seen;
  link = err_link[c][p];
  toward = 1 - err_dir_to[c][p];
  seen = links[link].frames[toward].size();
  forever begin
    ts_frame request;
    wait_edge(c);
    if (seen >= links[link].frames[toward].size()) continue;
    request = links[link].frames[toward][seen];
    seen++;
    if (!request.is_type(MsgPdelayReq) || !request.fcs_ok || !request.sfd_ok || request.error_end) continue;
    err_script_answer(c, p, request);
  end
endtask

function automatic real err_ppm(input logic [31:0] nrr_word);
  return real'($signed(nrr_word)) / 2.0 ** 41 * 1.0e6;
endfunction

// Peer delay: neighborRateRatio beyond 200 ppm from a scripted responder
// whose clock runs at +60, then +450, then -30 ppm from core 0's
task automatic err_nrr_range_test();
  real rate_core;
  logic [31:0] held;
  logic [31:0] last_range;
  int unsigned last_done;
  int unsigned held_checks;
  int unsigned range_checks;

  err_log_interval = -15;
  num_cores = 1;
  void'(err_join(0, 0, 0, 1, err_random_delay_fs(), err_random_delay_fs()));
  err_active[0][0] = 1'b1;
  err_bring_up();
  rate_core = omp_ts_ref_pkg::clock_rate(LocalIncReset, clock_model[0].period_fs);
  err_script_rate_from(now_fs(), rate_core * (1.0 + 60.0e-6) - 1.0);

  // Corrections at both ends of the range are taken
  err_force_t2[2] = 65535;
  err_force_t3[2] = 0;
  err_force_t2[3] = 0;
  err_force_t3[3] = 65535;
  fork
    err_script_loop(0, 0);
  join_none

  err_run_intervals(8);
  err_checkpoint(0, 0);
  tb_check(err_seen_status[0][0][2:0] == 3'b111, $sformatf(
           "PD_STATUS flags %03b at +60 ppm, expected 111", err_seen_status[0][0][2:0]));
  tb_check(err_ppm(err_seen_nrr[0][0]) > 59.9 && err_ppm(err_seen_nrr[0][0]) < 60.1, $sformatf(
           "NRR %0.4f ppm, expected 60", err_ppm(err_seen_nrr[0][0])));
  tb_check(err_seen_count[0][0][CntPdNrrRange] == 0 && err_seen_count[0][0][CntPdBadCorrection] == 0,
           "PD_NRR_RANGE or PD_BAD_CORRECTION counted at +60 ppm");

  // +450 ppm: once the window's ratio passes 200 ppm it is counted and not
  // used, and the ratio before it stays in force for the delay
  err_script_rate_from(now_fs(), rate_core * (1.0 + 450.0e-6) - 1.0);
  held = err_seen_nrr[0][0];
  last_range = err_seen_count[0][0][CntPdNrrRange];
  last_done = err_model[0][0].exchanges_done;
  held_checks = 0;
  for (int i = 0; i < 10; i++) begin
    err_run_intervals(1);
    err_checkpoint(0, 0);

    // Every exchange since the last check was out of range
    if (err_model[0][0].exchanges_done > last_done &&
        err_seen_count[0][0][CntPdNrrRange] - last_range == err_model[0][0].exchanges_done - last_done) begin
      tb_check(err_seen_nrr[0][0] == held && err_seen_status[0][0][1], $sformatf(
               "NRR %0.4f ppm (valid %0b) after ratios out of range, expected %0.4f ppm kept",
               err_ppm(err_seen_nrr[0][0]), err_seen_status[0][0][1], err_ppm(held)));
      held_checks++;
    end
    held = err_seen_nrr[0][0];
    last_range = err_seen_count[0][0][CntPdNrrRange];
    last_done = err_model[0][0].exchanges_done;
  end
  range_checks = err_seen_count[0][0][CntPdNrrRange];
  tb_check(range_checks >= 5, $sformatf("PD_NRR_RANGE is %0d after 10 exchanges at +450 ppm", range_checks));
  tb_check(held_checks >= 3, $sformatf("the ratio in force was seen kept at %0d checks", held_checks));

  // -30 ppm: the window comes back in range
  err_script_rate_from(now_fs(), rate_core * (1.0 - 30.0e-6) - 1.0);
  err_run_intervals(12);
  err_checkpoint(0, 0);
  last_range = err_seen_count[0][0][CntPdNrrRange];
  err_run_intervals(2);
  err_checkpoint(0, 0);
  tb_check(err_seen_count[0][0][CntPdNrrRange] == last_range, "PD_NRR_RANGE still counts at -30 ppm");
  tb_check(err_ppm(err_seen_nrr[0][0]) > -30.1 && err_ppm(err_seen_nrr[0][0]) < -29.9, $sformatf(
           "NRR %0.4f ppm, expected -30", err_ppm(err_seen_nrr[0][0])));
  tb_check(err_seen_status[0][0][2:0] == 3'b111, $sformatf(
           "PD_STATUS flags %03b at -30 ppm, expected 111", err_seen_status[0][0][2:0]));
  err_finish();
  tb_check(err_script_answers >= 30, $sformatf("the scripted responder answered %0d requests",
                                               err_script_answers));
endtask

// Peer delay: a scripted responder whose t3 jumps 20 ms ahead of its t2
// gives a meanLinkDelay of about -10 ms, past the 40-bit register, which
// holds the most negative value instead. It is below the threshold, so the
// port stays asCapable.
task automatic err_delay_negative_test();
  real rate_core;
  logic [31:0] status;
  logic [31:0] delay_low;
  logic [31:0] delay_high;
  int unsigned saturated;

  err_log_interval = -15;
  num_cores = 1;
  void'(err_join(0, 0, 0, 1, err_random_delay_fs(), err_random_delay_fs()));
  err_active[0][0] = 1'b1;
  err_bring_up();
  rate_core = omp_ts_ref_pkg::clock_rate(LocalIncReset, clock_model[0].period_fs);
  err_script_rate_from(now_fs(), rate_core * (1.0 + 60.0e-6) - 1.0);
  err_t3_shift_units = 0;
  fork
    err_script_loop(0, 0);
  join_none
  err_run_intervals(6);
  reg_read(0, port_addr(0, PortPdStatus), status);
  tb_check(status[2:0] == 3'b111, $sformatf("PD_STATUS flags %03b before the jump, expected 111",
                                            status[2:0]));

  // t3 20 ms late on every answer from here on
  err_t3_shift_units = longint'(20_000_000) * 65536;
  saturated = 0;
  for (int i = 0; i < 6; i++) begin
    err_run_intervals(1);
    reg_read(0, port_addr(0, PortLinkDelayLo), delay_low);
    reg_read(0, port_addr(0, PortLinkDelayHi), delay_high);
    reg_read(0, port_addr(0, PortPdStatus), status);
    if (i >= 2) begin
      tb_check(delay_low == 32'h0000_0000 && delay_high[7:0] == 8'h80, $sformatf(
               "LINK_DELAY %02h_%08h after a 20 ms jump of t3, expected the most negative 80_00000000",
               delay_high[7:0], delay_low));
      tb_check(status[2] && status[0], $sformatf(
               "PD_STATUS flags %03b with a negative delay, expected DELAY_VALID and AS_CAPABLE",
               status[2:0]));
      saturated++;
    end
  end
  tb_check(saturated == 4, "the saturated delay was checked too few times");

  // LINK_DELAY_HI latched by a read of the low word while t3 goes back in
  // step, so that the delay turns positive
  reg_read(0, port_addr(0, PortLinkDelayLo), delay_low);
  err_t3_shift_units = 0;
  err_run_intervals(3);
  reg_read(0, port_addr(0, PortLinkDelayHi), delay_high);
  tb_check(delay_high == 32'h80, $sformatf("LINK_DELAY_HI latched by a read of LINK_DELAY_LO 0x%08h reads 0x%08h",
                                          delay_low, delay_high));
  reg_read(0, port_addr(0, PortLinkDelayHi), delay_high);
  tb_check(delay_high == 32'h0, $sformatf(
           "LINK_DELAY_HI without a latch reads 0x%08h once the delay is positive again", delay_high));
  reg_read(0, port_addr(0, PortLinkDelayLo), delay_low);
  reg_read(0, port_addr(0, PortLinkDelayHi), delay_high);
  tb_check(delay_high == 32'h0 && delay_low != 32'h0 && delay_low[31] == 1'b0, $sformatf(
           "LINK_DELAY reads 0x%02h_%08h with t3 back in step", delay_high[7:0], delay_low));
  $display("negative delay: %0d saturated readings checked, %0d answers", saturated,
           err_script_answers);
  tb_check(err_script_answers >= 10, $sformatf("the scripted responder answered %0d requests",
                                               err_script_answers));
endtask

// Peer delay: two cores 300 ppm apart never have a ratio in range, and
// their delays use a ratio of 1
task automatic err_nrr_range_core_test();
  if (!$test$plusargs("PPM0=")) core_ppm[0] = 150.0;
  if (!$test$plusargs("PPM1=")) core_ppm[1] = -150.0;
  err_pair_bring_up(-15);
  for (int i = 0; i < 8; i++) begin
    err_run_intervals(1);
    err_check_all();
  end
  err_finish();
  for (int c = 0; c < 2; c++) begin
    err_model_t model;
    model = err_model[c][0];
    tb_check(err_seen_status[c][0][2:0] == 3'b101 && err_seen_nrr[c][0] == 32'd0, $sformatf(
             "core %0d: PD_STATUS flags %03b and NRR %0d, expected 101 and 0", c,
             err_seen_status[c][0][2:0], $signed(err_seen_nrr[c][0])));
    tb_check(model.exchanges_done >= 8 && err_seen_count[c][0][CntPdNrrRange] + 2 >= model.exchanges_done,
             $sformatf("core %0d: PD_NRR_RANGE %0d after %0d exchanges", c,
                       err_seen_count[c][0][CntPdNrrRange], model.exchanges_done));
  end
endtask

// Changes of role and speed

// Waits until a write made now takes effect clear of the port's events: the
// last frame's stamp or record is out, and no tick is close
task automatic err_wait_still(input int c, input int p);
  repeat (20000) begin
    bit still;
    wait_negedge(c);
    still = 1'b1;
    if (tx_frames[c][p].size() != 0 &&
        tx_frames[c][p][tx_frames[c][p].size()-1].end_cycle + TxStampCycles >= edge_count[c] - 1) begin
      still = 1'b0;
    end
    if (rx_frames[c][p].size() != 0 &&
        rx_frames[c][p][rx_frames[c][p].size()-1].end_cycle + RxReleaseCycles >= edge_count[c] - 1) begin
      still = 1'b0;
    end
    if (err_tick_known[c]) begin
      longint to_tick;
      to_tick = err_tick_offer[c] - edge_count[c];
      to_tick = to_tick - floor_div(to_tick, CoreCfg.tick_cycles) * CoreCfg.tick_cycles;
      if (to_tick < 24 || to_tick > CoreCfg.tick_cycles - 8) still = 1'b0;
    end
    if (still) return;
  end
endtask

// Changes a port's role or speed while its own exchange waits for its
// response, or before its request's egress stamp has come back
task automatic err_change_open(input int c, input int p, input omp_ts_role_e role,
                               input omp_speed_e speed, input bit before_stamp,
                               output logic [15:0] seq_id, output longint effect_cycle);
  ts_frame request;
  err_wait_request(c, p, request);
  seq_id = request.ptp.seq_id;
  if (!before_stamp) begin
    wait_until_edge(c, request.end_cycle + TxStampCycles + 4);
    err_wait_still(c, p);
  end
  err_port_write(c, p, role, speed, 1'b0, effect_cycle);
  if (before_stamp) begin
    tb_check(effect_cycle < request.end_cycle + TxStampCycles, $sformatf(
             "core %0d port %0d: the change in cycle %0d came after the stamp of the request ending in cycle %0d",
             c, p, effect_cycle, request.end_cycle));
  end
  $display("core %0d port %0d: role %0d speed %0d from cycle %0d, exchange %0d open since cycle %0d",
           c, p, role, speed, effect_cycle, seq_id, request.end_cycle);
endtask

// Changes a port's role while its Pdelay_Resp waits for its egress stamp
task automatic err_change_responding(input int c, input int p, input omp_ts_role_e role,
                                     output ts_frame request, output longint effect_cycle);
  err_wait_arrival(c, p, MsgPdelayReq, request);
  wait_until_edge(c, request.end_cycle + RxReleaseCycles + 12);
  err_port_write(c, p, role, port_speed[c][p], 1'b0, effect_cycle);
  $display("core %0d port %0d: role %0d from cycle %0d, answering request %0d released in cycle %0d",
           c, p, role, effect_cycle, request.ptp.seq_id, request.end_cycle + RxReleaseCycles);
endtask

// Changes a port's role while the arithmetic works on the exchange that its
// follow-up has just completed
task automatic err_change_computing(input int c, input int p, input omp_ts_role_e role,
                                    output logic [15:0] seq_id, output longint effect_cycle);
  ts_frame follow_up;
  follow_up = null;
  while (follow_up == null) begin
    err_wait_arrival(c, p, MsgPdelayRespFollowUp, follow_up);
    if (follow_up.ptp.requesting_clock != core_clock_id(c)) follow_up = null;
  end
  seq_id = follow_up.ptp.seq_id;
  wait_until_edge(c, follow_up.end_cycle + RxReleaseCycles + 6);
  err_port_write(c, p, role, port_speed[c][p], 1'b0, effect_cycle);
  $display("core %0d port %0d: role %0d from cycle %0d, exchange %0d completed in cycle %0d", c, p,
           role, effect_cycle, seq_id, follow_up.end_cycle + RxReleaseCycles);
endtask

// Checks after a change: at once, and after each of the next two exchanges
// if the port runs
task automatic err_after_change(input int c, input int p, input bit runs);
  ts_frame request;
  wait_cycles(c, 2400);
  err_checkpoint(c, p);
  if (!runs) return;
  err_wait_request(c, p, request);
  wait_us(6.0);
  err_checkpoint(c, p);
  if (err_model[c][p].exchanges_done == err_change_done[c][p] + 1) begin
    tb_check(err_seen_status[c][p][2:0] == 3'b101, $sformatf(
             "core %0d port %0d: PD_STATUS flags %03b after the first exchange since a change, expected 101",
             c, p, err_seen_status[c][p][2:0]));
  end
  err_wait_request(c, p, request);
  wait_us(6.0);
  err_checkpoint(c, p);
  tb_check(err_seen_status[c][p][2:0] == 3'b111, $sformatf(
           "core %0d port %0d: PD_STATUS flags %03b two exchanges after a change, expected 111", c, p,
           err_seen_status[c][p][2:0]));
endtask

task automatic err_role_changes_test();
  logic [15:0] seq_id;
  logic [15:0] abandoned[$];
  longint effect_cycle;
  longint disabled_from;
  longint disabled_to;
  logic [31:0] value;
  logic [31:0] baseline[NumCounters];
  ts_frame request;
  ts_frame response;
  omp_speed_e speed;
  int unsigned requests_seen;
  int unsigned frames_offered;
  int unsigned change_checks;

  err_log_interval = -14;
  num_cores = 2;
  for (int p = 0; p < 2; p++) begin
    void'(err_join(0, p, 1, p, err_random_delay_fs(), err_random_delay_fs()));
    err_active[0][p] = 1'b1;
    err_active[1][p] = 1'b1;
    err_truth[0][p] = 1'b1;
    err_truth[1][p] = 1'b1;
  end
  err_bring_up();
  speed = port_speed[0][0];
  err_run_intervals(3);
  err_check_all();
  tb_check(err_seen_status[0][0][2:0] == 3'b111, "core 0 port 0 is not running before the changes");

  // The same role and speed again is no change
  err_change_open(0, 0, RoleMaster, speed, 1'b0, seq_id, effect_cycle);
  wait_us(8.0);
  err_checkpoint(0, 0);
  tb_check(err_done(0, 0, seq_id), $sformatf("exchange %0d did not complete across a write of the same role",
                                             seq_id));

  // Master to Slave with the exchange waiting for its response, which then
  // matches nothing
  baseline = err_seen_count[0][0];
  err_change_open(0, 0, RoleSlave, speed, 1'b0, seq_id, effect_cycle);
  abandoned.push_back(seq_id);
  err_after_change(0, 0, 1'b1);
  err_expect_delta(baseline, 0, 0, CntPdNoMatch, 2, "after a change with an exchange open");
  err_expect_delta(baseline, 0, 0, CntPdLost, 0, "after a change with an exchange open");

  // A second Slave port is refused
  err_port_write(0, 1, RoleSlave, port_speed[0][1], 1'b1, effect_cycle);
  reg_read(0, port_addr(1, PortCtrl), value);
  tb_check(value == port_ctrl_value(RoleMaster, port_speed[0][1], err_log_interval), $sformatf(
           "core 0 port 1: PORT_CTRL reads 0x%08h after a refused write", value));

  // Slave to Master before the request's egress stamp is back
  baseline = err_seen_count[0][0];
  err_change_open(0, 0, RoleMaster, speed, 1'b1, seq_id, effect_cycle);
  abandoned.push_back(seq_id);
  err_after_change(0, 0, 1'b1);
  err_expect_delta(baseline, 0, 0, CntTxUnmatched, 1, "after a change before the stamp");

  // Port 1 may be Slave now
  err_wait_quiet(0, 1, 2.0);
  err_wait_still(0, 1);
  err_port_write(0, 1, RoleSlave, port_speed[0][1], 1'b0, effect_cycle);

  // Passive while the port's Pdelay_Resp waits for its egress stamp: the
  // stamp finds its slot closed and no follow-up is sent
  baseline = err_seen_count[0][0];
  err_change_responding(0, 0, RolePassive, request, effect_cycle);
  err_after_change(0, 0, 1'b1);
  err_wait_sent(0, 0, MsgPdelayResp, request.ptp.seq_id, response);
  tb_check(response != null && response.end_cycle + TxStampCycles > effect_cycle, $sformatf(
           "the Pdelay_Resp to request %0d was not waiting for its stamp at the change", request.ptp.seq_id));
  tb_check(err_answers(0, 0, MsgPdelayRespFollowUp, core_clock_id(1), effect_cycle - 200,
                       request.ptp.seq_id, request.ptp.seq_id) == 0, $sformatf(
           "a Pdelay_Resp_Follow_Up was sent for request %0d after the change", request.ptp.seq_id));
  err_expect_delta(baseline, 0, 0, CntTxUnmatched, 1, "after a change during a response");

  // Master while the arithmetic works: its answer is dropped
  err_change_computing(0, 0, RoleMaster, seq_id, effect_cycle);
  err_after_change(0, 0, 1'b1);

  // Disabled with an exchange open, for four intervals
  err_change_open(0, 0, RoleDisabled, speed, 1'b0, seq_id, effect_cycle);
  abandoned.push_back(seq_id);
  disabled_from = effect_cycle;
  err_after_change(0, 0, 1'b0);
  err_run_intervals(4);
  err_check_all();
  tb_check(!err_model[1][0].as_capable, "core 1 port 0 is still asCapable with its peer Disabled");

  // Back to Master at any moment
  wait_cycles(0, $urandom_range(0, CoreCfg.tick_cycles));
  err_wait_still(0, 0);
  err_port_write(0, 0, RoleMaster, speed, 1'b0, disabled_to);
  err_after_change(0, 0, 1'b1);
  requests_seen = 0;
  for (int i = 0; i < rx_frames[0][0].size(); i++) begin
    if (rx_frames[0][0][i].is_type(MsgPdelayReq) && rx_frames[0][0][i].end_cycle > disabled_from &&
        rx_frames[0][0][i].end_cycle + RxReleaseCycles < disabled_to) begin
      requests_seen++;
    end
  end
  frames_offered = 0;
  for (int i = 0; i < msg_log[0][0].size(); i++) begin
    if (msg_log[0][0][i].offer_cycle >= disabled_from + 2 && msg_log[0][0][i].offer_cycle < disabled_to) frames_offered++;
  end
  tb_check(requests_seen >= 3, $sformatf("only %0d requests reached the Disabled port", requests_seen));
  tb_check(frames_offered == 0, $sformatf("the Disabled port offered %0d frames", frames_offered));

  // Port 1 back to Master
  err_wait_quiet(0, 1, 2.0);
  err_wait_still(0, 1);
  err_port_write(0, 1, RoleMaster, port_speed[0][1], 1'b0, effect_cycle);
  err_run_intervals(3);
  err_check_all();
  err_finish();
  foreach (abandoned[i]) begin
    tb_check(!err_done(0, 0, abandoned[i]), $sformatf("exchange %0d gave a result after the change that ended it",
                                                      abandoned[i]));
  end
  change_checks = err_change_checks[0][0];
  tb_check(change_checks >= 4, $sformatf("the state right after a change was compared %0d times", change_checks));
  for (int c = 0; c < 2; c++) begin
    for (int p = 0; p < 2; p++) begin
      tb_check(err_model[c][p].as_capable, $sformatf("core %0d port %0d is not asCapable at the end", c, p));
    end
  end
  if (err_truth_samples != 0) measure("err_role_delay_error", err_delay_error_max, "ns", ErrDelayTarget);
endtask

// No frame on a link, nor on its way to it from either core
function automatic bit err_link_idle(input int l);
  for (int dir = 0; dir < 2; dir++) begin
    int c;
    int p;
    ts_stream stream;
    c = links[l].core[dir];
    p = links[l].port[dir];
    stream = tx_stream[c][p];
    if (stream.tx_words.size() != 0 || stream.queue.size() != 0 || stream.faults.injected.size() != 0) return 1'b0;
    if (msg_open[c][p] || msg_current[c][p] != null) return 1'b0;
    if (tx_decoder[c][p].in_frame || rx_decoder[links[l].core[1-dir]][links[l].port[1-dir]].in_frame) return 1'b0;
    foreach (stream.rx_store[slot]) if (stream.rx_store[slot] !== XgmiiIdleWord) return 1'b0;
  end
  return 1'b1;
endfunction

// Idle for 32 cycles, so that the last frame's stamp and record are out
task automatic err_wait_link_idle(input int l);
  int waited;
  int idle;
  waited = 0;
  idle = 0;
  while (idle < 32 && waited < 50000) begin
    wait_negedge(links[l].core[0]);
    idle = err_link_idle(l) ? idle + 1 : 0;
    waited++;
  end
  tb_check(waited < 50000, $sformatf("link %0d did not fall idle", l));
endtask

// The link and both PCS models move to a new speed while no frame is on the
// link. The latency registers are written first.
task automatic err_switch_link(input int l, input omp_speed_e speed, output longint switch_fs);
  int c[2];
  int p[2];
  for (int side = 0; side < 2; side++) begin
    c[side] = links[l].core[side];
    p[side] = links[l].port[side];
  end
  err_wait_link_idle(l);
  fork
    err_latency_write(c[0], p[0], latency_register(rx_pcs_latency_fs(speed)),
                      latency_register(tx_pcs_latency_fs(speed)));
    err_latency_write(c[1], p[1], latency_register(rx_pcs_latency_fs(speed)),
                      latency_register(tx_pcs_latency_fs(speed)));
  join
  err_wait_link_idle(l);
  for (int side = 0; side < 2; side++) begin
    ts_stream stream;
    port_speed[c[side]][p[side]] = speed;
    stream = new(c[side], p[side], speed, now_fs() + longint'($urandom_range(0, 32'(word_fs(speed) - 1))));
    stream.bg_load_pct = bg_load_pct[c[side]][p[side]];
    stream.bg_max_bytes = bg_max_bytes;
    tx_stream[c[side]][p[side]] = stream;
    tx_decoder[c[side]][p[side]].medium_offset_fs = tx_pcs_latency_fs(speed);
    rx_decoder[c[side]][p[side]].medium_offset_fs = -rx_pcs_latency_fs(speed);
    rx_word_fs[c[side]][p[side]] = word_fs(speed);
    set_latency_model(c[side], p[side], speed);
  end
  for (int dir = 0; dir < 2; dir++) begin
    ts_stream source;
    source = tx_stream[c[dir]][p[dir]];
    source.linked = 1'b1;
    source.faults = links[l].faults[dir];
    rx_source[c[1-dir]][p[1-dir]] = source;
    rx_slot0_fs[c[1-dir]][p[1-dir]] = source.slot0_fs + tx_pcs_latency_fs(speed) +
        links[l].delay_fs[dir] + rx_pcs_latency_fs(speed);
  end
  switch_fs = now_fs();
  $display("link %0d: %s from %0.3f ns", l, speed_name(speed), real'(switch_fs) / 1.0e6);
endtask

task automatic err_speed_change_test();
  omp_speed_e speeds[$];
  logic [15:0] abandoned[$];
  ts_stamp_audit_t total;

  err_log_interval = -14;
  num_cores = 2;
  for (int p = 0; p < 2; p++) begin
    void'(err_join(0, p, 1, p, err_random_delay_fs(), err_random_delay_fs()));
    err_active[0][p] = 1'b1;
    err_active[1][p] = 1'b1;
    err_truth[0][p] = 1'b1;
    err_truth[1][p] = 1'b1;
  end
  err_bring_up();
  err_run_intervals(3);
  err_check_all();
  total = '{default: 0};

  speeds = '{Speed1G, Speed2G5, Speed10G};
  foreach (speeds[i]) begin
    ts_frame request;
    longint effect[2];
    longint switch_fs;

    // Both ends change with core 0's exchange waiting for its response
    err_wait_request(0, 0, request);
    abandoned.push_back(request.ptp.seq_id);
    wait_until_edge(0, request.end_cycle + TxStampCycles + 4);
    fork
      begin
        err_wait_still(0, 0);
        err_port_write(0, 0, RoleMaster, speeds[i], 1'b0, effect[0]);
      end
      begin
        err_wait_still(1, 0);
        err_port_write(1, 0, RoleMaster, speeds[i], 1'b0, effect[1]);
      end
    join
    $display("port 0 of both cores: %s from cycles %0d and %0d, exchange %0d of core 0 open",
             speed_name(speeds[i]), effect[0], effect[1], request.ptp.seq_id);
    err_switch_link(err_link[0][0], speeds[i], switch_fs);
    wait_cycles(0, 1600);
    err_checkpoint(0, 0);
    err_checkpoint(1, 0);

    // Running again, with stamps as exact as before
    err_run_intervals(4);
    err_check_all();
    for (int c = 0; c < 2; c++) begin
      ts_stamp_audit_t audit;
      audit = '{default: 0};
      audit_responder_stamps(c, 0, switch_fs, now_fs(), audit);
      $display("core %0d port 0 at %s: %0d t2 (worst %0.6f ns), %0d t3 (worst %0.6f ns)", c,
               speed_name(speeds[i]), audit.rx_count, audit.rx_worst_ns, audit.tx_count,
               audit.tx_worst_ns);
      tb_check(audit.rx_count >= 2 && audit.tx_count >= 2, $sformatf(
               "core %0d port 0 at %s: %0d t2 and %0d t3 checked", c, speed_name(speeds[i]),
               audit.rx_count, audit.tx_count));
      audit_add(total, audit);
      tb_check(err_seen_status[c][0][2:0] == 3'b111, $sformatf(
               "core %0d port 0: PD_STATUS flags %03b four intervals after the change to %s", c,
               err_seen_status[c][0][2:0], speed_name(speeds[i])));
    end
  end
  err_finish();
  foreach (abandoned[i]) begin
    tb_check(!err_done(0, 0, abandoned[i]), $sformatf("exchange %0d gave a result after the change that ended it",
                                                      abandoned[i]));
  end
  tb_check(err_change_checks[0][0] >= 2 && err_change_checks[1][0] >= 2, $sformatf(
           "the state right after a change was compared %0d and %0d times", err_change_checks[0][0],
           err_change_checks[1][0]));
  for (int c = 0; c < 2; c++) begin
    for (int p = 0; p < 2; p++) begin
      tb_check(err_model[c][p].as_capable, $sformatf("core %0d port %0d is not asCapable at the end", c, p));
    end
  end
  measure("err_speed_stamp_rx_error", total.rx_worst_ns, "ns", 0.01);
  measure("err_speed_stamp_tx_error", total.tx_worst_ns, "ns", 0.01);
  if (err_truth_samples != 0) measure("err_speed_delay_error", err_delay_error_max, "ns", ErrDelayTarget);
endtask

// Eight ports

// Core 0 with every port at the shortest interval: ports 0 to 3 to ports 0
// to 3 of core 1, ports 4 to 7 to those of core 2, at mixed speeds
task automatic err_eight_ports_test();
  omp_speed_e speeds[8];
  int unsigned ticks;
  int value;

  if (NumPorts != 8) begin
    tb_fail($sformatf("eight_ports needs a testbench of eight ports (+define+TS_TB_PORTS=8), this one has %0d",
                      NumPorts));
    return;
  end
  ticks = 24;
  if ($value$plusargs("TICKS=%d", value)) ticks = value;
  speeds = '{Speed10G, Speed10G, Speed2G5, Speed1G, Speed10G, Speed2G5, Speed10G, Speed1G};
  err_log_interval = -16;
  num_cores = 3;
  for (int p = 0; p < 8; p++) begin
    int peer;
    int peer_port;
    peer = (p < 4) ? 1 : 2;
    peer_port = p % 4;
    port_speed[0][p] = speeds[p];
    port_speed[peer][peer_port] = speeds[p];
    void'(err_join(0, p, peer, peer_port, err_random_delay_fs(), err_random_delay_fs()));
    err_active[0][p] = 1'b1;
    err_active[peer][peer_port] = 1'b1;
    err_truth[0][p] = 1'b1;
    err_truth[peer][peer_port] = 1'b1;
  end
  err_bring_up();
  err_run_intervals(ticks);
  err_check_all();
  err_finish();
  for (int p = 0; p < 8; p++) begin
    err_model_t model;
    model = err_model[0][p];
    tb_check(err_seen_count[0][p][CntPdLost] == 0 && err_seen_count[0][p][CntPdEgressTimeout] == 0 &&
             err_seen_count[0][p][CntPdNoMatch] == 0 && err_seen_count[0][p][CntTxUnmatched] == 0,
             $sformatf("core 0 port %0d: PD_LOST %0d, PD_EGRESS_TIMEOUT %0d, PD_NO_MATCH %0d, TX_UNMATCHED %0d",
                       p, err_seen_count[0][p][CntPdLost], err_seen_count[0][p][CntPdEgressTimeout],
                       err_seen_count[0][p][CntPdNoMatch], err_seen_count[0][p][CntTxUnmatched]));
    tb_check(err_seen_status[0][p][2:0] == 3'b111, $sformatf(
             "core 0 port %0d: PD_STATUS flags %03b, expected 111", p, err_seen_status[0][p][2:0]));
    tb_check(model.exchanges_started + 2 >= ticks && model.exchanges_done + 1 >= model.exchanges_started,
             $sformatf("core 0 port %0d: %0d exchanges started and %0d complete in %0d ticks", p,
                       model.exchanges_started, model.exchanges_done, ticks));
  end
  tb_check(err_resp_count >= 16 * (ticks - 4) && err_fu_count >= 16 * (ticks - 4), $sformatf(
           "%0d Pdelay_Resp and %0d Pdelay_Resp_Follow_Up timed", err_resp_count, err_fu_count));
  measure("err_eight_ports_delay_error", err_delay_error_max, "ns", ErrDelayTarget);
endtask

// Sync path running

// Core 0 is the grandmaster on ports 0 and 1, and core 1 a bridge joined to
// it port by port. Peer delay runs every tick on every port. Register names
// of the servo words come from the register tests.
localparam int unsigned ErrLockTarget = 32;
localparam logic [31:0] ErrSlavePortMask = 32'h70;
localparam int ErrPdelayLog = -16;

int err_sync_log;
int err_sync_links[2];
omp_ts_role_e err_bridge_role[2];
longint err_tick_fs_value;
real err_relock_worst;

function automatic logic [31:0] err_slave_status(input int p, input bit locked);
  return (locked ? RegsStatusLocked : 32'd0) | RegsStatusSlaveValid | (32'(p) << 4);
endfunction

task automatic err_wait_ticks(input real count);
  wait_us(real'(err_tick_fs_value) * count / 1.0e9);
endtask

// Gains and step threshold scaled from their values at 2^-3 s
task automatic err_chain_configure(input int c);
  int shift;
  shift = -3 - err_sync_log;
  configure_core(c);
  apb_write(c, RegSyncCtrl, {24'd0, 8'(err_sync_log)});
  apb_write(c, RegsServoKp, ServoKpDefault << shift);
  apb_write(c, RegsServoKi, ServoKiDefault << shift);
  apb_write(c, RegsStepThresh, StepThreshDefault >> shift);
  apb_write(c, RegIrqEnable, RegsIrqMask);
  for (int p = 0; p < 2; p++) begin
    configure_port(c, p, (c == 0) ? RoleMaster : err_bridge_role[p], ErrPdelayLog);
  end
endtask

task automatic err_wait_capable(input int c, input int p, input real limit_ticks);
  logic [31:0] status;
  longint limit_fs;
  limit_fs = now_fs() + longint'(limit_ticks * real'(err_tick_fs_value));
  do begin
    wait_us(1.0);
    reg_read(c, port_addr(p, PortPdStatus), status);
  end while (status[0] != 1'b1 && now_fs() < limit_fs);
  tb_check(status[0] == 1'b1, $sformatf("core %0d port %0d: not asCapable after %0.1f ticks", c, p,
                                        limit_ticks));
endtask

// Polls SERVO_STATUS a sixteenth of a tick apart until it shows a value
// under a mask. Gives the ticks waited, or -1 at the limit.
task automatic err_wait_servo(input int c, input logic [31:0] mask, input logic [31:0] value,
                              input real limit_ticks, output real waited);
  logic [31:0] status;
  longint start_fs;
  start_fs = now_fs();
  forever begin
    reg_read(c, RegsServoStatus, status);
    if ((status & mask) == value) begin
      waited = real'(now_fs() - start_fs) / real'(err_tick_fs_value);
      return;
    end
    if (real'(now_fs() - start_fs) > limit_ticks * real'(err_tick_fs_value)) begin
      waited = -1.0;
      return;
    end
    wait_us(real'(err_tick_fs_value) / 16.0e9);
  end
endtask

task automatic err_clear_irq(input int c);
  apb_write(c, RegIrqStatus, 32'hFFFF_FFFF);
endtask

function automatic logic [15:0] err_sync_counter(input int p, input int unsigned k);
  return regs_counter_addr(p, k);
endfunction

// Both ends of link p up, then the grandmaster set far from the bridge's
// time so that the first result steps, then the lock
task automatic err_chain_bring_up(input omp_ts_role_e role0, input omp_ts_role_e role1,
                                  input int log_interval);
  real waited;
  err_oscillators();
  if (NumPorts < 2) $fatal(1, "the Sync chain needs two ports");
  num_cores = 2;
  err_log_interval = ErrPdelayLog;
  err_sync_log = log_interval;
  err_bridge_role[0] = role0;
  err_bridge_role[1] = role1;
  err_relock_worst = 0.0;
  for (int c = 0; c < 2; c++) ptp_check_on[c] = 1'b0;
  for (int p = 0; p < 2; p++) begin
    longint delay_fs;
    delay_fs = err_random_delay_fs();
    err_sync_links[p] = err_join(0, p, 1, p, delay_fs, delay_fs);
  end
  harness_start();
  err_tick_fs_value = pdelay_interval_fs(ErrPdelayLog);
  for (int c = 0; c < 2; c++) begin
    fork
      automatic int core = c;
      err_chain_configure(core);
    join_none
  end
  wait fork;
  for (int p = 0; p < 2; p++) if (err_bridge_role[p] != RoleDisabled) err_wait_capable(1, p, 20.0);

  apb_write(0, RegSetSecHi, 32'd0);
  apb_write(0, RegSetSecLo, 32'd1_766_000_000);
  apb_write(0, RegSetNs, $urandom_range(0, NsPerSecond - 1));
  apb_write(0, RegSetFrac, $urandom_range(0, 16'hFFFF));
  regs_set_grandmaster(0, 1'b1);
  apb_write(0, RegTimeCmd, 32'd1);
  err_wait_servo(1, RegsStatusLocked, RegsStatusLocked, real'(ErrLockTarget << (err_sync_log + 16)) + 16.0,
                 waited);
  tb_check(waited >= 0.0, "core 1: the servo did not lock behind the grandmaster");
  $display("core 1: locked %0.2f ticks after the grandmaster started", waited);
  err_wait_ticks(real'(4 << (err_sync_log + 16)));
endtask

// Message frames of a port's stream from a cycle on
function automatic int unsigned err_offers(input int c, input int p, input logic [3:0] kind,
                                           input longint from_cycle, input longint to_cycle = NeverCycle);
  int unsigned count;
  count = 0;
  for (int i = 0; i < msg_log[c][p].size(); i++) begin
    ts_frame frame;
    frame = msg_log[c][p][i];
    if (frame.cut || frame.ptp == null || frame.ptp.msg_type != kind) continue;
    if (frame.offer_cycle >= from_cycle && frame.offer_cycle < to_cycle) count++;
  end
  return count;
endfunction

function automatic int unsigned err_offers_any(input int c, input int p, input longint from_cycle);
  int unsigned count;
  count = 0;
  for (int i = 0; i < msg_log[c][p].size(); i++) if (msg_log[c][p][i].offer_cycle >= from_cycle) count++;
  return count;
endfunction

function automatic bit err_offered_seq(input int c, input int p, input logic [3:0] kind,
                                       input logic [15:0] seq_id, input longint from_cycle);
  for (int i = 0; i < msg_log[c][p].size(); i++) begin
    ts_frame frame;
    frame = msg_log[c][p][i];
    if (frame.cut || frame.ptp == null || frame.offer_cycle < from_cycle) continue;
    if (frame.ptp.msg_type == kind && frame.ptp.seq_id == seq_id) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic ts_frame err_last_offer_before(input int c, input int p, input logic [3:0] kind,
                                                  input longint cycle);
  for (int i = msg_log[c][p].size() - 1; i >= 0; i--) begin
    ts_frame frame;
    frame = msg_log[c][p][i];
    if (frame.cut || frame.ptp == null || frame.offer_cycle >= cycle) continue;
    if (frame.ptp.msg_type == kind) return frame;
  end
  return null;
endfunction

// Next frame of a type on a port's stream, logged once its last word is
// taken. Returns at the falling edge after that.
task automatic err_wait_offer(input int c, input int p, input logic [3:0] kind, input real limit_ticks,
                              output ts_frame frame);
  int index;
  longint limit_fs;
  index = msg_log[c][p].size();
  limit_fs = now_fs() + longint'(limit_ticks * real'(err_tick_fs_value));
  frame = null;
  while (frame == null && now_fs() < limit_fs) begin
    wait_negedge(c);
    while (index < msg_log[c][p].size() && frame == null) begin
      if (!msg_log[c][p][index].cut && msg_log[c][p][index].ptp != null &&
          msg_log[c][p][index].ptp.msg_type == kind) begin
        frame = msg_log[c][p][index];
      end
      index++;
    end
  end
endtask

// Next frame of a type from core 0 at a port of core 1
task automatic err_wait_from_master(input int p, input logic [3:0] kind, output ts_frame frame);
  int index;
  index = rx_frames[1][p].size();
  frame = null;
  repeat (200000) begin
    wait_negedge(1);
    while (index < rx_frames[1][p].size() && frame == null) begin
      if (rx_frames[1][p][index].is_type(omp_ts_msg_e'(kind)) && rx_frames[1][p][index].fcs_ok &&
          rx_frames[1][p][index].ptp.source_clock == core_clock_id(0)) begin
        frame = rx_frames[1][p][index];
      end
      index++;
    end
    if (frame != null) break;
  end
  tb_check(frame != null, $sformatf("core 1 port %0d: no frame of type %0h from the grandmaster", p, kind));
endtask

function automatic ts_frame err_find_wire(input ts_frame queue[$], input logic [3:0] kind,
                                          input logic [15:0] seq_id, input longint from_cycle);
  foreach (queue[i]) begin
    if (queue[i].ptp == null || queue[i].end_cycle < from_cycle) continue;
    if (queue[i].ptp.msg_type == kind && queue[i].ptp.seq_id == seq_id) return queue[i];
  end
  return null;
endfunction

task automatic err_read_counter(input int c, input int p, input int unsigned k, output int unsigned value);
  logic [31:0] word;
  reg_read(c, regs_counter_addr(p, k), word);
  value = word;
endtask

task automatic err_read_rate(input int c, output logic [39:0] rate);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(c, RegRateLo, low);
  reg_read(c, RegRateHi, high);
  rate = {high[7:0], low};
endtask

// A change of role at a bridge port. Right after it the port's peer delay
// results are invalid and its lost count is zero, its interrupt bit tells
// whether it was asCapable, and unless Disabled it starts its next exchange
// at the next tick with the next sequenceId.
task automatic err_bridge_role_write(input int p, input omp_ts_role_e role, input bit was_capable,
                                     input string what, output longint effect_cycle);
  logic [31:0] status;
  logic [31:0] irq_status;
  ts_frame previous;
  ts_frame request;
  err_port_write(1, p, role, port_speed[1][p], 1'b0, effect_cycle);
  err_bridge_role[p] = role;
  reg_read(1, port_addr(p, PortPdStatus), status);
  tb_check(status[2:0] == 3'b000 && status[31:16] == 16'd0, $sformatf(
           "core 1 port %0d: PD_STATUS 0x%08h right after %s, expected no result and no lost count", p,
           status, what));
  reg_read(1, RegIrqStatus, irq_status);
  tb_check(irq_status[p] == was_capable, $sformatf(
           "core 1 port %0d: IRQ_STATUS 0x%08h after %s, expected bit %0d %0b", p, irq_status, what,
           p, was_capable));
  apb_write(1, RegIrqStatus, 32'(1) << p);
  previous = err_last_offer_before(1, p, MsgPdelayReq, effect_cycle);
  if (role == RoleDisabled) return;
  err_wait_offer(1, p, MsgPdelayReq, 2.0, request);
  tb_check(request != null && request.offer_cycle >= effect_cycle &&
           request.offer_cycle <= effect_cycle + CoreCfg.tick_cycles + ErrTickWindow + ErrOfferSlack,
           $sformatf("core 1 port %0d: first Pdelay_Req after %s in cycle %0d, change in cycle %0d", p,
                     what, (request == null) ? -1 : request.offer_cycle, effect_cycle));
  if (request != null && previous != null) begin
    tb_check(request.ptp.seq_id == previous.ptp.seq_id + 16'd1, $sformatf(
             "core 1 port %0d: Pdelay_Req %0d after %s follows %0d", p, request.ptp.seq_id, what,
             previous.ptp.seq_id));
  end
  $display("core 1 port %0d: %s from cycle %0d, next Pdelay_Req %0d offered in cycle %0d", p, what,
           effect_cycle, (request == null) ? 0 : request.ptp.seq_id,
           (request == null) ? -1 : request.offer_cycle);
endtask

// The new Slave port takes over once asCapable, holdover ends at its first
// result and the servo locks again. The relock counts in sync intervals
// from the call, which comes right after the change.
task automatic err_expect_relock(input int p, input string what);
  real waited;
  real relock;
  longint start_fs;
  start_fs = now_fs();
  err_wait_servo(1, RegsStatusSlaveValid | ErrSlavePortMask, RegsStatusSlaveValid | (32'(p) << 4), 12.0,
                 waited);
  tb_check(waited >= 0.0, $sformatf("core 1: port %0d never became the Slave port after %s", p, what));
  err_wait_servo(1, RegsStatusHoldover, 32'd0, real'(3 << (err_sync_log + 16)) + 2.0, waited);
  tb_check(waited >= 0.0, $sformatf("core 1: holdover did not end after %s", what));
  err_wait_servo(1, RegsStatusLocked, RegsStatusLocked, real'(ErrLockTarget << (err_sync_log + 16)) + 4.0,
                 waited);
  tb_check(waited >= 0.0, $sformatf("core 1: the servo did not lock again after %s", what));
  relock = real'(now_fs() - start_fs) / real'(err_tick_fs_value) / real'(1 << (err_sync_log + 16));
  $display("core 1: Slave on port %0d after %s, locked %0.2f intervals after the change", p, what, relock);
  if (relock > err_relock_worst) err_relock_worst = relock;
  reg_expect(1, RegsServoStatus, err_slave_status(p, 1'b1), {"SERVO_STATUS after ", what});
endtask

// Bridge roles with the servo running: a Master port's exchange abandoned
// by Passive and back, the Slave lost between a Sync and its Follow_Up, the
// Slave moved to the other port, Slave to Passive, back to port 0, Disabled
// and back
task automatic err_role_sync_test();
  longint effect;
  longint mark;
  logic [31:0] value;
  logic [39:0] rate_first;
  logic [39:0] rate_last;
  int unsigned unmatched_before;
  int unsigned unmatched_after;
  int unsigned steps_locked;
  ts_frame sync;
  ts_frame arrival;
  ts_frame master_sync;
  ts_frame follow_up;
  ts_frame on_wire;
  logic [31:0] offset_low;

  err_chain_bring_up(RoleSlave, RoleMaster, -16);
  reg_expect(1, RegsServoStatus, err_slave_status(0, 1'b1), "SERVO_STATUS locked on port 0");
  reg_read(1, RegsServoSteps, value);
  steps_locked = value;
  tb_check(err_offers(1, 1, MsgSync, edge_count[1] - 4 * CoreCfg.tick_cycles) >= 3, $sformatf(
           "core 1 port 1 sent %0d Syncs in four ticks as a Master port",
           err_offers(1, 1, MsgSync, edge_count[1] - 4 * CoreCfg.tick_cycles)));
  err_clear_irq(1);

  // Master to Passive with a Sync of port 1 waiting for its egress stamp:
  // the stamp finds the slot closed and no Follow_Up is sent
  err_read_counter(1, 1, CntTxUnmatched, unmatched_before);
  err_wait_offer(1, 1, MsgSync, 2.0, sync);
  tb_check(sync != null, "core 1 port 1 offered no Sync");
  err_bridge_role_write(1, RolePassive, 1'b1, "Master to Passive", effect);
  err_wait_ticks(4.0);
  on_wire = (sync == null) ? null : err_find_wire(tx_frames[1][1], MsgSync, sync.ptp.seq_id, sync.offer_cycle);
  tb_check(on_wire != null && on_wire.end_cycle + TxStampCycles > effect, $sformatf(
           "core 1 port 1: the Sync was not waiting for its stamp at the change in cycle %0d", effect));
  if (sync != null) begin
    tb_check(!err_offered_seq(1, 1, MsgFollowUp, sync.ptp.seq_id, sync.offer_cycle), $sformatf(
             "core 1 port 1: Follow_Up %0d sent for a Sync abandoned by the change", sync.ptp.seq_id));
  end
  err_read_counter(1, 1, CntTxUnmatched, unmatched_after);
  tb_check(unmatched_after > unmatched_before, $sformatf(
           "core 1 port 1: TX_UNMATCHED %0d to %0d across the change, the Sync's stamp was not counted",
           unmatched_before, unmatched_after));
  tb_check(err_offers(1, 1, MsgSync, effect) == 0 && err_offers(1, 1, MsgFollowUp, effect) == 0, $sformatf(
           "core 1 port 1: %0d Syncs and %0d Follow_Ups offered while Passive", err_offers(1, 1, MsgSync, effect),
           err_offers(1, 1, MsgFollowUp, effect)));
  tb_check(err_offers(1, 1, MsgPdelayReq, effect) >= 3, "core 1 port 1 ran no peer delay while Passive");
  reg_expect(1, RegsServoStatus, err_slave_status(0, 1'b1), "SERVO_STATUS with port 1 Passive");
  regs_expect_irq_servo(1, 3'b000, "with port 1 Passive");

  // Passive back to Master: Syncs again once asCapable
  err_bridge_role_write(1, RoleMaster, 1'b1, "Passive to Master", effect);
  err_wait_capable(1, 1, 4.0);
  err_wait_ticks(4.0);
  tb_check(err_offers(1, 1, MsgSync, effect) >= 2 && err_offers(1, 1, MsgFollowUp, effect) >= 2, $sformatf(
           "core 1 port 1: %0d Syncs and %0d Follow_Ups back as a Master port", err_offers(1, 1, MsgSync, effect),
           err_offers(1, 1, MsgFollowUp, effect)));
  reg_expect(1, RegsServoStatus, err_slave_status(0, 1'b1), "SERVO_STATUS with port 1 Master again");
  err_clear_irq(1);

  // Slave to Master after a Sync's record and before its Follow_Up: the
  // waiting Sync is dropped, so the Master Sync it set off gets no
  // Follow_Up, and with no Slave no Master port sends
  err_wait_from_master(0, MsgSync, arrival);
  wait_until_edge(1, arrival.end_cycle + RxReleaseCycles + 3);
  err_bridge_role_write(0, RoleMaster, 1'b1, "Slave to Master", effect);
  reg_expect(1, RegsServoStatus, RegsStatusHoldover, "SERVO_STATUS right after the Slave became Master");
  err_read_rate(1, rate_first);
  err_wait_ticks(4.0);
  on_wire = err_find_wire(rx_frames[1][0], MsgFollowUp, arrival.ptp.seq_id, arrival.end_cycle);
  tb_check(on_wire != null && on_wire.end_cycle + RxReleaseCycles > effect, $sformatf(
           "core 1 port 0: the Follow_Up of Sync %0d came before the change in cycle %0d",
           arrival.ptp.seq_id, effect));
  master_sync = null;
  for (int i = 0; i < msg_log[1][1].size(); i++) begin
    if (master_sync == null && msg_log[1][1][i].ptp != null && msg_log[1][1][i].ptp.msg_type == MsgSync &&
        msg_log[1][1][i].offer_cycle > arrival.end_cycle + RxReleaseCycles) begin
      master_sync = msg_log[1][1][i];
    end
  end
  tb_check(master_sync != null && master_sync.offer_cycle < effect + 64, $sformatf(
           "core 1 port 1: no Master Sync for the Slave Sync %0d released before the change",
           arrival.ptp.seq_id));
  if (master_sync != null) begin
    tb_check(!err_offered_seq(1, 1, MsgFollowUp, master_sync.ptp.seq_id, master_sync.offer_cycle), $sformatf(
             "core 1 port 1: Follow_Up %0d sent although its Slave Sync was dropped", master_sync.ptp.seq_id));
  end
  for (int p = 0; p < 2; p++) begin
    tb_check(err_offers(1, p, MsgSync, effect + 64) == 0, $sformatf(
             "core 1 port %0d: %0d Syncs with no Slave port", p, err_offers(1, p, MsgSync, effect + 64)));
  end
  err_read_rate(1, rate_last);
  tb_check(rate_last == rate_first, $sformatf("core 1: RATE 0x%010h moved to 0x%010h in holdover",
                                              rate_first, rate_last));
  reg_expect(1, RegsServoStatus, RegsStatusHoldover, "SERVO_STATUS with no Slave port");
  regs_expect_irq_servo(1, 3'b011, "after the Slave port became Master");

  // Port 1 Master to Slave, and port 0 may then not be Slave
  err_clear_irq(1);
  err_bridge_role_write(1, RoleSlave, 1'b1, "Master to Slave", effect);
  err_port_write(1, 0, RoleSlave, port_speed[1][0], 1'b1, mark);
  err_expect_relock(1, "the Slave moved to port 1");
  regs_expect_irq_servo(1, 3'b011, "after the lock on port 1");
  mark = edge_count[1];
  err_wait_ticks(3.0);
  tb_check(err_offers(1, 0, MsgSync, mark) >= 2 && err_offers(1, 0, MsgFollowUp, mark) >= 2, $sformatf(
           "core 1 port 0: %0d Syncs and %0d Follow_Ups as a Master port behind port 1",
           err_offers(1, 0, MsgSync, mark), err_offers(1, 0, MsgFollowUp, mark)));
  err_clear_irq(1);

  // Slave to Passive while the Sync receipt job of a pair runs, which
  // starts 5 cycles after the Follow_Up's record and answers 36 cycles
  // later. Its answer is dropped, so OFFSET keeps the last result and the
  // Master Sync of that pair gets no Follow_Up. Then holdover, and no
  // Master port sends.
  err_wait_from_master(1, MsgSync, arrival);
  reg_read(1, RegsOffsetLo, offset_low);
  err_wait_from_master(1, MsgFollowUp, follow_up);
  tb_check(follow_up.ptp.seq_id == arrival.ptp.seq_id, $sformatf(
           "core 1 port 1: Follow_Up %0d came after Sync %0d", follow_up.ptp.seq_id, arrival.ptp.seq_id));
  wait_until_edge(1, follow_up.end_cycle + RxReleaseCycles + 8);
  err_bridge_role_write(1, RolePassive, 1'b1, "Slave to Passive", effect);
  tb_check(effect > follow_up.end_cycle + RxReleaseCycles + 5 &&
           effect < follow_up.end_cycle + RxReleaseCycles + 41, $sformatf(
           "core 1 port 1: the change in cycle %0d missed the Sync receipt job of the Follow_Up released in cycle %0d",
           effect, follow_up.end_cycle + RxReleaseCycles));
  reg_expect(1, RegsServoStatus, RegsStatusHoldover, "SERVO_STATUS right after the Slave became Passive");
  reg_expect(1, RegsOffsetLo, offset_low, "OFFSET_LO after a change during the Sync receipt job");
  master_sync = null;
  for (int i = 0; i < msg_log[1][0].size(); i++) begin
    if (master_sync == null && msg_log[1][0][i].ptp != null && msg_log[1][0][i].ptp.msg_type == MsgSync &&
        msg_log[1][0][i].offer_cycle > arrival.end_cycle + RxReleaseCycles) begin
      master_sync = msg_log[1][0][i];
    end
  end
  tb_check(master_sync != null && master_sync.offer_cycle < effect, $sformatf(
           "core 1 port 0: no Master Sync for the Slave Sync %0d", arrival.ptp.seq_id));
  if (master_sync != null) begin
    tb_check(!err_offered_seq(1, 0, MsgFollowUp, master_sync.ptp.seq_id, master_sync.offer_cycle), $sformatf(
             "core 1 port 0: Follow_Up %0d sent although the job of its Slave pair was dropped",
             master_sync.ptp.seq_id));
  end
  err_read_rate(1, rate_first);
  err_wait_ticks(4.0);
  for (int p = 0; p < 2; p++) begin
    tb_check(err_offers(1, p, MsgSync, effect + 64) == 0, $sformatf(
             "core 1 port %0d: %0d Syncs with the Slave Passive", p, err_offers(1, p, MsgSync, effect + 64)));
  end
  err_read_rate(1, rate_last);
  tb_check(rate_last == rate_first, $sformatf("core 1: RATE 0x%010h moved to 0x%010h in holdover",
                                              rate_first, rate_last));
  regs_expect_irq_servo(1, 3'b011, "after the Slave became Passive");
  err_clear_irq(1);

  // Port 0 Master back to Slave
  err_bridge_role_write(0, RoleSlave, 1'b1, "Master to Slave", effect);
  err_expect_relock(0, "the Slave came back to port 0");
  regs_expect_irq_servo(1, 3'b011, "after the lock on port 0");
  err_clear_irq(1);

  // Passive to Disabled: port 1 sends nothing, the servo is not touched
  err_bridge_role_write(1, RoleDisabled, 1'b1, "Passive to Disabled", effect);
  err_wait_ticks(4.0);
  tb_check(err_offers_any(1, 1, effect) == 0, $sformatf("core 1 port 1 offered %0d frames while Disabled",
                                                       err_offers_any(1, 1, effect)));
  reg_read(1, port_addr(1, PortPdStatus), value);
  tb_check(value == 32'd0, $sformatf("core 1 port 1: PD_STATUS 0x%08h while Disabled", value));
  reg_expect(1, RegsServoStatus, err_slave_status(0, 1'b1), "SERVO_STATUS with port 1 Disabled");
  regs_expect_irq_servo(1, 3'b000, "with port 1 Disabled");

  // Disabled to Master
  err_bridge_role_write(1, RoleMaster, 1'b0, "Disabled to Master", effect);
  err_wait_capable(1, 1, 4.0);
  mark = edge_count[1];
  err_wait_ticks(3.0);
  tb_check(err_offers(1, 1, MsgSync, mark) >= 2 && err_offers(1, 1, MsgFollowUp, mark) >= 2, $sformatf(
           "core 1 port 1: %0d Syncs and %0d Follow_Ups after Disabled to Master",
           err_offers(1, 1, MsgSync, mark), err_offers(1, 1, MsgFollowUp, mark)));
  err_clear_irq(1);

  // Slave to Disabled and back: holdover, nothing sent on port 0 and no
  // Master Sync on port 1
  err_bridge_role_write(0, RoleDisabled, 1'b1, "Slave to Disabled", effect);
  reg_expect(1, RegsServoStatus, RegsStatusHoldover, "SERVO_STATUS right after the Slave was Disabled");
  err_wait_ticks(4.0);
  tb_check(err_offers_any(1, 0, effect) == 0 && err_offers(1, 1, MsgSync, effect + 64) == 0, $sformatf(
           "core 1: %0d frames on Disabled port 0 and %0d Syncs on port 1 with no Slave",
           err_offers_any(1, 0, effect), err_offers(1, 1, MsgSync, effect + 64)));
  regs_expect_irq_servo(1, 3'b011, "after the Slave was Disabled");
  err_clear_irq(1);
  err_bridge_role_write(0, RoleSlave, 1'b0, "Disabled to Slave", effect);
  err_expect_relock(0, "the Slave came back from Disabled");
  reg_expect(1, RegsServoStatus, err_slave_status(0, 1'b1), "SERVO_STATUS at the end");
  reg_expect(1, RegsServoSteps, steps_locked, "SERVO_STEPS, no step through the changes");
  for (int p = 0; p < 2; p++) begin
    err_read_counter(1, p, RegsCntSyncReceiptTimeout, unmatched_after);
    tb_check(unmatched_after == 0, $sformatf("core 1 port %0d: SYNC_RECEIPT_TIMEOUT %0d", p, unmatched_after));
  end
  measure("err_role_sync_relock", err_relock_worst, "intervals", real'(ErrLockTarget));
endtask

// Lost responses at the Slave port: as many as PD_CTRL.ALLOWED_LOST in a
// row keep it asCapable and the servo locked. Two more make it lose
// asCapable for an interval, so the servo holds over, and the next complete
// exchange brings both back.
task automatic err_lost_slave_test();
  int link;
  int toward;
  int unsigned lost_before;
  int unsigned lost_after;
  int unsigned value;
  int unsigned steps_before;
  int unsigned not_capable;
  int unsigned not_locked;
  int unsigned holdover_seen;
  longint holdover_fs;
  longint relocked_fs;
  real relock;
  logic [31:0] status;
  logic [31:0] servo;
  ts_frame request;

  err_chain_bring_up(RoleSlave, RoleMaster, -16);
  link = err_sync_links[0];
  toward = err_dir_to[1][0];
  reg_read(1, RegsServoSteps, status);
  steps_before = status;
  err_clear_irq(1);

  // The allowed count
  err_read_counter(1, 0, CntPdLost, lost_before);
  err_wait_offer(1, 0, MsgPdelayReq, 2.0, request);
  for (int i = 0; i < ErrAllowedLost; i++) links[link].drop_next(toward, int'(MsgPdelayResp));
  not_capable = 0;
  not_locked = 0;
  for (int i = 0; i < 64; i++) begin
    wait_us(real'(err_tick_fs_value) / 16.0e9);
    reg_read(1, port_addr(0, PortPdStatus), status);
    reg_read(1, RegsServoStatus, servo);
    if (!status[0]) not_capable++;
    if (servo != err_slave_status(0, 1'b1)) not_locked++;
  end
  err_read_counter(1, 0, CntPdLost, lost_after);
  tb_check(lost_after - lost_before == ErrAllowedLost, $sformatf(
           "core 1 port 0: PD_LOST went up by %0d for %0d responses dropped", lost_after - lost_before,
           ErrAllowedLost));
  tb_check(not_capable == 0 && not_locked == 0, $sformatf(
           "core 1 port 0: not asCapable at %0d and the servo not locked at %0d of 64 reads with %0d lost in a row",
           not_capable, not_locked, ErrAllowedLost));
  reg_read(1, RegIrqStatus, status);
  tb_check(status == 32'd0, $sformatf("core 1: IRQ_STATUS 0x%08h after the allowed losses", status));

  // Two beyond it
  err_read_counter(1, 0, CntPdLost, lost_before);
  err_wait_offer(1, 0, MsgPdelayReq, 2.0, request);
  for (int i = 0; i < ErrAllowedLost + 2; i++) links[link].drop_next(toward, int'(MsgPdelayResp));
  not_capable = 0;
  holdover_seen = 0;
  holdover_fs = -1;
  relocked_fs = -1;
  for (int i = 0; i < 160; i++) begin
    wait_us(real'(err_tick_fs_value) / 16.0e9);
    reg_read(1, port_addr(0, PortPdStatus), status);
    reg_read(1, RegsServoStatus, servo);
    if (!status[0]) not_capable++;
    if (servo == RegsStatusHoldover) begin
      holdover_seen++;
      if (holdover_fs < 0) holdover_fs = now_fs();
    end
    if (holdover_fs >= 0 && relocked_fs < 0 && servo == err_slave_status(0, 1'b1)) relocked_fs = now_fs();
  end
  tb_check(not_capable >= 8 && holdover_seen >= 8 && relocked_fs >= 0, $sformatf(
           "core 1 port 0: not asCapable at %0d and in holdover without Slave at %0d of 160 reads, %0d lost in a row, %0s",
           not_capable, holdover_seen, ErrAllowedLost + 2, (relocked_fs >= 0) ? "locked again" : "not locked again"));
  if (relocked_fs >= 0) err_relock_worst = real'(relocked_fs - holdover_fs) / real'(err_tick_fs_value);
  $display("core 1: locked %0.2f intervals after holdover was first read", err_relock_worst);
  err_read_counter(1, 0, CntPdLost, lost_after);
  tb_check(lost_after - lost_before == ErrAllowedLost + 2, $sformatf(
           "core 1 port 0: PD_LOST went up by %0d for %0d responses dropped", lost_after - lost_before,
           ErrAllowedLost + 2));
  reg_read(1, RegIrqStatus, status);
  tb_check(status[0] && status[1] == 1'b0, $sformatf(
           "core 1: IRQ_STATUS 0x%08h, expected port 0's asCapable bit alone of the port bits", status));
  relock = err_relock_worst;
  err_expect_relock(0, "two responses lost beyond the allowed count");
  err_relock_worst = relock;
  regs_expect_irq_servo(1, 3'b011, "after the relock");
  reg_read(1, port_addr(0, PortPdStatus), status);
  tb_check(status[2:0] == 3'b111 && status[31:16] == 16'd0, $sformatf(
           "core 1 port 0: PD_STATUS 0x%08h after the relock", status));
  reg_expect(1, RegsServoSteps, steps_before, "SERVO_STEPS, no step through the holdover");
  err_read_counter(1, 0, RegsCntSyncReceiptTimeout, value);
  tb_check(value == 0, $sformatf("core 1 port 0: SYNC_RECEIPT_TIMEOUT %0d", value));
  measure("err_lost_slave_relock", err_relock_worst, "intervals", real'(ErrLockTarget));
endtask

// A grandmaster Sync that the port drops, then one sent as a preemptable
// mPacket, which the taps skip. Each exchange ends by its egress time-out,
// two ticks with Syncs every four ticks, and gets no Follow_Up. The end
// station sees neither Sync and stays locked.
task automatic err_egress_sync_test();
  int faults[2];
  string names[2];
  logic [15:0] seq_id;
  longint offer_cycle;
  int unsigned counts_before[2][5];
  int unsigned counts_after[2][5];
  int unsigned kinds[5];

  err_chain_bring_up(RoleSlave, RoleMaster, -14);
  apb_write(0, RegPdCtrl, {16'd0, 8'd2, 4'(ErrAllowedLost), 4'(ErrWindow)});
  faults = '{ErrFaultDrop, ErrFaultPreempt};
  names = '{"dropped", "preemptable"};
  kinds = '{RegsCntSyncEgressTimeout, CntTxUnmatched, CntRxSync, RegsCntSyncFuNoMatch, RegsCntSyncFuTimeout};
  foreach (faults[f]) begin
    longint follow_from;
    ts_frame arrived;
    for (int k = 0; k < 5; k++) begin
      err_read_counter(0, 0, kinds[k], counts_before[0][k]);
      err_read_counter(1, 0, kinds[k], counts_before[1][k]);
    end
    err_clear_irq(1);
    err_egress_fault(0, 0, faults[f], MsgSync, 0, seq_id, offer_cycle);
    err_wait_ticks(10.0);
    for (int k = 0; k < 5; k++) begin
      err_read_counter(0, 0, kinds[k], counts_after[0][k]);
      err_read_counter(1, 0, kinds[k], counts_after[1][k]);
    end
    $display("Sync %0d %s: SYNC_EGRESS_TIMEOUT +%0d, TX_UNMATCHED +%0d at core 0; RX_SYNC +%0d at core 1",
             seq_id, names[f], counts_after[0][0] - counts_before[0][0], counts_after[0][1] - counts_before[0][1],
             counts_after[1][2] - counts_before[1][2]);
    tb_check(counts_after[0][0] - counts_before[0][0] == 1, $sformatf(
             "Sync %0d %s: core 0 port 0 SYNC_EGRESS_TIMEOUT went up by %0d, expected 1", seq_id,
             names[f], counts_after[0][0] - counts_before[0][0]));
    tb_check(counts_after[0][1] == counts_before[0][1], $sformatf(
             "Sync %0d %s: core 0 port 0 TX_UNMATCHED went up by %0d", seq_id, names[f],
             counts_after[0][1] - counts_before[0][1]));
    tb_check(!err_offered_seq(0, 0, MsgFollowUp, seq_id, offer_cycle), $sformatf(
             "Sync %0d %s: core 0 sent its Follow_Up", seq_id, names[f]));
    tb_check(err_offered_seq(0, 0, MsgFollowUp, seq_id + 16'd1, offer_cycle), $sformatf(
             "Sync %0d %s: the next Sync %0d got no Follow_Up", seq_id, names[f], seq_id + 16'd1));
    arrived = err_find_wire(rx_frames[1][0], MsgSync, seq_id, offer_cycle);
    tb_check(arrived == null || !arrived.sfd_ok, $sformatf(
             "Sync %0d %s: it reached core 1 as an express frame", seq_id, names[f]));
    tb_check(counts_after[1][3] == counts_before[1][3] && counts_after[1][4] == counts_before[1][4], $sformatf(
             "Sync %0d %s: core 1 counted SYNC_FU_NO_MATCH +%0d, SYNC_FU_TIMEOUT +%0d", seq_id, names[f],
             counts_after[1][3] - counts_before[1][3], counts_after[1][4] - counts_before[1][4]));
    reg_expect(1, RegsServoStatus, err_slave_status(0, 1'b1), {"core 1 SERVO_STATUS after a Sync ", names[f]});
    regs_expect_irq_servo(1, 3'b000, {"after a Sync ", names[f]});
  end
  err_read_counter(1, 0, RegsCntSyncReceiptTimeout, counts_after[1][0]);
  tb_check(counts_after[1][0] == 0, $sformatf("core 1 port 0: SYNC_RECEIPT_TIMEOUT %0d", counts_after[1][0]));
endtask

// Speed of the Slave's link to 1 Gb/s and back to 10 Gb/s at both ends,
// with the servo locked: asCapable falls at the change, the servo holds
// over, and peer delay, the Slave and the lock come back with exact stamps
// at the new speed
task automatic err_speed_sync_test();
  omp_speed_e speeds[2];
  ts_stamp_audit_t total;
  ts_frame follow_up;
  logic [31:0] status;

  err_chain_bring_up(RoleSlave, RoleMaster, -16);
  total = '{default: 0};
  speeds = '{Speed1G, Speed10G};
  foreach (speeds[i]) begin
    longint effect[2];
    longint switch_fs;
    longint mark;
    err_clear_irq(1);

    // Between a Follow_Up and the next Sync
    err_wait_from_master(0, MsgFollowUp, follow_up);
    wait_cycles(1, 200);
    fork
      err_port_write(0, 0, RoleMaster, speeds[i], 1'b0, effect[0]);
      err_port_write(1, 0, RoleSlave, speeds[i], 1'b0, effect[1]);
    join
    reg_expect(1, RegsServoStatus, RegsStatusHoldover, {"SERVO_STATUS right after the change to ",
                                                         speed_name(speeds[i])});
    for (int c = 0; c < 2; c++) begin
      reg_read(c, port_addr(0, PortPdStatus), status);
      tb_check(status[2:0] == 3'b000 && status[31:16] == 16'd0, $sformatf(
               "core %0d port 0: PD_STATUS 0x%08h right after the change to %s", c, status,
               speed_name(speeds[i])));
    end
    err_switch_link(err_sync_links[0], speeds[i], switch_fs);
    mark = edge_count[1];
    err_expect_relock(0, {"the change to ", speed_name(speeds[i])});
    reg_read(1, RegIrqStatus, status);
    tb_check(status[0] && status[9:8] == 2'b11, $sformatf(
             "core 1: IRQ_STATUS 0x%08h after the change to %s, expected port 0, LOCK_CHANGE and HOLDOVER_CHANGE",
             status, speed_name(speeds[i])));
    err_wait_ticks(8.0);
    tb_check(err_offers(1, 1, MsgSync, mark) >= 4, $sformatf(
             "core 1 port 1: %0d Syncs since the change to %s", err_offers(1, 1, MsgSync, mark),
             speed_name(speeds[i])));
    for (int c = 0; c < 2; c++) begin
      ts_stamp_audit_t audit;
      audit = '{default: 0};
      audit_responder_stamps(c, 0, switch_fs, now_fs(), audit);
      $display("core %0d port 0 at %s: %0d t2 (worst %0.6f ns), %0d t3 (worst %0.6f ns)", c,
               speed_name(speeds[i]), audit.rx_count, audit.rx_worst_ns, audit.tx_count,
               audit.tx_worst_ns);
      tb_check(audit.rx_count >= 4 && audit.tx_count >= 4, $sformatf(
               "core %0d port 0 at %s: %0d t2 and %0d t3 checked", c, speed_name(speeds[i]),
               audit.rx_count, audit.tx_count));
      audit_add(total, audit);
    end
  end
  reg_expect(1, RegsServoSteps, 32'd1, "SERVO_STEPS, the first step alone");
  measure("err_speed_sync_relock", err_relock_worst, "intervals", real'(ErrLockTarget));
  measure("err_speed_sync_stamp_rx_error", total.rx_worst_ns, "ns", 0.01);
  measure("err_speed_sync_stamp_tx_error", total.tx_worst_ns, "ns", 0.01);
endtask

// Two more reasons for the Slave port to lose asCapable, each followed by
// holdover and a relock: a second Pdelay_Resp to one of its requests, and a
// meanLinkDelay above PD_DELAY_THRESH
task automatic err_capable_slave_test();
  int unsigned multiple_before;
  int unsigned multiple_after;
  int unsigned high_before;
  int unsigned high_after;
  int unsigned steps_before;
  int unsigned holdover_seen;
  logic [31:0] value;
  logic [31:0] status;
  ts_frame request;
  ts_ptp_msg message;
  real waited;

  err_chain_bring_up(RoleSlave, RoleMaster, -16);
  reg_read(1, RegsServoSteps, value);
  steps_before = value;
  err_clear_irq(1);

  // A second responder answers one request
  err_read_counter(1, 0, CntPdMultiple, multiple_before);
  err_wait_request(1, 0, request);
  message = err_response(1, 0, MsgPdelayResp, request.ptp.seq_id);
  err_send_message(1, 0, message);
  err_wait_servo(1, '1, RegsStatusHoldover, 2.0, waited);
  tb_check(waited >= 0.0, "core 1: no holdover after a second Pdelay_Resp at the Slave port");
  err_read_counter(1, 0, CntPdMultiple, multiple_after);
  tb_check(multiple_after - multiple_before == 1, $sformatf(
           "core 1 port 0: PD_MULTIPLE went up by %0d for one second response", multiple_after - multiple_before));
  reg_read(1, RegIrqStatus, status);
  tb_check(status[0] && status[9], $sformatf(
           "core 1: IRQ_STATUS 0x%08h after a second response, expected port 0 and HOLDOVER_CHANGE", status));
  err_expect_relock(0, "a second response");
  err_clear_irq(1);

  // A threshold below the link's delay, then back
  err_read_counter(1, 0, CntPdDelayHigh, high_before);
  apb_write(1, RegPdDelayThresh, 32'(links[err_sync_links[0]].delay_fs[0] / FsPerNs) - 20);
  // The port stays Slave until its next exchange completes, up to a tick
  // after the write
  holdover_seen = 0;
  for (int i = 0; i < 48; i++) begin
    wait_us(real'(err_tick_fs_value) / 16.0e9);
    reg_read(1, RegsServoStatus, value);
    if (value == RegsStatusHoldover) holdover_seen++;
  end
  err_read_counter(1, 0, CntPdDelayHigh, high_after);
  reg_read(1, port_addr(0, PortPdStatus), status);
  tb_check(holdover_seen >= 28 && value == RegsStatusHoldover && status[0] == 1'b0 &&
           high_after - high_before >= 2, $sformatf(
           "core 1: holdover at %0d of 48 reads, PD_STATUS 0x%08h, PD_DELAY_HIGH +%0d with the threshold below the delay",
           holdover_seen, status, high_after - high_before));
  reg_read(1, RegIrqStatus, status);
  tb_check(status[0] && status[9:8] == 2'b11, $sformatf(
           "core 1: IRQ_STATUS 0x%08h after a delay above the threshold, expected port 0, LOCK_CHANGE and HOLDOVER_CHANGE",
           status));
  err_clear_irq(1);
  apb_write(1, RegPdDelayThresh, 32'(ErrThreshNs));
  err_read_counter(1, 0, CntPdDelayHigh, high_before);
  err_expect_relock(0, "the threshold was raised again");
  err_read_counter(1, 0, CntPdDelayHigh, high_after);
  tb_check(high_after == high_before, $sformatf("core 1 port 0: PD_DELAY_HIGH went on counting, %0d to %0d",
                                                high_before, high_after));
  reg_expect(1, RegsServoSteps, steps_before, "SERVO_STEPS, no step through the holdovers");
  measure("err_capable_slave_relock", err_relock_worst, "intervals", real'(ErrLockTarget));
endtask
