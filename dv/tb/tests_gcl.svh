// Gate schedule tests, included in tb_top

typedef omp_ref_pkg::gcl_entry gcl_entry_t;

localparam longint GclEdgeNs = 24;
localparam longint GclEarlyNs = 12;
localparam longint GclShortNs = 8;
localparam longint GclStartToleranceNs = 6;
localparam int unsigned GclHistory = 8;
localparam int unsigned GclTimingLimit = 2;
localparam longint GclLateNs = (longint'(GclTimingLimit) * ClockPeriodPs + 999) / 1000;

omp_ref_pkg::gcl_model gcl_ref = new();
omp_speed_e gcl_speed = Speed10G;
int unsigned gcl_latency;
int unsigned gcl_add_frag_size;

// Admin list as last loaded, handed to the model at the request
gcl_entry_t gcl_main[$];
gcl_entry_t gcl_subs[16][$];
longint unsigned gcl_cycle_ns;
longint unsigned gcl_ext_ns;

// Observed gate changes, each with the times of the cycles before it
typedef struct {
  int unsigned cycle;
  longint ns;
  longint history[GclHistory];
  logic [7:0] gates;
} gcl_change_t;

gcl_change_t gcl_changes[$];
bit gcl_recording;
logic [7:0] gcl_gates_previous;
longint gcl_time_history[GclHistory];
longint gcl_recorded_until;
int gcl_worst_deviation;

// Sampled between edges, where time and gates of one cycle stand together
always @(negedge clk) begin
  longint t_now;
  gcl_change_t change;
  t_now = now_ns();
  if (gcl_recording) gcl_recorded_until = t_now;
  if (gcl_recording && rst_n && tx_gate_state !== gcl_gates_previous) begin
    change.cycle = cycle;
    change.ns = t_now;
    change.history = gcl_time_history;
    change.gates = tx_gate_state;
    gcl_changes.push_back(change);
  end
  gcl_gates_previous = tx_gate_state;
  for (int i = GclHistory - 1; i > 0; i--) gcl_time_history[i] = gcl_time_history[i-1];
  gcl_time_history[0] = t_now;
end

// Readiness of frames sent by these tests
tb_frame gcl_waiting [$];
longint  gcl_ready_ns[int unsigned];

always @(posedge clk) begin
  for (int i = gcl_waiting.size() - 1; i >= 0; i--) begin
    if (gcl_waiting[i].accepted) begin
      gcl_ready_ns[gcl_waiting[i].id] = now_ns();
      gcl_waiting.delete(i);
    end
  end
end

// Helpers

function automatic longint gcl_align(input longint t_ns, input longint unit_ns);
  return ((t_ns + unit_ns - 1) / unit_ns) * unit_ns;
endfunction

function automatic omp_speed_e gcl_speed_of(input string name);
  int n;
  n = name.len();
  if (n > 4 && name.substr(n - 4, n - 1) == "_10g") return Speed10G;
  if (n > 4 && name.substr(n - 4, n - 1) == "_2g5") return Speed2G5;
  if (n > 3 && name.substr(n - 3, n - 1) == "_1g") return Speed1G;
  return Speed10G;
endfunction

function automatic string gcl_stem(input string name);
  int n;
  n = name.len();
  if (n > 4 && (name.substr(n - 4, n - 1) == "_10g" || name.substr(n - 4, n - 1) == "_2g5"))
    return name.substr(0, n - 5);
  if (n > 3 && name.substr(n - 3, n - 1) == "_1g") return name.substr(0, n - 4);
  return name;
endfunction

function automatic string gcl_speed_text(input omp_speed_e s);
  case (s)
    Speed1G:  return "1g";
    Speed2G5: return "2g5";
    default:  return "10g";
  endcase
endfunction

task automatic gcl_wait_until(input longint t_ns);
  while (now_ns() < t_ns) @(posedge clk);
endtask

task automatic gcl_empty_subs(output gcl_entry_t subs[16][$]);
  for (int k = 0; k < 16; k++) subs[k].delete();
endtask

task automatic gcl_read_time(input logic [15:0] addr, output longint t_ns);
  logic [31:0] ns;
  logic [31:0] sec_lo;
  logic [31:0] sec_hi;
  reg_read(addr, ns);
  reg_read(addr + 16'd4, sec_lo);
  reg_read(addr + 16'd8, sec_hi);
  t_ns = (longint'({sec_hi[15:0], sec_lo}) - time_epoch_sec) * NsPerSecond + longint'(ns);
endtask

// Speed, egress latency and gate enable
task automatic gcl_setup(input omp_speed_e speed, input int unsigned latency,
                         input bit [7:0] admin_gates);
  gcl_speed   = speed;
  gcl_latency = latency;
  set_pcs_speed(speed);
  apb_write(RegPortCtrl, 32'(speed));
  apb_write(RegEgressLatency, 32'(latency));
  apb_write(RegGclCtrl, {16'd0, admin_gates, 8'h01});
  gcl_ref = new();
  gcl_ref.admin_gate_states = admin_gates;
  gcl_changes.delete();
  gcl_worst_deviation = 0;
  $display("gcl: speed %s, egress latency %0d ns", gcl_speed_text(speed), latency);
endtask

task automatic gcl_wait_not_busy();
  logic [31:0] status;
  for (int i = 0; i < 4000; i++) begin
    reg_read(RegGclStatus, status);
    if (!status[1]) return;
  end
  tb_fail("GCL_STATUS.BUSY stays high");
endtask

// Admin bank without the base time
task automatic gcl_load(input gcl_entry_t main_list[$], input gcl_entry_t subs[16][$],
                        input longint unsigned cycle_ns, input longint unsigned ext_ns);
  logic [15:0] addrs [$];
  logic [31:0] values[$];
  gcl_wait_not_busy();
  omp_ref_pkg::gcl_apb_writes(main_list, subs, 0, cycle_ns, ext_ns, addrs, values);
  repeat (3) begin
    void'(addrs.pop_back());
    void'(values.pop_back());
  end
  foreach (addrs[i]) apb_write(addrs[i], values[i]);
  gcl_main = main_list;
  for (int k = 0; k < 16; k++) gcl_subs[k] = subs[k];
  gcl_cycle_ns = cycle_ns;
  gcl_ext_ns   = ext_ns;
endtask

// Write AdminBaseTime and request the change. Returns ConfigChangeTime, or
// Refused when the model refuses it. The request time is only known to a
// few cycles, so the CCT registers decide between the two neighbours.
task automatic gcl_change(input longint base_ns, output longint cct);
  longint request_early;
  longint request_late;
  longint cct_early;
  longint cct_late;
  longint cct_read;
  logic [31:0] errors_before;
  logic [31:0] errors_after;
  logic [31:0] status;
  bit pending;
  int unsigned poll_start;
  longint unsigned seconds;

  seconds = longint'(base_ns) / NsPerSecond + time_epoch_sec;
  apb_write(RegAdminBaseNs, 32'(base_ns % NsPerSecond));
  apb_write(RegAdminBaseSecLo, seconds[31:0]);
  apb_write(RegAdminBaseSecHi, {16'd0, seconds[47:32]});
  gcl_ref.set_list(gcl_main, gcl_subs, base_ns, gcl_cycle_ns, gcl_ext_ns);
  reg_read(RegConfigChangeError, errors_before);

  request_early = now_ns();
  apb_write(RegGclConfigChange, 32'd1);
  request_late = now_ns();

  if (!gcl_ref.admin_valid()) begin
    cct = gcl_ref.config_change(request_early);
    wait_cycles(600);
    reg_read(RegConfigChangeError, errors_after);
    if (errors_after != errors_before + 1)
      tb_fail($sformatf(
              "refused change (%s): CONFIG_CHANGE_ERROR went from %0d to %0d",
              gcl_ref.refusal,
              errors_before,
              errors_after
              ));
    reg_read(RegGclStatus, status);
    if (status[0])
      tb_fail($sformatf("refused change (%s) left CONFIG_PENDING set", gcl_ref.refusal));
    return;
  end

  pending = 1'b0;
  poll_start = cycle;
  for (int i = 0; i < 3000 && !pending; i++) begin
    reg_read(RegGclStatus, status);
    pending = status[0];
  end
  if (!pending) tb_fail("config change: CONFIG_PENDING never set");
  else if (cycle - poll_start > 400)
    $display("gcl: CONFIG_PENDING set %0d cycles after the request", cycle - poll_start);
  wait_cycles(300);
  gcl_read_time(RegCctNs, cct_read);
  reg_read(RegConfigChangeError, errors_after);
  if (errors_after != errors_before)
    tb_fail($sformatf("valid change counted in CONFIG_CHANGE_ERROR (%0d)", errors_after));

  void'(omp_ref_pkg::cct_compute(
      base_ns, gcl_cycle_ns, request_early + ConfigChangeMarginNs, cct_early
  ));
  void'(omp_ref_pkg::cct_compute(
      base_ns, gcl_cycle_ns, request_late + ConfigChangeMarginNs, cct_late
  ));
  if (cct_read == cct_early) begin
    cct = gcl_ref.config_change(request_early);
  end else if (cct_read == cct_late) begin
    cct = gcl_ref.config_change(request_late);
  end else begin
    tb_fail($sformatf(
            "CCT reads %0d, expected %0d or %0d (base %0d, cycle %0d, request %0d to %0d)",
            cct_read,
            cct_early,
            cct_late,
            base_ns,
            gcl_cycle_ns,
            request_early,
            request_late
            ));
    cct = gcl_ref.config_change(request_early);
  end
  $display("gcl: config change at %0d, base %0d, CCT %0d", request_early, base_ns, cct);
endtask

// Every recorded gate change in [from_ns, to_ns] of wire time against the
// model. A change for schedule time S is due in the first cycle whose time
// is at or after S less the egress latency, or at most two cycles later.
task automatic gcl_check_timing(input string label, input longint from_ns, input longint to_ns);
  longint times[$];
  bit [7:0] states[$];
  int unsigned next;
  int worst;
  int unsigned checked;
  int unsigned failures;
  longint latency;

  latency = longint'(gcl_latency);
  if (to_ns > gcl_recorded_until) to_ns = gcl_recorded_until;
  gcl_ref.changes_between(from_ns + latency + GclEdgeNs, to_ns + latency - GclEdgeNs, times,
                          states);
  next = 0;
  while (next < gcl_changes.size() && gcl_changes[next].ns < from_ns) next++;
  worst = 0;
  checked = 0;
  failures = 0;
  foreach (times[i]) begin
    longint target;
    int deviation;
    target = times[i] - latency;

    // Changes before this one that the model does not have. A change due
    // just before the window may show up to the timing limit into it.
    while (next < gcl_changes.size() && gcl_changes[next].ns < target - GclEarlyNs) begin
      if (gcl_changes[next].ns > from_ns + GclEdgeNs + GclLateNs && failures++ < 10)
        tb_fail($sformatf(
                "%s: gate change to %02h at %0d that the schedule does not have",
                label,
                gcl_changes[next].gates,
                gcl_changes[next].ns
                ));
      next++;
    end
    if (next >= gcl_changes.size() || gcl_changes[next].gates !== states[i]) begin
      // A piece a few ns long may be merged into its neighbour
      if (i + 1 < times.size() && times[i+1] - times[i] < GclShortNs) continue;
      if (failures++ < 10)
        tb_fail($sformatf(
                "%s: gates %02h due at %0d (schedule %0d) not seen, next seen %s",
                label,
                states[i],
                target,
                times[i],
                next < gcl_changes.size() ? $sformatf(
                    "%02h at %0d", gcl_changes[next].gates, gcl_changes[next].ns
                ) : "none"
                ));
      continue;
    end

    if (gcl_changes[next].ns < target) begin
      deviation = -int'((target - gcl_changes[next].ns + 1) * 1000 / ClockPeriodPs);
      if (deviation == 0) deviation = -1;
      if (failures++ < 10)
        tb_fail($sformatf(
                "%s: gates %02h due at %0d changed early at %0d",
                label,
                states[i],
                target,
                gcl_changes[next].ns
                ));
    end else begin
      deviation = 0;
      for (int h = 0; h < GclHistory; h++) begin
        if (gcl_changes[next].history[h] >= target) deviation++;
      end
      if (deviation > int'(GclTimingLimit) && failures++ < 10)
        tb_fail($sformatf(
                "%s: gates %02h due at %0d changed %0d cycles late at %0d",
                label,
                states[i],
                target,
                deviation,
                gcl_changes[next].ns
                ));
    end
    if (deviation > worst) worst = deviation;
    checked++;
    next++;
  end
  while (next < gcl_changes.size() && gcl_changes[next].ns <= to_ns - GclEdgeNs) begin
    if (failures++ < 10)
      tb_fail($sformatf(
              "%s: gate change to %02h at %0d that the schedule does not have",
              label,
              gcl_changes[next].gates,
              gcl_changes[next].ns
              ));
    next++;
  end
  if (checked == 0) tb_fail($sformatf("%s: no gate change to check", label));
  $display("gcl: %s: %0d gate changes checked, worst %0d cycles late, %0d failures", label,
           checked, worst, failures);
  if (worst > gcl_worst_deviation) gcl_worst_deviation = worst;
  measure($sformatf("gate_timing_%s_cycles", label), worst, GclTimingLimit);
endtask

// Frames

task automatic gcl_report_counters();
  logic [31:0] value;
  string text;
  logic [15:0] addrs[$];
  string names[$];
  addrs = '{
      RegTxExpress,
      RegTxPreempt,
      RegFragCountTx,
      RegHoldCount,
      RegUnderrun,
      RegCtError,
      RegAbandon
  };
  names = '{
      "TX_EXPRESS",
      "TX_PREEMPT",
      "FRAG_COUNT_TX",
      "HOLD_COUNT",
      "UNDERRUN",
      "CT_ERROR",
      "ABANDON"
  };
  text = "gcl: counters";
  foreach (addrs[i]) begin
    reg_read(addrs[i], value);
    text = {text, $sformatf(" %s %0d", names[i], value)};
  end
  $display("%s", text);
endtask

task automatic gcl_send(input int unsigned tc, input int unsigned len, output tb_frame f);
  f = make_frame(tc, len);
  gcl_waiting.push_back(f);
  send_frame(f);
endtask

task automatic gcl_wait_accepted(input tb_frame f);
  int unsigned waited;
  waited = 0;
  while (!gcl_ready_ns.exists(
      f.id
  )) begin
    @(posedge clk);
    if (waited++ > 100_000) begin
      tb_fail($sformatf("frame %0d never taken by the port", f.id));
      return;
    end
  end
endtask

function automatic int gcl_seen_index(input int unsigned id);
  for (int i = seen.size() - 1; i >= 0; i--) if (seen[i].id == id) return i;
  return -1;
endfunction

task automatic gcl_wait_seen(input int unsigned id, input longint until_ns, output int index);
  index = gcl_seen_index(id);
  while (index < 0 && now_ns() < until_ns) begin
    wait_cycles(16);
    index = gcl_seen_index(id);
  end
endtask

// Judge a frame's start against the schedule. With exclusive set nothing
// else competed for the wire, so it also must not have passed a window it
// fits. late_ns is one more than the spare time of a fitting window that it
// passed, and 0 when it took the first.
task automatic gcl_check_frame(input tb_frame f, input bit exclusive, input string label,
                               output longint late_ns);
  int index;
  string message;
  longint ready_ns;
  longint start_ns;
  late_ns = 0;
  index   = gcl_seen_index(f.id);
  if (index < 0) begin
    tb_fail($sformatf(
            "%s: frame %0d (class %0d, %0d bytes) never left", label, f.id, f.tc, f.data.size()));
    return;
  end
  ready_ns = gcl_ready_ns.exists(f.id) ? gcl_ready_ns[f.id] : 0;
  start_ns = seen[index].start_ns;
  $display(
      "gcl: frame %0d class %0d of %0d bytes ready %0d, on the wire %0d to %0d in %0d fragment(s)",
      f.id, f.tc, f.data.size(), ready_ns, start_ns, seen[index].end_ns, seen[index].fragments);
  message = gcl_ref.check_start(
      f.tc,
      f.data.size(),
      gcl_speed,
      ready_ns + gcl_latency,
      start_ns + gcl_latency,
      GclStartToleranceNs,
      exclusive,
      late_ns
  );
  if (message != "") begin
    longint times[$];
    bit [7:0] states[$];
    tb_fail({label, ": ", message});
    gcl_ref.changes_between(start_ns + gcl_latency - 40_000, start_ns + gcl_latency + 40_000, times,
                            states);
    $display("gcl: frame %0d ready %0d, wire start %0d, end %0d, latency %0d", f.id, ready_ns,
             start_ns, seen[index].end_ns, gcl_latency);
    foreach (times[i]) $display("gcl:   schedule %0d gates %02h", times[i], states[i]);
  end
  if (late_ns > 0)
    $display(
        "gcl: FINDING %s: frame %0d of %0d bytes passed a window that fits it by %0d ns",
        label,
        f.id,
        f.data.size(),
        late_ns - 1
    );
endtask

// Gate timing: a list, then a second list across a config change

function automatic void gcl_list_flat(output gcl_entry_t main_list[$],
                                      output longint unsigned cycle_ns);
  main_list = '{
      omp_ref_pkg::set_gates(8'h81, 500),
      omp_ref_pkg::set_gates(8'h42, 700),
      omp_ref_pkg::set_gates(8'h24, 300),
      omp_ref_pkg::set_gates(8'h18, 1100),
      omp_ref_pkg::set_gates(8'hFF, 400),
      omp_ref_pkg::set_gates(8'h00, 250),
      omp_ref_pkg::set_gates(8'h5A, 900),
      omp_ref_pkg::set_gates(8'h99, 350)
  };
  cycle_ns = 4500;
endfunction

// Sub-list calls with repeats, holds and releases. A cycle of 2300 ns cuts
// the third repeat of sub-list 5, one of 3500 ns holds the last state.
function automatic void gcl_list_hier(output gcl_entry_t main_list[$],
                                      output gcl_entry_t subs[16][$]);
  for (int k = 0; k < 16; k++) subs[k].delete();
  subs[0] = '{
      omp_ref_pkg::set_gates(8'h02, 100),
      omp_ref_pkg::set_hold(8'h04, 150),
      omp_ref_pkg::set_gates(8'h08, 120)
  };
  subs[5] = '{
      omp_ref_pkg::set_release(8'h10, 64),
      omp_ref_pkg::set_gates(8'h20, 64),
      omp_ref_pkg::set_gates(8'h40, 96)
  };
  main_list = '{
      omp_ref_pkg::set_gates(8'h01, 400),
      omp_ref_pkg::call_sub(0, 3),
      omp_ref_pkg::set_gates(8'h80, 300),
      omp_ref_pkg::call_sub(5, 5),
      omp_ref_pkg::set_gates(8'h3C, 200)
  };
endfunction

// Drive ring of the mill: 31.25 us with the setpoint window first
function automatic void gcl_list_mill(output gcl_entry_t main_list[$],
                                      output longint unsigned cycle_ns);
  main_list = '{
      omp_ref_pkg::set_hold(8'h80, 3000),
      omp_ref_pkg::set_gates(8'hC0, 1000),
      omp_ref_pkg::set_release(8'h40, 2000),
      omp_ref_pkg::set_gates(8'h3F, 24_000),
      omp_ref_pkg::set_gates(8'h7F, 1250)
  };
  cycle_ns = 31_250;
endfunction

// 32 entries of MinIntervalNs called 255 times, then a closing entry
function automatic void gcl_list_walker(output gcl_entry_t main_list[$],
                                        output gcl_entry_t subs[16][$],
                                        output longint unsigned cycle_ns);
  for (int k = 0; k < 16; k++) subs[k].delete();
  for (int j = 0; j < 32; j++) begin
    subs[3].push_back(omp_ref_pkg::set_gates(8'((j * 37 + 11) | ((j % 2) << 7)), MinIntervalNs));
  end
  main_list = '{omp_ref_pkg::call_sub(3, 255), omp_ref_pkg::set_gates(8'h00, 1000)};
  cycle_ns  = 32 * 32 * 255 + 1000;
endfunction

task automatic gcl_test_timing(input string kind);
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  gcl_entry_t second_main[$];
  gcl_entry_t second_subs[16][$];
  longint unsigned cycle_ns;
  longint unsigned second_cycle_ns;
  longint cct;
  longint from_ns;
  int unsigned latency;
  string label;

  if (!$value$plusargs("LATENCY=%d", latency)) latency = 0;
  gcl_setup(gcl_speed, latency, 8'hFF);
  gcl_empty_subs(subs);
  gcl_empty_subs(second_subs);
  case (kind)
    "flat": begin
      gcl_list_flat(main_list, cycle_ns);
      second_cycle_ns = 3500;
      gcl_list_hier(second_main, second_subs);
    end
    "hier": begin
      cycle_ns = 3500;
      gcl_list_hier(main_list, subs);
      second_cycle_ns = 2300;
      gcl_list_hier(second_main, second_subs);
    end
    "hier_cut": begin
      cycle_ns = 2300;
      gcl_list_hier(main_list, subs);
      gcl_list_flat(second_main, second_cycle_ns);
      second_cycle_ns = 2000;
    end
    "hier_tail": begin
      cycle_ns = 3500;
      gcl_list_hier(main_list, subs);
      void'(main_list.pop_back());
      second_cycle_ns = 3000;
      gcl_list_hier(second_main, second_subs);
      void'(second_main.pop_back());
    end
    "mill": begin
      gcl_list_mill(main_list, cycle_ns);
      gcl_list_flat(second_main, second_cycle_ns);
    end
    default: begin
      tb_fail($sformatf("no timing list %s", kind));
      return;
    end
  endcase
  label = $sformatf("%s_%s_lat%0d", kind, gcl_speed_text(gcl_speed), latency);

  // First list from a base in the future
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 30_000, 1000) + 17, cct);
  gcl_wait_until(cct + 3 * longint'(cycle_ns) + 1000);

  // Second list from a base long past, cutting the first
  gcl_load(second_main, second_subs, second_cycle_ns, 0);
  gcl_change(3, cct);
  gcl_wait_until(cct + 4 * longint'(second_cycle_ns) + 1000);
  gcl_recording = 1'b0;
  gcl_check_timing(label, from_ns, now_ns());
endtask

// The walker's rate, with the list running for more than a cycle
task automatic gcl_test_walker();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint from_ns;
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_list_walker(main_list, subs, cycle_ns);

  // A shorter cycle cuts the list inside the 196th repeat
  if ($test$plusargs("CUT")) cycle_ns = 200_017;
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + longint'(cycle_ns) + 40_000);
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("walker_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// Refusals: each rule once, with the running list left alone
task automatic gcl_test_refusals();
  gcl_entry_t main_list[$];
  gcl_entry_t good_list[$];
  gcl_entry_t subs[16][$];
  gcl_entry_t no_subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint from_ns;
  logic [31:0] value;
  logic [31:0] irq_status;
  int unsigned refusals;

  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(no_subs);
  gcl_list_flat(good_list, cycle_ns);
  gcl_load(good_list, no_subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 1000);
  apb_write(RegIrqStatus, 32'hF);
  refusals = 0;

  for (int rule = 0; rule < 11; rule++) begin
    string what;
    gcl_empty_subs(subs);
    main_list = good_list;
    cycle_ns  = 4500;
    case (rule)
      0: begin
        what = "empty main list";
        main_list.delete();
      end
      1: begin
        what = "main list of 513";
        main_list.delete();
        for (int i = 0; i < 513; i++) main_list.push_back(omp_ref_pkg::set_gates(8'(i), 40));
        cycle_ns = 30_000;
      end
      2: begin
        what = "called sub-list of 33";
        for (int j = 0; j < 33; j++) subs[6].push_back(omp_ref_pkg::set_gates(8'(j), 40));
        main_list.push_back(omp_ref_pkg::call_sub(6, 1));
      end
      3: begin
        what = "call inside a sub-list";
        subs[1] = '{omp_ref_pkg::set_gates(8'h01, 100)};
        subs[2] = '{omp_ref_pkg::set_gates(8'h02, 100), omp_ref_pkg::call_sub(1, 1)};
        main_list.push_back(omp_ref_pkg::call_sub(2, 1));
      end
      4: begin
        what = "call of an empty sub-list";
        main_list.push_back(omp_ref_pkg::call_sub(9, 2));
      end
      5: begin
        what = "repeat of zero";
        subs[4] = '{omp_ref_pkg::set_gates(8'h02, 100)};
        main_list.push_back(omp_ref_pkg::call_sub(4, 0));
      end
      6: begin
        what = "main entry of 31 ns";
        main_list[3].interval = MinIntervalNs - 1;
      end
      7: begin
        what = "sub-list entry of 31 ns";
        subs[15] = '{omp_ref_pkg::set_gates(8'h02, 100), omp_ref_pkg::set_gates(8'h03, 31)};
        main_list.push_front(omp_ref_pkg::call_sub(15, 3));
      end
      8: begin
        what = "cycle of 31 ns";
        main_list = '{omp_ref_pkg::set_gates(8'h01, 32)};
        cycle_ns = MinIntervalNs - 1;
      end
      9: begin
        what = "cycle of 0";
        cycle_ns = 0;
      end
      default: begin
        what = "hold entry of 31 ns";
        main_list[0] = omp_ref_pkg::set_hold(8'h81, MinIntervalNs - 1);
      end
    endcase
    gcl_load(main_list, subs, cycle_ns, 0);
    gcl_change(0, cct);
    if (cct != omp_ref_pkg::Refused) tb_fail($sformatf("model took the change with %s", what));
    refusals++;
    reg_read(RegOperListLen, value);
    if (value != good_list.size())
      tb_fail($sformatf("after a refusal (%s) OPER_LIST_LEN reads %0d", what, value));
    reg_read(RegOperCycleTime, value);
    if (value != 4500)
      tb_fail($sformatf("after a refusal (%s) OPER_CYCLE_TIME reads %0d", what, value));
    $display("gcl: refused %s", what);
  end
  reg_read(RegConfigChangeError, value);
  if (value != refusals)
    tb_fail($sformatf("CONFIG_CHANGE_ERROR reads %0d after %0d refusals", value, refusals));
  reg_read(RegIrqStatus, irq_status);
  if (!irq_status[1]) tb_fail("IRQ_STATUS.CONFIG_ERROR not set by refusals");

  // A good change still goes through
  gcl_list_mill(main_list, cycle_ns);
  gcl_load(main_list, no_subs, cycle_ns, 0);
  gcl_change(13, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_ns));
  gcl_recording = 1'b0;
  gcl_check_timing("refusals", from_ns, now_ns());
endtask

// Refusal rules at their edges. Every entry of the flat list counts, even
// one that starts after the cycle end, and a sub-list that is never called
// does not.
task automatic gcl_test_refusal_edges();
  gcl_entry_t main_list[$];
  gcl_entry_t good_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint from_ns;

  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_flat(good_list, cycle_ns);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  for (int edge_case = 0; edge_case < 5; edge_case++) begin
    string what;
    gcl_empty_subs(subs);
    main_list = good_list;
    case (edge_case)
      0: begin
        what = "call in a sub-list never called";
        subs[1] = '{omp_ref_pkg::set_gates(8'h01, 100)};
        subs[7] = '{omp_ref_pkg::set_gates(8'h02, 100), omp_ref_pkg::call_sub(1, 1)};
      end
      1: begin
        what = "entry of 31 ns after the cycle end";
        main_list.push_back(omp_ref_pkg::set_gates(8'h33, MinIntervalNs - 1));
      end
      2: begin
        what = "entry of 31 ns in a sub-list never called";
        subs[12] = '{omp_ref_pkg::set_gates(8'h02, 100), omp_ref_pkg::set_gates(8'h03, 31)};
      end
      3: begin
        what = "sub-list of 33 never called";
        for (int j = 0; j < 33; j++) subs[13].push_back(omp_ref_pkg::set_gates(8'(j), 40));
      end
      default: begin
        what = "sub-list entry of 31 ns called after the cycle end";
        subs[14] = '{omp_ref_pkg::set_gates(8'h44, 100), omp_ref_pkg::set_gates(8'h55, 31)};
        main_list.push_back(omp_ref_pkg::call_sub(14, 2));
      end
    endcase
    gcl_load(main_list, subs, cycle_ns, 0);
    gcl_change(3, cct);
    $display("gcl: %s: %s", what, cct == omp_ref_pkg::Refused ? "refused" : "taken");
    if (cct != omp_ref_pkg::Refused) gcl_wait_until(cct + 2 * longint'(cycle_ns));
  end
  gcl_recording = 1'b0;
  gcl_check_timing("refusal_edges", from_ns, now_ns());
endtask

// Time steps. Below STEP_THRESHOLD nothing is flushed and the list goes on
// against the new time. Above it the engine restarts from the cycle start at
// or before the new time, which a restart must finish well inside the config
// change margin. The schedule is absolute either way, so after the settle
// time the gates must follow the model at the new time.
task automatic gcl_test_time_step();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint cct;
  longint from_ns;
  longint steps[$];
  longint settle_ns;
  longint step_ns;
  logic [31:0] status;
  bit restart_seen;

  set_time(64'd1_700_000_000_000_000_000 + 999_000_000);
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_list_hier(main_list, subs);
  gcl_load(main_list, subs, 3500, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 60_000);
  gcl_recording = 1'b0;
  gcl_check_timing("time_step_before", from_ns, now_ns());

  // Small steps both ways, then large ones that stay after the change
  steps = '{-20, 500, -40_000, 10_000_000, -5_000_000};
  foreach (steps[i]) begin
    string label;
    label = $sformatf("time_step_%0d", i);
    gcl_changes.delete();
    time_step(steps[i]);
    restart_seen = 1'b0;
    settle_ns = (steps[i] > 1000 || steps[i] < -1000) ? ConfigChangeMarginNs : 200;
    step_ns = now_ns();
    while (now_ns() < step_ns + settle_ns) begin
      reg_read(RegGclStatus, status);
      if (status[2]) restart_seen = 1'b1;
    end
    if ((steps[i] > 1000 || steps[i] < -1000) && !restart_seen)
      $display(
          "gcl: FINDING step of %0d ns above STEP_THRESHOLD never showed RESTARTING", steps[i]
      );
    reg_read(RegGclStatus, status);
    if (status[2])
      tb_fail($sformatf("%s: RESTARTING still high %0d ns after the step", label, settle_ns));
    from_ns = now_ns();
    gcl_recording = 1'b1;
    gcl_wait_until(from_ns + 3 * 3500);
    gcl_recording = 1'b0;
    gcl_check_timing(label, from_ns, now_ns());
  end
endtask

// Backward steps placed a chosen number of cycles before or after the cycle
// in which a gate change is due on the wire, so that some catch the change
// inside the apply pipeline. Around the step the changes are judged on the
// time base without the step. A change due before the step must land on
// time, one due beyond the apply depth after it must not land at all.
localparam longint GclWireStepNs = -25_000;
localparam int GclWirePhaseFirst = -14;
localparam int GclWirePhaseLast = 3;
localparam int GclWireDropPhase = -int'(GclApplyDepth + TxDecisionToWire) - 1;
localparam int unsigned GclWireSettleCycles = 16;
localparam int unsigned GclWireRestartCycles = 6000;
localparam longint GclWireGapNs = 200;
localparam longint GclRestartLeadNs = 15;

// Cycles from the current one to the first whose time is at or after t_ns
function automatic int unsigned gcl_cycles_until(input longint t_ns);
  int unsigned k;
  k = 0;
  while (time_ns_count + longint'((time_ps_frac + k * ClockPeriodPs) / 1000) < t_ns) k++;
  return k;
endfunction

// Recorded changes from first_cycle on, moved back onto the time base
// without the step
function automatic void gcl_unstep(input int unsigned first_cycle, input longint delta_ns);
  foreach (gcl_changes[i]) begin
    if (gcl_changes[i].cycle < first_cycle) continue;
    gcl_changes[i].ns -= delta_ns;
    for (int h = 0; h < GclHistory; h++) begin
      if (int'(gcl_changes[i].cycle) - 1 - h >= int'(first_cycle))
        gcl_changes[i].history[h] -= delta_ns;
    end
  end
  gcl_recorded_until -= delta_ns;
endfunction

// One step at the given phase. from_ns is where the recording of changes
// began, and returns where it begins again after the restart.
task automatic gcl_step_at_change(input int phase, inout longint from_ns, output bit landed);
  longint times[$];
  bit [7:0] states[$];
  longint latency;
  longint due_ns;
  longint target;
  longint before_ns;
  longint after_ns;
  longint end_ns;
  bit [7:0] state_before;
  bit [7:0] state_target;
  bit [7:0] held;
  int unsigned due_cycle;
  int unsigned step_cycle;
  int unsigned high_cycle;
  int unsigned limit_cycle;
  int unsigned landings;
  logic [31:0] status;
  bit restart_seen;
  int taken_back;
  string label;

  label   = $sformatf("step_wire_%s_phase%0d", gcl_speed_text(gcl_speed), phase);
  latency = longint'(gcl_latency);

  // A change at least 3 us ahead with no other within 200 ns
  gcl_ref.changes_between(now_ns() + latency + 3000,
                          now_ns() + latency + 3000 + 2 * longint'(gcl_cycle_ns), times, states);
  due_ns = 0;
  for (int i = 1; i + 1 < times.size(); i++) begin
    if (times[i] - times[i-1] >= GclWireGapNs && times[i+1] - times[i] >= GclWireGapNs) begin
      due_ns = times[i];
      state_target = states[i];
      break;
    end
  end
  if (due_ns == 0) begin
    tb_fail($sformatf("%s: no isolated gate change in the list", label));
    return;
  end
  target = due_ns - latency;
  state_before = gcl_ref.gates_at(due_ns - 1);

  // Step so that its first sample is phase cycles after the due cycle
  @(negedge clk);
  due_cycle = cycle + gcl_cycles_until(target);
  while (int'(cycle) + 1 < int'(due_cycle) + phase) @(negedge clk);
  before_ns  = now_ns();
  step_cycle = cycle + 1;
  time_step(GclWireStepNs);
  @(negedge clk);
  after_ns = now_ns();
  if (cycle != step_cycle || after_ns - before_ns - GclWireStepNs > 2)
    tb_fail($sformatf("%s: step landed at cycle %0d, %0d ns, not as placed", label, cycle, after_ns
            ));

  // The change in flight has landed or gone by the end of the settling
  repeat (GclWireSettleCycles) @(negedge clk);
  held = tx_gate_state;

  // RESTARTING
  restart_seen = 1'b0;
  high_cycle = step_cycle;
  end_ns = now_ns();
  limit_cycle = cycle + GclWireRestartCycles;
  forever begin
    reg_read(RegGclStatus, status);
    if (status[2]) begin
      restart_seen = 1'b1;
      high_cycle   = cycle;
    end else if (restart_seen) begin
      end_ns = now_ns();
      break;
    end
    if (cycle > limit_cycle) break;
  end
  if (!restart_seen || status[2]) begin
    tb_fail($sformatf("%s: RESTARTING %s", label, restart_seen ? "stays high" : "never seen"));
    from_ns = now_ns();
    gcl_changes.delete();
    return;
  end

  // Up to the change, on the time base without the step
  gcl_unstep(step_cycle, GclWireStepNs);
  gcl_check_timing({label, "_before"}, from_ns, (phase > 0) ? target + 30 : target - 30);

  // The change in flight. One that left for the wire on the time before the
  // step shows in the cycle after the step's first sample, because the
  // scheduler sees the time a cycle late, and is taken back in the next
  // cycle. That pair counts as dropped.
  landed   = 1'b0;
  landings = 0;
  taken_back = -1;
  foreach (gcl_changes[i]) begin
    if (i + 1 < gcl_changes.size() && gcl_changes[i].cycle == step_cycle + 1 &&
        gcl_changes[i].gates === state_target && gcl_changes[i+1].cycle == step_cycle + 2 &&
        gcl_changes[i+1].gates === state_before)
      taken_back = i;
  end
  if (taken_back >= 0)
    $display("gcl: %s: gates %02h shown in cycle 1 after the step and taken back", label,
             state_target);
  foreach (gcl_changes[i]) begin
    int deviation;
    if (gcl_changes[i].cycle < step_cycle - 20 || gcl_changes[i].cycle > step_cycle +
        GclWireSettleCycles || gcl_changes[i].ns < target - 30 - GclEdgeNs)
      continue;
    if (taken_back >= 0 && (i == taken_back || i == taken_back + 1)) continue;
    landings++;
    if (gcl_changes[i].gates !== state_target) begin
      tb_fail($sformatf(
              "%s: gates %02h at %0d around the step, the schedule has %02h",
              label,
              gcl_changes[i].gates,
              gcl_changes[i].ns,
              state_target
              ));
      continue;
    end
    landed = 1'b1;
    deviation = 0;
    for (int h = 0; h < GclHistory; h++) begin
      if (gcl_changes[i].history[h] >= target) deviation++;
    end
    if (gcl_changes[i].ns < target)
      tb_fail($sformatf(
              "%s: gates %02h due at %0d changed early at %0d",
              label,
              state_target,
              target,
              gcl_changes[i].ns
              ));
    else if (deviation > int'(GclTimingLimit))
      tb_fail($sformatf(
              "%s: gates %02h due at %0d changed %0d cycles late",
              label,
              state_target,
              target,
              deviation
              ));
  end
  if (landings > 1) tb_fail($sformatf("%s: %0d gate changes around the step", label, landings));
  if (phase > 0 && !landed)
    tb_fail($sformatf("%s: the change due before the step never reached the wire", label));
  if (phase <= GclWireDropPhase && landed)
    tb_fail($sformatf("%s: a change due %0d cycles after the step reached the wire", label, -phase
            ));
  if (held !== (landed ? state_target : state_before))
    tb_fail($sformatf(
            "%s: gates %02h after the step, expected %02h",
            label,
            held,
            landed ? state_target : state_before
            ));

  // Held while restarting
  foreach (gcl_changes[i]) begin
    if (gcl_changes[i].cycle > step_cycle + GclWireSettleCycles && gcl_changes[i].cycle + 16 <
        high_cycle)
      tb_fail($sformatf(
              "%s: gates changed to %02h during the restart, %0d cycles after the step",
              label,
              gcl_changes[i].gates,
              gcl_changes[i].cycle - step_cycle
              ));
  end

  // Entry in force straight after, then the schedule on the new time base
  gcl_ref.time_step(before_ns + latency, after_ns + latency + GclRestartLeadNs);
  gcl_changes.delete();
  from_ns = end_ns + 100;
  gcl_wait_until(from_ns);
  gcl_ref.changes_between(now_ns() + latency - 40, now_ns() + latency + 40, times, states);
  if (times.size() == 0 && tx_gate_state !== gcl_ref.gates_at(now_ns() + latency))
    tb_fail($sformatf(
            "%s: gates %02h after the restart, the schedule has %02h",
            label,
            tx_gate_state,
            gcl_ref.gates_at(
                now_ns() + latency
            )
            ));
  $display("gcl: %s: change due at %0d, step at cycle %0d, %s", label, target, step_cycle,
           landed ? "landed" : "dropped");
endtask

task automatic gcl_test_step_wire();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint from_ns;
  int unsigned latency;
  int first_landed;
  int last_dropped;
  bit landed;

  if (!$value$plusargs("LATENCY=%d", latency)) latency = 2000;
  set_time(64'd1_700_000_000_000_000_000 + 999_000_000);
  gcl_setup(gcl_speed, latency, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_flat(main_list, cycle_ns);
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 30_000, 1000), cct);
  gcl_wait_until(cct + 2 * longint'(cycle_ns));

  first_landed = GclWirePhaseLast + 1;
  last_dropped = GclWirePhaseFirst - 1;
  for (int phase = GclWirePhaseFirst; phase <= GclWirePhaseLast; phase++) begin
    gcl_step_at_change(phase, from_ns, landed);
    if (landed && phase < first_landed) first_landed = phase;
    if (!landed) last_dropped = phase;
  end
  if (last_dropped > first_landed)
    tb_fail(
        $sformatf(
        "a change landed at phase %0d but not at the later phase %0d", first_landed, last_dropped));

  gcl_wait_until(from_ns + 3 * longint'(cycle_ns));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("step_wire_%s_after", gcl_speed_text(gcl_speed)), from_ns, now_ns());
  $display("gcl: step_wire: changes land from phase %0d on", first_landed);
endtask

// Config change with a base in the future, used exactly
task automatic gcl_test_cc_future();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint base_ns;
  longint from_ns;
  longint value_ns;
  logic [31:0] value;

  set_time(64'd1_700_000_000_000_000_000 + 999_990_000);
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_flat(main_list, cycle_ns);
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 40_000, 1000) + 1, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_ns));

  // Exactly the margin ahead of the request, then well ahead
  gcl_list_hier(main_list, subs);
  gcl_load(main_list, subs, 3500, 0);
  apb_write(RegIrqStatus, 32'hF);
  base_ns = now_ns() + 3 * 4 * longint'(ClockPeriodPs) / 1000 + ConfigChangeMarginNs + 60;
  gcl_change(base_ns, cct);
  if (cct != base_ns && cct != base_ns + 3500)
    tb_fail($sformatf("CCT %0d for a base %0d just past the margin", cct, base_ns));
  gcl_wait_until(cct + 3 * 3500);
  gcl_list_flat(main_list, cycle_ns);
  gcl_load(main_list, subs, cycle_ns, 0);
  base_ns = now_ns() + 123_457;
  gcl_change(base_ns, cct);
  if (cct != base_ns) tb_fail($sformatf("CCT %0d for a base %0d in the future", cct, base_ns));
  gcl_wait_until(cct - 5000);
  reg_read(RegGclStatus, value);
  if (!value[0]) tb_fail("CONFIG_PENDING clear before CCT");
  gcl_wait_until(cct + 2 * longint'(cycle_ns));
  reg_read(RegGclStatus, value);
  if (value[0]) tb_fail("CONFIG_PENDING still set after CCT");
  reg_read(RegIrqStatus, value);
  if (!value[0]) tb_fail("IRQ_STATUS.CONFIG_CHANGED not set after CCT");
  gcl_read_time(RegOperBaseNs, value_ns);
  if (value_ns != base_ns)
    tb_fail($sformatf("OPER_BASE reads %0d, expected %0d", value_ns, base_ns));
  reg_read(RegOperCycleTime, value);
  if (value != cycle_ns) tb_fail($sformatf("OPER_CYCLE_TIME reads %0d", value));
  reg_read(RegOperListLen, value);
  if (value != main_list.size()) tb_fail($sformatf("OPER_LIST_LEN reads %0d", value));
  gcl_recording = 1'b0;
  gcl_check_timing("cc_future", from_ns, now_ns());
endtask

// Config change with a base thousands of cycles in the past, and seconds
// and years in the past to use the whole divider
task automatic gcl_test_cc_past();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint base_ns;
  longint request_ns;
  longint from_ns;

  set_time(64'd1_700_000_000_000_000_000 + 123_456_789);
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_mill(main_list, cycle_ns);
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  base_ns = now_ns() - 4000 * longint'(cycle_ns) - 777;
  request_ns = now_ns();
  gcl_change(base_ns, cct);
  if ((cct - base_ns) % longint'(cycle_ns) != 0 ||
        cct < request_ns + ConfigChangeMarginNs ||
        cct >= request_ns + ConfigChangeMarginNs + longint'(cycle_ns) + 200)
    tb_fail($sformatf("CCT %0d off the grid of base %0d after request %0d", cct, base_ns, request_ns
            ));
  gcl_wait_until(cct + 2 * longint'(cycle_ns));

  gcl_list_hier(main_list, subs);
  gcl_load(main_list, subs, 2300, 0);
  base_ns = now_ns() - 10 * longint'(NsPerSecond) - 1234;
  gcl_change(base_ns, cct);
  gcl_wait_until(cct + 4 * 2300);

  gcl_list_flat(main_list, cycle_ns);
  gcl_load(main_list, subs, cycle_ns, 0);
  base_ns = now_ns() - 3 * 365 * 24 * 3600 * longint'(NsPerSecond) - 5;
  gcl_change(base_ns, cct);
  gcl_wait_until(cct + 3 * longint'(cycle_ns));

  // Inside the margin counts as past
  gcl_list_mill(main_list, cycle_ns);
  gcl_load(main_list, subs, cycle_ns, 0);
  base_ns = now_ns() + 10_000;
  gcl_change(base_ns, cct);
  if (cct == base_ns) tb_fail("a base inside the margin was used as it is");
  gcl_wait_until(cct + 2 * longint'(cycle_ns));
  gcl_recording = 1'b0;
  gcl_check_timing("cc_past", from_ns, now_ns());
endtask

// Guard band against a dense list: a window made of many short entries
// that fits a frame, and a slightly shorter one that does not. The window
// lengths are given in the order the list runs them.
task automatic gcl_test_guard_dense(input int unsigned entries, input int unsigned window_entries,
                                    input longint unsigned short_window,
                                    input longint unsigned long_window,
                                    input int unsigned lengths[$]);
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint unsigned filler_ns;
  int unsigned filler_entries;
  longint cct;
  longint from_ns;
  longint cycle_start;
  longint late_ns;
  longint worst_late;
  tb_frame f;
  int index;

  gcl_setup(gcl_speed, 0, 8'h00);
  gcl_empty_subs(subs);
  cycle_ns = 31_250;

  // Closed filler first, then the short window, a closed gap, the long window
  filler_entries = entries - 3 * window_entries;
  filler_ns = cycle_ns - short_window - long_window - window_entries * MinIntervalNs * 2;
  for (int i = 0; i < filler_entries; i++) begin
    longint unsigned interval;
    interval = filler_ns / filler_entries + ((i < filler_ns % filler_entries) ? 1 : 0);
    main_list.push_back(omp_ref_pkg::set_gates(8'((i * 2 + 2) & 8'hFE), interval));
  end
  for (int i = 0; i < window_entries; i++) begin
    longint unsigned interval;
    interval = short_window / window_entries + ((i < short_window % window_entries) ? 1 : 0);
    main_list.push_back(omp_ref_pkg::set_gates(8'((i * 2 + 3) | 1), interval));
  end
  for (int i = 0; i < window_entries; i++) begin
    main_list.push_back(omp_ref_pkg::set_gates(8'((i * 2 + 4) & 8'hFE), MinIntervalNs * 2));
  end
  for (int i = 0; i < window_entries; i++) begin
    longint unsigned interval;
    interval = long_window / window_entries + ((i < long_window % window_entries) ? 1 : 0);
    main_list.push_back(omp_ref_pkg::set_gates(8'((i * 2 + 5) | 1), interval));
  end

  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  worst_late  = 0;

  // One frame a cycle, queued in the closed filler
  cycle_start = cct;
  foreach (lengths[n]) begin
    gcl_wait_until(cycle_start + 200);
    gcl_send(0, lengths[n], f);
    gcl_wait_seen(f.id, cycle_start + 2 * longint'(cycle_ns), index);
    gcl_check_frame(f, 1'b1, $sformatf("guard_%0d_%s", entries, gcl_speed_text(gcl_speed)),
                    late_ns);
    if (late_ns > worst_late) worst_late = late_ns;
    if (index >= 0)
      $display(
          "gcl: frame of %0d bytes started at cycle offset %0d (short window at %0d, long at %0d)",
          lengths[n],
          seen[index].start_ns - cycle_start,
          filler_ns,
          filler_ns + short_window + window_entries * MinIntervalNs * 2
      );
    cycle_start += longint'(cycle_ns) * ((now_ns() - cycle_start) / longint'(cycle_ns) + 1);
  end
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("guard_%0d_%s", entries, gcl_speed_text(gcl_speed)), from_ns,
                   now_ns());
  measure($sformatf("guard_%0d_%s_passed_window_slack_ns", entries, gcl_speed_text(gcl_speed)),
          worst_late > 0 ? worst_late - 1 : 0, GclStartToleranceNs);
endtask

// Windows of lengths around the need of a frame, in rising order, each in
// its own stretch of the cycle. A frame must take the first that fits.
task automatic gcl_test_fit_byte();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned need;
  longint unsigned need_next;
  longint unsigned window[$];
  longint unsigned gap_ns;
  longint unsigned cycle_ns;
  longint cct;
  longint from_ns;
  longint cycle_start;
  longint late_ns;
  longint worst_margin;
  longint first_window;
  int unsigned base_len;
  int unsigned lengths[$];
  tb_frame f;
  int index;

  gcl_setup(gcl_speed, 0, 8'h00);
  gcl_empty_subs(subs);
  base_len = 1000;
  need = omp_ref_pkg::min_open_ns(base_len, gcl_speed);
  need_next = omp_ref_pkg::min_open_ns(base_len + 1, gcl_speed);
  window = '{need - 2, need - 1, need + 12};
  for (int step = 0; step <= 6; step++) begin
    window.push_back(need + step);
    if (need_next + step > need + 6) window.push_back(need_next + step);
  end
  window.sort();
  gap_ns   = 400;
  cycle_ns = 6000;
  foreach (window[i]) begin
    main_list.push_back(omp_ref_pkg::set_gates(8'h01, window[i]));
    main_list.push_back(omp_ref_pkg::set_gates(8'h00, gap_ns));
    cycle_ns += window[i] + gap_ns;
  end
  main_list.push_back(omp_ref_pkg::set_gates(8'h00, 6000));
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);

  lengths = '{base_len, base_len + 1, base_len - 1};
  worst_margin = 0;
  cycle_start = cct;
  foreach (lengths[n]) begin
    longint window_end;
    longint first_fit;
    gcl_wait_until(cycle_start - 5000);
    gcl_send(0, lengths[n], f);
    gcl_wait_seen(f.id, cycle_start + longint'(cycle_ns), index);
    gcl_check_frame(f, 1'b1, $sformatf("fit_%s", gcl_speed_text(gcl_speed)), late_ns);
    first_fit = gcl_ref.earliest_fit(0, lengths[n], gcl_speed, cycle_start - 1000,
                                     cycle_start + longint'(cycle_ns), window_end);
    if (index >= 0) begin
      longint taken;
      longint offset;
      offset = seen[index].start_ns - cycle_start;
      taken  = -1;
      begin
        longint at;
        at = 0;
        foreach (window[i]) begin
          if (offset >= at - GclStartToleranceNs && offset < at + longint'(window[i]))
            taken = longint'(window[i]);
          at += longint'(window[i] + gap_ns);
        end
      end
      $display("gcl: %0d bytes need %0d ns, took the window of %0d ns, first fit at offset %0d",
               lengths[n], omp_ref_pkg::min_open_ns(lengths[n], gcl_speed), taken,
               first_fit - cycle_start);

      // Margin beyond the shortest window that fits, as the spec has it
      first_window = -1;
      foreach (window[i]) begin
        if (first_window < 0 && window[i] >= omp_ref_pkg::min_open_ns(lengths[n], gcl_speed))
          first_window = longint'(window[i]);
      end
      if (taken > 0 && first_window > 0 && taken - first_window > worst_margin)
        worst_margin = taken - first_window;
    end
    cycle_start += longint'(cycle_ns) * ((now_ns() - cycle_start) / longint'(cycle_ns) + 1);
  end
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("fit_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
  measure($sformatf("fit_margin_%s_ns", gcl_speed_text(gcl_speed)), worst_margin,
          GclStartToleranceNs);
endtask

// Hold with a preemptable frame in flight, express frames arriving, and
// the express gate closing while hold is in force
task automatic gcl_test_hold_express();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint unsigned hold_at;
  longint unsigned close_at;
  longint unsigned release_at;
  longint cct;
  longint from_ns;
  tb_frame preempt_frame;
  tb_frame express_first;
  tb_frame express_held;
  tb_frame express_closed;
  int index;
  int unsigned bound;
  logic [31:0] value;

  gcl_setup(gcl_speed, 0, 8'h00);
  gcl_add_frag_size = 0;
  apb_write(RegSelCtrl, 32'h01);
  apb_write(RegMmCtrl, 32'h000A_0003);
  bound = omp_ref_pkg::express_wait_bound_cycles(gcl_speed, gcl_add_frag_size);

  // Times in byte times of the link
  hold_at = omp_ref_pkg::bytes_ns(600, gcl_speed);
  close_at = omp_ref_pkg::bytes_ns(900, gcl_speed);
  release_at = omp_ref_pkg::bytes_ns(1300, gcl_speed);
  cycle_ns = omp_ref_pkg::bytes_ns(4300, gcl_speed);
  gcl_empty_subs(subs);
  main_list = '{
      omp_ref_pkg::set_gates(8'h81, hold_at),
      omp_ref_pkg::set_hold(8'h81, close_at - hold_at),
      omp_ref_pkg::set_hold(8'h01, release_at - close_at),
      omp_ref_pkg::set_release(8'h81, omp_ref_pkg::bytes_ns(2000, gcl_speed)),
      omp_ref_pkg::set_gates(8'h00, cycle_ns - release_at - omp_ref_pkg::bytes_ns(2000, gcl_speed))
  };
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  reg_read(RegMmStatus, value);
  if (!value[4]) tb_fail("MM_STATUS.PREEMPT_ACTIVE low with verification disabled");

  // Preemptable frame ready before the cycle, express frames during it
  gcl_wait_until(cct - 4000);
  gcl_send(3'd0, 1000, preempt_frame);
  gcl_wait_until(cct + longint'(omp_ref_pkg::bytes_ns(200, gcl_speed)));
  gcl_send(3'd7, 100, express_first);
  gcl_wait_until(cct + longint'(omp_ref_pkg::bytes_ns(650, gcl_speed)));
  gcl_send(3'd7, 100, express_held);
  gcl_wait_until(cct + longint'(omp_ref_pkg::bytes_ns(850, gcl_speed)));
  gcl_send(3'd7, 200, express_closed);
  wait_all_sent(200_000);

  // Express waits within the bound while their gate is open
  begin
    tb_frame express[$];
    express = '{express_first, express_held};
    foreach (express[k]) begin
      index = gcl_seen_index(express[k].id);
      if (index < 0) continue;
      measure($sformatf("hold_express_wait_%0d_%s_cycles", k, gcl_speed_text(gcl_speed)),
              longint'(seen[index].start_cycle) - longint'(express[k].last_accept_cycle), bound);
    end
  end

  // The frame held past the express close starts only after release
  index = gcl_seen_index(express_closed.id);
  if (index >= 0 && seen[index].start_ns < cct + longint'(release_at) - GclStartToleranceNs)
    tb_fail($sformatf(
            "express frame started at %0d while its gate was closed until %0d",
            seen[index].start_ns,
            cct + longint'(release_at)
            ));

  // No preemptable mPacket starts while hold is in force
  index = gcl_seen_index(preempt_frame.id);
  if (index >= 0 && seen[index].fragments < 2)
    tb_fail($sformatf("preemptable frame went in %0d fragment(s) across hold", seen[index].fragments
            ));
  foreach (mpackets[i]) begin
    if ((mpackets[i].kind == KindStart || mpackets[i].kind == KindContinue) &&
          mpackets[i].start_ns > cct + longint'(hold_at) + 20 &&
          mpackets[i].start_ns < cct + longint'(release_at))
      tb_fail($sformatf(
              "preemptable mPacket started at %0d while hold was in force", mpackets[i].start_ns));
  end
  reg_read(RegHoldCount, value);
  if (value == 0) tb_fail("HOLD_COUNT stays 0");
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("hold_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// Preemptable frames next to express frames under preemption. In the first
// cycle an express and a preemptable frame are ready as their window opens and
// only the express frame fits before the close, so the preemptable one must
// wait a cycle. In the second an express frame cuts a preemptable frame that
// fits whole, and the remainder must keep to the gate when it resumes.
task automatic gcl_test_preempt_gate();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned window_a;
  longint unsigned window_b;
  longint unsigned cycle_ns;
  longint cct;
  longint from_ns;
  longint late_ns;
  tb_frame preempt_a;
  tb_frame express_a;
  tb_frame preempt_b;
  tb_frame express_b;
  int index;
  int express_index;
  int unsigned express_len;
  int unsigned express_at;

  gcl_setup(gcl_speed, 0, 8'h00);
  apb_write(RegSelCtrl, 32'h01);
  apb_write(RegMmCtrl, 32'h000A_0003);
  window_a = omp_ref_pkg::bytes_ns(2000, gcl_speed);
  window_b = omp_ref_pkg::bytes_ns(1625, gcl_speed);
  cycle_ns = omp_ref_pkg::bytes_ns(12_000, gcl_speed);
  gcl_empty_subs(subs);
  main_list = '{
      omp_ref_pkg::set_gates(8'h81, window_a),
      omp_ref_pkg::set_gates(8'h00, cycle_ns / 2 - window_a),
      omp_ref_pkg::set_gates(8'h81, window_b),
      omp_ref_pkg::set_gates(8'h00, cycle_ns / 2 - window_b)
  };
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);

  // Both ready before the first window
  gcl_wait_until(cct - 3000);
  gcl_send(3'd0, 500, preempt_a);
  gcl_send(3'd7, 1500, express_a);
  gcl_wait_until(cct + longint'(cycle_ns / 2) - 3000);
  gcl_send(3'd0, 1500, preempt_b);
  if (!$value$plusargs("EXPRESS_AT=%d", express_at)) express_at = 100;
  gcl_wait_until(cct + longint'(cycle_ns / 2 + omp_ref_pkg::bytes_ns(express_at, gcl_speed)));
  if (!$value$plusargs("EXPRESS_LEN=%d", express_len)) express_len = 200;
  gcl_send(3'd7, express_len, express_b);
  wait_all_sent(int'(4 * cycle_ns * 1000 / ClockPeriodPs) + 20_000);
  gcl_recording = 1'b0;

  gcl_check_frame(express_a, 1'b0, "preempt_gate", late_ns);
  gcl_check_frame(preempt_a, 1'b0, "preempt_gate", late_ns);
  gcl_check_frame(preempt_b, 1'b0, "preempt_gate", late_ns);
  gcl_check_frame(express_b, 1'b0, "preempt_gate", late_ns);
  index = gcl_seen_index(preempt_a.id);
  express_index = gcl_seen_index(express_a.id);
  if (index >= 0 && express_index >= 0 && !seen[express_index].error_coded &&
      seen[express_index].start_ns < seen[index].start_ns &&
      seen[index].start_ns < cct + longint'(window_a))
    tb_fail($sformatf(
            "preemptable frame started at %0d behind an express frame in a window it no longer fits",
            seen[index].start_ns
            ));
  gcl_report_counters();
  gcl_check_timing($sformatf("preempt_gate_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// Guard band across a config change: the old list keeps every gate open, the
// new one closes them at its ConfigChangeTime. A maximum frame that would
// cross it must wait for the new list's window, a short one still goes.
task automatic gcl_test_guard_cct();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint cct;
  longint base_ns;
  longint from_ns;
  longint late_ns;
  longint unsigned need_long;
  longint unsigned need_short;
  tb_frame long_frame;
  tb_frame short_frame;
  int index;

  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  main_list = '{omp_ref_pkg::set_gates(8'hFF, 10_000)};
  gcl_load(main_list, subs, 10_000, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 2000);

  need_long = omp_ref_pkg::min_open_ns(1518, gcl_speed);
  need_short = omp_ref_pkg::min_open_ns(200, gcl_speed);
  main_list = '{
      omp_ref_pkg::set_gates(8'h00, 5000),
      omp_ref_pkg::set_gates(8'hFF, need_long + 5000)
  };
  gcl_load(main_list, subs, need_long + 10_000, 0);
  base_ns = gcl_align(now_ns() + 40_000 + longint'(need_long), 1000) + 3;
  gcl_change(base_ns, cct);

  // Ready a little before the change: the long frame does not fit, the short
  // one does. The port takes a word a cycle, so readiness follows the send.
  gcl_wait_until(cct - longint'(need_long) * 4 / 5 - (380 + 8) * longint'(ClockPeriodPs) / 1000);
  gcl_send(3, 1518, long_frame);
  gcl_wait_until(cct - longint'(need_short) * 2 - (50 + 8) * longint'(ClockPeriodPs) / 1000);
  gcl_send(5, 200, short_frame);
  wait_all_sent(int'((4 * need_long + 20_000) * 1000 / ClockPeriodPs));
  gcl_recording = 1'b0;

  gcl_check_frame(long_frame, 1'b1, "guard_cct", late_ns);
  gcl_check_frame(short_frame, 1'b1, "guard_cct", late_ns);
  index = gcl_seen_index(long_frame.id);
  if (index >= 0 && seen[index].start_ns < cct)
    tb_fail($sformatf(
            "maximum frame started at %0d across the change at %0d", seen[index].start_ns, cct));
  index = gcl_seen_index(short_frame.id);
  if (index >= 0 && seen[index].start_ns >= cct)
    tb_fail(
        $sformatf(
        "short frame that fits before the change at %0d waited until %0d", cct, seen[index].start_ns
        ));
  gcl_check_timing($sformatf("guard_cct_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// First list on a port that runs none yet. An express frame ready shortly
// before CCT must not start when it would run past the first entry's close,
// and a short frame that ends before CCT still goes.
task automatic gcl_test_first_list_guard();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint cct;
  longint base_ns;
  longint from_ns;
  longint late_ns;
  longint unsigned need_long;
  longint unsigned need_short;
  int unsigned long_class;
  tb_frame long_frame;
  tb_frame short_frame;
  int index;

  gcl_setup(gcl_speed, 8, 8'hFF);
  long_class = (gcl_speed == Speed10G) ? 6 : 5;
  need_long = omp_ref_pkg::min_open_ns(1500, gcl_speed);
  need_short = omp_ref_pkg::min_open_ns(200, gcl_speed);

  // Entry 0 closes classes 4 to 6
  gcl_empty_subs(subs);
  main_list = '{
      omp_ref_pkg::set_gates(8'h8F, 5000),
      omp_ref_pkg::set_gates(8'hFF, need_long + 5000)
  };
  gcl_load(main_list, subs, need_long + 10_000, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  base_ns = gcl_align(now_ns() + 40_000 + longint'(need_long), 1000) + 3;
  gcl_change(base_ns, cct);
  if (cct != base_ns) tb_fail($sformatf("first list: CCT %0d, expected the base %0d", cct, base_ns));

  // The port takes a word a cycle, so readiness follows the send
  gcl_wait_until(cct - longint'(need_long) * 4 / 5 - (375 + 8) * longint'(ClockPeriodPs) / 1000);
  gcl_send(long_class, 1500, long_frame);
  gcl_wait_until(cct - longint'(need_short) * 2 - (50 + 8) * longint'(ClockPeriodPs) / 1000);
  gcl_send(4, 200, short_frame);
  wait_all_sent(int'((4 * need_long + 20_000) * 1000 / ClockPeriodPs));
  gcl_recording = 1'b0;

  gcl_check_frame(long_frame, 1'b1, "first_list_guard", late_ns);
  gcl_check_frame(short_frame, 1'b1, "first_list_guard", late_ns);
  index = gcl_seen_index(long_frame.id);
  if (index >= 0 && seen[index].start_ns < cct)
    tb_fail($sformatf(
            "class %0d frame of 1500 bytes started at %0d ahead of the first list at %0d",
            long_class,
            seen[index].start_ns,
            cct
            ));
  index = gcl_seen_index(short_frame.id);
  if (index >= 0 && seen[index].start_ns >= cct)
    tb_fail($sformatf(
            "short frame that fits before the first list at %0d waited until %0d",
            cct,
            seen[index].start_ns
            ));
  gcl_check_timing($sformatf("first_list_guard_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// Hold carried across a config change. The new list takes over inside the
// old list's hold and releases later, so a preemptable frame queued in the
// hold waits for that release.
task automatic gcl_test_hold_cct();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned half_ns;
  longint unsigned release_ns;
  longint cct;
  longint base_ns;
  longint from_ns;
  longint times[$];
  bit holds[$];
  longint released_ns;
  tb_frame preempt_frame;
  int index;

  gcl_setup(gcl_speed, 0, 8'hFF);
  apb_write(RegSelCtrl, 32'h01);
  apb_write(RegMmCtrl, 32'h000A_0003);
  gcl_empty_subs(subs);
  half_ns   = omp_ref_pkg::bytes_ns(5000, gcl_speed);
  main_list = '{omp_ref_pkg::set_hold(8'hBF, half_ns), omp_ref_pkg::set_release(8'hFF, half_ns)};
  gcl_load(main_list, subs, 2 * half_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 2 * half_ns), cct);
  gcl_wait_until(cct + 2 * longint'(half_ns));

  // New list from the middle of an old hold
  release_ns = omp_ref_pkg::bytes_ns(2000, gcl_speed);
  main_list = '{
      omp_ref_pkg::set_gates(8'h7F, release_ns),
      omp_ref_pkg::set_release(8'hFF, omp_ref_pkg::bytes_ns(3000, gcl_speed))
  };
  gcl_load(main_list, subs, release_ns + omp_ref_pkg::bytes_ns(3000, gcl_speed), 0);
  base_ns = cct + longint'(2 * half_ns) *
      ((now_ns() + 40_000 - cct) / longint'(2 * half_ns) + 1) + longint'(half_ns / 2);
  gcl_change(base_ns, cct);
  if (!gcl_ref.hold_at(cct - 1) || !gcl_ref.hold_at(cct))
    tb_fail("hold_cct: the model has no hold across the change");
  gcl_ref.hold_changes_between(cct, cct + longint'(half_ns), times, holds);
  released_ns = (times.size() > 0) ? times[0] : cct;

  gcl_wait_until(cct - longint'(omp_ref_pkg::bytes_ns(1000, gcl_speed)));
  gcl_send(0, 300, preempt_frame);
  wait_all_sent(int'(4 * half_ns * 1000 / ClockPeriodPs) + 20_000);
  gcl_recording = 1'b0;

  index = gcl_seen_index(preempt_frame.id);
  if (index >= 0) begin
    $display("gcl: preemptable frame queued in hold started at %0d, change at %0d, release at %0d",
             seen[index].start_ns, cct, released_ns);
    if (seen[index].start_ns < released_ns - GclStartToleranceNs)
      tb_fail($sformatf(
              "preemptable frame started at %0d while hold carried over from the old list stood until %0d",
              seen[index].start_ns,
              released_ns
              ));
    if (seen[index].start_ns > released_ns + 200)
      tb_fail($sformatf(
              "preemptable frame waited until %0d after the release at %0d",
              seen[index].start_ns,
              released_ns
              ));
  end else begin
    tb_fail("preemptable frame never left after the release");
  end
  gcl_check_timing($sformatf("hold_cct_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// Random list: entries and sub-list calls, with one window that fits a
// maximum frame in every cycle
task automatic gcl_random_list(output gcl_entry_t main_list[$], output gcl_entry_t subs[16][$],
                               output longint unsigned cycle_ns);
  longint unsigned list_ns;
  longint unsigned scale;
  int unsigned entry_count;

  scale = (gcl_speed == Speed1G) ? 10 : (gcl_speed == Speed2G5) ? 4 : 1;
  main_list.delete();
  for (int k = 0; k < 16; k++) subs[k].delete();
  list_ns = 0;
  entry_count = $urandom_range(24, 4);
  for (int i = 0; i < entry_count; i++) begin
    if ($urandom_range(3) == 0) begin
      int unsigned k;
      k = $urandom_range(15);
      if (subs[k].size() == 0) begin
        int unsigned sub_count;
        sub_count = $urandom_range(6, 1);
        for (int j = 0; j < sub_count; j++)
        subs[k].push_back(omp_ref_pkg::set_gates(8'($urandom), $urandom_range(400, 32)));
      end
      main_list.push_back(omp_ref_pkg::call_sub(k, $urandom_range(12, 1)));
      for (int j = 0; j < subs[k].size(); j++)
      list_ns += subs[k][j].interval * main_list[$].repeat_count;
    end else begin
      main_list.push_back(omp_ref_pkg::set_gates(8'($urandom), scale * $urandom_range(1500, 100)));
      main_list[$].op = $urandom_range(2);
      list_ns += main_list[$].interval;
    end
  end

  // The window for a maximum frame also releases hold, so every cycle ends free
  main_list.push_back(omp_ref_pkg::set_release(
                      8'hFF, omp_ref_pkg::min_open_ns(1518, gcl_speed) + scale * 100));
  list_ns += main_list[$].interval;
  case ($urandom_range(
      2
  ))
    0: cycle_ns = list_ns;
    1: cycle_ns = list_ns + scale * $urandom_range(2000, 100);
    default: cycle_ns = list_ns - main_list[$].interval / 4;
  endcase
  if (cycle_ns < list_ns) main_list.insert(0, main_list.pop_back());

  foreach (main_list[i])
    $display(
        "gcl:   entry %0d op %0d gates %02h sub %0d repeat %0d interval %0d",
        i,
        main_list[i].op,
        main_list[i].gates,
        main_list[i].sub_list,
        main_list[i].repeat_count,
        main_list[i].interval
    );
  $display("gcl: random list of %0d entries (%0d ns flat) in a cycle of %0d ns", main_list.size(),
           list_ns, cycle_ns);
endtask

// Longest frame of each class that fits the longest open run of a list, with
// room for the design's few ns of guard
function automatic void gcl_class_caps(
    input gcl_entry_t main_list[$], input gcl_entry_t subs[16][$], input longint unsigned cycle_ns,
    ref int unsigned max_len[8]);
  omp_ref_pkg::gcl_model scratch;
  scratch = new();
  scratch.set_list(main_list, subs, longint'(ConfigChangeMarginNs), cycle_ns, 0);
  void'(scratch.config_change(0));
  for (int c = 0; c < 8; c++) begin
    longint t_now;
    longint unsigned longest;
    int unsigned fit;
    longest = 0;
    t_now   = ConfigChangeMarginNs;
    while (t_now < ConfigChangeMarginNs + longint'(cycle_ns)) begin
      longint unsigned run;
      t_now = scratch.next_open(c, t_now, ConfigChangeMarginNs + longint'(cycle_ns));
      if (t_now >= omp_ref_pkg::NoEnd) break;
      run = scratch.open_remaining(c, t_now);
      if (run > longest) longest = run;
      if (run >= omp_ref_pkg::OpenForever) break;
      t_now += longint'(run);
    end
    fit = omp_ref_pkg::max_fit_len(gcl_speed, longest > 16 ? longest - 16 : 0);
    if (fit < max_len[c]) max_len[c] = fit;
  end
endfunction

// Random lists and traffic in every class. Without preemption three lists
// follow one another under traffic. With it one list runs, because a config
// change rightly abandons a suspended frame.
task automatic gcl_test_random(input bit preempt);
  gcl_entry_t main_lists[3][$];
  gcl_entry_t subs[3][16][$];
  longint unsigned cycles[3];
  int unsigned max_len[8];
  int unsigned rounds;
  longint cct;
  longint from_ns;
  longint late_ns;
  longint cycle_sum;
  tb_frame frames[$];
  int unsigned outstanding[8];
  bit [7:0] preemptable;
  longint deadline_ns;

  gcl_setup(gcl_speed, $urandom_range(1) ? 0 : $urandom_range(600), 8'hFF);
  rounds = preempt ? 1 : 3;
  for (int c = 0; c < 8; c++) max_len[c] = 1518;
  cycle_sum = 0;
  for (int r = 0; r < rounds; r++) begin
    gcl_random_list(main_lists[r], subs[r], cycles[r]);
    gcl_class_caps(main_lists[r], subs[r], cycles[r], max_len);
    cycle_sum += longint'(cycles[r]);
  end

  preemptable = preempt ? 8'($urandom_range(254, 1)) : 8'd0;
  apb_write(RegSelCtrl, {24'd0, preemptable});
  apb_write(RegMmCtrl, preempt ? 32'h000A_0003 : 32'h000A_0000);
  $display("gcl: preemptable classes %02h", preemptable);

  gcl_load(main_lists[0], subs[0], cycles[0], 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct);

  // Traffic, at most two frames of a class in its queue, lists changing under it
  deadline_ns = now_ns() + 40 * cycle_sum + 3_000_000;
  watchdog_cycles = cycle + 2 * int'((deadline_ns - now_ns()) * 1000 / ClockPeriodPs) + 100_000;
  for (int r = 0; r < rounds; r++) begin
    if (r > 0) begin
      gcl_wait_until(cct + 1000);
      gcl_load(main_lists[r], subs[r], cycles[r], 0);
      gcl_change(3, cct);
    end
    for (int n = 0; n < 42 / rounds && now_ns() < deadline_ns; n++) begin
      int unsigned c;
      tb_frame f;
      c = $urandom_range(7);
      if (max_len[c] < 60) continue;
      while (outstanding[c] >= 2 && now_ns() < deadline_ns) begin
        wait_cycles(32);
        for (int k = 0; k < 8; k++) outstanding[k] = 0;
        foreach (frames[i]) if (gcl_seen_index(frames[i].id) < 0) outstanding[frames[i].tc]++;
      end
      gcl_send(c, $urandom_range(max_len[c], 60), f);
      frames.push_back(f);
      outstanding[c]++;
      wait_cycles($urandom_range(400));
    end
  end
  if (now_ns() >= deadline_ns) tb_fail("random traffic was not taken in time");
  else wait_all_sent(int'((deadline_ns - now_ns()) * 1000 / ClockPeriodPs) + 100_000);
  gcl_recording = 1'b0;

  foreach (frames[i]) gcl_check_frame(frames[i], 1'b0, "random", late_ns);
  gcl_report_counters();
  if (frames.size() < 20) tb_fail($sformatf("only %0d frames sent", frames.size()));
  gcl_check_timing($sformatf("random%s_%s", preempt ? "_preempt" : "", gcl_speed_text(gcl_speed)),
                   from_ns, now_ns());
endtask

// One gate toggling every 32 ns while class 7 never closes: a maximum
// frame of class 7 must start at once
task automatic gcl_test_always_open();
  longint baseline;
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint cct;
  longint from_ns;
  tb_frame f;
  int index;

  // Same frame with the gates disabled, for comparison
  set_pcs_speed(gcl_speed);
  apb_write(RegPortCtrl, 32'(gcl_speed));
  wait_cycles(200);
  gcl_send(7, 1518, f);
  gcl_wait_seen(f.id, now_ns() + 100_000, index);
  baseline = (index < 0) ? 0 : longint'(seen[index].start_cycle) - longint'(f.last_accept_cycle);
  $display("gcl: with the gates disabled a maximum frame starts %0d cycles after its last word",
           baseline);

  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  main_list = '{omp_ref_pkg::set_gates(8'h81, 32), omp_ref_pkg::set_gates(8'h80, 32)};
  gcl_load(main_list, subs, 64, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 30_000);
  gcl_send(7, 1518, f);
  gcl_wait_seen(f.id, now_ns() + 100_000, index);
  if (index < 0) begin
    tb_fail("frame of class 7 never started under a gate that never closes");
  end else begin
    measure($sformatf("always_open_start_%s_cycles", gcl_speed_text(gcl_speed)),
            longint'(seen[index].start_cycle) - longint'(f.last_accept_cycle), baseline + 4);
  end
  wait_all_sent(100_000);
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("always_open_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// Restarts that the calculator refuses. A step of 2 x 10^10 s puts the
// reference more than 2^64 ns from the running list's base, either way.
localparam longint GclEpochStepSec = 64'sd20_000_000_000;
localparam bit [7:0] GclStopGates = 8'hC3;

// A step of 10^9 s stays inside the calculator's range and is a whole
// number of every cycle time of 1000 ns or 31.25 us, so the list restarts
// on the grid it had
localparam longint GclEpochShortSec = 64'sd1_000_000_000;

// OPER_LIST_LEN to CCT_SEC_HI
task automatic gcl_read_oper(output logic [31:0] values[9]);
  reg_read(RegOperListLen, values[0]);
  reg_read(RegOperCycleTime, values[1]);
  reg_read(RegOperCycleExt, values[2]);
  reg_read(RegOperBaseNs, values[3]);
  reg_read(RegOperBaseSecLo, values[4]);
  reg_read(RegOperBaseSecHi, values[5]);
  reg_read(RegCctNs, values[6]);
  reg_read(RegCctSecLo, values[7]);
  reg_read(RegCctSecHi, values[8]);
endtask

function automatic void gcl_expect_oper(input logic [31:0] values[9],
                                        input logic [31:0] expected[9], input string label);
  for (int i = 0; i < 9; i++) begin
    if (values[i] !== expected[i])
      tb_fail($sformatf("%s: operational register 0x%04h reads 0x%08h, expected 0x%08h", label,
                        RegOperListLen + 16'(4 * i), values[i], expected[i]));
  end
endfunction

// Operational registers of a list that took effect in the current epoch
function automatic void gcl_oper_of(input int unsigned length, input longint unsigned cycle_ns,
                                    input longint base_ns, input longint cct,
                                    output logic [31:0] values[9]);
  omp_time_t base;
  omp_time_t change;
  base = epoch_time(base_ns);
  change = epoch_time(cct);
  values = '{32'(length), 32'(cycle_ns), 32'd0, base.ns, base.sec[31:0], {16'd0, base.sec[47:32]},
             change.ns, change.sec[31:0], {16'd0, change.sec[47:32]}};
endfunction

// An epoch step whose restart the calculator refuses. Once RESTARTING
// clears the gates stand at their admin states with one error counted.
task automatic gcl_refused_step(input longint delta_sec, input bit changed, input bit pending,
                                input longint unsigned cycle_ns, input string label);
  logic [31:0] errors;
  logic [31:0] status;
  logic [31:0] irq_status;
  int unsigned step_cycle;
  int unsigned clear_cycle;
  int unsigned wrong;
  bit restart_seen;
  apb_write(RegIrqStatus, 32'h3);
  reg_read(RegConfigChangeError, errors);
  step_cycle = cycle;
  epoch_step(delta_sec);
  restart_seen = 1'b0;
  fork
    begin
      while (tx_gate_state !== GclStopGates && cycle < step_cycle + GclWireRestartCycles)
        @(negedge clk);
      $display("gcl: %s: admin states on the port %0d cycles after the step", label,
               cycle - step_cycle);
    end
  join_none
  forever begin
    reg_read(RegGclStatus, status);
    if (status[2]) restart_seen = 1'b1;
    else if (restart_seen) break;
    if (cycle > step_cycle + GclWireRestartCycles) break;
  end
  clear_cycle = cycle;
  if (!restart_seen || status[2]) begin
    tb_fail($sformatf("%s: RESTARTING %s", label, restart_seen ? "stays high" : "never seen"));
  end else begin
    $display("gcl: %s: step of %0d s, RESTARTING clear %0d cycles after it", label, delta_sec,
             clear_cycle - step_cycle);
  end
  if (status[15:8] != GclStopGates) begin
    tb_fail($sformatf("%s: OPER_GATE_STATES %02h with RESTARTING clear", label, status[15:8]));
    for (int i = 0; i < 40 && status[15:8] != GclStopGates; i++) reg_read(RegGclStatus, status);
    $display("gcl: %s: OPER_GATE_STATES reads %02h %0d cycles after RESTARTING was seen clear",
             label, status[15:8], cycle - clear_cycle);
  end
  if (status[0] != pending) tb_fail($sformatf("%s: CONFIG_PENDING is %0b", label, status[0]));
  reg_expect(RegConfigChangeError, errors + 1, {label, ": CONFIG_CHANGE_ERROR"});
  reg_read(RegIrqStatus, irq_status);
  if (!irq_status[1]) tb_fail($sformatf("%s: IRQ_STATUS.CONFIG_ERROR not set", label));
  if (irq_status[0] != changed)
    tb_fail($sformatf("%s: IRQ_STATUS.CONFIG_CHANGED is %0b", label, irq_status[0]));

  // Admin states on the port for two cycles of the stopped list
  wrong = 0;
  repeat (int'(2 * cycle_ns * 1000 / ClockPeriodPs)) begin
    @(negedge clk);
    if (tx_gate_state !== GclStopGates && wrong++ == 0)
      tb_fail($sformatf("%s: gates %02h at %0d after the refused restart", label, tx_gate_state,
                        now_ns()));
  end
  reg_read(RegGclStatus, status);
  if (status[15:8] != GclStopGates)
    tb_fail($sformatf("%s: OPER_GATE_STATES still %02h %0d cycles after the refused restart",
                      label, status[15:8], cycle - clear_cycle));
endtask

task automatic gcl_test_restart_refused();
  gcl_entry_t flat[$];
  gcl_entry_t mill[$];
  gcl_entry_t subs[16][$];
  longint unsigned flat_cycle;
  longint unsigned mill_cycle;
  longint cct;
  longint base;
  longint from_ns;
  int unsigned latency;
  logic [31:0] oper_before[9];
  logic [31:0] oper_after[9];
  logic [31:0] expected[9];
  logic [31:0] value;
  bit restart_seen;

  if (!$value$plusargs("LATENCY=%d", latency)) latency = 0;
  set_time(64'd1_700_000_000_000_000_000);
  gcl_setup(gcl_speed, latency, GclStopGates);
  gcl_empty_subs(subs);
  gcl_list_flat(flat, flat_cycle);
  gcl_list_mill(mill, mill_cycle);

  // A running list and a step with nothing pending
  gcl_load(flat, subs, flat_cycle, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 20_000);
  gcl_recording = 1'b0;
  gcl_check_timing("restart_refused_first", from_ns, now_ns());
  gcl_read_oper(oper_before);
  gcl_refused_step(GclEpochStepSec, 1'b0, 1'b0, flat_cycle, "running list");
  gcl_read_oper(oper_after);
  gcl_expect_oper(oper_after, oper_before, "running list");

  // Software starts a list again in the new epoch
  gcl_ref = new();
  gcl_ref.admin_gate_states = GclStopGates;
  gcl_changes.delete();
  gcl_load(mill, subs, mill_cycle, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 2 * longint'(mill_cycle));
  gcl_recording = 1'b0;
  gcl_check_timing("restart_refused_again", from_ns, now_ns());

  // A step the calculator takes
  reg_read(RegConfigChangeError, value);
  epoch_step(GclEpochShortSec);
  restart_seen = 1'b0;
  for (int i = 0; i < 2000; i++) begin
    reg_read(RegGclStatus, oper_after[0]);
    if (oper_after[0][2]) restart_seen = 1'b1;
    else if (restart_seen) break;
  end
  if (!restart_seen || oper_after[0][2])
    tb_fail($sformatf("RESTARTING %s after a step of 10^9 s",
                      restart_seen ? "stays high" : "never seen"));
  reg_expect(RegConfigChangeError, value, "CONFIG_CHANGE_ERROR after a step of 10^9 s");
  gcl_changes.delete();
  from_ns = now_ns() + 200;
  gcl_recording = 1'b1;
  gcl_wait_until(from_ns + 2 * longint'(mill_cycle));
  gcl_recording = 1'b0;
  gcl_check_timing("restart_taken", from_ns, now_ns());

  // A step back with a change pending, whose CCT stays ahead
  gcl_load(flat, subs, flat_cycle, 0);
  base = gcl_align(now_ns() + 150_000, 1000);
  gcl_change(base, cct);
  if (cct != base) tb_fail($sformatf("CCT %0d for a base %0d ahead of the margin", cct, base));
  gcl_read_oper(oper_before);
  gcl_refused_step(-GclEpochStepSec, 1'b0, 1'b1, mill_cycle, "pending change ahead");
  gcl_read_oper(oper_after);
  gcl_expect_oper(oper_after, oper_before, "pending change ahead");

  // Forward again before the CCT, which leaves the change waiting
  reg_read(RegConfigChangeError, value);
  epoch_step(GclEpochStepSec);
  wait_cycles(400);
  reg_expect(RegConfigChangeError, value, "CONFIG_CHANGE_ERROR after a step while a list waits");
  reg_read(RegGclStatus, value);
  if (value[15:8] != GclStopGates || !value[0] || value[2])
    tb_fail($sformatf("GCL_STATUS 0x%08h after a step while a list waits", value));

  // The pending list starts at its CCT like a first list. Its base lies
  // ahead of the margin, so any request time gives the same CCT.
  gcl_ref = new();
  gcl_ref.admin_gate_states = GclStopGates;
  gcl_ref.set_list(flat, subs, base, flat_cycle, 0);
  if (gcl_ref.config_change(base - ConfigChangeMarginNs - 1000) != cct)
    tb_fail("model: the pending list starts at another CCT");
  gcl_changes.delete();
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_wait_until(cct + 3 * longint'(flat_cycle));
  gcl_recording = 1'b0;
  gcl_check_timing("restart_refused_pending", from_ns, now_ns());
  reg_read(RegIrqStatus, value);
  if (!value[0]) tb_fail("IRQ_STATUS.CONFIG_CHANGED not set by the pending list");
  gcl_oper_of(flat.size(), flat_cycle, base, cct, expected);
  gcl_read_oper(oper_after);
  gcl_expect_oper(oper_after, expected, "pending list started");

  // A step forward past the CCT of a pending change: the change takes
  // effect and then stops
  gcl_load(mill, subs, mill_cycle, 0);
  base = gcl_align(now_ns() + 100_000, 1000);
  gcl_change(base, cct);
  gcl_oper_of(mill.size(), mill_cycle, base, cct, expected);
  gcl_refused_step(GclEpochStepSec, 1'b1, 1'b0, flat_cycle, "pending change passed");
  gcl_read_oper(oper_after);
  gcl_expect_oper(oper_after, expected, "pending change passed");
  gcl_wait_not_busy();

  // And once more a list from a ConfigChange
  gcl_ref = new();
  gcl_ref.admin_gate_states = GclStopGates;
  gcl_changes.delete();
  gcl_load(flat, subs, flat_cycle, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 3 * longint'(flat_cycle));
  gcl_recording = 1'b0;
  gcl_check_timing("restart_refused_last", from_ns, now_ns());
  reg_expect(RegConfigChangeError, 3, "CONFIG_CHANGE_ERROR at the end");
endtask

// Small forward time steps

// Counted from the first cycle that shows a stepped time (cycle 0), starts
// decided up to cycle 2 may use the old time base, and every start word from
// cycle 5 + W on must fit the new one, W being 28 byte times in whole cycles.
// A head is ready no sooner than 3 edges after its last word is taken.
localparam int unsigned GclStepDecideCycles = 2;
localparam int unsigned GclStepFitBase = 5;
localparam int unsigned GclHeadReadyEdges = 3;
localparam int unsigned GclStepGatesBefore = 4;
localparam int unsigned GclFitFrameBytes = 200;
localparam longint GclFitLeftNs = 1100;
localparam longint GclFitStepNs = 990;

typedef struct {
  int unsigned cycle;
  longint before_ns;
  longint after_ns;
  logic [7:0] gates_before;
} gcl_step_t;

gcl_step_t gcl_steps[$];
logic [7:0] gcl_recent_gates[GclStepGatesBefore];

always @(negedge clk) begin
  for (int i = GclStepGatesBefore - 1; i > 0; i--) gcl_recent_gates[i] = gcl_recent_gates[i-1];
  gcl_recent_gates[0] = tx_gate_state;
end

// Called at a falling edge. The cycle after it is the first to show the new
// time, and the step remembers which gates were open in the cycles before.
task automatic gcl_step_now(input longint delta_ns);
  gcl_step_t step;
  step.cycle = cycle + 1;
  step.before_ns = now_ns();
  time_step(delta_ns);
  step.gates_before = '0;
  for (int i = 0; i < GclStepGatesBefore; i++) step.gates_before |= gcl_recent_gates[i];
  @(negedge clk);
  step.after_ns = now_ns();
  if (cycle != step.cycle || step.after_ns - step.before_ns - delta_ns > 2)
    tb_fail($sformatf("step of %0d ns landed at cycle %0d, %0d ns, not as placed", delta_ns, cycle,
                      step.after_ns));
  gcl_steps.push_back(step);
endtask

// Words of a frame that the PCS took with its gate closed
function automatic int unsigned gcl_closed_words(input int unsigned present_cycle);
  int unsigned words;
  words = 0;
  foreach (gate_closed_log[i])
  if (gate_closed_log[i].present_cycle == present_cycle) words += gate_closed_log[i].words;
  return words;
endfunction

// A frame may meet its closed gate when a step came while it was on the wire,
// or when its start word came so soon after the step that the start could
// have been decided on the old time base. A gate that was closed before the
// step, or a head that was not ready by the last such decision, excuses
// nothing.
function automatic int unsigned gcl_step_fit_cycles(input omp_speed_e s);
  return GclStepFitBase + int'((omp_ref_pkg::byte_time_ps(s) * 28 + ClockPeriodPs - 1) /
                               ClockPeriodPs);
endfunction

function automatic bit gcl_step_excused(input wire_frame w, input tb_frame f);
  foreach (gcl_steps[i]) begin
    if (w.end_cycle < gcl_steps[i].cycle) continue;
    if (w.present_cycle < gcl_steps[i].cycle) return 1'b1;
    if (w.present_cycle < gcl_steps[i].cycle + gcl_step_fit_cycles(gcl_speed) &&
        gcl_steps[i].gates_before[f.tc] && f.last_accept_cycle + GclHeadReadyEdges <=
        gcl_steps[i].cycle + GclStepDecideCycles)
      return 1'b1;
  end
  return 1'b0;
endfunction

// Cycles from the latest step at or before a cycle, -1 without one
function automatic int gcl_since_step(input int unsigned at_cycle);
  int since;
  since = -1;
  foreach (gcl_steps[i]) if (gcl_steps[i].cycle <= at_cycle) since = at_cycle - gcl_steps[i].cycle;
  return since;
endfunction

// Any frame that no step excuses starts with its gate open on the time base
// of its start and is off the wire before that gate closes. After a backward
// step in the cycle of a change the looser rule of gcl_back_excused applies.
task automatic gcl_judge_step_frame(input tb_frame f, input string label, input bit back,
                                    output bit excused, output int unsigned closed);
  int index;
  wire_frame w;
  longint start_ns;
  longint unsigned remaining;
  longint unsigned need;
  excused = 1'b0;
  closed  = 0;
  index   = gcl_seen_index(f.id);
  if (index < 0) begin
    tb_fail($sformatf(
            "%s: frame %0d (class %0d, %0d bytes) never left", label, f.id, f.tc, f.data.size()));
    return;
  end
  w = seen[index];
  closed = gcl_closed_words(w.present_cycle);
  excused = back ? gcl_back_excused(w) : gcl_step_excused(w, f);
  if (excused) return;

  start_ns = w.start_ns + longint'(gcl_latency);
  remaining = gcl_ref.open_remaining(f.tc, start_ns);
  need = omp_ref_pkg::bytes_ns(64'(omp_ref_pkg::wire_bytes(f.data.size())), gcl_speed);
  if (closed != 0)
    tb_fail($sformatf(
            "%s: frame %0d of class %0d had %0d words on the wire with its gate closed, start word %0d cycles after a step",
            label,
            f.id,
            f.tc,
            closed,
            gcl_since_step(
                w.present_cycle
            )
            ));
  if (remaining + GclStartToleranceNs < need)
    tb_fail($sformatf(
            "%s: frame %0d of class %0d (%0d ns on the wire) started at %0d with %0d ns of open time left (gates %02h), start word %0d cycles after a step",
            label,
            f.id,
            f.tc,
            need,
            start_ns,
            remaining,
            gcl_ref.gates_at(
                start_ns
            ),
            gcl_since_step(
                w.present_cycle
            )
            ));
endtask

// TX_OVERRUN against the words the monitor saw with a closed gate, then
// cleared for the next part. Call with the wire idle.
task automatic gcl_check_overrun(input string label);
  int unsigned words[8];
  logic [31:0] value;
  for (int c = 0; c < 8; c++) words[c] = 0;
  foreach (gate_closed_log[i]) begin
    words[gate_closed_log[i].tc] += gate_closed_log[i].words;
    $display("gcl: %s: class %0d start word at cycle %0d, %0d words with the gate closed", label,
             gate_closed_log[i].tc, gate_closed_log[i].present_cycle, gate_closed_log[i].words);
  end
  for (int c = 0; c < 8; c++) begin
    reg_read(RegTxOverrun + 16'(4 * c), value);
    if (value != words[c])
      tb_fail($sformatf(
              "%s: TX_OVERRUN[%0d] is %0d, the wire had %0d words of the class with its gate closed",
              label,
              c,
              value,
              words[c]
              ));
    if (value != 0) apb_write(RegTxOverrun + 16'(4 * c), 32'd0);
  end
  gate_closed_log.delete();
endtask

// The monitor judges closed gates during these tests, because a frame whose
// start was decided before a step may rightly run into its gate's close. The
// bound gate property leaves frames that start soon after a step to it.
task automatic gcl_gate_check_by_test(input bit on);
  gate_judged_by_test = on;
endtask

// Two entries of 3000 ns. A step lands past the next entry, which must reach
// the gates within two cycles of the first cycle showing the new time.
task automatic gcl_test_step_pass();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint offsets[$];
  longint jumps[$];
  longint cct;
  longint from_ns;
  int unsigned latency;
  int worst;
  int unsigned trials;

  if (!$value$plusargs("LATENCY=%d", latency)) latency = 0;
  gcl_setup(gcl_speed, latency, 8'hFF);
  gcl_empty_subs(subs);
  main_list = '{omp_ref_pkg::set_gates(8'h0F, 3000), omp_ref_pkg::set_gates(8'hF0, 3000)};
  gcl_load(main_list, subs, 6000, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 6000);

  offsets = '{50, 120, 200, 275, 350};
  jumps = '{216, 400, 580, 800, 990};
  worst = 0;
  trials = 0;
  foreach (offsets[i]) begin
    foreach (jumps[j]) begin
      longint offset;
      int late;
      offset = offsets[i] + longint'($urandom_range(7)) - 3;
      if (offset < 50) offset = 50;
      if (offset > 350) offset = 350;
      if (jumps[j] < offset + 20) continue;
      gcl_pass_entry(offset, jumps[j], late);
      if (late > worst) worst = late;
      trials++;
    end
  end

  gcl_wait_until(now_ns() + 2 * 6000);
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("step_pass_%s_lat%0d", gcl_speed_text(gcl_speed), latency), from_ns,
                   now_ns());
  $display("gcl: step_pass: %0d steps past an entry, latest change %0d cycles after the step",
           trials, worst);
  measure("step_pass_cycles", worst, GclTimingLimit);
endtask

// One step offset_ns before the next entry's wire time, jump_ns forward
task automatic gcl_pass_entry(input longint offset_ns, input longint jump_ns, output int late);
  longint times[$];
  bit [7:0] states[$];
  longint latency;
  longint target;
  bit [7:0] state_before;
  int unsigned last_old;
  int unsigned step_cycle;
  int unsigned changes;
  string label;

  latency = longint'(gcl_latency);
  label = $sformatf("step_pass_%s_off%0d_jump%0d", gcl_speed_text(gcl_speed), offset_ns, jump_ns);
  late = 0;
  gcl_ref.changes_between(now_ns() + latency + 2000, now_ns() + latency + 8000, times, states);
  if (times.size() == 0) begin
    tb_fail($sformatf("%s: no entry ahead", label));
    return;
  end
  target = times[0] - latency;
  state_before = gcl_ref.gates_at(times[0] - 1);

  @(negedge clk);
  last_old = cycle + gcl_cycles_until(target - offset_ns) - 1;
  while (cycle < last_old) @(negedge clk);
  step_cycle = cycle + 1;
  gcl_step_now(jump_ns);
  if (gcl_steps[$].after_ns < target)
    tb_fail($sformatf("%s: the step did not pass the entry due at %0d", label, target));
  wait_cycles(40);
  @(negedge clk);

  late = -1;
  changes = 0;
  foreach (gcl_changes[i]) begin
    if (gcl_changes[i].cycle + 30 < step_cycle || gcl_changes[i].cycle > step_cycle + 30) continue;
    changes++;
    if (gcl_changes[i].gates !== states[0]) begin
      tb_fail($sformatf(
              "%s: gates %02h at %0d cycles from the step, the schedule has %02h after %02h",
              label,
              gcl_changes[i].gates,
              int'(gcl_changes[i].cycle) - int'(step_cycle),
              states[0],
              state_before
              ));
    end else if (late < 0) begin
      late = int'(gcl_changes[i].cycle) - int'(step_cycle);
    end
  end
  if (late < 0) begin
    tb_fail($sformatf("%s: gates %02h never came", label, states[0]));
    late = 99;
  end else if (late > int'(GclTimingLimit)) begin
    tb_fail($sformatf("%s: gates %02h came %0d cycles after the first cycle showing the new time",
                      label, states[0], late));
  end
  if (changes > 1) tb_fail($sformatf("%s: %0d gate changes around the step", label, changes));
  $display("gcl: %s: entry due %0d, time %0d to %0d, gates %02h after %0d cycles", label, target,
           gcl_steps[$].before_ns, gcl_steps[$].after_ns, states[0], late);
endtask

// Class 4 open for 3000 ns, then all closed for 1000 ns. A step of 990 ns
// leaves 110 ns of the open time, too little for a 200-byte frame, whose
// last word is taken from 5 cycles before to 13 cycles after the step.
task automatic gcl_test_step_fit();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint cct;
  int unsigned latency;
  int unsigned excused_count;
  int unsigned started_late;

  if (!$value$plusargs("LATENCY=%d", latency)) latency = 0;
  gcl_setup(gcl_speed, latency, 8'hFF);
  gcl_empty_subs(subs);
  main_list = '{omp_ref_pkg::set_gates(8'h10, 3000), omp_ref_pkg::set_gates(8'h00, 1000)};
  gcl_load(main_list, subs, 4000, 0);
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 4000);

  gcl_gate_check_by_test(1'b1);
  excused_count = 0;
  started_late  = 0;
  for (int k = -5; k <= 13; k++) begin
    bit excused;
    gcl_fit_trial(k, excused);
    if (excused) excused_count++;
    else started_late++;
  end
  gcl_gate_check_by_test(1'b0);
  $display("gcl: step_fit: %0d frames excused by the step, %0d judged on the new time base",
           excused_count, started_late);
endtask

task automatic gcl_fit_trial(input int k, output bit excused);
  longint times[$];
  bit [7:0] states[$];
  longint latency;
  longint close_ns;
  int unsigned last_old;
  int unsigned step_cycle;
  int unsigned send_cycle;
  int unsigned closed;
  int index;
  tb_frame f;
  string label;

  latency = longint'(gcl_latency);
  label = $sformatf("step_fit_%s_k%0d", gcl_speed_text(gcl_speed), k);
  excused = 1'b0;

  // Next close of class 4 at least 4 us ahead on the wire
  gcl_ref.changes_between(now_ns() + latency + 4000, now_ns() + latency + 12_000, times, states);
  close_ns = 0;
  foreach (times[i]) begin
    if (close_ns == 0 && !states[i][4] && gcl_ref.gates_at(times[i] - 1) [4]) close_ns = times[i];
  end
  if (close_ns == 0) begin
    tb_fail($sformatf("%s: no close of class 4 ahead", label));
    return;
  end

  // The fabric takes a word a cycle, so the last word follows the first by
  // the frame's length in words
  @(negedge clk);
  last_old = cycle + gcl_cycles_until(close_ns - latency - GclFitLeftNs) - 1;
  step_cycle = last_old + 1;
  send_cycle = int'(step_cycle) + k - int'((GclFitFrameBytes + 3) / 4);
  while (cycle < send_cycle) @(negedge clk);
  gcl_send(4, GclFitFrameBytes, f);
  while (cycle < last_old) @(negedge clk);
  gcl_step_now(GclFitStepNs);

  gcl_wait_seen(f.id, now_ns() + 12_000, index);
  wait_cycles(64);
  gcl_judge_step_frame(f, label, 1'b0, excused, closed);
  if (index >= 0)
    $display(
        "gcl: %s: close at %0d, last word taken %0d cycles after the step, start word %0d cycles after it, %0d words with the gate closed%s",
        label,
        close_ns - latency,
        int'(f.last_accept_cycle) - int'(step_cycle),
        int'(seen[index].present_cycle) - int'(step_cycle),
        closed,
        excused ? ", excused" : "");
  gcl_check_overrun(label);
endtask

// Random lists and traffic in every class with forward steps below the
// threshold, which is raised for steps of several us that replay entries
task automatic gcl_test_step_random(input bit replay);
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  int unsigned max_len[8];
  int unsigned outstanding[8];
  int unsigned deadline_cycle;
  int unsigned excused_count;
  int unsigned near_step;
  longint scale;
  longint cct;
  tb_frame frames[$];
  bit traffic_done;
  string label;

  label = $sformatf("step_%s_%s", replay ? "replay" : "random", gcl_speed_text(gcl_speed));
  scale = (gcl_speed == Speed1G) ? 10 : (gcl_speed == Speed2G5) ? 4 : 1;
  gcl_setup(gcl_speed, $urandom_range(1) ? 0 : $urandom_range(600), 8'hFF);
  if (replay) apb_write(RegStepThreshold, 32'd10_000);
  for (int c = 0; c < 8; c++) max_len[c] = 1518;
  gcl_random_list(main_list, subs, cycle_ns);
  gcl_class_caps(main_list, subs, cycle_ns, max_len);
  gcl_load(main_list, subs, cycle_ns, 0);
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct);

  // Short frames at the slower speeds, so that fewer are on the wire when a
  // step comes and more wait for their gate
  for (int c = 0; c < 8; c++) if (scale > 1 && max_len[c] > 400) max_len[c] = 400;

  gcl_gate_check_by_test(1'b1);
  deadline_cycle = cycle + int'((80 * longint'(cycle_ns) + 2_000_000) * 1000 / ClockPeriodPs);
  watchdog_cycles = deadline_cycle + 200_000;
  traffic_done = 1'b0;
  fork
    begin
      for (int n = 0; n < 48 && cycle < deadline_cycle; n++) begin
        int unsigned c;
        tb_frame f;
        c = $urandom_range(7);
        if (max_len[c] < 60) continue;
        while (outstanding[c] >= 2 && cycle < deadline_cycle) begin
          wait_cycles(32);
          for (int j = 0; j < 8; j++) outstanding[j] = 0;
          foreach (frames[i]) if (gcl_seen_index(frames[i].id) < 0) outstanding[frames[i].tc]++;
        end
        gcl_send(c, $urandom_range(max_len[c], 60), f);
        frames.push_back(f);
        outstanding[c]++;
        wait_cycles($urandom_range(300));
      end
      if (cycle >= deadline_cycle) tb_fail($sformatf("%s: traffic was not taken in time", label));
      else wait_all_sent(deadline_cycle - cycle + 10_000);
      traffic_done = 1'b1;
    end
    begin
      while (!traffic_done) begin
        longint gap_ns;
        longint delta_ns;
        gap_ns = (scale > 1 ? 2 : 1) * longint'($urandom_range(2500, 300));
        wait_cycles(int'(gap_ns * 1000 / ClockPeriodPs));
        if (traffic_done) break;
        delta_ns = replay ? longint'($urandom_range(9000, 1500)) : longint'($urandom_range(996, 30));
        @(negedge clk);
        gcl_step_now(delta_ns);
      end
    end
  join
  wait_cycles(64);

  excused_count = 0;
  near_step = 0;
  foreach (frames[i]) begin
    bit excused;
    int unsigned closed;
    int index;
    int since;
    gcl_judge_step_frame(frames[i], label, 1'b0, excused, closed);
    if (excused) excused_count++;
    index = gcl_seen_index(frames[i].id);
    if (index >= 0) begin
      since = gcl_since_step(seen[index].present_cycle);
      if (since >= 0 && since < 40) near_step++;
    end
  end
  gcl_check_overrun(label);
  gcl_gate_check_by_test(1'b0);
  gcl_report_counters();
  if (frames.size() < 20) tb_fail($sformatf("%s: only %0d frames sent", label, frames.size()));
  $display("gcl: %s: %0d steps, %0d frames, %0d started within 40 cycles of a step, %0d excused",
           label, gcl_steps.size(), frames.size(), near_step, excused_count);
endtask

// Steps across a ladder of short entries

localparam longint GclLadderCycleNs = 6000;
localparam longint GclLadderEntryNs = 100;
localparam longint GclLadderLeadNs = 60;
localparam longint GclLadderLandNs = 70;
localparam int unsigned GclLadderWatchCycles = 40;
localparam int unsigned GclRestartSettleCycles = 16;

// Far enough from zero that a step back keeps the time positive
localparam longint GclStepEpochNs = 64'd1_700_000_000_000_000_000 + 500_000_000;

typedef struct {
  int unsigned cycle;
  longint ns;
  logic [7:0] gates;
} gcl_sample_t;

gcl_sample_t gcl_samples[$];
bit gcl_sampling;
int unsigned gcl_sampler_id;

// Gates and time at every falling edge until gcl_sampling clears. The
// sampler is forked by the test, not a static process, so that the random
// streams of the other tests stay as they were.
task automatic gcl_sample_start();
  int unsigned id;
  gcl_samples.delete();
  gcl_sampling = 1'b1;
  gcl_sampler_id++;
  id = gcl_sampler_id;
  fork
    forever begin
      @(negedge clk);
      if (!gcl_sampling || id != gcl_sampler_id) break;
      gcl_samples.push_back('{cycle: cycle, ns: now_ns(), gates: tx_gate_state});
    end
  join_none
endtask

// Gates 0x01 to 0x80 for 100 ns each, then all open to the cycle end
function automatic void gcl_list_ladder(output gcl_entry_t main_list[$]);
  for (int i = 0; i < 8; i++)
    main_list.push_back(omp_ref_pkg::set_gates(8'(1 << i), 64'(GclLadderEntryNs)));
  main_list.push_back(omp_ref_pkg::set_gates(8'hFF, 64'(GclLadderCycleNs - 8 * GclLadderEntryNs)));
endfunction

task automatic gcl_ladder_setup(input int unsigned latency);
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint cct;
  set_time(GclStepEpochNs);
  gcl_setup(gcl_speed, latency, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_ladder(main_list);
  gcl_load(main_list, subs, GclLadderCycleNs, 0);
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + GclLadderCycleNs);
endtask

// RESTARTING polled until it clears. Returns the cycle of the read that saw
// it low.
task automatic gcl_wait_restart_end(input string label, output int unsigned end_cycle);
  logic [31:0] status;
  bit seen_high;
  int unsigned limit_cycle;
  seen_high = 1'b0;
  limit_cycle = cycle + GclWireRestartCycles;
  forever begin
    reg_read(RegGclStatus, status);
    if (status[2]) seen_high = 1'b1;
    else if (seen_high) break;
    if (cycle > limit_cycle) break;
  end
  end_cycle = cycle;
  if (!seen_high || status[2])
    tb_fail($sformatf("%s: RESTARTING %s", label, seen_high ? "stays high" : "never seen"));
endtask

function automatic bit gcl_state_in(input logic [7:0] gates, input bit [7:0] states[$]);
  foreach (states[i]) if (gates === states[i]) return 1'b1;
  return 1'b0;
endfunction

function automatic int gcl_sample_index(input int unsigned at_cycle);
  foreach (gcl_samples[i]) if (gcl_samples[i].cycle == at_cycle) return i;
  return -1;
endfunction

// One step from 60 ns before a ladder cycle start to 70 ns before entry
// k + 1, skipping whole cycles as asked. With restart set the step is above
// STEP_THRESHOLD and the entry in force is judged from the restart's first
// gate change on. Returns the cycle, counted from cycle 0, in which the state
// in force first stood on tx_gate_state_o.
task automatic gcl_ladder_trial(input int k, input int unsigned skip_cycles, input bit restart,
                                output int shown);
  longint times[$];
  bit [7:0] states[$];
  bit [7:0] allowed[$];
  longint latency;
  longint start_ns;
  longint jump;
  int unsigned last_old;
  int unsigned restart_end;
  int unsigned from_cycle;
  int first;
  gcl_step_t step;
  bit [7:0] in_force;
  string label;

  latency = longint'(gcl_latency);
  label = $sformatf("ladder_%s_lat%0d_k%0d_skip%0d%s", gcl_speed_text(gcl_speed), gcl_latency, k,
                    skip_cycles, restart ? "_restart" : "");
  shown = -1;

  // Next cycle start at least 3 us ahead on the wire
  gcl_ref.changes_between(now_ns() + latency + 3000,
                          now_ns() + latency + 3000 + GclLadderCycleNs, times, states);
  start_ns = 0;
  foreach (times[i]) if (start_ns == 0 && states[i] == 8'h01) start_ns = times[i];
  if (start_ns == 0) begin
    tb_fail($sformatf("%s: no cycle start ahead", label));
    return;
  end
  jump = longint'(skip_cycles) * GclLadderCycleNs + longint'(k) * GclLadderEntryNs -
      GclLadderLandNs + GclLadderLeadNs;

  @(negedge clk);
  last_old = cycle + gcl_cycles_until(start_ns - latency - GclLadderLeadNs) - 1;
  while (cycle + 4 < last_old) @(negedge clk);
  gcl_sample_start();
  while (cycle < last_old) @(negedge clk);
  gcl_changes.delete();
  gcl_step_now(jump);
  step = gcl_steps[$];

  // States that may stand before the one in force: the old one and the
  // entries passed
  allowed.push_back(gcl_ref.gates_at(step.before_ns + latency));
  gcl_ref.changes_between(step.before_ns + latency, step.after_ns + latency, times, states);
  foreach (states[i]) allowed.push_back(states[i]);
  in_force = gcl_ref.gates_at(step.after_ns + latency);
  if (times.size() < k)
    tb_fail($sformatf("%s: the step passed %0d entries, not %0d", label, times.size(), k));

  // Restart: the gates hold until its first change
  from_cycle = step.cycle;
  if (restart) begin
    gcl_wait_restart_end(label, restart_end);
    gcl_ref.time_step(step.before_ns + latency, step.after_ns + latency + GclRestartLeadNs);
    foreach (gcl_samples[i]) begin
      if (gcl_samples[i].cycle >= step.cycle + GclRestartSettleCycles && i > 0 &&
          gcl_samples[i].gates !== gcl_samples[i-1].gates) begin
        from_cycle = gcl_samples[i].cycle;
        break;
      end
    end
    if (from_cycle == step.cycle) begin
      tb_fail($sformatf("%s: no gate change after the restart", label));
      gcl_sampling = 1'b0;
      return;
    end
  end
  wait_cycles(GclLadderWatchCycles);
  gcl_sampling = 1'b0;

  // The state in force by cycle 2, judged at the end of cycle 2 with the
  // usual two cycles for an entry that falls due meanwhile
  first = gcl_sample_index(from_cycle + GclTimingLimit);
  if (first < 0) begin
    tb_fail($sformatf("%s: cycle %0d not sampled", label, from_cycle + GclTimingLimit));
    return;
  end
  if (restart) begin
    allowed.delete();
    for (int j = 0; j <= int'(GclTimingLimit); j++)
      allowed.push_back(gcl_ref.gates_at(gcl_samples[first-j].ns + latency));
    in_force = gcl_ref.gates_at(gcl_samples[first].ns + latency);
    if (!gcl_state_in(gcl_samples[first].gates, allowed))
      tb_fail($sformatf(
              "%s: gates %02h two cycles after the restart's first change at cycle %0d, the schedule has %02h",
              label,
              gcl_samples[first].gates,
              int'(from_cycle) - int'(step.cycle),
              in_force
              ));
  end else begin
    if (gcl_samples[first].gates !== in_force)
      tb_fail($sformatf(
              "%s: gates %02h in cycle 2 after a step past %0d entries, the state in force is %02h",
              label,
              gcl_samples[first].gates,
              k + 9 * int'(skip_cycles),
              in_force
              ));
    allowed.push_back(in_force);
    foreach (gcl_samples[i]) begin
      if (gcl_samples[i].cycle < step.cycle || gcl_samples[i].cycle > from_cycle + GclTimingLimit)
        continue;
      if (!gcl_state_in(gcl_samples[i].gates, allowed))
        tb_fail($sformatf(
                "%s: gates %02h in cycle %0d, neither passed nor in force",
                label,
                gcl_samples[i].gates,
                gcl_samples[i].cycle - step.cycle
                ));
    end
  end
  foreach (gcl_samples[i]) begin
    if (gcl_samples[i].cycle >= from_cycle && gcl_samples[i].gates === in_force) begin
      shown = int'(gcl_samples[i].cycle) - int'(from_cycle);
      break;
    end
  end

  // The entries after it at their times
  gcl_wait_until(now_ns() + 8 * GclLadderEntryNs);
  gcl_check_timing(label, gcl_samples[first].ns + 1, now_ns());
  $display("gcl: %s: time %0d to %0d, gates %02h first in cycle %0d%s", label, step.before_ns,
           step.after_ns, in_force, shown, restart ? " after the restart's first change" : "");
endtask

// Steps that pass 1 to 7 queued entries, and with a raised threshold whole
// cycles more, or a restart whose entry in force is superseded at its apply
task automatic gcl_test_step_ladder(input string mode);
  int unsigned latency;
  int unsigned threshold;
  int unsigned skips[$];
  int worst;
  int shown;

  if (!$value$plusargs("LATENCY=%d", latency)) latency = 0;
  gcl_ladder_setup(latency);
  if ($value$plusargs("THRESHOLD=%d", threshold)) apb_write(RegStepThreshold, threshold);
  worst = 0;
  case (mode)
    "near": begin
      for (int k = 1; k <= 7; k++) begin
        gcl_ladder_trial(k, 0, 1'b0, shown);
        if (shown > worst || shown < 0) worst = (shown < 0) ? 99 : shown;
      end
    end
    "far": begin
      skips = '{1, 3};
      foreach (skips[i]) begin
        for (int k = 2; k <= 7; k += 2) begin
          gcl_ladder_trial(k, skips[i], 1'b0, shown);
          if (shown > worst || shown < 0) worst = (shown < 0) ? 99 : shown;
        end
      end
    end
    default: begin
      for (int k = 1; k <= 4; k++) begin
        gcl_ladder_trial(k, 1, 1'b1, shown);
        if (shown > worst || shown < 0) worst = (shown < 0) ? 99 : shown;
      end
    end
  endcase
  gcl_recording = 1'b0;
  measure($sformatf("step_ladder_%s_cycles", mode), worst, GclTimingLimit);
endtask

// Steps past many entries

localparam int unsigned GclDeepEntries = 28;
localparam longint GclDeepCycleNs = 6000;
localparam longint GclDeepLeadNs = 12;
localparam longint GclDeepLandNs = 20;
localparam longint GclDeepAheadNs = 3000;
localparam int unsigned GclDeepWatchCycles = 64;
localparam longint GclWideCycleNs = 23_556;
localparam longint GclWideLeadNs = 60;

longint unsigned gcl_open_max[int unsigned];

// Largest open time of any class at every falling edge, started with the
// gate sampler and stopped with it. No port shows the open times, so we
// read them from the port's gate view.
task automatic gcl_open_sample_start();
  int unsigned id;
  gcl_open_max.delete();
  id = gcl_sampler_id;
  fork
    forever begin
      longint unsigned largest;
      @(negedge clk);
      if (!gcl_sampling || id != gcl_sampler_id) break;
      largest = 0;
`ifdef OMP_GATE_PROBE
      for (int c = 0; c < NumClasses; c++) begin
        if ($isunknown(u_dut.gate_view.open_ns[c])) largest = 64'hFFFF_FFFF;
        else if (longint'(u_dut.gate_view.open_ns[c]) > largest)
          largest = longint'(u_dut.gate_view.open_ns[c]);
      end
`else
      tb_fail("the gate view probe u_dut.gate_view is not compiled in (OMP_GATE_PROBE)");
      break;
`endif
      gcl_open_max[cycle] = largest;
    end
  join_none
endtask

// Entries of MinIntervalNs with gates 0x01 to 0x1C, then all open to the
// cycle end
function automatic void gcl_list_deep(output gcl_entry_t main_list[$]);
  for (int i = 0; i < GclDeepEntries; i++)
    main_list.push_back(omp_ref_pkg::set_gates(8'(i + 1), 64'(MinIntervalNs)));
  main_list.push_back(omp_ref_pkg::set_gates(
      8'hFF, 64'(GclDeepCycleNs - longint'(GclDeepEntries * MinIntervalNs))));
endfunction

function automatic void gcl_list_wide(output gcl_entry_t main_list[$]);
  main_list = '{
      omp_ref_pkg::set_gates(8'h74, 4000),
      omp_ref_pkg::set_gates(8'h00, 3000),
      omp_ref_pkg::set_gates(8'hFF, 5000),
      omp_ref_pkg::set_gates(8'hFF, 5556),
      omp_ref_pkg::set_gates(8'h00, 6000)
  };
endfunction

task automatic gcl_deep_setup(input gcl_entry_t main_list[$], input longint cycle_ns,
                              input int unsigned latency, output longint base_ns);
  gcl_entry_t subs[16][$];
  set_time(GclStepEpochNs);
  gcl_setup(gcl_speed, latency, 8'hFF);
  gcl_empty_subs(subs);
  gcl_load(main_list, subs, cycle_ns, 0);
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), base_ns);
  gcl_wait_until(base_ns + cycle_ns);
endtask

// First cycle start at or after t_ns of schedule time
function automatic longint gcl_cycle_start_after(input longint base_ns, input longint cycle_ns,
                                                 input longint t_ns);
  return base_ns + ((t_ns - base_ns + cycle_ns - 1) / cycle_ns) * cycle_ns;
endfunction

// One step from lead_ns before the wire time of the entry due at due_ns,
// jump_ns forward. From cycle 0 the gates may show the state before the step
// and then the state in force, which must stand from cycle 2 on, and every
// open time reads 0 from cycle 2 until it stands. A passed entry never shows.
// Returns the cycles in which the state in force first showed and from which
// it stood, -1 for never. passed is the number of gate changes the step must
// pass, or -1 to leave it unchecked.
task automatic gcl_deep_trial(input string label, input longint due_ns, input longint lead_ns,
                              input longint jump_ns, input int passed,
                              input logic [7:0] expected, input longint run_ns,
                              output int first, output int stood);
  longint times[$];
  bit [7:0] states[$];
  longint latency;
  int unsigned last_old;
  int unsigned strays;
  int unsigned open_cycles;
  int open_first;
  int last_offset;
  int open_until;
  logic [7:0] run_gates[$];
  int run_from[$];
  int run_to[$];
  string seen;
  gcl_step_t step;
  logic [7:0] previous;
  logic [7:0] in_force;

  latency = longint'(gcl_latency);
  first = -1;
  stood = -1;

  // Step
  @(negedge clk);
  last_old = cycle + gcl_cycles_until(due_ns - latency - lead_ns) - 1;
  while (cycle + 4 < last_old) @(negedge clk);
  gcl_sample_start();
  gcl_open_sample_start();
  while (cycle < last_old) @(negedge clk);
  gcl_changes.delete();
  gcl_step_now(jump_ns);
  step = gcl_steps[$];
  wait_cycles(GclDeepWatchCycles);
  gcl_sampling = 1'b0;

  // Schedule around the step
  previous = gcl_ref.gates_at(step.before_ns + latency);
  in_force = gcl_ref.gates_at(step.after_ns + latency);
  gcl_ref.changes_between(step.before_ns + latency, step.after_ns + latency, times, states);
  if (passed >= 0 && times.size() != passed)
    tb_fail($sformatf("%s: the step passed %0d gate changes, not %0d", label, times.size(),
                      passed));
  if (in_force !== expected)
    tb_fail($sformatf("%s: the step landed in %02h, not %02h", label, in_force, expected));

  // Runs of equal gates from cycle 0
  last_offset = -1;
  foreach (gcl_samples[i]) begin
    int offset;
    if (gcl_samples[i].cycle < step.cycle) continue;
    offset = int'(gcl_samples[i].cycle) - int'(step.cycle);
    last_offset = offset;
    if (run_gates.size() == 0 || gcl_samples[i].gates !== run_gates[$]) begin
      run_gates.push_back(gcl_samples[i].gates);
      run_from.push_back(offset);
      run_to.push_back(offset);
    end else begin
      run_to[$] = offset;
    end
  end

  // State before, then the state in force for good
  strays = 0;
  seen = "";
  foreach (run_gates[r]) begin
    seen = {seen, $sformatf(" %02h@%0d", run_gates[r], run_from[r])};
    if (run_gates[r] === in_force) begin
      if (first < 0) first = run_from[r];
      continue;
    end
    if (run_gates[r] === previous && first < 0) continue;
    if (strays++ >= 8) continue;
    if (run_gates[r] === previous)
      tb_fail($sformatf("%s: gates %02h in cycles %0d to %0d, after the state in force (%02h) had shown",
                        label, previous, run_from[r], run_to[r], in_force));
    else
      tb_fail($sformatf(
              "%s: gates %02h in cycles %0d to %0d, neither the state before the step (%02h) nor the one in force (%02h)",
              label,
              run_gates[r],
              run_from[r],
              run_to[r],
              previous,
              in_force
              ));
  end
  if (run_gates.size() > 0 && run_gates[$] === in_force) stood = run_from[$];
  if (stood < 0)
    tb_fail($sformatf("%s: gates %02h not standing by cycle %0d", label, in_force, last_offset));
  else if (stood > int'(GclTimingLimit))
    tb_fail($sformatf("%s: gates %02h standing from cycle %0d after a step past %0d gate changes",
                      label, in_force, stood, times.size()));

  // Open times from cycle 2 until the state in force stands
  open_cycles = 0;
  open_first = -1;
  open_until = (stood < 0) ? last_offset + 1 : stood;
  for (int offset = int'(GclTimingLimit); offset < open_until; offset++) begin
    int unsigned at;
    at = step.cycle + offset;
    if (gcl_open_max.exists(at) && gcl_open_max[at] == 0) continue;
    if (open_first < 0) open_first = offset;
    open_cycles++;
  end
  if (open_cycles > 0)
    tb_fail($sformatf(
            "%s: open time %s in cycle %0d, %0d cycles with an open time before gates %02h stood",
            label,
            gcl_open_max.exists(step.cycle + open_first) ?
                $sformatf("%0d ns", gcl_open_max[step.cycle+open_first]) : "not sampled",
            open_first,
            open_cycles,
            in_force
            ));

  // Schedule after it
  gcl_wait_until(now_ns() + run_ns);
  gcl_check_timing(label, gcl_samples[$].ns + 1, now_ns());
  $display("gcl: %s: time %0d to %0d, %0d gate changes passed, gates %02h first in cycle %0d, standing from cycle %0d, seen%s",
           label, step.before_ns, step.after_ns, times.size(), in_force, first, stood, seen);
endtask

// 28 entries of MinIntervalNs and 0xFF. A step from 12 ns before entry j to
// 20 ns into 0xFF passes 1 to 28 entries. With wide set five entries of 2 to
// 6 us take steps of 25 to 37 us under a raised threshold, past entries that
// the walker had not queued.
task automatic gcl_test_step_ladder_deep(input bit wide);
  gcl_entry_t main_list[$];
  longint offsets[$];
  logic [7:0] landed[$];
  longint base_ns;
  longint start_ns;
  longint jump;
  longint longest;
  int unsigned latency;
  int unsigned threshold;
  int unsigned trials;
  int unsigned on_time;
  int worst;
  int first;
  int stood;
  int late;
  string mode;

  if (!$value$plusargs("LATENCY=%d", latency)) latency = 0;
  mode = wide ? "wide" : "deep";
  worst = 0;
  trials = 0;
  on_time = 0;

  if (!wide) begin
    gcl_list_deep(main_list);
    gcl_deep_setup(main_list, GclDeepCycleNs, latency, base_ns);
    for (int passed = 1; passed <= int'(GclDeepEntries); passed++) begin
      longint due;
      due = (longint'(GclDeepEntries) + 1 - longint'(passed)) * longint'(MinIntervalNs);
      jump = longint'(GclDeepEntries * MinIntervalNs) + GclDeepLandNs - due + GclDeepLeadNs;
      start_ns = gcl_cycle_start_after(base_ns, GclDeepCycleNs,
                                       now_ns() + longint'(latency) + GclDeepAheadNs);
      gcl_deep_trial($sformatf("deep_%s_lat%0d_pass%0d", gcl_speed_text(gcl_speed), latency,
                               passed), start_ns + due, GclDeepLeadNs, jump, passed, 8'hFF,
                     GclDeepCycleNs, first, stood);
      late = (stood < 0) ? 99 : stood;
      if (late > worst) worst = late;
      if (late <= int'(GclTimingLimit)) on_time++;
      trials++;
    end
  end else begin
    // Landings in the cycle after next, in entries 0xFF (second), 0x74, 0x00
    // and 0xFF (first)
    offsets = '{13_484, 2000, 5500, 9500};
    landed = '{8'hFF, 8'h74, 8'h00, 8'hFF};
    longest = 0;
    foreach (offsets[i]) if (GclWideLeadNs + GclWideCycleNs + offsets[i] > longest)
      longest = GclWideLeadNs + GclWideCycleNs + offsets[i];
    if (!$value$plusargs("THRESHOLD=%d", threshold) || longint'(threshold) < longest) begin
      tb_fail($sformatf("step_ladder_wide: needs +THRESHOLD of at least %0d ns", longest));
      return;
    end
    gcl_list_wide(main_list);
    gcl_deep_setup(main_list, GclWideCycleNs, latency, base_ns);
    apb_write(RegStepThreshold, threshold);
    foreach (offsets[i]) begin
      jump = GclWideLeadNs + GclWideCycleNs + offsets[i];
      start_ns = gcl_cycle_start_after(base_ns, GclWideCycleNs,
                                       now_ns() + longint'(latency) + GclDeepAheadNs);
      gcl_deep_trial($sformatf("wide_%s_lat%0d_jump%0d", gcl_speed_text(gcl_speed), latency,
                               jump), start_ns, GclWideLeadNs, jump, -1, landed[i],
                     GclWideCycleNs, first, stood);
      late = (stood < 0) ? 99 : stood;
      if (late > worst) worst = late;
      if (late <= int'(GclTimingLimit)) on_time++;
      trials++;
    end
  end

  gcl_recording = 1'b0;
  $display("gcl: step_ladder_%s: %0d steps, %0d with the state in force standing by cycle %0d, latest from cycle %0d",
           mode, trials, on_time, GclTimingLimit, worst);
  measure($sformatf("step_ladder_%s_cycles", mode), worst, GclTimingLimit);
endtask

// Backward steps shortly before an entry

// One step back by back_ns, placed lead cycles before the first cycle whose
// time plus the egress latency reaches the next entry. The entry must not
// reach tx_gate_state_o before its time on the new time base. It must come
// within two cycles of that time, or of the restart's end when it falls due
// during a restart.
task automatic gcl_back_trial(input int lead, input longint back_ns, input bit restart,
                              output int late);
  longint times[$];
  bit [7:0] states[$];
  longint latency;
  longint due_ns;
  longint next_ns;
  bit [7:0] state_before;
  bit [7:0] state_next;
  int unsigned due_cycle;
  int unsigned restart_end;
  int unsigned limit_cycle;
  int first_due;
  int changed;
  bit early;
  gcl_step_t step;
  string label;

  latency = longint'(gcl_latency);
  label = $sformatf("back_%s_lat%0d_step%0d_lead%0d", gcl_speed_text(gcl_speed), gcl_latency,
                    back_ns, lead);
  late = 0;

  // Next entry at least 3 us ahead on the wire
  gcl_ref.changes_between(now_ns() + latency + 3000, now_ns() + latency + 9000, times, states);
  if (times.size() == 0) begin
    tb_fail($sformatf("%s: no entry ahead", label));
    return;
  end
  due_ns = times[0];
  state_before = gcl_ref.gates_at(due_ns - 1);

  @(negedge clk);
  due_cycle = cycle + gcl_cycles_until(due_ns - latency);
  while (cycle + 5 < due_cycle - lead) @(negedge clk);
  gcl_sample_start();
  while (cycle + 1 < due_cycle - lead) @(negedge clk);
  gcl_step_now(-back_ns);
  step = gcl_steps[$];
  if (restart) begin
    gcl_wait_restart_end(label, restart_end);
    gcl_ref.time_step(step.before_ns + latency, step.after_ns + latency + GclRestartLeadNs);
  end

  // Next entry on the new time base
  gcl_ref.changes_between(step.after_ns + latency, step.after_ns + latency + 9000, times, states);
  if (times.size() == 0) begin
    tb_fail($sformatf("%s: no entry after the step", label));
    gcl_sampling = 1'b0;
    return;
  end
  next_ns = times[0];
  state_next = states[0];
  gcl_wait_until(next_ns - latency + 40);
  wait_cycles(4);
  gcl_sampling = 1'b0;

  // Old state up to the entry's time, then the entry
  first_due = -1;
  changed = -1;
  early = 1'b0;
  foreach (gcl_samples[i]) begin
    bit due;
    due = gcl_samples[i].cycle >= step.cycle && gcl_samples[i].ns + latency >= next_ns;
    if (due && first_due < 0) first_due = i;
    if (gcl_samples[i].gates === state_before) continue;
    changed = i;
    if (first_due < 0) begin
      tb_fail($sformatf(
              "%s: gates %02h in cycle %0d after the step, time %0d, the entry is due at %0d",
              label,
              gcl_samples[i].gates,
              int'(gcl_samples[i].cycle) - int'(step.cycle),
              gcl_samples[i].ns,
              next_ns - latency
              ));
      early = 1'b1;
    end else if (gcl_samples[i].gates !== state_next) begin
      tb_fail($sformatf("%s: gates %02h when the schedule has %02h", label, gcl_samples[i].gates,
                        state_next));
    end
    break;
  end
  if (early) return;
  if (changed < 0 || first_due < 0) begin
    tb_fail($sformatf("%s: gates %02h due at %0d never came", label, state_next, next_ns - latency));
    late = 99;
    return;
  end
  late = int'(gcl_samples[changed].cycle) - int'(gcl_samples[first_due].cycle);
  limit_cycle = gcl_samples[first_due].cycle;
  if (restart && restart_end > limit_cycle) limit_cycle = restart_end;
  if (gcl_samples[changed].cycle > limit_cycle + GclTimingLimit)
    tb_fail($sformatf("%s: gates %02h came %0d cycles after their time %0d", label, state_next,
                      late, next_ns - latency));
  $display("gcl: %s: time %0d to %0d, entry %02h due at %0d in cycle %0d, came in cycle %0d", label,
           step.before_ns, step.after_ns, state_next, next_ns - latency,
           int'(gcl_samples[first_due].cycle) - int'(step.cycle),
           int'(gcl_samples[changed].cycle) - int'(step.cycle));
endtask

// Two entries of 3000 ns. Steps back below the threshold, or far above it,
// from first_lead to eight cycles before an entry falls due.
task automatic gcl_test_step_back(input bit above, input int first_lead, input int last_lead);
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint backs[$];
  longint cct;
  longint from_ns;
  int unsigned latency;
  int worst;
  int late;

  if (!$value$plusargs("LATENCY=%d", latency)) latency = 0;
  set_time(GclStepEpochNs);
  gcl_setup(gcl_speed, latency, 8'hFF);
  gcl_empty_subs(subs);
  main_list = '{omp_ref_pkg::set_gates(8'h0F, 3000), omp_ref_pkg::set_gates(8'hF0, 3000)};
  gcl_load(main_list, subs, 6000, 0);
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 6000);
  gcl_recording = 1'b0;

  if (above) backs = '{300_000, 301_100, 1_250_000};
  else backs = '{200, 450, 700, 900};
  worst = 0;
  foreach (backs[i]) begin
    for (int lead = first_lead; lead <= last_lead; lead++) begin
      gcl_back_trial(lead, backs[i], above, late);
      if (late > worst) worst = late;
    end
  end

  // The schedule runs on undisturbed
  gcl_changes.delete();
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_wait_until(from_ns + 2 * 6000);
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("back_%s_after", gcl_speed_text(gcl_speed)), from_ns, now_ns());
  $display("gcl: step_back: latest entry %0d cycles after its time", worst);
endtask

// Backward steps with frames waiting

// Frames of classes 4 to 7 sent while 0x0F is in force
tb_frame gcl_back_frames[$];

// Tops up each of classes 4 to 7 to per_class frames not yet on the wire
task automatic gcl_back_queue(input longint from_ns, input int unsigned per_class);
  int unsigned waiting[8];
  tb_frame f;
  gcl_wait_until(from_ns);
  for (int c = 0; c < 8; c++) waiting[c] = 0;
  foreach (gcl_back_frames[i]) begin
    if (gcl_seen_index(gcl_back_frames[i].id) < 0) waiting[gcl_back_frames[i].tc]++;
  end
  for (int c = 4; c < 8; c++) begin
    while (waiting[c] < per_class) begin
      gcl_send(c, $urandom_range(200, 60), f);
      gcl_back_frames.push_back(f);
      waiting[c]++;
    end
  end
endtask

// A frame on the wire at a step, or whose start word came by cycle 4 + W, may
// meet its closed gate. Unlike gcl_step_excused we do not ask for the gate to
// have been open before the step, because in the cycle that would have shown
// 0xF0 the old time base opens classes 4 to 7, and a start decided there by
// cycle 2 may rightly have used it.
function automatic bit gcl_back_excused(input wire_frame w);
  foreach (gcl_steps[i]) begin
    if (w.end_cycle < gcl_steps[i].cycle) continue;
    if (w.present_cycle < gcl_steps[i].cycle + gcl_step_fit_cycles(gcl_speed)) return 1'b1;
  end
  return 1'b0;
endfunction

// Every frame sent, judged against the gates on the time base of its start
task automatic gcl_back_judge(input string label, output int unsigned excused_count);
  excused_count = 0;
  foreach (gcl_back_frames[i]) begin
    bit excused;
    int unsigned closed;
    gcl_judge_step_frame(gcl_back_frames[i], label, 1'b1, excused, closed);
    if (!excused) continue;
    excused_count++;
    if (closed != 0)
      $display("gcl: %s: frame %0d of class %0d, %0d words with its gate closed, excused", label,
               gcl_back_frames[i].id, gcl_back_frames[i].tc, closed);
  end
endtask

// One gcl_back_trial aimed at the next 0xF0 entry. The 0x0F entry before it
// lies less than 3 us ahead, so a forked task queues the frames once 0x0F
// stands.
task automatic gcl_back_frame_trial(input int lead, input longint back_ns, input bit restart,
                                    input int unsigned per_class, output int late);
  longint times[$];
  bit [7:0] states[$];
  longint latency;
  longint entry_ns;
  int unsigned waiting;
  gcl_step_t step;
  string label;

  latency = longint'(gcl_latency);
  label = $sformatf("back_frames_%s_lat%0d_step%0d_lead%0d", gcl_speed_text(gcl_speed),
                    gcl_latency, back_ns, lead);
  late = 0;

  // Next 0xF0 entry
  gcl_ref.changes_between(now_ns() + latency + 3200, now_ns() + latency + 15_000, times, states);
  entry_ns = 0;
  foreach (times[i]) if (entry_ns == 0 && states[i] == 8'hF0) entry_ns = times[i];
  if (entry_ns == 0) begin
    tb_fail($sformatf("%s: no 0xF0 entry ahead", label));
    return;
  end
  gcl_wait_until(entry_ns - latency - 5000);
  gcl_ref.changes_between(now_ns() + latency + 3000, now_ns() + latency + 9000, times, states);
  if (times.size() == 0 || times[0] != entry_ns)
    tb_fail($sformatf("%s: the trial would not aim at the 0xF0 entry at %0d", label, entry_ns));

  fork
    gcl_back_queue(entry_ns - latency - 3000 + 100, per_class);
  join_none
  gcl_back_trial(lead, back_ns, restart, late);
  step = gcl_steps[$];

  // Cycle 0 lies lead cycles before the first cycle whose old time reaches
  // the entry
  if (step.before_ns + latency >= entry_ns ||
      (step.after_ns + back_ns + latency >= entry_ns) != (lead == 0))
    tb_fail($sformatf(
            "%s: step from %0d to %0d is not %0d cycles before the entry at %0d",
            label,
            step.before_ns,
            step.after_ns,
            lead,
            entry_ns - latency
            ));

  // Frames taken in time for a decision in cycle 0 and not on the wire before
  waiting = 0;
  foreach (gcl_back_frames[i]) begin
    int index;
    if (!gcl_back_frames[i].accepted ||
        gcl_back_frames[i].last_accept_cycle + GclHeadReadyEdges > step.cycle)
      continue;
    index = gcl_seen_index(gcl_back_frames[i].id);
    if (index < 0 || seen[index].present_cycle >= step.cycle) waiting++;
  end
  if (waiting == 0) tb_fail($sformatf("%s: no frame of classes 4 to 7 waited at the step", label));
  $display("gcl: %s: %0d frames waiting at the step", label, waiting);
endtask

// Two entries of 3000 ns, with frames of classes 4 to 7 waiting while 0x0F
// stands. Each step back comes first in the cycle that would have shown 0xF0
// on the old time base, or one cycle before it.
task automatic gcl_test_step_back_lead0(input bit above);
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint backs[$];
  longint cct;
  longint from_ns;
  int unsigned latency;
  int unsigned per_class;
  int unsigned excused_count;
  int worst;
  int late;
  string label;

  if (!$value$plusargs("LATENCY=%d", latency)) latency = 0;
  set_time(GclStepEpochNs);
  gcl_setup(gcl_speed, latency, 8'hFF);
  gcl_empty_subs(subs);
  main_list = '{omp_ref_pkg::set_gates(8'h0F, 3000), omp_ref_pkg::set_gates(8'hF0, 3000)};
  gcl_load(main_list, subs, 6000, 0);
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  gcl_wait_until(cct + 6000);

  // A whole number of cycles back would leave 0xF0 due in cycle 0 on the new
  // time base too, so the far steps keep clear of it.
  label = $sformatf("back_frames_%s_lat%0d", gcl_speed_text(gcl_speed), latency);
  if (above) backs = '{300_500, 301_100, 1_250_000};
  else backs = '{500, 565, 700, 900};
  per_class = (gcl_speed == Speed10G) ? 2 : 1;
  gcl_back_frames.delete();
  gcl_gate_check_by_test(1'b1);
  worst = 0;
  foreach (backs[i]) begin
    for (int lead = 0; lead <= 1; lead++) begin
      gcl_back_frame_trial(lead, backs[i], above, per_class, late);
      if (late > worst) worst = late;
    end
  end

  // The schedule runs on and the frames drain
  gcl_changes.delete();
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_wait_until(from_ns + 2 * 6000);
  gcl_recording = 1'b0;
  gcl_check_timing({label, "_after"}, from_ns, now_ns());
  wait_all_sent(40_000);
  wait_cycles(64);

  gcl_back_judge(label, excused_count);
  gcl_check_overrun(label);
  gcl_gate_check_by_test(1'b0);
  $display("gcl: %s: %0d frames, %0d excused by a step, latest 0xF0 %0d cycles after its time",
           label, gcl_back_frames.size(), excused_count, worst);
endtask


task automatic run_gcl_test(input string name, output bit found);
  string stem;
  found = 1'b1;
  stem = gcl_stem(name);
  gcl_speed = gcl_speed_of(name);
  case (stem)
    "gcl_timing_flat": gcl_test_timing("flat");
    "gcl_timing_hier": gcl_test_timing("hier");
    "gcl_timing_hier_cut": gcl_test_timing("hier_cut");
    "gcl_timing_hier_tail": gcl_test_timing("hier_tail");
    "gcl_timing_mill": gcl_test_timing("mill");
    "gcl_walker_rate": gcl_test_walker();
    "gcl_refusals": gcl_test_refusals();
    "gcl_time_step": gcl_test_time_step();
    "gcl_step_wire": gcl_test_step_wire();
    "gcl_refusal_edges": gcl_test_refusal_edges();
    "gcl_cc_future": gcl_test_cc_future();
    "gcl_cc_past": gcl_test_cc_past();
    "gcl_guard_512": gcl_test_guard_dense(512, 20, 1240, 1300, '{1518, 1510, 1511});
    "gcl_guard_64": gcl_test_guard_dense(64, 16, 12_400, 12_470, '{1518, 1510, 1511});
    "gcl_fit_byte": gcl_test_fit_byte();
    "gcl_hold_express": gcl_test_hold_express();
    "gcl_random": gcl_test_random(1'b0);
    "gcl_random_preempt": gcl_test_random(1'b1);
    "gcl_preempt_gate": gcl_test_preempt_gate();
    "gcl_guard_cct": gcl_test_guard_cct();
    "gcl_first_list_guard": gcl_test_first_list_guard();
    "gcl_hold_cct": gcl_test_hold_cct();
    "gcl_always_open": gcl_test_always_open();
    "gcl_restart_refused": gcl_test_restart_refused();
    "gcl_step_pass": gcl_test_step_pass();
    "gcl_step_pass_lat": gcl_test_step_pass();
    "gcl_step_fit": gcl_test_step_fit();
    "gcl_step_random": gcl_test_step_random(1'b0);
    "gcl_step_replay": gcl_test_step_random(1'b1);
    "gcl_step_ladder": gcl_test_step_ladder("near");
    "gcl_step_ladder_lat": gcl_test_step_ladder("near");
    "gcl_step_ladder_far": gcl_test_step_ladder("far");
    "gcl_step_ladder_restart": gcl_test_step_ladder("restart");
    "gcl_step_ladder_deep", "gcl_step_ladder_wide": gcl_test_step_ladder_deep(stem == "gcl_step_ladder_wide");
    "gcl_step_back": gcl_test_step_back(1'b0, 2, 8);
    "gcl_step_back_lat": gcl_test_step_back(1'b0, 2, 8);
    "gcl_step_back_far": gcl_test_step_back(1'b1, 2, 8);
    "gcl_step_back_lead1": gcl_test_step_back(1'b0, 1, 1);
    "gcl_step_back_lead1_far": gcl_test_step_back(1'b1, 1, 1);
    "gcl_step_back_lead0", "gcl_step_back_lead0_lat", "gcl_step_back_lead0_far":
      gcl_test_step_back_lead0(stem == "gcl_step_back_lead0_far");
    default: found = 1'b0;
  endcase
endtask
