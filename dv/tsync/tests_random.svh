// Random tests on fixed seeds
task automatic run_random_test(input string name, output bit found);
  found = 1'b1;
  if (test_name_is(name, "rand_sync")) rn_sync_test(name);
  else if (test_name_is(name, "rand_roles")) rn_roles_test();
  else if (test_name_is(name, "rand_resets")) rn_resets_test();
  else found = 1'b0;
endtask

typedef enum int {
  RnDrop,
  RnCorrupt,
  RnOutage,
  RnSecondResponder,
  RnGmStep,
  RnGmTrim
} rn_kind_e;

typedef struct {
  rn_kind_e kind;
  int unsigned at;
  int link;
  int dir;
  int msg_type;
  int unsigned length;
  sy_wide_t size;
  logic signed [31:0] trim;
} rn_event_t;

localparam logic [63:0] RnSecondClock = 64'h0A0B_0CFF_FE0D_0E4F;
localparam int unsigned RnSettleIntervals = 76;
localparam int unsigned RnVerifyIntervals = 72;
localparam int unsigned RnRelockLimit = 48;
localparam logic [15:0] RnUnmapped = 16'h030;

string rn_topology;
int unsigned rn_window;
int rn_path_links[$];
int rn_all_links[$];
longint rn_asym_fs;
rn_event_t rn_heavy[$];
rn_event_t rn_light[$][$];
bit rn_host_on;
int unsigned rn_host_accesses;
int unsigned rn_second_injected;
int unsigned rn_load_pct[NumCores][NumPorts];

// Set-up chosen by the seed

function automatic string rn_kind_name(input rn_kind_e kind);
  case (kind)
    RnDrop: return "drop";
    RnCorrupt: return "corrupt";
    RnOutage: return "outage";
    RnSecondResponder: return "second responder";
    RnGmStep: return "grandmaster step";
    default: return "grandmaster trim";
  endcase
endfunction

function automatic string rn_type_name(input int kind);
  case (kind)
    MsgSync: return "Sync";
    MsgFollowUp: return "Follow_Up";
    MsgPdelayReq: return "Pdelay_Req";
    MsgPdelayResp: return "Pdelay_Resp";
    default: return "Pdelay_Resp_Follow_Up";
  endcase
endfunction

function automatic string rn_event_text(input rn_event_t event_info);
  string text;
  text = $sformatf("%s at interval %0d", rn_kind_name(event_info.kind), event_info.at);
  case (event_info.kind)
    RnDrop, RnCorrupt: text = {text, $sformatf(", link %0d dir %0d, next %s", event_info.link,
                                               event_info.dir, rn_type_name(event_info.msg_type))};
    RnOutage: text = {text, $sformatf(", link %0d down for %0d intervals", event_info.link,
                                      event_info.length)};
    RnSecondResponder: text = {text, $sformatf(", link %0d toward side %0d, %0d exchanges", event_info.link,
                                               event_info.dir, event_info.length)};
    RnGmStep: text = {text, $sformatf(", %s by %s", (event_info.dir != 0) ? "backward" : "forward",
                                      omp_ts_ref_pkg::units_text(event_info.size >>> 16))};
    default: text = {text, $sformatf(", TRIM %0d (%0.3f ppm)", event_info.trim,
                                     real'(event_info.trim) / 2199023.256)};
  endcase
  return text;
endfunction

// Links run from their Master side, so direction 0 carries the Syncs
function automatic void rn_link(input int c_a, input int p_a, input int c_b, input int p_b,
                                input omp_ts_role_e role_b, input bit on_path,
                                input bit asymmetric);
  omp_speed_e speed;
  longint delay_ab;
  longint delay_ba;
  int l;
  speed = omp_speed_e'($urandom_range(0, 2));
  port_speed[c_a][p_a] = speed;
  port_speed[c_b][p_b] = speed;
  delay_ab = sy_random_delay_fs();
  delay_ba = delay_ab;
  if (asymmetric) begin
    delay_ba = delay_ab + longint'($urandom_range(0, 400_000)) * 1000 - 200_000_000;
    if (delay_ba < 50_000_000) delay_ba = 50_000_000;
    if (delay_ba > 1_000_000_000) delay_ba = 1_000_000_000;
  end
  sy_set_role(c_a, p_a, RoleMaster);
  sy_set_role(c_b, p_b, role_b);
  l = link_connect(c_a, p_a, c_b, p_b, delay_ab, delay_ba);
  sy_link_of[c_a][p_a] = l;
  sy_link_of[c_b][p_b] = l;
  sy_dir_to[c_a][p_a] = 1;
  sy_dir_to[c_b][p_b] = 0;
  rn_all_links.push_back(l);
  if (on_path) rn_path_links.push_back(l);
  if (c_a == 0 && on_path) rn_asym_fs = delay_ab - delay_ba;
  $display("random: link %0d core %0d port %0d (Master) to core %0d port %0d (%s), %s, %0d fs there, %0d fs back",
           l, c_a, p_a, c_b, p_b, role_b.name(), speed_name(speed), delay_ab, delay_ba);
endfunction

// Shortest interval that full background traffic allows at a speed
function automatic int rn_loaded_log(input omp_speed_e speed);
  case (speed)
    Speed10G: return -16;
    Speed2G5: return -15;
    default:  return -13;
  endcase
endfunction

function automatic rn_event_t rn_light_event(input int unsigned at);
  rn_event_t event_info;
  int types[5];
  types = '{MsgSync, MsgFollowUp, MsgPdelayReq, MsgPdelayResp, MsgPdelayRespFollowUp};
  event_info.kind = ($urandom_range(0, 1) == 0) ? RnDrop : RnCorrupt;
  event_info.at = at;
  event_info.link = rn_all_links[$urandom_range(0, rn_all_links.size() - 1)];
  event_info.msg_type = types[$urandom_range(0, 4)];
  event_info.dir = (event_info.msg_type == MsgSync || event_info.msg_type == MsgFollowUp) ? 0 :
      $urandom_range(0, 1);
  return event_info;
endfunction

function automatic rn_event_t rn_heavy_event(input int unsigned at);
  rn_event_t event_info;
  event_info.kind = rn_kind_e'($urandom_range(int'(RnOutage), int'(RnGmTrim)));
  event_info.at = at;
  event_info.link = rn_path_links[$urandom_range(0, rn_path_links.size() - 1)];
  event_info.dir = $urandom_range(0, 1);
  event_info.length = 0;
  event_info.size = 0;
  event_info.trim = 0;
  case (event_info.kind)
    // The gap between two results is about the outage plus one interval.
    // Within one interval of SYNC_TIMEOUT the model cannot tell whether the
    // time-out ran out, so the outage is clearly shorter or longer.
    RnOutage: begin
      if (sy_servo_setup.sync_timeout >= 4 && $urandom_range(0, 1) == 0) begin
        event_info.length = $urandom_range(1, sy_servo_setup.sync_timeout - 3);
      end else begin
        event_info.length = $urandom_range(sy_servo_setup.sync_timeout + 2, sy_servo_setup.sync_timeout + 4);
      end
    end
    // A Master port that loses asCapable stops the Syncs below it, which
    // must stay clear of the Sync receipt time-out
    RnSecondResponder: begin
      int unsigned gap;
      event_info.length = $urandom_range(1, 3);
      gap = (event_info.length << (16 + sy_pd_log - sy_log)) >> 16;
      if (sy_servo_setup.sync_timeout < gap + 5) sy_servo_setup.sync_timeout = gap + 5;
    end
    RnGmStep: begin
      if ($urandom_range(0, 1) == 0) begin
        event_info.size = sy_wide_t'($urandom_range(2, 32'(sy_servo_setup.step_thresh_ns) - 2)) <<< 32;
      end else begin
        event_info.size = sy_wide_t'($urandom_range(32'(2 * sy_servo_setup.step_thresh_ns), 900_000_000)) <<< 32;
      end
      event_info.size += sy_wide_t'($urandom_range(0, 65535)) <<< 16;
    end
    RnGmTrim: begin
      event_info.trim = 32'(longint'($urandom_range(5, 100)) * 2199023 + $urandom_range(0, 999));
      if ($urandom_range(0, 1) == 0) event_info.trim = -event_info.trim;
    end
    default: ;
  endcase
  return event_info;
