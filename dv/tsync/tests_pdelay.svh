// Peer delay tests
task automatic run_pdelay_test(input string name, output bit found);
  found = 1'b1;
  if (test_name_is(name, "pd_link_10g")) pd_link_test(Speed10G);
  else if (test_name_is(name, "pd_link_2g5")) pd_link_test(Speed2G5);
  else if (test_name_is(name, "pd_link_1g")) pd_link_test(Speed1G);
  else if (test_name_is(name, "pd_response_time")) pd_response_time_test();
  else if (test_name_is(name, "pd_seq_wrap")) pd_scenario_test("seq_wrap");
  else if (test_name_is(name, "pd_lost_resp_fu")) pd_scenario_test("lost_resp_fu");
  else if (test_name_is(name, "pd_lost_resp")) pd_scenario_test("lost_resp");
  else if (test_name_is(name, "pd_two_responders")) pd_scenario_test("two_responders");
  else if (test_name_is(name, "pd_bad_fcs")) pd_scenario_test("bad_fcs");
  else if (test_name_is(name, "pd_delay_high")) pd_scenario_test("delay_high");
  else found = 1'b0;
endtask

typedef omp_ts_ref_pkg::pdelay_model pd_model_t;
typedef omp_ts_ref_pkg::port_setup pd_setup_t;
typedef omp_ts_ref_pkg::ts_wide_t pd_wide_t;

localparam int unsigned PdWindow = 8;
localparam int unsigned PdAllowedLost = 2;
localparam int unsigned PdEgressTimeout = 64;
localparam longint unsigned PdThreshNs = 100000;
localparam int unsigned PdResponseTarget = 64;
localparam int unsigned PdWaitedCycles = 8;
localparam real PdNrrTarget = 2.0e-9;
localparam real PdDelayTarget = 0.05;

// A check is only compared if no event came this many cycles before its
// first read, so that the arithmetic has finished, or during its reads
localparam longint PdQuietCycles = 1500;

// Message frames are logged when their last word is taken, so events are
// applied only this far behind the present
localparam int unsigned PdLogLagCycles = 600;

localparam logic [63:0] PdScriptedClock = 64'h0A0B_0CFF_FE0D_0E0F;
localparam logic [15:0] PdScriptedPort = 16'd7;

// Test state
string pd_scenario;
int pd_log_interval;
int pd_port_log[NumCores][NumPorts];
bit pd_active[NumCores][NumPorts];
bit pd_linked[NumCores][NumPorts];
int pd_peer_core[NumCores][NumPorts];
int pd_link_of[NumCores][NumPorts];
int pd_dir_to[NumCores][NumPorts];

// Model and event cursors of each port
pd_model_t pd_model[NumCores][NumPorts];
int unsigned pd_msg_next[NumCores][NumPorts];
int unsigned pd_tx_next[NumCores][NumPorts];
int unsigned pd_rx_next[NumCores][NumPorts];
longint pd_last_event[NumCores][NumPorts];
ts_ptp_msg pd_expect_resp[NumCores][NumPorts];
longint pd_resp_trigger[NumCores][NumPorts];
ts_ptp_msg pd_expect_fu[NumCores][NumPorts];
longint pd_fu_trigger[NumCores][NumPorts];
int unsigned pd_irq_cleared_at[NumCores][NumPorts];
bit pd_irq_unknown[NumCores][NumPorts];
logic [15:0] pd_completed_seq[NumCores][NumPorts][$];

// Results
int unsigned pd_messages_checked;
int unsigned pd_message_errors;
int unsigned pd_checkpoints;
int unsigned pd_unclear_checkpoints;
int unsigned pd_resp_latency_max;
int unsigned pd_fu_latency_max;
int unsigned pd_resp_count;
int unsigned pd_fu_count;
int unsigned pd_resp_waited;
int unsigned pd_fu_waited;
int unsigned pd_collider_sent;
int unsigned pd_collider_seen;
int unsigned pd_nrr_exact;
int unsigned pd_nrr_one_off;
int unsigned pd_true_samples;
real pd_nrr_error_max;
real pd_delay_error_max;
real pd_span_min_us;
int unsigned pd_not_capable_seen[NumCores][NumPorts];
int unsigned pd_irq_seen[NumCores][NumPorts];
logic [31:0] pd_last_counters[NumCores][NumPorts][NumCounters];

// Scripted second responder
bit pd_second_responder;
int unsigned pd_second_answers;

// Bring-up

function automatic longint pd_interval_cycles(input int c, input int p);
  return longint'(CoreCfg.tick_cycles) << (16 + pd_port_log[c][p]);
endfunction

function automatic logic [31:0] pd_ctrl_word(input int unsigned window,
                                              input int unsigned allowed_lost,
                                              input int unsigned timeout);
  return {16'd0, 8'(timeout), 4'(allowed_lost), 4'(window)};
endfunction

function automatic void pd_join(input int c_a, input int p_a, input int c_b, input int p_b,
                                input longint delay_ab_fs, input longint delay_ba_fs);
  int link;
  link = link_connect(c_a, p_a, c_b, p_b, delay_ab_fs, delay_ba_fs);
  pd_active[c_a][p_a] = 1'b1;
  pd_active[c_b][p_b] = 1'b1;
  pd_linked[c_a][p_a] = 1'b1;
  pd_linked[c_b][p_b] = 1'b1;
  pd_port_log[c_a][p_a] = pd_log_interval;
  pd_port_log[c_b][p_b] = pd_log_interval;
  pd_peer_core[c_a][p_a] = c_b;
  pd_peer_core[c_b][p_b] = c_a;
  pd_link_of[c_a][p_a] = link;
  pd_link_of[c_b][p_b] = link;
  pd_dir_to[c_a][p_a] = 1;
  pd_dir_to[c_b][p_b] = 0;
endfunction

