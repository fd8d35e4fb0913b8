// Tests of the core with two real ports
task automatic run_ports_test(input string name, output bit found);
  found = 1'b1;
  if (test_name_is(name, "ts_ports_gate")) pt_gate_test();
  else if (test_name_is(name, "ts_ports_first_list")) pt_first_list_test();
  else if (test_name_is(name, "ts_ports_core_reset")) pt_core_reset_test();
  else found = 1'b0;
endtask

// Servo registers
localparam logic [15:0] RegServoKp = 16'h0A0;
localparam logic [15:0] RegServoKi = 16'h0A4;
localparam logic [15:0] RegStepThresh = 16'h0A8;
localparam logic [15:0] RegServoStatus = 16'h0B8;

localparam logic [2:0] PtpClass = 3'd7;
localparam logic [7:0] PreemptableClasses = 8'h0F;
localparam int unsigned FabricClasses[6] = '{0, 1, 2, 3, 5, 6};
localparam logic [47:0] GmStartSec = 48'd1_766_000_000;
localparam logic [29:0] GmStartNs = 30'd123_456_789;
localparam logic [15:0] GmStartFrac = 16'h4321;

// Targets
localparam real DelayTargetNs = 0.05;
localparam real TimeErrorTargetNs = 0.1;
localparam int unsigned SettleIntervals = 64;

// A gate change for schedule time S is due in the first cycle whose
// ptp_time_i is at or after S less the egress latency, or up to two cycles
// later. In grandmaster time that is S less the latency, up to three
// synchronized increments (at most 1.877 ns at the rate bound) later, give
// or take the time error target.
localparam real GateIncrementNs = 1.877;

// Helpers
function automatic int port_target(input int p);
  return NumCores + p;
endfunction

function automatic longint interval_cycles(input int log_interval);
  return longint'(DutCfg.tick_cycles) << (16 + log_interval);
endfunction

