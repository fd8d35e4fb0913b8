// Unit test of the stream gates against a model of the gate lists in PTP time
module tb_stream_gate;
  import omp_pkg::*;

  localparam realtime ClockPeriod = 1.876ns;
  localparam longint ClockPs = 1876;
  localparam int unsigned NumGates = OmpDefaultCfg.num_stream_gates;
  localparam int unsigned Depth = OmpDefaultCfg.stream_gate_depth;
  localparam longint Billion = 1_000_000_000;
  localparam longint MinIv = SgMinIntervalNs;
  localparam longint Margin = ConfigChangeMarginNs;
  localparam int unsigned WatchdogCycles = 800_000;
  localparam int unsigned TblTimeout = 2_000;
  // Delays of a counter clear behind a refused ConfigChange, in cycles
  localparam int unsigned ClearSweep = 100;
  // Cycles after a time step in which a running instance may still answer
  // from before the step: every instance restarts through the calculator
  // one after another
  localparam int unsigned StepQuietCycles = 9_000;
  // The updater applies events this far ahead at most, with its round
  localparam longint ApplyAheadNs = 80;
  localparam longint LookbackNs = 600;
  // A restarted instance first applies the entry in force when its own
  // restart began, which lies at most this far back
  localparam longint RestartLagNs = 1500;
  // A step of this many seconds puts every base more than 2^64 ns away, past
  // what the calculator takes
  localparam longint FarSec = 64'd20_000_000_000;
  // Release of a held instance after a step, from the specification: 12
  // cycles from the step at the port, less the 3 of its detection, then one
  // restart after another of 110 cycles and 6 for each list entry, and 88
  // for each calculation of the other port
  localparam longint HoldStartCycles = 9;
  localparam longint HoldRestartCycles = 110;
  localparam longint HoldEntryCycles = 6;
  localparam longint HoldCalcCycles = 88;
  // StIdle of the configuration sequencer, by value: Verilator stops with an
  // internal fault on the enum constant named through the hierarchy
  localparam logic [4:0] ConfigIdle = 5'd0;

  // Register words of instance g, byte offsets
  localparam int unsigned OffCtrl = 'h00;
  localparam int unsigned OffChange = 'h04;
  localparam int unsigned OffLen = 'h08;
  localparam int unsigned OffCycle = 'h0C;
  localparam int unsigned OffExt = 'h10;
  localparam int unsigned OffBaseNs = 'h14;
  localparam int unsigned OffBaseLo = 'h18;
  localparam int unsigned OffBaseHi = 'h1C;
  localparam int unsigned OffStatus = 'h20;
  localparam int unsigned OffOperLen = 'h24;
  localparam int unsigned OffCctNs = 'h3C;
  localparam int unsigned OffCctLo = 'h40;
  localparam int unsigned OffCctHi = 'h44;
  localparam int unsigned OffErrors = 'h48;
  localparam int unsigned RegWords = 19;

  logic                            clk;
  logic                            rst_n;
  omp_time_t                       ptp_time;
  logic                            time_step;
  omp_sg_lookup_t                  lookup;
  omp_sg_result_t                  result;
  omp_cc_req_t    [NumCcPorts-1:0] cc_req;
  omp_cc_rsp_t    [NumCcPorts-1:0] cc_rsp;
  omp_tbl_req_t                    tbl_req;
  omp_tbl_rsp_t                    tbl_rsp;
  omp_sg_evt_t                     evt;

  omp_stream_gate u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ptp_time_i (ptp_time),
      .time_step_i(time_step),
      .lookup_i   (lookup),
      .result_o   (result),
      .cc_req_o   (cc_req[1]),
      .cc_rsp_i   (cc_rsp[1]),
      .tbl_req_i  (tbl_req),
      .tbl_rsp_o  (tbl_rsp),
      .evt_o      (evt)
  );

  omp_cfg_change u_calc (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (cc_req),
      .rsp_o (cc_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Time base: 1.876 ns a cycle from an offset that a step moves
  longint base_ns;
  longint elapsed_ps;
  longint now_ns;
  longint cycle_count;

  function automatic omp_time_t to_time(longint ns);
    omp_time_t t;
    t.sec = 48'(ns / Billion);
    t.ns  = 32'(ns % Billion);
    return t;
  endfunction

  function automatic longint from_time(omp_time_t t);
    return longint'(t.sec) * Billion + longint'(t.ns);
  endfunction

  // The design's time runs far_sec seconds ahead of the model's, which lets
  // a step go further than a nanosecond count can hold
  longint far_sec;

  function automatic omp_time_t to_dut(longint ns, longint seconds);
    omp_time_t t;
    t = to_time(ns);
    t.sec = t.sec + 48'(seconds);
    return t;
  endfunction

  always @(posedge clk) begin
    elapsed_ps  <= elapsed_ps + ClockPs;
    cycle_count <= cycle_count + 1;
  end

  assign now_ns   = base_ns + elapsed_ps / 1000;
  assign ptp_time = to_dut(now_ns, far_sec);

  // Watchdog
  int unsigned errors;
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Model of every instance
  typedef struct {
    longint   cct;
    int       len;
    longint   cycle;
    longint   ext;
    longint   base;
    longint   base_far;     // seconds the base lies ahead in the design's time
    bit       stop;         // a restart stopped the list, admin state from cct
    longint   pend_at;      // old cycle starts before this ran
    longint   amb_from;     // from here to the CCT the old list may or may not skip
    bit [4:0] gate[Depth];
    longint   iv[Depth];
  } epoch_t;

  typedef struct {
    bit       enable;
    bit [4:0] gate;              // open, ipv_valid, ipv
    bit       cir_enable;
    int       len;
    longint   cycle;
    longint   ext;
    longint   base;
    longint   base_far;
    bit [4:0] list_gate[Depth];
    longint   list_iv[Depth];
    bit       cir;
    int       refusals;
  } admin_t;

  admin_t adm         [NumGates];
  epoch_t epochs      [NumGates] [$];
  longint request_time[NumGates];
  int     extended;
  bit     requested   [NumGates];
  // SG_CCT shows the latest change that became pending, also one that a
  // refused replacement dropped
  longint cct_reg     [NumGates];
  longint cct_far     [NumGates];
  // Arrivals whose state a replacement made undefined in the model
  longint amb_lo      [NumGates] [$];
  longint amb_hi      [NumGates] [$];

  // State in force at t and the time that state's segment began
  function automatic void model_at(int g, longint t, output bit [4:0] state, output longint start);
    int e;
    longint s, skip_from, off, cyc;
    int k0, j;
    state = adm[g].gate;
    start = -(longint'(1) << 60);
    if (!adm[g].enable) return;
    e = -1;
    for (int i = 0; i < epochs[g].size(); i++) begin
      if (epochs[g][i].cct <= t) e = i;
    end
    if (e < 0) return;
    start = epochs[g][e].cct;
    if (epochs[g][e].len == 0 || epochs[g][e].stop) return;
    cyc = epochs[g][e].cycle;
    s   = epochs[g][e].cct + ((t - epochs[g][e].cct) / cyc) * cyc;
    off = t - s;
    if (e + 1 < epochs[g].size() && !epochs[g][e+1].stop) begin
      // Old cycle starts within the extension before the next CCT are skipped
      skip_from = epochs[g][e+1].cct - epochs[g][e].ext;
      if (skip_from < epochs[g][e+1].pend_at) skip_from = epochs[g][e+1].pend_at;
      k0 = int'((skip_from - epochs[g][e].cct + cyc - 1) / cyc);
      if (k0 < 1) k0 = 1;
      if (s >= epochs[g][e].cct + longint'(k0) * cyc) begin
        s   = epochs[g][e].cct + longint'(k0 - 1) * cyc;
        off = t - s;
        if (off >= cyc) off = cyc - 1;
      end
    end
    j = 0;
    begin
      longint sum;
      sum = 0;
      for (int i = 0; i < epochs[g][e].len; i++) begin
        if (sum <= off) begin
          j = i;
          start = s + sum;
        end
        sum += epochs[g][e].iv[i];
      end
    end
    state = epochs[g][e].gate[j];
    if (start < epochs[g][e].cct) start = epochs[g][e].cct;
  endfunction

  // Model and design state of one instance, for a failure
  task automatic dump(int g);
    $display("admin %05b enable %0b ext %0d", adm[g].gate, adm[g].enable, adm[g].ext);
    for (int k = 0; k < epochs[g].size(); k++) begin
      $display("epoch %0d: cct %0d base %0d len %0d cycle %0d ext %0d stop %0b", k,
               epochs[g][k].cct, epochs[g][k].base, epochs[g][k].len, epochs[g][k].cycle,
               epochs[g][k].ext, epochs[g][k].stop);
      for (int j = 0; j < epochs[g][k].len; j++)
      $display("   %05b %0d", epochs[g][k].gate[j], epochs[g][k].iv[j]);
    end
    $display("design: run %0b pend %0b len %0d cur %05b prev %05b eff %0d", u_dut.inst[g].run,
             u_dut.inst[g].pend, u_dut.inst[g].oper.len, u_dut.inst[g].cur, u_dut.inst[g].prev,
             from_time(u_dut.inst[g].eff));
  endtask

  function automatic bit ambiguous(int g, longint t);
    for (int i = 1; i < epochs[g].size(); i++) begin
      if (t >= epochs[g][i].amb_from && t < epochs[g][i].cct) return 1;
    end
    for (int i = 0; i < amb_lo[g].size(); i++) begin
      if (t >= amb_lo[g][i] && t < amb_hi[g][i]) return 1;
    end
    return 0;
  endfunction

  // Table access
  // An aligned access starts in the current cycle, the caller being at a
  // falling edge
  task automatic tbl(input bit write, input int unsigned byte_addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error, input bit aligned = 0);
    int unsigned waited;
    if (!aligned) @(negedge clk);
    tbl_req.valid = 1'b1;
    tbl_req.write = write;
    tbl_req.addr = 14'(byte_addr >> 2);
    tbl_req.wdata = wdata;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > TblTimeout) $fatal(1, "table access at 0x%04x got no ready", byte_addr);
    end while (!tbl_rsp.ready);
    rdata = tbl_rsp.rdata;
    error = tbl_rsp.error;
    // Valid stays up through the edge that takes the ready
    @(negedge clk);
    tbl_req = '0;
  endtask

  task automatic wr(int unsigned byte_addr, logic [31:0] data);
    logic [31:0] rd;
    bit err;
    tbl(1'b1, byte_addr, data, rd, err);
    if (err) fail($sformatf("write to 0x%04x answered error", byte_addr));
  endtask

  task automatic rd(int unsigned byte_addr, output logic [31:0] data);
    bit err;
    tbl(1'b0, byte_addr, '0, data, err);
    if (err) fail($sformatf("read of 0x%04x answered error", byte_addr));
  endtask

  task automatic expect_rd(int unsigned byte_addr, logic [31:0] want, string what);
    logic [31:0] got;
    rd(byte_addr, got);
    if (got !== want)
      fail($sformatf("%s at 0x%04x: read 0x%08x, want 0x%08x", what, byte_addr, got, want));
  endtask

  function automatic int unsigned reg_addr(int g, int unsigned off);
    return 'h80 * g + off;
  endfunction

  function automatic int unsigned admin_entry(int g, int j, int w);
    return 'h800 + 'h80 * g + 8 * j + 4 * w;
  endfunction

  function automatic int unsigned oper_entry(int g, int j, int w);
    return 'h1000 + 'h80 * g + 8 * j + 4 * w;
  endfunction

  function automatic logic [31:0] gate_bits(bit [4:0] gate);
    return {24'b0, gate[3], gate[2:0], 3'b0, gate[4]};
  endfunction

  function automatic logic [31:0] ctrl_word(int g);
    return {
      23'b0,
      adm[g].cir_enable,
      adm[g].gate[3],
      adm[g].gate[2:0],
      2'b0,
      adm[g].gate[4],
      adm[g].enable
    };
  endfunction

  // Lookups: random gates and arrivals, many next to a change
  bit     lookups_on;
  longint quiet_until;
  int     checked;
  int     unchecked;
  int     near_change;
  int     closed_seen;
  typedef struct {
    bit       check;
    int       alts;          // answers allowed during a restart, when above 0
    bit [4:0] alt[16];
    int       gate;
    bit [4:0] state;
    longint   arrival;
    longint   issued;
  } expect_t;
  expect_t pending_q[$];
  bit issued_q[2];
  int unchecked_request;
  int unchecked_restart;
  int restart_checked;

  // Restart after a step: the segments an instance can hold while it is
  // stopped, [0] being the state before the first of them
  localparam int unsigned MaxSnaps = 4;
  longint   step_new_ns;
  bit       in_restart[NumGates];
  bit       snap_ok   [NumGates];
  int       snap_count[NumGates];
  bit [4:0] snap_state[NumGates] [MaxSnaps];
  longint   snap_start[NumGates] [MaxSnaps];

  // Nothing of a request shows before its CCT less the running extension
  function automatic bit request_settled(int g, longint upto);
    longint ext;
    ext = (epochs[g].size() > 0) ? epochs[g][$].ext : 0;
    return upto < request_time[g] + Margin - 100 - ext;
  endfunction

  function automatic bit answer_is(bit [4:0] want, bit open, bit ipv_valid, bit [2:0] ipv);
    return open === want[4] && ipv_valid === want[3] && (!want[3] || ipv === want[2:0]);
  endfunction

  // The next segment after the one in force at t, up to limit
  function automatic bit next_segment(int g, longint t, longint limit, output bit [4:0] state,
                                      output longint start);
    bit [4:0] first_state;
    longint first_start;
    model_at(g, t, first_state, first_start);
    for (longint u = t + 100; u <= limit; u += 100) begin
      model_at(g, u, state, start);
      if (start != first_start) return 1;
    end
    return 0;
  endfunction

  // Answers of a stopped instance, and of one restarted on the new time base
  task automatic restart_answers(int g, longint arrival, inout expect_t x);
    bit [4:0] state, now_state, before_state;
    longint start, now_start, before_start;
    x.alts = 0;
    for (int k = 1; k < snap_count[g]; k++) begin
      x.alt[x.alts++] = (arrival >= snap_start[g][k]) ? snap_state[g][k] : snap_state[g][k-1];
      x.alt[x.alts++] = snap_state[g][k];
    end
    model_at(g, arrival, state, start);
    model_at(g, now_ns + ApplyAheadNs, now_state, now_start);
    model_at(g, now_start - 1, before_state, before_start);
    if (arrival >= before_start && !ambiguous(g, arrival)) x.alt[x.alts++] = state;
    // Restarted on an entry that has ended since
    begin
      longint from;
      from = (now_ns - RestartLagNs > step_new_ns) ? now_ns - RestartLagNs : step_new_ns;
      model_at(g, from, state, start);
      while (x.alts < $size(x.alt) && arrival >= start) begin
        x.alt[x.alts++] = state;
        if (!next_segment(g, start > from ? start : from, now_ns + ApplyAheadNs, state, start))
          break;
      end
    end
  endtask

  task automatic take_snapshots(longint old_ns, longint new_ns);
    bit [4:0] state;
    bit forward;
    longint start, reach, latest;
    forward = new_ns > old_ns;
    step_new_ns = new_ns;
    latest = forward ? new_ns : old_ns;
    for (int g = 0; g < NumGates; g++) begin
      // A pending change is held through the restart as well
      in_restart[g] = adm[g].enable && (epochs[g].size() > 0 || requested[g]);
      snap_ok[g] = !requested[g] && !ambiguous(g, old_ns) && !ambiguous(g, old_ns + ApplyAheadNs);
      model_at(g, old_ns, state, start);
      snap_state[g][1] = state;
      snap_start[g][1] = start;
      model_at(g, start - 1, state, start);
      snap_state[g][0] = state;
      snap_count[g] = 2;
      // Applied before the step, or once after a forward one
      reach = latest + ApplyAheadNs;
      for (int k = 2; k < MaxSnaps; k++) begin
        if (!next_segment(g, snap_start[g][k-1] > old_ns ? snap_start[g][k-1] : old_ns, reach,
                          state, start))
          break;
        if (!(k == 2 || (forward && snap_start[g][k-1] <= old_ns + ApplyAheadNs))) break;
        snap_state[g][k] = state;
        snap_start[g][k] = start;
        snap_count[g]++;
        if (!forward) break;
      end
    end
  endtask

  task automatic issue_lookup();
    int g;
    longint arrival, s1, s0, dummy;
    bit [4:0] state, dummy_state;
    expect_t x;
    g = $urandom_range(NumGates - 1);
    arrival = now_ns - longint'($urandom_range(int'(LookbackNs)));
    if ($urandom_range(2) == 0) begin
      // Next to the latest change
      model_at(g, now_ns, dummy_state, s1);
      if (s1 > now_ns - LookbackNs) begin
        arrival = s1 + longint'($urandom_range(8)) - 4;
        if (arrival > now_ns) arrival = now_ns;
        near_change++;
      end
    end
    model_at(g, arrival, state, dummy);
    // Exact when at most one change lies between the arrival and the
    // furthest point the updater may have applied
    model_at(g, now_ns + ApplyAheadNs, dummy_state, s1);
    model_at(g, s1 - 1, dummy_state, s0);
    x.gate = g;
    x.arrival = arrival;
    x.issued = now_ns;
    // A change the model has not collected yet can already skip an old
    // cycle start through the extension
    x.check = (arrival >= s0) && !ambiguous(g, arrival)
        && (!requested[g] || request_settled(g, now_ns + ApplyAheadNs));
    x.alts = 0;
    if (cycle_count < quiet_until && in_restart[g]) begin
      x.check = x.check && snap_ok[g];
      if (x.check) restart_answers(g, arrival, x);
    end
    x.state = state;
    lookup.valid = 1'b1;
    lookup.gate = 4'(g);
    lookup.arrival = to_dut(arrival, far_sec);
    pending_q.push_back(x);
  endtask

  always @(negedge clk) begin
    expect_t x;
    bit [4:0] want;
    lookup = '0;
    if (!rst_n) begin
      pending_q.delete();
      issued_q = '{default: 1'b0};
    end else begin
      if (result.valid) begin
        if (pending_q.size() == 0) begin
          fail("result without lookup");
        end else begin
          x = pending_q.pop_front();
          want = x.state;
          if (adm[x.gate].cir) want[4] = 1'b0;
          if (x.check && x.alts > 0) begin
            bit hit;
            checked++;
            restart_checked++;
            hit = 0;
            for (int k = 0; k < x.alts; k++) begin
              want = x.alt[k];
              if (adm[x.gate].cir) want[4] = 1'b0;
              if (answer_is(want, result.open, result.ipv_valid, result.ipv)) hit = 1;
            end
            if (!hit) begin
              fail($sformatf("gate %0d arrival %0d at %0d in a restart: open %0b ipv %0b/%0d",
                             x.gate, x.arrival, x.issued, result.open, result.ipv_valid,
                             result.ipv));
              for (int k = 0; k < x.alts; k++) $display("   allowed %05b", x.alt[k]);
              if (errors == 1) dump(x.gate);
            end
            if (!result.open && adm[x.gate].cir_enable) adm[x.gate].cir = 1'b1;
          end else if (x.check) begin
            checked++;
            if (!answer_is(want, result.open, result.ipv_valid, result.ipv)) begin
              fail($sformatf(
                   "gate %0d arrival %0d at %0d: open %0b ipv %0b/%0d, model %0b %0b/%0d",
                   x.gate,
                   x.arrival,
                   x.issued,
                   result.open,
                   result.ipv_valid,
                   result.ipv,
                   want[4],
                   want[3],
                   want[2:0]
                   ));
              if (errors == 1) dump(x.gate);
            end
            if (!want[4] && adm[x.gate].cir_enable) adm[x.gate].cir = 1'b1;
          end else begin
            unchecked++;
            if (requested[x.gate]) unchecked_request++;
            if (in_restart[x.gate] && cycle_count < quiet_until) unchecked_restart++;
            if (!result.open && adm[x.gate].cir_enable) adm[x.gate].cir = 1'b1;
          end
          if (!result.open) closed_seen++;
        end
      end
      if (issued_q[1] != result.valid) fail("lookup latency is not two cycles");
      issued_q[1] = issued_q[0];
      issued_q[0] = 1'b0;
      if (lookups_on && $urandom_range(3) != 0) begin
        issue_lookup();
        issued_q[0] = 1'b1;
      end
    end
  end

  // Second port of the calculator: random gate list engine requests
  bit gcl_noise;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_req[0] <= '0;
    end else if (cc_req[0].valid) begin
      if (cc_rsp[0].ready) cc_req[0] <= '0;
    end else if (gcl_noise && $urandom_range(200) == 0) begin
      cc_req[0].valid    <= 1'b1;
      cc_req[0].restart  <= 1'($urandom_range(1));
      cc_req[0].base     <= to_time(now_ns - longint'($urandom_range(1_000_000)));
      cc_req[0].cycle    <= 32'($urandom_range(1_000_000, 1000));
      cc_req[0].ref_time <= to_time(now_ns + longint'($urandom_range(100_000)));
    end
  end

  // Events, and the edges of the latest refusal and table access. Both
  // flags come from flops, so cycle_count still numbers the edge that raised
  // them, the one that counted the refusal or took the access.
  int changed_events;
  int error_events;
  longint error_cycle;
  longint ready_cycle;
  always @(posedge clk) begin
    if (rst_n && evt.config_changed) changed_events++;
    if (rst_n && evt.config_error) begin
      error_events++;
      error_cycle = cycle_count;
    end
    if (rst_n && tbl_rsp.ready) ready_cycle = cycle_count;
  end

  // Programming
  task automatic write_admin(int g);
    wr(reg_addr(g, OffCtrl), ctrl_word(g));
    wr(reg_addr(g, OffLen), 32'(adm[g].len));
    wr(reg_addr(g, OffCycle), 32'(adm[g].cycle));
    wr(reg_addr(g, OffExt), 32'(adm[g].ext));
    wr(reg_addr(g, OffBaseNs), 32'(adm[g].base % Billion));
    wr(reg_addr(g, OffBaseLo), 32'(adm[g].base / Billion + adm[g].base_far));
    wr(reg_addr(g, OffBaseHi), 32'((adm[g].base / Billion + adm[g].base_far) >> 32));
    for (int j = 0; j < adm[g].len && j < Depth; j++) begin
      wr(admin_entry(g, j, 0), gate_bits(adm[g].list_gate[j]) | 32'hFFFF_FF00);
      wr(admin_entry(g, j, 1), 32'(adm[g].list_iv[j]));
    end
  endtask

  // A random list: short cycles, sometimes cut, extension up to two cycles
  task automatic random_list(int g, bit base_future, bit make_bad, int bad_kind);
    longint sum;
    adm[g].len = $urandom_range(5, 1);
    if ($urandom_range(9) == 0) adm[g].len = Depth;
    if ($urandom_range(11) == 0) adm[g].len = 0;
    sum = 0;
    for (int j = 0; j < adm[g].len; j++) begin
      adm[g].list_gate[j] = 5'($urandom);
      adm[g].list_iv[j]   = longint'($urandom_range(4000, 1000));
      sum += adm[g].list_iv[j];
    end
    adm[g].cycle = (sum == 0) ? 5000 : sum;
    case ($urandom_range(
        2
    ))
      0: adm[g].cycle = sum + longint'($urandom_range(3000));
      1: begin
        // Cut at the cycle end with a piece of at least the minimum
        if (adm[g].len > 1)
          adm[g].cycle = sum - adm[g].list_iv[adm[g].len-1] + MinIv + longint'($urandom_range(
              int'(adm[g].list_iv[adm[g].len-1] - MinIv)
          ));
      end
      default: ;
    endcase
    adm[g].ext = ($urandom_range(1) == 0) ? 0 : longint'($urandom_range(2 * int'(adm[g].cycle)));
    adm[g].base_far = 0;
    if (base_future) adm[g].base = now_ns + Margin + longint'($urandom_range(40_000, 25_000));
    else adm[g].base = now_ns - longint'($urandom_range(20_000_000, 2_000));
    if (make_bad) begin
      if (adm[g].len == 0) adm[g].len = 1;
      case (bad_kind)
        0: adm[g].list_iv[$urandom_range(adm[g].len-1)] = MinIv - 1;
        1: adm[g].cycle = MinIv - 1;
        default: begin
          // A piece below the minimum at the cycle end
          adm[g].len = 2;
          adm[g].list_iv[0] = 2000;
          adm[g].list_iv[1] = 2000;
          adm[g].cycle = 2500;
        end
      endcase
    end
  endtask

  function automatic bit list_ok(int g);
    longint sum;
    if (adm[g].len > Depth || adm[g].cycle < MinIv) return 0;
    sum = 0;
    for (int j = 0; j < adm[g].len; j++) begin
      if (adm[g].list_iv[j] < MinIv) return 0;
      if (sum < adm[g].cycle && sum + adm[g].list_iv[j] > adm[g].cycle
          && adm[g].cycle - sum < MinIv)
        return 0;
      sum += adm[g].list_iv[j];
    end
    return 1;
  endfunction


  task automatic request_change(int g);
    request_time[g] = now_ns;
    requested[g]    = 1'b1;
    wr(reg_addr(g, OffChange), 32'h1);
  endtask

  // After the sequencer has had time: the CCT read back must be the
  // calculator's answer for a request time between the write and now
  task automatic collect_changes();
    logic [31:0] ns, lo, hi, status, errs;
    longint cct, ref_lo, ref_hi;
    epoch_t ep;
    for (int g = 0; g < NumGates; g++) begin
      if (!requested[g]) continue;
      rd(reg_addr(g, OffErrors), errs);
      if (!list_ok(g)) begin
        requested[g] = 1'b0;
        adm[g].refusals++;
        if (errs != 32'(adm[g].refusals))
          fail($sformatf("gate %0d: %0d refusals counted, want %0d", g, errs, adm[g].refusals));
        continue;
      end
      if (errs != 32'(adm[g].refusals)) fail($sformatf("gate %0d: good change refused", g));
      rd(reg_addr(g, OffStatus), status);
      if (!status[0]) fail($sformatf("gate %0d: no CONFIG_PENDING", g));
      rd(reg_addr(g, OffCctNs), ns);
      rd(reg_addr(g, OffCctLo), lo);
      rd(reg_addr(g, OffCctHi), hi);
      cct = longint'({hi[15:0], lo}) * Billion + longint'(ns);
      ref_lo = request_time[g] + Margin - 20;
      ref_hi = now_ns + Margin;
      if (adm[g].base >= ref_hi) begin
        if (cct != adm[g].base)
          fail($sformatf("gate %0d: CCT %0d, want base %0d", g, cct, adm[g].base));
      end else if (cct < ref_lo || cct >= ref_hi + adm[g].cycle
                   || (cct - adm[g].base) % adm[g].cycle != 0) begin
        if (!(adm[g].base >= ref_lo && cct == adm[g].base))
          fail($sformatf(
               "gate %0d: CCT %0d is no cycle start of base %0d cycle %0d after %0d",
               g,
               cct,
               adm[g].base,
               adm[g].cycle,
               ref_lo
               ));
      end
      ep.cct = cct;
      ep.len = adm[g].len;
      ep.cycle = adm[g].cycle;
      ep.ext = adm[g].ext;
      ep.base = adm[g].base;
      // The change became pending between the request and now. An old cycle
      // start in that time and in the extension window may run or be skipped.
      ep.pend_at = now_ns + 100;
      ep.amb_from = longint'(1) << 62;
      ep.base_far = 0;
      ep.stop = 0;
      if (epochs[g].size() > 0 && epochs[g][$].len > 0 && !epochs[g][$].stop) begin
        longint lo, first;
        lo = cct - epochs[g][$].ext;
        if (lo < request_time[g] - 100) lo = request_time[g] - 100;
        first = epochs[g][$].cct + ((lo - epochs[g][$].cct + epochs[g][$].cycle - 1)
                / epochs[g][$].cycle) * epochs[g][$].cycle;
        if (first < ep.pend_at && first < cct) ep.amb_from = first;
        // An old cycle start that the extension skips for sure
        lo = cct - epochs[g][$].ext;
        if (lo < ep.pend_at) lo = ep.pend_at;
        first = epochs[g][$].cct + ((lo - epochs[g][$].cct + epochs[g][$].cycle - 1)
                / epochs[g][$].cycle) * epochs[g][$].cycle;
        if (first < cct) extended++;
      end
      for (int j = 0; j < Depth; j++) begin
        ep.gate[j] = adm[g].list_gate[j];
        ep.iv[j]   = adm[g].list_iv[j];
      end
      epochs[g].push_back(ep);
      cct_reg[g]   = cct;
      cct_far[g]   = 0;
      requested[g] = 1'b0;
    end
  endtask

  task automatic run_ns(longint ns);
    longint stop_ns;
    stop_ns = now_ns + ns;
    while (now_ns < stop_ns) @(posedge clk);
  endtask

  task automatic wait_idle_changes();
    // Every instance's request: copy, check and calculator, served in turn
    repeat (7000) @(posedge clk);
  endtask

  // Restart length: from the step to the last instance released
  longint step_cycle;
  longint restart_cycles;
  always @(posedge clk) begin
    if (rst_n && time_step) step_cycle <= cycle_count;
    if (rst_n && step_cycle >= 0 && u_dut.hold == '0 && cycle_count > step_cycle + 1) begin
      if (cycle_count - step_cycle > restart_cycles) restart_cycles <= cycle_count - step_cycle;
      step_cycle <= -1;
    end
  end

  // Longest list a restart can walk: the one in force at t or one after it
  function automatic longint restart_len(int g, longint t);
    longint len;
    int e;
    len = requested[g] ? adm[g].len : 0;
    e = 0;
    for (int i = 0; i < epochs[g].size(); i++) if (epochs[g][i].cct <= t) e = i;
    for (int i = e; i < epochs[g].size(); i++) if (epochs[g][i].len > len) len = epochs[g][i].len;
    return len;
  endfunction

  // Hold after a step: every held instance is released within the bound,
  // which counts from the step, or from the end of work that the sequencer
  // had under way then. Calculations of the other port and list RAM reads
  // that meet a read of a restart add to it.
  bit     hold_was    [NumGates];
  bit     held        [NumGates];
  bit     released    [NumGates];
  longint held_len    [NumGates];
  longint hold_step;
  longint hold_base;
  longint hold_calcs;
  longint hold_ram_waits;
  longint hold_checked;
  longint hold_least_margin;
  longint hold_longest;
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_step <= -1;
      hold_base <= -1;
    end else if (time_step) begin
      hold_step <= cycle_count;
      hold_base <= (u_dut.u_config.state_q == ConfigIdle) ? cycle_count : -1;
      hold_calcs <= 0;
      hold_ram_waits <= 0;
    end else if (hold_step >= 0) begin
      if (hold_base < 0 && u_dut.u_config.state_q == ConfigIdle)
        hold_base <= cycle_count - 1;
      if (cc_rsp[0].ready) hold_calcs <= hold_calcs + 1;
      if (u_dut.seq_req && (u_dut.upd_req || u_dut.tbl_ram_req))
        hold_ram_waits <= hold_ram_waits + 1;
      if (cycle_count == hold_step + 1) begin
        for (int g = 0; g < NumGates; g++) begin
          held[g] = u_dut.hold[g];
          released[g] = 0;
          held_len[g] = restart_len(g, now_ns);
        end
      end
      for (int g = 0; g < NumGates; g++) begin
        if (held[g] && !released[g] && hold_was[g] && !u_dut.hold[g] &&
            cycle_count > hold_step + 1) begin
          longint bound;
          bound = HoldStartCycles + HoldCalcCycles * hold_calcs + hold_ram_waits;
          for (int h = 0; h <= g; h++)
            if (held[h]) bound += HoldRestartCycles + HoldEntryCycles * held_len[h];
          if (hold_base < 0 || cycle_count - hold_base > bound)
            fail($sformatf("gate %0d released %0d cycles after the step, bound %0d from cycle %0d",
                           g, cycle_count - hold_step, bound, hold_base));
          if (hold_base >= 0 && bound - (cycle_count - hold_base) < hold_least_margin)
            hold_least_margin = bound - (cycle_count - hold_base);
          if (cycle_count - hold_step > hold_longest) hold_longest = cycle_count - hold_step;
          hold_checked++;
          released[g] = 1;
        end
      end
    end
    for (int g = 0; g < NumGates; g++) hold_was[g] <= u_dut.hold[g];
  end

  task automatic step_time(longint delta);
    longint old_ns;
    @(negedge clk);
    old_ns = now_ns;
    $display("%0d ns: step by %0d ns", now_ns, delta);
    base_ns = base_ns + delta;
    take_snapshots(old_ns, old_ns + delta);
    quiet_until = cycle_count + StepQuietCycles;
    repeat (4) @(negedge clk);
    time_step = 1'b1;
    @(negedge clk);
    time_step = 1'b0;
  endtask

  task automatic reset_model();
    for (int g = 0; g < NumGates; g++) begin
      adm[g].enable     = 0;
      adm[g].gate       = 5'b10000;
      adm[g].cir_enable = 0;
      adm[g].len        = 0;
      adm[g].cycle      = 0;
      adm[g].ext        = 0;
      adm[g].base       = 0;
      adm[g].base_far   = 0;
      adm[g].cir        = 0;
      adm[g].refusals   = 0;
      epochs[g].delete();
      amb_lo[g].delete();
      amb_hi[g].delete();
      cct_reg[g] = 0;
      cct_far[g] = 0;
      requested[g] = 0;
      in_restart[g] = 0;
    end
  endtask

  task automatic check_reset_values();
    for (int g = 0; g < NumGates; g++) begin
      for (int w = 0; w < RegWords; w++) begin
        expect_rd(reg_addr(g, 4 * w), (w == 0 || w == 8) ? 32'h2 : 32'h0, "reset value");
      end
    end
  endtask

  task automatic check_undecoded();
    logic [31:0] rdata;
    bit err;
    int unsigned addrs[$];
    for (int g = 0; g < NumGates; g++) begin
      addrs.push_back(reg_addr(g, 4 * ($urandom_range(31, RegWords))));
    end
    addrs.push_back('h1800 + 4 * $urandom_range('h1FF));
    addrs.push_back('h2000);
    addrs.push_back('h4000 + 4 * $urandom_range(100));
    foreach (addrs[i]) begin
      tbl(1'b0, addrs[i], '0, rdata, err);
      if (!err) fail($sformatf("read of undecoded 0x%04x gave no error", addrs[i]));
      tbl(1'b1, addrs[i], 32'hFFFF_FFFF, rdata, err);
      if (!err) fail($sformatf("write to undecoded 0x%04x gave no error", addrs[i]));
    end
  endtask

  task automatic check_readback(int g);
    logic [31:0] status;
    expect_rd(reg_addr(g, OffCtrl), ctrl_word(g), "SG_CTRL");
    expect_rd(reg_addr(g, OffChange), 0, "SG_CONFIG_CHANGE");
    expect_rd(reg_addr(g, OffLen), 32'(adm[g].len), "SG_ADMIN_LIST_LEN");
    expect_rd(reg_addr(g, OffCycle), 32'(adm[g].cycle), "SG_ADMIN_CYCLE_TIME");
    expect_rd(reg_addr(g, OffExt), 32'(adm[g].ext), "SG_ADMIN_CYCLE_EXT");
    expect_rd(reg_addr(g, OffBaseNs), 32'(adm[g].base % Billion), "SG_ADMIN_BASE_NS");
    expect_rd(reg_addr(g, OffBaseLo), 32'(adm[g].base / Billion + adm[g].base_far),
              "SG_ADMIN_BASE_SEC_LO");
    expect_rd(reg_addr(g, OffBaseHi), 32'((adm[g].base / Billion + adm[g].base_far) >> 32),
              "SG_ADMIN_BASE_SEC_HI");
    for (int j = 0; j < adm[g].len && j < Depth; j++) begin
      expect_rd(admin_entry(g, j, 0), gate_bits(adm[g].list_gate[j]), "admin entry");
      expect_rd(admin_entry(g, j, 1), 32'(adm[g].list_iv[j]), "admin interval");
    end
  endtask

  // Operational registers and list of an instance whose change took effect
  task automatic check_oper(int g);
    epoch_t ep;
    logic [31:0] status;
    if (epochs[g].size() == 0) return;
    ep = epochs[g][$];
    if (ep.cct > now_ns - 1000) return;
    expect_rd(reg_addr(g, OffOperLen), 32'(ep.len), "SG_OPER_LIST_LEN");
    expect_rd(reg_addr(g, OffOperLen + 4), 32'(ep.cycle), "SG_OPER_CYCLE_TIME");
    expect_rd(reg_addr(g, OffOperLen + 8), 32'(ep.ext), "SG_OPER_CYCLE_EXT");
    expect_rd(reg_addr(g, OffOperLen + 12), 32'(ep.base % Billion), "SG_OPER_BASE_NS");
    expect_rd(reg_addr(g, OffOperLen + 16), 32'(ep.base / Billion + ep.base_far),
              "SG_OPER_BASE_SEC_LO");
    expect_rd(reg_addr(g, OffOperLen + 20), 32'((ep.base / Billion + ep.base_far) >> 32),
              "SG_OPER_BASE_SEC_HI");
    expect_rd(reg_addr(g, OffCctLo), 32'(cct_reg[g] / Billion + cct_far[g]), "SG_CCT_SEC_LO");
    expect_rd(reg_addr(g, OffCctHi), 32'((cct_reg[g] / Billion + cct_far[g]) >> 32),
              "SG_CCT_SEC_HI");
    rd(reg_addr(g, OffStatus), status);
    if (status[0]) fail($sformatf("gate %0d: CONFIG_PENDING after CCT", g));
    for (int j = 0; j < ep.len; j++) begin
      expect_rd(oper_entry(g, j, 0), gate_bits(ep.gate[j]), "oper entry");
      expect_rd(oper_entry(g, j, 1), 32'(ep.iv[j]), "oper interval");
    end
    // Writes to the operational window are ignored
    wr(oper_entry(g, 0, 1), 32'h0);
    if (ep.len > 0) expect_rd(oper_entry(g, 0, 1), 32'(ep.iv[0]), "oper interval after write");
    expect_rd(reg_addr(g, OffCctNs), 32'(cct_reg[g] % Billion), "SG_CCT_NS");
  endtask

  // Status: OPER gate state away from change times, pending clear
  task automatic check_status(int g);
    logic [31:0] status;
    bit [4:0] state, later;
    longint start, dummy;
    model_at(g, now_ns + 300, later, dummy);
    model_at(g, now_ns, state, start);
    if (start > now_ns - 300 || later != state || ambiguous(g, now_ns)) return;
    rd(reg_addr(g, OffStatus), status);
    model_at(g, now_ns, later, dummy);
    if (later != state || (cycle_count < quiet_until && in_restart[g])) return;
    if (status[1] !== state[4] || status[7] !== state[3] || (state[3] && status[6:4] !== state[2:0]))
      begin
      fail($sformatf("gate %0d: SG_STATUS 0x%08x, model state %05b", g, status, state));
      dump(g);
    end
    if (status[8] !== adm[g].cir) fail($sformatf("gate %0d: CLOSED_INVALID_RX %0b", g, status[8]));
  endtask

  task automatic pause_lookups();
    lookups_on = 0;
    repeat (4) @(negedge clk);
  endtask

  task automatic check_all();
    pause_lookups();
    for (int g = 0; g < NumGates; g++) begin
      check_oper(g);
      check_status(g);
    end
    lookups_on = 1;
  endtask

  task automatic program_all(bit some_bad);
    pause_lookups();
    for (int g = 0; g < NumGates; g++) begin
      // The first three are refused for each reason in turn
      random_list(g, $urandom_range(1), some_bad && (g < 3 || $urandom_range(3) == 0),
                  (g < 3) ? g : $urandom_range(2));
      adm[g].enable = 1'b1;
      adm[g].gate   = 5'($urandom);
      write_admin(g);
    end
    for (int g = 0; g < NumGates; g++) begin
      check_readback(g);
    end
    for (int g = 0; g < NumGates; g++) begin
      request_change(g);
    end
    lookups_on = 1;
  endtask

  longint latest_cct;

  // Status of an instance that runs no list: admin state, nothing pending
  task automatic check_idle_regs(int g);
    logic [31:0] status;
    rd(reg_addr(g, OffStatus), status);
    if (status[0] || status[8] || status[1] !== adm[g].gate[4] || status[7] !== adm[g].gate[3]
        || (adm[g].gate[3] && status[6:4] !== adm[g].gate[2:0]))
      fail($sformatf("gate %0d idle: SG_STATUS 0x%08x, admin %05b", g, status, adm[g].gate));
    for (int w = OffOperLen; w <= OffCctHi; w += 4) expect_rd(reg_addr(g, w), 0, "idle oper word");
  endtask

  // Straight after reset no instance runs, so a step changes nothing
  task automatic steps_after_reset();
    lookups_on = 1;
    fork
      begin
        repeat ($urandom_range(4)) @(negedge clk);
        step_time(longint'($urandom_range(50_000, 5_000)));
      end
      check_reset_values();
    join
    pause_lookups();
    for (int g = 0; g < NumGates; g++) begin
      adm[g].enable = $urandom_range(3) != 0;
      adm[g].gate   = 5'($urandom);
      wr(reg_addr(g, OffCtrl), ctrl_word(g));
    end
    lookups_on = 1;
    step_time(-longint'($urandom_range(50_000, 5_000)));
    run_ns(3_000);
    step_time(longint'($urandom_range(50_000, 5_000)));
    run_ns(3_000);
    pause_lookups();
    for (int g = 0; g < NumGates; g++) check_idle_regs(g);
    lookups_on = 1;
  endtask

  // Changes the model expects to take effect in (lo, hi]
  function automatic int changes_between(longint lo, longint hi);
    int n;
    n = 0;
    for (int g = 0; g < NumGates; g++) begin
      for (int i = 0; i < epochs[g].size(); i++) begin
        if (epochs[g][i].cct > lo && epochs[g][i].cct <= hi && !epochs[g][i].stop) n++;
      end
    end
    return n;
  endfunction

  function automatic longint final_cct();
    longint latest;
    latest = 0;
    for (int g = 0; g < NumGates; g++) begin
      for (int i = 0; i < epochs[g].size(); i++) begin
        if (epochs[g][i].cct > latest && !epochs[g][i].stop) latest = epochs[g][i].cct;
      end
    end
    return latest;
  endfunction

  // Run past every CCT, check, and count the changes that took effect
  task automatic settle_changes(longint start_ns, int events_before, string what);
    int want;
    if (final_cct() > now_ns) run_ns(final_cct() - now_ns + 2_000);
    check_all();
    want = changes_between(start_ns, now_ns);
    if (changed_events - events_before != want)
      fail($sformatf(
           "%s: %0d changes took effect, want %0d", what, changed_events - events_before, want));
  endtask

  // A second request while one is pending replaces it. The even instances
  // replace their change, and the odd ones keep theirs pending beside them
  // through later admin writes. A refused replacement drops both.
  task automatic replace_case();
    bit replaced[NumGates];
    bit kept[NumGates];
    int first_count[NumGates];
    longint start_ns;
    int events_before;
    logic [31:0] status;
    pause_lookups();
    start_ns = now_ns;
    events_before = changed_events;
    for (int g = 0; g < NumGates; g++) begin
      random_list(g, 0, 0, 0);
      adm[g].base    = now_ns + Margin + 30_000 + longint'($urandom_range(2_000));
      adm[g].enable  = 1'b1;
      first_count[g] = epochs[g].size();
      write_admin(g);
    end
    for (int g = 0; g < NumGates; g++) request_change(g);
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    pause_lookups();
    for (int g = 0; g < NumGates; g++) begin
      replaced[g] = (g % 2 == 0) && epochs[g].size() > first_count[g];
      kept[g]     = (g % 2 == 1) && epochs[g].size() > first_count[g];
    end
    // Gate 2's replacement is refused, which drops both changes
    for (int g = 0; g < NumGates; g += 2) begin
      if (!replaced[g]) continue;
      void'(epochs[g].pop_back());
      random_list(g, $urandom_range(1), g == 2, $urandom_range(2));
      write_admin(g);
      request_change(g);
      rd(reg_addr(g, OffStatus), status);
      if (list_ok(g) && !status[0])
        fail($sformatf("gate %0d: CONFIG_PENDING clear while replaced", g));
    end
    for (int g = 1; g < NumGates; g += 2) begin
      if (!kept[g]) continue;
      random_list(g, $urandom_range(1), 0, 0);
      write_admin(g);
      rd(reg_addr(g, OffStatus), status);
      if (!status[0]) fail($sformatf("gate %0d: pending change lost to admin writes", g));
    end
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    settle_changes(start_ns, events_before, "replaced changes");
  endtask

  // A request that meets the first one still in the calculator replaces it
  // as soon as it is pending
  task automatic replace_in_calc_case();
    int g;
    int events_before;
    longint start_ns;
    bit in_calc;
    g = $urandom_range(NumGates - 1);
    pause_lookups();
    start_ns = now_ns;
    events_before = changed_events;
    do random_list(g, 0, 0, 0); while (!list_ok(g));
    adm[g].enable = 1'b1;
    write_admin(g);
    request_change(g);
    while (!(u_dut.cc_req_o.valid && !u_dut.cc_req_o.restart)) @(negedge clk);
    // Only the base moves, so the CCT tells the two apart
    adm[g].base = adm[g].base - 777;
    wr(reg_addr(g, OffBaseNs), 32'(adm[g].base % Billion));
    wr(reg_addr(g, OffBaseLo), 32'(adm[g].base / Billion));
    wr(reg_addr(g, OffBaseHi), 32'((adm[g].base / Billion) >> 32));
    in_calc = u_dut.cc_req_o.valid && !u_dut.cc_req_o.restart;
    request_change(g);
    if (!in_calc) fail("the replacement came after the calculator's answer");
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    settle_changes(start_ns, events_before, "replacement in the calculator");
  endtask

  // A running list whose extension covers more than one of its cycles
  task automatic long_extension_list(int g);
    adm[g].enable       = 1'b1;
    adm[g].len          = 2;
    adm[g].list_gate[0] = 5'($urandom);
    adm[g].list_gate[1] = ~adm[g].list_gate[0];
    adm[g].list_iv[0]   = 2000;
    adm[g].list_iv[1]   = 3000;
    adm[g].cycle        = 5000;
    adm[g].ext          = 7000 + longint'($urandom_range(3000));
    adm[g].base         = now_ns - longint'($urandom_range(1_000_000, 2_000));
    write_admin(g);
    request_change(g);
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    run_ns(epochs[g][$].cct - now_ns + 1_000);
  endtask

  // A replacement inside the old change's extension window: the old list
  // takes up the cycle start that the extension skipped
  task automatic replace_in_extension_case();
    int g;
    int events_before;
    longint start_ns, cct_old, skipped, replace_at;
    epoch_t running;
    g = $urandom_range(NumGates - 1);
    pause_lookups();
    start_ns = now_ns;
    events_before = changed_events;
    long_extension_list(g);
    pause_lookups();
    do random_list(g, 1, 0, 0); while (!list_ok(g));
    write_admin(g);
    request_change(g);
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    cct_old = epochs[g][$].cct;
    running = epochs[g][$-1];
    // Admin values of the replacement, written ahead
    pause_lookups();
    random_list(g, $urandom_range(1), 0, 0);
    write_admin(g);
    lookups_on = 1;
    skipped = running.cct + ((cct_old - running.ext - running.cct + running.cycle - 1)
              / running.cycle) * running.cycle;
    if (skipped >= cct_old - 1000 || skipped < now_ns + 1000)
      $fatal(1, "no old cycle start in the extension window");
    replace_at = skipped + longint'($urandom_range(int'(cct_old - 600 - skipped)));
    run_ns(replace_at - now_ns);
    pause_lookups();
    if (from_time(u_dut.inst[g].eff) >= skipped)
      fail($sformatf("gate %0d: cycle start %0d ran inside the extension window", g, skipped));
    void'(epochs[g].pop_back());
    amb_lo[g].push_back(skipped - 100);
    amb_hi[g].push_back(now_ns + 2_000);
    request_change(g);
    lookups_on = 1;
    run_ns(1_000);
    if (from_time(u_dut.inst[g].eff) < skipped)
      fail($sformatf("gate %0d: skipped cycle start %0d not taken up", g, skipped));
    wait_idle_changes();
    collect_changes();
    settle_changes(start_ns, events_before, "replacement in the extension window");
  endtask

  // A replacement written a given time before the old change's CCT. From the
  // cycle of the CCT on it finds the old change in force and follows it, and
  // 100 ns ahead it replaces it.
  task automatic replace_near_cct_case(longint ahead_ns);
    int g;
    int events_before;
    longint start_ns, cct_old;
    epoch_t pending;
    logic [31:0] rdata;
    bit err;
    g = $urandom_range(NumGates - 1);
    pause_lookups();
    start_ns = now_ns;
    events_before = changed_events;
    if ($urandom_range(1) == 0) long_extension_list(g);
    pause_lookups();
    do random_list(g, 1, 0, 0); while (!list_ok(g));
    write_admin(g);
    request_change(g);
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    pending = epochs[g][$];
    cct_old = pending.cct;
    pause_lookups();
    random_list(g, $urandom_range(1), 0, 0);
    write_admin(g);
    lookups_on = 1;
    run_ns(cct_old - ahead_ns - now_ns - 300);
    pause_lookups();
    while (now_ns < cct_old - ahead_ns) @(negedge clk);
    if (now_ns > cct_old - ahead_ns + 2) $fatal(1, "missed the cycle of CCT less %0d", ahead_ns);
    request_time[g] = now_ns;
    requested[g]    = 1'b1;
    tbl(1'b1, reg_addr(g, OffChange), 32'h1, rdata, err, 1'b1);
    if (err) fail("ConfigChange write answered error");
    if (ahead_ns < 19) begin
      expect_rd(reg_addr(g, OffOperLen), 32'(pending.len), "SG_OPER_LIST_LEN at the old CCT");
      expect_rd(reg_addr(g, OffOperLen + 12), 32'(pending.base % Billion),
                "SG_OPER_BASE_NS at the old CCT");
    end else begin
      void'(epochs[g].pop_back());
      if (epochs[g].size() > 0) begin
        amb_lo[g].push_back(cct_old - epochs[g][$].ext - 100);
        amb_hi[g].push_back(now_ns + 2_000);
      end
    end
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    settle_changes(start_ns, events_before, $sformatf("replacement %0d ns before CCT", ahead_ns));
  endtask

  // Clearing GATE_ENABLED withdraws a pending change
  task automatic withdraw_case();
    longint withdrawn_cct[NumGates];
    bit withdrawn[NumGates];
    bit oper_known[NumGates];
    epoch_t oper[NumGates];
    longint last_cct_ns;
    bit others_pending;
    int events_before;
    logic [31:0] status;
    pause_lookups();
    for (int g = 0; g < NumGates; g++) begin
      withdrawn[g] = adm[g].enable && ($urandom_range(1) == 0);
      if (!withdrawn[g]) continue;
      oper_known[g] = epochs[g].size() > 0 && epochs[g][$].cct < now_ns - 1000;
      if (oper_known[g]) oper[g] = epochs[g][$];
      random_list(g, 1, 0, 0);
      write_admin(g);
      // A refused list leaves nothing to withdraw
      withdrawn[g] = list_ok(g);
      if (!withdrawn[g]) request_change(g);
    end
    for (int g = 0; g < NumGates; g++) begin
      if (withdrawn[g]) request_change(g);
    end
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    pause_lookups();
    last_cct_ns = now_ns;
    others_pending = 0;
    for (int g = 0; g < NumGates; g++) begin
      if (!withdrawn[g]) begin
        if (epochs[g].size() > 0 && epochs[g][$].cct > now_ns - 1000) others_pending = 1;
        continue;
      end
      withdrawn_cct[g] = epochs[g][$].cct;
      if (withdrawn_cct[g] > last_cct_ns) last_cct_ns = withdrawn_cct[g];
      adm[g].enable = 1'b0;
      wr(reg_addr(g, OffCtrl), ctrl_word(g));
      epochs[g].delete();
      rd(reg_addr(g, OffStatus), status);
      if (status[0]) fail($sformatf("gate %0d: CONFIG_PENDING after GATE_ENABLED cleared", g));
      // Half come back at once and must not pick the change up again
      if ($urandom_range(1) == 0) begin
        adm[g].enable = 1'b1;
        wr(reg_addr(g, OffCtrl), ctrl_word(g));
      end
    end
    events_before = changed_events;
    lookups_on = 1;
    run_ns(last_cct_ns - now_ns + 2_000);
    pause_lookups();
    if (!others_pending && changed_events != events_before)
      fail($sformatf("%0d config changes after all were withdrawn", changed_events - events_before));
    for (int g = 0; g < NumGates; g++) begin
      if (!withdrawn[g]) continue;
      rd(reg_addr(g, OffStatus), status);
      if (status[0]) fail($sformatf("gate %0d: withdrawn change pending again", g));
      check_status(g);
      if (oper_known[g]) begin
        expect_rd(reg_addr(g, OffOperLen), 32'(oper[g].len), "SG_OPER_LIST_LEN after withdrawal");
        expect_rd(reg_addr(g, OffOperLen + 4), 32'(oper[g].cycle),
                  "SG_OPER_CYCLE_TIME after withdrawal");
        expect_rd(reg_addr(g, OffOperLen + 8), 32'(oper[g].ext),
                  "SG_OPER_CYCLE_EXT after withdrawal");
      end
    end
    lookups_on = 1;
  endtask

  // Steps too far for the calculator
  task automatic start_list(int g);
    do random_list(g, 0, 0, 0); while (!list_ok(g) || adm[g].len == 0);
    adm[g].enable = 1'b1;
    write_admin(g);
    request_change(g);
  endtask

  function automatic bit runs_list(int g);
    return adm[g].enable && epochs[g].size() > 0 && epochs[g][$].cct <= now_ns
        && epochs[g][$].len > 0 && !epochs[g][$].stop;
  endfunction

  task automatic model_stop(int g, longint at);
    epoch_t ep;
    ep = epochs[g][$];
    ep.cct = at;
    ep.stop = 1;
    epochs[g].push_back(ep);
    adm[g].refusals++;
  endtask

  // The instances that the step restarts again are the ones held and not
  // being stopped in the cycle of the step
  task automatic far_step(longint seconds, output bit again[NumGates]);
    @(negedge clk);
    $display("%0d ns: step by %0d s", now_ns, seconds);
    far_sec = far_sec + seconds;
    repeat (4) @(negedge clk);
    time_step = 1'b1;
    for (int g = 0; g < NumGates; g++) begin
      again[g] = u_dut.hold[g] && !(u_dut.cmd.op == omp_sg_pkg::CmdStop && u_dut.cmd.gate == g);
    end
    @(negedge clk);
    time_step = 1'b0;
  endtask

  task automatic check_stops(int errors_before, int want, string what);
    logic [31:0] errs;
    if (error_events - errors_before != want)
      fail($sformatf("%s: %0d config_error events, want %0d", what, error_events - errors_before,
                     want));
    for (int g = 0; g < NumGates; g++) begin
      rd(reg_addr(g, OffErrors), errs);
      if (errs != 32'(adm[g].refusals))
        fail($sformatf("%s: gate %0d counts %0d errors, want %0d", what, g, errs,
                       adm[g].refusals));
    end
  endtask

  // A step by FarSec stops every running list at its restart, with the admin
  // state and an error. A change whose CCT the step passes is swapped in and
  // then stopped. One whose CCT lies ahead stays and starts then like a first
  // list, and the step back stops that list as well, its base now too far
  // ahead.
  task automatic far_step_case();
    int gp, gs, errors_before, events_before, stops;
    longint step_at;
    logic [31:0] status, ns, lo, hi;
    bit again[NumGates];
    epoch_t far, swapped;
    gp = $urandom_range(NumGates - 1);
    gs = (gp + 1 + $urandom_range(NumGates - 2)) % NumGates;
    pause_lookups();
    start_list(gp);
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    if (final_cct() > now_ns) run_ns(final_cct() - now_ns + 2_000);

    // Pending change of gp, its base FarSec ahead
    pause_lookups();
    do random_list(gp, 0, 0, 0); while (!list_ok(gp) || adm[gp].len == 0);
    adm[gp].base     = now_ns + 100_000;
    adm[gp].base_far = FarSec;
    write_admin(gp);
    wr(reg_addr(gp, OffChange), 32'h1);
    repeat (1_000) @(negedge clk);
    rd(reg_addr(gp, OffStatus), status);
    if (!status[0]) fail($sformatf("gate %0d: far change not pending", gp));
    rd(reg_addr(gp, OffCctNs), ns);
    rd(reg_addr(gp, OffCctLo), lo);
    rd(reg_addr(gp, OffCctHi), hi);
    if (ns != 32'(adm[gp].base % Billion) || {hi[15:0], lo} != 48'(adm[gp].base / Billion + FarSec))
      fail($sformatf("gate %0d: far CCT %0d.%09d", gp, {hi[15:0], lo}, ns));
    far.cct      = adm[gp].base;
    far.len      = adm[gp].len;
    far.cycle    = adm[gp].cycle;
    far.ext      = adm[gp].ext;
    far.base     = adm[gp].base;
    far.base_far = FarSec;
    far.stop     = 0;
    far.pend_at  = now_ns;
    far.amb_from = longint'(1) << 62;
    for (int j = 0; j < Depth; j++) begin
      far.gate[j] = adm[gp].list_gate[j];
      far.iv[j]   = adm[gp].list_iv[j];
    end

    // Pending change of gs, due after the step
    do random_list(gs, 1, 0, 0); while (!list_ok(gs) || adm[gs].len == 0);
    adm[gs].enable = 1'b1;
    write_admin(gs);
    request_change(gs);
    repeat (1_000) @(negedge clk);
    collect_changes();
    swapped = epochs[gs].pop_back();

    stops = 1;
    for (int g = 0; g < NumGates; g++) if (g != gs) stops += runs_list(g);
    errors_before = error_events;
    events_before = changed_events;
    step_at = now_ns;
    far_step(FarSec, again);
    for (int g = 0; g < NumGates; g++) if (g != gs && runs_list(g)) model_stop(g, step_at);
    swapped.cct  = step_at;
    swapped.stop = 1;
    epochs[gs].push_back(swapped);
    adm[gs].refusals++;
    epochs[gp].push_back(far);
    cct_reg[gp] = far.cct;
    cct_far[gp] = FarSec;
    repeat (StepQuietCycles) @(posedge clk);
    check_stops(errors_before, stops, "step forward");
    if (changed_events - events_before != 1)
      fail($sformatf("step past a CCT: %0d changes took effect, want 1",
                     changed_events - events_before));
    rd(reg_addr(gp, OffStatus), status);
    if (!status[0]) fail($sformatf("gate %0d: pending change lost in the stop", gp));
    lookups_on = 1;
    run_ns(2_000);
    check_all();

    // The change starts at its CCT
    run_ns(far.cct - now_ns + 2_000);
    if (changed_events - events_before != 2)
      fail($sformatf("far change: %0d changes took effect, want 2", changed_events - events_before));
    check_all();

    // Back again, ahead of the base
    pause_lookups();
    errors_before = error_events;
    step_at = now_ns;
    far_step(-FarSec, again);
    model_stop(gp, step_at);
    repeat (StepQuietCycles) @(posedge clk);
    check_stops(errors_before, 1, "step back");
    lookups_on = 1;
    run_ns(2_000);
    check_all();
  endtask

  function automatic int stops_due(bit runs[NumGates]);
    int n;
    n = 0;
    for (int g = 0; g < NumGates; g++) n += runs[g];
    return n;
  endfunction

  // A step back while the far step's restarts run: an instance that the
  // calculator has not answered yet restarts again and keeps its list
  task automatic far_step_back_in_restart_case();
    bit runs[NumGates];
    bit again[NumGates];
    bit unused[NumGates];
    int errors_before, stops, kept;
    longint step_at;
    pause_lookups();
    for (int g = 0; g < NumGates; g++) start_list(g);
    lookups_on = 1;
    wait_idle_changes();
    collect_changes();
    if (final_cct() > now_ns) run_ns(final_cct() - now_ns + 2_000);
    pause_lookups();
    for (int g = 0; g < NumGates; g++) runs[g] = runs_list(g);
    errors_before = error_events;
    step_at = now_ns;
    far_step(FarSec, unused);
    begin
      int left;
      left = $urandom_range(stops_due(runs) - 1, 1);
      while ($countones(u_dut.hold) > left) @(negedge clk);
    end
    far_step(-FarSec, again);
    stops = 0;
    kept  = 0;
    for (int g = 0; g < NumGates; g++) begin
      if (!runs[g]) continue;
      if (again[g]) begin
        kept++;
      end else begin
        model_stop(g, step_at);
        stops++;
      end
    end
    $display("%0d instances stopped, %0d restarted again", stops, kept);
    repeat (StepQuietCycles) @(posedge clk);
    check_stops(errors_before, stops, "step back in the restarts");
    lookups_on = 1;
    run_ns(2_000);
    check_all();
    run_ns(20_000);
    check_all();
  endtask

  // A refusal in the cycle that clears SG_CONFIG_CHANGE_ERROR is counted.
  // Each round writes ConfigChange for a refused list and the clear one cycle
  // later than the round before, so the clear walks across the refusal, and a
  // sweep ends four rounds after the clear has passed it. The first list is
  // refused on its cycle time, the second on an entry.
  task automatic clear_at_refusal_case();
    int g, events_before, waited, early, same, late, passed;
    logic [31:0] rdata, count;
    bit err, want;
    longint clear_cycle;
    pause_lookups();
    if (final_cct() > now_ns) run_ns(final_cct() - now_ns + 2_000);
    early = 0;
    same  = 0;
    late  = 0;
    for (int sweep = 0; sweep < 2; sweep++) begin
      // A disabled instance drops its requests
      do g = $urandom_range(NumGates - 1); while (!adm[g].enable);
      random_list(g, 0, 1, (sweep == 0) ? 1 : 0);
      write_admin(g);
      passed = 0;
      for (int k = 0; k < ClearSweep && passed < 4; k++) begin
        events_before = error_events;
        wr(reg_addr(g, OffChange), 32'h1);
        repeat (k) @(negedge clk);
        tbl(1'b1, reg_addr(g, OffErrors), 32'h1, rdata, err, 1'b1);
        if (err) fail("SG_CONFIG_CHANGE_ERROR write answered error");
        clear_cycle = ready_cycle;
        waited = 0;
        while (error_events == events_before && waited < TblTimeout) begin
          @(negedge clk);
          waited++;
        end
        repeat (20) @(negedge clk);
        if (error_events - events_before != 1) begin
          fail($sformatf("gate %0d: %0d config_error events for one refused change", g,
                         error_events - events_before));
          break;
        end

        // Compare edges
        want = error_cycle >= clear_cycle;
        if (error_cycle < clear_cycle) begin
          early++;
          passed++;
        end else if (error_cycle == clear_cycle) begin
          same++;
        end else begin
          late++;
        end
        if (k == 0 && !want) fail($sformatf("gate %0d: the earliest clear missed the refusal", g));
        rd(reg_addr(g, OffErrors), count);
        if (count != 32'(want))
          fail($sformatf(
               "gate %0d: SG_CONFIG_CHANGE_ERROR %0d, clear at cycle %0d, refusal at %0d, want %0d",
               g,
               count,
               clear_cycle,
               error_cycle,
               want
               ));
        adm[g].refusals = int'(want);
      end
      if (passed == 0)
        fail($sformatf("gate %0d: no clear within %0d cycles came after the refusal", g,
                       ClearSweep));
    end
    $display("clear at a refusal: %0d rounds, refused before %0d, in its cycle %0d, after %0d",
             early + same + late, early, same, late);
    if (same == 0) fail("no refusal fell in the cycle of a clear");
    lookups_on = 1;
  endtask

  function automatic longint last_cct();
    longint latest;
    latest = 0;
    for (int g = 0; g < NumGates; g++) begin
      for (int i = 0; i < epochs[g].size(); i++) begin
        if (epochs[g][i].cct > latest && epochs[g][i].cct <= now_ns) latest = epochs[g][i].cct;
      end
    end
    return latest;
  endfunction

  initial begin
    logic [31:0] rdata;
    int seed_changes;
    int cir_flags;
    errors         = 0;
    base_ns        = 3 * Billion + longint'($urandom_range(999_999_999));
    far_sec        = 0;
    elapsed_ps     = 0;
    cycle_count    = 0;
    quiet_until    = 0;
    step_cycle     = -1;
    restart_cycles = 0;
    hold_checked   = 0;
    hold_least_margin = longint'(1) << 40;
    hold_longest   = 0;
    lookups_on     = 0;
    gcl_noise      = 0;
    tbl_req        = '0;
    lookup         = '0;
    time_step      = 0;
    rst_n          = 1'b0;
    reset_model();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Steps before any change, registers after reset, undecoded words
    $display("%0d ns: %s", now_ns, "steps after reset");
    steps_after_reset();
    check_undecoded();
    gcl_noise = 1;

    // First lists: some refused, bases in the past and the future
    $display("%0d ns: %s", now_ns, "first lists");
    program_all(1);
    wait_idle_changes();
    collect_changes();
    if (error_events == 0) fail("no config_error event");
    run_ns(90_000);
    check_all();

    // Second lists on running ones: the old extension decides where they land
    $display("%0d ns: %s", now_ns, "second lists");
    program_all(1);
    wait_idle_changes();
    collect_changes();
    run_ns(80_000);
    check_all();

    $display("%0d ns: %s", now_ns, "second request while pending");
    replace_case();
    $display("%0d ns: %s", now_ns, "second request while the first is in the calculator");
    replace_in_calc_case();
    $display("%0d ns: %s", now_ns, "second request in the extension window");
    replace_in_extension_case();
    $display("%0d ns: %s", now_ns, "second request at the old CCT");
    replace_near_cct_case(0);
    $display("%0d ns: %s", now_ns, "second request 100 ns before the old CCT");
    replace_near_cct_case(100);
    $display("%0d ns: %s", now_ns, "withdrawal by GATE_ENABLED");
    withdraw_case();
    run_ns(5_000);
    check_all();

    // Steps past the calculator's reach
    $display("%0d ns: %s", now_ns, "a step too far for the calculator");
    far_step_case();
    $display("%0d ns: %s", now_ns, "a step back while the restarts run");
    far_step_back_in_restart_case();

    // A change pending across a forward step, then a step back
    $display("%0d ns: %s", now_ns, "a change pending");
    program_all(0);
    wait_idle_changes();
    collect_changes();
    step_time(longint'($urandom_range(60_000, 20_000)));
    run_ns(40_000);
    latest_cct = last_cct();
    if (now_ns - latest_cct > 25_000) begin
      step_time(-longint'($urandom_range(20_000, 5_000)));
    end else begin
      step_time(-longint'($urandom_range(int'(now_ns - latest_cct - 100), 0)));
    end
    run_ns(40_000);

    // Closed frames stick until cleared
    $display("%0d ns: %s", now_ns, "closed frames");
    pause_lookups();
    for (int g = 0; g < NumGates; g += 2) begin
      adm[g].cir_enable = 1'b1;
      wr(reg_addr(g, OffCtrl), ctrl_word(g));
    end
    lookups_on = 1;
    run_ns(20_000);
    check_all();
    pause_lookups();
    cir_flags = 0;
    for (int g = 0; g < NumGates; g++) begin
      rd(reg_addr(g, OffStatus), rdata);
      if (rdata[8] !== adm[g].cir) fail($sformatf("gate %0d: CLOSED_INVALID_RX %0b", g, rdata[8]));
      if (rdata[8]) cir_flags++;
    end
    if (cir_flags == 0) fail("no CLOSED_INVALID_RX set");
    for (int g = 0; g < NumGates; g += 2) begin
      adm[g].cir_enable = 1'b0;
      wr(reg_addr(g, OffCtrl), ctrl_word(g));
      wr(reg_addr(g, OffStatus), 32'h100);
      adm[g].cir = 1'b0;
      rd(reg_addr(g, OffStatus), rdata);
      if (rdata[8]) fail($sformatf("gate %0d: CLOSED_INVALID_RX not cleared", g));
    end
    lookups_on = 1;
    run_ns(5_000);
    check_all();

    // Disabled instances show the admin state
    $display("%0d ns: %s", now_ns, "disabled instances");
    pause_lookups();
    for (int g = 0; g < NumGates; g += 3) begin
      adm[g].enable = 1'b0;
      epochs[g].delete();
      wr(reg_addr(g, OffCtrl), ctrl_word(g));
    end
    lookups_on = 1;
    run_ns(10_000);

    // Counters clear on any write, read-only words ignore writes
    for (int g = 0; g < NumGates; g++) begin
      wr(reg_addr(g, OffErrors), 32'h1234);
      adm[g].refusals = 0;
      expect_rd(reg_addr(g, OffErrors), 0, "SG_CONFIG_CHANGE_ERROR after clear");
      wr(reg_addr(g, OffOperLen), 32'hFFFF_FFFF);
      wr(reg_addr(g, OffCctNs), 32'hFFFF_FFFF);
    end
    check_all();

    $display("%0d ns: %s", now_ns, "a counter clear at a refusal");
    clear_at_refusal_case();
    check_all();

    // Reset in mid-operation
    $display("%0d ns: %s", now_ns, "reset in mid");
    seed_changes = changed_events;
    lookups_on   = 0;
    repeat (3 + $urandom_range(40)) @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    steps_after_reset();
    program_all(0);
    wait_idle_changes();
    collect_changes();
    run_ns(80_000);
    check_all();
    lookups_on = 0;
    repeat (5) @(negedge clk);

    $display("%0d cycles, longest restart of all instances %0d cycles", cycle_count,
             restart_cycles);
    if (restart_cycles >= StepQuietCycles) fail("restart longer than the quiet time");
    $display("holds after a step: %0d releases checked, longest %0d cycles, least margin %0d",
             hold_checked, hold_longest, hold_least_margin);
    if (hold_checked == 0) fail("no release after a step checked");
    $display("lookups checked %0d (in a restart %0d), not checked %0d (request %0d, restart %0d)",
             checked, restart_checked, unchecked, unchecked_request, unchecked_restart);
    $display("lookups near a change %0d, closed %0d", near_change, closed_seen);
    $display("config changes %0d (after reset %0d), refusals %0d, extended old cycles %0d",
             changed_events, changed_events - seed_changes, error_events, extended);
    if (checked < 10_000) fail("too few lookups checked");
    for (int g = 0; g < NumGates; g++) begin
      for (int i = 0; i < epochs[g].size(); i++) begin
        $display("gate %0d epoch %0d: cct %0d len %0d cycle %0d ext %0d", g, i, epochs[g][i].cct,
                 epochs[g][i].len, epochs[g][i].cycle, epochs[g][i].ext);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
