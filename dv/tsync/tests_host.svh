// Host writes that meet traffic: frame identity, lowered egress time-outs and a register sweep
task automatic run_host_test(input string name, output bit found);
  found = 1'b1;
  if (test_name_is(name, "ts_host_frame_identity")) host_identity_test();
  else if (test_name_is(name, "ts_host_egress_lowered")) host_egress_lowered_test();
  else if (test_name_is(name, "ts_host_reg_sweep")) host_sweep_test();
  else found = 1'b0;
endtask

localparam longint HostTickCycles = longint'(CoreCfg.tick_cycles);
localparam int unsigned HostFrameSync = 14 + LenSync;
localparam int unsigned HostFrameFollowUp = 14 + LenFollowUp;
localparam int unsigned HostFramePdelay = 14 + LenPdelay;

longint host_tick_fs;
int host_sync_log;
int host_pdelay_log;

// Identity registers of one core from a cycle on
typedef struct {
  longint from_cycle;
  logic [63:0] clock_id;
  logic [7:0] domain;
  logic [2:0] tc;
  logic [47:0] mac[NumPorts];
} host_identity_t;

host_identity_t host_identity[NumCores][$];
int unsigned host_identity_checked[NumCores];

// Set-up

function automatic void host_oscillators();
  if (!$test$plusargs("PPM0=")) core_ppm[0] = 60.0;
  if (!$test$plusargs("PPM1=")) core_ppm[1] = -40.0;
endfunction

task automatic host_wait_ticks(input real count);
  wait_us(real'(host_tick_fs) * count / 1.0e9);
endtask

task automatic host_wait_capable(input int c, input int p, input real limit_ticks);
  logic [31:0] status;
  longint limit_fs;
  limit_fs = now_fs() + longint'(limit_ticks * real'(host_tick_fs));
  do begin
    wait_us(1.0);
    reg_read(c, port_addr(p, PortPdStatus), status);
  end while (status[0] != 1'b1 && now_fs() < limit_fs);
  tb_check(status[0] == 1'b1, $sformatf("core %0d port %0d: not asCapable after %0.1f ticks", c, p,
                                        limit_ticks));
endtask