function automatic pt_wide_t wide_of(input logic [47:0] sec, input logic [29:0] ns,
                                     input logic [15:0] frac);
  return ((pt_wide_t'(sec) * 1_000_000_000 + pt_wide_t'(ns)) <<< 32) + (pt_wide_t'(frac) <<< 16);
endfunction

function automatic real wide_ns(input pt_wide_t value);
  return real'(value) / TwoPow32;
endfunction

// Local ns per true ns
function automatic real local_rate(input int c);
  return (real'(LocalIncReset) / TwoPow32) / (real'(clock_model[c].period_fs) / 1.0e6);
endfunction

// Grandmaster time from one capture. Its synchronized clock is never
// trimmed, so it runs at its own increment from the captured edge on.
int gm_core;
longint gm_edge;
pt_wide_t gm_value;
pt_wide_t gm_inc;

function automatic pt_wide_t gm_at_fs(input longint t_fs);
  longint k;
  longint into_fs;
  pt_wide_t value;
  k = clock_model[gm_core].edge_at(t_fs);
  into_fs = t_fs - clock_model[gm_core].edge_fs(k);
  value = gm_value + pt_wide_t'(k - gm_edge) * gm_inc;
  return value + (gm_inc * pt_wide_t'(into_fs)) / pt_wide_t'(clock_model[gm_core].period_fs);
endfunction

// Time each core should show. Peer delay takes the mean of both directions,
// so a link that is slower from the grandmaster's side leaves every core
// below it behind by half the difference, which no protocol can see.
pt_wide_t ref_offset[NumCores];
bit synced;
bit settled;
longint settled_fs;

function automatic pt_wide_t asymmetry_offset(input int c_master, input int p_master);
  int c_slave;
  int p_slave;
  c_slave = far_core[c_master][p_master];
  p_slave = far_port[c_master][p_master];
  return -(((pt_wide_t'(link_delay_fs[c_master][p_master]) - pt_wide_t'(link_delay_fs[c_slave][p_slave]))
            <<< 32) / (2 * FsPerNs));
endfunction

function automatic void set_reference_offsets();
  for (int c = 0; c < NumCores; c++) ref_offset[c] = 0;
  if (!dut_grandmaster) ref_offset[CoreDut] = asymmetry_offset(CoreGm, 0);
  ref_offset[CorePeerA] = ref_offset[CoreDut] + asymmetry_offset(CoreDut, 0);
  ref_offset[CorePeerB] = ref_offset[CoreDut] + asymmetry_offset(CoreDut, 1);
  for (int c = 0; c < NumCores; c++) begin
    if (core_used[c] && ref_offset[c] != 0) begin
      $display("core %0d: link asymmetry puts it %0.3f ns off the grandmaster", c, wide_ns(ref_offset[c]));
    end
  end
endfunction

function automatic pt_wide_t reference_at_fs(input int c, input longint t_fs);
  return gm_at_fs(t_fs) + ref_offset[c];
endfunction

// Synchronized time capture
task automatic capture_sync(input int c, output longint capture_edge, output pt_wide_t value);
  logic [31:0] rdata;
  logic [31:0] words[4];
  logic slverr;
  longint setup_cycle;
  apb_access(c, 1'b1, RegTimeCapture, 32'd0, rdata, slverr, setup_cycle);
  tb_check(!slverr, $sformatf("core %0d: TIME_CAPTURE answered PSLVERR", c));
  capture_edge = setup_cycle + 2;
  for (int i = 0; i < 4; i++) reg_read(c, RegCapSyncSecHi + 16'(4 * i), words[i]);
  value = wide_of({words[0][15:0], words[1]}, words[2][29:0], words[3][15:0]);
endtask

// Set-ups
task automatic configure_core(input int c, input bit grandmaster);
  logic [63:0] clock_id;
  int shift;
  clock_id = core_clock_id(c);
  shift = -3 - sync_log;

  // Servo settings scaled from their 2^-3 s values
  apb_write(c, RegCtrl, {13'd0, PtpClass, 8'd0, 7'd0, grandmaster});
  apb_write(c, RegClockIdHi, clock_id[63:32]);
  apb_write(c, RegClockIdLo, clock_id[31:0]);
  apb_write(c, RegPdCtrl, {16'd0, 8'd64, 4'd2, 4'd8});
  apb_write(c, RegSyncCtrl, {24'd0, 8'(sync_log)});
  if (shift >= 0) begin
    apb_write(c, RegServoKp, ServoKpDefault << shift);
    apb_write(c, RegServoKi, ServoKiDefault << shift);
    apb_write(c, RegStepThresh, StepThreshDefault >> shift);
  end
endtask

task automatic configure_core_port(input int c, input int p, input omp_ts_role_e role);
  logic [47:0] mac;
  mac = port_mac(c, p);
  cfg_rx_latency[c][p] = latency_register(rx_pcs_latency_fs(speed));
  cfg_tx_latency[c][p] = latency_register(tx_pcs_latency_fs(speed));
  cfg_latency_written[c][p] = 1'b1;
  apb_write(c, port_addr(p, PortMacHi), {16'd0, mac[47:32]});
  apb_write(c, port_addr(p, PortMacLo), mac[31:0]);
  apb_write(c, port_addr(p, PortRxLatency), cfg_rx_latency[c][p]);
  apb_write(c, port_addr(p, PortTxLatency), cfg_tx_latency[c][p]);
  apb_write(c, port_addr(p, PortCtrl), port_ctrl_value(role, speed, pdelay_log));
endtask

// Port set-up without verification
task automatic configure_real_port(input int p);
  int t;
  t = port_target(p);
  apb_write(t, omp_tb_pkg::RegPortCtrl, 32'(speed));
  apb_write(t, omp_tb_pkg::RegSelCtrl, {24'd0, PreemptableClasses});
  apb_write(t, omp_tb_pkg::RegMmCtrl, 32'h000A_0003);
  apb_write(t, omp_tb_pkg::RegEgressLatency, 32'(egress_latency_ns));
  apb_write(t, omp_tb_pkg::RegGclCtrl, 32'h0000_FF01);
endtask

// Grandmaster start
task automatic start_grandmaster(input int c);
  longint capture_edge;
  pt_wide_t value;
  logic [31:0] frac;
  logic [31:0] ns;
  apb_write(c, RegSetSecHi, {16'd0, GmStartSec[47:32]});
  apb_write(c, RegSetSecLo, GmStartSec[31:0]);
  apb_write(c, RegSetNs, {2'd0, GmStartNs});
  apb_write(c, RegSetFrac, {16'd0, GmStartFrac});
  apb_write(c, RegTimeCmd, 32'd1);
  wait_cycles(c, 16);
  reg_read(c, RegSyncIncFrac, frac);
  reg_read(c, RegSyncIncNs, ns);
  capture_sync(c, capture_edge, value);
  gm_core = c;
  gm_edge = capture_edge;
  gm_value = value;
  gm_inc = pt_wide_t'({ns[3:0], frac});
  tb_check({ns[3:0], frac} == LocalIncReset, $sformatf(
           "core %0d: SYNC_INC 0x%01h_%08h without a trim, expected 0x%09h", c, ns[3:0], frac,
           LocalIncReset));
  tb_check(value >= wide_of(GmStartSec, GmStartNs, GmStartFrac) &&
           value < wide_of(GmStartSec, GmStartNs + 30'd1000, GmStartFrac),
           $sformatf("core %0d: %0.3f ns captured 16 cycles after the set", c, wide_ns(value)));
  $display("core %0d: grandmaster time %0.3f ns at edge %0d", c, wide_ns(value), capture_edge);
endtask

// Grandmaster against its model
task automatic check_grandmaster_model();
  longint capture_edge;
  pt_wide_t value;
  pt_wide_t expected;
  capture_sync(gm_core, capture_edge, value);
  expected = gm_value + pt_wide_t'(capture_edge - gm_edge) * gm_inc;
  tb_check(((expected >>> 16) - (value >>> 16)) inside {[-1:1]}, $sformatf(
           "core %0d: grandmaster capture %0.6f ns, model %0.6f ns", gm_core, wide_ns(value),
           wide_ns(expected)));
endtask

// Link ends in use
int link_core[$];
int link_port[$];

function automatic void list_link_ends();
  link_core.delete();
  link_port.delete();
  for (int c = 0; c < NumCores; c++) begin
    if (!core_used[c]) continue;
    for (int p = 0; p < core_ports[c]; p++) begin
      if (far_core[c][p] < 0 || !core_used[far_core[c][p]]) continue;
      link_core.push_back(c);
      link_port.push_back(p);
    end
  end
endfunction

// Peer delay results. meanLinkDelay is in the responder's time base, so
// the model's mean delay is scaled by the far end's local rate.
real delay_error_max;
real nrr_error_max;

task automatic read_peer_delay(input int c, input int p, output logic [31:0] status,
                               output logic signed [39:0] delay, output logic signed [31:0] nrr);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(c, port_addr(p, PortPdStatus), status);
  reg_read(c, port_addr(p, PortNrr), nrr);
  reg_read(c, port_addr(p, PortLinkDelayLo), low);
  reg_read(c, port_addr(p, PortLinkDelayHi), high);
  delay = {high[7:0], low};
endtask

task automatic wait_peer_delay(output bit ready);
  longint deadline;
  logic [31:0] status;
  logic signed [39:0] delay;
  logic signed [31:0] nrr;
  deadline = edge_count[CoreDut] + 40 * interval_cycles(pdelay_log);
  ready = 1'b0;
  while (!ready && edge_count[CoreDut] < deadline) begin
    wait_cycles(CoreDut, 2000);
    ready = 1'b1;
    foreach (link_core[i]) begin
      read_peer_delay(link_core[i], link_port[i], status, delay, nrr);
      if (status[2:0] != 3'b111) ready = 1'b0;
    end
  end
  tb_check(ready, "peer delay: not every link end is asCapable with a valid ratio and delay");
endtask

task automatic check_peer_delay(input string where);
  foreach (link_core[i]) begin
    int c;
    int p;
    int peer_core;
    int peer_port;
    logic [31:0] status;
    logic signed [39:0] delay;
    logic signed [31:0] nrr;
    real true_delay;
    real true_nrr;
    real delay_error;
    real nrr_error;
    c = link_core[i];
    p = link_port[i];
    peer_core = far_core[c][p];
    peer_port = far_port[c][p];
    read_peer_delay(c, p, status, delay, nrr);
    tb_check(status[2:0] == 3'b111, $sformatf(
             "%s: core %0d port %0d PD_STATUS 0x%08h, expected delay valid, ratio valid and asCapable",
             where, c, p, status));
    true_delay = real'(link_delay_fs[c][p] + link_delay_fs[peer_core][peer_port]) / 2.0e6 *
        local_rate(peer_core);
    true_nrr = local_rate(peer_core) / local_rate(c);
    delay_error = real'(delay) / TwoPow16 - true_delay;
    nrr_error = 1.0 + real'(nrr) / 2.0 ** 41 - true_nrr;
    $display("%s: core %0d port %0d meanLinkDelay %0.6f ns, model %0.6f ns, neighborRateRatio error %0.3e",
             where, c, p, real'(delay) / TwoPow16, true_delay, nrr_error);
    if (delay_error < 0) delay_error = -delay_error;
    if (nrr_error < 0) nrr_error = -nrr_error;
    if (delay_error > delay_error_max) delay_error_max = delay_error;
    if (nrr_error > nrr_error_max) nrr_error_max = nrr_error;
    tb_check(delay_error <= DelayTargetNs, $sformatf(
             "%s: core %0d port %0d meanLinkDelay %0.6f ns is %0.6f ns off the model's %0.6f ns",
             where, c, p, real'(delay) / TwoPow16, delay_error, true_delay));
  end
endtask

// Servo lock
task automatic wait_locked(input int c, input longint limit_cycles, output longint locked_cycle);
  logic [31:0] status;
  longint deadline;
  deadline = edge_count[CoreDut] + limit_cycles;
  locked_cycle = -1;
  do begin
    reg_read(c, RegServoStatus, status);
    if (status[0]) locked_cycle = edge_count[CoreDut];
    else wait_cycles(CoreDut, 1000);
  end while (locked_cycle < 0 && edge_count[CoreDut] < deadline);
  tb_check(locked_cycle >= 0, $sformatf("core %0d: SERVO_STATUS 0x%08h, never locked", c, status));
endtask

// Time error
real time_error_max[NumCores];
int unsigned time_samples[NumCores];
int unsigned time_errors[NumCores];

task automatic sample_time_error(input int c);
  longint capture_edge;
  pt_wide_t value;
  real error_ns;
  capture_sync(c, capture_edge, value);
  error_ns = wide_ns(value - reference_at_fs(c, clock_model[c].edge_fs(capture_edge)));
  time_samples[c]++;
  if (error_ns < 0) error_ns = -error_ns;
  if (error_ns > time_error_max[c]) time_error_max[c] = error_ns;
  tb_check_count++;
  if (error_ns > TimeErrorTargetNs) begin
    time_errors[c]++;
    if (time_errors[c] <= ReportLimit) begin
      tb_fail($sformatf("core %0d: synchronized time %0.3f ns off the grandmaster at edge %0d", c,
                        wide_ns(value - reference_at_fs(c, clock_model[c].edge_fs(capture_edge))),
                        capture_edge));
    end
  end
endtask

bit sampling_on;

task automatic time_error_loop(input int c);
  while (sampling_on) begin
    sample_time_error(c);
    wait_cycles(c, interval_cycles(sync_log) / 4 + longint'($urandom_range(0, 500)));
  end
endtask

// Fabric model of the real ports
class pt_fab_frame;
  int unsigned id;
  int unsigned tc;
  byte unsigned bytes[$];
endclass

bit traffic_on;
bit traffic_run;
int unsigned fab_next_id;
pt_fab_frame fab_current[NumRealPorts];
int unsigned fab_word[NumRealPorts];
longint fab_next_fs[NumRealPorts];
pt_fab_frame fab_pending[NumRealPorts][NumClasses][$];
pt_fab_frame fab_directed[NumRealPorts][$];
int unsigned fab_accepted[NumRealPorts][2];
int unsigned fab_delivered[NumRealPorts][2];

function automatic pt_fab_frame fab_make(input int p, input int unsigned tc);
  pt_fab_frame frame;
  int unsigned length;
  frame = new();
  frame.id = fab_next_id++;
  frame.tc = tc;
  length = ($urandom_range(0, 1) == 0) ? $urandom_range(60, 128) : $urandom_range(60, max_frame_bytes);
  for (int i = 0; i < 6; i++) frame.bytes.push_back((i == 0) ? 8'h02 : (i == 5) ? 8'(p) : 8'h5E);
  for (int i = 0; i < 6; i++) frame.bytes.push_back((i == 0) ? 8'h02 : (i == 5) ? 8'(p) : 8'h31);
  frame.bytes.push_back(8'h88);
  frame.bytes.push_back(8'hB5);
  for (int i = 3; i >= 0; i--) frame.bytes.push_back(8'(frame.id >> (8 * i)));
  frame.bytes.push_back(8'(tc));
  while (frame.bytes.size() < length) frame.bytes.push_back(8'($urandom));
  return frame;
endfunction

function automatic omp_fab_tx_req_t fab_word_of(input pt_fab_frame frame, input int unsigned index);
  omp_fab_tx_req_t word;
  int unsigned count;
  word = '0;
  word.valid = 1'b1;
  word.first = index == 0;
  word.last = 4 * (index + 1) >= frame.bytes.size();
  count = word.last ? frame.bytes.size() - 4 * index : 4;
  word.bytes = 3'(count);
  for (int i = 0; i < count; i++) word.data[8*i+:8] = frame.bytes[4*index+i];
  word.tc = 3'(frame.tc);
  word.len_valid = 1'b1;
  word.len = 11'(frame.bytes.size());
  return word;
endfunction

function automatic bit preemptable(input int unsigned tc);
  return PreemptableClasses[tc];
endfunction

task automatic fabric_step(input int p);
  if (fabric_req[p].valid && fabric_ready[p]) begin
    fab_word[p]++;
    if (fabric_req[p].last) begin
      fab_pending[p][fab_current[p].tc].push_back(fab_current[p]);
      fab_accepted[p][preemptable(fab_current[p].tc)]++;
      fab_current[p] = null;
    end
  end else if (fabric_req[p].valid) begin
    return;
  end

  if (fab_current[p] == null && fab_directed[p].size() != 0) begin
    fab_current[p] = fab_directed[p].pop_front();
    fab_word[p] = 0;
  end else if (fab_current[p] == null && traffic_on && now_fs() >= fab_next_fs[p]) begin
    int unsigned tc;
    traffic_run = 1'b1;
    tc = FabricClasses[$urandom_range(0, 5)];
    if (port_fab_rsp[p].room[tc]) begin
      longint busy_fs;
      fab_current[p] = fab_make(p, tc);
      fab_word[p] = 0;
      busy_fs = longint'(fab_current[p].bytes.size() + 24) * byte_fs(speed);
      fab_next_fs[p] = now_fs() + busy_fs * 100 / load_pct * longint'($urandom_range(50, 150)) / 100;
    end
  end

  if (fab_current[p] != null && $urandom_range(0, 9) != 0) begin
    fabric_req[p] <= fab_word_of(fab_current[p], fab_word[p]);
  end else begin
    fabric_req[p] <= '0;
  end
endtask

// Core frames taken by the merge
ts_frame core_current[NumRealPorts];
int unsigned core_len[NumRealPorts];
int unsigned core_cut[NumRealPorts];

function automatic void collect_core_frame(input int p, input longint cycle);
  omp_fab_tx_req_t word;
  int unsigned count;
  word = msg_req[CoreDut][p];
  if (word.valid !== 1'b1 || merge_core_ready[p] !== 1'b1) return;
  if (word.first) begin
    if (core_current[p] != null) msg_error(CoreDut, p, "first word inside an unfinished frame");
    core_current[p] = new();
    core_current[p].core = CoreDut;
    core_current[p].port = p;
    core_current[p].dir = DirTx;
    core_current[p].take_cycle = cycle;
    if (word.tc !== PtpClass || word.len_valid !== 1'b1 || word.ct_eligible !== 1'b0 ||
        word.error !== 1'b0 || word.seq_gen_valid !== 1'b0) begin
      msg_error(CoreDut, p, $sformatf("first word metadata tc %0d len_valid %0b error %0b", word.tc,
                                      word.len_valid, word.error));
    end
    core_len[p] = word.len;
  end else if (core_current[p] == null) begin
    msg_error(CoreDut, p, "word without first outside a frame");
    return;
  end
  count = word.last ? word.bytes : 4;
  for (int i = 0; i < count; i++) core_current[p].bytes.push_back(word.data[8*i+:8]);
  if (word.last) begin
    core_current[p].end_cycle = cycle;
    core_current[p].parse(1'b0);
    if (core_len[p] != core_current[p].bytes.size()) begin
      msg_error(CoreDut, p, $sformatf("len %0d for a frame of %0d bytes", core_len[p],
                                      core_current[p].bytes.size()));
    end
    msg_log[CoreDut][p].push_back(core_current[p]);
    core_current[p] = null;
  end
endfunction

// mPackets on a real port's transmit XGMII. Each word keeps the AND of the
// gate states of every cycle it was presented in, because its class is
// known only at the end of its mPacket.
class pt_mpacket;
  int kind;
  int frame_number;
  byte unsigned header[$];
  byte unsigned bytes[$];
  logic [7:0] word_gates[$];
  longint word_cycles[$];
  longint start_cycle;
endclass

localparam int KindExpress = 0;
localparam int KindStart = 1;
localparam int KindContinue = 2;
localparam int KindOther = 3;

pt_mpacket wire_packet[NumRealPorts];
omp_xgmii_t wire_last_word[NumRealPorts];
logic [7:0] wire_gates[NumRealPorts];
byte unsigned wire_assembly[NumRealPorts][4][$];
bit wire_assembling[NumRealPorts][4];
int unsigned wire_assembly_tc[NumRealPorts][4];
int unsigned wire_core_next[NumRealPorts];
int unsigned wire_errors;
int unsigned wire_gate_words;
int unsigned wire_fragments[NumRealPorts];

function automatic void wire_error(input int p, input string message);
  wire_errors++;
  if (wire_errors <= ReportLimit) tb_fail($sformatf("port %0d wire: %s", p, message));
endfunction

function automatic void wire_track(input int p, input longint cycle);
  omp_xgmii_t word;
  word = port_xgmii_tx[p];
  if (word !== wire_last_word[p]) wire_gates[p] = port_gates[p];
  else wire_gates[p] &= port_gates[p];
  wire_last_word[p] = word;
  if (tx_ce[CoreDut][p]) begin
    wire_word(p, word, wire_gates[p], cycle);
    wire_last_word[p] = 'x;
  end
endfunction

function automatic void wire_word(input int p, input omp_xgmii_t word, input logic [7:0] gates,
                                  input longint cycle);
  pt_mpacket packet;
  bit carried;
  packet = wire_packet[p];
  carried = 1'b0;
  for (int lane = 0; lane < 4; lane++) begin
    byte unsigned value;
    bit control;
    value = word.data[8*lane+:8];
    control = word.ctrl[lane];
    if (packet == null) begin
      if (control && value == XgmiiStart && lane == 0) begin
        packet = new();
        packet.kind = -1;
        packet.start_cycle = cycle;
        wire_packet[p] = packet;
        carried = 1'b1;
      end else if (!control) begin
        wire_error(p, $sformatf("data outside an mPacket in cycle %0d", cycle));
      end
      continue;
    end
    carried = 1'b1;
    if (packet.kind < 0) begin
      if (control) begin
        wire_error(p, $sformatf("control character in a preamble in cycle %0d", cycle));
        wire_packet[p] = null;
        return;
      end
      packet.header.push_back(value);
      if (packet.header.size() == 7) begin
        if (packet.header[5] != 8'h55) begin
          packet.kind = KindContinue;
          packet.frame_number = omp_tb_pkg::code_index(packet.header[5], SmdC);
          if (packet.frame_number < 0) wire_error(p, $sformatf("unknown SMD 0x%02h", packet.header[5]));
        end else if (value == Sfd) begin
          packet.kind = KindExpress;
        end else if (omp_tb_pkg::code_index(value, SmdS) >= 0) begin
          packet.kind = KindStart;
          packet.frame_number = omp_tb_pkg::code_index(value, SmdS);
        end else begin
          packet.kind = KindOther;
        end
      end
      continue;
    end
    if (control) begin
      if (value != XgmiiTerminate) wire_error(p, $sformatf("mPacket ends with 0x%02h in cycle %0d", value, cycle));
      if (lane != 0) begin
        packet.word_gates.push_back(gates);
        packet.word_cycles.push_back(cycle);
      end
      wire_finish(p, packet);
      wire_packet[p] = null;
      return;
    end
    packet.bytes.push_back(value);
  end
  if (carried && packet != null) begin
    packet.word_gates.push_back(gates);
    packet.word_cycles.push_back(cycle);
  end
endfunction

function automatic logic [31:0] wire_crc(input byte unsigned bytes[$], input int unsigned count);
  return crc32_bytes(bytes, count);
endfunction

function automatic logic [31:0] crc_field(input byte unsigned bytes[$]);
  int unsigned n;
  n = bytes.size();
  return {bytes[n-1], bytes[n-2], bytes[n-3], bytes[n-4]};
endfunction

function automatic void wire_gate_check(input int p, input pt_mpacket packet, input int unsigned tc,
                                        input string what);
  foreach (packet.word_gates[i]) begin
    wire_gate_words++;
    if (!packet.word_gates[i][tc]) begin
      wire_error(p, $sformatf("%s of class %0d, %0d bytes, presented while its gate was closed: gates 0x%02h at word %0d of %0d, taken in cycle %0d, mPacket from cycle %0d",
                              what, tc, packet.bytes.size(), packet.word_gates[i], i,
                              packet.word_gates.size(), packet.word_cycles[i], packet.start_cycle));
      return;
    end
  end
endfunction

function automatic void wire_finish(input int p, input pt_mpacket packet);
  int n;
  n = packet.bytes.size();
  case (packet.kind)
    KindExpress: begin
      byte unsigned body[$];
      if (n < 64 || crc_field(packet.bytes) != wire_crc(packet.bytes, n - 4)) begin
        wire_error(p, $sformatf("express frame of %0d bytes with a bad FCS from cycle %0d", n,
                                packet.start_cycle));
        return;
      end
      body = packet.bytes[0:n-5];
      if (frame_ptp_type(body) >= 0) begin
        wire_gate_check(p, packet, PtpClass, "gPTP frame");
        wire_core_frame(p, body);
      end else begin
        wire_fabric_frame(p, body, 1'b0, packet.start_cycle);
        if (body.size() > 18) wire_gate_check(p, packet, body[18], "express frame");
      end
    end
    KindStart, KindContinue: begin
      int f;
      logic [31:0] crc;
      f = packet.frame_number;
      if (f < 0 || n < 5) return;
      wire_fragments[p]++;
      if (packet.kind == KindStart) begin
        if (wire_assembling[p][f]) wire_error(p, $sformatf("SMD-S %0d while frame %0d is open", f, f));
        wire_assembly[p][f].delete();
        wire_assembly_tc[p][f] = (n > 18) ? packet.bytes[18] : 0;
        wire_assembling[p][f] = 1'b1;
      end else if (!wire_assembling[p][f]) begin
        wire_error(p, $sformatf("continuation of frame %0d, which is not open", f));
        return;
      end
      wire_gate_check(p, packet, wire_assembly_tc[p][f], "preemptable fragment");
      for (int i = 0; i < n - 4; i++) wire_assembly[p][f].push_back(packet.bytes[i]);
      crc = wire_crc(wire_assembly[p][f], wire_assembly[p][f].size());
      if (crc_field(packet.bytes) == crc) begin
        wire_fabric_frame(p, wire_assembly[p][f], 1'b1, packet.start_cycle);
        wire_assembling[p][f] = 1'b0;
      end else if (crc_field(packet.bytes) != (crc ^ 32'hFFFF0000)) begin
        wire_error(p, $sformatf("fragment of frame %0d ends with neither its mCRC nor the FCS", f));
        wire_assembling[p][f] = 1'b0;
      end
    end
    default: wire_error(p, $sformatf("unexpected mPacket from cycle %0d", packet.start_cycle));
  endcase
endfunction

function automatic bit same_padded(input byte unsigned sent[$], input byte unsigned seen[$]);
  byte unsigned padded[$];
  padded = sent;
  while (padded.size() < MinFrameBytes) padded.push_back(8'd0);
  return padded == seen;
endfunction

function automatic void wire_core_frame(input int p, input byte unsigned body[$]);
  ts_frame expected;
  if (wire_core_next[p] >= msg_log[CoreDut][p].size()) begin
    wire_error(p, "gPTP frame on the wire that the core never sent");
    return;
  end
  expected = msg_log[CoreDut][p][wire_core_next[p]];
  wire_core_next[p]++;
  if (!same_padded(expected.bytes, body)) begin
    wire_error(p, $sformatf("gPTP frame %0d differs from the core's frame: %s", wire_core_next[p] - 1,
                            expected.describe()));
  end
endfunction

function automatic void wire_fabric_frame(input int p, input byte unsigned body[$], input bit was_preemptable,
                                          input longint start_cycle);
  int unsigned tc;
  int unsigned id;
  pt_fab_frame expected;
  if (body.size() < 19 || {body[12], body[13]} != 16'h88B5) begin
    wire_error(p, $sformatf("untagged frame from cycle %0d", start_cycle));
    return;
  end
  id = {body[14], body[15], body[16], body[17]};
  tc = body[18];
  if (tc >= NumClasses || fab_pending[p][tc].size() == 0) begin
    wire_error(p, $sformatf("frame %0d of class %0d that the fabric did not send", id, tc));
    return;
  end
  expected = fab_pending[p][tc].pop_front();
  if (expected.id != id) begin
    wire_error(p, $sformatf("class %0d: frame %0d on the wire, expected %0d next", tc, id, expected.id));
  end
  if (!same_padded(expected.bytes, body)) wire_error(p, $sformatf("frame %0d arrived changed", id));
  if (was_preemptable != preemptable(tc)) begin
    wire_error(p, $sformatf("frame %0d of class %0d went %s", id, tc,
                            was_preemptable ? "preemptable" : "express"));
  end
  fab_delivered[p][preemptable(tc)]++;
endfunction

// Gate schedules
typedef struct {
  logic [7:0] gates;
  longint interval_ns;
} pt_entry_t;

pt_entry_t gate_list[NumRealPorts][$];
longint gate_cycle_ns[NumRealPorts];
longint gate_base_ns[NumRealPorts];
bit gate_check_on[NumRealPorts];

// Next expected change
longint gate_due_ns[NumRealPorts];
logic [7:0] gate_due_state[NumRealPorts];
longint gate_due_cycle[NumRealPorts];
longint gate_cycle_index[NumRealPorts];
int gate_entry[NumRealPorts];
logic [7:0] gate_model_state[NumRealPorts];
logic [7:0] gate_seen[NumRealPorts];
int unsigned gate_changes[NumRealPorts];
int unsigned gate_gm_changes[NumRealPorts];
int unsigned gate_errors;
real gate_early_max;
real gate_late_max;
int gate_lag_max;

function automatic void gate_error(input int p, input string message);
  gate_errors++;
  if (gate_errors <= ReportLimit) tb_fail($sformatf("port %0d gates: %s", p, message));
endfunction

// Next entry boundary with a new state
function automatic void gate_next(input int p);
  longint start_ns;
  int n;
  n = gate_list[p].size();
  forever begin
    gate_entry[p]++;
    if (gate_entry[p] == n) begin
      gate_entry[p] = 0;
      gate_cycle_index[p]++;
    end
    start_ns = gate_base_ns[p] + gate_cycle_index[p] * gate_cycle_ns[p];
    for (int i = 0; i < gate_entry[p]; i++) start_ns += gate_list[p][i].interval_ns;
    if (gate_list[p][gate_entry[p]].gates != gate_model_state[p]) break;
  end
  gate_due_ns[p] = start_ns;
  gate_due_state[p] = gate_list[p][gate_entry[p]].gates;
  gate_model_state[p] = gate_due_state[p];
  gate_due_cycle[p] = -1;
endfunction

function automatic void gate_start(input int p);
  gate_model_state[p] = 8'hFF;
  gate_entry[p] = -1;
  gate_cycle_index[p] = 0;
  gate_next(p);
  gate_check_on[p] = 1'b1;
endfunction

function automatic void gate_monitor(input int p, input longint cycle);
  longint now_ns;
  logic [7:0] gates;
  gates = port_gates[p];
  if (!gate_check_on[p]) begin
    gate_seen[p] = gates;
    return;
  end
  now_ns = longint'(ptp_time[CoreDut].sec) * 1_000_000_000 + longint'(ptp_time[CoreDut].ns);
  if (gate_due_cycle[p] < 0 && now_ns >= gate_due_ns[p] - egress_latency_ns) gate_due_cycle[p] = cycle;

  if (gates !== gate_seen[p]) begin
    real deviation;
    deviation = wide_ns(reference_at_fs(CoreDut, clock_model[CoreDut].edge_fs(cycle)) -
                        (pt_wide_t'(gate_due_ns[p] - egress_latency_ns) <<< 32));
    gate_changes[p]++;
    if (gate_changes[p] == 1) begin
      $display("port %0d: gates 0x%02h from cycle %0d, ptp_time_i %0d ns", p, gates, cycle, now_ns);
    end
    if (gates !== gate_due_state[p]) begin
      gate_error(p, $sformatf("cycle %0d: gates 0x%02h, expected 0x%02h due at %0d ns", cycle, gates,
                              gate_due_state[p], gate_due_ns[p]));
    end else if (gate_due_cycle[p] < 0 || cycle > gate_due_cycle[p] + 2) begin
      gate_error(p, $sformatf("cycle %0d: change to 0x%02h due at %0d ns, time reached in cycle %0d",
                              cycle, gates, gate_due_ns[p], gate_due_cycle[p]));
    end else begin
      if (cycle - gate_due_cycle[p] > gate_lag_max) gate_lag_max = cycle - gate_due_cycle[p];
    end
    if (settled) begin
      gate_gm_changes[p]++;
      if (-deviation > gate_early_max) gate_early_max = -deviation;
      if (deviation > gate_late_max) gate_late_max = deviation;
    end
    if (settled && (deviation < -TimeErrorTargetNs ||
                    deviation > 3.0 * GateIncrementNs + TimeErrorTargetNs)) begin
      gate_error(p, $sformatf("cycle %0d: change to 0x%02h at grandmaster time %0.3f ns from its due time %0d ns",
                              cycle, gates, deviation, gate_due_ns[p] - egress_latency_ns));
    end
    gate_seen[p] = gates;
    gate_next(p);
  end else if (gate_due_cycle[p] >= 0 && cycle > gate_due_cycle[p] + 2) begin
    gate_error(p, $sformatf("cycle %0d: no change to 0x%02h due at %0d ns (time reached in cycle %0d)",
                            cycle, gate_due_state[p], gate_due_ns[p], gate_due_cycle[p]));
    gate_seen[p] = gate_due_state[p];
    gate_next(p);
  end
endfunction

// Gate lists. Class 7 carries the core's messages and is shut for one
// entry, so those messages also wait for their gate.
function automatic void gate_make_list(input int p);
  longint scale;
  scale = (speed == Speed10G) ? 1 : 3;
  gate_list[p].delete();
  gate_list[p].push_back('{gates: 8'h8F, interval_ns: 4000 * scale});
  gate_list[p].push_back('{gates: 8'hE0, interval_ns: 3000 * scale});
  gate_list[p].push_back('{gates: 8'h60, interval_ns: 1000 * scale});
  gate_list[p].push_back('{gates: 8'hFF, interval_ns: 2000 * scale});
  if (p == 1) begin
    gate_list[p][1].gates = 8'hC0;
    gate_list[p][3].gates = 8'hAF;
  end
  gate_cycle_ns[p] = 0;
  for (int i = 0; i < gate_list[p].size(); i++) gate_cycle_ns[p] += gate_list[p][i].interval_ns;
endfunction

// List programming and config change
task automatic gate_program(input int p, input longint base_ns);
  int t;
  logic [31:0] status;
  logic [31:0] words[3];
  longint cct_ns;
  longint seconds;
  t = port_target(p);
  gate_base_ns[p] = base_ns;
  for (int i = 0; i < gate_list[p].size(); i++) begin
    apb_write(t, omp_tb_pkg::RegAdminList + 16'(8 * i), {16'd0, gate_list[p][i].gates, 8'd0});
    apb_write(t, omp_tb_pkg::RegAdminList + 16'(8 * i + 4), 32'(gate_list[p][i].interval_ns));
  end
  seconds = base_ns / 1_000_000_000;
  apb_write(t, omp_tb_pkg::RegAdminListLen, 32'(gate_list[p].size()));
  apb_write(t, omp_tb_pkg::RegAdminCycleTime, 32'(gate_cycle_ns[p]));
  apb_write(t, omp_tb_pkg::RegAdminCycleExt, 32'd0);
  apb_write(t, omp_tb_pkg::RegAdminBaseNs, 32'(base_ns % 1_000_000_000));
  apb_write(t, omp_tb_pkg::RegAdminBaseSecLo, seconds[31:0]);
  apb_write(t, omp_tb_pkg::RegAdminBaseSecHi, {16'd0, seconds[47:32]});
  gate_start(p);
  apb_write(t, omp_tb_pkg::RegGclConfigChange, 32'd1);
  for (int i = 0; i < 2000; i++) begin
    reg_read(t, omp_tb_pkg::RegGclStatus, status);
    if (status[0]) break;
  end
  tb_check(status[0], $sformatf("port %0d: CONFIG_PENDING never set", p));
  for (int i = 0; i < 3; i++) reg_read(t, omp_tb_pkg::RegCctNs + 16'(4 * i), words[i]);
  cct_ns = longint'({words[2][15:0], words[1]}) * 1_000_000_000 + longint'(words[0]);
  tb_check(cct_ns == base_ns, $sformatf("port %0d: CCT %0d ns, expected the base time %0d ns", p,
                                        cct_ns, base_ns));
  $display("port %0d: list of %0d entries, cycle %0d ns, from %0d ns", p, gate_list[p].size(),
           gate_cycle_ns[p], base_ns);
endtask

// Received frames of the real ports
int unsigned port_rx_frames[NumRealPorts];

function automatic void port_rx_monitor(input int p);
  if (port_rx_req[p].valid === 1'b1 && port_rx_req[p].last === 1'b1) port_rx_frames[p]++;
endfunction

// Every cycle of the core under test
task automatic dut_cycle_done(input longint cycle);
  for (int p = 0; p < NumRealPorts; p++) begin
    collect_core_frame(p, cycle);
    fabric_step(p);
    wire_track(p, cycle);
    gate_monitor(p, cycle);
    port_rx_monitor(p);
  end
endtask

// Port counters after the drain
task automatic check_port_counters(input int p);
  int t;
  logic [31:0] value;
  int unsigned peer_sent;
  int unsigned peer_old;
  ts_frame peer_frames[$];
  t = port_target(p);
  for (int c = 0; c < NumClasses; c++) begin
    reg_read(t, omp_tb_pkg::RegTxOverrun + 16'(4 * c), value);
    tb_check(value == 0, $sformatf("port %0d: TX_OVERRUN[%0d] reads %0d", p, c, value));
    reg_read(t, omp_tb_pkg::RegDropSdu + 16'(4 * c), value);
    tb_check(value == 0, $sformatf("port %0d: DROP_SDU[%0d] reads %0d", p, c, value));
    reg_read(t, omp_tb_pkg::RegDropRoom + 16'(4 * c), value);
    tb_check(value == 0, $sformatf("port %0d: DROP_ROOM[%0d] reads %0d", p, c, value));
    reg_read(t, omp_tb_pkg::RegDropError + 16'(4 * c), value);
    tb_check(value == ((c == PtpClass) ? core_cut[p] : 0), $sformatf(
             "port %0d: DROP_ERROR[%0d] reads %0d", p, c, value));
  end
  reg_read(t, omp_tb_pkg::RegAbandon, value);
  tb_check(value == 0, $sformatf("port %0d: ABANDON reads %0d", p, value));
  // The core's messages never stop, so one frame may be in flight
  reg_read(t, omp_tb_pkg::RegTxExpress, value);
  tb_check(int'(value) - int'(fab_delivered[p][0] + wire_core_next[p]) inside {[-1:1]}, $sformatf(
           "port %0d: TX_EXPRESS reads %0d, %0d fabric and %0d core frames seen on the wire", p, value,
           fab_delivered[p][0], wire_core_next[p]));
  reg_read(t, omp_tb_pkg::RegTxPreempt, value);
  tb_check(value == fab_accepted[p][1], $sformatf("port %0d: TX_PREEMPT reads %0d, expected %0d", p,
                                                   value, fab_accepted[p][1]));
  reg_read(t, omp_tb_pkg::RegFragCountTx, value);
  $display("port %0d: %0d express and %0d preemptable fabric frames, %0d core frames, %0d fragments on the wire, %0d continuations",
           p, fab_accepted[p][0], fab_accepted[p][1], msg_log[CoreDut][p].size(), wire_fragments[p], value);
  tb_check(fab_delivered[p][0] == fab_accepted[p][0] && fab_delivered[p][1] == fab_accepted[p][1],
           $sformatf("port %0d: %0d/%0d express and %0d/%0d preemptable frames reached the wire", p,
                     fab_delivered[p][0], fab_accepted[p][0], fab_delivered[p][1], fab_accepted[p][1]));
  tb_check(msg_log[CoreDut][p].size() - wire_core_next[p] <= 2, $sformatf(
           "port %0d: %0d of %0d core frames reached the wire", p, wire_core_next[p],
           msg_log[CoreDut][p].size()));
  tb_check(!traffic_run || (fab_accepted[p][0] > 10 && fab_accepted[p][1] > 10), $sformatf(
           "port %0d: too little traffic (%0d express, %0d preemptable)", p, fab_accepted[p][0],
           fab_accepted[p][1]));
  peer_frames = tx_frames[far_core[CoreDut][p]][far_port[CoreDut][p]];
  peer_sent = peer_frames.size();
  peer_old = 0;
  foreach (peer_frames[i]) if (peer_frames[i].medium_fs < now_fs() - 64'sd5_000_000_000) peer_old++;
  tb_check(port_rx_frames[p] >= peer_old && port_rx_frames[p] <= peer_sent, $sformatf(
           "port %0d: %0d frames handed to the fabric, the peer sent %0d (%0d more than 5 us ago)", p,
           port_rx_frames[p], peer_sent, peer_old));
  tb_check(merge_aborts[p] == core_cut[p], $sformatf(
           "port %0d: the merge ended %0d core frames with error, %0d were cut", p, merge_aborts[p],
           core_cut[p]));
endtask

// Capture of the link of port 0 at the core's end. Rate offsets are
// expected within 10^-8 once peer delay runs, and within 250 ppm before,
// when the core may not have measured its ratios yet.
localparam real CaptureRateTolerance = 21990.0;
localparam real CaptureEarlyRateTolerance = 549755814.0;
longint pd_ready_fs;
localparam real CaptureSubnsTolerance = 1.0e-6;

int capture_fd;
int expected_fd;
int unsigned capture_count;

function automatic void pcap_u32(input int fd, input logic [31:0] value);
  for (int i = 0; i < 4; i++) $fwrite(fd, "%c", value[8*i+:8]);
endfunction

function automatic void pcap_u16(input int fd, input logic [15:0] value);
  for (int i = 0; i < 2; i++) $fwrite(fd, "%c", value[8*i+:8]);
endfunction

function automatic void expect_field(input string field, input string value, input real tolerance = 0.0);
  if (tolerance == 0.0) $fwrite(expected_fd, "%0d\t%s\t%s\n", capture_count, field, value);
  else $fwrite(expected_fd, "%0d\t%s\t%s\t%0.9f\n", capture_count, field, value, tolerance);
endfunction

function automatic void expect_int(input string field, input longint value, input real tolerance = 0.0);
  expect_field(field, $sformatf("%0d", value), tolerance);
endfunction

// Frame look-ups
function automatic ts_frame latest_before(input ts_frame frames[$], input omp_ts_msg_e kind,
                                          input longint before_fs);
  for (int i = frames.size() - 1; i >= 0; i--) begin
    if (frames[i].medium_fs < before_fs && frames[i].is_type(kind)) return frames[i];
  end
  return null;
endfunction

function automatic ts_frame find_seq(input ts_frame frames[$], input omp_ts_msg_e kind,
                                     input logic [15:0] seq_id, input longint before_fs);
  for (int i = frames.size() - 1; i >= 0; i--) begin
    if (frames[i].medium_fs < before_fs && frames[i].is_type(kind) && frames[i].ptp.seq_id == seq_id) begin
      return frames[i];
    end
  end
  return null;
endfunction

// Stamp fields
function automatic void expect_stamp(input string prefix, input longint stamp);
  longint whole_ns;
  whole_ns = stamp >>> 16;
  expect_int({prefix, ".seconds"}, whole_ns / 1_000_000_000);
  expect_int({prefix, ".nanoseconds"}, whole_ns % 1_000_000_000);
  expect_int("ptp.v2.correction.ns", 0);
  expect_field("ptp.v2.correction.subns", $sformatf("%0.9f", real'(stamp & 16'hFFFF) / TwoPow16),
               CaptureSubnsTolerance);
endfunction

// preciseOriginTimestamp of a Follow_Up of the core under test: the
// grandmaster time of the grandmaster's own Sync, which is this Sync in
// grandmaster mode and otherwise the Slave Sync that triggered it. Seconds
// are left out within a nanosecond or two of a second's end.
function automatic void expect_origin(input ts_frame sync);
  ts_frame source;
  longint origin_fs;
  longint gm_ns;
  longint ns;
  origin_fs = sync.medium_fs;
  if (!dut_grandmaster) begin
    source = latest_before(rx_frames[CoreDut][DutGmPort], MsgSync, sync.medium_fs);
    if (source != null) source = find_seq(tx_frames[CoreGm][0], MsgSync, source.ptp.seq_id, source.medium_fs);
    if (source == null) return;
    origin_fs = source.medium_fs;
  end
  gm_ns = longint'(gm_at_fs(origin_fs) >>> 32);
  ns = gm_ns % 1_000_000_000;
  expect_int("ptp.v2.fu.preciseorigintimestamp.nanoseconds", ns, 1.0);
  if (ns >= 2 && ns < 1_000_000_000 - 2) begin
    expect_int("ptp.v2.fu.preciseorigintimestamp.seconds", gm_ns / 1_000_000_000);
  end
endfunction

// Expected fields of one frame. Sequence numbers start again after a reset
// of the core under test.
longint dut_reset_fs = -1;
bit capture_restarted;
logic [15:0] capture_seq[2][16];
bit capture_seq_seen[2][16];

function automatic void expect_frame(input ts_frame frame, input int side);
  int sender;
  int sender_port;
  int responder;
  int responder_port;
  ts_ptp_msg msg;
  ts_frame request;
  ts_frame response;
  ts_frame sync;
  logic [15:0] expected_seq;
  ts_frame own[$];
  ts_frame other[$];
  msg = frame.ptp;
  if (side == 0) begin
    own = tx_frames[CoreDut][0];
    other = rx_frames[CoreDut][0];
  end else begin
    own = rx_frames[CoreDut][0];
    other = tx_frames[CoreDut][0];
  end
  sender = (side == 0) ? CoreDut : CorePeerA;
  sender_port = 0;
  responder = sender;
  responder_port = 0;

  expect_int("ptp.v2.majorsdoid", 1);
  expect_int("ptp.v2.messagetype", msg.msg_type);
  expect_int("ptp.v2.versionptp", 2);
  expect_int("ptp.v2.minorversionptp", 1);
  expect_int("ptp.v2.domainnumber", 0);
  expect_int("ptp.v2.minorsdoid", 0);
  expect_field("ptp.v2.clockidentity", $sformatf("0x%016h", core_clock_id(sender)));
  expect_int("ptp.v2.sourceportid", sender_port + 1);
  expect_int("ptp.v2.messagetypespecific", 0);

  case (msg.msg_type)
    MsgSync, MsgPdelayReq: begin
      if (side == 0 && dut_reset_fs >= 0 && frame.medium_fs > dut_reset_fs && !capture_restarted) begin
        capture_restarted = 1'b1;
        for (int k = 0; k < 16; k++) capture_seq_seen[0][k] = 1'b0;
      end
      expected_seq = capture_seq_seen[side][msg.msg_type] ? capture_seq[side][msg.msg_type] + 16'd1 :
          ((msg.msg_type == MsgSync) ? SyncSeqStart : 16'd65528);
      capture_seq[side][msg.msg_type] = expected_seq;
      capture_seq_seen[side][msg.msg_type] = 1'b1;
      expect_int("ptp.v2.sequenceid", expected_seq);
      expect_int("ptp.v2.messagelength", (msg.msg_type == MsgSync) ? LenSync : LenPdelay);
      expect_int("ptp.v2.flags", (msg.msg_type == MsgSync) ? 16'h0208 : 16'h0008);
      expect_int("ptp.v2.controlfield", (msg.msg_type == MsgSync) ? 0 : 5);
      expect_int("ptp.v2.logmessageperiod", (msg.msg_type == MsgSync) ? sync_log : pdelay_log);
      if (msg.msg_type == MsgPdelayReq) expect_int("ptp.v2.correction.ns", 0);
    end

    MsgFollowUp: begin
      sync = latest_before(own, MsgSync, frame.medium_fs);
      expect_int("ptp.v2.messagelength", LenFollowUp);
      expect_int("ptp.v2.flags", 16'h0008);
      expect_int("ptp.v2.controlfield", 2);
      expect_int("ptp.v2.logmessageperiod", sync_log);
      expect_int("ptp.as.fu.tlvType", 3);
      expect_int("ptp.as.fu.lengthField", 28);
      expect_int("ptp.as.fu.organizationId", 24'h0080C2);
      expect_int("ptp.as.fu.organizationSubType", 1);
      if (sync == null) begin
        expect_int("ptp.v2.sequenceid", -1);
      end else begin
        longint gm_ns;
        longint origin_ns;
        bit early;
        expect_int("ptp.v2.sequenceid", sync.ptp.seq_id);

        // Origin and correction of the Sync's departure
        gm_ns = longint'(reference_at_fs(CoreDut, sync.medium_fs) >>> 32);
        origin_ns = longint'(msg.body_sec) * 1_000_000_000 + longint'(msg.body_ns);
        early = sync.medium_fs < pd_ready_fs;
        expect_int("ptp.v2.correction.ns", gm_ns - origin_ns, early ? 10.0 : 1.0);
        expect_int("ptp.as.fu.cumulativeScaledRateOffset", dut_grandmaster ? 0 :
                   longint'((gm_rate() / local_rate(CoreDut) - 1.0) * 2.0 ** 41),
                   dut_grandmaster ? 0.0 : early ? CaptureEarlyRateTolerance : CaptureRateTolerance);
        if (settled && sync.medium_fs >= settled_fs) expect_origin(sync);
      end
    end

    MsgPdelayResp, MsgPdelayRespFollowUp: begin
      expect_int("ptp.v2.messagelength", LenPdelay);
      expect_int("ptp.v2.flags", (msg.msg_type == MsgPdelayResp) ? 16'h0208 : 16'h0008);
      expect_int("ptp.v2.controlfield", 5);
      expect_int("ptp.v2.logmessageperiod", 127);
      if (msg.msg_type == MsgPdelayResp) begin
        // Request and its receipt stamp
        request = latest_before(other, MsgPdelayReq, frame.medium_fs);
        if (request == null) begin
          expect_int("ptp.v2.sequenceid", -1);
          return;
        end
        expect_int("ptp.v2.sequenceid", request.ptp.seq_id);
        expect_field("ptp.v2.pdrs.requestingportidentity", $sformatf("0x%016h", request.ptp.source_clock));
        expect_int("ptp.v2.pdrs.requestingsourceportid", request.ptp.source_port);
        request = find_seq(rx_frames[responder][responder_port], MsgPdelayReq, request.ptp.seq_id,
                           frame.medium_fs + 1);
        if (request == null || !request.spec_valid) expect_int("ptp.v2.pdrs.requestreceipttimestamp.seconds", -1);
        else expect_stamp("ptp.v2.pdrs.requestreceipttimestamp", request.spec_stamp);
      end else begin
        response = latest_before(own, MsgPdelayResp, frame.medium_fs);
        if (response == null) begin
          expect_int("ptp.v2.sequenceid", -1);
          return;
        end
        expect_int("ptp.v2.sequenceid", response.ptp.seq_id);
        expect_field("ptp.v2.pdfu.requestingportidentity", $sformatf("0x%016h", response.ptp.requesting_clock));
        expect_int("ptp.v2.pdfu.requestingsourceportid", response.ptp.requesting_port);
        response = find_seq(tx_frames[responder][responder_port], MsgPdelayResp, response.ptp.seq_id,
                            frame.medium_fs + 1);
        if (response == null || !response.spec_valid) expect_int("ptp.v2.pdfu.responseorigintimestamp.seconds", -1);
        else expect_stamp("ptp.v2.pdfu.responseorigintimestamp", response.spec_stamp);
      end
    end

    default: expect_int("ptp.v2.messagetype", -1);
  endcase
endfunction

// Follow_Ups of the core under test after settling
real follow_up_error_max;
int unsigned follow_up_checks;

function automatic void check_follow_ups();
  for (int p = 0; p < NumRealPorts; p++) begin
    foreach (tx_frames[CoreDut][p][i]) begin
      ts_frame frame;
      ts_frame sync;
      pt_wide_t carried;
      real error_ns;
      frame = tx_frames[CoreDut][p][i];
      if (!frame.is_type(MsgFollowUp)) continue;
      sync = latest_before(tx_frames[CoreDut][p], MsgSync, frame.medium_fs);
      if (sync == null || sync.ptp.seq_id != frame.ptp.seq_id || !settled || sync.medium_fs < settled_fs) continue;
      carried = wide_of(frame.ptp.body_sec, frame.ptp.body_ns, 16'd0) + (pt_wide_t'(frame.ptp.correction) <<< 16);
      error_ns = wide_ns(carried - reference_at_fs(CoreDut, sync.medium_fs));
      if (error_ns < 0) error_ns = -error_ns;
      if (error_ns > follow_up_error_max) follow_up_error_max = error_ns;
      follow_up_checks++;
    end
  end
  if (settled) tb_check(follow_up_checks > 0, "no Follow_Up of the core under test checked");
  $display("%0d Follow_Ups checked against the grandmaster time of their Sync's departure", follow_up_checks);
endfunction

// Grandmaster ns per true ns
function automatic real gm_rate();
  return (real'(gm_inc) / TwoPow32) / (real'(clock_model[gm_core].period_fs) / 1.0e6);
endfunction

function automatic void write_capture(input string dir);
  ts_frame frames[$];
  int sides[$];
  int i;
  int j;
  string capture_path;
  string expected_path;

  // Both directions in medium order
  i = 0;
  j = 0;
  while (i < tx_frames[CoreDut][0].size() || j < rx_frames[CoreDut][0].size()) begin
    bit take_tx;
    take_tx = j >= rx_frames[CoreDut][0].size() ||
        (i < tx_frames[CoreDut][0].size() &&
         tx_frames[CoreDut][0][i].medium_fs <= rx_frames[CoreDut][0][j].medium_fs);
    if (take_tx) begin
      frames.push_back(tx_frames[CoreDut][0][i++]);
      sides.push_back(0);
    end else begin
      frames.push_back(rx_frames[CoreDut][0][j++]);
      sides.push_back(1);
    end
  end

  capture_path = {dir, "/capture.pcap"};
  expected_path = {dir, "/capture_expected.tsv"};
  capture_fd = $fopen(capture_path, "wb");
  expected_fd = $fopen(expected_path, "w");
  if (capture_fd == 0 || expected_fd == 0) begin
    tb_fail($sformatf("cannot write %s or %s", capture_path, expected_path));
    return;
  end

  // Nanosecond pcap, Ethernet
  pcap_u32(capture_fd, 32'hA1B23C4D);
  pcap_u16(capture_fd, 16'd2);
  pcap_u16(capture_fd, 16'd4);
  pcap_u32(capture_fd, 32'd0);
  pcap_u32(capture_fd, 32'd0);
  pcap_u32(capture_fd, 32'd65535);
  pcap_u32(capture_fd, 32'd1);

  capture_count = 0;
  foreach (frames[k]) begin
    longint t_ns;
    int unsigned length;
    tb_check(frames[k].fcs_ok && !frames[k].error_end && frames[k].sfd_ok,
             $sformatf("gPTP frame with a bad FCS or delimiter on the captured link: %s",
                       frames[k].describe()));
    capture_count++;
    t_ns = frames[k].medium_fs / FsPerNs;
    length = frames[k].bytes.size() - 4;
    pcap_u32(capture_fd, 32'(t_ns / 1_000_000_000));
    pcap_u32(capture_fd, 32'(t_ns % 1_000_000_000));
    pcap_u32(capture_fd, length);
    pcap_u32(capture_fd, length);
    for (int b = 0; b < length; b++) $fwrite(capture_fd, "%c", frames[k].bytes[b]);
    expect_frame(frames[k], sides[k]);
  end
  $fclose(capture_fd);
  $fclose(expected_fd);
  $display("capture: %0d gPTP frames of the link of port 0 in %s", capture_count, capture_path);
  tb_check(capture_count > 0, "capture: no gPTP frame on the link of port 0");
endfunction

// Bring-up, peer delay and lock
bit pd_ready;

task automatic pt_bring_up();
  longint locked_cycle;
  longint pd_ready_cycle;
  harness_start();
  list_link_ends();
  $display("core %0d is %s", CoreDut, dut_grandmaster ? "the grandmaster" : "a bridge, Slave on port 2");
  for (int c = 0; c < NumCores; c++) begin
    if (!core_used[c]) continue;
    fork
      automatic int core = c;
      begin
        bit is_gm;
        is_gm = (core == CoreGm) || (core == CoreDut && dut_grandmaster);
        configure_core(core, is_gm);
        if (core == CoreDut) begin
          configure_core_port(core, 0, RoleMaster);
          configure_core_port(core, 1, RoleMaster);
          if (!dut_grandmaster) configure_core_port(core, DutGmPort, RoleSlave);
        end else begin
          configure_core_port(core, 0, (core == CoreGm) ? RoleMaster : RoleSlave);
        end
      end
    join_none
  end
  for (int p = 0; p < NumRealPorts; p++) begin
    fork
      automatic int port = p;
      configure_real_port(port);
    join_none
  end
  wait fork;
  start_grandmaster(dut_grandmaster ? CoreDut : CoreGm);
  set_reference_offsets();

  wait_peer_delay(pd_ready);
  pd_ready_cycle = edge_count[CoreDut];
  pd_ready_fs = now_fs();
  synced = pd_ready;
  if (pd_ready) check_peer_delay("peer delay up");
  for (int c = 0; c < NumCores && synced; c++) begin
    if (!core_used[c] || c == gm_core) continue;
    wait_locked(c, 400 * interval_cycles(sync_log), locked_cycle);
    if (locked_cycle < 0) synced = 1'b0;
    else $display("core %0d: locked %0.1f sync intervals after peer delay was up", c,
                  real'(locked_cycle - pd_ready_cycle) / real'(interval_cycles(sync_log)));
  end
endtask

// Gate lists of both ports
task automatic pt_program_gates(output longint first_due);
  longint capture_edge;
  pt_wide_t now_value;
  longint now_ns;
  for (int p = 0; p < NumRealPorts; p++) gate_make_list(p);
  capture_sync(CoreDut, capture_edge, now_value);
  now_ns = longint'(now_value >>> 32);
  first_due = ((now_ns + 60_000) / gate_cycle_ns[0] + 1) * gate_cycle_ns[0];
  for (int p = 0; p < NumRealPorts; p++) begin
    fork
      automatic int port = p;
      gate_program(port, first_due + port * 2500);
    join_none
  end
  wait fork;
endtask

function automatic longint dut_time_ns();
  return longint'(ptp_time[CoreDut].sec) * 1_000_000_000 + longint'(ptp_time[CoreDut].ns);
endfunction

// Final checks and figures
task automatic pt_finish(input string dir);
  check_grandmaster_model();
  if (pd_ready) check_peer_delay("end of test");
  for (int p = 0; p < NumRealPorts; p++) check_port_counters(p);
  check_follow_ups();
  write_capture(dir);

  for (int p = 0; p < NumRealPorts; p++) begin
    tb_check(gate_changes[p] >= 8, $sformatf("port %0d: only %0d gate changes checked", p, gate_changes[p]));
    $display("port %0d: %0d gate changes checked, %0d of them in grandmaster time", p, gate_changes[p],
             gate_gm_changes[p]);
  end
  $display("wire: %0d words checked against their gates", wire_gate_words);
  tb_check(wire_gate_words > 0, "wire: no word checked against its gate");
  $display("MEASURE gate_lag_cycles %0d", gate_lag_max);
  if (pd_ready) begin
    measure("link_delay_error_ns", delay_error_max, "ns", DelayTargetNs);
    $display("MEASURE neighbor_rate_ratio_error %0.3e", nrr_error_max);
  end
  if (settled) begin
    measure("gate_early_ns", gate_early_max, "ns", TimeErrorTargetNs);
    measure("gate_late_ns", gate_late_max, "ns", 3.0 * GateIncrementNs + TimeErrorTargetNs);
    measure("follow_up_error_ns", follow_up_error_max, "ns", TimeErrorTargetNs);
    for (int c = 0; c < NumCores; c++) begin
      if (!core_used[c] || c == gm_core) continue;
      tb_check(time_samples[c] >= 4, $sformatf("core %0d: only %0d time error samples", c, time_samples[c]));
      measure($sformatf("time_error_core%0d_ns", c), time_error_max[c], "ns", TimeErrorTargetNs);
    end
  end
endtask

// Core as a bridge, or the grandmaster with +DUT_GM, under traffic. Without
// peer delay the lists still run on the core's own time, so that the port
// side is checked.
task automatic pt_gate_test();
  longint first_due;
  longint run_ns;
  longint settle_cycle;
  int value;
  string dir;

  dir = "build/ts_ports";
  if ($value$plusargs("CAPTURE_DIR=%s", dir)) begin end
  run_ns = 200_000;
  if ($value$plusargs("RUN_US=%d", value)) run_ns = longint'(value) * 1000;

  traffic_on = 1'b1;
  pt_bring_up();
  pt_program_gates(first_due);

  // Time error after settling
  if (synced) begin
    settle_cycle = edge_count[CoreDut] + SettleIntervals * interval_cycles(sync_log);
    wait_until_edge(CoreDut, settle_cycle);
    settled = 1'b1;
    settled_fs = now_fs();
    sampling_on = 1'b1;
    for (int c = 0; c < NumCores; c++) begin
      if (!core_used[c] || c == gm_core) continue;
      fork
        automatic int core = c;
        time_error_loop(core);
      join_none
    end
  end
  do begin
    wait_cycles(CoreDut, 5000);
  end while (dut_time_ns() < first_due + run_ns ||
             (settled && edge_count[CoreDut] < settle_cycle + 8 * interval_cycles(sync_log)));
  sampling_on = 1'b0;
  wait fork;

  // Drain
  traffic_on = 1'b0;
  wait_cycles(CoreDut, 40000);
  pt_finish(dir);
endtask

// First list closing the class of a long express frame at its
// ConfigChangeTime. The frame reaches the head of its queue under the admin
// states, too late to end before that time, so it must wait for its gate.
task automatic pt_first_list_test();
  longint first_due;
  string dir;
  dir = "build/ts_ports";
  if ($value$plusargs("CAPTURE_DIR=%s", dir)) begin end

  pt_bring_up();
  pt_program_gates(first_due);
  for (int p = 0; p < NumRealPorts; p++) begin
    fork
      automatic int port = p;
      begin
        pt_fab_frame frame;
        while (dut_time_ns() < first_due + port * 2500 - 1800) wait_edge(CoreDut);
        frame = fab_make(port, (port == 0) ? 6 : 5);
        while (frame.bytes.size() < 1500) frame.bytes.push_back(8'($urandom));
        fab_directed[port].push_back(frame);
        $display("port %0d: frame %0d of class %0d, %0d bytes, offered 1800 ns before the list starts",
                 port, frame.id, frame.tc, frame.bytes.size());
      end
    join_none
  end
  wait fork;
  while (dut_time_ns() < first_due + 30_000) wait_cycles(CoreDut, 1000);
  pt_finish(dir);
endtask

// Reset of the core under test alone while the merge is inside one of its
// frames. The merge must end that frame with error when the core starts
// again, the port must drop it, and the synchronized time must run on.
task automatic pt_core_reset_test();
  longint first_due;
  longint release_cycle;
  string dir;
  dir = "build/ts_ports";
  if ($value$plusargs("CAPTURE_DIR=%s", dir)) begin end

  traffic_on = 1'b1;
  pt_bring_up();
  pt_program_gates(first_due);
  while (dut_time_ns() < first_due + 20_000) wait_cycles(CoreDut, 1000);

  // Reset inside a frame of port 0. The core takes rst_n in on the clock and
  // sends on in this cycle and the next, so the frame must have words left
  // past them, and it is cut when the core enters reset.
  forever begin
    wait_negedge(CoreDut);
    if (core_current[0] != null && msg_req[CoreDut][0].valid === 1'b1 &&
        core_current[0].bytes.size() + 16 <= core_len[0]) break;
  end
  rst_n[CoreDut] = 1'b0;
  dut_reset_fs = now_fs();
  wait_until_edge(CoreDut, edge_count[CoreDut] + 2);
  wait_negedge(CoreDut);
  for (int p = 0; p < NumRealPorts; p++) begin
    if (core_current[p] != null) begin
      core_cut[p]++;
      $display("port %0d: core frame cut after %0d bytes by a reset in cycle %0d", p,
               core_current[p].bytes.size(), edge_count[CoreDut]);
      core_current[p] = null;
    end
  end
  wait_cycles(CoreDut, 20);
  wait_negedge(CoreDut);
  rst_n[CoreDut] = 1'b1;
  release_cycle = edge_count[CoreDut];
  wait_until_edge(CoreDut, release_cycle + 3);

  // Same settings again, and the clock must not have moved
  configure_core(CoreDut, 1'b1);
  configure_core_port(CoreDut, 0, RoleMaster);
  configure_core_port(CoreDut, 1, RoleMaster);
  check_grandmaster_model();
  while (dut_time_ns() < first_due + 150_000) wait_cycles(CoreDut, 1000);
  tb_check(merge_aborts[0] >= 1, "port 0: the merge never ended the cut frame");

  traffic_on = 1'b0;
  wait_cycles(CoreDut, 40000);
  pt_finish(dir);
endtask