task automatic pd_configure_core(input int c);
  logic [31:0] enable;
  configure_core(c);
  apb_write(c, RegPdCtrl, pd_ctrl_word(PdWindow, PdAllowedLost, PdEgressTimeout));
  apb_write(c, RegPdDelayThresh, 32'(PdThreshNs));
  enable = '0;
  for (int p = 0; p < NumPorts; p++) if (pd_active[c][p]) enable[p] = 1'b1;
  apb_write(c, RegIrqEnable, enable);
  for (int p = 0; p < NumPorts; p++) begin
    pd_setup_t setup;
    if (!pd_active[c][p]) continue;
    setup = new(core_clock_id(c), p, port_mac(c, p), pd_port_log[c][p]);
    setup.domain = cfg_domain[c];
    setup.window = PdWindow;
    setup.allowed_lost = PdAllowedLost;
    setup.delay_thresh_ns = PdThreshNs;
    pd_model[c][p] = new(setup);
    pd_msg_next[c][p] = 0;
    pd_tx_next[c][p] = 0;
    pd_rx_next[c][p] = 0;
    pd_last_event[c][p] = -NeverCycle;
    pd_expect_resp[c][p] = null;
    pd_expect_fu[c][p] = null;
    pd_irq_cleared_at[c][p] = 0;
    pd_irq_unknown[c][p] = 1'b0;
  end
  for (int p = 0; p < NumPorts; p++) begin
    if (pd_active[c][p]) configure_port(c, p, RoleMaster, pd_port_log[c][p]);
    else if (pd_linked[c][p]) configure_port(c, p, RoleDisabled, pd_port_log[c][p]);
  end
endtask

// Links are joined by the caller, then both cores start together. Two
// oscillators at +100 and -100 ppm give a ratio 200.02 ppm from 1, just past
// the bound beyond which a ratio is not used, so the default is 99.9 ppm.
task automatic pd_bring_up();
  if (!$test$plusargs("PPM0=")) core_ppm[0] = 99.9;
  if (!$test$plusargs("PPM1=")) core_ppm[1] = -99.9;
  harness_start();
  fork
    begin
      for (int c = 0; c < num_cores; c++) begin
        fork
          automatic int core = c;
          pd_configure_core(core);
        join_none
      end
      wait fork;
    end
  join
endtask

function automatic longint pd_delay_arg(input string name, input longint fallback_fs);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return longint'(value) * FsPerNs;
  return fallback_fs;
endfunction

function automatic longint pd_random_delay_fs();
  return longint'($urandom_range(100_000, 1_000_000)) * 1000 + longint'($urandom_range(0, 999));
endfunction

// Events of one port, in the order the core sees them: a message offered on
// its stream, an egress stamp returned, a record released

function automatic longint pd_next_msg(input int c, input int p);
  if (pd_msg_next[c][p] >= msg_log[c][p].size()) return NeverCycle;
  return msg_log[c][p][pd_msg_next[c][p]].offer_cycle;
endfunction

function automatic longint pd_next_tx(input int c, input int p);
  if (pd_tx_next[c][p] >= tx_frames[c][p].size()) return NeverCycle;
  return tx_frames[c][p][pd_tx_next[c][p]].end_cycle + TxStampCycles;
endfunction

function automatic longint pd_next_rx(input int c, input int p);
  if (pd_rx_next[c][p] >= rx_frames[c][p].size()) return NeverCycle;
  return rx_frames[c][p][pd_rx_next[c][p]].end_cycle + RxReleaseCycles;
endfunction

// Frames that neither tap takes, such as background traffic, are no events
function automatic bit pd_rx_relevant(input int c, input int p, input ts_frame frame);
  return omp_ts_ref_pkg::judge_frame(frame, pd_model[c][p].setup.domain) != omp_ts_ref_pkg::RxIgnored;
endfunction

function automatic bit pd_tx_relevant(input int c, input int p, input ts_frame frame);
  return pd_tap_frame(frame, pd_model[c][p].setup.domain);
endfunction

function automatic longint pd_next_event(input int c, input int p);
  longint next;
  next = pd_next_msg(c, p);
  for (int unsigned i = pd_tx_next[c][p]; i < tx_frames[c][p].size(); i++) begin
    if (pd_tx_relevant(c, p, tx_frames[c][p][i])) begin
      if (tx_frames[c][p][i].end_cycle + TxStampCycles < next) next = tx_frames[c][p][i].end_cycle + TxStampCycles;
      break;
    end
  end
  for (int unsigned i = pd_rx_next[c][p]; i < rx_frames[c][p].size(); i++) begin
    if (pd_rx_relevant(c, p, rx_frames[c][p][i])) begin
      if (rx_frames[c][p][i].end_cycle + RxReleaseCycles < next) next = rx_frames[c][p][i].end_cycle + RxReleaseCycles;
      break;
    end
  end
  return next;
endfunction

function automatic void pd_message_check(input int c, input int p, input ts_ptp_msg expected,
                                         input ts_frame frame);
  string difference;
  pd_messages_checked++;
  tb_check_count++;
  difference = omp_ts_ref_pkg::compare_messages(expected, frame.ptp, frame.bytes);
  if (difference != "") begin
    pd_message_errors++;
    tb_fail($sformatf("core %0d port %0d: %s offered in cycle %0d differs (seen/expected):%s", c,
                      p, frame.ptp.describe(), frame.offer_cycle, difference));
  end
endfunction

function automatic void pd_apply_msg(input int c, input int p, input ts_frame frame);
  pd_model_t model;
  ts_ptp_msg expected;
  int unsigned latency;
  model = pd_model[c][p];
  if (frame.ptp == null) begin
    tb_fail($sformatf("core %0d port %0d: message frame that is no gPTP frame: %s", c, p,
                      bytes_hex(frame.bytes)));
    return;
  end
  model.sent(frame.ptp.msg_type);
  case (frame.ptp.msg_type)
    MsgPdelayReq: begin
      expected = model.start_exchange();
      pd_message_check(c, p, expected, frame);
    end
    MsgPdelayResp: begin
      if (pd_expect_resp[c][p] == null) begin
        tb_fail($sformatf("core %0d port %0d: Pdelay_Resp %0d offered in cycle %0d with no request open",
                          c, p, frame.ptp.seq_id, frame.offer_cycle));
        return;
      end
      pd_message_check(c, p, pd_expect_resp[c][p], frame);
      latency = int'(frame.offer_cycle - pd_resp_trigger[c][p]);
      pd_resp_count++;
      if (latency >= PdWaitedCycles) pd_resp_waited++;
      if (latency > pd_resp_latency_max) pd_resp_latency_max = latency;
      if (latency > PdResponseTarget) begin
        tb_fail($sformatf("core %0d port %0d: Pdelay_Resp %0d offered %0d cycles after its record",
                          c, p, frame.ptp.seq_id, latency));
      end
      pd_expect_resp[c][p] = null;
    end
    MsgPdelayRespFollowUp: begin
      if (pd_expect_fu[c][p] == null) begin
        tb_fail($sformatf(
                "core %0d port %0d: Pdelay_Resp_Follow_Up %0d offered in cycle %0d with no stamp back",
                c, p, frame.ptp.seq_id, frame.offer_cycle));
        return;
      end
      pd_message_check(c, p, pd_expect_fu[c][p], frame);
      latency = int'(frame.offer_cycle - pd_fu_trigger[c][p]);
      pd_fu_count++;
      if (latency >= PdWaitedCycles) pd_fu_waited++;
      if (latency > pd_fu_latency_max) pd_fu_latency_max = latency;
      if (latency > PdResponseTarget) begin
        tb_fail($sformatf(
                "core %0d port %0d: Pdelay_Resp_Follow_Up %0d offered %0d cycles after its stamp",
                c, p, frame.ptp.seq_id, latency));
      end
      pd_expect_fu[c][p] = null;
    end
    default: begin
      tb_fail($sformatf("core %0d port %0d: unexpected message %s", c, p, frame.ptp.describe()));
    end
  endcase
endfunction

// Stamp of a frame by the model, held against the harness's own working of
// the same formula
function automatic omp_ts_stamp_t pd_frame_stamp(input int c, input int p, input ts_frame frame);
  omp_ts_stamp_t stamp;
  stamp = omp_ts_ref_pkg::frame_stamp(clock_model[c], frame, (frame.dir == DirTx) ?
                                      cfg_tx_latency[c][p] : cfg_rx_latency[c][p]);
  if (frame.spec_valid && omp_ts_ref_pkg::stamp_units(stamp) != pd_wide_t'(frame.spec_stamp)) begin
    tb_fail($sformatf("testbench models: stamp %s against %0d for %s",
                      omp_ts_ref_pkg::stamp_text(stamp), frame.spec_stamp, frame.describe()));
  end
  return stamp;
endfunction

// The transmit tap parses as the receive tap does, without the FCS
function automatic bit pd_tap_frame(input ts_frame frame, input logic [7:0] domain);
  if (frame.ptp == null || !frame.sfd_ok || frame.error_end || frame.bytes.size() < 19) return 1'b0;
  return frame.ptp.major_sdo_id == MajorSdoId && frame.ptp.version == VersionPtp &&
      frame.ptp.domain == domain;
endfunction

function automatic void pd_apply_tx(input int c, input int p, input ts_frame frame,
                                    input longint cycle);
  pd_model_t model;
  omp_ts_stamp_t stamp;
  ts_ptp_msg follow_up;
  logic [3:0] kind;
  model = pd_model[c][p];
  if (!pd_tap_frame(frame, model.setup.domain)) return;
  kind = frame.ptp.msg_type;
  if (kind != MsgPdelayReq && kind != MsgPdelayResp && kind != MsgSync) return;
  stamp = pd_frame_stamp(c, p, frame);
  follow_up = model.transmitted(kind, frame.ptp.seq_id, stamp);
  if (follow_up != null) begin
    if (pd_expect_fu[c][p] != null) begin
      tb_fail($sformatf("core %0d port %0d: no Pdelay_Resp_Follow_Up for %0d before the next stamp",
                        c, p, pd_expect_fu[c][p].seq_id));
    end
    pd_expect_fu[c][p] = follow_up;
    pd_fu_trigger[c][p] = cycle;
  end
endfunction

function automatic void pd_apply_rx(input int c, input int p, input ts_frame frame,
                                    input longint cycle);
  pd_model_t model;
  omp_ts_ref_pkg::rx_verdict_e verdict;
  omp_ts_stamp_t stamp;
  model = pd_model[c][p];
  verdict = omp_ts_ref_pkg::judge_frame(frame, model.setup.domain);
  model.tap_verdict(verdict, (frame.ptp == null) ? 4'h0 : frame.ptp.msg_type);
  if (verdict != omp_ts_ref_pkg::RxRecord) return;
  stamp = pd_frame_stamp(c, p, frame);
  case (frame.ptp.msg_type)
    MsgPdelayReq: begin
      if (pd_expect_resp[c][p] != null) begin
        tb_fail($sformatf("core %0d port %0d: no Pdelay_Resp for %0d before the next request", c, p,
                          pd_expect_resp[c][p].seq_id));
      end
      pd_expect_resp[c][p] = model.receive_request(frame.ptp, stamp);
      pd_resp_trigger[c][p] = cycle;
    end
    MsgPdelayResp: model.receive_response(frame.ptp, stamp);
    MsgPdelayRespFollowUp: begin
      int unsigned done_before;
      done_before = model.exchanges_done;
      model.receive_follow_up(frame.ptp);
      if (model.exchanges_done != done_before) pd_completed_seq[c][p].push_back(model.open_seq);
    end
    default: ;
  endcase
endfunction

// Applies every event of a port before a cycle
function automatic void pd_advance(input int c, input int p, input longint before_cycle);
  forever begin
    longint next_msg;
    longint next_tx;
    longint next_rx;
    next_msg = pd_next_msg(c, p);
    next_tx = pd_next_tx(c, p);
    next_rx = pd_next_rx(c, p);
    if (next_rx <= next_tx && next_rx <= next_msg && next_rx < before_cycle) begin
      ts_frame frame;
      frame = rx_frames[c][p][pd_rx_next[c][p]];
      if (pd_rx_relevant(c, p, frame)) pd_last_event[c][p] = next_rx;
      pd_apply_rx(c, p, frame, next_rx);
      pd_rx_next[c][p]++;
    end else if (next_tx <= next_msg && next_tx < before_cycle) begin
      ts_frame frame;
      frame = tx_frames[c][p][pd_tx_next[c][p]];
      if (pd_tx_relevant(c, p, frame)) pd_last_event[c][p] = next_tx;
      pd_apply_tx(c, p, frame, next_tx);
      pd_tx_next[c][p]++;
    end else if (next_msg < before_cycle) begin
      pd_apply_msg(c, p, msg_log[c][p][pd_msg_next[c][p]]);
      pd_msg_next[c][p]++;
      pd_last_event[c][p] = next_msg;
    end else begin
      break;
    end
  end
endfunction

// Registers against the model

function automatic void pd_measure_truth(input int c, input int p, input logic [31:0] nrr_word,
                                         input logic [39:0] delay_word);
  pd_model_t model;
  int peer;
  int link;
  real rate_self;
  real rate_peer;
  real true_nrr;
  real true_delay;
  real nrr_error;
  real delay_error;
  real span_us;
  model = pd_model[c][p];
  if (!model.nrr_valid || model.last_window_depth < model.setup.window) return;
  peer = pd_peer_core[c][p];
  link = pd_link_of[c][p];
  rate_self = omp_ts_ref_pkg::clock_rate(LocalIncReset, clock_model[c].period_fs);
  rate_peer = omp_ts_ref_pkg::clock_rate(LocalIncReset, clock_model[peer].period_fs);
  true_nrr = rate_peer / rate_self;
  true_delay = real'(links[link].delay_fs[0] + links[link].delay_fs[1]) / 2.0e6 * rate_peer;
  nrr_error = 1.0 + real'($signed(nrr_word)) / 2.0 ** 41 - true_nrr;
  delay_error = real'($signed(delay_word)) / 65536.0 - true_delay;
  if (nrr_error < 0) nrr_error = -nrr_error;
  if (delay_error < 0) delay_error = -delay_error;
  span_us = omp_ts_ref_pkg::units_ns(model.last_window_span) / 1000.0;
  pd_true_samples++;
  if (nrr_error > pd_nrr_error_max) pd_nrr_error_max = nrr_error;
  if (delay_error > pd_delay_error_max) pd_delay_error_max = delay_error;
  if (pd_true_samples == 1 || span_us < pd_span_min_us) pd_span_min_us = span_us;
endfunction

task automatic pd_checkpoint(input int c, input int p);
  pd_model_t model;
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
  longint nrr_difference;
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

  // Model up to the first read, once every frame offered before it is logged
  wait_cycles(c, PdLogLagCycles);
  pd_advance(c, p, first_cycle);
  model = pd_model[c][p];
  where = $sformatf("core %0d port %0d cycle %0d", c, p, first_cycle);
  if (pd_last_event[c][p] > first_cycle - PdQuietCycles || pd_next_event(c, p) <= last_cycle) begin
    pd_unclear_checkpoints++;
    pd_irq_unknown[c][p] = 1'b1;
    return;
  end
  pd_checkpoints++;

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
    nrr_difference = longint'($signed(nrr_word)) - model.nrr;
    tb_check(nrr_difference == 0, $sformatf(
             "%s: NRR %0d, expected %0d (exact ratio %0d)", where, $signed(nrr_word), model.nrr,
             model.last_nrr_exact));
    if (nrr_difference == 0) pd_nrr_exact++;
    else pd_nrr_one_off++;
  end else begin
    nrr_difference = 0;
    tb_check(nrr_word == 32'd0, $sformatf("%s: NRR %0d while not valid", where, $signed(nrr_word)));
  end
  if (model.delay_valid) begin
    logic [39:0] expected;
    bit unused_error;
    expected = model.delay_word();
    if (delay_word != expected && nrr_difference != 0) begin
      expected = 40'(omp_ts_ref_pkg::link_delay_units(model.last_t4, model.last_t1, model.last_t3,
                                                      model.last_t2, longint'($signed(nrr_word)),
                                                      unused_error));
    end
    tb_check(delay_word == expected, $sformatf(
             "%s: LINK_DELAY %0d (%0.6f ns), expected %0d from t1 %s t2 %s t3 %s t4 %s NRR %0d",
             where, $signed(delay_word), real'($signed(delay_word)) / 65536.0, $signed(expected),
             omp_ts_ref_pkg::units_text(model.last_t1), omp_ts_ref_pkg::units_text(model.last_t2),
             omp_ts_ref_pkg::units_text(model.last_t3), omp_ts_ref_pkg::units_text(model.last_t4),
             model.nrr));
    pd_measure_truth(c, p, nrr_word, delay_word);
  end else begin
    tb_check(delay_word == '0, $sformatf("%s: LINK_DELAY %0d while not valid", where,
                                         $signed(delay_word)));
  end

  // Counters
  pd_last_counters[c][p] = counters;
  for (int k = 0; k < NumCounters; k++) begin
    tb_check(counters[k] >= model.counters_low[k] && counters[k] <= model.counters_high[k],
             $sformatf("%s: %s reads %0d, expected %0d to %0d", where,
                       omp_ts_ref_pkg::counter_name(ts_counter_e'(k)), counters[k],
                       model.counters_low[k], model.counters_high[k]));
  end

  // Interrupt
  if (!pd_irq_unknown[c][p]) begin
    irq_expected = model.as_capable_changes > pd_irq_cleared_at[c][p];
    tb_check(irq_status[p] == irq_expected, $sformatf(
             "%s: IRQ_STATUS bit %0d is %0b, expected %0b (%0d asCapable changes, %0d before the last clear)",
             where, p, irq_status[p], irq_expected, model.as_capable_changes,
             pd_irq_cleared_at[c][p]));
  end
  tb_check(irq_pin === ((irq_status & irq_enable) != 0), $sformatf(
           "%s: irq_o %0b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h", where, irq_pin, irq_status,
           irq_enable));
  if (irq_status[p]) pd_irq_seen[c][p]++;
  pd_irq_cleared_at[c][p] = model.as_capable_changes;
  pd_irq_unknown[c][p] = 1'b0;
  if (!model.as_capable && model.exchanges_done != 0) pd_not_capable_seen[c][p]++;
endtask

// Runs a number of Pdelay_Req intervals of core 0. Every active port is
// checked in the middle of each interval of its own core, and the scenario
// acts at core 0 port 0's checks.
task automatic pd_run(input int unsigned intervals);
  fork
    begin
      for (int c = 0; c < num_cores; c++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (!pd_active[c][p]) continue;
          fork
            automatic int core = c;
            automatic int port = p;
            automatic int unsigned count = int'(longint'(intervals) * pd_interval_cycles(0, 0) /
                                                pd_interval_cycles(c, p));
            pd_port_loop(core, port, count);
          join_none
        end
      end
      wait fork;
    end
  join
endtask

// Offer cycle of a port's first Pdelay_Req, or -1 if none comes in time
task automatic pd_first_request(input int c, input int p, output longint first_offer);
  longint limit;
  first_offer = -1;
  limit = edge_count[c] + 3 * pd_interval_cycles(c, p) + 4 * CoreCfg.tick_cycles;
  while (first_offer < 0) begin
    wait_cycles(c, 200);
    for (int i = 0; i < msg_log[c][p].size(); i++) begin
      if (msg_log[c][p][i].is_type(MsgPdelayReq)) begin
        first_offer = msg_log[c][p][i].offer_cycle;
        break;
      end
    end
    if (first_offer < 0 && edge_count[c] > limit) return;
  end
endtask

task automatic pd_port_loop(input int c, input int p, input int unsigned intervals);
  longint first_offer;
  pd_first_request(c, p, first_offer);
  if (first_offer < 0) begin
    tb_fail($sformatf("core %0d port %0d sent no Pdelay_Req", c, p));
    return;
  end

  for (int unsigned k = 0; k < intervals; k++) begin
    wait_until_edge(c, first_offer + longint'(k) * pd_interval_cycles(c, p) +
                    pd_interval_cycles(c, p) / 2);
    pd_checkpoint(c, p);
    if (c == 0 && p == 0) pd_scenario_step(k);
  end
endtask

// Scripted frames

function automatic ts_ptp_msg pd_scripted_message(input omp_ts_msg_e kind, input logic [15:0] seq_id);
  ts_ptp_msg message;
  message = new();
  message.set_type(kind);
  message.src_mac = 48'h02_00_5E_AA_00_07;
  message.source_clock = PdScriptedClock;
  message.source_port = PdScriptedPort;
  message.seq_id = seq_id;
  message.log_interval = (kind == MsgPdelayReq) ? 8'(pd_log_interval) : 8'sh7F;
  return message;
endfunction

// Sends a message on a link toward a port, with a good FCS or a bad one
function automatic void pd_send_to(input int c, input int p, input ts_ptp_msg message,
                                   input bit bad_fcs = 1'b0);
  byte unsigned bytes[$];
  ptp_frame_bytes(message, bytes);
  if (bad_fcs) bytes[bytes.size()-2] ^= 8'h5A;
  links[pd_link_of[c][p]].inject(pd_dir_to[c][p], bytes, 1'b0);
endfunction

// Second responder on core 0 port 0's link. It answers each Pdelay_Req of
// core 0 as soon as the request has arrived, so that its Pdelay_Resp comes
// first, and sends its follow-up once the real Pdelay_Resp has left, so that
// the exchange has both responses before either follow-up.
task automatic pd_second_responder_loop();
  int link;
  int arrived;
  int responses;
  link = pd_link_of[0][0];
  arrived = links[link].frames[pd_dir_to[1][0]].size();
  responses = tx_frames[1][0].size();
  forever begin
    ts_frame request;
    ts_ptp_msg message;
    logic [15:0] seq_id;
    wait_edge(1);
    if (!pd_second_responder) begin
      arrived = links[link].frames[pd_dir_to[1][0]].size();
      responses = tx_frames[1][0].size();
      continue;
    end
    if (links[link].frames[pd_dir_to[1][0]].size() == arrived) continue;
    request = links[link].frames[pd_dir_to[1][0]][arrived];
    arrived++;
    if (!request.is_type(MsgPdelayReq) || !request.fcs_ok) continue;
    seq_id = request.ptp.seq_id;

    // Pdelay_Resp at once, with the request's arrival in the peer's time
    message = pd_scripted_message(MsgPdelayResp, seq_id);
    message.requesting_clock = request.ptp.source_clock;
    message.requesting_port = request.ptp.source_port;
    message.body_sec = 48'd0;
    message.body_ns = 32'(local_stamp(1, request.medium_fs) >> 16);
    pd_send_to(0, 0, message);

    // Follow-up after the real Pdelay_Resp
    responses = tx_frames[1][0].size();
    repeat (2000) begin
      wait_edge(1);
      while (responses < tx_frames[1][0].size()) begin
        if (tx_frames[1][0][responses].is_type(MsgPdelayResp) &&
            tx_frames[1][0][responses].ptp.seq_id == seq_id) begin
          break;
        end
        responses++;
      end
      if (responses < tx_frames[1][0].size()) break;
    end
    message = pd_scripted_message(MsgPdelayRespFollowUp, seq_id);
    message.requesting_clock = request.ptp.source_clock;
    message.requesting_port = request.ptp.source_port;
    message.body_ns = 32'(local_stamp(1, request.medium_fs) >> 16) + 32'd700;
    pd_send_to(0, 0, message);
    pd_second_answers++;
    arrived = links[link].frames[pd_dir_to[1][0]].size();
  end
endtask

// Scripted requests toward a port whose own peer is Disabled, aimed so that
// the port's own Pdelay_Req is offered just before the Pdelay_Resp (even
// rounds) or the follow-up (odd rounds) is asked for. Each round measures
// the travel from injection to the record and from the record to the
// Pdelay_Resp's stamp, and the next round aims with them.
task automatic pd_collider(input int c, input int p, input int unsigned count);
  longint first_offer;
  longint travel;
  longint turnaround;
  longint interval;
  longint release_cycle;
  int offset;
  logic [15:0] seq_id;
  pd_first_request(c, p, first_offer);
  if (first_offer < 0) return;
  interval = pd_interval_cycles(c, p);
  travel = -1;
  turnaround = -1;
  seq_id = 16'd1000;
  for (int unsigned k = 2; k < count; k++) begin
    ts_ptp_msg request;
    longint inject_cycle;
    int unsigned rx_before;
    int unsigned tx_before;
    bit found;

    // Aim
    if (k % 2 == 0) offset = -20 + 2 * int'((k / 2) % 20);
    else offset = -6 + 2 * int'((k / 2) % 14) - int'(turnaround);
    if (travel < 0 || turnaround < 0) begin
      inject_cycle = first_offer + longint'(k) * interval - interval / 4;
    end else begin
      inject_cycle = first_offer + longint'(k) * interval + offset - travel;
    end
    wait_until_edge(c, inject_cycle);
    inject_cycle = edge_count[c];
    rx_before = rx_frames[c][p].size();
    tx_before = tx_frames[c][p].size();
    request = pd_scripted_message(MsgPdelayReq, seq_id);
    pd_send_to(c, p, request);
    pd_collider_sent++;

    // Record, then the Pdelay_Resp on the wire
    found = 1'b0;
    release_cycle = -1;
    repeat (interval / 2) begin
      wait_edge(c);
      for (int unsigned i = rx_before; i < rx_frames[c][p].size() && release_cycle < 0; i++) begin
        ts_frame frame;
        frame = rx_frames[c][p][i];
        if (frame.is_type(MsgPdelayReq) && frame.ptp.source_clock == PdScriptedClock &&
            frame.ptp.seq_id == seq_id) begin
          release_cycle = frame.end_cycle + RxReleaseCycles;
          travel = release_cycle - inject_cycle;
          pd_collider_seen++;
        end
      end
      if (release_cycle < 0) continue;
      for (int unsigned i = tx_before; i < tx_frames[c][p].size(); i++) begin
        ts_frame frame;
        frame = tx_frames[c][p][i];
        if (frame.is_type(MsgPdelayResp) && frame.ptp.requesting_clock == PdScriptedClock &&
            frame.ptp.seq_id == seq_id) begin
          turnaround = frame.end_cycle + TxStampCycles - release_cycle;
          found = 1'b1;
        end
      end
      if (found) break;
    end
    seq_id++;
  end
endtask

// Scenario steps, at core 0 port 0's check in the middle of interval k
task automatic pd_scenario_step(input int unsigned k);
  int link;
  int to_core0;
  int to_core1;
  link = pd_link_of[0][0];
  to_core0 = pd_dir_to[0][0];
  to_core1 = pd_dir_to[1][0];
  case (pd_scenario)
    "seq_wrap": begin
      if (k == 3 || k == 4) begin
        ts_ptp_msg request;
        request = pd_scripted_message(MsgPdelayReq, (k == 3) ? 16'd65535 : 16'd0);
        pd_send_to(1, 0, request);
      end
    end
    "lost_resp", "lost_resp_fu": begin
      omp_ts_msg_e kind;
      kind = (pd_scenario == "lost_resp") ? MsgPdelayResp : MsgPdelayRespFollowUp;

      // One loss, then two more than allowed in a row: the last of them
      // keeps the port not asCapable through a whole interval
      if (k == 3 || (k >= 6 && k <= 7 + PdAllowedLost)) links[link].drop_next(to_core0, int'(kind));
    end
    "two_responders": begin
      pd_second_responder = k >= 3 && k < 8;
    end
    "bad_fcs": begin
      case (k)
        3: links[link].corrupt_next(to_core1, int'(MsgPdelayReq));
        5: links[link].corrupt_next(to_core0, int'(MsgPdelayResp));
        7: links[link].corrupt_next(to_core0, int'(MsgPdelayRespFollowUp));
        9: begin
          ts_ptp_msg sync;
          ts_ptp_msg follow_up;
          sync = pd_scripted_message(MsgSync, 16'd100);
          follow_up = pd_scripted_message(MsgFollowUp, 16'd100);
          pd_send_to(0, 0, sync, 1'b1);
          pd_send_to(0, 0, follow_up, 1'b1);
        end
        default: ;
      endcase
    end
    "delay_high": begin
      longint unsigned threshold;
      if (k == 3 || k == 8) begin
        threshold = (k == 3) ? longint'(links[link].delay_fs[0] + links[link].delay_fs[1]) / 2_000_000 - 20 :
            PdThreshNs;
        apb_write(0, RegPdDelayThresh, 32'(threshold));
        pd_model[0][0].setup.delay_thresh_ns = threshold;
      end
    end
    default: ;
  endcase
endtask

// Totals at the end of a test

function automatic void pd_port_summary(input int c, input int p);
  pd_model_t model;
  model = pd_model[c][p];
  $display("core %0d port %0d: %0d exchanges started, %0d complete, asCapable %0b, %0d changes, lost %0d to %0d, unclear %0d",
           c, p, model.exchanges_started, model.exchanges_done, model.as_capable,
           model.as_capable_changes, model.counters_low[CntPdLost], model.counters_high[CntPdLost],
           model.unclear_events);
  for (int k = int'(CntPdNoMatch); k <= int'(CntPdMultiple); k++) begin
    if (model.counters_low[k] != model.counters_high[k]) begin
      $display("core %0d port %0d: %s read %0d at the last check, the rules allow %0d to %0d", c, p,
               omp_ts_ref_pkg::counter_name(ts_counter_e'(k)), pd_last_counters[c][p][k],
               model.counters_low[k], model.counters_high[k]);
    end
  end
  tb_check(model.unclear_events == 0, $sformatf(
           "core %0d port %0d: %0d events that the model could not place", c, p,
           model.unclear_events));
endfunction

task automatic pd_finish(input int unsigned least_checkpoints);
  $display("peer delay: %0d messages checked, %0d differ; %0d checkpoints compared, %0d skipped near events",
           pd_messages_checked, pd_message_errors, pd_checkpoints, pd_unclear_checkpoints);
  $display("peer delay: NRR exact %0d times, one LSB off %0d times", pd_nrr_exact, pd_nrr_one_off);
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) if (pd_active[c][p]) pd_port_summary(c, p);
  end
  tb_check(pd_checkpoints >= least_checkpoints, $sformatf(
           "only %0d checkpoints compared, expected at least %0d", pd_checkpoints,
           least_checkpoints));
  tb_check(pd_messages_checked != 0, "no message was checked");
endtask

// Tests

// Two cores at +100 and -100 ppm on one link. Every message, result and
// counter follows the model, and the results follow the true clocks.
task automatic pd_link_test(input omp_speed_e speed);
  longint delay_ab;
  longint delay_ba;
  int unsigned intervals;
  int value;
  pd_model_t model;
  pd_scenario = "";
  pd_log_interval = -13;
  intervals = 14;
  if ($value$plusargs("INTERVALS=%d", value)) intervals = value;
  if ($value$plusargs("PD_LOG=%d", value)) pd_log_interval = value;
  set_all_speeds(speed);
  delay_ab = pd_delay_arg("DELAY_NS", pd_random_delay_fs());
  delay_ba = $test$plusargs("ASYM") ? pd_delay_arg("DELAY_BA_NS", pd_random_delay_fs()) : delay_ab;
  pd_join(0, 0, 1, 0, delay_ab, delay_ba);
  pd_bring_up();
  pd_run(intervals);

  pd_finish(intervals);
  for (int c = 0; c < 2; c++) begin
    model = pd_model[c][0];
    tb_check(model.as_capable, $sformatf("core %0d port 0 is not asCapable at the end", c));
    tb_check(model.exchanges_done + 2 >= intervals, $sformatf(
             "core %0d port 0 completed %0d exchanges in %0d intervals", c, model.exchanges_done,
             intervals));
    tb_check(model.counters_high[CntPdLost] == 0 && model.counters_high[CntPdNoMatch] == 0,
             $sformatf("core %0d port 0 lost exchanges on a clean link", c));
  end
  tb_check(pd_true_samples != 0, "the window was never full at a check");
  $display("window spans at least %0.1f us at the checks against the true clocks", pd_span_min_us);
  measure({"pd_link_delay_error_", speed_name(speed)}, pd_delay_error_max, "ns", PdDelayTarget);
  measure({"pd_nrr_error_", speed_name(speed)}, pd_nrr_error_max * 1.0e9, "ppb", PdNrrTarget * 1.0e9);
  measure({"pd_resp_latency_", speed_name(speed)}, real'(pd_resp_latency_max), "cycles",
          real'(PdResponseTarget));
  measure({"pd_resp_fu_latency_", speed_name(speed)}, real'(pd_fu_latency_max), "cycles",
          real'(PdResponseTarget));
endtask

// Link 0 runs both directions under background traffic and backpressure.
// On link 1 only core 0 runs, with a Pdelay_Req every tick, and scripted
// requests arrive around each of them.
task automatic pd_response_time_test();
  int value;
  int unsigned intervals;
  omp_speed_e speed;
  pd_scenario = "";
  pd_log_interval = -14;
  intervals = 16;
  speed = Speed10G;
  if ($value$plusargs("SPEED=%d", value)) speed = omp_speed_e'(value);
  if ($value$plusargs("INTERVALS=%d", value)) intervals = value;
  set_all_speeds(speed);
  if (!$test$plusargs("BACKPRESSURE=")) set_all_backpressure(25);
  if (!$test$plusargs("BG_LOAD=")) set_all_background(30);
  if (!$test$plusargs("BG_MAX=") && speed == Speed1G) bg_max_bytes = 600;
  bg_load_pct[1][1] = 0;
  bg_load_pct[0][1] = 0;
  if (!$test$plusargs("QUEUE_NS=")) queue_delay_max_ns = 0;
  pd_join(0, 0, 1, 0, pd_random_delay_fs(), pd_random_delay_fs());
  pd_join(0, 1, 1, 1, pd_random_delay_fs(), pd_random_delay_fs());
  pd_active[1][1] = 1'b0;
  pd_port_log[0][1] = -16;
  pd_bring_up();
  fork
    pd_collider(0, 1, intervals * 4);
  join_none
  pd_run(intervals);

  pd_finish(intervals);
  $display("%0d Pdelay_Resp and %0d Pdelay_Resp_Follow_Up timed, %0d and %0d of them behind another frame",
           pd_resp_count, pd_fu_count, pd_resp_waited, pd_fu_waited);
  $display("%0d scripted requests sent, %0d arrived", pd_collider_sent, pd_collider_seen);
  tb_check(pd_resp_count >= 2 * (intervals - 2) + pd_collider_seen - 2, $sformatf(
           "only %0d Pdelay_Resp checked", pd_resp_count));
  tb_check(pd_fu_count + 4 >= pd_resp_count, $sformatf(
           "only %0d Pdelay_Resp_Follow_Up for %0d Pdelay_Resp", pd_fu_count, pd_resp_count));
  tb_check(pd_resp_waited != 0 && pd_fu_waited != 0, $sformatf(
           "no response waited behind another frame (%0d, %0d)", pd_resp_waited, pd_fu_waited));
  measure({"pd_resp_latency_", speed_name(speed)}, real'(pd_resp_latency_max), "cycles",
          real'(PdResponseTarget));
  measure({"pd_resp_fu_latency_", speed_name(speed)}, real'(pd_fu_latency_max), "cycles",
          real'(PdResponseTarget));
endtask

// Faults and scripted frames on one 10 Gb/s link, as pd_scenario_step sets
// them out
task automatic pd_scenario_test(input string scenario);
  int value;
  int unsigned intervals;
  pd_model_t initiator;
  pd_model_t responder;
  pd_scenario = scenario;
  pd_log_interval = -13;
  intervals = (scenario == "seq_wrap") ? 13 : 12;
  if ($value$plusargs("INTERVALS=%d", value)) intervals = value;
  if ($value$plusargs("SPEED=%d", value)) set_all_speeds(omp_speed_e'(value));
  else set_all_speeds(Speed10G);
  pd_join(0, 0, 1, 0, pd_delay_arg("DELAY_NS", pd_random_delay_fs()),
          pd_delay_arg("DELAY_NS", pd_random_delay_fs()));
  pd_bring_up();
  pd_second_responder = 1'b0;
  if (scenario == "two_responders") begin
    fork
      pd_second_responder_loop();
    join_none
  end
  pd_run(intervals);

  pd_finish(intervals - 2);
  initiator = pd_model[0][0];
  responder = pd_model[1][0];
  case (scenario)
    "seq_wrap": begin
      bit wrapped;
      int unsigned scripted;
      wrapped = 1'b0;
      for (int i = 0; i < pd_completed_seq[0][0].size(); i++) begin
        if (i > 0 && pd_completed_seq[0][0][i-1] == 16'd65535 && pd_completed_seq[0][0][i] == 16'd0) begin
          wrapped = 1'b1;
        end
      end
      tb_check(wrapped, "no exchange with sequenceId 65535 followed by one with 0 completed");
      tb_check(pd_completed_seq[0][0].size() != 0 && pd_completed_seq[0][0][0] == PdelaySeqStart,
               "the first exchange did not have sequenceId 65528");
      scripted = 0;
      for (int i = 0; i < msg_log[1][0].size(); i++) begin
        if (msg_log[1][0][i].ptp != null && msg_log[1][0][i].ptp.requesting_clock == PdScriptedClock &&
            (msg_log[1][0][i].is_type(MsgPdelayResp) || msg_log[1][0][i].is_type(MsgPdelayRespFollowUp))) begin
          scripted++;
        end
      end
      tb_check(scripted == 4, $sformatf("%0d answers to the scripted requests, expected 4", scripted));
    end
    "lost_resp", "lost_resp_fu": begin
      tb_check(initiator.counters_low[CntPdLost] == 3 + PdAllowedLost, $sformatf(
               "model counts %0d lost exchanges, the scenario drops %0d",
               initiator.counters_low[CntPdLost], 3 + PdAllowedLost));
      tb_check(pd_not_capable_seen[0][0] != 0, "the port was never seen not asCapable");
      tb_check(initiator.as_capable, "the port is not asCapable again at the end");
      tb_check(pd_irq_seen[0][0] >= 2, $sformatf("IRQ_STATUS seen set at %0d checks, expected 2",
                                                 pd_irq_seen[0][0]));
    end
    "two_responders": begin
      tb_check(pd_second_answers >= 4, $sformatf("the second responder answered %0d times",
                                                 pd_second_answers));
      tb_check(initiator.counters_low[CntPdMultiple] >= 4, $sformatf(
               "model counts %0d exchanges with two responses", initiator.counters_low[CntPdMultiple]));
      tb_check(pd_not_capable_seen[0][0] != 0, "the port was never seen not asCapable");
      tb_check(initiator.as_capable, "the port is not asCapable again at the end");
    end
    "bad_fcs": begin
      tb_check(initiator.counters_low[CntRxFcsErr] == 4, $sformatf(
               "model counts %0d bad frames at core 0, the scenario sends 4",
               initiator.counters_low[CntRxFcsErr]));
      tb_check(responder.counters_low[CntRxFcsErr] == 1, $sformatf(
               "model counts %0d bad frames at core 1, the scenario sends 1",
               responder.counters_low[CntRxFcsErr]));
      tb_check(initiator.counters_low[CntPdLost] == 3, $sformatf(
               "model counts %0d lost exchanges, the scenario loses 3",
               initiator.counters_low[CntPdLost]));
    end
    "delay_high": begin
      tb_check(initiator.counters_low[CntPdDelayHigh] >= 3, $sformatf(
               "model counts %0d delays above the threshold", initiator.counters_low[CntPdDelayHigh]));
      tb_check(pd_not_capable_seen[0][0] != 0, "the port was never seen not asCapable");
      tb_check(initiator.as_capable, "the port is not asCapable again at the end");
      tb_check(pd_irq_seen[0][0] >= 2, $sformatf("IRQ_STATUS seen set at %0d checks, expected 2",
                                                 pd_irq_seen[0][0]));
    end
    default: ;
  endcase
  measure({"pd_resp_latency_", pd_scenario}, real'(pd_resp_latency_max), "cycles",
          real'(PdResponseTarget));
endtask
