// Whole gate list engine with the calculator: extension, cut, time steps and
// restarts that the calculator refuses
module tb_gcl_restart (
    input  logic clk,
    output bit   done,
    output int   errors
);
  import omp_pkg::*;

  localparam omp_cfg_t CFG = OmpDefaultCfg;
  localparam int unsigned MainDepth = CFG.main_list_depth;
  localparam int unsigned SubDepth = CFG.sub_list_depth;
  localparam longint Billion = longint'(NsPerSecond);
  localparam longint Margin = longint'(ConfigChangeMarginNs);
  localparam longint LatencyNs = 2000;
  localparam longint EarlyNs = 6;
  localparam longint QuietNs = 120;
  localparam int unsigned RestartBoundCycles = 8000;
  localparam int unsigned SettleCycles = 40;

  // Time base with steps
  logic rst_n;
  longint now_ns;
  int frac_ps;
  longint step_request;
  bit step_pending;
  omp_time_t ptp_time;
  longint last_step_ns;
  longint last_step_size;

  // Steps of whole seconds beyond the reach of a 64-bit ns count move a
  // seconds offset instead, so now_ns stays the time on the far side
  longint far_sec;
  longint far_request;
  bit far_pending;

  function automatic omp_time_t to_time(longint total);
    omp_time_t t;
    t.sec = 48'(total / Billion);
    t.ns  = 32'(total % Billion);
    return t;
  endfunction

  function automatic longint to_ns(omp_time_t t);
    return longint'(t.sec) * Billion + longint'(t.ns);
  endfunction

  always @(posedge clk) begin
    longint next;
    if (frac_ps + 876 >= 1000) begin
      next = now_ns + 2;
      frac_ps <= frac_ps + 876 - 1000;
    end else begin
      next = now_ns + 1;
      frac_ps <= frac_ps + 876;
    end
    if (step_pending) begin
      next = next + step_request;
      step_pending   <= 1'b0;
      last_step_ns   <= next;
      last_step_size <= (step_request < 0) ? -step_request : step_request;
    end
    if (far_pending) begin
      far_sec        <= far_sec + far_request;
      far_pending    <= 1'b0;
      last_step_ns   <= next;
      last_step_size <= 0;
    end
    now_ns <= next;
  end

  function automatic omp_time_t far_time(longint total, longint seconds);
    omp_time_t t;
    t = to_time(total);
    t.sec = t.sec + 48'(seconds);
    return t;
  endfunction

  assign ptp_time = far_time(now_ns, far_sec);

  // Engine and calculator
  omp_gcl_ctrl_t ctrl;
  omp_tbl_req_t tbl_req;
  omp_tbl_rsp_t tbl_rsp;
  omp_cc_req_t cc_req;
  omp_cc_rsp_t cc_rsp;
  omp_cc_req_t [NumCcPorts-1:0] calc_req;
  omp_cc_rsp_t [NumCcPorts-1:0] calc_rsp;
  omp_gate_view_t gate;
  logic [NumClasses-1:0] wire_gates;
  omp_gcl_info_t info;
  omp_gcl_evt_t evt;

  omp_gcl_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .speed_i     (Speed10G),
      .ptp_time_i  (ptp_time),
      .tbl_req_i   (tbl_req),
      .tbl_rsp_o   (tbl_rsp),
      .cc_req_o    (cc_req),
      .cc_rsp_i    (cc_rsp),
      .gate_o      (gate),
      .wire_gates_o(wire_gates),
      .info_o      (info),
      .evt_o       (evt)
  );

  // The second port stands in for a stream gate that keeps the calculator
  // busy while a restart waits for it
  omp_cc_req_t other_req;

  assign calc_req[0] = cc_req;
  assign calc_req[1] = other_req;
  assign cc_rsp = calc_rsp[0];

  omp_cfg_change u_calc (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (calc_req),
      .rsp_o (calc_rsp)
  );

  // Flat model of the configured lists on absolute time
  typedef struct {
    longint cct;
    longint base;
    longint cycle;
    longint ext;
    longint offset[$];
    logic [NumClasses-1:0] gates[$];
  } seg_t;

  seg_t segs[$];
  bit installed;
  logic [31:0] admin_ctrl[MainDepth+16*SubDepth];
  logic [31:0] admin_interval[MainDepth+16*SubDepth];
  int admin_len;
  int admin_sub_len[16];

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && (a < 0)) q--;
    return q;
  endfunction

  function automatic void expand(input longint cycle, output seg_t seg);
    longint offset;
    seg.offset = {};
    seg.gates = {};
    offset = 0;
    for (int i = 0; i < admin_len; i++) begin
      if (admin_ctrl[i][1:0] == 2'd3) begin
        int k = int'(admin_ctrl[i][19:16]);
        for (int r = 0; r < int'(admin_ctrl[i][31:24]); r++) begin
          for (int j = 0; j < admin_sub_len[k]; j++) begin
            int e = MainDepth + k * SubDepth + j;
            if (offset >= cycle) return;
            seg.offset.push_back(offset);
            seg.gates.push_back(admin_ctrl[e][15:8]);
            offset += longint'(admin_interval[e]);
          end
        end
      end else begin
        if (offset >= cycle) return;
        seg.offset.push_back(offset);
        seg.gates.push_back(admin_ctrl[i][15:8]);
        offset += longint'(admin_interval[i]);
      end
    end
  endfunction

  function automatic logic [NumClasses-1:0] entry_at(int k, longint offset);
    int low, high, middle;
    low  = 0;
    high = segs[k].offset.size() - 1;
    while (low < high) begin
      middle = (low + high + 1) / 2;
      if (segs[k].offset[middle] <= offset) low = middle;
      else high = middle - 1;
    end
    return segs[k].gates[low];
  endfunction

  // The list in force at t, its cycle grid reaching back before its base
  // once installed. The final cycle of a list is extended over every start
  // at or after the next CCT less its extension, holding its last state.
  function automatic logic [NumClasses-1:0] gates_at(longint t);
    int k;
    longint start, limit, final_start;
    k = -1;
    for (int i = 0; i < segs.size(); i++) begin
      if (segs[i].cct <= t) k = i;
    end
    if (k < 0) begin
      if (!installed || segs.size() == 0) return ctrl.admin_gate_states;
      k = 0;
    end
    start = segs[k].base + floor_div(t - segs[k].base, segs[k].cycle) * segs[k].cycle;
    if (k + 1 < segs.size()) begin
      limit = segs[k+1].cct - segs[k].ext;
      if (start >= limit && start > segs[k].cct) begin
        final_start = segs[k].base +
            floor_div(limit - 1 - segs[k].base, segs[k].cycle) * segs[k].cycle;
        if (final_start < segs[k].cct) final_start = segs[k].cct;
        if (t - final_start >= segs[k].cycle) return entry_at(k, segs[k].cycle - 1);
        return entry_at(k, t - final_start);
      end
    end
    return entry_at(k, t - start);
  endfunction

  // Wire check: away from edges, after steps and while restarting
  bit checking;
  int unsigned checked;
  int unsigned restart_cycles;
  int unsigned restarts_seen;
  int unsigned quiet_cycles;
  int unsigned cuts_seen;
  int unsigned longest_restart;
  bit restart_q;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_engine.u_sched.u_cut.cut_o) cuts_seen++;
      restart_q <= gate.restarting;
      if (gate.restarting) begin
        restart_cycles++;
        if (!restart_q) restarts_seen++;
        if (restart_cycles > RestartBoundCycles) begin
          $error("restart takes over %0d cycles", RestartBoundCycles);
          errors++;
          restart_cycles = 0;
        end
        if (gate.open_ns != '0) begin
          $error("open time not zero while restarting");
          errors++;
        end
      end else begin
        if (restart_cycles > longest_restart) longest_restart = restart_cycles;
        restart_cycles = 0;
      end
      quiet_cycles = (gate.restarting || step_pending || far_pending) ? 0 : quiet_cycles + 1;
      if (checking && quiet_cycles > SettleCycles &&
          now_ns - last_step_ns > QuietNs + last_step_size) begin
        logic [NumClasses-1:0] expected, earlier;
        expected = gates_at(now_ns + LatencyNs);
        earlier  = gates_at(now_ns + LatencyNs - EarlyNs);
        if (expected == earlier) begin
          checked++;
          if (wire_gates !== expected) begin
            $error("restart case: wire gates %h at %0d, schedule has %h", wire_gates, now_ns,
                   expected);
            errors++;
          end
        end
      end
    end
  end

  // Engine events and calculator errors
  int unsigned config_errors;
  int unsigned config_changes;
  int unsigned calc_errors;
  longint error_cycle;
  longint changed_cycle;
  longint cycle_count;

  always @(posedge clk) begin
    cycle_count++;
    if (rst_n) begin
      if (evt.config_error) begin
        config_errors++;
        error_cycle = cycle_count;
      end
      if (evt.config_changed) begin
        config_changes++;
        changed_cycle = cycle_count;
      end
      if (cc_rsp.ready && cc_rsp.error) calc_errors++;
    end
  end

  // Table port and lists
  // The admin bank refuses writes during the copy-back after a change
  task automatic tbl_write(input int entry, input bit word, input logic [31:0] wdata);
    @(negedge clk);
    while (info.busy) @(negedge clk);
    tbl_req.valid = 1'b1;
    tbl_req.write = 1'b1;
    tbl_req.addr  = 14'((entry << 1) | int'(word));
    tbl_req.wdata = wdata;
    do @(posedge clk); while (!tbl_rsp.ready);
    if (tbl_rsp.error) begin
      $error("restart case: admin write to entry %0d refused", entry);
      errors++;
    end
    @(negedge clk);
    tbl_req = '0;
  endtask

  task automatic put_entry(input int entry, input logic [31:0] word, input logic [31:0] interval);
    tbl_write(entry, 1'b0, word);
    tbl_write(entry, 1'b1, interval);
    admin_ctrl[entry] = word;
    admin_interval[entry] = interval;
  endtask

  function automatic logic [31:0] gates_word(logic [7:0] gates);
    return {16'h0, gates, 8'h0};
  endfunction

  function automatic logic [31:0] call_word(int sub, int reps);
    return {8'(reps), 4'h0, 4'(sub), 16'h0003};
  endfunction

  task automatic wait_ns(longint ns);
    longint stop;
    stop = now_ns + ns;
    while (now_ns < stop) @(negedge clk);
  endtask

  task automatic step(longint delta);
    @(negedge clk);
    step_request = delta;
    step_pending = 1'b1;
    @(negedge clk);
  endtask

  task automatic wait_idle();
    while (info.busy || info.config_pending) @(negedge clk);
  endtask

  // Request a change with a base that is CCT itself, and optionally step the
  // time while the change is being checked
  task automatic change(input longint base, input longint cycle, input longint ext,
                        input longint step_delta = 0, input longint far = 0);
    seg_t seg;
    wait_idle();
    ctrl.admin_list_len = 10'(admin_len);
    for (int k = 0; k < 16; k++) ctrl.admin_sub_len[k] = 6'(admin_sub_len[k]);
    ctrl.admin_base_time  = far_time(base, far);
    ctrl.admin_cycle_time = 32'(cycle);
    ctrl.admin_cycle_ext  = 32'(ext);
    if (base < now_ns + Margin + 2000) $fatal(1, "restart case: base too close");
    expand(cycle, seg);
    seg.cct   = base;
    seg.base  = base;
    seg.cycle = cycle;
    seg.ext   = ext;
    segs.push_back(seg);
    @(negedge clk);
    ctrl.config_change = 1'b1;
    @(negedge clk);
    ctrl.config_change = 1'b0;
    if (step_delta != 0) step(step_delta);
    while (!info.config_pending) @(negedge clk);
    repeat (100) @(negedge clk);
    if (info.config_change_time != far_time(base, far)) begin
      $error("restart case: CCT %0d, expected %0d", to_ns(info.config_change_time), base);
      errors++;
    end
  endtask

  task automatic wait_installed();
    while (info.config_pending) @(negedge clk);
    installed = 1'b1;
  endtask

  task automatic expect_restart(input string label, input int unsigned restarts_before);
    if (restarts_seen == restarts_before) begin
      $error("%s: no restart seen", label);
      errors++;
    end
  endtask

  task automatic expect_no_restart(input string label, input int unsigned restarts_before);
    if (restarts_seen != restarts_before) begin
      $error("%s: restarted below the threshold", label);
      errors++;
    end
  endtask

  // Flat list of n entries with random gates
  task automatic flat_list(input int n, input int low, input int high, output longint total);
    total = 0;
    for (int i = 0; i < n; i++) begin
      int interval = $urandom_range(high, low);
      put_entry(i, gates_word(8'($urandom)), 32'(interval));
      total += interval;
    end
    admin_len = n;
    for (int k = 0; k < 16; k++) admin_sub_len[k] = 0;
  endtask

  // Two sub-lists called many times, as a fast-forward exercise
  task automatic hier_list(output longint total);
    longint sub0, sub1;
    sub0 = 0;
    sub1 = 0;
    for (int j = 0; j < 2; j++) begin
      int interval = $urandom_range(60, 40);
      put_entry(MainDepth + j, gates_word(8'($urandom)), 32'(interval));
      sub0 += interval;
    end
    for (int j = 0; j < 3; j++) begin
      int interval = $urandom_range(300, 100);
      put_entry(MainDepth + SubDepth + j, gates_word(8'($urandom)), 32'(interval));
      sub1 += interval;
    end
    put_entry(0, gates_word(8'h81), 32'd500);
    put_entry(1, call_word(0, 200), 32'd0);
    put_entry(2, gates_word(8'h42), 32'd700);
    put_entry(3, call_word(1, 3), 32'd0);
    put_entry(4, call_word(0, 255), 32'd0);
    put_entry(5, gates_word(8'h24), 32'd900);
    admin_len = 6;
    for (int k = 0; k < 16; k++) admin_sub_len[k] = 0;
    admin_sub_len[0] = 2;
    admin_sub_len[1] = 3;
    total = 500 + 200 * sub0 + 700 + 3 * sub1 + 255 * sub0 + 900;
  endtask

  function automatic longint grid(longint t, longint base, longint cycle);
    return base + floor_div(t - base, cycle) * cycle;
  endfunction

  task automatic cut_case(input longint lead);
    longint total, cycle, base, n;
    int unsigned cuts_before;
    cycle = 8000;
    flat_list(4, 1000, 2500, total);
    change(grid(now_ns + Margin + 3000, 0, 1000) + 1000, cycle, 21_000);
    wait_installed();
    wait_ns(2 * cycle);
    base = to_ns(info.oper_base_time);
    n = grid(now_ns, base, cycle) + cycle;
    while (n - now_ns < lead || n - now_ns > lead + 100) begin
      @(negedge clk);
      n = grid(now_ns, base, cycle) + cycle;
    end
    cuts_before = cuts_seen;
    flat_list(3, 1000, 2000, total);
    change(n + 20_000, total, 0);
    wait_installed();
    wait_ns(3 * total);
    if (cuts_seen == cuts_before) begin
      $error("the extension over a start queued %0d ns ahead cut nothing", lead);
      errors++;
    end
  endtask

  // Restart errors

  localparam longint FarSeconds = 20_000_000_000;
  localparam int unsigned RestartRiseCycles = 100;

  task automatic far_step(longint seconds);
    @(negedge clk);
    far_request = seconds;
    far_pending = 1'b1;
    @(negedge clk);
  endtask

  // Four entries of fixed gates, none of them 8'hA5
  task automatic fixed_list(input logic [7:0] gates, output longint total);
    total = 0;
    for (int i = 0; i < 4; i++) begin
      int interval = 700 + 200 * i;
      put_entry(i, gates_word(gates ^ 8'(i * 'h11)), 32'(interval));
      total += interval;
    end
    admin_len = 4;
    for (int k = 0; k < 16; k++) admin_sub_len[k] = 0;
  endtask

  // A first list is applied a few ns ahead of its wire change, so the model
  // takes it as installed only once its CCT has reached the wire
  task automatic wait_started();
    while (info.config_pending) @(negedge clk);
    wait_ns(100);
    installed = 1'b1;
  endtask

  task automatic start_list(input logic [7:0] gates);
    longint total;
    fixed_list(gates, total);
    change(grid(now_ns + Margin + 5000, 0, 1000), total, 0);
    wait_started();
    wait_ns(3 * total);
  endtask

  task automatic wait_restart(input string label);
    int unsigned waited;
    waited = 0;
    while (!gate.restarting && waited < RestartRiseCycles) begin
      @(negedge clk);
      waited++;
    end
    if (!gate.restarting) begin
      $error("%s: no restart seen", label);
      errors++;
    end
    while (gate.restarting) @(negedge clk);
    wait_ns(2000);
  endtask

  // The model shows the admin states from here on
  task automatic model_stopped();
    segs.delete();
    installed = 1'b0;
  endtask

  task automatic expect_stopped(input string label, input int unsigned errors_expected,
                                input int unsigned changes_expected);
    if (config_errors != errors_expected) begin
      $error("%s: %0d config errors, expected %0d", label, config_errors, errors_expected);
      errors++;
    end
    if (config_changes != changes_expected) begin
      $error("%s: %0d config changes, expected %0d", label, config_changes, changes_expected);
      errors++;
    end
    if (u_engine.running) begin
      $error("%s: a list still reported running", label);
      errors++;
    end
    if (wire_gates !== ctrl.admin_gate_states || gate.hold) begin
      $error("%s: wire gates %h hold %0b, expected the admin states %h without hold", label,
             wire_gates, gate.hold, ctrl.admin_gate_states);
      errors++;
    end
  endtask

  // Step, hold the calculator with the other port once the restart has
  // begun, and step again while the restart waits for its answer
  task automatic busy_step(input longint first, input longint second);
    int unsigned waited;
    far_step(first);
    waited = 0;
    while (!gate.restarting && waited < RestartRiseCycles) begin
      @(negedge clk);
      waited++;
    end
    other_req = '0;
    other_req.valid = 1'b1;
    other_req.cycle = 32'd1000;
    other_req.ref_time = to_time(now_ns);
    while (!cc_req.valid) @(negedge clk);
    far_step(second);
    while (!calc_rsp[1].ready) @(negedge clk);
    @(negedge clk);
    other_req = '0;
  endtask

  task automatic error_cases();
    longint total, cycle, base;
    omp_time_t oper_base, base_time;
    logic [31:0] oper_cycle;
    int unsigned errors_before, changes_before, calc_before, restarts_before;

    ctrl.admin_gate_states = 8'hA5;

    // Running list, stepped 2 x 10^10 s forward: it stops
    start_list(8'hF0);
    oper_base = info.oper_base_time;
    oper_cycle = info.oper_cycle_time;
    errors_before = config_errors;
    changes_before = config_changes;
    far_step(FarSeconds);
    model_stopped();
    wait_restart("far step of a running list");
    expect_stopped("far step of a running list", errors_before + 1, changes_before);
    if (info.oper_base_time != oper_base || info.oper_cycle_time != oper_cycle ||
        info.config_pending) begin
      $error("far step of a running list: operational values or CONFIG_PENDING changed");
      errors++;
    end
    wait_ns(20_000);

    // Back with no list running: nothing happens
    restarts_before = restarts_seen;
    far_step(-FarSeconds);
    wait_ns(20_000);
    expect_no_restart("far step back with the list stopped", restarts_before);
    expect_stopped("far step back with the list stopped", errors_before + 1, changes_before);

    // Change pending beyond the step: it stays and starts at its CCT
    start_list(8'hF0);
    fixed_list(8'h0F, total);
    cycle = total + 500;
    base  = grid(now_ns + 3 * Margin, 0, 1000);
    change(base, cycle, 0, 0, FarSeconds);
    errors_before  = config_errors;
    changes_before = config_changes;
    far_step(FarSeconds);
    while (segs.size() > 1) void'(segs.pop_front());
    installed = 1'b0;
    wait_restart("far step, CCT ahead");
    expect_stopped("far step, CCT ahead", errors_before + 1, changes_before);
    if (!info.config_pending || info.config_change_time != far_time(base, FarSeconds)) begin
      $error("far step, CCT ahead: pending change lost or moved");
      errors++;
    end
    while (info.config_pending) @(negedge clk);
    if (now_ns < base - LatencyNs - 20) begin
      $error("far step, CCT ahead: change took effect at %0d, CCT %0d", now_ns, base);
      errors++;
    end
    wait_started();
    wait_ns(2000);
    if (config_changes != changes_before + 1 || config_errors != errors_before + 1 ||
        !u_engine.running) begin
      $error("far step, CCT ahead: no clean start at CCT");
      errors++;
    end
    base_time = far_time(base, FarSeconds);
    if (info.oper_cycle_time != 32'(cycle) || info.oper_base_time != base_time) begin
      $error("far step, CCT ahead: operational values not those of the change");
      errors++;
    end
    wait_ns(4 * cycle);

    // Back again: the list's base is now 2 x 10^10 s ahead, which stops it too
    errors_before  = config_errors;
    changes_before = config_changes;
    far_step(-FarSeconds);
    model_stopped();
    wait_restart("far step back of a running list");
    expect_stopped("far step back of a running list", errors_before + 1, changes_before);
    wait_idle();

    // Change pending, stepped past its CCT: it takes effect, then stops
    start_list(8'hF0);
    fixed_list(8'h0F, total);
    cycle = total + 700;
    base  = grid(now_ns + 3 * Margin, 0, 1000);
    change(base, cycle, 0);
    errors_before  = config_errors;
    changes_before = config_changes;
    far_step(FarSeconds);
    model_stopped();
    wait_restart("far step past CCT");
    expect_stopped("far step past CCT", errors_before + 1, changes_before + 1);
    if (changed_cycle > error_cycle) begin
      $error("far step past CCT: CONFIG_CHANGED after CONFIG_ERROR");
      errors++;
    end
    base_time = to_time(base);
    if (info.config_pending || info.oper_cycle_time != 32'(cycle) ||
        info.oper_base_time != base_time || info.config_change_time != base_time) begin
      $error("far step past CCT: the change did not become operational");
      errors++;
    end
    wait_idle();
    restarts_before = restarts_seen;
    far_step(-FarSeconds);
    wait_ns(20_000);
    expect_no_restart("far step back after the change stopped", restarts_before);
    expect_stopped("far step back after the change stopped", errors_before + 1, changes_before + 1);

    // A further step while the error is in flight drops it, and the restart
    // of that step decides: back on the old time the list runs on
    start_list(8'hF0);
    errors_before = config_errors;
    changes_before = config_changes;
    calc_before = calc_errors;
    busy_step(FarSeconds, -FarSeconds);
    while (gate.restarting) @(negedge clk);
    wait_ns(2000);
    if (calc_errors == calc_before || config_errors != errors_before ||
        config_changes != changes_before || !u_engine.running) begin
      $error("step back with the error in flight: %0d calculator errors, %0d counted, running %0b",
             calc_errors - calc_before, config_errors - errors_before, u_engine.running);
      errors++;
    end
    wait_ns(4 * total);

    // Further forward again: the new restart fails too, one error in all
    errors_before = config_errors;
    changes_before = config_changes;
    calc_before = calc_errors;
    busy_step(FarSeconds, 1);
    model_stopped();
    while (gate.restarting) @(negedge clk);
    wait_ns(2000);
    if (calc_errors != calc_before + 2) begin
      $error("further far step: %0d calculator errors, expected 2", calc_errors - calc_before);
      errors++;
    end
    expect_stopped("further far step", errors_before + 1, changes_before);
    far_step(-FarSeconds - 1);
    wait_ns(20_000);
    $display("restart errors: %0d calculator errors, %0d config errors, %0d config changes",
             calc_errors, config_errors, config_changes);
  endtask

  initial begin
    longint total, cycle, base, cct, next_start, n;
    int unsigned restarts_before;
    int unsigned cuts_before;

    errors = 0;
    done = 1'b0;
    rst_n = 1'b0;
    now_ns = 999 * Billion + 990_000_000;
    frac_ps = 0;
    step_pending = 1'b0;
    far_sec = 0;
    far_pending = 1'b0;
    other_req = '0;
    last_step_ns = 0;
    last_step_size = 0;
    checking = 1'b0;
    installed = 1'b0;
    tbl_req = '0;
    ctrl = '0;
    ctrl.gate_enable = 1'b1;
    ctrl.admin_gate_states = 8'hFF;
    ctrl.egress_latency = 11'(LatencyNs);
    ctrl.step_threshold = 32'd1000;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // A list from base 1000.0 s, running
    flat_list(6, 200, 900, total);
    cycle = total + 300;
    base  = 1000 * Billion;
    change(base, cycle, 0);
    step(base - now_ns - 30_000);
    checking = 1'b1;
    wait_installed();
    wait_ns(5 * cycle);

    // Below the threshold nothing restarts
    restarts_before = restarts_seen;
    step(-20);
    wait_ns(cycle);
    step(500);
    wait_ns(cycle);
    step(-999);
    wait_ns(cycle);
    expect_no_restart("small steps", restarts_before);

    // Forward to 1000.5 s, then back to 998.5 s, restarts_before OperBaseTime. The
    // restart must land on the grid at once.
    restarts_before = restarts_seen;
    step(1000 * Billion + 500_000_000 - now_ns);
    wait_ns(3 * cycle);
    expect_restart("forward to 1000.5 s", restarts_before);
    restarts_before = restarts_seen;
    step(-2 * Billion);
    wait_ns(3 * cycle);
    expect_restart("back to 998.5 s", restarts_before);
    if (!(now_ns < base)) $fatal(1, "restart case: not before the base");

    // Forward and backward, and a step inside a restart
    restarts_before = restarts_seen;
    step(3_000_000);
    wait_ns(2 * cycle);
    step(-40_000);
    wait_ns(2 * cycle);
    step(77_777);
    repeat (60) @(negedge clk);
    step(-12_345);
    wait_ns(2 * cycle);
    expect_restart("steps in both directions", restarts_before);

    // Hierarchical list, restarts through calls and repeats
    hier_list(total);
    cycle = total - 1500;
    base  = grid(now_ns + Margin + 5000, 0, 1000);
    change(base, cycle, 0);
    wait_installed();
    wait_ns(2 * cycle);
    for (int i = 0; i < 8; i++) begin
      restarts_before = restarts_seen;
      step(longint'($urandom_range(90_000, 2000)) * (($urandom_range(1) == 0) ? -1 : 1));
      wait_ns(longint'($urandom_range(40_000, 20_000)));
      expect_restart($sformatf("hierarchical step %0d", i), restarts_before);
    end

    // Steps while a change is being checked, back and past its CCT
    flat_list(5, 300, 1200, total);
    cycle = total + 200;
    base = grid(now_ns + Margin + 8000, 0, 1000);
    restarts_before = restarts_seen;
    change(base, cycle, 0, -25_000);
    expect_restart("step back during the check", restarts_before);
    wait_installed();
    wait_ns(3 * cycle);
    flat_list(3, 300, 1200, total);
    cycle = total;
    base = grid(now_ns + Margin + 8000, 0, 1000);
    restarts_before = restarts_seen;
    change(base, cycle, 0, base - now_ns + 2 * cycle + 77);
    wait_installed();
    expect_restart("step past CCT during the check", restarts_before);
    wait_ns(3 * cycle);

    // Step during a pending change, backward, then forward past its CCT
    flat_list(4, 300, 1200, total);
    cycle = total;
    base  = grid(now_ns + 2 * Margin, 0, 1000);
    change(base, cycle, 0);
    restarts_before = restarts_seen;
    step(-30_000);
    wait_ns(3000);
    expect_restart("step with a change pending", restarts_before);
    if (!info.config_pending) begin
      $error("pending change lost in a restart");
      errors++;
    end
    wait_installed();
    wait_ns(3 * cycle);
    flat_list(5, 300, 1200, total);
    cycle = total + 100;
    base  = grid(now_ns + 3 * Margin, 0, 1000);
    change(base, cycle, 0);
    restarts_before = restarts_seen;
    step(base - now_ns + 4 * cycle + 123);
    wait_ns(3000);
    expect_restart("step past the CCT", restarts_before);
    if (info.config_pending) begin
      $error("change past its CCT still pending after the restart");
      errors++;
    end
    installed = 1'b1;
    wait_ns(3 * cycle);

    // Extension: CCT 2 us after an old cycle start, within the 3 us extension
    flat_list(5, 1500, 2500, total);
    cycle = total + 500;
    base  = grid(now_ns + Margin + 3000, 0, 1000);
    change(base, cycle, 3000);
    wait_installed();
    wait_ns(2 * cycle);
    next_start = grid(now_ns + 2 * Margin, base, cycle) + cycle;
    flat_list(4, 1000, 3000, total);
    change(next_start + 2000, total, 0);
    wait_installed();
    wait_ns(3 * total);

    // Truncation: 5 us after a start is beyond the 0 us extension. This list
    // brings a 2.5 us extension for the next case.
    n = grid(now_ns + 2 * Margin, next_start + 2000, total) + total;
    flat_list(5, 1500, 2500, total);
    cycle = total + 500;
    change(n + 5000, cycle, 2500);
    wait_installed();
    wait_ns(3 * cycle);

    // Restart into the extension: the old list shows its last state
    base = n + 5000;
    n = grid(now_ns + 2 * Margin, base, cycle) + cycle;
    flat_list(4, 1000, 3000, total);
    change(n + 2000, total, 0);
    while (now_ns < n - 6000) @(negedge clk);
    restarts_before = restarts_seen;
    step(n + 800 - now_ns - LatencyNs);
    wait_installed();
    expect_restart("step into the extension", restarts_before);
    wait_ns(3 * total);

    // Cut: a 21 us extension covers a start that the walker has queued 2.7 to
    // 3.2 us ahead when the change becomes pending
    for (int i = 0; i < 5; i++) begin
      cut_case(longint'(2700 + 100 * i));
    end

    // Longest fast-forward: 511 calls of 255 passes, and a step to the end
    // of the cycle
    put_entry(MainDepth, gates_word(8'h5A), 32'd32);
    put_entry(MainDepth + SubDepth, gates_word(8'hA5), 32'd32);
    for (int i = 0; i < 511; i++) begin
      put_entry(i, call_word(i % 2, 255), 32'd0);
    end
    put_entry(511, gates_word(8'h3C), 32'd400);
    admin_len = 512;
    for (int k = 0; k < 16; k++) admin_sub_len[k] = 0;
    admin_sub_len[0] = 1;
    admin_sub_len[1] = 1;
    cycle = 511 * 255 * 32 + 400;
    base = grid(now_ns + Margin + 3000, 0, 1000) + 1000;
    change(base, cycle, 0);
    wait_installed();
    wait_ns(20_000);
    base = grid(now_ns, base, cycle) + 2 * cycle - 300 - LatencyNs;
    step(base - now_ns);
    wait_ns(30_000);
    if (longest_restart < 4000) begin
      $error("longest fast-forward took only %0d cycles", longest_restart);
      errors++;
    end

    // Restarts that the calculator answers with an error
    error_cases();

    checking = 1'b0;
    if (checked < 10_000) begin
      $error("restart case: only %0d wire samples checked", checked);
      errors++;
    end
    $display(
        "restart cases: %0d samples checked, %0d restarts, %0d cuts, longest restart %0d cycles",
        checked, restarts_seen, cuts_seen, longest_restart);
    done = 1'b1;
  end

endmodule