endfunction

// Light events keep at least four sync intervals and two peer delay
// intervals apart, so that no Sync receipt time-out and no loss of
// asCapable can follow from them
function automatic void rn_plan_light(input int segment, input int unsigned first,
                                      input int unsigned last);
  int unsigned spacing;
  int unsigned at;
  spacing = 4;
  if (2 << (sy_pd_log - sy_log) > spacing) spacing = 2 << (sy_pd_log - sy_log);
  at = first + $urandom_range(0, spacing);
  while (at < last) begin
    rn_light[segment].push_back(rn_light_event(at));
    at += spacing + $urandom_range(0, 6);
  end
endfunction

task automatic rn_choose();
  int topology;
  int heavy_count;
  int shortest;
  rn_event_t no_events[$];
  sy_reset_state();
  rn_path_links.delete();
  rn_all_links.delete();
  rn_heavy.delete();
  rn_light.delete();
  rn_asym_fs = 0;
  rn_host_accesses = 0;
  rn_second_injected = 0;

  topology = $urandom_range(0, 2);
  rn_topology = (topology == 0) ? "chain" : (topology == 1) ? "ring" : "pair";
  num_cores = (topology == 2) ? 2 : 3;
  for (int c = 0; c < NumCores; c++) core_ppm[c] = real'(int'($urandom_range(0, 200_000)) - 100_000) / 1000.0;
  sy_log = (num_cores == 2 && $urandom_range(0, 1) == 0) ? -15 : -16;
  sy_pd_log = -16 + int'($urandom_range(0, 2));
  rn_window = $urandom_range(2, 8);
  sy_allowed_lost = $urandom_range(1, 4);
  sy_servo_setup = sy_default_servo(sy_log);
  sy_servo_setup.sync_timeout = $urandom_range(3, 6);

  // Topology
  rn_link(0, 0, 1, 0, RoleSlave, 1'b1, 1'b1);
  if (topology == 2) begin
    rn_link(0, 1, 1, 1, RolePassive, 1'b0, 1'b1);
  end else begin
    rn_link(1, 1, 2, 0, RoleSlave, 1'b1, 1'b0);
    if (topology == 1) rn_link(0, 1, 2, 1, RolePassive, 1'b0, 1'b1);
  end
  sy_reference_offset = -((sy_wide_t'(rn_asym_fs) <<< 32) / 1_000_000) / 2;

  // Background traffic where the intervals allow it, and backpressure
  shortest = (sy_log < sy_pd_log) ? sy_log : sy_pd_log;
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      bg_load_pct[c][p] = 0;
      rn_load_pct[c][p] = 0;
      msg_backpressure_pct[c][p] = 0;
      if (!sy_port_on[c][p]) continue;
      if (rn_loaded_log(port_speed[c][p]) <= shortest && $urandom_range(0, 1) == 1) begin
        rn_load_pct[c][p] = $urandom_range(20, 100);
      end
      if ($urandom_range(0, 1) == 1) msg_backpressure_pct[c][p] = $urandom_range(5, 30);
    end
  end

  // Disturbances: light ones while the chain settles and after each
  // relock, heavy ones between
  heavy_count = (num_cores == 2 && sy_log == -16) ? 2 : 1;
  rn_light.push_back(no_events);
  rn_plan_light(0, 6, RnSettleIntervals - 4);
  for (int h = 0; h < heavy_count; h++) begin
    rn_heavy.push_back(rn_heavy_event($urandom_range(0, 6)));
    rn_light.push_back(no_events);
    rn_plan_light(h + 1, 8, RnVerifyIntervals - 6);

    // Slave ports stay asCapable through an outage
    if (rn_heavy[h].kind == RnOutage) begin
      int lost;
      lost = ((rn_heavy[h].length << 16) >> (16 + sy_pd_log - sy_log)) + 3;
      if (lost > 15) lost = 15;
      if (sy_allowed_lost < lost) sy_allowed_lost = lost;
    end
  end

  $display("random: topology %s, %0d cores", rn_topology, num_cores);
  for (int c = 0; c < num_cores; c++) $display("random: core %0d at %0.3f ppm", c, core_ppm[c]);
  $display("random: sync interval 2^%0d s, Pdelay_Req interval 2^%0d s, window %0d, ALLOWED_LOST %0d, SYNC_TIMEOUT %0d",
           sy_log, sy_pd_log, rn_window, sy_allowed_lost, sy_servo_setup.sync_timeout);
  $display("random: grandmaster link asymmetry %0d fs, so the other cores run %0.6f ns behind the grandmaster",
           rn_asym_fs, real'(rn_asym_fs) / 2.0e6);
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!sy_port_on[c][p]) continue;
      $display("random: core %0d port %0d %s, %s, background %0d%%, backpressure %0d%%", c, p,
               sy_role[c][p].name(), speed_name(port_speed[c][p]), rn_load_pct[c][p],
               msg_backpressure_pct[c][p]);
    end
  end
  foreach (rn_light[s]) begin
    if (s > 0) $display("random: heavy %0d: %s after the last segment", s - 1, rn_event_text(rn_heavy[s-1]));
    foreach (rn_light[s][i]) $display("random: segment %0d light: %s", s, rn_event_text(rn_light[s][i]));
  end
endtask

// Host accesses at random moments. Every value read is known from the
// set-up, and every write either repeats the value in force, is ignored or
// is refused.

task automatic rn_expect_access(input int c, input bit write, input logic [15:0] addr,
                                input logic [31:0] wdata, input bit refused,
                                input bit check_value, input logic [31:0] expected);
  logic [31:0] rdata;
  logic slverr;
  apb_access(c, write, addr, wdata, rdata, slverr);
  rn_host_accesses++;
  tb_check(slverr === refused, $sformatf("core %0d: host %s of 0x%03h answered PSLVERR %0b, expected %0b", c,
                                         write ? "write" : "read", addr, slverr, refused));
  if (check_value && !write) begin
    tb_check(rdata === expected, $sformatf("core %0d: host read of 0x%03h gave 0x%08h, expected 0x%08h", c,
                                           addr, rdata, expected));
  end
endtask

function automatic logic [31:0] rn_ctrl_value(input int c);
  return {13'd0, cfg_ptp_tc[c], cfg_domain[c], 7'd0, sy_gm[c]};
endfunction

function automatic logic [31:0] rn_pd_ctrl_value();
  return {16'd0, 8'd64, 4'(sy_allowed_lost), 4'(rn_window)};
endfunction

task automatic rn_host_access(input int c);
  int p;
  logic [47:0] mac;
  logic [15:0] addr;
  p = $urandom_range(0, NumPorts - 1);
  while (!sy_port_on[c][p]) p = (p + 1) % NumPorts;
  mac = port_mac(c, p);
  case ($urandom_range(0, 19))
    0: rn_expect_access(c, 1'b0, RegId, 0, 1'b0, 1'b1, IdValue);
    1: rn_expect_access(c, 1'b0, RegVersion, 0, 1'b0, 1'b1, 32'h0000_0001);
    2: rn_expect_access(c, 1'b0, RegCtrl, 0, 1'b0, 1'b1, rn_ctrl_value(c));
    3: rn_expect_access(c, 1'b0, RegSyncCtrl, 0, 1'b0, 1'b1, {24'd0, 8'(sy_log)});
    4: rn_expect_access(c, 1'b0, RegPdCtrl, 0, 1'b0, 1'b1, rn_pd_ctrl_value());
    5: rn_expect_access(c, 1'b0, RegRateBound, 0, 1'b0, 1'b1, 32'(sy_servo_setup.rate_bound));
    6: rn_expect_access(c, 1'b0, RegServoKp, 0, 1'b0, 1'b1, 32'(sy_servo_setup.kp));
    7: rn_expect_access(c, 1'b0, RegSyncTimeout, 0, 1'b0, 1'b1, 32'(sy_servo_setup.sync_timeout));
    8: rn_expect_access(c, 1'b0, port_addr(p, PortCtrl), 0, 1'b0, 1'b1,
                        port_ctrl_value(sy_role[c][p], port_speed[c][p], sy_pd_log));
    9: rn_expect_access(c, 1'b0, port_addr(p, PortMacLo), 0, 1'b0, 1'b1, mac[31:0]);
    10: rn_expect_access(c, 1'b0, port_addr(p, PortRxLatency), 0, 1'b0, 1'b1, cfg_rx_latency[c][p]);
    11: rn_expect_access(c, 1'b0, RnUnmapped, 0, 1'b1, 1'b0, 0);
    12: begin
      addr = (NumPorts < 8) ? port_addr(NumPorts, PortCtrl) : RnUnmapped;
      rn_expect_access(c, 1'b0, addr, 0, 1'b1, 1'b0, 0);
    end
    13: begin
      rn_expect_access(c, 1'b1, RegServoKi, 32'(sy_servo_setup.ki), 1'b0, 1'b0, 0);
      rn_expect_access(c, 1'b0, RegServoKi, 0, 1'b0, 1'b1, 32'(sy_servo_setup.ki));
    end
    14: rn_expect_access(c, 1'b1, port_addr(p, PortMacHi), {16'd0, mac[47:32]}, 1'b0, 1'b0, 0);
    15: begin
      rn_expect_access(c, 1'b1, RegId, $urandom, 1'b0, 1'b0, 0);
      rn_expect_access(c, 1'b0, RegId, 0, 1'b0, 1'b1, IdValue);
    end
    16: begin
      rn_expect_access(c, 1'b1, RegSyncCtrl, 32'h0000_0004, 1'b1, 1'b0, 0);
      rn_expect_access(c, 1'b0, RegSyncCtrl, 0, 1'b0, 1'b1, {24'd0, 8'(sy_log)});
    end
    17: begin
      rn_expect_access(c, 1'b1, RegPdCtrl, {16'd0, 8'd64, 4'(sy_allowed_lost), 4'd1}, 1'b1, 1'b0, 0);
      rn_expect_access(c, 1'b0, RegPdCtrl, 0, 1'b0, 1'b1, rn_pd_ctrl_value());
    end
    18: begin
      rn_expect_access(c, 1'b1, RegRateBound, 32'd2199023257, 1'b1, 1'b0, 0);
      rn_expect_access(c, 1'b0, RegRateBound, 0, 1'b0, 1'b1, 32'(sy_servo_setup.rate_bound));
    end
    default: begin
      if (!sy_gm[c]) rn_expect_access(c, 1'b1, RegTrim, 32'd1000, 1'b1, 1'b0, 0);
      else rn_expect_access(c, 1'b0, RegPdDelayThresh, 0, 1'b0, 1'b1, 32'd100000);
    end
  endcase
endtask

task automatic rn_host_loop(input int c);
  while (rn_host_on) begin
    wait_cycles(c, $urandom_range(300, 6000));
    if (rn_host_on) rn_host_access(c);
  end
endtask

// Disturbances

task automatic rn_apply_light(input rn_event_t event_info);
  $display("random: %0.3f ns: %s", $realtime, rn_event_text(event_info));
  if (event_info.kind == RnDrop) links[event_info.link].drop_next(event_info.dir, event_info.msg_type);
  else links[event_info.link].corrupt_next(event_info.dir, event_info.msg_type);
  sy_faults++;
endtask

function automatic ts_ptp_msg rn_second_message(input omp_ts_msg_e kind, input ts_frame request);
  ts_ptp_msg message;
  message = new();
  message.set_type(kind);
  message.src_mac = 48'h02_00_5E_AA_00_07;
  message.source_clock = RnSecondClock;
  message.source_port = 16'd2;
  message.seq_id = request.ptp.seq_id;
  message.requesting_clock = request.ptp.source_clock;
  message.requesting_port = request.ptp.source_port;
  message.body_sec = 48'd1000 + 48'($urandom_range(0, 1000));
  message.body_ns = $urandom_range(0, 999_999_999);
  message.correction = longint'($urandom_range(0, 65535));
  message.log_interval = 8'h7F;
  return message;
endfunction

// A second responder answers each of the next exchanges of one side of a
// link as soon as the request is on the wire, ahead of the real responder.
// It sends no follow-up, because one sent at once would complete the
// exchange before the real Pdelay_Resp comes.
task automatic rn_second_responder(input int l, input int side, input int unsigned exchanges,
                                  input longint interval_cycles);
  int c;
  int p;
  int seen;
  int unsigned answered;
  longint deadline;
  c = links[l].core[side];
  p = links[l].port[side];
  seen = tx_frames[c][p].size();
  answered = 0;
  deadline = edge_count[c] + longint'(exchanges + 2) * interval_cycles;
  while (answered < exchanges && edge_count[c] < deadline) begin
    wait_edge(c);
    while (seen < tx_frames[c][p].size()) begin
      ts_frame request;
      byte unsigned bytes[$];
      request = tx_frames[c][p][seen];
      seen++;
      if (!request.is_type(MsgPdelayReq) || request.ptp == null || answered >= exchanges) continue;
      ptp_frame_bytes(rn_second_message(MsgPdelayResp, request), bytes);
      links[l].inject(1 - side, bytes, 1'b0);
      answered++;
      rn_second_injected++;
    end
  end
  tb_check(answered == exchanges, $sformatf("second responder answered %0d of %0d exchanges of core %0d port %0d",
                                            answered, exchanges, c, p));
endtask

task automatic rn_apply_heavy(input rn_event_t event_info, output longint end_fs);
  $display("random: %0.3f ns: %s", $realtime, rn_event_text(event_info));
  case (event_info.kind)
    RnOutage: begin
      links[event_info.link].set_down(0, 1'b1);
      links[event_info.link].set_down(1, 1'b1);
      sy_run(event_info.length);
      links[event_info.link].set_down(0, 1'b0);
      links[event_info.link].set_down(1, 1'b0);
    end
    RnSecondResponder: begin
      rn_second_responder(event_info.link, event_info.dir, event_info.length, sy_cycles_of_log(sy_pd_log));
    end
    RnGmStep: sy_time_command(0, (event_info.dir != 0) ? 32'd3 : 32'd2, event_info.size);
    default: sy_trim(0, event_info.trim);
  endcase
  end_fs = now_fs();
  $display("random: %0.3f ns: %s ends", $realtime, rn_kind_name(event_info.kind));
endtask

// Intervals of core 0 with the light events of a segment at their places
task automatic rn_run_segment(input int segment, input int unsigned intervals);
  int next;
  next = 0;
  for (int unsigned k = 0; k < intervals; k++) begin
    while (next < rn_light[segment].size() && rn_light[segment][next].at <= k) begin
      rn_apply_light(rn_light[segment][next]);
      next++;
    end
    wait_cycles(0, sy_interval_cycles);
  end
endtask

// Every core that takes results locked again on a result after a time
function automatic bit rn_relocked(input longint after_fs);
  for (int c = 1; c < num_cores; c++) begin
    sy_slave_t last;
    if (sy_slave[c] < 0) continue;
    if (!sy_servo[c].locked || sy_taken[c].size() == 0) return 1'b0;
    last = sy_taken[c][sy_taken[c].size()-1];
    if (clock_model[c].edge_fs(last.release_cycle) <= after_fs) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic rn_sync_test(input string name);
  bit ready;
  longint start_fs[$];
  longint end_fs[$];
  longint verify_fs[$];
  int unsigned samples_before[$];
  longint interval_fs;
  int lock_worst;

  rn_choose();
  sy_bring_up();
  interval_fs = sy_interval_cycles * NominalPeriodFs;

  // Background frames start once the latency registers are written, since
  // the harness stamps them with the values it wrote
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      tx_stream[c][p].bg_load_pct = rn_load_pct[c][p];
      tx_stream[c][p].next_bg_fs = now_fs();
    end
  end
  for (int c = 0; c < num_cores; c++) begin
    apb_write(c, RegPdCtrl, rn_pd_ctrl_value());
    for (int p = 0; p < NumPorts; p++) sy_setup[c][p].window = rn_window;
  end
  sy_wait_peer_delay(ready);
  if (ready) begin
    sy_start_grandmaster(0, sy_gm_start_time());
    rn_host_on = 1'b1;
    for (int c = 0; c < num_cores; c++) begin
      fork
        automatic int core = c;
        rn_host_loop(core);
      join_none
    end
    rn_run_segment(0, RnSettleIntervals);

    foreach (rn_heavy[h]) begin
      int quiet;
      longint finished;
      int unsigned waited;
      sy_run(rn_heavy[h].at);
      start_fs.push_back(now_fs());
      quiet = sy_quiet_from_fs.size();
      sy_disturb(now_fs(), longint'(1) << 62);
      rn_apply_heavy(rn_heavy[h], finished);
      end_fs.push_back(finished);

      // Time error is checked again from 64 intervals after the relock
      waited = 0;
      while (!rn_relocked(finished) && waited < RnRelockLimit) begin
        sy_run(1);
        waited++;
      end
      wait_cycles(0, SyLagCycles + SyJobCycles);
      tb_check(rn_relocked(finished), $sformatf("no relock within %0d intervals after %s", RnRelockLimit,
                                                rn_kind_name(rn_heavy[h].kind)));
      sy_quiet_to_fs[quiet] = now_fs() + longint'(SySettleIntervals) * interval_fs;
      verify_fs.push_back(sy_quiet_to_fs[quiet]);
      $display("random: %0.3f ns: relocked after %0d intervals, time error checked again from %0.3f ns",
               $realtime, waited, real'(sy_quiet_to_fs[quiet]) / 1.0e6);
      samples_before.push_back(0);
      for (int c = 1; c < num_cores; c++) samples_before[h] += sy_time_samples[c];
      rn_run_segment(h + 1, RnVerifyIntervals);
    end
  end
  rn_host_on = 1'b0;
  sy_finish();
  if (!ready) return;

  // Every planned fault met its frame
  foreach (rn_all_links[i]) begin
    for (int dir = 0; dir < 2; dir++) begin
      ts_link_faults faults;
      faults = links[rn_all_links[i]].faults[dir];
      tb_check(faults.drop_types.size() == 0 && faults.corrupt_types.size() == 0, $sformatf(
               "link %0d dir %0d: %0d drops and %0d corruptions never met their frame", rn_all_links[i], dir,
               faults.drop_types.size(), faults.corrupt_types.size()));
    end
  end
  sy_expect_samples(16);
  $display("random: %0d light faults, %0d second responses, %0d host accesses", sy_faults,
           rn_second_injected, rn_host_accesses);
  tb_check(rn_host_accesses != 0, "no host access was made");

  // Relock after each heavy disturbance, and time error samples after it
  lock_worst = 0;
  foreach (rn_heavy[h]) begin
    int unsigned samples;
    for (int c = 1; c < num_cores; c++) begin
      int lock;
      int to_index;
      if (sy_slave[c] < 0) continue;
      to_index = (h + 1 < rn_heavy.size()) ? sy_first_sync_after(c, start_fs[h+1]) : 1 << 30;
      lock = sy_lock_intervals(c, sy_first_sync_after(c, end_fs[h]), to_index);
      $display("core %0d: locked %0d Syncs after %s", c, lock, rn_kind_name(rn_heavy[h].kind));
      if (lock > lock_worst) lock_worst = lock;
    end
    samples = 0;
    for (int c = 1; c < num_cores; c++) samples += sy_time_samples[c];
    tb_check(samples > samples_before[h], $sformatf("no time error sample after %s",
                                                    rn_kind_name(rn_heavy[h].kind)));
    if (rn_heavy[h].kind == RnSecondResponder) begin
      int c;
      int p;
      c = links[rn_heavy[h].link].core[rn_heavy[h].dir];
      p = links[rn_heavy[h].link].port[rn_heavy[h].dir];
      tb_check(sy_pd[c][p].counters_low[CntPdMultiple] != 0, $sformatf(
               "core %0d port %0d: the model counted no PD_MULTIPLE after the second responder", c, p));
    end
  end
  measure({name, "_time_error"}, sy_worst_time_error(), "ns", SyTimeErrorTarget);
  measure({name, "_relock"}, real'(lock_worst), "intervals", real'(SyLockTarget));
  measure({name, "_master_sync_latency"}, real'(sy_master_sync_latency_max), "cycles",
          real'(SyMasterSyncTarget));
  measure({name, "_follow_up_latency"}, real'(sy_follow_up_latency_max), "cycles",
          real'(SyFollowUpTarget));
endtask

// Peer delay under random changes of role and speed: two cores joined on
// ports 0 and 1, every port checked against the peer delay model

typedef enum int {
  RnRole,
  RnSpeed,
  RnPdFault,
  RnPdSecond
} rn_change_e;

typedef struct {
  rn_change_e kind;
  int core;
  int port;
  omp_ts_role_e role;
  omp_speed_e speed;
  int link;
  int dir;
  int msg_type;
  bit corrupt;
  int unsigned wait_intervals;
} rn_change_t;

omp_ts_role_e rn_role[NumCores][NumPorts];

function automatic bit rn_refused(input int c, input int p, input omp_ts_role_e role);
  if (role != RoleSlave) return 1'b0;
  for (int q = 0; q < NumPorts; q++) if (q != p && rn_role[c][q] == RoleSlave) return 1'b1;
  return 1'b0;
endfunction

task automatic rn_roles_test();
  rn_change_t changes[$];
  int unsigned count;
  int types[3];
  int links_used[2];
  longint switch_fs[$];
  ts_stamp_audit_t total;

  types = '{MsgPdelayReq, MsgPdelayResp, MsgPdelayRespFollowUp};
  num_cores = 2;
  for (int c = 0; c < NumCores; c++) core_ppm[c] = real'(int'($urandom_range(0, 200_000)) - 100_000) / 1000.0;
  err_log_interval = -16 + int'($urandom_range(0, 2));
  for (int p = 0; p < 2; p++) begin
    omp_speed_e speed;
    speed = omp_speed_e'($urandom_range(0, 2));
    port_speed[0][p] = speed;
    port_speed[1][p] = speed;
    msg_backpressure_pct[0][p] = ($urandom_range(0, 1) == 1) ? $urandom_range(5, 30) : 0;
    msg_backpressure_pct[1][p] = ($urandom_range(0, 1) == 1) ? $urandom_range(5, 30) : 0;
    links_used[p] = err_join(0, p, 1, p, err_random_delay_fs(), err_random_delay_fs());
    for (int c = 0; c < 2; c++) begin
      err_active[c][p] = 1'b1;
      err_truth[c][p] = 1'b1;
      rn_role[c][p] = RoleMaster;
    end
  end

  // Schedule
  count = $urandom_range(8, 14);
  for (int i = 0; i < count; i++) begin
    rn_change_t change;
    int pick;
    pick = $urandom_range(0, 9);
    change.kind = (pick < 5) ? RnRole : (pick < 7) ? RnSpeed : (pick < 9) ? RnPdFault : RnPdSecond;
    change.core = $urandom_range(0, 1);
    change.port = $urandom_range(0, 1);
    change.role = omp_ts_role_e'($urandom_range(0, 3));
    change.speed = omp_speed_e'($urandom_range(0, 2));
    change.link = links_used[$urandom_range(0, 1)];
    change.dir = $urandom_range(0, 1);
    change.msg_type = types[$urandom_range(0, 2)];
    change.corrupt = $urandom_range(0, 1);
    change.wait_intervals = $urandom_range(1, 4);
    changes.push_back(change);
  end

  for (int c = 0; c < 2; c++) $display("random: core %0d at %0.3f ppm", c, core_ppm[c]);
  $display("random: Pdelay_Req interval 2^%0d s", err_log_interval);
  for (int p = 0; p < 2; p++) begin
    $display("random: link %0d joins port %0d of both cores, %s, %0d fs there, %0d fs back, backpressure %0d%% and %0d%%",
             links_used[p], p, speed_name(port_speed[0][p]), links[links_used[p]].delay_fs[0],
             links[links_used[p]].delay_fs[1], msg_backpressure_pct[0][p], msg_backpressure_pct[1][p]);
  end
  foreach (changes[i]) begin
    case (changes[i].kind)
      RnRole: $display("random: change %0d: core %0d port %0d to %s, then %0d intervals", i, changes[i].core,
                       changes[i].port, changes[i].role.name(), changes[i].wait_intervals);
      RnSpeed: $display("random: change %0d: link %0d to %s, then %0d intervals", i, changes[i].link,
                        speed_name(changes[i].speed), changes[i].wait_intervals);
      RnPdFault: $display("random: change %0d: link %0d dir %0d %s the next %s, then %0d intervals", i,
                          changes[i].link, changes[i].dir, changes[i].corrupt ? "corrupts" : "drops",
                          rn_type_name(changes[i].msg_type), changes[i].wait_intervals);
      default: $display("random: change %0d: second responder to core %0d of link %0d, then %0d intervals", i,
                        changes[i].dir, changes[i].link, changes[i].wait_intervals);
    endcase
  end

  err_bring_up();
  err_run_intervals(3);
  err_check_all();
  total = '{default: 0};

  foreach (changes[i]) begin
    rn_change_t change;
    longint effect_cycle;
    change = changes[i];
    case (change.kind)
      RnRole: begin
        bit refused;
        refused = rn_refused(change.core, change.port, change.role);
        err_wait_still(change.core, change.port);
        err_port_write(change.core, change.port, change.role, port_speed[change.core][change.port], refused,
                       effect_cycle);
        $display("random: %0.3f ns: core %0d port %0d to %s%s from cycle %0d", $realtime, change.core,
                 change.port, change.role.name(), refused ? ", refused," : "", effect_cycle);
        if (!refused) rn_role[change.core][change.port] = change.role;
        err_after_change(change.core, change.port, rn_role[change.core][change.port] != RoleDisabled &&
                         rn_role[1 - change.core][change.port] != RoleDisabled);
      end
      RnSpeed: begin
        int side_port[2];
        longint effect[2];
        longint at_fs;
        for (int side = 0; side < 2; side++) side_port[side] = links[change.link].port[side];
        fork
          begin
            err_wait_still(0, side_port[0]);
            err_port_write(0, side_port[0], rn_role[0][side_port[0]], change.speed, 1'b0, effect[0]);
          end
          begin
            err_wait_still(1, side_port[1]);
            err_port_write(1, side_port[1], rn_role[1][side_port[1]], change.speed, 1'b0, effect[1]);
          end
        join
        $display("random: %0.3f ns: link %0d to %s from cycles %0d and %0d", $realtime, change.link,
                 speed_name(change.speed), effect[0], effect[1]);
        err_switch_link(change.link, change.speed, at_fs);
        switch_fs.push_back(at_fs);
        wait_cycles(0, 1600);
        err_checkpoint(0, side_port[0]);
        err_checkpoint(1, side_port[1]);
      end
      // A fault waits for its frame, so with an end Disabled it would hit
      // the first exchange after a later change, which must then complete
      RnPdFault: begin
        bit idle;
        idle = rn_role[links[change.link].core[0]][links[change.link].port[0]] == RoleDisabled ||
            rn_role[links[change.link].core[1]][links[change.link].port[1]] == RoleDisabled;
        $display("random: %0.3f ns: link %0d dir %0d %s the next %s%s", $realtime, change.link, change.dir,
                 change.corrupt ? "corrupts" : "drops", rn_type_name(change.msg_type),
                 idle ? ", left out because an end is Disabled" : "");
        if (!idle && change.corrupt) links[change.link].corrupt_next(change.dir, change.msg_type);
        else if (!idle) links[change.link].drop_next(change.dir, change.msg_type);
      end
      default: begin
        int c;
        int p;
        c = links[change.link].core[change.dir];
        p = links[change.link].port[change.dir];
        $display("random: %0.3f ns: second responder to core %0d port %0d%s", $realtime, c, p,
                 (rn_role[c][p] == RoleDisabled) ? ", which is Disabled and sends no request" : "");
        if (rn_role[c][p] != RoleDisabled) rn_second_responder(change.link, change.dir, 1, err_interval_cycles());
      end
    endcase
    err_run_intervals(change.wait_intervals);
    err_check_all();
  end

  // Every port Master again, and running within four intervals
  for (int c = 0; c < 2; c++) begin
    for (int p = 0; p < 2; p++) begin
      longint effect_cycle;
      if (rn_role[c][p] == RoleMaster) continue;
      err_wait_still(c, p);
      err_port_write(c, p, RoleMaster, port_speed[c][p], 1'b0, effect_cycle);
      rn_role[c][p] = RoleMaster;
    end
  end
  err_run_intervals(4);
  err_check_all();
  err_finish();
  for (int c = 0; c < 2; c++) begin
    for (int p = 0; p < 2; p++) begin
      ts_stamp_audit_t audit;
      audit = '{default: 0};
      audit_responder_stamps(c, p, 0, now_fs(), audit);
      audit_add(total, audit);
      tb_check(err_model[c][p].as_capable, $sformatf("core %0d port %0d is not asCapable at the end", c, p));
      tb_check(err_seen_status[c][p][2:0] == 3'b111, $sformatf(
               "core %0d port %0d: PD_STATUS flags %03b at the end, expected 111", c, p, err_seen_status[c][p][2:0]));
    end
  end
  foreach (links_used[i]) begin
    for (int dir = 0; dir < 2; dir++) begin
      ts_link_faults faults;
      faults = links[links_used[i]].faults[dir];
      tb_check(faults.drop_types.size() == 0 && faults.corrupt_types.size() == 0, $sformatf(
               "link %0d dir %0d: a planned fault never met its frame", links_used[i], dir));
    end
  end
  measure("rand_roles_stamp_rx_error", total.rx_worst_ns, "ns", 0.01);
  measure("rand_roles_stamp_tx_error", total.tx_worst_ns, "ns", 0.01);
  if (err_truth_samples != 0) measure("rand_roles_delay_error", err_delay_error_max, "ns", ErrDelayTarget);
endtask

// Resets on rst_n, time_rst_n or both at random moments, under peer delay
// traffic with background frames and backpressure. Without a grandmaster
// the synchronized clock is the local one, which the harness checks every
// cycle through every reset.

typedef struct {
  int core;
  bit core_reset;
  bit time_reset;
  int unsigned hold;
  bit cut;
  int unsigned wait_intervals;
} rn_reset_t;

task automatic rn_reconfigure(input int c, input int log_interval);
  configure_core(c);
  for (int p = 0; p < NumPorts; p++) configure_port(c, p, RoleMaster, log_interval);
endtask

task automatic rn_resets_test();
  rn_reset_t resets[$];
  int log_interval;
  longint interval_fs;
  int unsigned count;
  longint core_release[NumCores];

  core_release = '{default: 0};
  num_cores = $urandom_range(2, 3);
  for (int c = 0; c < NumCores; c++) core_ppm[c] = real'(int'($urandom_range(0, 200_000)) - 100_000) / 1000.0;
  log_interval = -16 + int'($urandom_range(0, 2));
  for (int p = 0; p < NumPorts; p++) begin
    omp_speed_e speed;
    speed = omp_speed_e'($urandom_range(0, 2));
    for (int c = 0; c < NumCores; c++) begin
      port_speed[c][p] = speed;
      msg_backpressure_pct[c][p] = $urandom_range(0, 30);
      bg_load_pct[c][p] = (rn_loaded_log(speed) <= log_interval) ? $urandom_range(0, 30) : 0;
    end
  end

  // Ring ports 0 and 1 with three cores all run at the speed of port 0
  if (num_cores == 3) begin
    for (int c = 0; c < NumCores; c++) begin
      port_speed[c][1] = port_speed[c][0];
      bg_load_pct[c][1] = bg_load_pct[c][0];
    end
  end
  count = $urandom_range(3, 5);
  for (int i = 0; i < count; i++) begin
    rn_reset_t reset;
    int kind;
    kind = $urandom_range(0, 2);
    reset.core = $urandom_range(0, num_cores - 1);
    reset.core_reset = kind != 1;
    reset.time_reset = kind != 0;
    reset.hold = $urandom_range(3, 80);
    reset.cut = $urandom_range(0, 1);
    reset.wait_intervals = $urandom_range(0, 3);
    resets.push_back(reset);
  end

  $display("random: %0d cores, Pdelay_Req interval 2^%0d s", num_cores, log_interval);
  for (int c = 0; c < num_cores; c++) $display("random: core %0d at %0.3f ppm", c, core_ppm[c]);
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      $display("random: core %0d port %0d %s, background %0d%%, backpressure %0d%%", c, p,
               speed_name(port_speed[c][p]), bg_load_pct[c][p], msg_backpressure_pct[c][p]);
    end
  end
  foreach (resets[i]) begin
    $display("random: reset %0d: core %0d, %s for %0d cycles%s, then %0d intervals", i, resets[i].core,
             resets[i].core_reset ? (resets[i].time_reset ? "rst_n and time_rst_n" : "rst_n") : "time_rst_n",
             resets[i].hold, (resets[i].cut && resets[i].core_reset) ? " while a message frame is half taken" : "",
             resets[i].wait_intervals);
  end

  harness_default_links();
  harness_start();
  configure_all(log_interval);
  interval_fs = pdelay_interval_fs(log_interval);
  wait_us(4.0 * real'(interval_fs) / 1.0e9);

  foreach (resets[i]) begin
    rn_reset_t reset;
    int c;
    int cut_port;
    longint reset_fs;
    longint release_cycle;
    longint resume_fs;
    logic [31:0] rdata;
    logic slverr;
    reset = resets[i];
    c = reset.core;
    wait_us(real'(reset.wait_intervals) * real'(interval_fs) / 1.0e9);
    cut_port = -1;
    if (reset.cut && reset.core_reset) wait_frame_in_progress(c, now_fs() + 2 * interval_fs, cut_port);
    assert_reset(c, reset.core_reset, reset.time_reset);
    reset_fs = now_fs();
    $display("random: %0.3f ns: reset %0d of core %0d in cycle %0d%s", $realtime, i, c, edge_count[c],
             (cut_port >= 0) ? $sformatf(", cutting a frame of port %0d", cut_port) : "");

    // Only the clock registers refuse while the clock unit alone is in reset
    if (reset.time_reset && !reset.core_reset) begin
      apb_read(c, RegStepCount, rdata, slverr);
      tb_check(slverr === 1'b1, $sformatf("core %0d: STEP_COUNT read in the clock unit's reset gave no PSLVERR", c));
      reg_expect(c, RegPdDelayThresh, 32'd100000, "PD_DELAY_THRESH in the clock unit's reset");
    end
    wait_cycles(c, reset.hold);
    release_reset(c, reset.core_reset, reset.time_reset, release_cycle);
    if (reset.core_reset) core_release[c] = release_cycle + 2;
    if (reset.core_reset) begin
      first_access_after_core_reset(c, release_cycle, RegClockIdLo);
      reg_expect(c, RegCtrl, CtrlReset, "CTRL after rst_n");
      reg_expect(c, RegPdCtrl, 32'h430 + 32'(CoreCfg.window_depth), "PD_CTRL after rst_n");
      for (int p = 0; p < NumPorts; p++) begin
        reg_expect(c, port_addr(p, PortCtrl), PortCtrlReset, $sformatf("port %0d PORT_CTRL after rst_n", p));
        reg_expect(c, port_addr(p, PortPdStatus), 32'd0, $sformatf("port %0d PD_STATUS after rst_n", p));
      end
    end
    capture_now(c);
    if (reset.core_reset) rn_reconfigure(c, log_interval);
    resume_fs = now_fs();
    wait_us(6.0 * real'(interval_fs) / 1.0e9);

    // Every port of the core runs again, from the first sequenceId after
    // rst_n and from the next one after time_rst_n alone
    for (int p = 0; p < NumPorts; p++) begin
      logic [15:0] ids[$];
      logic [31:0] status;
      request_sequence(c, p, core_release[c], ids);
      tb_check(ids.size() >= 3, $sformatf("core %0d port %0d: %0d Pdelay_Req after reset %0d", c, p,
                                          ids.size(), i));
      foreach (ids[k]) begin
        if (reset.core_reset) begin
          tb_check(ids[k] == 16'(PdelaySeqStart + k), $sformatf(
                   "core %0d port %0d: Pdelay_Req %0d after rst_n has sequenceId %0d, expected %0d", c, p, k,
                   ids[k], 16'(PdelaySeqStart + k)));
        end else if (k != 0) begin
          tb_check(ids[k] == 16'(ids[k-1] + 1), $sformatf(
                   "core %0d port %0d: Pdelay_Req sequenceId %0d follows %0d", c, p, ids[k], ids[k-1]));
        end
      end
      tb_check(own_follow_ups(c, p, resume_fs) >= 2, $sformatf(
               "core %0d port %0d: %0d follow-ups to its own requests after reset %0d", c, p,
               own_follow_ups(c, p, resume_fs), i));
      reg_read(c, port_addr(p, PortPdStatus), status);
      tb_check(status[0] && status[2], $sformatf(
               "core %0d port %0d: PD_STATUS 0x%08h after reset %0d, expected asCapable and a delay", c, p,
               status, i));
    end
    if (cut_port >= 0) begin
      tb_check(msg_cut_frames[c][cut_port] != 0, $sformatf("core %0d port %0d: no frame cut by reset %0d", c,
                                                           cut_port, i));
    end
    audit_all(resume_fs + 1_000_000_000, now_fs(), $sformatf("after reset %0d", i));
  end

  for (int c = 0; c < num_cores; c++) begin
    tb_check(ptp_checks[c] != 0 && ptp_errors[c] == 0, $sformatf("ptp_time_o of core %0d", c));
    for (int p = 0; p < NumPorts; p++) begin
      tb_check(msg_protocol_errors[c][p] == 0, $sformatf("core %0d port %0d: message stream errors", c, p));
    end
  end
endtask
