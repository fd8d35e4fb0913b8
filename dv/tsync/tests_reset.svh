// Reset tests
task automatic run_reset_test(input string name, output bit found);
  found = 1'b1;
  if (test_name_is(name, "ts_reset_core")) reset_core_test();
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

  // Both at once: the core's reset decides the first cycle
  for (int c = 0; c < num_cores; c++) begin
    assert_reset(c, 1'b1, 1'b1);
    wait_cycles(c, $urandom_range(1, 12));
    release_reset(c, 1'b1, 1'b1, release_cycle);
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