// Two cores joined port to port. Core 0 becomes the grandmaster once its
// ports are asCapable, core 1 is a bridge with the roles given.
task automatic host_bring_up(input int sync_log, input int pdelay_log, input int unsigned egress_ticks,
                             input omp_ts_role_e role1[NumPorts]);
  host_oscillators();
  num_cores = 2;
  host_sync_log = sync_log;
  host_pdelay_log = pdelay_log;
  err_log_interval = pdelay_log;
  for (int p = 0; p < NumPorts; p++) begin
    void'(err_join(0, p, 1, p, err_random_delay_fs(), err_random_delay_fs()));
  end
  harness_start();
  host_tick_fs = pdelay_interval_fs(-16);
  err_tick_fs_value = host_tick_fs;
  for (int c = 0; c < 2; c++) begin
    fork
      automatic int core = c;
      begin
        configure_core(core);
        apb_write(core, RegPdCtrl, {16'd0, 8'(egress_ticks), 4'd15, 4'd8});
        apb_write(core, RegSyncCtrl, {24'd0, 8'(sync_log)});
        for (int p = 0; p < NumPorts; p++) begin
          configure_port(core, p, (core == 0) ? RoleMaster : role1[p], pdelay_log);
        end
      end
    join_none
  end
  wait fork;
  for (int p = 0; p < NumPorts; p++) host_wait_capable(0, p, 40.0);
  regs_set_grandmaster(0, 1'b1);
endtask

// Write with its setup cycle S known. The register holds the new value from
// cycle S + 2 on.
task automatic host_write(input int c, input logic [15:0] addr, input logic [31:0] data,
                          output longint setup_cycle, output logic slverr);
  logic [31:0] rdata;
  int unsigned wait_states;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  setup_cycle = edge_count[c];
  apb_access_from(c, 1'b1, addr, data, rdata, slverr, wait_states);
  apb_busy[c] = 1'b0;
endtask

// Identity history

function automatic void host_identity_start(input int c);
  host_identity_t entry;
  entry.from_cycle = edge_count[c];
  entry.clock_id = core_clock_id(c);
  entry.domain = cfg_domain[c];
  entry.tc = cfg_ptp_tc[c];
  for (int p = 0; p < NumPorts; p++) entry.mac[p] = port_mac(c, p);
  host_identity[c].delete();
  host_identity[c].push_back(entry);
endfunction

function automatic host_identity_t host_identity_at(input int c, input longint cycle);
  host_identity_t entry;
  entry = host_identity[c][0];
  foreach (host_identity[c][i]) if (host_identity[c][i].from_cycle <= cycle) entry = host_identity[c][i];
  return entry;
endfunction

// CTRL write. The harness checks the class of every first word at the edge
// that ends its first offer, so its copy changes between two such checks:
// a request taken in S + 1 is checked at the edge that ends S + 2 with the
// old class, one taken in S + 2 at the edge that ends S + 3 with the new.
task automatic host_ctrl_write(input int c, input logic [31:0] data, output longint setup_cycle,
                               output logic slverr);
  logic [31:0] rdata;
  int unsigned wait_states;
  logic [7:0] old_domain;
  logic [2:0] old_tc;
  host_identity_t entry;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  setup_cycle = edge_count[c];
  old_domain = cfg_domain[c];
  old_tc = cfg_ptp_tc[c];
  fork
    apb_access_from(c, 1'b1, RegCtrl, data, rdata, slverr, wait_states);
    begin
      wait_until_edge(c, setup_cycle + 3);
      wait_negedge(c);
      cfg_domain[c] = data[15:8];
      cfg_ptp_tc[c] = data[18:16];
    end
  join
  apb_busy[c] = 1'b0;
  if (slverr !== 1'b0) begin
    cfg_domain[c] = old_domain;
    cfg_ptp_tc[c] = old_tc;
    tb_fail($sformatf("core %0d: CTRL write of 0x%08h answered PSLVERR", c, data));
    return;
  end
  if (host_identity[c].size() != 0) begin
    entry = host_identity[c][$];
    entry.from_cycle = setup_cycle + 2;
    entry.domain = data[15:8];
    entry.tc = data[18:16];
    host_identity[c].push_back(entry);
  end
endtask

task automatic host_identity_write(input int c, input int p, input int unsigned which,
                                   input host_identity_t target);
  host_identity_t entry;
  longint setup_cycle;
  logic slverr;
  entry = host_identity[c][$];
  case (which)
    0: host_write(c, port_addr(p, PortMacHi), {16'd0, target.mac[p][47:32]}, setup_cycle, slverr);
    1: host_write(c, port_addr(p, PortMacLo), target.mac[p][31:0], setup_cycle, slverr);
    2: host_write(c, RegClockIdHi, target.clock_id[63:32], setup_cycle, slverr);
    3: host_write(c, RegClockIdLo, target.clock_id[31:0], setup_cycle, slverr);
    default: begin
      host_ctrl_write(c, {13'd0, target.tc, target.domain, 7'd0, c == 0}, setup_cycle, slverr);
      return;
    end
  endcase
  tb_check(slverr === 1'b0, $sformatf("core %0d: identity write %0d answered PSLVERR", c, which));
  entry.from_cycle = setup_cycle + 2;
  case (which)
    0: entry.mac[p][47:32] = target.mac[p][47:32];
    1: entry.mac[p][31:0] = target.mac[p][31:0];
    2: entry.clock_id[63:32] = target.clock_id[63:32];
    default: entry.clock_id[31:0] = target.clock_id[31:0];
  endcase
  host_identity[c].push_back(entry);
endtask

// The header that the builder must give a frame taken with an identity.
// The sequenceId, body, correction and TLV come from the requesting unit
// and are copied from the frame.
function automatic string host_frame_difference(input int c, input ts_frame frame,
                                                input host_identity_t identity);
  omp_ts_ref_pkg::port_setup setup;
  ts_ptp_msg expected;
  ts_ptp_msg seen;
  seen = frame.ptp;
  if (seen == null) return " not a gPTP frame";
  setup = new(identity.clock_id, frame.port, identity.mac[frame.port], host_pdelay_log);
  setup.domain = identity.domain;
  expected = omp_ts_ref_pkg::new_message(setup, omp_ts_msg_e'(seen.msg_type), seen.seq_id);
  if (seen.msg_type == MsgSync || seen.msg_type == MsgFollowUp) expected.log_interval = 8'(host_sync_log);
  expected.correction = seen.correction;
  expected.body_sec = seen.body_sec;
  expected.body_ns = seen.body_ns;
  expected.requesting_clock = seen.requesting_clock;
  expected.requesting_port = seen.requesting_port;
  expected.rate_offset = seen.rate_offset;
  expected.gm_time_base = seen.gm_time_base;
  expected.last_gm_phase_change = seen.last_gm_phase_change;
  expected.last_gm_freq_change = seen.last_gm_freq_change;
  return omp_ts_ref_pkg::compare_messages(expected, seen, frame.bytes);
endfunction

// First-word class of every frame by its offer cycle, for the identity check
logic [2:0] host_offer_tc[NumCores][NumPorts][longint];

task automatic host_class_monitor(input int c);
  bit pending[NumPorts];
  for (int p = 0; p < NumPorts; p++) pending[p] = 1'b0;
  forever begin
    wait_edge(c);
    for (int p = 0; p < NumPorts; p++) begin
      if (msg_req[c][p].valid === 1'b1 && msg_req[c][p].first === 1'b1 && !pending[p]) begin
        host_offer_tc[c][p][edge_count[c] - 1] = msg_req[c][p].tc;
      end
      pending[p] = msg_req[c][p].valid === 1'b1 && msg_rsp[c][p].ready !== 1'b1;
    end
  end
endtask

// Every frame taken since the history began carries the identity in force
// in the cycle before its first offer, where the builder took its request
function automatic void host_check_identities(input int c);
  for (int p = 0; p < NumPorts; p++) begin
    foreach (msg_log[c][p][i]) begin
      ts_frame frame;
      host_identity_t identity;
      string difference;
      frame = msg_log[c][p][i];
      if (frame.cut || frame.offer_cycle - 1 <= host_identity[c][0].from_cycle) continue;
      identity = host_identity_at(c, frame.offer_cycle - 1);
      difference = host_frame_difference(c, frame, identity);
      if (host_offer_tc[c][p].exists(frame.offer_cycle) && host_offer_tc[c][p][frame.offer_cycle] != identity.tc) begin
        difference = {difference, $sformatf(" tc %0d/%0d", host_offer_tc[c][p][frame.offer_cycle], identity.tc)};
      end
      host_identity_checked[c]++;
      tb_check(difference == "", $sformatf("core %0d port %0d: frame offered in cycle %0d (%s):%s", c, p,
                                           frame.offer_cycle, frame.ptp == null ? "?" : frame.ptp.describe(),
                                           difference));
    end
  end
endfunction

// Holding a frame on a message stream. Ready goes low while the stream is
// idle, so the next frame waits at its first word. A frame of another
// length runs through. A frame of a wanted length is let on by the given
// number of words and then held. Returns the held frame's first offer, or
// -1 when none came.
task automatic host_hold_frame(input int c, input int p, input int unsigned lengths[$],
                               input int unsigned words, input longint limit_cycles,
                               output longint offer_cycle, output int unsigned length);
  longint limit;
  limit = edge_count[c] + limit_cycles;
  offer_cycle = -1;
  length = 0;
  while (edge_count[c] < limit) begin
    host_wait_idle(c, p, limit);
    wait_negedge(c);
    msg_stall[c][p] = 1'b1;
    while (edge_count[c] < limit && !(msg_req[c][p].valid === 1'b1 && msg_current[c][p] != null)) begin
      wait_negedge(c);
    end
    if (edge_count[c] >= limit) break;
    if (msg_current[c][p].bytes.size() == 0 && msg_req[c][p].first === 1'b1 &&
        int'(msg_req[c][p].len) inside {lengths}) begin
      offer_cycle = msg_current[c][p].offer_cycle;
      length = msg_req[c][p].len;
      if (words != 0) begin
        msg_stall[c][p] = 1'b0;
        repeat (words) wait_negedge(c);
        msg_stall[c][p] = 1'b1;
      end
      return;
    end
    msg_stall[c][p] = 1'b0;
    while (edge_count[c] < limit && msg_current[c][p] != null) wait_negedge(c);
  end
  msg_stall[c][p] = 1'b0;
endtask

task automatic host_wait_idle(input int c, input int p, input longint limit);
  while (edge_count[c] < limit && msg_current[c][p] != null) wait_negedge(c);
endtask

function automatic ts_frame host_logged(input int c, input int p, input longint offer_cycle);
  foreach (msg_log[c][p][i]) if (msg_log[c][p][i].offer_cycle == offer_cycle) return msg_log[c][p][i];
  return null;
endfunction

function automatic ts_frame host_logged_after(input int c, input int p, input longint offer_cycle);
  foreach (msg_log[c][p][i]) if (msg_log[c][p][i].offer_cycle > offer_cycle) return msg_log[c][p][i];
  return null;
endfunction

function automatic string host_type_name(input logic [3:0] kind);
  case (kind)
    MsgSync: return "Sync";
    MsgFollowUp: return "Follow_Up";
    MsgPdelayReq: return "Pdelay_Req";
    MsgPdelayResp: return "Pdelay_Resp";
    MsgPdelayRespFollowUp: return "Pdelay_Resp_Follow_Up";
    default: return $sformatf("type %0h", kind);
  endcase
endfunction

// A Pdelay_Req from a foreign clock to core 0 port p, so that the responder
// asks for a Pdelay_Resp while the stream is held. Returns once the record
// is out, or with -1 when the request never arrived.
localparam logic [63:0] HostForeignClock = 64'h0A0B_0CFF_FE0D_0E3F;

task automatic host_inject_request(input int p, output logic [15:0] seq_id, output longint release_cycle);
  ts_ptp_msg message;
  byte unsigned bytes[$];
  int index;
  longint limit;
  message = new();
  message.set_type(MsgPdelayReq);
  message.src_mac = 48'h02_00_5E_AA_00_07;
  message.domain = cfg_domain[0];
  message.source_clock = HostForeignClock;
  message.source_port = 16'd7;
  seq_id = 16'($urandom);
  message.seq_id = seq_id;
  message.encode(bytes);
  while (bytes.size() < MinFrameBytes) bytes.push_back(8'd0);
  index = rx_frames[0][p].size();
  links[err_link[0][p]].inject(err_dir_to[0][p], bytes);
  release_cycle = -1;
  limit = edge_count[0] + 4000;
  while (release_cycle < 0 && edge_count[0] < limit) begin
    wait_negedge(0);
    for (int i = index; i < rx_frames[0][p].size(); i++) begin
      if (rx_frames[0][p][i].is_type(MsgPdelayReq) && rx_frames[0][p][i].ptp.seq_id == seq_id &&
          rx_frames[0][p][i].ptp.source_clock == HostForeignClock) begin
        release_cycle = rx_frames[0][p][i].end_cycle + RxReleaseCycles;
      end
    end
  end
  if (release_cycle >= 0) wait_until_edge(0, release_cycle + 40);
endtask

// Frame builder identity: a frame held on a stalled stream keeps the
// identity of its take while the host rewrites every identity register,
// and the frames taken after the writes carry the new one
task automatic host_identity_test();
  omp_ts_role_e roles[NumPorts];
  int unsigned held_types[logic [3:0]];
  logic [3:0] kinds[5];
  int unsigned trials;
  int unsigned waited_answers;
  bit done;

  for (int p = 0; p < NumPorts; p++) roles[p] = RoleMaster;
  host_bring_up(-14, -14, 2, roles);
  for (int c = 0; c < 2; c++) begin
    host_identity_start(c);
    fork
      automatic int core = c;
      host_class_monitor(core);
    join_none
  end
  kinds = '{MsgSync, MsgFollowUp, MsgPdelayReq, MsgPdelayResp, MsgPdelayRespFollowUp};
  foreach (kinds[k]) held_types[kinds[k]] = 0;

  trials = 0;
  waited_answers = 0;
  done = 1'b0;
  while (!done && trials < 200) begin
    int p;
    int unsigned lengths[$];
    int unsigned words;
    int unsigned length;
    int unsigned order[$];
    longint offer_cycle;
    host_identity_t previous;
    host_identity_t target;
    ts_frame held;
    ts_frame next;
    longint limit;
    bit injected;
    logic [15:0] injected_seq;
    longint injected_release;

    // A Pdelay_Resp_Follow_Up comes soon after its Pdelay_Resp, so it is
    // caught by holding the peer delay frame that follows a response
    p = $urandom_range(0, NumPorts - 1);
    case ($urandom_range(0, 4))
      0: lengths = '{HostFrameSync};
      1: lengths = '{HostFrameFollowUp};
      2: begin
        ts_frame response;
        err_wait_offer(0, p, MsgPdelayResp, 8.0, response);
        lengths = '{HostFramePdelay};
      end
      default: lengths = '{HostFramePdelay};
    endcase
    words = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 10);
    host_hold_frame(0, p, lengths, words, 8 * HostTickCycles, offer_cycle, length);
    if (offer_cycle < 0) begin
      tb_fail($sformatf("core 0 port %0d: no frame of %0d bytes came within 8 ticks", p, lengths[0]));
      break;
    end
    trials++;

    // Other requests may queue at the builder behind the held frame. In a
    // third of the trials a Pdelay_Req from outside makes sure that one
    // does, and the responder goes first when the stream runs again.
    wait_cycles(0, $urandom_range(0, 1500));
    injected = $urandom_range(0, 2) == 0;
    if (injected) host_inject_request(p, injected_seq, injected_release);

    // New values for every identity field, written in random order
    previous = host_identity[0][$];
    target = previous;
    target.clock_id = {$urandom, $urandom} & ~64'hFF;
    target.domain = previous.domain + 8'($urandom_range(1, 255));
    target.tc = previous.tc + 3'($urandom_range(1, 7));
    target.mac[p] = {$urandom, 16'($urandom)};
    for (int i = 0; i < 5; i++) order.push_back(i);
    order.shuffle();
    fork
      foreach (order[i]) host_identity_write(0, p, order[i], target);
      begin
        longint setup_cycle;
        logic slverr;
        host_ctrl_write(1, {13'd0, cfg_ptp_tc[1], target.domain, 8'd0}, setup_cycle, slverr);
      end
    join
    wait_cycles(0, $urandom_range(0, 200));
    msg_stall[0][p] = 1'b0;

    // The held frame and the one after it
    limit = edge_count[0] + 2 * HostTickCycles;
    held = null;
    next = null;
    while ((held == null || next == null) && edge_count[0] < limit) begin
      wait_negedge(0);
      held = host_logged(0, p, offer_cycle);
      if (held != null) next = host_logged_after(0, p, offer_cycle);
    end
    if (held == null || held.ptp == null) begin
      tb_fail($sformatf("core 0 port %0d: the frame held from cycle %0d was never finished", p, offer_cycle));
      continue;
    end
    if (held_types.exists(held.ptp.msg_type)) held_types[held.ptp.msg_type]++;
    $display("trial %0d: core 0 port %0d %s seq %0d held at word %0d, identity rewritten while held%s", trials, p,
             host_type_name(held.ptp.msg_type), held.ptp.seq_id, words, injected ? ", a response waiting" : "");
    tb_check(host_frame_difference(0, held, previous) == "", $sformatf(
             "core 0 port %0d: held %s seq %0d does not carry the identity of its take:%s", p,
             host_type_name(held.ptp.msg_type), held.ptp.seq_id, host_frame_difference(0, held, previous)));
    // A request of core 1 that came after the injected one replaces it
    if (injected && next != null) begin
      foreach (rx_frames[0][p][i]) begin
        if (rx_frames[0][p][i].is_type(MsgPdelayReq) && rx_frames[0][p][i].ptp.source_clock != HostForeignClock &&
            rx_frames[0][p][i].end_cycle + RxReleaseCycles >= injected_release &&
            rx_frames[0][p][i].end_cycle < next.offer_cycle) begin
          injected = 1'b0;
        end
      end
    end
    if (injected) begin
      bit answered;
      answered = injected_release >= 0 && next != null && next.is_type(MsgPdelayResp) &&
          next.ptp.seq_id == injected_seq && next.ptp.requesting_clock == HostForeignClock;
      tb_check(answered, $sformatf(
               "core 0 port %0d: the request injected while %s was held was not answered next", p,
               host_type_name(held.ptp.msg_type)));
      if (answered) waited_answers++;
    end
    if (next != null) begin
      tb_check(host_frame_difference(0, next, target) == "", $sformatf(
               "core 0 port %0d: %s seq %0d after the held frame does not carry the new identity:%s", p,
               next.ptp == null ? "?" : host_type_name(next.ptp.msg_type),
               next.ptp == null ? 0 : next.ptp.seq_id, host_frame_difference(0, next, target)));
    end

    done = waited_answers >= 5;
    foreach (kinds[k]) if (held_types[kinds[k]] < 4) done = 1'b0;
  end

  foreach (kinds[k]) begin
    $display("%s held %0d times", host_type_name(kinds[k]), held_types[kinds[k]]);
    tb_check(held_types[kinds[k]] >= 4, $sformatf("%s was held only %0d times in %0d trials",
                                                 host_type_name(kinds[k]), held_types[kinds[k]], trials));
  end
  $display("%0d responses asked for before the writes and taken after them", waited_answers);
  tb_check(waited_answers >= 5, $sformatf("only %0d responses waited at the builder across the writes", waited_answers));
  host_wait_ticks(1.0);
  for (int c = 0; c < 2; c++) host_check_identities(c);
  $display("identity of %0d frames of core 0 and %0d of core 1 checked against their take", host_identity_checked[0],
           host_identity_checked[1]);
  tb_check(host_identity_checked[0] > 4 * trials, "too few frames of core 0 checked");
endtask

// Lowered egress time-out

// Cycle of a tick of core 0, from the offer of a grandmaster Sync that met
// an idle builder three cycles after its tick
longint host_tick_zero;

task automatic host_find_tick(input int p);
  ts_frame sync;
  err_wait_offer(0, p, MsgSync, 40.0, sync);
  tb_check(sync != null, $sformatf("core 0 port %0d: no grandmaster Sync", p));
  if (sync != null) host_tick_zero = sync.offer_cycle - 3;
endtask

function automatic longint host_next_tick(input longint cycle);
  return host_tick_zero + (floor_div(cycle - host_tick_zero, HostTickCycles) + 1) * HostTickCycles;
endfunction

task automatic host_read_counter(input int c, input int p, input int unsigned k, output int unsigned value);
  logic [31:0] word;
  reg_read(c, regs_counter_addr(p, k), word);
  value = word;
endtask

// The exchange's n-th tick falls at first_tick + (n - 1) ticks. Between that
// tick and the next, EGRESS_TIMEOUT is lowered below n or to n itself, and
// the exchange must run out at the next tick.
task automatic host_lower_timeout(input int p, input int unsigned counter, input longint first_tick,
                                  input int unsigned reached, input bit to_reached, input string what);
  int unsigned lowered;
  int unsigned count_before;
  int unsigned value;
  longint expiry;
  longint setup_cycle;
  logic slverr;

  lowered = to_reached ? reached : $urandom_range(1, reached - 1);
  expiry = first_tick + longint'(reached) * HostTickCycles;
  host_read_counter(0, p, counter, count_before);
  wait_until_edge(0, expiry - HostTickCycles + $urandom_range(300, 5000));
  host_write(0, RegPdCtrl, {16'd0, 8'(lowered), 4'd15, 4'd8}, setup_cycle, slverr);
  tb_check(slverr === 1'b0, "PD_CTRL write refused");
  $display("%s: EGRESS_TIMEOUT lowered to %0d in cycle %0d after %0d ticks, next tick in cycle %0d", what, lowered,
           setup_cycle + 1, reached, expiry);

  wait_until_edge(0, expiry - 200);
  host_read_counter(0, p, counter, value);
  tb_check(value == count_before, $sformatf("%s: %s moved from %0d to %0d before the next tick", what,
                                      regs_counter_name(counter), count_before, value));
  wait_until_edge(0, expiry + 100);
  host_read_counter(0, p, counter, value);
  tb_check(value == count_before + 1, $sformatf("%s: %s went from %0d to %0d at the tick after EGRESS_TIMEOUT fell to %0d",
                                          what, regs_counter_name(counter), count_before, value, lowered));
  apb_write(0, RegPdCtrl, {16'd0, 8'd14, 4'd15, 4'd8});
endtask

function automatic bit host_offered(input int c, input int p, input logic [3:0] kind, input logic [15:0] seq_id,
                                    input longint from_cycle, input longint to_cycle = NeverCycle);
  foreach (msg_log[c][p][i]) begin
    ts_frame frame;
    frame = msg_log[c][p][i];
    if (frame.cut || frame.ptp == null || frame.offer_cycle < from_cycle || frame.offer_cycle >= to_cycle) continue;
    if (frame.ptp.msg_type == kind && frame.ptp.seq_id == seq_id) return 1'b1;
  end
  return 1'b0;
endfunction

// A Sync of core 0 port p that never comes back, dropped by the port or held
// on its stream. A held frame's sequenceId is known once it is logged.
task automatic host_sync_trial(input int p, input bit stall, input bit to_reached);
  logic [15:0] seq_id;
  longint offer_cycle;
  longint residue;
  int unsigned reached;
  int unsigned unmatched_before;
  int unsigned unmatched_after;
  int unsigned length;
  string what;
  ts_frame frame;

  host_find_tick(1 - p);
  host_read_counter(0, p, CntTxUnmatched, unmatched_before);
  if (stall) begin
    int unsigned lengths[$];
    lengths = '{HostFrameSync};
    host_hold_frame(0, p, lengths, 0, 20 * HostTickCycles, offer_cycle, length);
  end else begin
    err_egress_fault(0, p, ErrFaultDrop, MsgSync, 0, seq_id, offer_cycle);
  end
  if (offer_cycle < 0) begin
    tb_fail($sformatf("core 0 port %0d: no Sync to %s", p, stall ? "hold" : "drop"));
    msg_stall[0][p] = 1'b0;
    return;
  end

  // Ticks are found within a frame's time, which the read margins allow
  residue = (offer_cycle - 3 - host_tick_zero) % HostTickCycles;
  if (residue > HostTickCycles / 2) residue -= HostTickCycles;
  tb_check(residue >= -64 && residue <= 64, $sformatf(
           "core 0 port %0d: Sync offered in cycle %0d, %0d cycles off three cycles after a tick", p,
           offer_cycle, residue));
  reached = $urandom_range(3, 10);
  what = $sformatf("core 0 port %0d Sync (%s)", p, stall ? "held on the stream" : "dropped by the port");
  host_lower_timeout(p, RegsCntSyncEgressTimeout, host_next_tick(offer_cycle - 1), reached, to_reached, what);

  // A held Sync goes out now and finds its slot closed
  if (stall) begin
    msg_stall[0][p] = 1'b0;
    wait_cycles(0, 2000);
    frame = host_logged(0, p, offer_cycle);
    tb_check(frame != null && frame.is_type(MsgSync), $sformatf("%s: the held frame was no Sync", what));
    seq_id = (frame == null || frame.ptp == null) ? 16'd0 : frame.ptp.seq_id;
  end
  host_read_counter(0, p, CntTxUnmatched, unmatched_after);
  tb_check(unmatched_after == unmatched_before + (stall ? 1 : 0), $sformatf(
           "%s: TX_UNMATCHED went from %0d to %0d", what, unmatched_before, unmatched_after));

  // No Follow_Up for it, one for the next Sync
  host_wait_ticks(real'(1 << (16 + host_sync_log)) - real'(reached) + 2.0);
  tb_check(!host_offered(0, p, MsgFollowUp, seq_id, offer_cycle), $sformatf(
           "%s: seq %0d was followed up after its time-out", what, seq_id));
  tb_check(host_offered(0, p, MsgFollowUp, seq_id + 16'd1, offer_cycle), $sformatf(
           "%s: the next Sync %0d got no Follow_Up", what, seq_id + 16'd1));
  $display("%s: seq %0d abandoned, seq %0d followed up", what, seq_id, seq_id + 16'd1);
endtask

// A Pdelay_Resp of core 0 port p, answering core 1, that never comes back.
// The port is Passive, so that no Sync waits behind a held response.
task automatic host_response_trial(input int p, input bit stall, input bit to_reached);
  ts_frame frame;
  logic [15:0] seq_id;
  longint offer_cycle;
  int unsigned reached;
  int unsigned length;
  int unsigned unmatched_before;
  int unsigned unmatched_after;
  string what;

  host_read_counter(0, p, CntTxUnmatched, unmatched_before);
  if (stall) begin
    int unsigned lengths[$];
    lengths = '{HostFramePdelay};

    // Core 0 starts no exchange of its own here, so the next peer delay
    // frame after a Pdelay_Resp_Follow_Up is the next Pdelay_Resp
    err_wait_offer(0, p, MsgPdelayRespFollowUp, 40.0, frame);
    host_hold_frame(0, p, lengths, 0, 20 * HostTickCycles, offer_cycle, length);
  end else begin
    err_egress_fault(0, p, ErrFaultDrop, MsgPdelayResp, 0, seq_id, offer_cycle);
  end
  if (offer_cycle < 0) begin
    tb_fail($sformatf("core 0 port %0d: no Pdelay_Resp to %s", p, stall ? "hold" : "drop"));
    msg_stall[0][p] = 1'b0;
    return;
  end
  reached = $urandom_range(3, 10);
  what = $sformatf("core 0 port %0d Pdelay_Resp (%s)", p, stall ? "held on the stream" : "dropped by the port");
  host_lower_timeout(p, CntPdEgressTimeout, host_next_tick(offer_cycle - 1), reached, to_reached, what);
  if (stall) begin
    msg_stall[0][p] = 1'b0;
    wait_cycles(0, 2000);
    frame = host_logged(0, p, offer_cycle);
    tb_check(frame != null && frame.is_type(MsgPdelayResp), $sformatf("%s: the held frame was no Pdelay_Resp", what));
    seq_id = (frame == null || frame.ptp == null) ? 16'd0 : frame.ptp.seq_id;
  end
  host_read_counter(0, p, CntTxUnmatched, unmatched_after);
  tb_check(unmatched_after == unmatched_before + (stall ? 1 : 0), $sformatf(
           "%s: TX_UNMATCHED went from %0d to %0d", what, unmatched_before, unmatched_after));

  // No follow-up for it, and the next request of core 1 is answered in full
  host_wait_ticks(real'(1 << (16 + host_pdelay_log)) - real'(reached) + 2.0);
  tb_check(!host_offered(0, p, MsgPdelayRespFollowUp, seq_id, offer_cycle), $sformatf(
           "%s: seq %0d got a Pdelay_Resp_Follow_Up after its time-out", what, seq_id));
  tb_check(host_offered(0, p, MsgPdelayRespFollowUp, seq_id + 16'd1, offer_cycle), $sformatf(
           "%s: the next response %0d got no Pdelay_Resp_Follow_Up", what, seq_id + 16'd1));
  $display("%s: seq %0d abandoned, seq %0d followed up", what, seq_id, seq_id + 16'd1);
endtask

task automatic host_egress_lowered_test();
  omp_ts_role_e roles[NumPorts];
  for (int p = 0; p < NumPorts; p++) roles[p] = RoleMaster;
  host_bring_up(-12, -12, 14, roles);

  // Core 0 starts no more exchanges of its own, so that its peer delay
  // frames are answers to core 1
  for (int p = 0; p < NumPorts; p++) apb_write(0, port_addr(p, PortCtrl), port_ctrl_value(RoleMaster, Speed10G, 3));
  host_wait_ticks(2.0);
  host_sync_trial(1, 1'b0, 1'b0);
  host_sync_trial(0, 1'b1, 1'b0);
  host_sync_trial(0, 1'b0, 1'b1);
  host_sync_trial(1, 1'b1, 1'b1);

  // Ticks keep their phase, so the last Sync's tick serves from here on
  host_find_tick(0);
  for (int p = 0; p < NumPorts; p++) apb_write(0, port_addr(p, PortCtrl), port_ctrl_value(RolePassive, Speed10G, 3));
  host_wait_ticks(4.0);
  host_response_trial(0, 1'b0, 1'b0);
  host_response_trial(1, 1'b1, 1'b0);
  host_response_trial(1, 1'b0, 1'b1);
  host_response_trial(0, 1'b1, 1'b1);
  for (int p = 0; p < NumPorts; p++) begin
    logic [31:0] status;
    reg_read(0, port_addr(p, PortPdStatus), status);
    tb_check(status[0] == 1'b1, $sformatf("core 0 port %0d: PD_STATUS 0x%08h at the end", p, status));
  end
endtask

// Register sweep during traffic

typedef enum int {
  SweepAny,
  SweepCtrl,
  SweepSyncCtrl,
  SweepPdCtrl,
  SweepDelayThresh,
  SweepRateBound,
  SweepIrqEnable,
  SweepLocalInc,
  SweepTrim,
  SweepSetNs,
  SweepTimeCmd,
  SweepTimeCapture,
  SweepSyncTimeout,
  SweepPortCtrl,
  SweepLatency
} host_sweep_e;

typedef struct {
  logic [15:0] addr;
  string name;
  host_sweep_e kind;
  logic [31:0] mask;
  int port;
} host_sweep_t;

int unsigned host_sweep_writes[NumCores];
int unsigned host_sweep_refused[NumCores];
logic [31:0] host_rate_bound[NumCores];

function automatic host_sweep_t host_sweep_entry(input logic [15:0] addr, input string name,
                                                 input host_sweep_e kind, input logic [31:0] mask,
                                                 input int port = -1);
  host_sweep_t entry;
  entry.addr = addr;
  entry.name = name;
  entry.kind = kind;
  entry.mask = mask;
  entry.port = port;
  return entry;
endfunction

// Every register that the interface chapter gives as writable, with the
// write-only commands. Counters and IRQ_STATUS are left to the register
// tests, since traffic moves them.
function automatic void host_sweep_table(ref host_sweep_t entries[$]);
  entries.delete();
  entries.push_back(host_sweep_entry(RegCtrl, "CTRL", SweepCtrl, 32'h0007_FF01));
  entries.push_back(host_sweep_entry(RegClockIdHi, "CLOCK_ID_HI", SweepAny, '1));
  entries.push_back(host_sweep_entry(RegClockIdLo, "CLOCK_ID_LO", SweepAny, '1));
  entries.push_back(host_sweep_entry(RegSyncCtrl, "SYNC_CTRL", SweepSyncCtrl, 32'hFF));
  entries.push_back(host_sweep_entry(RegPdCtrl, "PD_CTRL", SweepPdCtrl, 32'hFFFF));
  entries.push_back(host_sweep_entry(RegPdDelayThresh, "PD_DELAY_THRESH", SweepDelayThresh, '1));
  entries.push_back(host_sweep_entry(RegRateBound, "RATE_BOUND", SweepRateBound, '1));
  entries.push_back(host_sweep_entry(RegIrqEnable, "IRQ_ENABLE", SweepIrqEnable, RegsIrqMask));
  entries.push_back(host_sweep_entry(RegLocalIncNs, "LOCAL_INC", SweepLocalInc, 32'hF));
  entries.push_back(host_sweep_entry(RegTrim, "TRIM", SweepTrim, '1));
  entries.push_back(host_sweep_entry(RegTimeCapture, "TIME_CAPTURE", SweepTimeCapture, '1));
  entries.push_back(host_sweep_entry(RegSetSecHi, "SET_SEC_HI", SweepAny, 32'hFFFF));
  entries.push_back(host_sweep_entry(RegSetSecLo, "SET_SEC_LO", SweepAny, '1));
  entries.push_back(host_sweep_entry(RegSetNs, "SET_NS", SweepSetNs, 32'h3FFF_FFFF));
  entries.push_back(host_sweep_entry(RegSetFrac, "SET_FRAC", SweepAny, 32'hFFFF));
  entries.push_back(host_sweep_entry(RegTimeCmd, "TIME_CMD", SweepTimeCmd, '1));
  entries.push_back(host_sweep_entry(RegsServoKp, "SERVO_KP", SweepAny, '1));
  entries.push_back(host_sweep_entry(RegsServoKi, "SERVO_KI", SweepAny, '1));
  entries.push_back(host_sweep_entry(RegsStepThresh, "STEP_THRESH", SweepAny, '1));
  entries.push_back(host_sweep_entry(RegsLockThresh, "LOCK_THRESH", SweepAny, '1));
  entries.push_back(host_sweep_entry(RegsUnlockThresh, "UNLOCK_THRESH", SweepAny, '1));
  entries.push_back(host_sweep_entry(RegsSyncTimeout, "SYNC_TIMEOUT", SweepSyncTimeout, 32'hFF));
  for (int p = 0; p < NumPorts; p++) begin
    entries.push_back(host_sweep_entry(port_addr(p, PortCtrl), "PORT_CTRL", SweepPortCtrl, 32'hFF0F, p));
    entries.push_back(host_sweep_entry(port_addr(p, PortMacHi), "MAC_HI", SweepAny, 32'hFFFF, p));
    entries.push_back(host_sweep_entry(port_addr(p, PortMacLo), "MAC_LO", SweepAny, '1, p));
    entries.push_back(host_sweep_entry(port_addr(p, PortRxLatency), "RX_LATENCY", SweepLatency, '1, p));
    entries.push_back(host_sweep_entry(port_addr(p, PortTxLatency), "TX_LATENCY", SweepLatency, '1, p));
  end
endfunction

// Accesses at random moments
task automatic host_pause(input int c);
  wait_cycles(c, $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 400));
endtask

task automatic host_sweep_write(input int c, input host_sweep_t entry, input logic [31:0] data,
                                input bit refused, input string what);
  logic [31:0] rdata;
  logic slverr;
  longint setup_cycle;
  host_pause(c);
  if (entry.kind == SweepCtrl && !refused) begin
    host_ctrl_write(c, data, setup_cycle, slverr);
  end else begin
    apb_access(c, 1'b1, entry.addr, data, rdata, slverr);
  end
  tb_check(slverr === refused, $sformatf("core %0d: %s write of 0x%08h to %s (0x%03h) answered PSLVERR %0b",
                                         c, what, data, entry.name, entry.addr, slverr));
  if (refused) host_sweep_refused[c]++;
  else host_sweep_writes[c]++;
endtask

task automatic host_sweep_expect(input int c, input logic [15:0] addr, input logic [31:0] expected,
                                 input string what);
  host_pause(c);
  reg_expect(c, addr, expected, what);
endtask

// Signed log interval fields: a legal one no longer than the present one,
// so that the schedule is not put off, and a refused one
function automatic logic [7:0] host_interval_legal(input logic [7:0] present);
  return 8'($urandom_range(0, 16 + int'($signed(present))) - 16);
endfunction

function automatic logic [7:0] host_interval_refused();
  return ($urandom_range(0, 1) == 0) ? 8'($urandom_range(4, 127)) : 8'($urandom_range(128, 239));
endfunction

// Step and set count of the clock less those of the servo, so that a host
// command shows however the servo moves
task automatic host_command_steps(input int c, output int unsigned steps);
  logic [31:0] count;
  logic [31:0] servo;
  reg_read(c, RegsServoSteps, servo);
  reg_read(c, RegStepCount, count);
  steps = (count[7:0] - servo[7:0]) & 8'hFF;
endtask

// One register: a legal value read back, each refused value refused with
// the register unchanged, then the value it had put back
task automatic host_sweep_register(input int c, input host_sweep_t entry);
  logic [31:0] original;
  logic [31:0] legal;
  logic [31:0] refused[$];
  logic [31:0] noise;
  string name;
  name = (entry.port >= 0) ? $sformatf("port %0d %s", entry.port, entry.name) : entry.name;
  noise = $urandom;

  case (entry.kind)

    // LOCAL_INC_FRAC is staged and reads the fraction in force, so a
    // staged value shows nowhere until LOCAL_INC_NS loads it. The increment
    // in force is loaded again, so that the clocks keep their rate.
    SweepLocalInc: begin
      logic [31:0] frac;
      logic [31:0] ns;
      reg_read(c, RegLocalIncFrac, frac);
      reg_read(c, RegLocalIncNs, ns);
      host_sweep_write(c, host_sweep_entry(RegLocalIncFrac, "LOCAL_INC_FRAC", SweepAny, '1), $urandom, 1'b0,
                       "a staged");
      host_sweep_expect(c, RegLocalIncFrac, frac, "LOCAL_INC_FRAC with a fraction staged");
      host_sweep_write(c, host_sweep_entry(RegLocalIncFrac, "LOCAL_INC_FRAC", SweepAny, '1), frac, 1'b0,
                       "a staged");
      host_sweep_write(c, entry, {noise[31:4], ns[3:0]}, 1'b0, "a legal");
      host_sweep_expect(c, RegLocalIncFrac, frac, "LOCAL_INC_FRAC after a load of the same increment");
      host_sweep_expect(c, RegLocalIncNs, ns & 32'hF, "LOCAL_INC_NS after a load of the same increment");
      return;
    end

    // TIME_CMD and TIME_CAPTURE read 0. Core 0 steps by a staged time of
    // zero, which moves only the step count. TIME_CMD is refused outside
    // grandmaster mode and for every other value.
    SweepTimeCmd: begin
      int unsigned steps_before;
      int unsigned steps_after;
      int unsigned taken;
      logic [31:0] staged[4];
      logic [15:0] staged_addr[4];
      staged_addr = '{RegSetSecHi, RegSetSecLo, RegSetNs, RegSetFrac};
      foreach (staged_addr[i]) reg_read(c, staged_addr[i], staged[i]);
      foreach (staged_addr[i]) apb_write(c, staged_addr[i], 32'd0);
      host_command_steps(c, steps_before);
      taken = 0;
      if (c == 0) begin
        host_sweep_write(c, entry, $urandom_range(2, 3), 1'b0, "a step by zero as");
        taken = 1;
      end else begin
        host_sweep_write(c, entry, $urandom_range(1, 3), 1'b1, "a bridge's");
      end
      host_sweep_expect(c, entry.addr, 32'd0, "TIME_CMD");
      for (int i = 0; i < 3; i++) begin
        logic [31:0] command;
        command = (i == 0) ? 32'd0 : ($urandom_range(0, 1) == 0) ? 32'($urandom_range(4, 255)) : $urandom | 32'h100;
        host_sweep_write(c, entry, command, 1'b1, "a refused");
      end
      wait_cycles(c, 16);
      host_command_steps(c, steps_after);
      tb_check(((steps_after - steps_before) & 8'hFF) == taken, $sformatf(
               "core %0d: STEP_COUNT moved by %0d host steps, expected %0d", c, (steps_after - steps_before) & 8'hFF,
               taken));
      foreach (staged_addr[i]) apb_write(c, staged_addr[i], staged[i]);
      return;
    end
    SweepTimeCapture: begin
      host_sweep_write(c, entry, $urandom, 1'b0, "a legal");
      host_sweep_expect(c, entry.addr, 32'd0, "TIME_CAPTURE");
      return;
    end

    // TRIM is refused outside grandmaster mode, and above RATE_BOUND in it.
    // Reads give the last value taken.
    SweepTrim: begin
      int signed bound;
      reg_read(c, entry.addr, original);
      bound = int'(host_rate_bound[c]);
      if (c == 0) begin
        legal = 32'($urandom_range(0, 2 * bound) - bound);
        host_sweep_write(c, entry, legal, 1'b0, "a legal");
        host_sweep_expect(c, entry.addr, legal, name);
        refused = '{32'(bound + 1), 32'(-(bound + 1)), 32'h8000_0000};
      end else begin
        legal = original;
        refused = '{32'd0, 32'd1, 32'($urandom_range(0, bound))};
      end
      foreach (refused[i]) begin
        host_sweep_write(c, entry, refused[i], 1'b1, "a refused");
        host_sweep_expect(c, entry.addr, legal, {name, " after a refused write"});
      end
      if (c == 0) begin
        host_sweep_write(c, entry, original, 1'b0, "the original");
        host_sweep_expect(c, entry.addr, original, name);
      end
      return;
    end
    default: ;
  endcase

  // Plain read/write registers
  reg_read(c, entry.addr, original);
  refused.delete();
  case (entry.kind)
    SweepCtrl: legal = {noise[31:19], 3'($urandom), 8'($urandom), noise[7:1], original[0]};
    SweepSyncCtrl: begin
      legal = {noise[31:8], host_interval_legal(original[7:0])};
      repeat (3) refused.push_back({24'($urandom), host_interval_refused()});
    end
    SweepPdCtrl: begin
      legal = {noise[31:16], 8'($urandom_range(1, 255)), 4'($urandom), 4'($urandom_range(2, CoreCfg.window_depth))};
      refused.push_back({noise[31:16], 8'd0, 4'($urandom), 4'($urandom_range(2, CoreCfg.window_depth))});
      refused.push_back({noise[31:16], 8'($urandom_range(1, 255)), 4'($urandom), 4'($urandom_range(0, 1))});
      refused.push_back({noise[31:16], 8'($urandom_range(1, 255)), 4'($urandom),
                         4'($urandom_range(CoreCfg.window_depth + 1, 15))});
    end
    SweepDelayThresh: legal = $urandom_range(5000, 32'hFFFF_FFFF);
    SweepRateBound: begin
      legal = $urandom_range(RateBoundReset, RateBoundMax);
      refused = '{RateBoundMax + 1, 32'($urandom_range(RateBoundMax + 1, 32'hFFFF_FFFF))};
    end
    SweepIrqEnable: legal = $urandom;
    SweepSetNs: begin
      legal = {noise[31:30], 30'($urandom_range(0, NsPerSecond - 1))};
      refused = '{NsPerSecond, 32'($urandom_range(NsPerSecond, 32'h3FFF_FFFF))};
    end
    SweepSyncTimeout: begin
      legal = {noise[31:8], 8'($urandom_range(3, 255))};
      refused = '{{noise[31:8], 8'd0}, 32'h0};
    end

    // The port keeps its role and speed. A second Slave is refused on a
    // core whose other port is its Slave.
    SweepPortCtrl: begin
      legal = {noise[31:16], host_interval_legal(original[15:8]), noise[7:4], original[3:0]};
      refused.push_back({noise[31:16], original[15:8], noise[7:4], 2'd3, original[1:0]});
      refused.push_back({noise[31:16], host_interval_refused(), noise[7:4], original[3:0]});
      if (c == 1 && entry.port != 0) refused.push_back({16'd0, original[15:8], 4'd0, original[3:2], 2'(RoleSlave)});
    end

    // Within a nanosecond of the PCS latency, so that stamps stay usable
    SweepLatency: legal = original + 32'($urandom_range(0, 131072)) - 32'd65536;
    default: legal = $urandom;
  endcase
  host_sweep_write(c, entry, legal, 1'b0, "a legal");
  host_sweep_expect(c, entry.addr, legal & entry.mask, name);
  if (entry.kind == SweepRateBound) host_rate_bound[c] = legal;
  foreach (refused[i]) begin
    host_sweep_write(c, entry, refused[i], 1'b1, "a refused");
    host_sweep_expect(c, entry.addr, legal & entry.mask, {name, " after a refused write"});
  end
  host_sweep_write(c, entry, original, 1'b0, "the original");
  host_sweep_expect(c, entry.addr, original & entry.mask, name);
  if (entry.kind == SweepRateBound) host_rate_bound[c] = original;
endtask

// Addresses that decode to nothing answer PSLVERR during traffic as well
task automatic host_sweep_decode(input int c);
  logic [15:0] addr;
  logic [31:0] rdata;
  logic slverr;
  case ($urandom_range(0, 2))
    0: addr = port_addr($urandom_range(NumPorts, MaxPorts - 1), 16'($urandom_range(0, 63) * 4));
    1: addr = 16'($urandom_range(16'h900, 16'hFFFF)) & 16'hFFFC;
    default: addr = 16'h0D4 + 16'($urandom_range(0, 10) * 4);
  endcase
  host_pause(c);
  apb_access(c, $urandom_range(0, 1), addr, $urandom, rdata, slverr);
  tb_check(slverr === 1'b1, $sformatf("core %0d: access to 0x%04h, which decodes to nothing, answered without PSLVERR",
                                      c, addr));
  host_sweep_refused[c]++;
endtask

task automatic host_sweep_core(input int c, input int unsigned rounds);
  host_sweep_t entries[$];
  host_sweep_table(entries);
  host_rate_bound[c] = RateBoundReset;
  repeat (rounds) begin
    entries.shuffle();
    foreach (entries[i]) begin
      wait_cycles(c, $urandom_range(0, 6000));
      host_sweep_register(c, entries[i]);
      if ($urandom_range(0, 3) == 0) host_sweep_decode(c);
    end
  end
endtask

task automatic host_wait_locked(input int c, input real limit_ticks, output real waited);
  logic [31:0] status;
  longint start_fs;
  start_fs = now_fs();
  forever begin
    reg_read(c, RegsServoStatus, status);
    waited = real'(now_fs() - start_fs) / real'(host_tick_fs);
    if (status[0] == 1'b1) return;
    if (waited > limit_ticks) begin
      waited = -1.0;
      return;
    end
    wait_us(2.0);
  end
endtask

// Every writable register of both cores, with legal and refused values,
// while peer delay and Sync run at 2^-14 s
task automatic host_sweep_test();
  omp_ts_role_e roles[NumPorts];
  int shift;
  real waited;
  int unsigned rounds;
  logic [31:0] value;

  for (int c = 0; c < 2; c++) ptp_check_on[c] = 1'b0;
  for (int p = 0; p < NumPorts; p++) roles[p] = (p == 0) ? RoleSlave : RoleMaster;
  host_bring_up(-14, -14, 64, roles);
  shift = -3 - host_sync_log;
  for (int c = 0; c < 2; c++) begin
    apb_write(c, RegsServoKp, ServoKpDefault << shift);
    apb_write(c, RegsServoKi, ServoKiDefault << shift);
    apb_write(c, RegsStepThresh, StepThreshDefault >> shift);
  end
  apb_write(0, RegSetSecLo, 32'd1000);
  apb_write(0, RegTimeCmd, 32'd1);
  apb_write(0, RegSetSecLo, 32'd0);
  host_wait_capable(1, 0, 40.0);
  host_wait_locked(1, 128.0, waited);
  tb_check(waited >= 0.0, "core 1: no lock before the sweep");
  $display("core 1 locked %0.1f ticks after the grandmaster started", waited);

  rounds = 4;
  void'($value$plusargs("ROUNDS=%d", rounds));
  fork
    host_sweep_core(0, rounds);
    host_sweep_core(1, rounds);
  join
  for (int c = 0; c < 2; c++) begin
    $display("core %0d: %0d legal writes read back, %0d refused accesses", c, host_sweep_writes[c],
             host_sweep_refused[c]);
  end

  // Traffic goes on: every port asCapable, core 1 locked again, and no
  // frame on any link was judged bad
  for (int c = 0; c < 2; c++) for (int p = 0; p < NumPorts; p++) host_wait_capable(c, p, 40.0);
  host_wait_locked(1, real'(64 << (16 + host_sync_log)), waited);
  tb_check(waited >= 0.0, "core 1: not locked again after the sweep");
  reg_expect(1, RegsServoStatus, RegsStatusLocked | RegsStatusSlaveValid, "core 1 SERVO_STATUS after the sweep");
  for (int c = 0; c < 2; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = CntRxFcsErr; k <= CntRxUnknown; k++) begin
        reg_read(c, regs_counter_addr(p, k), value);
        tb_check(value == 0, $sformatf("core %0d port %0d: %s is %0d after the sweep", c, p, regs_counter_name(k),
                                       value));
      end
    end
  end
endtask
