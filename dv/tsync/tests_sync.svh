// Sync path tests
task automatic run_sync_test(input string name, output bit found);
  found = 1'b1;
  if (test_name_is(name, "sync_chain_loaded_1g")) sy_chain_test(name, Speed1G, -13, 1'b1);
  else if (test_name_is(name, "sync_chain_loaded_2g5")) sy_chain_test(name, Speed2G5, -13, 1'b1);
  else if (test_name_is(name, "sync_chain_loaded_10g")) sy_chain_test(name, Speed10G, -13, 1'b1);
  else if (test_name_is(name, "sync_chain_10g")) sy_chain_test(name, Speed10G, -16, 1'b0);
  else if (test_name_is(name, "sync_chain_2g5")) sy_chain_test(name, Speed2G5, -16, 1'b0);
  else if (test_name_is(name, "sync_chain_1g")) sy_chain_test(name, Speed1G, -16, 1'b0);
  else if (test_name_is(name, "sync_lock_offsets")) sy_lock_offsets_test();
  else if (test_name_is(name, "sync_gm_step")) sy_gm_step_test();
  else if (test_name_is(name, "sync_gm_trim")) sy_gm_trim_test();
  else if (test_name_is(name, "sync_lost_fu")) sy_fault_test("lost_fu");
  else if (test_name_is(name, "sync_wrong_fu")) sy_fault_test("wrong_fu");
  else if (test_name_is(name, "sync_receipt_timeout_fu")) sy_receipt_timeout_test(1'b1);
  else if (test_name_is(name, "sync_receipt_timeout")) sy_receipt_timeout_test(1'b0);
  else if (test_name_is(name, "sync_step_open_sync")) sy_step_open_sync_test();
  else if (test_name_is(name, "sync_eight_ports_fu")) sy_eight_ports_test();
  else found = 1'b0;
endtask

typedef omp_ts_ref_pkg::ts_wide_t sy_wide_t;
typedef omp_ts_ref_pkg::pdelay_model sy_pd_t;
typedef omp_ts_ref_pkg::port_setup sy_setup_t;
typedef omp_ts_sync_ref_pkg::sync_clock sy_clock_t;
typedef omp_ts_sync_ref_pkg::slave_sync sy_slave_t;
typedef omp_ts_sync_ref_pkg::pair_outcome sy_outcome_t;
typedef omp_ts_sync_ref_pkg::servo_setup sy_servo_setup_t;
typedef omp_ts_sync_ref_pkg::servo_model sy_servo_t;
typedef omp_ts_sync_ref_pkg::delay_history sy_history_t;
typedef omp_ts_sync_ref_pkg::master_sync sy_master_t;
typedef omp_ts_sync_ref_pkg::probe_sample sy_probe_t;

// Servo and Sync registers
localparam logic [15:0] RegServoKp = 16'h0A0;
localparam logic [15:0] RegServoKi = 16'h0A4;
localparam logic [15:0] RegStepThresh = 16'h0A8;
localparam logic [15:0] RegLockThresh = 16'h0AC;
localparam logic [15:0] RegUnlockThresh = 16'h0B0;
localparam logic [15:0] RegSyncTimeout = 16'h0B4;
localparam logic [15:0] RegServoStatus = 16'h0B8;
localparam logic [15:0] RegOffsetLo = 16'h0BC;
localparam logic [15:0] RegOffsetHi = 16'h0C0;
localparam logic [15:0] RegRateRatioLo = 16'h0C4;
localparam logic [15:0] RegRateRatioHi = 16'h0C8;
localparam logic [15:0] RegServoSteps = 16'h0CC;
localparam logic [15:0] RegServoStale = 16'h0D0;

localparam int unsigned ServoHoldoverBit = 1;
localparam int unsigned IrqLockChangeBit = 8;
localparam int unsigned IrqHoldoverChangeBit = 9;
localparam int unsigned IrqSyncTimeoutBit = 10;

// Port counters of the Sync unit, k = 22 on
localparam int unsigned SyFirstCounter = 22;
localparam int unsigned SyNumCounters = 5;
localparam int unsigned SyCntFuNoMatch = 0;
localparam int unsigned SyCntFuTimeout = 1;
localparam int unsigned SyCntSyncTimeout = 2;
localparam int unsigned SyCntEgressTimeout = 3;

// Targets
localparam int unsigned SyMasterSyncTarget = 64;
localparam int unsigned SyFollowUpTarget = 256;
localparam real SyTimeErrorTarget = 0.1;
localparam int unsigned SyLockTarget = 32;
localparam int unsigned SySettleIntervals = 64;
localparam longint SyLongestLinkFs = 1_000_000_000;

// Events are applied this far behind the present, because a message frame
// is logged only when its last word is taken
localparam longint SyLagCycles = 600;

// A peer delay result is in force at most this long after its record, and
// a Sync receipt job has answered, with any step landed, SyJobCycles after
// its Follow_Up
localparam longint SyResultSettle = 800;
localparam longint SyJobCycles = 500;

// Registers are read this long after each Slave Follow_Up. Their values
// are compared only if no Follow_Up came within SyJobCycles before the
// reads or during them, and counters only if no event at all came within
// SyCounterQuiet.
localparam longint SyProbeDelay = 1500;
localparam longint SyCounterQuiet = 120;

// The time error target in 2^-32 ns
localparam omp_ts_ref_pkg::ts_wide_t SyTimeTolerance = 128'sd429_496_730;

localparam logic [63:0] SyScriptedClock = 64'h0A0B_0CFF_FE0D_0E0F;
localparam logic [15:0] SyScriptedPort = 16'd3;

// Test settings
string sy_scenario;
int sy_log;
int sy_pd_log;
longint sy_interval_cycles;
int unsigned sy_allowed_lost;
omp_ts_role_e sy_role[NumCores][NumPorts];
bit sy_port_on[NumCores][NumPorts];
bit sy_gm[NumCores];
int sy_slave[NumCores];
int sy_link_of[NumCores][NumPorts];
int sy_dir_to[NumCores][NumPorts];
sy_servo_setup_t sy_servo_setup;
logic [47:0] sy_gm_start_sec;

// Models
sy_setup_t sy_setup[NumCores][NumPorts];
sy_pd_t sy_pd[NumCores][NumPorts];
sy_history_t sy_delays[NumCores][NumPorts];
sy_clock_t sy_clock[NumCores];
sy_servo_t sy_servo[NumCores];
longint sy_gm_hold_from;
longint sy_gm_since;
bit sy_gm_holdover_change;
sy_wide_t sy_reference_offset;
longint sy_quiet_from_fs[$];
longint sy_quiet_to_fs[$];
longint sy_rate_edges[$];
sy_wide_t sy_rate_values[$];

// Event cursors
int unsigned sy_msg_next[NumCores][NumPorts];
int unsigned sy_tx_next[NumCores][NumPorts];
int unsigned sy_rx_next[NumCores][NumPorts];
longint sy_applied[NumCores];

// Master ports
logic [15:0] sy_next_seq[NumCores][NumPorts];
longint sy_last_gm_offer[NumCores][NumPorts];
int unsigned sy_gm_capable_changes[NumCores][NumPorts];
sy_slave_t sy_due_source[NumCores][NumPorts][$];
longint sy_due_cycle[NumCores][NumPorts][$];
bit sy_due_optional[NumCores][NumPorts][$];
sy_master_t sy_in_flight[NumCores][NumPorts][$];
bit sy_slot_open[NumCores][NumPorts];
logic [15:0] sy_slot_seq[NumCores][NumPorts];

// Slave ports
sy_slave_t sy_syncs[NumCores][$];
sy_slave_t sy_waiting[NumCores];
sy_slave_t sy_taken[NumCores][$];
int unsigned sy_resolved[NumCores];
longint sy_last_pair[NumCores];
longint sy_first_pair[NumCores];
bit sy_receipt_counted[NumCores];
bit sy_slave_valid[NumCores];
bit sy_receipt_open[NumCores];
int unsigned sy_timeouts_seen[NumCores];
int unsigned sy_irq_lock_cleared[NumCores];
bit sy_timeout_possible[NumCores];
bit sy_unlock_seen[NumCores];
longint sy_slave_since[NumCores];
longint sy_step_decisions[NumCores][$];
longint sy_unlock_due[NumCores];
int unsigned sy_cnt_low[NumCores][NumPorts][SyNumCounters];
int unsigned sy_cnt_high[NumCores][NumPorts][SyNumCounters];
logic [31:0] sy_counters_seen[NumCores][NumPorts][SyNumCounters];

// Register probes
sy_probe_t sy_probes[NumCores][$];
int unsigned sy_probe_next[NumCores];
int unsigned sy_probe_count[NumCores];
bit sy_probe_counters;

// Peer delay messages expected on each stream
ts_ptp_msg sy_pd_expect_resp[NumCores][NumPorts];
ts_ptp_msg sy_pd_expect_fu[NumCores][NumPorts];

// Results
int unsigned sy_pd_checked;
int unsigned sy_pd_errors;
int unsigned sy_messages_checked;
int unsigned sy_message_errors;
int unsigned sy_master_syncs;
int unsigned sy_follow_ups;
int unsigned sy_master_sync_latency_max;
int unsigned sy_follow_up_latency_max;
longint sy_gm_spacing_worst;
int unsigned sy_ambiguous_follow_ups;
int unsigned sy_unclear;
int unsigned sy_checkpoints;
int unsigned sy_skipped_checkpoints;
int unsigned sy_counter_checks;
int unsigned sy_skipped_counters;
int unsigned sy_faults;
longint sy_first_usable[NumCores];
longint sy_sample_from_fs[NumCores];
real sy_time_error_max[NumCores];
int unsigned sy_time_samples[NumCores];
int unsigned sy_time_errors[NumCores];
int unsigned sy_holdover_expected[NumCores];
int unsigned sy_results_missed[NumCores];
int unsigned sy_ptp_checks[NumCores];
int unsigned sy_ptp_errors[NumCores];
int unsigned sy_ptp_skipped[NumCores];
int unsigned sy_holdover_seen[NumCores];
int unsigned sy_irq_holdover_seen[NumCores];
bit sy_monitors_on;
bit sy_trace;

// Settings and bring-up

function automatic longint sy_cycles_of_log(input int log_interval);
  return longint'(CoreCfg.tick_cycles) << (16 + log_interval);
endfunction

// Gains and the step threshold for the sync interval, scaled from their
// values at 2^-3 s
function automatic sy_servo_setup_t sy_default_servo(input int log_interval);
  sy_servo_setup_t setup;
  int shift;
  setup = new();
  shift = -3 - log_interval;
  setup.kp = longint'(ServoKpDefault) << shift;
  setup.ki = longint'(ServoKiDefault) << shift;
  setup.step_thresh_ns = longint'(StepThreshDefault) >> shift;
  setup.lock_thresh = longint'(LockThreshDefault);
  setup.unlock_thresh = longint'(UnlockThreshDefault);
  setup.sync_timeout = SyncTimeoutDefault;
  setup.rate_bound = longint'(RateBoundReset);
  return setup;
endfunction

function automatic void sy_reset_state();
  sy_scenario = "";
  sy_log = -16;
  sy_pd_log = -16;
  sy_allowed_lost = 2;
  sy_gm_hold_from = -1;
  sy_gm_since = NeverCycle;
  sy_gm_holdover_change = 1'b0;
  sy_reference_offset = 0;
  sy_quiet_from_fs.delete();
  sy_quiet_to_fs.delete();
  sy_gm_start_sec = 48'd1_766_000_000;
  sy_probe_counters = 1'b1;
  sy_monitors_on = 1'b1;
  sy_trace = $test$plusargs("SY_TRACE");
  for (int c = 0; c < NumCores; c++) begin
    sy_gm[c] = 1'b0;
    sy_slave[c] = -1;
    sy_applied[c] = 0;
    sy_waiting[c] = null;
    sy_resolved[c] = 0;
    sy_last_pair[c] = -NeverCycle;
    sy_first_pair[c] = NeverCycle;
    sy_receipt_counted[c] = 1'b0;
    sy_slave_valid[c] = 1'b0;
    sy_receipt_open[c] = 1'b0;
    sy_timeouts_seen[c] = 0;
    sy_irq_lock_cleared[c] = 0;
    sy_timeout_possible[c] = 1'b0;
    sy_unlock_seen[c] = 1'b0;
    sy_slave_since[c] = -NeverCycle;
    sy_unlock_due[c] = NeverCycle;
    sy_probe_next[c] = 0;
    sy_probe_count[c] = 0;
    sy_first_usable[c] = NeverCycle;
    sy_sample_from_fs[c] = NeverCycle;
    sy_time_error_max[c] = 0.0;
    sy_time_samples[c] = 0;
    sy_time_errors[c] = 0;
    sy_holdover_expected[c] = 0;
    sy_results_missed[c] = 0;
    sy_holdover_seen[c] = 0;
    sy_irq_holdover_seen[c] = 0;
    sy_ptp_checks[c] = 0;
    sy_ptp_errors[c] = 0;
    sy_ptp_skipped[c] = 0;
    sy_taken[c].delete();
    sy_syncs[c].delete();
    sy_step_decisions[c].delete();
    sy_probes[c].delete();
    for (int p = 0; p < NumPorts; p++) begin
      sy_role[c][p] = RoleDisabled;
      sy_port_on[c][p] = 1'b0;
      sy_link_of[c][p] = -1;
      sy_next_seq[c][p] = SyncSeqStart;
      sy_last_gm_offer[c][p] = -1;
      sy_gm_capable_changes[c][p] = 0;
      sy_slot_open[c][p] = 1'b0;
      sy_msg_next[c][p] = 0;
      sy_tx_next[c][p] = 0;
      sy_rx_next[c][p] = 0;
      sy_pd_expect_resp[c][p] = null;
      sy_pd_expect_fu[c][p] = null;
      for (int k = 0; k < SyNumCounters; k++) begin
        sy_cnt_low[c][p][k] = 0;
        sy_cnt_high[c][p][k] = 0;
        sy_counters_seen[c][p][k] = '0;
      end
    end
  end
endfunction

// Oscillators of the three cores unless a plusarg sets them
function automatic void sy_default_ppm(input real ppm0, input real ppm1, input real ppm2);
  if (!$test$plusargs("PPM0=")) core_ppm[0] = ppm0;
  if (!$test$plusargs("PPM1=")) core_ppm[1] = ppm1;
  if (!$test$plusargs("PPM2=")) core_ppm[2] = ppm2;
endfunction

function automatic longint sy_random_delay_fs();
  int value;
  if ($value$plusargs("DELAY_NS=%d", value)) return longint'(value) * FsPerNs;
  return longint'($urandom_range(50_000, 1_000_000)) * 1000 + longint'($urandom_range(0, 999));
endfunction

// Links are symmetric: the mean link delay takes half of any asymmetry
// into the time error
function automatic void sy_join(input int c_a, input int p_a, input int c_b, input int p_b,
                                input longint delay_fs);
  int l;
  l = link_connect(c_a, p_a, c_b, p_b, delay_fs, delay_fs);
  sy_link_of[c_a][p_a] = l;
  sy_link_of[c_b][p_b] = l;
  sy_dir_to[c_a][p_a] = 1;
  sy_dir_to[c_b][p_b] = 0;
endfunction

function automatic void sy_set_role(input int c, input int p, input omp_ts_role_e role);
  sy_role[c][p] = role;
  sy_port_on[c][p] = role != RoleDisabled;
  if (role == RoleSlave) sy_slave[c] = p;
endfunction

task automatic sy_write_servo(input int c, input sy_servo_setup_t setup);
  apb_write(c, RegServoKp, 32'(setup.kp));
  apb_write(c, RegServoKi, 32'(setup.ki));
  apb_write(c, RegStepThresh, 32'(setup.step_thresh_ns));
  apb_write(c, RegLockThresh, 32'(setup.lock_thresh));
  apb_write(c, RegUnlockThresh, 32'(setup.unlock_thresh));
  apb_write(c, RegSyncTimeout, 32'(setup.sync_timeout));
  apb_write(c, RegRateBound, 32'(setup.rate_bound));
endtask

task automatic sy_configure_core(input int c);
  logic [31:0] irq_enable;
  configure_core(c);
  apb_write(c, RegPdCtrl, {16'd0, 8'd64, 4'(sy_allowed_lost), 4'd8});
  apb_write(c, RegSyncCtrl, {24'd0, 8'(sy_log)});
  sy_write_servo(c, sy_servo_setup);
  irq_enable = (32'(1) << IrqLockChangeBit) | (32'(1) << IrqHoldoverChangeBit) |
      (32'(1) << IrqSyncTimeoutBit);
  apb_write(c, RegIrqEnable, irq_enable);
  for (int p = 0; p < NumPorts; p++) begin
    if (sy_port_on[c][p]) configure_port(c, p, sy_role[c][p], sy_pd_log);
  end
endtask

// Models of every port, then the cores, then the model and monitor loops
task automatic sy_bring_up();
  sy_interval_cycles = sy_cycles_of_log(sy_log);
  for (int c = 0; c < NumCores; c++) ptp_check_on[c] = 1'b0;
  harness_start();
  for (int c = 0; c < num_cores; c++) begin
    sy_clock[c] = new(clock_model[c]);
    sy_servo[c] = new(sy_servo_setup);
    for (int p = 0; p < NumPorts; p++) begin
      sy_setup[c][p] = new(core_clock_id(c), p, port_mac(c, p), sy_pd_log);
      sy_setup[c][p].domain = 8'd0;
      sy_setup[c][p].window = 8;
      sy_setup[c][p].allowed_lost = sy_allowed_lost;
      sy_setup[c][p].delay_thresh_ns = 100000;
      sy_pd[c][p] = new(sy_setup[c][p]);
      sy_delays[c][p] = new();
    end
  end
  for (int c = 0; c < num_cores; c++) begin
    fork
      automatic int core = c;
      sy_configure_core(core);
    join_none
  end
  wait fork;
  for (int c = 0; c < num_cores; c++) begin
    fork
      automatic int core = c;
      begin
        fork
          sy_model_loop(core);
          sy_time_monitor(core);
          sy_probe_loop(core);
        join_none
      end
    join_none
  end
endtask

// Every active port's model asCapable with a valid ratio
task automatic sy_wait_peer_delay(output bit ready);
  longint deadline;
  deadline = edge_count[0] + 16 * sy_cycles_of_log(sy_pd_log) + 20000;
  ready = 1'b0;
  while (!ready && edge_count[0] < deadline) begin
    wait_cycles(0, 500);
    ready = 1'b1;
    for (int c = 0; c < num_cores; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (sy_port_on[c][p] && !(sy_pd[c][p].as_capable && sy_pd[c][p].nrr_valid)) ready = 1'b0;
      end
    end
  end
  if (!ready) begin
    for (int c = 0; c < num_cores; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (sy_port_on[c][p] && !(sy_pd[c][p].as_capable && sy_pd[c][p].nrr_valid)) begin
          tb_fail($sformatf(
                  "core %0d port %0d: no asCapable with a valid neighborRateRatio after %0d exchanges started (%0d complete)",
                  c, p, sy_pd[c][p].exchanges_started, sy_pd[c][p].exchanges_done));
        end
      end
    end
  end
endtask

// A write with its setup cycle given back
task automatic sy_write_at(input int c, input logic [15:0] addr, input logic [31:0] data,
                           output longint setup_cycle);
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  setup_cycle = edge_count[c];
  apb_access_from(c, 1'b1, addr, data, rdata, slverr, wait_states);
  apb_busy[c] = 1'b0;
  tb_check(!slverr, $sformatf("core %0d: write of 0x%08h to 0x%03h answered PSLVERR", c, data, addr));
endtask

function automatic sy_wide_t sy_fine_of(input logic [47:0] sec, input logic [29:0] ns,
                                         input logic [15:0] frac);
  return ((sy_wide_t'(sec) * 1_000_000_000 + sy_wide_t'(ns)) <<< 32) + (sy_wide_t'(frac) <<< 16);
endfunction

task automatic sy_stage_time(input int c, input sy_wide_t fine);
  omp_time_t whole;
  whole = fine_to_time(96'(fine));
  apb_write(c, RegSetSecHi, {16'd0, whole.sec[47:32]});
  apb_write(c, RegSetSecLo, whole.sec[31:0]);
  apb_write(c, RegSetNs, whole.ns);
  apb_write(c, RegSetFrac, {16'd0, 16'(fine >>> 16)});
endtask

// Host set (1) or step forward (2) or backward (3) of a grandmaster's
// clock. It lands at edge S + 6, or at a given edge if there is time to
// stage the value before it.
task automatic sy_time_command(input int c, input logic [31:0] command, input sy_wide_t fine,
                               input longint land_edge = -1);
  longint setup_cycle;
  sy_wide_t value;
  value = (fine >>> 16) <<< 16;
  sy_stage_time(c, value);
  if (land_edge >= 0) begin
    tb_check(edge_count[c] < land_edge - 7, $sformatf("core %0d: TIME_CMD staged too late for edge %0d",
                                                      c, land_edge));
    while (apb_busy[c]) wait_edge(c);
    apb_busy[c] = 1'b1;
    wait_until_edge(c, land_edge - 7);
    apb_busy[c] = 1'b0;
  end
  sy_write_at(c, RegTimeCmd, command, setup_cycle);
  if (land_edge >= 0) begin
    tb_check(setup_cycle + 6 == land_edge, $sformatf("core %0d: TIME_CMD lands at edge %0d, not %0d", c,
                                                     setup_cycle + 6, land_edge));
  end
  case (command)
    32'd1: sy_clock[c].set_time(setup_cycle + 6, value);
    32'd2: sy_clock[c].step_time(setup_cycle + 6, value);
    default: sy_clock[c].step_time(setup_cycle + 6, -value);
  endcase
  $display("core %0d: TIME_CMD %0d of %s lands at edge %0d", c, command,
           omp_ts_ref_pkg::units_text(value >>> 16), setup_cycle + 6);
endtask

// Core 0 becomes the grandmaster between two of its ticks, and its time is
// set at once. Its Pdelay_Req goes out at each tick, so its offers give the
// tick's phase.
task automatic sy_start_grandmaster(input int c, input sy_wide_t fine);
  longint last_request;
  last_request = -1;
  for (int i = msg_log[c][0].size() - 1; i >= 0 && last_request < 0; i--) begin
    if (msg_log[c][0][i].is_type(MsgPdelayReq)) last_request = msg_log[c][0][i].offer_cycle;
  end
  if (last_request >= 0) begin
    while (last_request + 1500 < edge_count[c]) last_request += CoreCfg.tick_cycles;
    wait_until_edge(c, last_request + 1500);
  end
  sy_gm[c] = 1'b1;
  sy_gm_since = edge_count[c];
  sy_gm_holdover_change = 1'b1;
  apb_write(c, RegCtrl, {13'd0, cfg_ptp_tc[c], cfg_domain[c], 7'd0, 1'b1});
  sy_time_command(c, 32'd1, fine);
endtask

function automatic sy_wide_t sy_gm_start_time();
  return sy_fine_of(sy_gm_start_sec, 30'd123_456_789, 16'h4321);
endfunction

// Rate offset of the grandmaster in force at an edge
function automatic sy_wide_t sy_gm_rate_at(input longint edge_index);
  sy_wide_t rate;
  rate = 0;
  foreach (sy_rate_edges[i]) if (sy_rate_edges[i] <= edge_index) rate = sy_rate_values[i];
  return rate;
endfunction

// TRIM of a grandmaster, with the edge of its new increment found from a
// capture, since the servo's path to the clock has no fixed latency. Its
// model is held from the write until the edge is known.
task automatic sy_trim(input int c, input logic signed [31:0] trim);
  longint setup_cycle;
  longint deadline;
  longint capture_edge;
  logic [35:0] new_inc;
  logic [31:0] frac;
  logic [31:0] ns;
  sy_probe_t probe;
  int fits;
  longint found;
  sy_gm_hold_from = edge_count[c];
  sy_write_at(c, RegTrim, trim, setup_cycle);
  new_inc = omp_ts_sync_ref_pkg::sync_increment(LocalIncReset, sy_wide_t'(trim));
  deadline = edge_count[c] + 20000;
  do begin
    reg_read(c, RegSyncIncFrac, frac);
    reg_read(c, RegSyncIncNs, ns);
  end while ({ns[3:0], frac} != new_inc && edge_count[c] < deadline);
  tb_check({ns[3:0], frac} == new_inc, $sformatf(
           "core %0d: SYNC_INC reads 0x%01h_%08h after TRIM %0d, expected 0x%09h", c, ns[3:0], frac,
           trim, new_inc));
  wait_cycles(c, 16);
  sy_capture(c, probe);
  capture_edge = probe.capture_edge;
  fits = 0;
  found = -1;
  for (longint e = setup_cycle + 1; e <= capture_edge; e++) begin
    sy_wide_t candidate;
    candidate = sy_clock[c].at_edge(e - 1) + sy_wide_t'(capture_edge - e + 1) * sy_wide_t'(new_inc);
    if ((candidate >>> 16) == probe.cap_sync) begin
      fits++;
      found = e;
    end
  end
  if (fits == 1) begin
    sy_clock[c].set_increment(found, sy_wide_t'(new_inc));
    $display("core %0d: TRIM %0d gives increment 0x%09h from edge %0d, %0d cycles after the write's setup",
             c, trim, new_inc, found, found - setup_cycle);
  end else begin
    tb_fail($sformatf("core %0d: capture of edge %0d fits %0d edges for the new increment 0x%09h", c,
                      capture_edge, fits, new_inc));
    found = capture_edge;
    sy_clock[c].add_segment(capture_edge, probe.cap_sync <<< 16, sy_wide_t'(new_inc));
  end
  sy_rate_edges.push_back(found);
  sy_rate_values.push_back(sy_wide_t'(trim));
  sy_gm_hold_from = -1;
endtask

// Register probes

// TIME_CAPTURE with its setup in the cycle just started, then the captured
// clocks
task automatic sy_capture(input int c, output sy_probe_t probe);
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  logic [31:0] words[9];
  probe = new();
  probe.core = c;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  probe.first_cycle = edge_count[c];
  probe.capture_edge = edge_count[c] + 2;
  apb_access_from(c, 1'b1, RegTimeCapture, 32'd0, rdata, slverr, wait_states);
  apb_busy[c] = 1'b0;
  tb_check(!slverr, $sformatf("core %0d: TIME_CAPTURE answered PSLVERR", c));
  for (int i = 0; i < 9; i++) reg_read(c, RegCapLocalSecHi + 16'(4 * i), words[i]);
  probe.cap_local = omp_ts_ref_pkg::stamp_units('{sec: {words[0][15:0], words[1]}, ns: words[2][29:0],
                                                  frac: words[3][15:0]});
  probe.cap_sync = omp_ts_ref_pkg::stamp_units('{sec: {words[4][15:0], words[5]}, ns: words[6][29:0],
                                                 frac: words[7][15:0]});
  probe.cap_steps = words[8][7:0];
endtask

task automatic sy_read_wide(input int c, input logic [15:0] low_addr, input logic [15:0] high_addr,
                            output sy_wide_t value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(c, low_addr, low);
  reg_read(c, high_addr, high);
  value = sy_wide_t'($signed({high[7:0], low}));
endtask

task automatic sy_probe(input int c);
  sy_probe_t probe;
  logic [31:0] frac;
  logic [31:0] ns;
  logic [31:0] value;
  sy_capture(c, probe);
  reg_read(c, RegSyncIncFrac, frac);
  reg_read(c, RegSyncIncNs, ns);
  probe.sync_inc = {ns[3:0], frac};
  sy_read_wide(c, RegRateLo, RegRateHi, probe.rate);
  reg_read(c, RegStepCount, value);
  probe.step_count = value[7:0];
  reg_read(c, RegOffsetLo, frac);
  reg_read(c, RegOffsetHi, value);
  probe.offset = sy_wide_t'($signed({value, frac}));
  sy_read_wide(c, RegRateRatioLo, RegRateRatioHi, probe.rate_ratio);
  reg_read(c, RegServoStatus, probe.status);
  reg_read(c, RegServoSteps, probe.servo_steps);
  reg_read(c, RegServoStale, probe.servo_stale);
  reg_read(c, RegIrqStatus, probe.irq_status);
  probe.irq_pin = irq[c];
  probe.irq_cleared = probe.irq_status & 32'h0000_0700;
  if (probe.irq_cleared != 0) apb_write(c, RegIrqStatus, probe.irq_cleared);
  probe.counters_first = edge_count[c];
  probe.has_counters = sy_probe_counters && (sy_probe_count[c] % 4 == 3);
  if (probe.has_counters) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!sy_port_on[c][p]) continue;
      for (int k = 0; k < 15; k++) begin
        reg_read(c, counter_addr(p, ts_counter_e'(k)), value);
        probe.counters[p][k] = value;
      end
      for (int k = 0; k < SyNumCounters; k++) begin
        reg_read(c, port_addr(p, PortCounters + 16'(4 * (SyFirstCounter + k))), value);
        probe.counters[p][SyFirstCounter+k] = value;
      end
    end
  end
  probe.last_cycle = edge_count[c];
  sy_probe_count[c]++;
  sy_probes[c].push_back(probe);
endtask

// Probes follow each Follow_Up at the Slave port, and come at least once an
// interval
task automatic sy_probe_loop(input int c);
  int s;
  int seen;
  longint due;
  s = sy_slave[c];
  seen = (s >= 0) ? rx_frames[c][s].size() : 0;
  due = edge_count[c] + sy_interval_cycles / 2;
  forever begin
    wait_edge(c);
    if (s >= 0) begin
      while (seen < rx_frames[c][s].size()) begin
        if (rx_frames[c][s][seen].is_type(MsgFollowUp)) due = rx_frames[c][s][seen].end_cycle + SyProbeDelay;
        seen++;
      end
    end
    if (edge_count[c] >= due) begin
      sy_probe(c);
      due = edge_count[c] + sy_interval_cycles;
    end
  end
endtask

// Events of a core in the order its units see them: a record released, an
// egress stamp returned, a message offered on a stream

function automatic longint sy_next_msg(input int c, input int p);
  if (sy_msg_next[c][p] >= msg_log[c][p].size()) return NeverCycle;
  return msg_log[c][p][sy_msg_next[c][p]].offer_cycle;
endfunction

function automatic longint sy_next_tx(input int c, input int p);
  if (sy_tx_next[c][p] >= tx_frames[c][p].size()) return NeverCycle;
  return tx_frames[c][p][sy_tx_next[c][p]].end_cycle + TxStampCycles;
endfunction

function automatic longint sy_next_rx(input int c, input int p);
  if (sy_rx_next[c][p] >= rx_frames[c][p].size()) return NeverCycle;
  return rx_frames[c][p][sy_rx_next[c][p]].end_cycle + RxReleaseCycles;
endfunction

function automatic void sy_advance(input int c, input longint before_cycle);
  forever begin
    longint best;
    int best_port;
    int best_kind;
    best = NeverCycle;
    best_port = -1;
    best_kind = -1;
    for (int p = 0; p < NumPorts; p++) begin
      longint next[3];
      if (!sy_port_on[c][p]) continue;
      next[0] = sy_next_rx(c, p);
      next[1] = sy_next_tx(c, p);
      next[2] = sy_next_msg(c, p);
      for (int k = 0; k < 3; k++) begin
        if (next[k] < best || (next[k] == best && k < best_kind)) begin
          best = next[k];
          best_port = p;
          best_kind = k;
        end
      end
    end
    if (best_port < 0 || best >= before_cycle) break;
    sy_applied[c] = best;
    sy_timeouts(c, best);
    case (best_kind)
      0: begin
        sy_apply_rx(c, best_port, rx_frames[c][best_port][sy_rx_next[c][best_port]], best);
        sy_rx_next[c][best_port]++;
      end
      1: begin
        sy_apply_tx(c, best_port, tx_frames[c][best_port][sy_tx_next[c][best_port]], best);
        sy_tx_next[c][best_port]++;
      end
      default: begin
        sy_apply_msg(c, best_port, msg_log[c][best_port][sy_msg_next[c][best_port]]);
        sy_msg_next[c][best_port]++;
      end
    endcase
  end
  sy_timeouts(c, before_cycle);
  sy_applied[c] = before_cycle;
endfunction

function automatic void sy_count(input int c, input int p, input int unsigned k);
  sy_cnt_low[c][p][k]++;
  sy_cnt_high[c][p][k]++;
endfunction

function automatic void sy_message_check(input int c, input int p, input ts_ptp_msg expected[$],
                                         input ts_frame frame, input string what);
  string difference;
  sy_messages_checked++;
  tb_check_count++;
  foreach (expected[i]) begin
    difference = omp_ts_ref_pkg::compare_messages(expected[i], frame.ptp, frame.bytes);
    if (difference == "") begin
      if (expected.size() > 1) sy_ambiguous_follow_ups++;
      return;
    end
  end
  if (expected.size() == 0) return;
  difference = omp_ts_ref_pkg::compare_messages(expected[0], frame.ptp, frame.bytes);
  sy_message_errors++;
  if (sy_message_errors <= ReportLimit) begin
    tb_fail($sformatf("core %0d port %0d: %s %s offered in cycle %0d differs (seen/expected, %0d choices of the peer delay result):%s",
                      c, p, what, frame.ptp.describe(), frame.offer_cycle, expected.size(), difference));
  end
endfunction

// The transmit tap parses as the receive tap does, without the FCS
function automatic bit sy_tap_frame(input int c, input ts_frame frame);
  if (frame.ptp == null || !frame.sfd_ok || frame.error_end || frame.bytes.size() < 19) return 1'b0;
  return frame.ptp.major_sdo_id == MajorSdoId && frame.ptp.version == VersionPtp &&
      frame.ptp.domain == cfg_domain[c];
endfunction

function automatic void sy_apply_rx(input int c, input int p, input ts_frame frame,
                                    input longint cycle);
  sy_pd_t pd;
  omp_ts_ref_pkg::rx_verdict_e verdict;
  omp_ts_stamp_t stamp;
  int unsigned done_before;
  pd = sy_pd[c][p];
  verdict = omp_ts_ref_pkg::judge_frame(frame, cfg_domain[c]);
  pd.tap_verdict(verdict, (frame.ptp == null) ? 4'h0 : frame.ptp.msg_type);
  if (verdict != omp_ts_ref_pkg::RxRecord) return;
  stamp = omp_ts_ref_pkg::frame_stamp(clock_model[c], frame, cfg_rx_latency[c][p]);
  case (frame.ptp.msg_type)
    MsgPdelayReq: begin
      if (sy_pd_expect_resp[c][p] != null) begin
        sy_pd_errors++;
        tb_fail($sformatf("core %0d port %0d: no Pdelay_Resp for %0d before the next request", c, p,
                          sy_pd_expect_resp[c][p].seq_id));
      end
      sy_pd_expect_resp[c][p] = pd.receive_request(frame.ptp, stamp);
    end
    MsgPdelayResp: pd.receive_response(frame.ptp, stamp);
    MsgPdelayRespFollowUp: begin
      done_before = pd.exchanges_done;
      pd.receive_follow_up(frame.ptp);
      if (pd.exchanges_done != done_before) begin
        sy_delays[c][p].add(cycle, pd.mean_link_delay, pd.nrr_valid ? sy_wide_t'(pd.nrr) : 0);
      end
    end
    MsgSync: sy_slave_sync(c, p, frame, cycle, stamp);
    MsgFollowUp: sy_slave_follow_up(c, p, frame, cycle);
    default: ;
  endcase
endfunction

function automatic void sy_apply_tx(input int c, input int p, input ts_frame frame,
                                    input longint cycle);
  omp_ts_stamp_t stamp;
  logic [3:0] kind;
  if (!sy_tap_frame(c, frame)) return;
  kind = frame.ptp.msg_type;
  if (kind != MsgPdelayReq && kind != MsgPdelayResp && kind != MsgSync) return;
  stamp = omp_ts_ref_pkg::frame_stamp(clock_model[c], frame, cfg_tx_latency[c][p]);
  if (kind == MsgSync) begin
    sy_master_stamp(c, p, frame, cycle, stamp);
  end else begin
    ts_ptp_msg follow_up;
    follow_up = sy_pd[c][p].transmitted(kind, frame.ptp.seq_id, stamp);
    if (follow_up == null) return;
    if (sy_pd_expect_fu[c][p] != null) begin
      sy_pd_errors++;
      tb_fail($sformatf("core %0d port %0d: no Pdelay_Resp_Follow_Up for %0d before the next stamp", c, p,
                        sy_pd_expect_fu[c][p].seq_id));
    end
    sy_pd_expect_fu[c][p] = follow_up;
  end
endfunction

function automatic void sy_pd_message_check(input int c, input int p, input ts_ptp_msg expected,
                                            input ts_frame frame);
  string difference;
  sy_pd_checked++;
  tb_check_count++;
  if (expected == null) begin
    difference = " nothing expected";
  end else begin
    difference = omp_ts_ref_pkg::compare_messages(expected, frame.ptp, frame.bytes);
  end
  if (difference == "") return;
  sy_pd_errors++;
  if (sy_pd_errors <= ReportLimit) begin
    tb_fail($sformatf("core %0d port %0d: %s offered in cycle %0d differs (seen/expected):%s", c, p,
                      frame.ptp.describe(), frame.offer_cycle, difference));
  end
endfunction

function automatic void sy_apply_msg(input int c, input int p, input ts_frame frame);
  if (frame.ptp == null) begin
    tb_fail($sformatf("core %0d port %0d: message frame that is no gPTP frame: %s", c, p,
                      bytes_hex(frame.bytes)));
    return;
  end
  sy_pd[c][p].sent(frame.ptp.msg_type);
  case (frame.ptp.msg_type)
    MsgPdelayReq: sy_pd_message_check(c, p, sy_pd[c][p].start_exchange(), frame);
    MsgPdelayResp: begin
      sy_pd_message_check(c, p, sy_pd_expect_resp[c][p], frame);
      sy_pd_expect_resp[c][p] = null;
    end
    MsgPdelayRespFollowUp: begin
      sy_pd_message_check(c, p, sy_pd_expect_fu[c][p], frame);
      sy_pd_expect_fu[c][p] = null;
    end
    MsgSync: sy_master_sync_offered(c, p, frame);
    MsgFollowUp: sy_master_follow_up_offered(c, p, frame);
    default: ;
  endcase
endfunction

// Master ports

function automatic bit sy_master_port(input int c, input int p);
  return sy_role[c][p] == RoleMaster && sy_pd[c][p].as_capable;
endfunction

function automatic void sy_master_sync_offered(input int c, input int p, input ts_frame frame);
  sy_master_t sent;
  sy_slave_t source;
  ts_ptp_msg expected[$];
  int unsigned latency;
  source = null;
  if (!sy_master_port(c, p)) begin
    tb_fail($sformatf("core %0d port %0d: Sync offered in cycle %0d on a port that is no Master port",
                      c, p, frame.offer_cycle));
  end
  if (sy_gm[c]) begin
    // A port that lost asCapable in between sent no Syncs for a while
    if (sy_gm_capable_changes[c][p] != sy_pd[c][p].as_capable_changes) sy_last_gm_offer[c][p] = -1;
    sy_gm_capable_changes[c][p] = sy_pd[c][p].as_capable_changes;
    if (sy_last_gm_offer[c][p] >= 0) begin
      longint spacing;
      spacing = frame.offer_cycle - sy_last_gm_offer[c][p] - sy_interval_cycles;
      if (spacing < 0) spacing = -spacing;
      if (spacing > sy_gm_spacing_worst) sy_gm_spacing_worst = spacing;
    end
    sy_last_gm_offer[c][p] = frame.offer_cycle;
  end else begin
    while (sy_due_source[c][p].size() != 0 && sy_due_optional[c][p][0] &&
           sy_due_cycle[c][p][0] + SyMasterSyncTarget < frame.offer_cycle) begin
      void'(sy_due_source[c][p].pop_front());
      void'(sy_due_cycle[c][p].pop_front());
      void'(sy_due_optional[c][p].pop_front());
    end
    if (sy_due_source[c][p].size() == 0) begin
      tb_fail($sformatf("core %0d port %0d: Master Sync offered in cycle %0d without a Slave Sync",
                        c, p, frame.offer_cycle));
    end else begin
      source = sy_due_source[c][p].pop_front();
      latency = int'(frame.offer_cycle - sy_due_cycle[c][p].pop_front());
      void'(sy_due_optional[c][p].pop_front());
      sy_master_syncs++;
      if (latency > sy_master_sync_latency_max) sy_master_sync_latency_max = latency;
      tb_check(latency <= SyMasterSyncTarget, $sformatf(
               "core %0d port %0d: Master Sync offered %0d cycles after its Slave Sync record", c, p,
               latency));
    end
  end
  sent = new(p, sy_next_seq[c][p], frame.offer_cycle, source);
  sy_next_seq[c][p]++;
  expected.push_back(omp_ts_sync_ref_pkg::sync_message(sy_setup[c][p], sent.seq_id, sy_log));
  sy_message_check(c, p, expected, frame, "Sync");
  sy_slot_open[c][p] = 1'b1;
  sy_slot_seq[c][p] = sent.seq_id;
  sy_in_flight[c][p].push_back(sent);
  while (sy_in_flight[c][p].size() > 8) void'(sy_in_flight[c][p].pop_front());
endfunction

function automatic void sy_master_stamp(input int c, input int p, input ts_frame frame,
                                        input longint cycle, input omp_ts_stamp_t stamp);
  if (!sy_slot_open[c][p] || sy_slot_seq[c][p] != frame.ptp.seq_id) begin
    sy_pd[c][p].count(CntTxUnmatched);
    return;
  end
  sy_pd[c][p].count(CntTxStamped);
  sy_slot_open[c][p] = 1'b0;
  for (int i = 0; i < sy_in_flight[c][p].size(); i++) begin
    sy_master_t sent;
    sent = sy_in_flight[c][p][i];
    if (sent.seq_id != frame.ptp.seq_id || sent.stamped) continue;
    sent.stamped = 1'b1;
    sent.stamp_cycle = cycle;
    sent.stamp_edge = frame.data_cycle + 1;
    sent.egress_local = omp_ts_ref_pkg::stamp_units(stamp);
    if (sy_gm[c]) begin
      sent.egress_sync = omp_ts_sync_ref_pkg::sync_frame_stamp(sy_clock[c], frame,
                                                               cfg_tx_latency[c][p]);
    end
    return;
  end
endfunction

// The Follow_Ups a Master Sync may give: one at a grandmaster, one for
// each peer delay result that the bridge's job may have read
function automatic void sy_expected_follow_ups(input int c, input int p, input sy_master_t sent,
                                               input longint offer_cycle,
                                               ref ts_ptp_msg expected[$]);
  expected.delete();
  if (sent.source == null) begin
    sy_wide_t rates[$];
    rates.push_back(sy_gm_rate_at(sent.stamp_edge));
    if (sy_gm_rate_at(offer_cycle) != rates[0]) rates.push_back(sy_gm_rate_at(offer_cycle));
    foreach (rates[i]) begin
      expected.push_back(omp_ts_sync_ref_pkg::follow_up_message(
                         sy_setup[c][p], sent.seq_id, sy_log, sent.egress_sync.sec,
                         32'(sent.egress_sync.ns), sy_wide_t'(sent.egress_sync.frac),
                         omp_ts_sync_ref_pkg::saturate_rate(rates[i]), '0));
    end
  end else begin
    sy_slave_t source;
    int found[$];
    int delay_choice[$];
    int nrr_choice[$];
    int s;
    source = sent.source;
    s = sy_slave[c];
    sy_delays[c][s].candidates(source.release_cycle, offer_cycle, SyResultSettle, found);
    sy_delays[c][s].combinations(found, delay_choice, nrr_choice);
    foreach (delay_choice[i]) begin
      sy_wide_t nrr;
      sy_wide_t delay;
      sy_wide_t rate;
      sy_wide_t correction;
      nrr = sy_delays[c][s].nrr_of(nrr_choice[i]);
      delay = omp_ts_sync_ref_pkg::local_link_delay(sy_delays[c][s].delay_of(delay_choice[i]), nrr);
      rate = omp_ts_sync_ref_pkg::chain_rate(source.cumulative, nrr);
      correction = omp_ts_sync_ref_pkg::relay_correction(sy_wide_t'(source.follow_up.correction),
                                                        sent.egress_local, source.ingress_local,
                                                        delay, rate);
      expected.push_back(omp_ts_sync_ref_pkg::follow_up_message(
                         sy_setup[c][p], sent.seq_id, sy_log, source.follow_up.body_sec,
                         source.follow_up.body_ns, correction,
                         omp_ts_sync_ref_pkg::saturate_rate(rate),
                         omp_ts_sync_ref_pkg::tlv_rest(source.follow_up)));
    end
  end
endfunction

function automatic void sy_master_follow_up_offered(input int c, input int p, input ts_frame frame);
  sy_master_t sent;
  ts_ptp_msg expected[$];
  longint latency;
  sent = null;
  for (int i = 0; i < sy_in_flight[c][p].size(); i++) begin
    if (sy_in_flight[c][p][i].seq_id == frame.ptp.seq_id && !sy_in_flight[c][p][i].follow_up_seen) begin
      sent = sy_in_flight[c][p][i];
      break;
    end
  end
  if (sent == null) begin
    tb_fail($sformatf("core %0d port %0d: Follow_Up %0d offered in cycle %0d without its Sync", c, p,
                      frame.ptp.seq_id, frame.offer_cycle));
    return;
  end
  sent.follow_up_seen = 1'b1;
  if (!sent.ready()) begin
    tb_fail($sformatf("core %0d port %0d: Follow_Up %0d offered in cycle %0d before %s", c, p,
                      sent.seq_id, frame.offer_cycle,
                      sent.stamped ? "its Slave pair was complete" : "its Sync's egress stamp came back"));
    return;
  end
  sy_expected_follow_ups(c, p, sent, frame.offer_cycle, expected);
  sy_message_check(c, p, expected, frame, "Follow_Up");
  latency = frame.offer_cycle - sent.trigger();
  sy_follow_ups++;
  if (latency > longint'(sy_follow_up_latency_max)) sy_follow_up_latency_max = int'(latency);
  tb_check(latency <= SyFollowUpTarget, $sformatf(
           "core %0d port %0d: Follow_Up %0d offered %0d cycles after its trigger", c, p, sent.seq_id,
           latency));
endfunction

// Master Syncs and Follow_Ups that should have come by a cycle
function automatic void sy_check_overdue(input int c, input longint cycle);
  for (int p = 0; p < NumPorts; p++) begin
    while (sy_due_cycle[c][p].size() != 0 &&
           sy_due_cycle[c][p][0] + 4 * SyMasterSyncTarget < cycle) begin
      if (!sy_due_optional[c][p][0]) begin
        tb_fail($sformatf("core %0d port %0d: no Master Sync for the Slave Sync %0d released in cycle %0d",
                          c, p, sy_due_source[c][p][0].seq_id, sy_due_cycle[c][p][0]));
      end
      void'(sy_due_source[c][p].pop_front());
      void'(sy_due_cycle[c][p].pop_front());
      void'(sy_due_optional[c][p].pop_front());
    end
    for (int i = 0; i < sy_in_flight[c][p].size(); i++) begin
      sy_master_t sent;
      sent = sy_in_flight[c][p][i];
      if (sent.follow_up_seen || sent.follow_up_late || sent.abandoned || !sent.ready()) continue;
      if (sent.trigger() + 4 * SyFollowUpTarget < cycle) begin
        sent.follow_up_late = 1'b1;
        tb_fail($sformatf("core %0d port %0d: no Follow_Up for the Sync %0d stamped in cycle %0d", c, p,
                          sent.seq_id, sent.stamp_cycle));
      end
    end
  end
endfunction

// Slave port

function automatic bit sy_slave_port(input int c, input int p);
  return !sy_gm[c] && p == sy_slave[c] && sy_pd[c][p].as_capable;
endfunction

// Synchronized time at a Sync's ingress. Until the servo first acts it is
// the local clock. Later a capture made after the last result and before
// the Sync gives it to 2^-16 ns, with the increment read beside it.
function automatic void sy_estimate_ingress(input int c, input sy_slave_t record);
  longint edge_index;
  sy_probe_t base;
  omp_ts_stamp_t stamp;
  edge_index = record.frame.data_cycle + 1;
  if (sy_first_pair[c] == NeverCycle) begin
    stamp = omp_ts_ref_pkg::frame_stamp(clock_model[c], record.frame, cfg_rx_latency[c][sy_slave[c]]);
    record.ingress_sync_low = omp_ts_ref_pkg::stamp_units(stamp);
    record.ingress_sync_high = record.ingress_sync_low;
    record.ingress_steps = 8'd0;
    record.ingress_known = 1'b1;
    return;
  end
  base = null;
  for (int i = sy_probes[c].size() - 1; i >= 0; i--) begin
    if (sy_probes[c][i].capture_edge < edge_index) begin
      base = sy_probes[c][i];
      break;
    end
  end
  if (base == null || base.capture_edge <= sy_last_pair[c] + SyJobCycles) return;
  omp_ts_sync_ref_pkg::sync_stamp_range(
      (base.cap_sync <<< 16) + sy_wide_t'(edge_index - base.capture_edge) * sy_wide_t'(base.sync_inc),
      clock_model[c], record.frame, cfg_rx_latency[c][sy_slave[c]], record.ingress_sync_low,
      record.ingress_sync_high);
  record.ingress_steps = base.cap_steps;
  record.ingress_known = 1'b1;
endfunction

function automatic void sy_slave_sync(input int c, input int p, input ts_frame frame,
                                      input longint cycle, input omp_ts_stamp_t stamp);
  sy_slave_t record;
  bit optional;
  if (!sy_slave_port(c, p)) return;
  if (sy_waiting[c] != null && !sy_waiting[c].paired &&
      cycle - sy_waiting[c].release_cycle >= sy_interval_cycles - 64) begin
    sy_cnt_high[c][p][SyCntFuTimeout]++;
  end
  record = new(sy_syncs[c].size(), frame, cycle, omp_ts_ref_pkg::stamp_units(stamp));
  sy_estimate_ingress(c, record);
  if (sy_trace) begin
    $display("trace core %0d: Slave Sync %0d released in cycle %0d, ingress edge %0d", c,
             frame.ptp.seq_id, cycle, frame.data_cycle + 1);
  end
  sy_syncs[c].push_back(record);
  sy_waiting[c] = record;

  // A Slave Sync abandons the older Master exchanges, but a Follow_Up
  // already waiting at the builder still goes
  for (int m = 0; m < NumPorts; m++) begin
    for (int i = 0; i < sy_in_flight[c][m].size(); i++) sy_in_flight[c][m][i].abandoned = 1'b1;
  end

  // A bridge in holdover, or close to it, may hold its Master Syncs back
  optional = sy_first_pair[c] == NeverCycle ||
      cycle > sy_last_pair[c] + longint'(sy_servo_setup.sync_timeout - 1) * sy_interval_cycles;
  for (int m = 0; m < NumPorts; m++) begin
    if (m == p || !sy_master_port(c, m)) continue;
    sy_due_source[c][m].push_back(record);
    sy_due_cycle[c][m].push_back(cycle);
    sy_due_optional[c][m].push_back(optional);
  end
endfunction

function automatic void sy_slave_follow_up(input int c, input int p, input ts_frame frame,
                                           input longint cycle);
  sy_slave_t waiting;
  int found[$];
  if (!sy_slave_port(c, p)) return;
  waiting = sy_waiting[c];
  if (sy_trace) begin
    $display("trace core %0d: Follow_Up %0d released in cycle %0d, %s", c, frame.ptp.seq_id, cycle,
             (waiting == null || waiting.paired || !waiting.follow_up_matches(frame.ptp)) ? "no match" : "paired");
  end
  if (waiting == null || waiting.paired || !waiting.follow_up_matches(frame.ptp)) begin
    sy_count(c, p, SyCntFuNoMatch);
    return;
  end
  if (cycle - waiting.release_cycle > sy_interval_cycles - 64) sy_unclear++;
  sy_delays[c][p].candidates(waiting.release_cycle, cycle + SyJobCycles, SyResultSettle, found);
  waiting.pair(frame.ptp, cycle, sy_delays[c][p], found);
  sy_last_pair[c] = cycle;
  if (sy_first_pair[c] == NeverCycle) sy_first_pair[c] = cycle;
  sy_receipt_counted[c] = 1'b0;
endfunction

// Follow_Up receipt and Sync receipt time-outs that have surely run out by
// a cycle. The second counts once a silence for sure, and may count again.
function automatic void sy_timeouts(input int c, input longint cycle);
  int s;
  longint from;
  s = sy_slave[c];
  if (s < 0 || sy_gm[c]) return;

  // The Slave port is valid while it is asCapable, and its receipt time-out
  // counts from then
  if (sy_pd[c][s].as_capable != sy_slave_valid[c]) begin
    sy_slave_valid[c] = sy_pd[c][s].as_capable;
    if (sy_slave_valid[c]) sy_slave_since[c] = cycle;

    // Losing asCapable is a role change of the Slave port: its waiting Sync
    // goes, and the holdover without a Slave port ends the lock once the
    // results of earlier Follow_Ups are taken
    if (!sy_slave_valid[c]) begin
      sy_waiting[c] = null;
      sy_unlock_due[c] = cycle;
    end
  end
  if (!sy_slave_valid[c]) return;
  if (sy_waiting[c] != null && !sy_waiting[c].paired &&
      cycle > sy_waiting[c].release_cycle + sy_interval_cycles + CoreCfg.tick_cycles + 64) begin
    sy_count(c, s, SyCntFuTimeout);
    sy_waiting[c] = null;
  end
  from = (sy_last_pair[c] > sy_slave_since[c]) ? sy_last_pair[c] : sy_slave_since[c];
  if (cycle > from + longint'(sy_servo_setup.sync_timeout - 1) * sy_interval_cycles) begin
    sy_receipt_open[c] = 1'b1;
    sy_timeout_possible[c] = 1'b1;
  end
  if (!sy_receipt_counted[c] &&
      cycle > from + longint'(sy_servo_setup.sync_timeout + 1) * sy_interval_cycles + SyJobCycles) begin
    sy_cnt_low[c][s][SyCntSyncTimeout]++;
    sy_receipt_counted[c] = 1'b1;

    // Holdover ends the lock. The IRQ may have been seen and cleared before
    // the time-out was certain.
    if (sy_servo[c].locked) begin
      sy_servo[c].set_locked(1'b0);
      if (sy_unlock_seen[c]) sy_irq_lock_cleared[c]++;
    end
    sy_unlock_seen[c] = 1'b0;
    sy_receipt_open[c] = 1'b1;
    sy_timeouts_seen[c]++;
  end
endfunction

// Register probes against the model

// Some event of a core between two cycles, on any port, applied or not.
// Each queue is in cycle order, so the search starts at the cursor.
function automatic bit sy_events_between(input int c, input longint first, input longint last);
  for (int p = 0; p < NumPorts; p++) begin
    if (!sy_port_on[c][p]) continue;
    for (int i = int'(sy_msg_next[c][p]) - 1; i >= 0 && msg_log[c][p][i].offer_cycle >= first; i--) begin
      if (msg_log[c][p][i].offer_cycle <= last) return 1'b1;
    end
    for (int i = sy_msg_next[c][p]; i < msg_log[c][p].size() && msg_log[c][p][i].offer_cycle <= last; i++) begin
      if (msg_log[c][p][i].offer_cycle >= first) return 1'b1;
    end
    for (int i = int'(sy_tx_next[c][p]) - 1; i >= 0 && tx_frames[c][p][i].end_cycle + TxStampCycles >= first; i--) begin
      if (tx_frames[c][p][i].end_cycle + TxStampCycles <= last) return 1'b1;
    end
    for (int i = sy_tx_next[c][p]; i < tx_frames[c][p].size() && tx_frames[c][p][i].end_cycle + TxStampCycles <= last; i++) begin
      if (tx_frames[c][p][i].end_cycle + TxStampCycles >= first) return 1'b1;
    end
    for (int i = int'(sy_rx_next[c][p]) - 1; i >= 0 && rx_frames[c][p][i].end_cycle + RxReleaseCycles >= first; i--) begin
      if (rx_frames[c][p][i].end_cycle + RxReleaseCycles <= last) return 1'b1;
    end
    for (int i = sy_rx_next[c][p]; i < rx_frames[c][p].size() && rx_frames[c][p][i].end_cycle + RxReleaseCycles <= last; i++) begin
      if (rx_frames[c][p][i].end_cycle + RxReleaseCycles >= first) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Reference time for the other cores: core 0's synchronized clock, plus
// the offset of a scripted grandmaster that keeps core 0's local time
function automatic bit sy_reference_known(input longint t_fs);
  if (sy_gm_hold_from < 0) return 1'b1;
  return clock_model[0].edge_at(t_fs) + 1 < sy_gm_hold_from;
endfunction

function automatic sy_wide_t sy_reference_at(input longint t_fs);
  return sy_clock[0].at_fs(t_fs) + sy_reference_offset;
endfunction

// Time error samples count from 64 intervals after a core's first usable
// Sync, outside the windows that a test disturbs on purpose
function automatic bit sy_sample_time(input int c, input longint t_fs);
  if (t_fs < sy_sample_from_fs[c]) return 1'b0;
  foreach (sy_quiet_from_fs[i]) begin
    if (t_fs >= sy_quiet_from_fs[i] && t_fs < sy_quiet_to_fs[i]) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic void sy_disturb(input longint from_fs, input longint to_fs);
  sy_quiet_from_fs.push_back(from_fs);
  sy_quiet_to_fs.push_back(to_fs);
endfunction

function automatic void sy_time_sample(input int c, input sy_probe_t probe);
  longint t_fs;
  real error_ns;
  t_fs = clock_model[c].edge_fs(probe.capture_edge);
  if (!sy_sample_time(c, t_fs) || !sy_reference_known(t_fs)) return;
  error_ns = real'((probe.cap_sync <<< 16) - sy_reference_at(t_fs)) / TwoPow32;
  if (error_ns < 0) error_ns = -error_ns;
  sy_time_samples[c]++;
  tb_check_count++;
  if (error_ns > sy_time_error_max[c]) sy_time_error_max[c] = error_ns;
  if (error_ns > SyTimeErrorTarget) begin
    sy_time_errors[c]++;
    if (sy_time_errors[c] <= ReportLimit) begin
      tb_fail($sformatf("core %0d: synchronized time of edge %0d is %0.6f ns from the grandmaster's",
                        c, probe.capture_edge, error_ns));
    end
  end
endfunction

function automatic void sy_check_capture(input int c, input sy_probe_t probe, input string where);
  sy_wide_t expected;
  expected = sy_wide_t'(clock_model[c].time_at_edge(probe.capture_edge)) >>> 16;
  tb_check(probe.cap_local == expected, $sformatf(
           "%s: local capture of edge %0d is %s, expected %s", where, probe.capture_edge,
           omp_ts_ref_pkg::units_text(probe.cap_local), omp_ts_ref_pkg::units_text(expected)));
endfunction

function automatic void sy_check_counters(input int c, input sy_probe_t probe, input string where);
  if (!probe.has_counters) return;
  if (sy_events_between(c, probe.counters_first - SyCounterQuiet, probe.last_cycle + SyCounterQuiet)) begin
    sy_skipped_counters++;
    return;
  end
  sy_counter_checks++;
  for (int p = 0; p < NumPorts; p++) begin
    if (!sy_port_on[c][p]) continue;
    for (int k = 0; k < 15; k++) begin
      tb_check(probe.counters[p][k] >= sy_pd[c][p].counters_low[k] &&
               probe.counters[p][k] <= sy_pd[c][p].counters_high[k], $sformatf(
               "%s: port %0d %s reads %0d, expected %0d to %0d", where, p,
               omp_ts_ref_pkg::counter_name(ts_counter_e'(k)), probe.counters[p][k],
               sy_pd[c][p].counters_low[k], sy_pd[c][p].counters_high[k]));
    end
    for (int k = 0; k < SyNumCounters; k++) begin
      bit open;
      logic [31:0] seen;
      seen = probe.counters[p][SyFirstCounter+k];
      sy_counters_seen[c][p][k] = seen;
      open = k == SyCntSyncTimeout && sy_receipt_open[c];
      tb_check(seen >= sy_cnt_low[c][p][k] && (open || seen <= sy_cnt_high[c][p][k]), $sformatf(
               "%s: port %0d %s reads %0d, expected %0d to %0d%s", where, p, sy_counter_name(k), seen,
               sy_cnt_low[c][p][k], sy_cnt_high[c][p][k], open ? " or more" : ""));
    end
  end
endfunction

function automatic string sy_counter_name(input int unsigned k);
  case (k)
    SyCntFuNoMatch:   return "SYNC_FU_NO_MATCH";
    SyCntFuTimeout:   return "SYNC_FU_TIMEOUT";
    SyCntSyncTimeout: return "SYNC_RECEIPT_TIMEOUT";
    SyCntEgressTimeout: return "SYNC_EGRESS_TIMEOUT";
    default:          return "SYNC_JOB_ERROR";
  endcase
endfunction

// Whether the servo is in holdover when the reads begin: 0, 1, or 2 where
// the tick that ends the Sync receipt time-out may fall either side
function automatic int sy_expected_holdover(input int c, input longint cycle);
  longint from;
  if (!sy_slave_valid[c]) return 1;
  if (sy_first_pair[c] == NeverCycle || sy_last_pair[c] + SyJobCycles > cycle) begin
    return (sy_first_pair[c] == NeverCycle) ? 1 : 2;
  end

  // Holdover after the port became Slave again lasts until a result
  if (sy_slave_since[c] > sy_last_pair[c]) return 1;
  from = sy_last_pair[c];
  if (cycle < from + longint'(sy_servo_setup.sync_timeout - 1) * sy_interval_cycles) return 0;
  if (cycle > from + longint'(sy_servo_setup.sync_timeout + 1) * sy_interval_cycles + SyJobCycles) return 1;
  return 2;
endfunction

// A Sync captured before a step that an earlier result asked for is stale:
// 1 for sure, 0 surely not, 2 while the step was on its way
function automatic int sy_stale_state(input int c, input sy_slave_t record);
  longint edge_index;
  int state;
  edge_index = record.frame.data_cycle + 1;
  state = 0;
  for (int i = 0; i < sy_step_decisions[c].size(); i++) begin
    longint decision;
    decision = sy_step_decisions[c][i];
    if (decision >= record.follow_up_cycle) continue;
    if (edge_index <= decision) return 1;
    if (edge_index <= decision + SyJobCycles) state = 2;
  end
  return state;
endfunction

// The servo takes one result. The peer delay result that the job read is
// chosen by the registers when the probe right after it is given.
// A probe shows OFFSET of the last result used (owner) and RATE_RATIO of
// the last result, used or stale (last).
function automatic void sy_apply_unlock(input int c);
  sy_servo[c].set_locked(1'b0);
  sy_unlock_due[c] = NeverCycle;
endfunction

function automatic void sy_take_result(input int c, input sy_slave_t record, input sy_probe_t probe,
                                       input bit owner, input bit last, input string where);
  sy_servo_t servo;
  sy_outcome_t chosen;
  int stale;
  sy_wide_t offset;
  servo = sy_servo[c];
  if (record.follow_up_cycle >= sy_unlock_due[c]) sy_apply_unlock(c);
  stale = sy_stale_state(c, record);
  if (stale == 2) begin
    sy_unclear++;
    stale = (probe != null && probe.servo_stale > servo.stale) ? 1 : 0;
  end
  if (stale == 1) begin
    servo.stale++;
    record.stale = 1'b1;
    servo.last_rate_ratio = record.outcomes[0].rate_ratio;
    if (probe != null && last) begin
      foreach (record.outcomes[i]) begin
        if (record.outcomes[i].rate_ratio == probe.rate_ratio) servo.last_rate_ratio = probe.rate_ratio;
      end
    end
    return;
  end

  chosen = null;
  if (probe != null && owner) begin
    foreach (record.outcomes[i]) begin
      sy_outcome_t outcome;
      outcome = record.outcomes[i];
      if (last && outcome.rate_ratio != probe.rate_ratio) continue;
      if (record.ingress_known && !outcome.out_of_range &&
          (probe.offset < outcome.offset_low || probe.offset > outcome.offset_high)) continue;
      chosen = outcome;
      record.chosen = i;
      break;
    end
    if (chosen == null && last && probe.offset == servo.last_offset &&
        probe.rate_ratio == servo.last_rate_ratio && servo.results != 0) begin
      tb_fail($sformatf("%s: no result taken from Sync %0d, whose Follow_Up %0d was released in cycle %0d: OFFSET and RATE_RATIO still show the result before",
                        where, record.seq_id, record.follow_up.seq_id, record.follow_up_cycle));
      sy_results_missed[c]++;
      return;
    end
    if (chosen == null) begin
      string text;
      text = "";
      foreach (record.outcomes[i]) begin
        text = {text, $sformatf(" [rate ratio %0d, offset %0d to %0d%s]", record.outcomes[i].rate_ratio,
                                record.outcomes[i].offset_low, record.outcomes[i].offset_high,
                                record.outcomes[i].out_of_range ? ", far" : "")};
      end
      tb_fail($sformatf("%s: result of Sync %0d: RATE_RATIO %0d and OFFSET %0d (%0.6f ns), expected one of%s%s",
                        where, record.seq_id, probe.rate_ratio, probe.offset,
                        real'(probe.offset) / 65536.0, text,
                        record.ingress_known ? "" : " (synchronized ingress time not known)"));
    end
  end
  if (chosen == null) begin
    chosen = record.outcomes[0];
    record.chosen = 0;
    if ((probe == null || !owner) && record.outcomes.size() > 1) sy_unclear++;
  end
  if (record.ingress_known) begin
    offset = chosen.offset_low;
    if (probe != null && owner && probe.offset >= chosen.offset_low && probe.offset <= chosen.offset_high) begin
      offset = probe.offset;
    end
  end else begin
    sy_unclear++;
    offset = (probe != null && owner) ? probe.offset : 0;
  end
  record.used = 1'b1;
  record.taken_offset = offset;
  record.stepped = servo.take(offset, chosen.rate_ratio, chosen.out_of_range);
  if (sy_trace) begin
    $display("trace core %0d: servo takes Sync %0d: offset %0d (%0d to %0d), rate ratio %0d%s, y %0d, sum %0d%s",
             c, record.seq_id, offset, chosen.offset_low, chosen.offset_high, chosen.rate_ratio,
             chosen.out_of_range ? ", out of range" : "", servo.rate, servo.sum,
             record.stepped ? ", steps" : "");
  end
  if (record.stepped) sy_step_decisions[c].push_back(record.follow_up_cycle);
  if (sy_first_usable[c] == NeverCycle) begin
    sy_first_usable[c] = record.index;
    sy_sample_from_fs[c] = clock_model[c].edge_fs(record.release_cycle) +
        longint'(SySettleIntervals) * sy_interval_cycles * NominalPeriodFs;
  end
  sy_taken[c].push_back(record);
endfunction

function automatic void sy_check_servo_probe(input int c, input sy_probe_t probe, input string where);
  sy_servo_t servo;
  int holdover;
  logic [31:0] expected_status;
  logic [31:0] enable;
  servo = sy_servo[c];
  sy_checkpoints++;
  if (servo.results != 0) begin
    tb_check(probe.offset == servo.last_offset, $sformatf("%s: OFFSET %0d, expected %0d", where,
                                                          probe.offset, servo.last_offset));
    tb_check(probe.rate_ratio == servo.last_rate_ratio, $sformatf(
             "%s: RATE_RATIO %0d, expected %0d", where, probe.rate_ratio, servo.last_rate_ratio));
  end
  tb_check(probe.rate == servo.rate, $sformatf(
           "%s: RATE %0d, expected %0d from offset %0d, rate ratio %0d and offset sum %0d", where,
           probe.rate, servo.rate, servo.last_offset, servo.last_rate_ratio, servo.sum));
  tb_check(probe.sync_inc == omp_ts_sync_ref_pkg::sync_increment(LocalIncReset, probe.rate), $sformatf(
           "%s: SYNC_INC 0x%09h for RATE %0d, expected 0x%09h", where, probe.sync_inc, probe.rate,
           omp_ts_sync_ref_pkg::sync_increment(LocalIncReset, probe.rate)));
  tb_check(probe.step_count == 8'(servo.steps) && probe.cap_steps == 8'(servo.steps), $sformatf(
           "%s: STEP_COUNT %0d and CAP_STEPS %0d, expected %0d", where, probe.step_count,
           probe.cap_steps, 8'(servo.steps)));
  tb_check(probe.servo_steps == servo.steps, $sformatf("%s: SERVO_STEPS %0d, expected %0d", where,
                                                        probe.servo_steps, servo.steps));
  tb_check(probe.servo_stale == servo.stale, $sformatf("%s: SERVO_STALE %0d, expected %0d", where,
                                                        probe.servo_stale, servo.stale));

  // Status
  holdover = sy_expected_holdover(c, probe.first_cycle);
  if (holdover == 1 && sy_first_pair[c] != NeverCycle) sy_holdover_expected[c]++;
  if (probe.status[ServoHoldoverBit]) sy_holdover_seen[c]++;
  expected_status = {25'd0, sy_slave_valid[c] ? 3'(sy_slave[c]) : 3'd0, 1'b0, sy_slave_valid[c],
                     1'(holdover == 1), servo.locked};
  if (holdover == 2) begin
    tb_check(probe.status[31:2] == expected_status[31:2], $sformatf(
             "%s: SERVO_STATUS 0x%08h, expected 0x%08h apart from LOCKED and HOLDOVER", where,
             probe.status, expected_status));
  end else begin
    tb_check(probe.status == expected_status, $sformatf("%s: SERVO_STATUS 0x%08h, expected 0x%08h",
                                                        where, probe.status, expected_status));
  end

  // Interrupts
  if (holdover == 2) begin
    if (probe.irq_status[IrqLockChangeBit] && servo.lock_changes == sy_irq_lock_cleared[c] &&
        servo.locked) begin
      sy_unlock_seen[c] = 1'b1;
    end
  end else begin
    tb_check(probe.irq_status[IrqLockChangeBit] == (servo.lock_changes > sy_irq_lock_cleared[c]),
             $sformatf("%s: IRQ_STATUS LOCK_CHANGE %0b after %0d lock changes, %0d before the last clear",
                       where, probe.irq_status[IrqLockChangeBit], servo.lock_changes,
                       sy_irq_lock_cleared[c]));
  end
  sy_irq_lock_cleared[c] = servo.lock_changes;
  // SYNC_TIMEOUT only after a silence long enough for the time-out
  if (probe.irq_status[IrqSyncTimeoutBit]) begin
    sy_irq_holdover_seen[c]++;
    tb_check(sy_timeout_possible[c], $sformatf(
             "%s: IRQ_STATUS SYNC_TIMEOUT set, but the Slave port never went %0d intervals without a result",
             where, sy_servo_setup.sync_timeout - 1));
  end
  sy_timeout_possible[c] = 1'b0;
  enable = (32'(1) << IrqLockChangeBit) | (32'(1) << IrqHoldoverChangeBit) | (32'(1) << IrqSyncTimeoutBit);
  tb_check(probe.irq_pin === ((probe.irq_status & enable) != 0), $sformatf(
           "%s: irq_o %0b with IRQ_STATUS 0x%08h", where, probe.irq_pin, probe.irq_status));
endfunction

// A grandmaster's probe: its clocks and registers are known exactly
function automatic void sy_check_grandmaster_probe(input int c, input sy_probe_t probe,
                                                   input string where);
  longint e;
  sy_wide_t expected;
  sy_wide_t rate;
  e = probe.capture_edge;
  if (sy_gm_hold_from >= 0 && probe.first_cycle >= sy_gm_hold_from - 100) return;
  expected = sy_clock[c].at_edge(e) >>> 16;
  tb_check(probe.cap_sync == expected, $sformatf("%s: synchronized capture of edge %0d is %s, expected %s",
                                                 where, e, omp_ts_ref_pkg::units_text(probe.cap_sync),
                                                 omp_ts_ref_pkg::units_text(expected)));
  tb_check(probe.cap_steps == sy_clock[c].steps_at(e), $sformatf(
           "%s: CAP_STEPS %0d, expected %0d", where, probe.cap_steps, sy_clock[c].steps_at(e)));
  if (sy_clock[c].steps_at(probe.last_cycle) == sy_clock[c].steps_at(e)) begin
    tb_check(probe.step_count == sy_clock[c].steps_at(e), $sformatf(
             "%s: STEP_COUNT %0d, expected %0d", where, probe.step_count, sy_clock[c].steps_at(e)));
  end
  rate = sy_gm_rate_at(e);
  if (rate == sy_gm_rate_at(probe.last_cycle)) begin
    tb_check(probe.rate == rate, $sformatf("%s: RATE %0d, expected %0d", where, probe.rate, rate));
    tb_check(probe.sync_inc == omp_ts_sync_ref_pkg::sync_increment(LocalIncReset, rate), $sformatf(
             "%s: SYNC_INC 0x%09h, expected 0x%09h", where, probe.sync_inc,
             omp_ts_sync_ref_pkg::sync_increment(LocalIncReset, rate)));
  end
  if (probe.first_cycle > sy_gm_since + 16) begin
    tb_check(probe.status == 32'd0, $sformatf("%s: SERVO_STATUS 0x%08h in grandmaster mode", where,
                                              probe.status));
  end
  tb_check(probe.offset == 0 && probe.rate_ratio == 0 && probe.servo_steps == 0 &&
           probe.servo_stale == 0, $sformatf(
           "%s: OFFSET %0d, RATE_RATIO %0d, SERVO_STEPS %0d, SERVO_STALE %0d in a core without Slave port",
           where, probe.offset, probe.rate_ratio, probe.servo_steps, probe.servo_stale));
  // Entering grandmaster mode ends the holdover of a core without Slave port
  if (sy_gm_holdover_change && probe.first_cycle > sy_gm_since + 16) begin
    sy_gm_holdover_change = 1'b0;
    tb_check(probe.irq_status[10:8] == 3'b010, $sformatf(
             "%s: IRQ_STATUS 0x%08h after entering grandmaster mode, expected HOLDOVER_CHANGE alone",
             where, probe.irq_status));
  end else begin
    tb_check(probe.irq_status[10:8] == 3'd0, $sformatf("%s: IRQ_STATUS 0x%08h in a core without Slave port",
                                                       where, probe.irq_status));
  end
  sy_checkpoints++;
endfunction

// Whether a result would be stale behind a step that the result before it
// asks for
function automatic bit sy_stale_behind(input sy_slave_t later, input sy_slave_t earlier);
  bit steps;
  steps = 1'b0;
  foreach (earlier.outcomes[i]) begin
    if (earlier.outcomes[i].out_of_range ||
        sy_servo_setup.step_thresh_ns * 65536 < omp_ts_sync_ref_pkg::magnitude(earlier.outcomes[i].offset_low)) begin
      steps = 1'b1;
    end
  end
  return steps && later.frame.data_cycle + 1 <= earlier.follow_up_cycle + SyJobCycles;
endfunction

function automatic void sy_resolve_probe(input int c, input sy_probe_t probe);
  int owner;
  bit quiet;
  sy_slave_t taken[$];
  string where;
  where = $sformatf("core %0d, reads in cycles %0d to %0d", c, probe.first_cycle, probe.last_cycle);
  sy_check_capture(c, probe, where);
  sy_check_counters(c, probe, where);
  if (sy_slave[c] < 0) begin
    sy_check_grandmaster_probe(c, probe, where);
    return;
  end

  // Results whose jobs answered before the reads, oldest first
  quiet = 1'b1;
  while (sy_resolved[c] < sy_syncs[c].size()) begin
    sy_slave_t record;
    record = sy_syncs[c][sy_resolved[c]];
    if (!record.paired) begin
      if (record == sy_waiting[c]) break;
      sy_resolved[c]++;
      continue;
    end
    if (record.follow_up_cycle + SyJobCycles >= probe.first_cycle) begin
      if (record.follow_up_cycle <= probe.last_cycle) quiet = 1'b0;
      break;
    end
    taken.push_back(record);
    sy_resolved[c]++;
  end
  // The registers show the last result that is not stale, which may be a
  // step followed by a Sync captured before it landed
  owner = taken.size() - 1;
  while (owner > 0 && (sy_stale_state(c, taken[owner]) == 1 ||
                       sy_stale_behind(taken[owner], taken[owner-1]))) begin
    owner--;
  end
  foreach (taken[i]) begin
    sy_take_result(c, taken[i], quiet ? probe : null, i == owner, i == taken.size() - 1, where);
  end
  if (!quiet) begin
    sy_skipped_checkpoints++;
    return;
  end
  if (sy_trace) begin
    $display("trace core %0d: probe in cycles %0d to %0d: OFFSET %0d, RATE_RATIO %0d, RATE %0d, SERVO_STATUS 0x%08h, SERVO_STEPS %0d, SERVO_STALE %0d",
             c, probe.first_cycle, probe.last_cycle, probe.offset, probe.rate_ratio, probe.rate, probe.status,
             probe.servo_steps, probe.servo_stale);
  end
  if (probe.first_cycle >= sy_unlock_due[c]) sy_apply_unlock(c);
  sy_check_servo_probe(c, probe, where);
  sy_time_sample(c, probe);
endfunction

task automatic sy_model_loop(input int c);
  forever begin
    longint limit;
    wait_cycles(c, 64);
    limit = edge_count[c] - SyLagCycles;
    if (c == 0 && sy_gm_hold_from >= 0 && limit > sy_gm_hold_from) limit = sy_gm_hold_from;
    if (limit <= sy_applied[c]) continue;

    // Each probe meets the model as it stood at its last read
    while (sy_probe_next[c] < sy_probes[c].size() &&
           sy_probes[c][sy_probe_next[c]].last_cycle + SyCounterQuiet < limit) begin
      sy_probe_t probe;
      probe = sy_probes[c][sy_probe_next[c]];
      if (probe.last_cycle + 1 > sy_applied[c]) sy_advance(c, probe.last_cycle + 1);
      sy_check_overdue(c, sy_applied[c]);
      sy_resolve_probe(c, probe);
      sy_probe_next[c]++;
    end
    sy_advance(c, limit);
    sy_check_overdue(c, limit);
  end
endtask

// ptp_time_o of every cycle: exact at core 0, whose synchronized clock the
// model knows, and at the others within the time error target of it, that
// is between the whole nanoseconds below and above
task automatic sy_time_monitor(input int c);
  forever begin
    longint cycle;
    omp_time_t seen;
    wait_edge(c);
    cycle = edge_count[c] - 1;
    seen = ptp_time[c];
    if (!sy_monitors_on || !clock_model[c].running() || cycle <= clock_model[c].zero_edge()) continue;
    if (c == 0) begin
      omp_time_t expected;
      if (sy_gm_hold_from >= 0 && cycle >= sy_gm_hold_from) begin
        sy_ptp_skipped[c]++;
        continue;
      end
      expected = fine_to_time(96'(sy_clock[0].at_edge(cycle)));
      sy_ptp_checks[c]++;
      if (seen !== expected) begin
        sy_ptp_errors[c]++;
        if (sy_ptp_errors[c] <= ReportLimit) begin
          tb_fail($sformatf("core %0d cycle %0d: ptp_time_o %0d.%09d, expected %0d.%09d", c, cycle,
                            seen.sec, seen.ns, expected.sec, expected.ns));
        end
      end
    end else begin
      longint t_fs;
      sy_wide_t reference;
      sy_wide_t low;
      sy_wide_t high;
      sy_wide_t seen_ns;
      t_fs = clock_model[c].edge_fs(cycle);
      if (!sy_sample_time(c, t_fs)) continue;
      if (!sy_reference_known(t_fs)) begin
        sy_ptp_skipped[c]++;
        continue;
      end
      reference = sy_reference_at(t_fs);
      low = (reference - SyTimeTolerance) >>> 32;
      high = (reference + SyTimeTolerance) >>> 32;
      seen_ns = sy_wide_t'(seen.sec) * 1_000_000_000 + sy_wide_t'(seen.ns);
      sy_ptp_checks[c]++;
      if (seen_ns < low || seen_ns > high || seen.ns[31:30] != 2'b00) begin
        sy_ptp_errors[c]++;
        if (sy_ptp_errors[c] <= ReportLimit) begin
          tb_fail($sformatf("core %0d cycle %0d: ptp_time_o %0d.%09d, grandmaster time %s", c, cycle,
                            seen.sec, seen.ns, omp_ts_ref_pkg::units_text(reference >>> 16)));
        end
      end
    end
  end
endtask

// Running and scenarios

// Intervals of core 0, with the scenario's step at the start of each
task automatic sy_run(input int unsigned intervals);
  for (int unsigned k = 0; k < intervals; k++) begin
    sy_scenario_step(k);
    wait_cycles(0, sy_interval_cycles);
  end
endtask

// Next Sync to arrive at a port after the frames seen so far
task automatic sy_wait_arrival(input int c, input int p, input omp_ts_msg_e kind,
                               output ts_frame frame);
  int seen;
  longint deadline;
  seen = rx_frames[c][p].size();
  deadline = edge_count[c] + 2 * sy_interval_cycles;
  frame = null;
  while (frame == null && edge_count[c] < deadline) begin
    wait_edge(c);
    while (seen < rx_frames[c][p].size()) begin
      if (rx_frames[c][p][seen].is_type(kind)) frame = rx_frames[c][p][seen];
      seen++;
    end
  end
endtask

function automatic ts_ptp_msg sy_follow_up_like(input logic [63:0] clock_id, input logic [15:0] port,
                                                input logic [15:0] seq_id);
  ts_ptp_msg message;
  message = new();
  message.set_type(MsgFollowUp);
  message.src_mac = 48'h02_00_5E_AA_00_03;
  message.source_clock = clock_id;
  message.source_port = port;
  message.seq_id = seq_id;
  message.log_interval = 8'(sy_log);
  return message;
endfunction

function automatic void sy_inject(input int c, input int p, input ts_ptp_msg message);
  byte unsigned bytes[$];
  ptp_frame_bytes(message, bytes);
  links[sy_link_of[c][p]].inject(sy_dir_to[c][p], bytes, 1'b0);
endfunction

task automatic sy_scenario_step(input int unsigned k);
  case (sy_scenario)
    "lost_fu": begin
      // At the third loss the next two Syncs and their Follow_Ups are
      // dropped as well, so the waiting Sync is not replaced and runs into
      // its Follow_Up time-out
      if (k == 40 || k == 46 || k == 52) begin
        ts_link link;
        int dir;
        int unsigned dropped;
        link = links[sy_link_of[1][0]];
        dir = sy_dir_to[1][0];
        dropped = link.faults[dir].dropped;
        link.drop_next(dir, int'(MsgFollowUp));
        sy_faults++;
        if (k == 52) begin
          repeat (2 * sy_interval_cycles) begin
            if (link.faults[dir].dropped != dropped) break;
            wait_edge(0);
          end
          repeat (2) begin
            link.drop_next(dir, int'(MsgSync));
            link.drop_next(dir, int'(MsgFollowUp));
          end
          sy_faults += 4;
        end
      end
    end
    "wrong_fu": begin
      if (k == 40 || k == 46 || k == 52) begin
        ts_frame sync;
        sy_wait_arrival(1, 0, MsgSync, sync);
        if (sync != null) begin
          sy_inject(1, 0, sy_follow_up_like(sync.ptp.source_clock, sync.ptp.source_port,
                                            sync.ptp.seq_id + 16'd3));
          sy_inject(1, 0, sy_follow_up_like(sync.ptp.source_clock, sync.ptp.source_port + 16'd1,
                                            sync.ptp.seq_id));
          sy_faults += 2;
        end
      end
    end
    default: ;
  endcase
endtask

// Lock after a first usable result or a disturbance: the Syncs from the
// first one after it to the first of a run of offsets that stay within the
// lock threshold up to the next disturbance
function automatic int sy_lock_intervals(input int c, input int from_index, input int to_index);
  int last_bad;
  int seen;
  last_bad = -1;
  seen = 0;
  for (int i = 0; i < sy_taken[c].size(); i++) begin
    sy_slave_t record;
    record = sy_taken[c][i];
    if (record.index < from_index || record.index >= to_index) continue;
    seen++;
    if (omp_ts_sync_ref_pkg::magnitude(record.taken_offset) > sy_wide_t'(sy_servo_setup.lock_thresh)) begin
      last_bad = record.index;
    end
  end
  if (seen == 0) return 1 << 20;
  if (last_bad < 0) return 0;
  for (int i = 0; i < sy_taken[c].size(); i++) begin
    if (sy_taken[c][i].index > last_bad && sy_taken[c][i].index < to_index) return last_bad + 1 - from_index;
  end
  return 1 << 20;
endfunction

// Index of the first Slave Sync of a core that arrived after a true time
function automatic int sy_first_sync_after(input int c, input longint t_fs);
  for (int i = 0; i < sy_syncs[c].size(); i++) begin
    if (clock_model[c].edge_fs(sy_syncs[c][i].frame.data_cycle + 1) > t_fs) return i;
  end
  return sy_syncs[c].size();
endfunction

// Lets the model catch up with every frame and probe, then totals
task automatic sy_finish();
  sy_scenario = "";
  wait_cycles(0, 2 * sy_interval_cycles + 4 * SyLagCycles);
  $display("Sync path: %0d messages checked, %0d differ, %0d Follow_Ups matched one of several peer delay results",
           sy_messages_checked, sy_message_errors, sy_ambiguous_follow_ups);
  $display("Peer delay: %0d messages checked, %0d differ or were not expected", sy_pd_checked, sy_pd_errors);
  $display("Sync path: %0d Master Syncs and %0d Follow_Ups timed, worst %0d and %0d cycles; grandmaster Sync spacing off by at most %0d cycles",
           sy_master_syncs, sy_follow_ups, sy_master_sync_latency_max, sy_follow_up_latency_max,
           sy_gm_spacing_worst);
  $display("Sync path: %0d probes compared, %0d skipped near a result, %0d counter sets compared, %0d skipped near an event, %0d unclear events",
           sy_checkpoints, sy_skipped_checkpoints, sy_counter_checks, sy_skipped_counters, sy_unclear);
  if (sy_trace) begin
    for (int c = 0; c < num_cores; c++) begin
      for (int i = 0; i < msg_log[c][0].size(); i++) begin
        if (!msg_log[c][0][i].is_type(MsgPdelayReq)) continue;
        $display("trace core %0d: first Pdelay_Req offered in cycle %0d, %0d after a multiple of the tick",
                 c, msg_log[c][0][i].offer_cycle, msg_log[c][0][i].offer_cycle % CoreCfg.tick_cycles);
        break;
      end
    end
  end
  for (int c = 0; c < num_cores; c++) begin
    $display("core %0d: %0d Slave Syncs, %0d results taken, %0d steps, %0d stale, %0d time samples (worst %0.6f ns), ptp_time_o %0d cycles checked, %0d off, %0d skipped",
             c, sy_syncs[c].size(), sy_taken[c].size(), (sy_servo[c] == null) ? 0 : sy_servo[c].steps,
             (sy_servo[c] == null) ? 0 : sy_servo[c].stale, sy_time_samples[c], sy_time_error_max[c],
             sy_ptp_checks[c], sy_ptp_errors[c], sy_ptp_skipped[c]);
  end
  if (sy_gm.or() != 0) tb_check(sy_messages_checked != 0, "no Sync or Follow_Up was checked");
  tb_check(sy_gm_spacing_worst <= SyMasterSyncTarget, $sformatf(
           "grandmaster Syncs %0d cycles off their interval", sy_gm_spacing_worst));
  for (int c = 0; c < num_cores; c++) begin
    tb_check(sy_results_missed[c] == 0, $sformatf("core %0d: %0d results not taken", c,
                                                  sy_results_missed[c]));
  end
endtask

function automatic real sy_worst_time_error();
  real worst;
  worst = 0.0;
  for (int c = 1; c < num_cores; c++) if (sy_time_error_max[c] > worst) worst = sy_time_error_max[c];
  return worst;
endfunction

// Checks shared by the tests that run a chain to the end
function automatic void sy_expect_samples(input int least);
  for (int c = 1; c < num_cores; c++) begin
    if (sy_slave[c] < 0) continue;
    tb_check(sy_time_samples[c] >= least, $sformatf("core %0d: %0d time error samples, expected %0d",
                                                    c, sy_time_samples[c], least));
    tb_check(sy_ptp_checks[c] != 0, $sformatf("core %0d: no ptp_time_o cycle checked", c));
  end
endfunction

// Tests

// Grandmaster (core 0), bridge (core 1: Slave port 0, Master port 1) and end
// station (core 2: Slave port 0). A given delay of the end station's link
// gives way to a DELAY_NS plusarg.
function automatic void sy_chain_topology(input longint far_delay_fs);
  longint delay_fs;
  sy_set_role(0, 0, RoleMaster);
  sy_set_role(1, 0, RoleSlave);
  sy_set_role(1, 1, RoleMaster);
  sy_set_role(2, 0, RoleSlave);
  sy_join(0, 0, 1, 0, sy_random_delay_fs());
  delay_fs = sy_random_delay_fs();
  if (far_delay_fs >= 0 && !$test$plusargs("DELAY_NS=")) delay_fs = far_delay_fs;
  sy_join(1, 1, 2, 0, delay_fs);
endfunction

task automatic sy_chain_setup(input omp_speed_e speed, input int log_interval,
                              input longint far_delay_fs = -1);
  int value;
  sy_reset_state();
  sy_log = log_interval;
  if ($value$plusargs("LOG=%d", value)) sy_log = value;
  sy_pd_log = sy_log;
  num_cores = 3;
  sy_default_ppm(60.0, -80.0, 100.0);
  set_all_speeds(speed);
  sy_servo_setup = sy_default_servo(sy_log);
  sy_chain_topology(far_delay_fs);
endtask

task automatic sy_chain_start(output bit ready);
  sy_bring_up();
  sy_wait_peer_delay(ready);
  if (ready) sy_start_grandmaster(0, sy_gm_start_time());
endtask

function automatic int sy_intervals(input int fallback);
  int value;
  if ($value$plusargs("INTERVALS=%d", value)) return value;
  return fallback;
endfunction

function automatic void sy_chain_measures(input string suffix);
  int lock_worst;
  lock_worst = 0;
  for (int c = 1; c < num_cores; c++) begin
    int lock;
    lock = sy_lock_intervals(c, sy_first_usable[c], 1 << 30);
    $display("core %0d: first usable Sync %0d, locked %0d Syncs later", c, sy_first_usable[c], lock);
    if (lock > lock_worst) lock_worst = lock;
  end
  measure({"sync_time_error_", suffix}, sy_worst_time_error(), "ns", SyTimeErrorTarget);
  measure({"sync_lock_", suffix}, real'(lock_worst), "intervals", real'(SyLockTarget));
  measure({"sync_master_sync_latency_", suffix}, real'(sy_master_sync_latency_max), "cycles",
          real'(SyMasterSyncTarget));
  measure({"sync_follow_up_latency_", suffix}, real'(sy_follow_up_latency_max), "cycles",
          real'(SyFollowUpTarget));
endfunction

task automatic sy_chain_test(input string name, input omp_speed_e speed, input int log_interval,
                             input bit loaded);
  bit ready;
  int unsigned intervals;

  // The end station's link is at the longest delay of the targets
  sy_chain_setup(speed, log_interval, SyLongestLinkFs);

  // Background frames only on linked ports: a Disabled port has no latency
  // registers set, so the harness cannot stamp its frames
  if (loaded && !$test$plusargs("BG_LOAD=")) begin
    for (int c = 0; c < NumCores; c++) begin
      for (int p = 0; p < NumPorts; p++) bg_load_pct[c][p] = sy_port_on[c][p] ? 100 : 0;
    end
  end
  intervals = sy_intervals(104);
  sy_chain_start(ready);
  if (ready) sy_run(intervals);
  sy_finish();
  if (!ready) return;
  sy_expect_samples(16);
  tb_check(sy_follow_ups >= 2 * (intervals - 8), $sformatf("only %0d Follow_Ups checked in %0d intervals",
                                                          sy_follow_ups, intervals));
  sy_chain_measures(name.substr(11, name.len() - 1));
endtask

// Grandmaster and end station, with the end station's offset at its first
// usable Sync 1 ns below or above STEP_THRESH, or 1 s. The grandmaster's
// time is set from the end station's true clock, ahead by the drift until
// the tick after the set. The oscillators are 10 ppm apart, so a first
// Sync a few ticks later moves the offset by less than 0.5 ns.
task automatic sy_lock_offsets_test();
  string which;
  bit ready;
  sy_wide_t target;
  sy_wide_t value;
  longint land_edge;
  longint first_fs;
  longint last_request;
  int lock;
  sy_slave_t first;
  sy_reset_state();
  if (!$value$plusargs("OFFSET=%s", which)) which = "below";
  sy_log = -16;
  sy_pd_log = -16;
  num_cores = 2;
  sy_default_ppm(60.0, 50.0, 0.0);
  set_all_speeds(Speed10G);
  sy_servo_setup = sy_default_servo(sy_log);
  sy_set_role(0, 0, RoleMaster);
  sy_set_role(1, 0, RoleSlave);
  sy_join(0, 0, 1, 0, sy_random_delay_fs());
  case (which)
    "above": target = (sy_wide_t'(sy_servo_setup.step_thresh_ns) <<< 32) + (sy_wide_t'(1) <<< 32);
    "second": target = -(sy_wide_t'(1_000_000_000) <<< 32);
    default: target = (sy_wide_t'(sy_servo_setup.step_thresh_ns) <<< 32) - (sy_wide_t'(1) <<< 32);
  endcase
  sy_bring_up();
  sy_wait_peer_delay(ready);
  if (ready) begin
    last_request = -1;
    for (int i = msg_log[0][0].size() - 1; i >= 0 && last_request < 0; i--) begin
      if (msg_log[0][0][i].is_type(MsgPdelayReq)) last_request = msg_log[0][0][i].offer_cycle;
    end
    while (last_request + 1500 < edge_count[0]) last_request += CoreCfg.tick_cycles;
    wait_until_edge(0, last_request + 1500);
    sy_gm[0] = 1'b1;
    sy_gm_since = edge_count[0];
    sy_gm_holdover_change = 1'b1;
    apb_write(0, RegCtrl, {13'd0, cfg_ptp_tc[0], cfg_domain[0], 7'd0, 1'b1});
    land_edge = edge_count[0] + 60;
    first_fs = clock_model[0].edge_fs(last_request + CoreCfg.tick_cycles) + links[0].delay_fs[0];
    value = sy_wide_t'(clock_model[1].local_at(first_fs)) - target -
        (sy_wide_t'(clock_model[0].local_at(first_fs)) -
         sy_wide_t'(clock_model[0].time_at_edge(land_edge)));
    sy_time_command(0, 32'd1, value, land_edge);
    sy_run(sy_intervals(48));
  end
  sy_finish();
  if (!ready) return;
  tb_check(sy_taken[1].size() != 0, "the end station took no result");
  if (sy_taken[1].size() == 0) return;
  first = sy_taken[1][0];
  $display("end station: first usable offset %0.3f ns, step threshold %0d ns", real'(first.taken_offset) / 65536.0,
           sy_servo_setup.step_thresh_ns);
  if (which == "below") begin
    tb_check(!sy_servo[1].beyond_step(first.taken_offset) && !first.stepped, $sformatf(
             "the first offset %0d is not below the step threshold as set up, or it stepped", first.taken_offset));
    tb_check(sy_servo[1].steps == 0, $sformatf("%0d steps from an offset below the threshold", sy_servo[1].steps));
  end else begin
    tb_check(first.stepped, "the first offset did not step the clock");
    tb_check(sy_servo[1].steps == 1, $sformatf("%0d steps, expected 1", sy_servo[1].steps));
  end
  lock = sy_lock_intervals(1, sy_first_usable[1], 1 << 30);
  $display("end station: locked %0d Syncs after the first usable one", lock);
  measure({"sync_lock_offset_", which}, real'(lock), "intervals", real'(SyLockTarget));
endtask

// Host steps of the grandmaster, backward and then forward, once the chain
// is locked: each other core steps once for each
task automatic sy_gm_step_test();
  bit ready;
  int unsigned intervals;
  sy_wide_t steps_before[NumCores];
  longint step_fs[2];
  int lock_worst;
  sy_chain_setup(Speed10G, -16);
  intervals = sy_intervals(120);
  sy_chain_start(ready);
  if (ready) begin
    sy_run(40);
    for (int i = 0; i < 2; i++) begin
      sy_wide_t size;
      size = (i == 0) ? (sy_wide_t'(20 * sy_servo_setup.step_thresh_ns) <<< 32) :
          (sy_wide_t'(500_000_000) <<< 32) + (sy_wide_t'(16'h1234) <<< 16);
      step_fs[i] = now_fs();
      sy_disturb(step_fs[i], step_fs[i] + longint'(SyLockTarget + 2) * sy_interval_cycles * NominalPeriodFs);
      sy_time_command(0, (i == 0) ? 32'd3 : 32'd2, size);
      sy_run(40);
    end
    sy_run(intervals > 120 ? intervals - 120 : 0);
  end
  sy_finish();
  if (!ready) return;
  lock_worst = 0;
  for (int c = 1; c < 3; c++) begin
    int from_first;
    int from_second;
    int steps_first;
    int steps_second;
    from_first = sy_first_sync_after(c, step_fs[0]);
    from_second = sy_first_sync_after(c, step_fs[1]);
    steps_first = 0;
    steps_second = 0;
    for (int i = 0; i < sy_taken[c].size(); i++) begin
      if (!sy_taken[c][i].stepped) continue;
      if (sy_taken[c][i].index >= from_second) steps_second++;
      else if (sy_taken[c][i].index >= from_first) steps_first++;
    end
    tb_check(steps_first == 1 && steps_second == 1, $sformatf(
             "core %0d stepped %0d times after the backward step and %0d times after the forward one",
             c, steps_first, steps_second));
    tb_check(sy_servo[c].stale == 0, $sformatf("core %0d: %0d stale results", c, sy_servo[c].stale));
    for (int i = 0; i < 2; i++) begin
      int lock;
      lock = sy_lock_intervals(c, (i == 0) ? from_first : from_second, (i == 0) ? from_second : 1 << 30);
      $display("core %0d: locked %0d Syncs after grandmaster step %0d", c, lock, i);
      if (lock > lock_worst) lock_worst = lock;
    end
  end
  tb_check(sy_clock[0].step_edges.size() == 3, "the grandmaster's model did not take a set and two steps");
  measure("sync_gm_step_relock", real'(lock_worst), "intervals", real'(SyLockTarget));
  measure("sync_time_error_gm_step", sy_worst_time_error(), "ns", SyTimeErrorTarget);
endtask

// TRIM of the grandmaster up and down: its Follow_Ups carry y, and the other
// cores follow
task automatic sy_gm_trim_test();
  bit ready;
  logic signed [31:0] trims[2];
  longint trim_fs[2];
  int lock_worst;
  sy_chain_setup(Speed10G, -16);
  trims[0] = 32'sd109_951_163;
  trims[1] = -32'sd87_960_930;
  sy_chain_start(ready);
  if (ready) begin
    sy_run(40);
    for (int i = 0; i < 2; i++) begin
      trim_fs[i] = now_fs();
      sy_disturb(trim_fs[i], trim_fs[i] + longint'(SyLockTarget + 2) * sy_interval_cycles * NominalPeriodFs);
      sy_trim(0, trims[i]);
      sy_run(i == 0 ? 40 : 48);
    end
  end
  sy_finish();
  if (!ready) return;
  lock_worst = 0;
  for (int c = 1; c < 3; c++) begin
    for (int i = 0; i < 2; i++) begin
      int lock;
      int from;
      from = sy_first_sync_after(c, trim_fs[i]);
      lock = sy_lock_intervals(c, from, (i == 0) ? sy_first_sync_after(c, trim_fs[1]) : 1 << 30);
      $display("core %0d: locked %0d Syncs after TRIM %0d", c, lock, trims[i]);
      if (lock > lock_worst) lock_worst = lock;
    end
    tb_check(sy_servo[c].steps == 1, $sformatf("core %0d stepped %0d times, expected only at the start",
                                               c, sy_servo[c].steps));
  end
  measure("sync_gm_trim_relock", real'(lock_worst), "intervals", real'(SyLockTarget));
  measure("sync_time_error_gm_trim", sy_worst_time_error(), "ns", SyTimeErrorTarget);
endtask

// A Follow_Up dropped by the grandmaster's link, or wrong ones injected
// toward the bridge, three times once the chain is locked
task automatic sy_fault_test(input string scenario);
  bit ready;
  sy_chain_setup(Speed10G, -16);

  // The last loss leaves four intervals between two results, which must not
  // reach the Sync receipt time-out
  if (scenario == "lost_fu") sy_servo_setup.sync_timeout = 6;
  sy_chain_start(ready);
  sy_faults = 0;
  if (ready) begin
    sy_scenario = scenario;
    sy_run(sy_intervals(104));
  end
  sy_finish();
  if (!ready) return;
  if (scenario == "lost_fu") begin
    tb_check(links[sy_link_of[1][0]].faults[sy_dir_to[1][0]].dropped == sy_faults, $sformatf(
             "the link dropped %0d frames, expected %0d",
             links[sy_link_of[1][0]].faults[sy_dir_to[1][0]].dropped, sy_faults));
    tb_check(sy_syncs[1].size() >= sy_taken[1].size() + 3, $sformatf(
             "bridge: %0d Slave Syncs and %0d results, expected 3 Syncs without a result", sy_syncs[1].size(),
             sy_taken[1].size()));
    tb_check(sy_cnt_low[1][0][SyCntFuNoMatch] == 0, "bridge: a dropped Follow_Up left a Follow_Up without its Sync");
    tb_check(sy_faults == 7, $sformatf("%0d frames set to drop, expected 7", sy_faults));
    for (int c = 1; c < 3; c++) begin
      tb_check(sy_cnt_low[c][0][SyCntFuTimeout] >= 1 && sy_counters_seen[c][0][SyCntFuTimeout] >= 1, $sformatf(
               "core %0d: SYNC_FU_TIMEOUT %0d (model %0d to %0d) after a Sync whose Follow_Up and successor were lost",
               c, sy_counters_seen[c][0][SyCntFuTimeout], sy_cnt_low[c][0][SyCntFuTimeout],
               sy_cnt_high[c][0][SyCntFuTimeout]));
    end
  end else begin
    tb_check(sy_faults == 6, $sformatf("%0d wrong Follow_Ups injected, expected 6", sy_faults));
    tb_check(sy_cnt_low[1][0][SyCntFuNoMatch] == 6, $sformatf(
             "bridge: model counts %0d Follow_Ups without a match, expected 6", sy_cnt_low[1][0][SyCntFuNoMatch]));
  end
  tb_check(sy_counter_checks != 0, "no counter set was compared");
  for (int c = 1; c < 3; c++) begin
    $display("core %0d port 0: SYNC_FU_NO_MATCH %0d and SYNC_FU_TIMEOUT %0d at the last counter probe",
             c, sy_counters_seen[c][0][SyCntFuNoMatch], sy_counters_seen[c][0][SyCntFuTimeout]);
  end
  sy_expect_samples(16);
  sy_chain_measures(scenario);
endtask

// The grandmaster's link goes down for ten intervals: both other cores
// reach their Sync receipt time-out and enter holdover, and relock once it
// is up again. The peer delay allows more lost exchanges than that. In the
// second form only the grandmaster's Follow_Ups are lost, so Syncs keep
// coming to the bridge's Slave port, and its Master ports must still stop.
task automatic sy_receipt_timeout_test(input bit syncs_arrive);
  bit ready;
  longint down_fs;
  longint up_fs;
  int lock_worst;
  int master_syncs_down;
  int unsigned timeouts_before[NumCores];
  int unsigned irq_before[NumCores];
  ts_link link;
  int dir;
  sy_chain_setup(Speed10G, -16);
  sy_allowed_lost = 15;
  sy_chain_start(ready);
  link = links[sy_link_of[1][0]];
  dir = sy_dir_to[1][0];
  if (ready) begin
    sy_run(40);
    for (int c = 0; c < NumCores; c++) begin
      timeouts_before[c] = sy_timeouts_seen[c];
      irq_before[c] = sy_irq_holdover_seen[c];
    end
    down_fs = now_fs();
    if (syncs_arrive) begin
      repeat (12) link.drop_next(dir, int'(MsgFollowUp));
    end else begin
      link.set_down(0, 1'b1);
      link.set_down(1, 1'b1);
    end
    sy_run(10);
    up_fs = now_fs();
    sy_disturb(down_fs, up_fs + longint'(SyLockTarget + 2) * sy_interval_cycles * NominalPeriodFs);
    if (syncs_arrive) begin
      link.faults[dir].drop_types.delete();
    end else begin
      link.set_down(0, 1'b0);
      link.set_down(1, 1'b0);
    end
    sy_run(sy_intervals(60));
  end
  sy_finish();
  if (!ready) return;
  if (syncs_arrive) begin
    sy_check_master_stop(up_fs);
  end else begin
    master_syncs_down = 0;
    for (int i = 0; i < msg_log[1][1].size(); i++) begin
      longint t_fs;
      t_fs = clock_model[1].edge_fs(msg_log[1][1][i].offer_cycle);
      if (msg_log[1][1][i].is_type(MsgSync) && t_fs > down_fs + 2 * sy_interval_cycles * NominalPeriodFs &&
          t_fs < up_fs) begin
        master_syncs_down++;
      end
    end
    tb_check(master_syncs_down == 0, $sformatf("the bridge sent %0d Master Syncs while its Slave port heard none",
                                               master_syncs_down));
  end
  lock_worst = 0;
  for (int c = 1; c < 3; c++) begin
    int lock;
    tb_check(sy_timeouts_seen[c] > timeouts_before[c], $sformatf(
             "core %0d: the model saw no Sync receipt time-out in the outage", c));
    tb_check(sy_holdover_seen[c] != 0 && sy_holdover_expected[c] != 0, $sformatf(
             "core %0d: HOLDOVER read 1 at %0d probes, %0d probes expected it", c, sy_holdover_seen[c],
             sy_holdover_expected[c]));
    tb_check(sy_irq_holdover_seen[c] > irq_before[c], $sformatf(
             "core %0d: IRQ_STATUS SYNC_TIMEOUT not seen after the time-out in the outage", c));
    lock = sy_lock_intervals(c, sy_first_sync_after(c, up_fs), 1 << 30);
    $display("core %0d: locked %0d Syncs after the link came back", c, lock);
    if (lock > lock_worst) lock_worst = lock;
  end
  measure({"sync_receipt_timeout", syncs_arrive ? "_fu" : "", "_relock"}, real'(lock_worst), "intervals",
          real'(SyLockTarget));
  measure({"sync_time_error_receipt_timeout", syncs_arrive ? "_fu" : ""}, sy_worst_time_error(), "ns",
          SyTimeErrorTarget);
endtask

// The bridge's Master Syncs between the time its Sync receipt time-out has
// surely run out and its first result after the outage, while Slave Syncs
// still come. There must be none, and they must come back after it.
function automatic void sy_check_master_stop(input longint up_fs);
  longint last_before;
  longint first_after;
  longint from;
  int slave_syncs;
  int stopped;
  int resumed;
  last_before = -1;
  first_after = -1;
  foreach (sy_syncs[1][i]) begin
    sy_slave_t record;
    record = sy_syncs[1][i];
    if (!record.paired) continue;
    if (clock_model[1].edge_fs(record.follow_up_cycle) < up_fs) last_before = record.follow_up_cycle;
    else if (first_after < 0) first_after = record.follow_up_cycle;
  end
  tb_check(last_before >= 0 && first_after >= 0, "bridge: no result before or after the outage");
  if (last_before < 0 || first_after < 0) return;
  from = last_before + longint'(sy_servo_setup.sync_timeout + 1) * sy_interval_cycles + SyJobCycles;
  slave_syncs = 0;
  foreach (sy_syncs[1][i]) begin
    if (sy_syncs[1][i].release_cycle > from && sy_syncs[1][i].release_cycle < first_after) slave_syncs++;
  end
  stopped = 0;
  resumed = 0;
  foreach (msg_log[1][1][i]) begin
    if (!msg_log[1][1][i].is_type(MsgSync)) continue;
    if (msg_log[1][1][i].offer_cycle > from && msg_log[1][1][i].offer_cycle < first_after) stopped++;
    if (msg_log[1][1][i].offer_cycle > first_after) resumed++;
  end
  $display("bridge: %0d Slave Syncs and %0d Master Syncs from cycle %0d, where the time-out has run out, to the first result after the outage in cycle %0d; %0d Master Syncs after it",
           slave_syncs, stopped, from, first_after, resumed);
  tb_check(slave_syncs >= 3, $sformatf("bridge: only %0d Slave Syncs came during its Sync receipt time-out",
                                       slave_syncs));
  tb_check(stopped == 0, $sformatf("bridge: %0d Master Syncs sent during its Sync receipt time-out", stopped));
  tb_check(resumed >= 40, $sformatf("bridge: only %0d Master Syncs after the outage", resumed));
endfunction

// Scripted grandmaster on core 0's link toward an end station (core 1).
// Core 0's port is Passive and only runs peer delay, so the script's time
// is core 0's local time plus an offset that starts at the end station's
// own. At Sync step_at the script's time jumps by a step, and the next
// Sync follows its Follow_Up back to back: it is captured before the end
// station's step, and its result must be dropped.
task automatic sy_script_loop(input int unsigned syncs, input int unsigned step_at,
                              input sy_wide_t step);
  logic [15:0] seq_id;
  bit back_to_back;
  ts_frame arrived;
  seq_id = 16'd100;
  back_to_back = 1'b0;
  arrived = null;
  for (int unsigned k = 0; k < syncs; k++) begin
    ts_ptp_msg sync;
    ts_ptp_msg follow_up;
    sy_wide_t origin;
    if (!back_to_back) begin
      sync = sy_scripted_message(MsgSync, seq_id);
      sy_inject(1, 0, sync);
      sy_wait_arrival(1, 0, MsgSync, arrived);
    end
    back_to_back = 1'b0;
    if (arrived == null) begin
      tb_fail($sformatf("scripted Sync %0d did not arrive", seq_id));
      return;
    end
    if (k == 0) begin
      sy_reference_offset = sy_wide_t'(clock_model[1].local_at(arrived.send_fs)) -
          sy_wide_t'(clock_model[0].local_at(arrived.send_fs));
    end
    if (k == step_at) sy_reference_offset += step;
    origin = (sy_wide_t'(clock_model[0].local_at(arrived.send_fs)) + sy_reference_offset) >>> 16;
    follow_up = sy_scripted_message(MsgFollowUp, seq_id);
    follow_up.body_sec = 48'(origin / omp_ts_ref_pkg::UnitsPerSec);
    follow_up.body_ns = 32'((origin % omp_ts_ref_pkg::UnitsPerSec) / 65536);
    follow_up.correction = longint'(origin % 65536);
    sy_inject(1, 0, follow_up);
    seq_id++;
    if (k == step_at) begin
      sync = sy_scripted_message(MsgSync, seq_id);
      sy_inject(1, 0, sync);
      sy_wait_arrival(1, 0, MsgSync, arrived);
      back_to_back = 1'b1;
      continue;
    end
    wait_cycles(0, sy_interval_cycles - 200);
  end
endtask

function automatic ts_ptp_msg sy_scripted_message(input omp_ts_msg_e kind, input logic [15:0] seq_id);
  ts_ptp_msg message;
  message = new();
  message.set_type(kind);
  message.src_mac = 48'h02_00_5E_AA_00_03;
  message.source_clock = SyScriptedClock;
  message.source_port = SyScriptedPort;
  message.seq_id = seq_id;
  message.log_interval = 8'(sy_log);
  return message;
endfunction

task automatic sy_step_open_sync_test();
  bit ready;
  int unsigned syncs;
  int unsigned step_at;
  sy_wide_t step;
  longint step_fs;
  int lock;
  int from;
  sy_slave_t stepped;
  sy_reset_state();
  sy_log = -16;
  sy_pd_log = -16;
  num_cores = 2;
  sy_default_ppm(60.0, -80.0, 0.0);
  set_all_speeds(Speed10G);
  sy_servo_setup = sy_default_servo(sy_log);
  sy_set_role(0, 0, RolePassive);
  sy_set_role(1, 0, RoleSlave);
  sy_join(0, 0, 1, 0, sy_random_delay_fs());
  syncs = sy_intervals(72);
  step_at = 30;
  step = sy_wide_t'(10 * sy_servo_setup.step_thresh_ns) <<< 32;
  sy_bring_up();
  sy_wait_peer_delay(ready);
  if (ready) begin
    fork
      begin
        wait_cycles(0, longint'(step_at) * sy_interval_cycles);
        step_fs = now_fs();
        sy_disturb(step_fs, step_fs + longint'(SyLockTarget + 4) * sy_interval_cycles * NominalPeriodFs);
      end
    join_none
    sy_script_loop(syncs, step_at, step);
  end
  sy_finish();
  if (!ready) return;
  stepped = null;
  for (int i = 0; i < sy_taken[1].size(); i++) begin
    if (sy_taken[1][i].stepped && sy_taken[1][i].follow_up.seq_id == 16'(100 + step_at)) stepped = sy_taken[1][i];
  end
  tb_check(stepped != null, "the Sync that carried the grandmaster's step did not step the end station");
  tb_check(sy_servo[1].steps == 1, $sformatf("%0d steps, expected 1", sy_servo[1].steps));
  tb_check(sy_servo[1].stale == 1, $sformatf("%0d stale results, expected 1", sy_servo[1].stale));
  if (stepped == null) return;
  from = stepped.index + 1;
  tb_check(from < sy_syncs[1].size() && sy_syncs[1][from].stale, "the Sync behind the step's Follow_Up was not dropped");
  lock = sy_lock_intervals(1, from + 1, 1 << 30);
  $display("end station: locked %0d Syncs after the Sync behind the step", lock);
  measure("sync_step_open_sync_relock", real'(lock), "intervals", real'(SyLockTarget));
  measure("sync_step_open_sync_stale", real'(sy_servo[1].stale), "results", 1.0);
endtask

// Messages and jobs that the model finds missing at the end of a test, on
// every port: peer delay exchanges that never completed, Master Syncs
// without a Follow_Up, Slave Syncs without a result and every Sync unit
// counter, as the model has it and as last read. The last exchange or Sync
// of a port may still be open.
function automatic int unsigned sy_lost_messages();
  int unsigned lost;
  lost = sy_pd_errors + sy_message_errors;
  for (int c = 0; c < num_cores; c++) begin
    int unsigned unpaired;
    int unsigned follow_up_jobs;
    int unsigned exchanges;
    unpaired = 0;
    follow_up_jobs = 0;
    exchanges = 0;
    for (int p = 0; p < NumPorts; p++) begin
      sy_pd_t pd;
      int unsigned syncs;
      int unsigned follow_ups;
      if (!sy_port_on[c][p]) continue;
      pd = sy_pd[c][p];
      exchanges += pd.exchanges_done;
      if (pd.exchanges_done + 1 < pd.exchanges_started) lost += pd.exchanges_started - pd.exchanges_done - 1;
      lost += pd.lost_high;
      syncs = 0;
      follow_ups = 0;
      foreach (msg_log[c][p][i]) begin
        if (msg_log[c][p][i].is_type(MsgSync)) syncs++;
        if (msg_log[c][p][i].is_type(MsgFollowUp)) follow_ups++;
      end
      follow_up_jobs += follow_ups;
      if (syncs > follow_ups + 1) lost += syncs - follow_ups - 1;
      for (int k = 0; k < SyNumCounters; k++) begin
        lost += (sy_cnt_low[c][p][k] > sy_cnt_high[c][p][k]) ? sy_cnt_low[c][p][k] : sy_cnt_high[c][p][k];
        lost += sy_counters_seen[c][p][k];
      end
    end
    for (int i = 0; i + 1 < sy_syncs[c].size(); i++) if (!sy_syncs[c][i].paired) unpaired++;
    lost += unpaired + sy_results_missed[c];
    if (sy_servo[c] != null) lost += sy_servo[c].stale;
    $display("core %0d: %0d peer delay exchanges complete, %0d Sync receipt jobs, %0d Follow_Ups sent, %0d Slave Syncs without a result",
             c, exchanges, sy_taken[c].size(), follow_up_jobs, unpaired);
  end
  return lost;
endfunction

// A bridge with eight ports: Slave port 0 toward the grandmaster, Master
// ports 1 to 7 toward an end station whose port 0 is Slave and the others
// Passive. The links to the end station spread the ends of the bridge's
// peer delay exchanges over the time its Follow_Up jobs run.
task automatic sy_eight_ports_test();
  bit ready;
  int unsigned intervals;
  if (NumPorts != 8) begin
    tb_fail($sformatf("sync_eight_ports_fu needs the testbench built with TS_TB_PORTS=8, it has %0d ports",
                      NumPorts));
    return;
  end
  sy_reset_state();
  sy_log = -16;
  sy_pd_log = -16;
  num_cores = 3;
  sy_default_ppm(60.0, -80.0, 100.0);
  set_all_speeds(Speed10G);
  sy_servo_setup = sy_default_servo(sy_log);
  intervals = sy_intervals(40);
  sy_set_role(0, 0, RoleMaster);
  sy_set_role(1, 0, RoleSlave);
  sy_join(0, 0, 1, 0, 800_000_000);
  for (int p = 1; p < 8; p++) begin
    longint delay;
    delay = longint'(250 + 100 * (p - 1)) * FsPerNs + longint'($urandom_range(0, 50_000)) * 1000;
    sy_set_role(1, p, RoleMaster);
    sy_set_role(2, p - 1, (p == 1) ? RoleSlave : RolePassive);
    sy_join(1, p, 2, p - 1, delay);
  end
  sy_bring_up();
  sy_wait_peer_delay(ready);
  if (ready) begin
    sy_start_grandmaster(0, sy_gm_start_time());
    sy_run(intervals);
  end
  sy_finish();
  if (!ready) return;
  tb_check(sy_follow_ups >= 8 * (intervals - 8), $sformatf(
           "only %0d Follow_Ups timed in %0d intervals", sy_follow_ups, intervals));
  tb_check(sy_pd_checked != 0 && sy_messages_checked != 0, "no message checked");
  measure("sync_eight_ports_lost", real'(sy_lost_messages()), "messages or jobs", 0.0);
  measure("sync_eight_ports_follow_up_latency", real'(sy_follow_up_latency_max), "cycles",
          real'(SyFollowUpTarget));
  measure("sync_eight_ports_master_sync_latency", real'(sy_master_sync_latency_max), "cycles",
          real'(SyMasterSyncTarget));
endtask
