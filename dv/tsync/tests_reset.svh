// Reset tests
task automatic run_reset_test(input string name, output bit found);
  found = 1'b1;
  if (test_name_is(name, "ts_reset_time_in_core_reset")) reset_time_in_core_test();
  else if (test_name_is(name, "ts_reset_core_in_time_reset")) reset_core_in_time_test();
  else if (test_name_is(name, "ts_reset_core_sync")) reset_core_sync_test();
  else if (test_name_is(name, "ts_reset_inc_race")) reset_inc_race_test(1'b0);
  else if (test_name_is(name, "ts_reset_trim_race")) reset_inc_race_test(1'b1);
  else if (test_name_is(name, "ts_reset_step_race")) reset_step_race_test();
  else if (test_name_is(name, "ts_reset_time_sync")) reset_time_sync_test();
  else if (test_name_is(name, "ts_reset_core")) reset_core_test();
  else if (test_name_is(name, "ts_reset_time_edge")) reset_time_edge_test();
  else if (test_name_is(name, "ts_reset_time")) reset_time_test();
  else if (test_name_is(name, "ts_reset_first_access")) reset_first_access_test();
  else if (test_name_is(name, "ts_reset_rate_job")) reset_rate_job_test();
  else found = 1'b0;
endtask

localparam int ResetLogInterval = -16;

// Two cores at 10 Gb/s with peer delay running under traffic
task automatic reset_bring_up();
  set_all_speeds(Speed10G);
  if (!$test$plusargs("BACKPRESSURE=")) set_all_backpressure(30);
  if (!$test$plusargs("BG_LOAD=")) set_all_background(10);
  harness_default_links();
  harness_start();
  configure_all(ResetLogInterval);
endtask

task automatic reconfigure(input int c);
  configure_core(c);
  for (int p = 0; p < NumPorts; p++) configure_port(c, p, RoleMaster, ResetLogInterval);
endtask

// Write then read back a register with the write's setup phase in the first
// cycle in which the core is out of reset. Both transfers must take exactly
// two wait states.
task automatic first_access_after_core_reset(input int c, input longint release_cycle,
                                             input logic [15:0] addr);
  logic [31:0] value;
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  value = (addr == RegSetNs) ? $urandom_range(0, 999_999_999) : $urandom;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_until_edge(c, release_cycle + 2);
  tb_check(edge_count[c] == release_cycle + 2, $sformatf(
           "core %0d: first access set up in cycle %0d, reset released in cycle %0d", c,
           edge_count[c], release_cycle));
  apb_access_from(c, 1'b1, addr, value, rdata, slverr, wait_states);
  tb_check(!slverr, $sformatf("core %0d: first write after reset to 0x%03h answered PSLVERR", c, addr));
  tb_check(wait_states == 2, $sformatf("core %0d: first write after reset took %0d wait states", c,
                                       wait_states));
  wait_edge(c);
  apb_access_from(c, 1'b0, addr, 32'd0, rdata, slverr, wait_states);
  tb_check(!slverr && rdata === value, $sformatf(
           "core %0d: read back of 0x%03h after reset gave 0x%08h (PSLVERR %0b), written 0x%08h",
           c, addr, rdata, slverr, value));
  tb_check(wait_states == 2, $sformatf("core %0d: read back after reset took %0d wait states", c,
                                       wait_states));
  apb_busy[c] = 1'b0;
endtask

// TIME_CAPTURE whose setup phase is in the cycle that the last edge started.
// The capture is of the edge that ends the first access cycle.
task automatic capture_from(input int c, output logic slverr, output longint captured_edge);
  logic [31:0] rdata;
  int unsigned wait_states;
  captured_edge = edge_count[c] + 2;
  apb_access_from(c, 1'b1, RegTimeCapture, 32'd1, rdata, slverr, wait_states);
endtask

task automatic capture_now(input int c);
  logic slverr;
  longint captured_edge;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  capture_from(c, slverr, captured_edge);
  apb_busy[c] = 1'b0;
  tb_check(!slverr, $sformatf("core %0d: TIME_CAPTURE answered PSLVERR", c));
  if (!slverr) check_capture(c, captured_edge);
endtask

task automatic check_capture(input int c, input longint edge_index);
  ts_fine_t expected;
  omp_time_t whole;
  logic [31:0] sec_hi;
  logic [31:0] sec_lo;
  logic [31:0] ns;
  logic [31:0] frac;
  logic [31:0] steps;
  expected = clock_model[c].time_at_edge(edge_index);
  whole = fine_to_time(expected);
  reg_read(c, RegCapLocalSecHi, sec_hi);
  reg_read(c, RegCapLocalSecLo, sec_lo);
  reg_read(c, RegCapLocalNs, ns);
  reg_read(c, RegCapLocalFrac, frac);
  tb_check({sec_hi[15:0], sec_lo} == whole.sec && ns == whole.ns && frac == {16'd0, expected[31:16]},
           $sformatf("core %0d: local capture of edge %0d is %0d.%09d+%04h, expected %0d.%09d+%04h",
                     c, edge_index, {sec_hi[15:0], sec_lo}, ns, frac[15:0], whole.sec, whole.ns,
                     expected[31:16]));
  reg_read(c, RegCapSyncSecHi, sec_hi);
  reg_read(c, RegCapSyncSecLo, sec_lo);
  reg_read(c, RegCapSyncNs, ns);
  reg_read(c, RegCapSyncFrac, frac);
  tb_check({sec_hi[15:0], sec_lo} == whole.sec && ns == whole.ns && frac == {16'd0, expected[31:16]},
           $sformatf("core %0d: synchronized capture of edge %0d is %0d.%09d+%04h, expected %0d.%09d+%04h",
                     c, edge_index, {sec_hi[15:0], sec_lo}, ns, frac[15:0], whole.sec, whole.ns,
                     expected[31:16]));
  reg_read(c, RegCapSteps, steps);
  tb_check(steps == 0, $sformatf("core %0d: CAP_STEPS is %0d", c, steps));
endtask

// sequenceIds of the Pdelay_Req frames that the core gave a port from a
// cycle on, in order
function automatic void request_sequence(input int c, input int p, input longint from_cycle,
                                         ref logic [15:0] ids[$]);
  ids.delete();
  for (int i = 0; i < msg_log[c][p].size(); i++) begin
    if (msg_log[c][p][i].is_type(MsgPdelayReq) && !msg_log[c][p][i].cut &&
        msg_log[c][p][i].take_cycle >= from_cycle) begin
      ids.push_back(msg_log[c][p][i].ptp.seq_id);
    end
  end
endfunction

// Follow-ups that a port received for its own requests after a time
function automatic int unsigned own_follow_ups(input int c, input int p, input longint from_fs);
  int unsigned count;
  count = 0;
  for (int i = 0; i < rx_frames[c][p].size(); i++) begin
    ts_frame frame;
    frame = rx_frames[c][p][i];
    if (frame.is_type(MsgPdelayRespFollowUp) && frame.fcs_ok && frame.medium_fs >= from_fs &&
        frame.ptp.requesting_clock == core_clock_id(c) &&
        frame.ptp.requesting_port == 16'(p + 1)) begin
      count++;
    end
  end
  return count;
endfunction

// Stamps of every port of every core in a window
task automatic audit_all(input longint from_fs, input longint to_fs, input string what);
  ts_stamp_audit_t total;
  total = '{default: 0};
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      ts_stamp_audit_t audit;
      audit = '{default: 0};
      audit_responder_stamps(c, p, from_fs, to_fs, audit);
      audit_add(total, audit);
    end
  end
  $display("%s: %0d t2 (worst %0.6f ns), %0d t3 (worst %0.6f ns)", what, total.rx_count,
           total.rx_worst_ns, total.tx_count, total.tx_worst_ns);
  tb_check(total.rx_count != 0 && total.tx_count != 0, $sformatf("%s: no stamp checked", what));
endtask

// Waits for a frame of the core's message stream to be half taken, so that a
// reset cuts it
task automatic wait_frame_in_progress(input int c, input longint timeout_fs, output int port);
  port = -1;
  while (now_fs() < timeout_fs) begin
    wait_edge(c);
    for (int p = 0; p < NumPorts; p++) begin
      if (msg_open[c][p] && msg_current[c][p] != null && msg_current[c][p].bytes.size() >= 8) begin
        port = p;
        return;
      end
    end
  end
endtask

// Reset on rst_n alone in mid-traffic, with a frame of the core cut
task automatic reset_core_test();
  int victim;
  int cut_port;
  int unsigned hold;
  longint reset_fs;
  longint release_cycle;
  longint resume_fs;
  longint interval_fs;
  logic [31:0] status;

  victim = 0;
  interval_fs = pdelay_interval_fs(ResetLogInterval);
  reset_bring_up();
  wait_us(4.0 * real'(interval_fs) / 1.0e9);
  tb_check(own_follow_ups(victim, 0, 0) != 0, "no exchange completed before the reset");

  wait_frame_in_progress(victim, now_fs() + 4 * interval_fs, cut_port);
  tb_check(cut_port >= 0, "no message frame was in progress to be cut");
  assert_reset(victim, 1'b1, 1'b0);
  reset_fs = now_fs();
  hold = $urandom_range(3, 20);
  $display("rst_n of core %0d low in cycle %0d for %0d cycles, frame on port %0d cut", victim,
           edge_count[victim], hold, cut_port);
  wait_cycles(victim, hold);
  release_reset(victim, 1'b1, 1'b0, release_cycle);

  first_access_after_core_reset(victim, release_cycle, RegClockIdLo);

  // Reset values, and the clock unit's registers as it holds them
  reg_expect(victim, RegId, IdValue, "ID");
  reg_expect(victim, RegCtrl, CtrlReset, "CTRL");
  reg_expect(victim, RegClockIdHi, 32'd0, "CLOCK_ID_HI");
  reg_expect(victim, RegPdCtrl, 32'h430 + 32'(CoreCfg.window_depth), "PD_CTRL");
  reg_expect(victim, RegPdDelayThresh, PdDelayThreshReset, "PD_DELAY_THRESH");
  reg_expect(victim, RegLocalIncFrac, LocalIncReset[31:0], "LOCAL_INC_FRAC");
  reg_expect(victim, RegLocalIncNs, {28'd0, LocalIncReset[35:32]}, "LOCAL_INC_NS");
  for (int p = 0; p < NumPorts; p++) begin
    reg_expect(victim, port_addr(p, PortCtrl), PortCtrlReset, $sformatf("port %0d PORT_CTRL", p));
    reg_expect(victim, port_addr(p, PortPdStatus), 32'd0, $sformatf("port %0d PD_STATUS", p));
  end
  capture_now(victim);

  reconfigure(victim);
  resume_fs = now_fs();
  wait_us(6.0 * real'(interval_fs) / 1.0e9);

  // The cut frame went out with /E/, and every stream started again
  if (cut_port >= 0) begin
    int unsigned ended;
    ended = 0;
    for (int i = 0; i < tx_frames[victim][cut_port].size(); i++) begin
      if (tx_frames[victim][cut_port][i].error_end && tx_frames[victim][cut_port][i].medium_fs > reset_fs) ended++;
    end
    tb_check(msg_cut_frames[victim][cut_port] == 1 && ended == 1, $sformatf(
             "port %0d: %0d frames cut by the reset, %0d ended with /E/ on the wire, expected 1",
             cut_port, msg_cut_frames[victim][cut_port], ended));
  end
  for (int p = 0; p < NumPorts; p++) begin
    logic [15:0] ids[$];
    tb_check(msg_first_offer_after_reset[victim][p] >= 0, $sformatf(
             "port %0d: no frame offered after the reset", p));

    // Peer delay resumes from the first sequenceId
    request_sequence(victim, p, release_cycle + 2, ids);
    tb_check(ids.size() >= 3, $sformatf("port %0d: %0d Pdelay_Req after the reset", p, ids.size()));
    foreach (ids[i]) begin
      tb_check(ids[i] == 16'(PdelaySeqStart + i), $sformatf(
               "port %0d: Pdelay_Req %0d after the reset has sequenceId %0d, expected %0d", p, i,
               ids[i], 16'(PdelaySeqStart + i)));
    end
    tb_check(own_follow_ups(victim, p, resume_fs) >= 2, $sformatf(
             "port %0d: %0d follow-ups to its own requests after the reset", p,
             own_follow_ups(victim, p, resume_fs)));
    reg_read(victim, port_addr(p, PortPdStatus), status);
    tb_check(status[0] && status[2], $sformatf(
             "port %0d: PD_STATUS 0x%08h after the reset, expected asCapable and a delay", p, status));
  end
  audit_all(resume_fs, now_fs(), "after the reset");
  audit_all(0, reset_fs, "before the reset");
  tb_check(reset_cycles_checked[victim] >= hold, $sformatf("%0d reset cycles checked",
                                                           reset_cycles_checked[victim]));
  tb_check(ptp_checks[victim] != 0 && ptp_errors[victim] == 0, "ptp_time_o of the reset core");
endtask

// Reset on time_rst_n alone in mid-traffic: both clocks restart from 0, the
// rest runs on
task automatic reset_time_test();
  int victim;
  int unsigned hold;
  longint reset_fs;
  longint release_cycle;
  longint release_fs;
  longint interval_fs;
  logic [31:0] rdata;
  logic slverr;
  logic [15:0] ids[$];
  longint captured_edge;

  victim = 0;
  interval_fs = pdelay_interval_fs(ResetLogInterval);
  reset_bring_up();
  wait_us(4.0 * real'(interval_fs) / 1.0e9);
  tb_check(own_follow_ups(victim, 0, 0) != 0, "no exchange completed before the reset");
  capture_now(victim);

  assert_reset(victim, 1'b0, 1'b1);
  reset_fs = now_fs();
  hold = $urandom_range(40, 80);
  $display("time_rst_n of core %0d low in cycle %0d for at least %0d cycles", victim,
           edge_count[victim], hold);

  // Clock registers refuse, the others answer
  apb_read(victim, RegLocalIncFrac, rdata, slverr);
  tb_check(slverr === 1'b1, "LOCAL_INC_FRAC read in the clock unit's reset gave no PSLVERR");
  apb_access(victim, 1'b1, RegTimeCapture, 32'd1, rdata, slverr);
  tb_check(slverr === 1'b1, "TIME_CAPTURE write in the clock unit's reset gave no PSLVERR");
  reg_expect(victim, RegCtrl, {13'd0, cfg_ptp_tc[victim], cfg_domain[victim], 8'd0}, "CTRL");
  wait_cycles(victim, hold);
  release_reset(victim, 1'b0, 1'b1, release_cycle);
  release_fs = now_fs();

  // A capture whose first access cycle is the first one out of reset sees
  // the clock one increment after zero
  while (apb_busy[victim]) wait_edge(victim);
  apb_busy[victim] = 1'b1;
  wait_until_edge(victim, release_cycle + 1);
  capture_from(victim, slverr, captured_edge);
  apb_busy[victim] = 1'b0;
  tb_check(!slverr, "TIME_CAPTURE in the first cycle after the clock unit's reset answered PSLVERR");
  if (!slverr) check_capture(victim, captured_edge);
  capture_now(victim);

  // The rest ran on
  for (int p = 0; p < NumPorts; p++) begin
    reg_expect(victim, port_addr(p, PortCtrl),
               port_ctrl_value(RoleMaster, port_speed[victim][p], ResetLogInterval),
               $sformatf("port %0d PORT_CTRL", p));
  end
  wait_us(6.0 * real'(interval_fs) / 1.0e9);
  capture_now(victim);

  // Requests go on with the next sequenceId, responses with new stamps
  for (int p = 0; p < NumPorts; p++) begin
    int unsigned after;
    request_sequence(victim, p, 0, ids);
    after = 0;
    foreach (ids[i]) begin
      if (i == 0) continue;
      tb_check(ids[i] == 16'(ids[i-1] + 1), $sformatf(
               "port %0d: Pdelay_Req sequenceId %0d follows %0d", p, ids[i], ids[i-1]));
    end
    request_sequence(victim, p, release_cycle + 2, ids);
    tb_check(ids.size() >= 3, $sformatf("port %0d: %0d Pdelay_Req after the reset", p, ids.size()));
    tb_check(count_frames(tx_frames[victim][p], MsgPdelayRespFollowUp, release_fs) >= 3, $sformatf(
             "port %0d: too few Pdelay_Resp_Follow_Up after the reset", p));
  end
  audit_all(release_fs + 1_000_000_000, now_fs(), "after the reset");
  audit_all(0, reset_fs, "before the reset");
  tb_check(ptp_checks[victim] != 0 && ptp_errors[victim] == 0, "ptp_time_o of the reset core");
endtask

// APB access at the exact edges of both resets, several times on each core
task automatic reset_first_access_test();
  longint release_cycle;
  logic [31:0] rdata;
  logic [31:0] value;
  logic slverr;
  int unsigned wait_states;
  longint captured_edge;

  reset_bring_up();
  wait_us(30.0);

  // rst_n: the first cycle out of reset takes a write
  for (int i = 0; i < 4; i++) begin
    int c;
    c = i % num_cores;
    assert_reset(c, 1'b1, 1'b0);
    wait_cycles(c, $urandom_range(1, 12));
    release_reset(c, 1'b1, 1'b0, release_cycle);
    first_access_after_core_reset(c, release_cycle, (i < 2) ? RegClockIdLo : RegPdDelayThresh);
    reg_expect(c, RegLocalIncFrac, LocalIncReset[31:0], "LOCAL_INC_FRAC after rst_n");
    capture_now(c);
    reconfigure(c);
  end

  // time_rst_n: an access whose first access cycle is still in reset is
  // refused, one a cycle later is taken
  for (int i = 0; i < 4; i++) begin
    int c;
    c = i % num_cores;
    while (apb_busy[c]) wait_edge(c);
    apb_busy[c] = 1'b1;
    assert_reset(c, 1'b0, 1'b1);
    wait_cycles(c, $urandom_range(1, 12));
    value = $urandom_range(0, 999_999_999);
    if (i % 2 == 0) begin
      // Setup in cycle m, release at the falling edge of m
      wait_edge(c);
      fork
        apb_access_from(c, 1'b1, RegSetNs, value, rdata, slverr, wait_states);
        release_reset(c, 1'b0, 1'b1, release_cycle);
      join
      tb_check(slverr === 1'b1, $sformatf(
               "core %0d: SET_NS write with its first access cycle in the clock unit's reset gave no PSLVERR", c));
      wait_edge(c);
      apb_access_from(c, 1'b0, RegSetNs, 32'd0, rdata, slverr, wait_states);
      tb_check(!slverr && rdata != value, $sformatf(
               "core %0d: SET_NS reads 0x%08h (PSLVERR %0b) after a refused write of 0x%08h", c,
               rdata, slverr, value));
    end else begin
      // Setup in cycle m + 1, first access cycle m + 2
      release_reset(c, 1'b0, 1'b1, release_cycle);
      wait_until_edge(c, release_cycle + 1);
      apb_access_from(c, 1'b1, RegSetNs, value, rdata, slverr, wait_states);
      tb_check(!slverr && wait_states == 2, $sformatf(
               "core %0d: SET_NS write in the first cycle after the clock unit's reset: PSLVERR %0b, %0d wait states",
               c, slverr, wait_states));
      wait_edge(c);
      apb_access_from(c, 1'b0, RegSetNs, 32'd0, rdata, slverr, wait_states);
      tb_check(!slverr && rdata == value, $sformatf(
               "core %0d: SET_NS reads 0x%08h (PSLVERR %0b), written 0x%08h", c, rdata, slverr,
               value));
      wait_edge(c);
      capture_from(c, slverr, captured_edge);
      tb_check(!slverr, $sformatf("core %0d: TIME_CAPTURE after the clock unit's reset answered PSLVERR", c));
    end
    apb_busy[c] = 1'b0;
    if (i % 2 == 1 && !slverr) check_capture(c, captured_edge);
  end

  // Both at once. Each reset is taken in on its own, so with both falling in
  // cycle m the clock unit counts on in m and m + 1 and reads zero from
  // m + 2, and the core's release decides the first access.
  for (int c = 0; c < num_cores; c++) begin
    longint fall_cycle;
    omp_time_t time_next;
    omp_time_t time_after;
    assert_reset(c, 1'b1, 1'b1);
    fall_cycle = edge_count[c];
    fork
      begin
        wait_cycles(c, $urandom_range(1, 12));
        release_reset(c, 1'b1, 1'b1, release_cycle);
      end
      begin
        wait_until_edge(c, fall_cycle + 1);
        #0.001;
        time_next = ptp_time[c];
        wait_until_edge(c, fall_cycle + 2);
        #0.001;
        time_after = ptp_time[c];
      end
    join
    tb_check(time_next !== '0 && time_after === '0, $sformatf(
             "core %0d: both resets fell in cycle %0d, ptp_time_o %0d.%09d in m + 1 and %0d.%09d in m + 2, expected counting then zero",
             c, fall_cycle, time_next.sec, time_next.ns, time_after.sec, time_after.ns));
    first_access_after_core_reset(c, release_cycle, RegSetNs);
    capture_now(c);
    reconfigure(c);
  end

  wait_us(40.0);
  for (int c = 0; c < num_cores; c++) begin
    capture_now(c);
    tb_check(ptp_checks[c] != 0 && ptp_errors[c] == 0, $sformatf("ptp_time_o of core %0d", c));
  end
endtask

// Resets of a bridge whose servo is locked to a grandmaster

// Servo words, at reset
localparam logic [15:0] ResetServoKp = 16'h0A0;
localparam logic [15:0] ResetServoStatus = 16'h0B8;
localparam logic [15:0] ResetServoSteps = 16'h0CC;
localparam logic [15:0] ResetServoStale = 16'h0D0;
localparam int unsigned ResetAllCounters = 27;

function automatic logic [31:0] reset_servo_value(input logic [15:0] addr);
  case (addr)
    16'h0A0: return ServoKpDefault;
    16'h0A4: return ServoKiDefault;
    16'h0A8: return StepThreshDefault;
    16'h0AC: return 32'd65536;
    16'h0B0: return 32'd262144;
    16'h0B4: return 32'd3;
    16'h0B8: return 32'h2;
    default: return 32'd0;
  endcase
endfunction

// ptp_time_o of every cycle moves on by one or two whole nanoseconds
bit reset_watch_on;
int unsigned reset_watch_cycles;
int unsigned reset_watch_jumps;

task automatic reset_watch_continuity(input int c);
  omp_time_t last;
  bit have;
  have = 1'b0;
  while (reset_watch_on) begin
    wait_edge(c);
    if (have) begin
      longint delta;
      delta = (longint'(ptp_time[c].sec) - longint'(last.sec)) * 1_000_000_000 +
          longint'(ptp_time[c].ns) - longint'(last.ns);
      reset_watch_cycles++;
      if (delta < 1 || delta > 2) begin
        reset_watch_jumps++;
        if (reset_watch_jumps <= ReportLimit) begin
          tb_fail($sformatf("core %0d cycle %0d: ptp_time_o moved from %0d.%09d to %0d.%09d", c,
                            edge_count[c] - 1, last.sec, last.ns, ptp_time[c].sec, ptp_time[c].ns));
        end
      end
    end
    last = ptp_time[c];
    have = 1'b1;
  end
endtask

// The clock unit's registers: LOCAL_INC_FRAC, LOCAL_INC_NS, SYNC_INC_FRAC,
// SYNC_INC_NS, RATE_LO, RATE_HI and STEP_COUNT
task automatic reset_read_clock(input int c, output logic [31:0] values[7]);
  for (int i = 0; i < 6; i++) reg_read(c, RegLocalIncFrac + 16'(4 * i), values[i]);
  reg_read(c, RegStepCount, values[6]);
endtask

// The synchronized increment in force is the local one times 1 + y
function automatic void reset_check_increments(input int c, input logic [31:0] values[7],
                                               input string when);
  logic signed [79:0] local_inc;
  logic signed [79:0] rate;
  logic signed [79:0] expected;
  logic [35:0] seen;
  local_inc = 80'({values[1][3:0], values[0]});
  rate = 80'(signed'({values[5][7:0], values[4]}));
  expected = local_inc + ((local_inc * rate) >>> 41);
  seen = {values[3][3:0], values[2]};
  $display("core %0d %s: LOCAL_INC 0x%09h, RATE %0d (%0.4f ppm), SYNC_INC 0x%09h", c, when,
           local_inc[35:0], rate, real'(rate) / 2.0 ** 41 * 1.0e6, seen);
  tb_check(36'(expected) == seen && values[3][31:4] == 0 && values[1][31:4] == 0 && values[5][31:8] == 0,
           $sformatf("core %0d %s: SYNC_INC 0x%09h, expected 0x%09h from LOCAL_INC and RATE", c, when,
                     seen, 36'(expected)));
  tb_check(rate != 0, $sformatf("core %0d %s: RATE is zero with the servo locked", c, when));
endfunction

// TIME_CAPTURE, giving the captured edge and the synchronized time in 2^-16 ns
task automatic reset_capture_sync(input int c, output longint captured_edge, output logic [127:0] units,
                                  output logic [7:0] steps);
  logic slverr;
  logic [31:0] words[5];
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  capture_from(c, slverr, captured_edge);
  apb_busy[c] = 1'b0;
  tb_check(!slverr, $sformatf("core %0d: TIME_CAPTURE answered PSLVERR", c));
  for (int i = 0; i < 5; i++) reg_read(c, RegCapSyncSecHi + 16'(4 * i), words[i]);
  units = ((128'({words[0][15:0], words[1]}) * 128'd1_000_000_000) + 128'(words[2][29:0])) * 128'd65536 +
      128'(words[3][15:0]);
  steps = words[4][7:0];
endtask

// rst_n of the bridge in mid-traffic with its servo locked. The clock unit
// keeps its increments and rate, so ptp_time_o runs on; the streams restart
// with a first word, and the servo locks again without a step.
task automatic reset_core_sync_test();
  int cut_port;
  int unsigned hold;
  longint reset_fs;
  longint reset_cycle;
  longint release_cycle;
  longint edge_before;
  longint edge_after;
  logic [127:0] time_before;
  logic [127:0] time_after;
  logic [127:0] expected;
  logic [7:0] steps_before;
  logic [7:0] steps_after;
  logic [31:0] clock_before[7];
  logic [31:0] clock_after[7];
  ts_frame follow_up;
  ts_frame next_follow_up;
  string names[7];

  names = '{"LOCAL_INC_FRAC", "LOCAL_INC_NS", "SYNC_INC_FRAC", "SYNC_INC_NS", "RATE_LO", "RATE_HI",
            "STEP_COUNT"};
  err_chain_bring_up(RoleSlave, RoleMaster, -16);
  reset_watch_on = 1'b1;
  fork
    reset_watch_continuity(1);
  join_none

  // After a result has loaded its rate, and well before the next one
  err_wait_from_master(0, MsgFollowUp, follow_up);
  wait_cycles(1, 300);
  reset_read_clock(1, clock_before);
  reset_check_increments(1, clock_before, "before the reset");
  reset_capture_sync(1, edge_before, time_before, steps_before);
  wait_frame_in_progress(1, now_fs() + pdelay_interval_fs(-16) * 11 / 10, cut_port);
  tb_check(cut_port >= 0, "no message frame of core 1 was in progress to be cut");
  assert_reset(1, 1'b1, 1'b0);
  reset_fs = now_fs();
  reset_cycle = edge_count[1];
  hold = $urandom_range(3, 20);
  $display("rst_n of core 1 low in cycle %0d for %0d cycles, frame on port %0d cut", edge_count[1], hold,
           cut_port);
  wait_cycles(1, hold);
  release_reset(1, 1'b1, 1'b0, release_cycle);
  first_access_after_core_reset(1, release_cycle, RegClockIdLo);

  // The clock unit as it was, and its time on at the same increment
  reset_read_clock(1, clock_after);
  foreach (names[i]) begin
    tb_check(clock_after[i] == clock_before[i], $sformatf("core 1: %s 0x%08h after rst_n, 0x%08h before",
                                                          names[i], clock_after[i], clock_before[i]));
  end
  reset_check_increments(1, clock_after, "after the reset");
  reset_capture_sync(1, edge_after, time_after, steps_after);
  expected = time_before + ((128'(edge_after - edge_before) * 128'({clock_before[3][3:0], clock_before[2]})) >> 16);
  tb_check(steps_after == steps_before && (time_after == expected || time_after == expected + 1 ||
                                           time_after + 1 == expected), $sformatf(
           "core 1: synchronized capture %0d edges after the one before the reset is off by %0d units of 2^-16 ns, step count %0d then %0d",
           edge_after - edge_before, $signed(time_after - expected), steps_before, steps_after));

  // Everything else at its reset value
  for (logic [15:0] addr = ResetServoKp; addr <= ResetServoStale; addr += 4) begin
    reg_expect(1, addr, reset_servo_value(addr), "a servo word after rst_n");
  end
  reg_expect(1, RegCtrl, CtrlReset, "CTRL after rst_n");
  reg_expect(1, RegSyncCtrl, SyncCtrlReset, "SYNC_CTRL after rst_n");
  reg_expect(1, RegIrqStatus, 32'd0, "IRQ_STATUS after rst_n");
  reg_expect(1, RegIrqEnable, 32'd0, "IRQ_ENABLE after rst_n");
  for (int p = 0; p < NumPorts; p++) begin
    reg_expect(1, port_addr(p, PortCtrl), PortCtrlReset, $sformatf("port %0d PORT_CTRL after rst_n", p));
    reg_expect(1, port_addr(p, PortPdStatus), 32'd0, $sformatf("port %0d PD_STATUS after rst_n", p));
    for (int k = 0; k < ResetAllCounters; k++) begin
      reg_expect(1, port_addr(p, PortCounters + 16'(4 * k)), 32'd0,
                 $sformatf("port %0d counter %0d after rst_n", p, k));
    end
  end

  // Configured again, it locks without a step
  err_chain_configure(1);
  err_expect_relock(0, "the reset on rst_n");
  err_wait_ticks(4.0);
  reg_expect(1, ResetServoSteps, 32'd0, "SERVO_STEPS after the relock");
  reg_expect(1, RegStepCount, clock_before[6], "STEP_COUNT after the relock");
  reset_watch_on = 1'b0;
  wait_cycles(1, 2);

  // The rate read before the reset was still in force when it came: the
  // next result had not been given
  next_follow_up = null;
  for (int i = 0; i < rx_frames[1][0].size(); i++) begin
    if (next_follow_up == null && rx_frames[1][0][i].is_type(MsgFollowUp) &&
        rx_frames[1][0][i].end_cycle > follow_up.end_cycle) begin
      next_follow_up = rx_frames[1][0][i];
    end
  end
  tb_check(next_follow_up == null || next_follow_up.end_cycle + RxReleaseCycles > reset_cycle, $sformatf(
           "core 1: the reset in cycle %0d came after the next Follow_Up's record", reset_cycle));

  // The cut frame went out with /E/, and every stream started again
  begin
    int unsigned ended;
    ended = 0;
    for (int i = 0; i < tx_frames[1][cut_port].size(); i++) begin
      if (tx_frames[1][cut_port][i].error_end && tx_frames[1][cut_port][i].medium_fs > reset_fs) ended++;
    end
    tb_check(msg_cut_frames[1][cut_port] == 1 && ended == 1, $sformatf(
             "port %0d: %0d frames cut by the reset, %0d ended with /E/ on the wire, expected 1", cut_port,
             msg_cut_frames[1][cut_port], ended));
  end
  for (int p = 0; p < 2; p++) begin
    logic [15:0] ids[$];
    tb_check(msg_first_offer_after_reset[1][p] >= 0, $sformatf("port %0d: no frame offered after the reset", p));
    request_sequence(1, p, release_cycle + 2, ids);
    tb_check(ids.size() >= 3 && ids[0] == PdelaySeqStart, $sformatf(
             "port %0d: %0d Pdelay_Req after the reset, the first with sequenceId %0d", p, ids.size(),
             (ids.size() == 0) ? 0 : ids[0]));
  end
  tb_check(err_offers(1, 1, MsgSync, release_cycle) >= 4, "core 1 port 1 sent no Syncs after the reset");
  $display("ptp_time_o of core 1: %0d cycles followed, %0d jumps", reset_watch_cycles, reset_watch_jumps);
  tb_check(reset_watch_cycles > 10000 && reset_watch_jumps == 0, "ptp_time_o of core 1 through the reset");
  tb_check(reset_cycles_checked[1] >= hold, $sformatf("%0d reset cycles checked", reset_cycles_checked[1]));
  measure("ts_reset_core_sync_relock", err_relock_worst, "intervals", real'(ErrLockTarget));
endtask

// time_rst_n of the bridge with its servo locked: both clocks restart from
// zero at the reset increment and a rate of 0, the servo's next result is
// far and steps once, and the servo locks again
task automatic reset_time_sync_test();
  int unsigned hold;
  longint release_cycle;
  longint release_fs;
  longint captured_edge;
  logic [31:0] rdata;
  logic [31:0] value;
  logic slverr;
  real waited;
  real relock;
  ts_frame follow_up;

  err_chain_bring_up(RoleSlave, RoleMaster, -16);
  apb_write(1, ResetServoSteps, 32'd0);
  reg_expect(1, ResetServoSteps, 32'd0, "SERVO_STEPS after a clear");
  err_clear_irq(1);

  err_wait_from_master(0, MsgFollowUp, follow_up);
  wait_cycles(1, 300);
  assert_reset(1, 1'b0, 1'b1);
  hold = $urandom_range(40, 80);
  $display("time_rst_n of core 1 low in cycle %0d for at least %0d cycles", edge_count[1], hold);
  wait_cycles(1, 3);
  ptp_check_on[1] = 1'b1;

  // Clock registers refuse, the servo's answer
  apb_read(1, RegRateLo, rdata, slverr);
  tb_check(slverr === 1'b1, "RATE_LO read in the clock unit's reset gave no PSLVERR");
  apb_read(1, RegSyncIncFrac, rdata, slverr);
  tb_check(slverr === 1'b1, "SYNC_INC_FRAC read in the clock unit's reset gave no PSLVERR");
  reg_read(1, ResetServoStatus, value);
  wait_cycles(1, hold);
  release_reset(1, 1'b0, 1'b1, release_cycle);
  release_fs = now_fs();

  // A capture in the first cycle out of reset, and the clock unit at reset
  while (apb_busy[1]) wait_edge(1);
  apb_busy[1] = 1'b1;
  wait_until_edge(1, release_cycle + 1);
  capture_from(1, slverr, captured_edge);
  apb_busy[1] = 1'b0;
  tb_check(!slverr, "TIME_CAPTURE in the first cycle after the clock unit's reset answered PSLVERR");
  if (!slverr) check_capture(1, captured_edge);
  reg_expect(1, RegRateLo, 32'd0, "RATE_LO after time_rst_n");
  reg_expect(1, RegRateHi, 32'd0, "RATE_HI after time_rst_n");
  reg_expect(1, RegSyncIncFrac, LocalIncReset[31:0], "SYNC_INC_FRAC after time_rst_n");
  reg_expect(1, RegSyncIncNs, {28'd0, LocalIncReset[35:32]}, "SYNC_INC_NS after time_rst_n");
  reg_expect(1, RegLocalIncFrac, LocalIncReset[31:0], "LOCAL_INC_FRAC after time_rst_n");
  reg_expect(1, RegStepCount, 32'd0, "STEP_COUNT after time_rst_n");
  reg_expect(1, ResetServoStatus, err_slave_status(0, 1'b0), "SERVO_STATUS after time_rst_n");
  wait_until_edge(1, clock_model[1].zero_edge() + 400);
  ptp_check_on[1] = 1'b0;
  tb_check(ptp_checks[1] >= 400 && ptp_errors[1] == 0, $sformatf(
           "core 1: ptp_time_o from zero, %0d cycles checked, %0d wrong", ptp_checks[1], ptp_errors[1]));

  // One step to the grandmaster's time, then the lock
  err_wait_servo(1, RegsStatusLocked, RegsStatusLocked, real'(ErrLockTarget) + 4.0, waited);
  tb_check(waited >= 0.0, "core 1: the servo did not lock again after time_rst_n");
  relock = real'(now_fs() - release_fs) / real'(err_tick_fs_value);
  $display("core 1: locked %0.2f intervals after time_rst_n rose", relock);
  err_wait_ticks(8.0);
  reg_expect(1, ResetServoSteps, 32'd1, "SERVO_STEPS after the relock");
  reg_expect(1, RegStepCount, 32'd1, "STEP_COUNT after the relock");
  reg_expect(1, ResetServoStatus, err_slave_status(0, 1'b1), "SERVO_STATUS after the relock");
  reg_read(1, RegIrqStatus, value);
  tb_check(value[8], $sformatf("core 1: IRQ_STATUS 0x%08h after time_rst_n, LOCK_CHANGE clear", value));
  begin
    longint edge_now;
    logic [127:0] units;
    logic [7:0] steps;
    reset_capture_sync(1, edge_now, units, steps);
    tb_check(units >= 128'd1_766_000_000 * 128'd1_000_000_000 * 128'd65536 && steps == 8'd1, $sformatf(
             "core 1: synchronized time %0d s with step count %0d after the relock",
             units / (128'd1_000_000_000 * 128'd65536), steps));
  end
  measure("ts_reset_time_sync_relock", relock, "intervals", real'(ErrLockTarget));
endtask

// Trims around a reset on time_rst_n alone, on a grandmaster. A trim's
// increment job answers about 20 cycles after the write, so a reset a few
// cycles after it finds the job in flight, and y must stay 0. A trim written
// in the first cycle that the clock registers take after the reset must be
// in force, whether or not the dropped job still holds the servo's place.
task automatic reset_rate_job_test();
  int c;
  int signed trim;
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  longint release_cycle;
  bit short_reset;

  if (!$test$plusargs("CORES=")) num_cores = 1;
  c = 0;
  ptp_check_on[c] = 1'b0;
  harness_start();
  regs_set_grandmaster(c, 1'b1);

  for (int i = 0; i < 6; i++) begin
    short_reset = i % 2 == 0;
    trim = int'($urandom_range(219_902_326, 989_560_464));
    if ($urandom_range(0, 1) == 1) trim = -trim;

    // Trim, then the reset while its job is out
    while (apb_busy[c]) wait_edge(c);
    apb_busy[c] = 1'b1;
    wait_edge(c);
    apb_access_from(c, 1'b1, RegTrim, 32'(trim), rdata, slverr, wait_states);
    tb_check(!slverr, "TRIM before the clock unit's reset answered PSLVERR");
    wait_cycles(c, $urandom_range(0, 10));
    assert_reset(c, 1'b0, 1'b1);
    wait_cycles(c, short_reset ? 1 : $urandom_range(40, 80));
    release_reset(c, 1'b0, 1'b1, release_cycle);
    $display("round %0d: trim %0d, clock unit reset released in cycle %0d (%s reset)", i, trim,
             release_cycle, short_reset ? "short" : "long");

    if (i % 3 == 2) begin
      // Nothing more: the old job's answer must not load
      apb_busy[c] = 1'b0;
      wait_cycles(c, 300);
      clock_expect_rate(c, 0, $sformatf("round %0d, trim job in flight at the reset", i));
      reg_expect(c, RegSyncIncFrac, LocalIncReset[31:0], "SYNC_INC_FRAC after the reset");
    end else begin
      // A new trim with its first access cycle the first one out of reset
      trim = -trim / 2;
      wait_until_edge(c, release_cycle + 1);
      apb_access_from(c, 1'b1, RegTrim, 32'(trim), rdata, slverr, wait_states);
      apb_busy[c] = 1'b0;
      tb_check(!slverr && wait_states == 2, $sformatf(
               "round %0d: TRIM in the first cycle after the clock unit's reset: PSLVERR %0b, %0d wait states",
               i, slverr, wait_states));
      wait_cycles(c, 300);
      clock_expect_rate(c, 40'(trim), $sformatf("round %0d, trim written just after the reset", i));
    end
    regs_write_ok(c, RegTrim, 32'd0, "TRIM of zero between rounds");
    wait_cycles(c, 300);
    clock_expect_rate(c, 0, $sformatf("round %0d, trim of zero", i));
  end
endtask

// Increments racing rst_n
localparam int unsigned RaceLastOffset = 24;
localparam int unsigned RaceSettleCycles = 64;
localparam int unsigned RaceRefreshEdge = 27;
localparam int unsigned RaceTrimKeptFrom = 22;
localparam int unsigned RaceRateCycles = 4000;

// APB write with its setup phase in the cycle that the last edge started.
// The host drops the transfer once the core is in reset, as a host reset
// with the core would.
task automatic race_write_from(input int c, input logic [15:0] addr, input logic [31:0] data,
                               output bit completed, output logic slverr);
  omp_apb_req_t req;
  req = '{
      psel: 1'b1,
      penable: 1'b0,
      pwrite: 1'b1,
      paddr: addr,
      pwdata: data,
      pstrb: 4'hF,
      pprot: 3'd0
  };
  completed = 1'b0;
  slverr = 1'b0;
  apb_req[c] <= req;
  wait_edge(c);
  req.penable = 1'b1;
  apb_req[c] <= req;
  forever begin
    wait_edge(c);
    if (apb_rsp[c].pready === 1'b1) begin
      completed = 1'b1;
      slverr = apb_rsp[c].pslverr;
      break;
    end
    if (core_in_reset(c, edge_count[c] - 1)) break;
  end
  apb_req[c] <= '0;
endtask

// A write set up in cycle S with rst_n falling in cycle S + offset and
// rising 4 to 22 cycles later. Returns once the core is out of reset.
task automatic race_write_reset(input int c, input logic [15:0] addr, input logic [31:0] data,
                                input int unsigned offset, output longint setup_cycle,
                                output longint release_cycle);
  bit completed;
  logic slverr;
  int unsigned hold;
  longint reset_cycle;
  hold = $urandom_range(4, 22);
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  setup_cycle = edge_count[c];
  fork
    race_write_from(c, addr, data, completed, slverr);
    begin
      wait_until_edge(c, setup_cycle + offset);
      assert_reset(c, 1'b1, 1'b0);
      reset_cycle = edge_count[c];
      wait_cycles(c, hold);
      release_reset(c, 1'b1, 1'b0, release_cycle);
    end
  join
  apb_busy[c] = 1'b0;
  $display("write of 0x%08h to 0x%03h set up in cycle %0d, rst_n low in cycle %0d (S + %0d) to %0d",
           data, addr, setup_cycle, reset_cycle, reset_cycle - setup_cycle, release_cycle);
  tb_check(reset_cycle == setup_cycle + offset, $sformatf("rst_n fell in cycle S + %0d, meant S + %0d",
                                                          reset_cycle - setup_cycle, offset));

  // A write whose first access cycle is the reset's cycle or the next one
  // never completes
  tb_check(completed == (offset >= 2) && !slverr, $sformatf(
           "write to 0x%03h with rst_n falling in S + %0d: completed %0b, PSLVERR %0b", addr, offset,
           completed, slverr));
  wait_out_of_reset(c);
endtask

// SYNC_INC and the other clock registers. With exact set, the read of
// SYNC_INC has its first access cycle in due_cycle. Otherwise SYNC_INC is
// read until it shows the expected increment, and a read whose first access
// cycle is after due_cycle must show it.
task automatic race_expect_clock(input int c, input longint due_cycle, input bit exact,
                                 input logic [35:0] local_inc, input logic signed [39:0] rate,
                                 input string what);
  logic [31:0] frac;
  logic [31:0] ns;
  logic [31:0] values[7];
  logic [35:0] sync_inc;
  logic slverr;
  int unsigned wait_states;
  longint first_access;
  sync_inc = regs_sync_increment(local_inc, rate);

  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  if (exact) begin
    tb_check(edge_count[c] < due_cycle - 1, $sformatf("%s: too late for a read in cycle %0d", what, due_cycle));
    wait_until_edge(c, due_cycle - 1);
  end else begin
    wait_edge(c);
  end
  do begin
    first_access = edge_count[c] + 1;
    apb_access_from(c, 1'b0, RegSyncIncFrac, 32'd0, frac, slverr, wait_states);
    apb_access_from(c, 1'b0, RegSyncIncNs, 32'd0, ns, slverr, wait_states);
  end while (!exact && {ns[3:0], frac} != sync_inc && first_access <= due_cycle);
  apb_busy[c] = 1'b0;
  tb_check({ns, frac} == {28'd0, sync_inc}, $sformatf(
           "%s: SYNC_INC reads 0x%01h_%08h in cycle %0d (due %0d), expected 0x%09h for LOCAL_INC 0x%09h and RATE 0x%010h",
           what, ns, frac, first_access, due_cycle, sync_inc, local_inc, rate));

  reset_read_clock(c, values);
  tb_check({values[1], values[0]} == {28'd0, local_inc}, $sformatf(
           "%s: LOCAL_INC reads 0x%01h_%08h, expected 0x%09h", what, values[1], values[0], local_inc));
  tb_check({values[3], values[2]} == {28'd0, sync_inc}, $sformatf(
           "%s: SYNC_INC reads 0x%01h_%08h later, expected 0x%09h", what, values[3], values[2], sync_inc));
  tb_check({values[5], values[4]} == {24'd0, rate}, $sformatf(
           "%s: RATE reads 0x%02h_%08h, expected 0x%010h", what, values[5], values[4], rate));
endtask

// Two captures after the release. If the synchronized increment changed
// between them, it must have changed at due_edge. Each capture is exact to
// 2^-16 ns, far below the difference of the two increments.
task automatic race_expect_change(input int c, input longint due_edge, input logic [35:0] old_inc,
                                  input logic [35:0] new_inc, input string what);
  longint first_edge;
  longint last_edge;
  bit [127:0] local_time;
  bit [127:0] first_time;
  bit [127:0] last_time;
  logic signed [127:0] advance;
  logic [7:0] steps;
  int fits;
  longint found;

  clock_capture(c, first_edge);
  clock_read_capture(c, local_time, first_time, steps);
  clock_capture(c, last_edge);
  clock_read_capture(c, local_time, last_time, steps);
  tb_check(first_edge < due_edge && last_edge >= due_edge, $sformatf(
           "%s: captures of edges %0d and %0d do not span edge %0d", what, first_edge, last_edge, due_edge));
  advance = last_time - first_time;

  fits = 0;
  found = -1;
  for (longint e = first_edge + 1; e <= last_edge + 1; e++) begin
    logic signed [127:0] error;
    error = advance - (128'(e - 1 - first_edge) * 128'(old_inc) + 128'(last_edge - e + 1) * 128'(new_inc));
    if (error < 128'sd65536 && error > -128'sd65536) begin
      fits++;
      found = e;
    end
  end
  // A job that the reset did not cut has landed before both captures
  if (old_inc == new_inc || (fits == 1 && found == first_edge + 1)) found = due_edge;
  tb_check((fits == 1 || old_inc == new_inc) && found == due_edge, $sformatf(
           "%s: synchronized captures of edges %0d and %0d fit %0d changes from 0x%09h to 0x%09h, at edge %0d, due at %0d",
           what, first_edge, last_edge, fits, old_inc, new_inc, found, due_edge));
endtask

// ptp_time_o over many cycles against an increment. The whole nanoseconds
// shown differ from the exact advance by less than 1 ns.
task automatic race_expect_rate(input int c, input logic [35:0] sync_inc, input string what);
  omp_time_t first;
  omp_time_t last;
  logic signed [127:0] shown;
  logic signed [127:0] exact;
  logic signed [127:0] error;
  wait_edge(c);
  first = ptp_time[c];
  wait_cycles(c, RaceRateCycles);
  last = ptp_time[c];
  shown = ((128'(last.sec) - 128'(first.sec)) * 1_000_000_000 + 128'(last.ns) - 128'(first.ns)) <<< 32;
  exact = 128'(RaceRateCycles) * 128'(sync_inc);
  error = shown - exact;
  tb_check(error < (128'sd1 <<< 32) && error > -(128'sd1 <<< 32), $sformatf(
           "%s: ptp_time_o advanced %0.3f ns in %0d cycles, %0.3f ns at SYNC_INC 0x%09h", what,
           real'(shown) / TwoPow32, RaceRateCycles, real'(exact) / TwoPow32, sync_inc));
endtask

// The local clock from a capture
task automatic race_expect_local(input int c, input string what);
  longint captured_edge;
  bit [127:0] local_time;
  bit [127:0] sync_time;
  bit [127:0] expected;
  logic [7:0] steps;
  clock_capture(c, captured_edge);
  clock_read_capture(c, local_time, sync_time, steps);
  expected = 128'(clock_model[c].time_at_edge(captured_edge));
  tb_check((local_time >> 16) == (expected >> 16), $sformatf(
           "%s: local capture of edge %0d is %s, expected %s", what, captured_edge,
           regs_fine_text(local_time), regs_fine_text(expected)));
endtask

// A new local increment 2^23 to 2^25 units away from the one in force, so
// that a stale synchronized increment shows on ptp_time_o within the rate
// check
function automatic logic [35:0] race_new_increment(input logic [35:0] present);
  logic [35:0] distance;
  distance = 36'($urandom_range(32'd1 << 23, 32'd1 << 25));
  if (present > LocalIncReset) return present - distance;
  return present + distance;
endfunction

// One core in grandmaster mode. A LOCAL_INC_NS write set up in cycle S
// races rst_n falling in cycle S + j, for every j from 0 to 24. The write
// reaches the clock unit from j = 1, and the synchronized increment must
// follow it after the release. With a trim the rate in force is not zero,
// and TRIM writes race the reset in the same way.
task automatic reset_inc_race_test(input bit with_trim);
  int c;
  longint setup_cycle;
  longint release_cycle;
  logic [35:0] local_inc;
  logic [35:0] new_inc;
  logic [35:0] sync_inc;
  logic signed [39:0] rate;
  logic signed [39:0] new_rate;
  logic [31:0] values[7];
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  string what;

  if (!$test$plusargs("CORES=")) num_cores = 1;
  c = 0;
  ptp_check_on[c] = 1'b0;
  harness_start();
  regs_set_grandmaster(c, 1'b1);
  local_inc = LocalIncReset;
  rate = 0;
  if (with_trim) begin
    rate = 40'(int'($urandom_range(219_902_326, 989_560_464)));
    if ($urandom_range(0, 1) == 1) rate = -rate;
    regs_write_ok(c, RegTrim, 32'(rate), "TRIM before the races");
    wait_cycles(c, 100);
    clock_expect_rate(c, rate, "trim before the races");
  end

  // LOCAL_INC_NS against rst_n
  for (int unsigned j = 0; j <= RaceLastOffset; j++) begin
    what = $sformatf("LOCAL_INC with rst_n in S + %0d", j);
    new_inc = race_new_increment(local_inc);
    sync_inc = regs_sync_increment(local_inc, rate);
    apb_write(c, RegLocalIncFrac, new_inc[31:0]);
    race_write_reset(c, RegLocalIncNs, {28'd0, new_inc[35:32]}, j, setup_cycle, release_cycle);
    if (j >= 1) begin
      clock_model[c].set_increment(setup_cycle + 6, new_inc);
      local_inc = new_inc;
    end

    // Every third round the host loads another increment right after the
    // release, while the servo's own job after the reset is on its way
    if (j % 3 == 2) begin
      new_inc = race_new_increment(local_inc);
      wait_until_edge(c, release_cycle + 2 + $urandom_range(0, 24));
      apb_write(c, RegLocalIncFrac, new_inc[31:0]);
      while (apb_busy[c]) wait_edge(c);
      apb_busy[c] = 1'b1;
      wait_edge(c);
      setup_cycle = edge_count[c];
      apb_access_from(c, 1'b1, RegLocalIncNs, {28'd0, new_inc[35:32]}, rdata, slverr, wait_states);
      apb_busy[c] = 1'b0;
      tb_check(!slverr, $sformatf("%s: LOCAL_INC_NS after the release answered PSLVERR", what));
      $display("%s: LOCAL_INC 0x%09h loaded again, set up in cycle %0d", what, new_inc, setup_cycle);
      clock_model[c].set_increment(setup_cycle + 6, new_inc);
      local_inc = new_inc;
      race_expect_clock(c, setup_cycle + RaceSettleCycles, 1'b0, local_inc, rate, what);
    end else begin
      race_expect_change(c, release_cycle + 2 + RaceRefreshEdge, sync_inc, regs_sync_increment(local_inc, rate),
                         what);
      race_expect_clock(c, release_cycle + 2 + RaceSettleCycles, 1'b0, local_inc, rate, what);
    end
    race_expect_local(c, what);
    regs_set_grandmaster(c, 1'b1);
    race_expect_rate(c, regs_sync_increment(local_inc, rate), what);
  end

  // TRIM against rst_n. A trim whose rate has not reached the clock unit
  // when the core enters reset is dropped, which on an idle arithmetic unit
  // is the case up to j = 21. TRIM reads its reset value after the release.
  if (with_trim) begin
    for (int unsigned j = 0; j <= RaceLastOffset; j++) begin
      what = $sformatf("TRIM with rst_n in S + %0d", j);
      new_rate = 40'(int'($urandom_range(219_902_326, 989_560_464)));
      if (rate > 0) new_rate = -new_rate;
      race_write_reset(c, RegTrim, 32'(new_rate), j, setup_cycle, release_cycle);
      if (j >= RaceTrimKeptFrom) rate = new_rate;
      reg_expect(c, RegTrim, 32'd0, {"TRIM after the release, ", what});

      // Every third round the host trims again right after the release,
      // while the servo's refresh is on its way
      if (j % 3 == 1) begin
        wait_until_edge(c, release_cycle + 2 + $urandom_range(0, 24));
        regs_set_grandmaster(c, 1'b1);
        new_rate = 40'(int'($urandom_range(219_902_326, 989_560_464)));
        if (rate > 0) new_rate = -new_rate;
        while (apb_busy[c]) wait_edge(c);
        apb_busy[c] = 1'b1;
        wait_edge(c);
        setup_cycle = edge_count[c];
        apb_access_from(c, 1'b1, RegTrim, 32'(new_rate), rdata, slverr, wait_states);
        apb_busy[c] = 1'b0;
        tb_check(!slverr, $sformatf("%s: TRIM after the release answered PSLVERR", what));
        $display("%s: TRIM 0x%010h written again, set up in cycle %0d", what, new_rate, setup_cycle);
        rate = new_rate;
        race_expect_clock(c, setup_cycle + RaceSettleCycles, 1'b0, local_inc, rate, what);
      end else begin
        race_expect_clock(c, release_cycle + 2 + RaceSettleCycles, 1'b0, local_inc, rate, what);
      end
      regs_set_grandmaster(c, 1'b1);
      race_expect_rate(c, regs_sync_increment(local_inc, rate), what);
    end
  end
endtask

// time_rst_n between edges
bit edge_watch_on;
int unsigned edge_watch_cycles;
int unsigned edge_watch_moves;
omp_time_t edge_samples[longint];

// ptp_time_o just after every edge and again just before the next one. The
// first sample is taken 1 ps after the edge, past the update of the
// registers that the edge clocks.
task automatic edge_watch(input int c);
  while (edge_watch_on) begin
    omp_time_t settled;
    longint cycle;
    wait_edge(c);
    cycle = edge_count[c];
    #0.001;
    settled = ptp_time[c];
    edge_samples[cycle] = settled;
    #(real'(clock_model[c].period_fs - 6000) / 1.0e6);
    edge_watch_cycles++;
    if (ptp_time[c] !== settled) begin
      edge_watch_moves++;
      if (edge_watch_moves <= ReportLimit) begin
        tb_fail($sformatf("core %0d cycle %0d: ptp_time_o moved from %0d.%09d to %0d.%09d between edges",
                          c, cycle, settled.sec, settled.ns, ptp_time[c].sec, ptp_time[c].ns));
      end
    end
  end
endtask

// time_rst_n alone falls at a given fraction of cycle m and rises at
// another. ptp_time_o must hold between edges, count on in cycles m and
// m + 1, read zero from cycle m + 2 until the clock unit restarts and then
// count from zero. A LOCAL_INC_NS write whose first access cycle is m + probe
// is taken for a probe of 0 or 1, and its request is lost in the reset, and
// answers PSLVERR for a probe of 2.
task automatic edge_reset_round(input int c, input real fall_fraction, input real rise_fraction,
                                input int unsigned hold, input int unsigned probe);
  longint fall_cycle;
  longint rise_cycle;
  longint first_zero;
  longint due_zero;
  longint zero_edge;
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  int unsigned wrong;
  string what;

  what = $sformatf("time_rst_n falling %0.0f%% into a cycle", fall_fraction * 100.0);
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  fall_cycle = edge_count[c] + 1;
  fork
    begin
      wait_until_edge(c, fall_cycle + probe - 1);
      apb_access_from(c, 1'b1, RegLocalIncNs, 32'd2, rdata, slverr, wait_states);
    end
    begin
      wait_until_edge(c, fall_cycle);
      #(fall_fraction * real'(clock_model[c].period_fs) / 1.0e6);
      time_rst_n[c] = 1'b0;
    end
  join
  apb_busy[c] = 1'b0;
  tb_check(slverr === (probe >= 2) && wait_states == 2, $sformatf(
           "%s: LOCAL_INC_NS write with its first access cycle in m + %0d: PSLVERR %0b, %0d wait states",
           what, probe, slverr, wait_states));

  wait_until_edge(c, fall_cycle + hold);
  rise_cycle = edge_count[c];
  #(rise_fraction * real'(clock_model[c].period_fs) / 1.0e6);
  time_rst_n[c] = 1'b1;
  zero_edge = rise_cycle + 3;
  wait_until_edge(c, zero_edge + 201);
  $display("%s: low in cycles %0d to %0d, write in m + %0d", what, fall_cycle, rise_cycle, probe);

  // Counting until the first cycle at zero. A fall within a few picoseconds
  // of the next edge may take effect a cycle later.
  first_zero = -1;
  wrong = 0;
  for (longint n = fall_cycle - 20; n < rise_cycle; n++) begin
    omp_time_t expected;
    if (edge_samples[n] == '0) begin
      first_zero = n;
      break;
    end
    expected = fine_to_time(clock_model[c].time_at_edge(n));
    if (edge_samples[n] !== expected && wrong++ < 4) begin
      tb_fail($sformatf("%s: ptp_time_o %0d.%09d in cycle %0d, expected %0d.%09d", what,
                        edge_samples[n].sec, edge_samples[n].ns, n, expected.sec, expected.ns));
    end
  end
  due_zero = fall_cycle + 2;
  tb_check(first_zero == due_zero || (fall_fraction > 0.98 && first_zero == due_zero + 1), $sformatf(
           "%s: ptp_time_o first reads zero in cycle %0d, expected m + 2 = %0d", what, first_zero, due_zero));
  $display("%s: ptp_time_o reads zero from cycle %0d, m + %0d", what, first_zero, first_zero - fall_cycle);

  // Zero, then from zero again at the reset increment
  if (first_zero < 0) first_zero = due_zero;
  clock_model[c].reset_assert(first_zero);
  clock_model[c].reset_release(zero_edge);
  for (longint n = first_zero; n <= zero_edge + 200; n++) begin
    omp_time_t expected;
    expected = fine_to_time(clock_model[c].time_at_edge(n));
    tb_check_count++;
    if (edge_samples[n] !== expected && wrong++ < 4) begin
      tb_fail($sformatf("%s: ptp_time_o %0d.%09d in cycle %0d, expected %0d.%09d (time_rst_n rose in cycle %0d)",
                        what, edge_samples[n].sec, edge_samples[n].ns, n, expected.sec, expected.ns,
                        rise_cycle));
    end
  end
  reg_expect(c, RegLocalIncNs, {28'd0, LocalIncReset[35:32]}, {"LOCAL_INC_NS after ", what});
  reg_expect(c, RegLocalIncFrac, LocalIncReset[31:0], {"LOCAL_INC_FRAC after ", what});
endtask

// One core, both resets long released and the clock running
task automatic reset_time_edge_test();
  int c;
  real fractions[$];

  if (!$test$plusargs("CORES=")) num_cores = 1;
  c = 0;
  ptp_check_on[c] = 1'b0;
  harness_start();
  edge_watch_on = 1'b1;
  fork
    edge_watch(c);
  join_none

  fractions = '{0.95, 0.05, 0.25, 0.5, 0.8, 0.99};
  repeat (2) fractions.push_back(real'($urandom_range(1, 99)) / 100.0);
  foreach (fractions[i]) begin
    wait_cycles(c, $urandom_range(300, 600));
    edge_reset_round(c, fractions[i], real'($urandom_range(10, 90)) / 100.0, $urandom_range(8, 40), i % 3);
  end

  edge_watch_on = 1'b0;
  wait_cycles(c, 2);
  $display("ptp_time_o between edges: %0d cycles watched, %0d moved", edge_watch_cycles, edge_watch_moves);
  tb_check(edge_watch_cycles > 3000 && edge_watch_moves == 0, "ptp_time_o between edges");
endtask

// The synchronized clock from a capture against the local model moved by
// the steps that landed
task automatic race_expect_steps(input int c, input bit [127:0] offset, input int unsigned steps,
                                 input string what);
  longint captured_edge;
  bit [127:0] local_time;
  bit [127:0] sync_time;
  bit [127:0] expected;
  logic [7:0] captured_steps;
  clock_capture(c, captured_edge);
  clock_read_capture(c, local_time, sync_time, captured_steps);
  expected = 128'(clock_model[c].time_at_edge(captured_edge)) + offset;
  tb_check((sync_time >> 16) == (expected >> 16) && captured_steps == 8'(steps), $sformatf(
           "%s: synchronized capture of edge %0d is %s with %0d steps, expected %s with %0d", what,
           captured_edge, regs_fine_text(sync_time), captured_steps, regs_fine_text(expected), steps));
  reg_expect(c, RegStepCount, 32'(8'(steps)), $sformatf("STEP_COUNT, %s", what));
endtask

// TIME_CMD steps racing rst_n in the same way. The step reaches the clock
// unit from j = 1 and must not land for j = 0.
task automatic reset_step_race_test();
  int c;
  longint setup_cycle;
  longint release_cycle;
  bit [127:0] offset;
  bit [127:0] staged;
  int unsigned steps;
  bit backward;
  string what;

  if (!$test$plusargs("CORES=")) num_cores = 1;
  c = 0;
  ptp_check_on[c] = 1'b0;
  harness_start();
  regs_set_grandmaster(c, 1'b1);
  offset = 0;
  steps = 0;

  for (int unsigned j = 0; j <= RaceLastOffset; j++) begin
    what = $sformatf("TIME_CMD with rst_n in S + %0d", j);
    backward = j % 2 == 1 && offset > (128'd2_000_000 << 32);
    staged = regs_time_fine(48'd0, 30'($urandom_range(1000, backward ? 999_999 : 2_999_999)),
                            16'($urandom));
    if (staged >= offset && backward) backward = 1'b0;
    clock_stage(c, staged);
    race_write_reset(c, RegTimeCmd, backward ? 32'd3 : 32'd2, j, setup_cycle, release_cycle);
    if (j >= 1) begin
      offset = backward ? offset - staged : offset + staged;
      steps++;
    end
    race_expect_steps(c, offset, steps, what);
    regs_set_grandmaster(c, 1'b1);
    race_expect_rate(c, LocalIncReset, what);
  end
endtask

// One reset falling late in a cycle while the other is already low
bit nested_watch_on;
longint nested_rise_fs;
int unsigned nested_changes;
int unsigned nested_moves;

task automatic nested_wait_output(input int c);
  case (c)
    0: @(ptp_time[0] or apb_rsp[0] or msg_req[0] or irq[0]);
    1: @(ptp_time[1] or apb_rsp[1] or msg_req[1] or irq[1]);
    default: @(ptp_time[2] or apb_rsp[2] or msg_req[2] or irq[2]);
  endcase
endtask

task automatic nested_watch_edges(input int c);
  while (nested_watch_on) begin
    wait_edge(c);
    nested_rise_fs = now_fs();
  end
endtask

// Every change of ptp_time_o, apb_rsp_o, msg_req_o or irq_o must fall on the
// time step of a rising edge of clk
task automatic nested_watch_outputs(input int c);
  omp_time_t time_before;
  omp_apb_rsp_t apb_before;
  omp_fab_tx_req_t [NumPorts-1:0] msg_before;
  logic irq_before;
  time_before = ptp_time[c];
  apb_before = apb_rsp[c];
  msg_before = msg_req[c];
  irq_before = irq[c];
  while (nested_watch_on) begin
    nested_wait_output(c);
    nested_changes++;
    if (now_fs() != nested_rise_fs) begin
      string what;
      what = "";
      if (ptp_time[c] !== time_before) begin
        what = {what, $sformatf(" ptp_time_o went from %0d.%09d to %0d.%09d", time_before.sec,
                                time_before.ns, ptp_time[c].sec, ptp_time[c].ns)};
      end
      if (apb_rsp[c] !== apb_before) begin
        what = {what, $sformatf(" apb_rsp_o went from %h to %h", apb_before, apb_rsp[c])};
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (msg_req[c][p] !== msg_before[p]) begin
          what = {what, $sformatf(" msg_req_o[%0d].valid went from %b to %b (word %h to %h)", p,
                                  msg_before[p].valid, msg_req[c][p].valid, msg_before[p],
                                  msg_req[c][p])};
        end
      end
      if (irq[c] !== irq_before) what = {what, $sformatf(" irq_o went from %b to %b", irq_before, irq[c])};
      nested_moves++;
      if (nested_moves <= ReportLimit) begin
        tb_fail($sformatf("core %0d cycle %0d:%s between edges, %0.3f ns after edge %0d", c,
                          edge_count[c], what, real'(now_fs() - nested_rise_fs) / 1.0e6,
                          edge_count[c]));
      end
    end
    time_before = ptp_time[c];
    apb_before = apb_rsp[c];
    msg_before = msg_req[c];
    irq_before = irq[c];
  end
endtask

task automatic nested_watch_start(input int c);
  nested_watch_on = 1'b1;
  nested_rise_fs = clock_model[c].edge_fs(edge_count[c]);
  fork
    nested_watch_edges(c);
    nested_watch_outputs(c);
  join_none
endtask

task automatic nested_watch_stop(input int c, input int unsigned least_changes);
  nested_watch_on = 1'b0;
  wait_cycles(c, 2);
  $display("outputs of core %0d: %0d changes watched, %0d between edges", c, nested_changes,
           nested_moves);
  tb_check(nested_changes >= least_changes && nested_moves == 0, $sformatf(
           "outputs of core %0d: %0d changes, %0d between edges", c, nested_changes, nested_moves));
endtask

// rst_n falls at the falling edge of cycle k and time_rst_n falls at a
// fraction of cycle m = k + hold. ptp_time_o counts on in cycles m and m + 1,
// reads zero from m + 2 and counts from zero again once both are released.
task automatic nested_time_round(input int c, input int unsigned hold, input real fraction);
  longint core_cycle;
  longint fall_cycle;
  longint release_cycle;
  longint first_zero;
  longint due_zero;
  longint zero_edge;
  int unsigned wrong;
  string what;

  what = $sformatf("time_rst_n falling %0.0f%% into cycle m, %0d cycles after rst_n",
                   fraction * 100.0, hold);
  assert_reset(c, 1'b1, 1'b0);
  core_cycle = edge_count[c];
  wait_until_edge(c, core_cycle + hold);
  fall_cycle = edge_count[c];
  #(fraction * real'(clock_model[c].period_fs) / 1.0e6);
  time_rst_n[c] = 1'b0;
  due_zero = fall_cycle + 2;
  clock_model[c].reset_assert(due_zero);

  wait_until_edge(c, fall_cycle + $urandom_range(4, 24));
  release_reset(c, 1'b1, 1'b1, release_cycle);
  zero_edge = release_cycle + 3;
  wait_out_of_reset(c);
  wait_until_edge(c, zero_edge + 201);
  $display("%s: rst_n low from cycle %0d, time_rst_n from cycle %0d, both released in cycle %0d", what,
           core_cycle, fall_cycle, release_cycle);

  // Counting through the core's reset up to the first cycle at zero
  first_zero = -1;
  wrong = 0;
  for (longint n = core_cycle - 20; n <= release_cycle; n++) begin
    omp_time_t expected;
    if (edge_samples[n] == '0) begin
      first_zero = n;
      break;
    end
    expected = fine_to_time(clock_model[c].time_at_edge(n));
    tb_check_count++;
    if (edge_samples[n] !== expected && wrong++ < 4) begin
      tb_fail($sformatf("%s: ptp_time_o %0d.%09d in cycle %0d, expected %0d.%09d", what,
                        edge_samples[n].sec, edge_samples[n].ns, n, expected.sec, expected.ns));
    end
  end
  tb_check(first_zero == due_zero, $sformatf(
           "%s: ptp_time_o first reads zero in cycle %0d, expected m + 2 = %0d", what, first_zero,
           due_zero));

  // Zero, then from zero again at the reset increment
  for (longint n = due_zero; n <= zero_edge + 200; n++) begin
    omp_time_t expected;
    expected = fine_to_time(clock_model[c].time_at_edge(n));
    tb_check_count++;
    if (edge_samples[n] !== expected && wrong++ < 4) begin
      tb_fail($sformatf("%s: ptp_time_o %0d.%09d in cycle %0d, expected %0d.%09d (both released in cycle %0d)",
                        what, edge_samples[n].sec, edge_samples[n].ns, n, expected.sec,
                        expected.ns, release_cycle));
    end
  end
  capture_now(c);
  reg_expect(c, RegLocalIncNs, {28'd0, LocalIncReset[35:32]}, {"LOCAL_INC_NS after ", what});
endtask

// One core, both resets long released and the clock running. rst_n is held
// 2 to 30 cycles before time_rst_n falls 80% to 95% into a cycle.
task automatic reset_time_in_core_test();
  int c;
  int unsigned holds[$];
  real fractions[$];

  if (!$test$plusargs("CORES=")) num_cores = 1;
  c = 0;
  ptp_check_on[c] = 1'b0;
  harness_start();
  edge_watch_on = 1'b1;
  fork
    edge_watch(c);
  join_none
  nested_watch_start(c);

  holds = '{2, 3, 4, 5, 7, 10, 14, 19, 24, 30};
  fractions = '{0.95, 0.80, 0.90, 0.85, 0.93, 0.83, 0.88, 0.91};
  holds.push_back($urandom_range(2, 30));
  repeat (3) fractions.push_back(real'($urandom_range(80, 95)) / 100.0);
  holds.shuffle();
  foreach (holds[i]) begin
    wait_cycles(c, $urandom_range(200, 400));
    nested_time_round(c, holds[i], fractions[i % fractions.size()]);
  end

  edge_watch_on = 1'b0;
  nested_watch_stop(c, 2000);
  $display("ptp_time_o between edges: %0d cycles watched, %0d moved", edge_watch_cycles, edge_watch_moves);
  tb_check(edge_watch_cycles > 2000 && edge_watch_moves == 0, "ptp_time_o between edges");
endtask

// Waits for a condition on a core's outputs, up to a time
task automatic nested_wait_irq(input int c, input longint timeout_fs);
  while (irq[c] !== 1'b1 && now_fs() < timeout_fs) wait_edge(c);
endtask

task automatic nested_wait_valid(input int c, input int p, input longint timeout_fs);
  while (msg_req[c][p].valid !== 1'b1 && now_fs() < timeout_fs) wait_edge(c);
endtask

// time_rst_n falls at the falling edge of cycle k and rst_n at a fraction
// of cycle m = k + hold. irq_o is high from an asCapable change with
// IRQ_ENABLE set, and a stalled port holds msg_req_o valid, so both must hold
// through cycles m and m + 1 and clear at edge m + 2.
task automatic nested_core_round(input int c, input int p, input int unsigned hold,
                                 input real fraction);
  longint time_cycle;
  longint fall_cycle;
  longint release_cycle;
  longint interval_fs;
  logic [31:0] rdata;
  logic slverr;
  string what;

  what = $sformatf("rst_n falling %0d%% into cycle m, %0d cycles after time_rst_n",
                   int'(fraction * 100.0), hold);
  interval_fs = pdelay_interval_fs(ResetLogInterval);

  // Outputs away from their reset values
  apb_write(c, RegIrqEnable, 32'((1 << NumPorts) - 1));
  nested_wait_irq(c, now_fs() + 8 * interval_fs);
  tb_check(irq[c] === 1'b1, $sformatf("%s: irq_o never rose with IRQ_ENABLE set", what));
  msg_stall[c][p] = 1'b1;
  nested_wait_valid(c, p, now_fs() + 3 * interval_fs);
  tb_check(msg_req[c][p].valid === 1'b1, $sformatf(
           "%s: port %0d offered no message word while stalled", what, p));
  apb_read(c, RegId, rdata, slverr);

  assert_reset(c, 1'b0, 1'b1);
  time_cycle = edge_count[c];
  wait_until_edge(c, time_cycle + hold);
  fall_cycle = edge_count[c];
  #(fraction * real'(clock_model[c].period_fs) / 1.0e6);
  tb_check(irq[c] === 1'b1 && msg_req[c][p].valid === 1'b1, $sformatf(
           "%s: irq_o %b and port %0d valid %b as rst_n falls, expected both high", what, irq[c], p,
           msg_req[c][p].valid));
  $display("%s: apb_rsp_o %h, irq_o %b, port %0d valid %b as rst_n falls", what, apb_rsp[c], irq[c],
           p, msg_req[c][p].valid);
  rst_n[c] = 1'b0;
  core_reset_from_cycle[c] = fall_cycle + 2;
  core_out_of_reset_cycle[c] = NeverCycle;

  // Normal in m + 1, in reset from m + 2
  wait_until_edge(c, fall_cycle + 1);
  #0.001;
  tb_check(irq[c] === 1'b1 && msg_req[c][p].valid === 1'b1, $sformatf(
           "%s: irq_o %b and port %0d valid %b in cycle m + 1, expected both high", what, irq[c], p,
           msg_req[c][p].valid));
  wait_until_edge(c, fall_cycle + 2);
  #0.001;
  tb_check(irq[c] === 1'b0 && msg_req[c][p].valid === 1'b0 && apb_rsp[c].pready === 1'b0, $sformatf(
           "%s: irq_o %b, port %0d valid %b and PREADY %b in cycle m + 2, expected all low", what,
           irq[c], p, msg_req[c][p].valid, apb_rsp[c].pready));

  wait_cycles(c, $urandom_range(3, 20));
  msg_stall[c][p] = 1'b0;
  release_reset(c, 1'b1, 1'b1, release_cycle);
  $display("%s: time_rst_n low from cycle %0d, rst_n from cycle %0d, both released in cycle %0d", what,
           time_cycle, fall_cycle, release_cycle);
  first_access_after_core_reset(c, release_cycle, RegSetNs);
  reg_expect(c, RegIrqEnable, 32'd0, {"IRQ_ENABLE after ", what});
  capture_now(c);
  reconfigure(c);
endtask

// Two cores running peer delay. Core 0 goes through several rounds with its
// clock unit in reset for 2 to 30 cycles before rst_n falls 80% to 95% into
// a cycle.
task automatic reset_core_in_time_test();
  int c;
  int unsigned holds[$];
  real fractions[$];
  longint interval_fs;

  c = 0;
  interval_fs = pdelay_interval_fs(ResetLogInterval);
  reset_bring_up();
  wait_us(3.0 * real'(interval_fs) / 1.0e9);
  nested_watch_start(c);

  holds = '{2, 6, 13, 30};
  holds.push_back($urandom_range(2, 30));
  holds.shuffle();
  fractions = '{0.95, 0.80, 0.90};
  repeat (2) fractions.push_back(real'($urandom_range(80, 95)) / 100.0);
  foreach (holds[i]) nested_core_round(c, i % NumPorts, holds[i], fractions[i]);

  wait_us(4.0 * real'(interval_fs) / 1.0e9);
  for (int p = 0; p < NumPorts; p++) begin
    tb_check(own_follow_ups(c, p, now_fs() - 3 * interval_fs) != 0, $sformatf(
             "port %0d: no follow-up to its own requests after the last round", p));
  end
  nested_watch_stop(c, 1000);
  tb_check(ptp_checks[c] != 0 && ptp_errors[c] == 0, "ptp_time_o of the reset core");
endtask
