// Unit test of the gate list walker, list RAM and config change control
module tb_gcl_walker;
  import omp_pkg::*;

  localparam omp_cfg_t CFG = OmpDefaultCfg;
  localparam realtime ClockPeriod = 1.876ns;
  localparam int unsigned WatchdogCycles = 1_500_000;
  localparam int unsigned MainDepth = CFG.main_list_depth;
  localparam int unsigned SubCount = CFG.sub_list_count;
  localparam int unsigned SubDepth = CFG.sub_list_depth;
  localparam int unsigned Entries = MainDepth + SubCount * SubDepth;
  localparam int unsigned AddrWidth = $clog2(Entries) + 1;
  localparam int unsigned SubTotalWidth = 32 + $clog2(SubDepth);
  localparam longint Billion = longint'(NsPerSecond);
  localparam longint Margin = longint'(ConfigChangeMarginNs);
  localparam int unsigned HorizonBytes = CFG.max_frame_bytes + PreambleBytes + 12 + GuardSlackBytes;
  localparam longint HorizonSlackNs = 64;
  localparam longint LeadToleranceNs = 500;
  localparam int unsigned RefusalTimeout = 6_000;
  localparam int unsigned BurstStallCycles = 6_000;
  localparam int unsigned BurstRunMin = 50;

  logic clk;
  logic rst_n;

  // Time base, 1.876 ns a clock
  longint now_ns;
  int frac_ps;
  omp_time_t ptp_time;

  function automatic omp_time_t to_time(longint total);
    omp_time_t t;
    t.sec = 48'(total / Billion);
    t.ns  = 32'(total % Billion);
    return t;
  endfunction

  function automatic longint to_ns(omp_time_t t);
    return longint'(t.sec) * Billion + longint'(t.ns);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    if (frac_ps + 876 >= 1000) begin
      now_ns  <= now_ns + 2;
      frac_ps <= frac_ps + 876 - 1000;
    end else begin
      now_ns  <= now_ns + 1;
      frac_ps <= frac_ps + 876;
    end
  end

  assign ptp_time = to_time(now_ns);

  // Devices under test
  omp_gcl_ctrl_t ctrl;
  omp_speed_e speed;
  omp_tbl_req_t tbl_req;
  omp_tbl_rsp_t tbl_rsp;
  omp_cc_req_t cc_req;
  omp_cc_rsp_t cc_rsp;

  logic rd_req;
  logic [AddrWidth-1:0] rd_addr;
  omp_gcl_op_e rd_op;
  logic [NumClasses-1:0] rd_gates;
  logic [3:0] rd_sub;
  logic [7:0] rd_repeat;
  logic [31:0] rd_interval;
  logic check_start, check_done, check_ok;
  logic admin_hold, admin_lock, withdraw, swap, oper_bank, busy;
  logic [SubCount-1:0][SubTotalWidth-1:0] sub_total;
  logic pend_valid;
  omp_time_t pend_cct;
  logic [31:0] pend_cycle;
  logic [9:0] pend_list_len;
  logic [9:0] check_list_len;
  logic [SubCount-1:0][5:0] check_sub_len;
  logic [SubCount-1:0][5:0] pend_sub_len;
  logic walker_switch, walker_running;
  logic cct_applied;
  logic cap_valid;
  logic cap_first;
  omp_time_t cap_time;
  logic running;
  omp_gcl_info_t info;
  logic config_error, config_changed;
  logic event_valid, event_ready;
  omp_gcl_event_t event_flat;
  omp_time_t walk_pos;
  logic [SubCount-1:0][SubTotalWidth-1:0] pend_total;
  logic [1:0][SubCount-1:0][SubTotalWidth-1:0] totals;

  assign sub_total  = totals[0];
  assign pend_total = totals[1];
  logic judged, resumed;
  logic cut_req, cut_done;
  omp_time_t pend_limit;
  logic flush, restart, restart_run, restart_new, restart_hold, restart_bank;
  omp_time_t restart_start;
  logic [31:0] restart_target, restart_cycle;
  logic [9:0] restart_list_len;
  logic [SubCount-1:0][5:0] restart_sub_len;
  logic restarting, restarted;

  omp_gcl_lists #(
      .CFG(CFG)
  ) u_lists (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tbl_req_i       (tbl_req),
      .tbl_rsp_o       (tbl_rsp),
      .admin_hold_i    (admin_hold),
      .admin_lock_i    (admin_lock),
      .withdraw_o      (withdraw),
      .rd_req_i        (rd_req),
      .rd_addr_i       (rd_addr),
      .rd_op_o         (rd_op),
      .rd_gates_o      (rd_gates),
      .rd_sub_o        (rd_sub),
      .rd_repeat_o     (rd_repeat),
      .rd_interval_o   (rd_interval),
      .check_start_i   (check_start),
      .check_list_len_i(check_list_len),
      .check_sub_len_i (check_sub_len),
      .check_done_o    (check_done),
      .check_ok_o      (check_ok),
      .swap_i          (swap),
      .oper_bank_o     (oper_bank),
      .busy_o          (busy),
      .sub_total_o     (totals)
  );

  omp_gcl_control #(
      .CFG(CFG)
  ) u_control (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctrl_i            (ctrl),
      .ptp_time_i        (ptp_time),
      .check_start_o     (check_start),
      .check_list_len_o  (check_list_len),
      .check_sub_len_o   (check_sub_len),
      .admin_hold_o      (admin_hold),
      .admin_lock_o      (admin_lock),
      .withdraw_i        (withdraw),
      .check_done_i      (check_done),
      .check_ok_i        (check_ok),
      .busy_i            (busy),
      .swap_o            (swap),
      .cc_req_o          (cc_req),
      .cc_rsp_i          (cc_rsp),
      .pend_valid_o      (pend_valid),
      .pend_cct_o        (pend_cct),
      .pend_cycle_o      (pend_cycle),
      .pend_list_len_o   (pend_list_len),
      .pend_sub_len_o    (pend_sub_len),
      .switch_i          (walker_switch),
      .cct_applied_i     (cct_applied),
      .cap_valid_o       (cap_valid),
      .cap_first_o       (cap_first),
      .cap_time_o        (cap_time),
      .running_o         (running),
      .oper_gates_i      ('0),
      .info_o            (info),
      .config_error_o    (config_error),
      .config_changed_o  (config_changed),
      .step_i            (1'b0),
      .walker_running_i  (walker_running),
      .oper_bank_i       (oper_bank),
      .judged_i          (judged),
      .resumed_i         (resumed),
      .applied_i         (1'b0),
      .pend_limit_o      (pend_limit),
      .flush_o           (flush),
      .restart_o         (restart),
      .restart_run_o     (restart_run),
      .restart_new_o     (restart_new),
      .restart_hold_o    (restart_hold),
      .restart_start_o   (restart_start),
      .restart_target_o  (restart_target),
      .restart_bank_o    (restart_bank),
      .restart_list_len_o(restart_list_len),
      .restart_sub_len_o (restart_sub_len),
      .restart_cycle_o   (restart_cycle),
      .restarting_o      (restarting),
      .restarted_o       (restarted)
  );

  // Without a scheduler, every cut search answers at once and finds nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_done <= 1'b0;
    end else begin
      cut_done <= cut_req;
    end
  end

  omp_gcl_walker #(
      .CFG(CFG)
  ) u_walker (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ptp_time_i        (ptp_time),
      .speed_i           (speed),
      .egress_latency_i  (ctrl.egress_latency),
      .pend_valid_i      (pend_valid),
      .pend_cct_i        (pend_cct),
      .pend_cycle_i      (pend_cycle),
      .pend_list_len_i   (pend_list_len),
      .pend_sub_len_i    (pend_sub_len),
      .pend_limit_i      (pend_limit),
      .judged_o          (judged),
      .cut_req_o         (cut_req),
      .sched_idle_i      (1'b1),
      .cut_done_i        (cut_done),
      .cut_hit_i         (1'b0),
      .flush_i           (flush),
      .restart_i         (restart),
      .restart_run_i     (restart_run),
      .restart_new_i     (restart_new),
      .restart_hold_i    (restart_hold),
      .restart_start_i   (restart_start),
      .restart_target_i  (restart_target),
      .restart_bank_i    (restart_bank),
      .restart_list_len_i(restart_list_len),
      .restart_sub_len_i (restart_sub_len),
      .restart_cycle_i   (restart_cycle),
      .sub_total_i       (restart_new ? pend_total : sub_total),
      .resumed_o         (resumed),
      .switch_o          (walker_switch),
      .running_o         (walker_running),
      .rd_req_o          (rd_req),
      .rd_addr_o         (rd_addr),
      .rd_op_i           (rd_op),
      .rd_gates_i        (rd_gates),
      .rd_sub_i          (rd_sub),
      .rd_repeat_i       (rd_repeat),
      .rd_interval_i     (rd_interval),
      .event_valid_o     (event_valid),
      .event_ready_i     (event_ready),
      .event_o           (event_flat),
      .walk_pos_o        (walk_pos)
  );

  // Whole engine: extension, cut and time steps, run alongside
  bit restart_done;
  int restart_errors;

  tb_gcl_restart u_restart (
      .clk   (clk),
      .done  (restart_done),
      .errors(restart_errors)
  );

  // Test state
  int unsigned errors;
  int unsigned cycles;
  int unsigned events_checked;
  int unsigned refusals_seen;
  int unsigned changes_seen;
  longint min_lead;
  longint horizon_ns;
  bit check_lead;
  int unsigned ready_percent;

  // Shadow of what the admin and operational banks should hold
  logic [31:0] admin_ctrl[Entries];
  logic [31:0] admin_interval[Entries];
  logic [9:0] admin_len;
  logic [SubCount-1:0][5:0] admin_sub_len;

  // Expected schedule: one segment per accepted list, from its CCT on
  typedef struct {
    longint cct;
    longint cycle;
    longint offset[$];
    logic [NumClasses-1:0] gates[$];
    logic [1:0] op[$];
  } segment_t;

  segment_t segments[$];
  int model_seg;
  longint model_start;
  int model_index;
  bit model_new;
  bit model_live;
  bit pending_open;

  typedef struct {
    longint at;
    logic [NumClasses-1:0] gates;
    logic [1:0] op;
    bit first;
    bit cct;
  } expect_t;

  // Flat expansion of the admin shadow, cut where the cycle ends
  function automatic void expand(input longint cct, input longint cycle, output segment_t seg);
    longint offset;
    seg.cct = cct;
    seg.cycle = cycle;
    seg.offset = {};
    seg.gates = {};
    seg.op = {};
    offset = 0;
    for (int i = 0; i < int'(admin_len); i++) begin
      if (admin_ctrl[i][1:0] == 2'd3) begin
        int k = int'(admin_ctrl[i][19:16]);
        int reps = int'(admin_ctrl[i][31:24]);
        for (int r = 0; r < reps; r++) begin
          for (int j = 0; j < int'(admin_sub_len[k]); j++) begin
            int e = MainDepth + k * SubDepth + j;
            if (offset >= cycle) return;
            seg.offset.push_back(offset);
            seg.gates.push_back(admin_ctrl[e][15:8]);
            seg.op.push_back(admin_ctrl[e][1:0]);
            offset += longint'(admin_interval[e]);
          end
        end
      end else begin
        if (offset >= cycle) return;
        seg.offset.push_back(offset);
        seg.gates.push_back(admin_ctrl[i][15:8]);
        seg.op.push_back(admin_ctrl[i][1:0]);
        offset += longint'(admin_interval[i]);
      end
    end
  endfunction

  // Next expected event from a model state, without committing it
  function automatic void model_peek(output expect_t ev, inout int seg, inout longint start,
                                     inout int index, inout bit fresh);
    for (int guard = 0; guard < 100000; guard++) begin
      longint at;
      if (index >= segments[seg].offset.size()) begin
        start += segments[seg].cycle;
        index = 0;
        continue;
      end
      at = start + segments[seg].offset[index];
      if ((seg + 1 < segments.size()) && (at >= segments[seg+1].cct)) begin
        seg += 1;
        start = segments[seg].cct;
        index = 0;
        fresh = 1'b1;
        continue;
      end
      ev.at = at;
      ev.gates = segments[seg].gates[index];
      ev.op = segments[seg].op[index];
      ev.first = index == 0;
      ev.cct = fresh;
      index += 1;
      fresh = 1'b0;
      return;
    end
    $fatal(1, "model found no next event");
  endfunction

  // Event checker
  always @(posedge clk) begin
    if (rst_n && event_valid && event_ready) begin
      expect_t ev;
      longint  lead;
      if (!model_live) begin
        $error("event at %0d with no list expected", to_ns(event_flat.at));
        errors++;
      end else begin
        model_peek(ev, model_seg, model_start, model_index, model_new);
        if ((to_ns(
                event_flat.at
            ) != ev.at) || (event_flat.gates != ev.gates) || (event_flat.op != ev.op) ||
                (event_flat.first != ev.first) || (event_flat.cct != ev.cct)) begin
          $error(
              "event %0d: got at %0d gates %h op %0d first %0b cct %0b, expected at %0d gates %h op %0d first %0b cct %0b",
              events_checked, to_ns(event_flat.at), event_flat.gates, event_flat.op,
              event_flat.first, event_flat.cct, ev.at, ev.gates, ev.op, ev.first, ev.cct);
          errors++;
        end
        lead = to_ns(event_flat.at) - now_ns;
        if (lead > horizon_ns) begin
          $error("event at %0d handed over %0d ns ahead, beyond the horizon %0d", ev.at, lead,
                 horizon_ns);
          errors++;
        end
        if (check_lead && (lead < horizon_ns - LeadToleranceNs)) begin
          $error("walker fell behind: event at %0d handed over only %0d ns ahead", ev.at, lead);
          errors++;
        end
        if (check_lead && (lead < min_lead)) begin
          min_lead = lead;
        end
        events_checked++;
      end
    end
  end

  // First list cap: only with no list running, at CCT once it is known
  int unsigned first_caps;

  always @(posedge clk) begin
    if (rst_n && cap_first) begin
      first_caps++;
      if (running) begin
        $error("first list cap with a list running");
        errors++;
      end
      if (pend_valid && cap_time != info.config_change_time) begin
        $error("first list cap at %0d, CCT %0d", to_ns(cap_time),
               to_ns(info.config_change_time));
        errors++;
      end
    end
  end

  // Longest run of handovers two cycles apart
  int unsigned gap_cycles;
  int unsigned run_length;
  int unsigned best_run;
  bit measure_rate;

  always @(posedge clk) begin
    gap_cycles++;
    if (rst_n && event_valid && event_ready) begin
      run_length = (gap_cycles == 2) ? run_length + 1 : 1;
      if (measure_rate && (run_length > best_run)) begin
        best_run = run_length;
      end
      gap_cycles = 0;
    end
  end

  // Walker position never passes an event not yet handed over
  always @(posedge clk) begin
    if (rst_n && model_live && walker_running) begin
      expect_t ev;
      int seg;
      longint start;
      int index;
      bit fresh;
      seg   = model_seg;
      start = model_start;
      index = model_index;
      fresh = model_new;
      model_peek(ev, seg, start, index, fresh);
      if (to_ns(walk_pos) > ev.at) begin
        $error("walk_pos %0d beyond the next event %0d", to_ns(walk_pos), ev.at);
        errors++;
      end
    end
  end

  // Stub scheduler: random backpressure, applies the CCT events on time
  longint cct_queue[$];

  always @(negedge clk) begin
    event_ready <= ($urandom_range(99) < ready_percent);
    cct_applied <= 1'b0;
    if ((cct_queue.size() != 0) &&
        (now_ns + 2 >= cct_queue[0] - longint'(ctrl.egress_latency))) begin
      cct_applied <= 1'b1;
      void'(cct_queue.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n && event_valid && event_ready && event_flat.cct) begin
      cct_queue.push_back(to_ns(event_flat.at));
    end
  end

  // Stub calculator
  int calc_wait;
  bit calc_error;

  always @(negedge clk) begin
    cc_rsp <= '0;
    if (!rst_n) begin
      calc_wait <= -1;
    end else if (cc_req.valid && !cc_rsp.ready) begin
      if (calc_wait < 0) begin
        calc_wait <= $urandom_range(80, 5);
      end else if (calc_wait == 0) begin
        longint base, ref_time, cycle, rem;
        base = to_ns(cc_req.base);
        ref_time = to_ns(cc_req.ref_time);
        cycle = longint'(cc_req.cycle);
        cc_rsp.ready <= 1'b1;
        cc_rsp.error <= calc_error;
        if (base >= ref_time) begin
          cc_rsp.cct <= cc_req.base;
        end else begin
          rem = (ref_time - base) % cycle;
          cc_rsp.cct <= to_time(rem == 0 ? ref_time : ref_time + cycle - rem);
        end
        calc_wait <= -1;
      end else begin
        calc_wait <= calc_wait - 1;
      end
    end
  end

  // Counters of engine events
  always @(posedge clk) begin
    if (rst_n && config_error) refusals_seen++;
    if (rst_n && config_changed) changes_seen++;
    cycles++;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: test still running after %0d cycles", cycles);
    end
  end

  // Table port
  task automatic tbl_access(input bit write, input bit oper, input int entry, input bit word,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    @(negedge clk);
    tbl_req.valid = 1'b1;
    tbl_req.write = write;
    tbl_req.addr  = 14'((int'(oper) << 11) | (entry << 1) | int'(word));
    tbl_req.wdata = wdata;
    do @(posedge clk); while (!tbl_rsp.ready);
    rdata = tbl_rsp.rdata;
    @(negedge clk);
    tbl_req = '0;
  endtask

  task automatic write_entry(input int entry, input logic [31:0] ctrl_word,
                             input logic [31:0] interval);
    logic [31:0] unused;
    tbl_access(1'b1, 1'b0, entry, 1'b0, ctrl_word, unused);
    tbl_access(1'b1, 1'b0, entry, 1'b1, interval, unused);
    admin_ctrl[entry] = ctrl_word & 32'hFF0F_FF03;
    admin_interval[entry] = interval;
  endtask

  function automatic logic [31:0] set_word(logic [1:0] op, logic [7:0] gates);
    return {8'h0, 8'h0, gates, 6'h0, op};
  endfunction

  function automatic logic [31:0] call_word(int sub, int reps);
    return {8'(reps), 4'h0, 4'(sub), 8'h0, 6'h0, 2'd3};
  endfunction

  task automatic random_leaf(input int entry, input int max_interval);
    write_entry(entry, set_word(2'($urandom_range(2)), 8'($urandom)), 32'($urandom_range(
                max_interval, MinIntervalNs)));
  endtask

  // Readback of the list just made operational, through both windows, and
  // the sub-list totals recorded by its check
  task automatic check_banks();
    logic [31:0] rdata;
    int used[$];
    longint totals[SubCount];
    foreach (totals[k]) totals[k] = 0;
    for (int i = 0; i < int'(admin_len); i++) begin
      if (admin_ctrl[i][1:0] == 2'd3) begin
        int k;
        k = int'(admin_ctrl[i][19:16]);
        totals[k] = 0;
        for (int j = 0; j < int'(admin_sub_len[k]); j++) begin
          totals[k] += longint'(admin_interval[MainDepth+k*SubDepth+j]);
        end
      end
    end
    foreach (totals[k]) begin
      if (longint'(sub_total[k]) != totals[k]) begin
        $error("sub-list %0d total %0d, expected %0d", k, sub_total[k], totals[k]);
        errors++;
      end
    end
    for (int i = 0; i < int'(admin_len); i++) begin
      used.push_back(i);
      if (admin_ctrl[i][1:0] == 2'd3) begin
        int k = int'(admin_ctrl[i][19:16]);
        for (int j = 0; j < int'(admin_sub_len[k]); j++)
        used.push_back(MainDepth + k * SubDepth + j);
      end
    end
    foreach (used[n]) begin
      for (int oper = 0; oper < 2; oper++) begin
        tbl_access(1'b0, 1'(oper), used[n], 1'b0, '0, rdata);
        if (rdata != admin_ctrl[used[n]]) begin
          $error("bank %0d entry %0d control %h, expected %h", oper, used[n], rdata,
                 admin_ctrl[used[n]]);
          errors++;
        end
        tbl_access(1'b0, 1'(oper), used[n], 1'b1, '0, rdata);
        if (rdata != admin_interval[used[n]]) begin
          $error("bank %0d entry %0d interval %0d, expected %0d", oper, used[n], rdata,
                 admin_interval[used[n]]);
          errors++;
        end
      end
    end
  endtask

  task automatic set_admin(input longint base, input longint cycle);
    @(negedge clk);
    ctrl.admin_list_len = admin_len;
    ctrl.admin_sub_len = admin_sub_len;
    ctrl.admin_base_time = to_time(base);
    ctrl.admin_cycle_time = 32'(cycle);
  endtask

  // Config change the model expects to be accepted. The request time is the
  // time of the cycle in which the pulse is seen.
  task automatic request_change(input longint base, input longint cycle, input bit replace);
    segment_t seg;
    longint   cct;
    longint   reference;
    set_admin(base, cycle);
    ctrl.config_change = 1'b1;
    @(posedge clk);
    reference = now_ns + Margin;
    @(negedge clk);
    ctrl.config_change = 1'b0;
    if (base >= reference) begin
      cct = base;
    end else begin
      longint rem = (reference - base) % cycle;
      cct = (rem == 0) ? reference : reference + cycle - rem;
    end
    expand(cct, cycle, seg);
    if (replace) begin
      void'(segments.pop_back());
    end
    segments.push_back(seg);
    if (!model_live) begin
      model_seg   = 0;
      model_start = cct;
      model_index = 0;
      model_new   = 1'b1;
      model_live  = 1'b1;
    end
    $display("change requested at %0d: base %0d cycle %0d cct %0d, %0d flat entries", now_ns, base,
             cycle, cct, seg.offset.size());
  endtask

  task automatic wait_change_done();
    int start_changes;
    start_changes = changes_seen;
    while (changes_seen == start_changes) @(posedge clk);
    @(negedge clk);
    while (busy) @(negedge clk);
  endtask

  // Refused config change: error raised, nothing pending, nothing swapped
  task automatic expect_refusal(input string rule, input longint base, input longint cycle,
                                input bit after_check = 1'b0);
    int refusals_before;
    int changes;
    int waited;
    refusals_before = refusals_seen;
    changes = changes_seen;
    waited = 0;
    set_admin(base, cycle);
    ctrl.config_change = 1'b1;
    @(negedge clk);
    ctrl.config_change = 1'b0;
    while ((refusals_seen == refusals_before) && (waited < RefusalTimeout)) begin
      @(negedge clk);
      if (info.config_pending && !after_check) begin
        $error("%s: CONFIG_PENDING rose", rule);
        errors++;
      end
      waited++;
    end
    if (refusals_seen == refusals_before) begin
      $error("%s: change not refused", rule);
      errors++;
    end
    if (changes_seen != changes) begin
      $error("%s: a refused change took effect", rule);
      errors++;
    end
    @(negedge clk);
    if (info.config_pending) begin
      $error("%s: CONFIG_PENDING still set after the refusal", rule);
      errors++;
    end
    $display("refused as expected: %s", rule);
  endtask

  task automatic run_for(longint ns);
    longint stop;
    stop = now_ns + ns;
    while (now_ns < stop) @(negedge clk);
  endtask

  // Small list of leaves, and its flat length in ns
  task automatic flat_list(input int count, input int max_interval, output longint total);
    total = 0;
    for (int i = 0; i < count; i++) begin
      random_leaf(i, max_interval);
      total += longint'(admin_interval[i]);
    end
    admin_len = 10'(count);
  endtask

  initial begin
    longint total, cycle, base;
    int seed_speed;
    logic [31:0] rdata, saved;

    rst_n = 1'b0;
    now_ns = longint'($urandom_range(2000, 1000)) * Billion + longint'($urandom_range(999_999_999));
    frac_ps = 0;
    ctrl = '0;
    ctrl.gate_enable = 1'b1;
    ctrl.admin_gate_states = 8'hFF;
    ctrl.egress_latency = 11'($urandom_range(2047));
    ctrl.step_threshold = 32'd1000;
    seed_speed = $urandom_range(2);
    speed = omp_speed_e'(seed_speed);
    unique case (speed)
      Speed1G:  horizon_ns = longint'(HorizonBytes) * 8;
      Speed2G5: horizon_ns = (longint'(HorizonBytes) * 16 + 4) / 5;
      default:  horizon_ns = (longint'(HorizonBytes) * 4 + 4) / 5;
    endcase
    horizon_ns += longint'(ctrl.egress_latency) + HorizonSlackNs;
    tbl_req = '0;
    calc_error = 1'b0;
    ready_percent = 70;
    check_lead = 1'b0;
    measure_rate = 1'b0;
    best_run = 0;
    run_length = 0;
    gap_cycles = 0;
    min_lead = 64'h7FFF_FFFF_FFFF_FFFF;
    model_live = 1'b0;
    admin_len = '0;
    admin_sub_len = '0;
    $display("speed %0d, egress latency %0d ns, horizon %0d ns", seed_speed, ctrl.egress_latency,
             horizon_ns);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Flat list with a future base time, cut or held at the cycle end
    flat_list($urandom_range(6, 1), 3000, total);
    case ($urandom_range(
        2
    ))
      0: cycle = total + longint'($urandom_range(2000, 1));
      1:
      cycle = (total > MinIntervalNs) ? longint'($urandom_range(int'(total) - 1, MinIntervalNs)) :
          total;
      default: cycle = total;
    endcase
    base = now_ns + Margin + longint'($urandom_range(20000, 1000));
    request_change(base, cycle, 1'b0);
    wait_change_done();
    check_banks();
    run_for(5 * cycle + 2000);

    // Calls and repeats, base thousands of cycles in the past
    admin_sub_len = '0;
    for (int k = 0; k < 3; k++) begin
      int sub;
      sub = $urandom_range(SubCount - 1);
      admin_sub_len[sub] = 6'($urandom_range(4, 1));
      for (int j = 0; j < int'(admin_sub_len[sub]); j++) begin
        random_leaf(MainDepth + sub * SubDepth + j, 400);
      end
    end
    admin_len = 10'($urandom_range(5, 2));
    total = 0;
    for (int i = 0; i < int'(admin_len); i++) begin
      int sub;
      sub = $urandom_range(SubCount - 1);
      if ((admin_sub_len[sub] != 0) && ($urandom_range(1) == 1)) begin
        write_entry(i, call_word(sub, $urandom_range(3, 1)), $urandom);
      end else begin
        random_leaf(i, 800);
      end
    end
    cycle = longint'($urandom_range(6000, 300));
    base  = now_ns - longint'($urandom_range(5000, 2000)) * cycle - longint'($urandom_range(999));
    request_change(base, cycle, 1'b0);
    wait_change_done();
    check_banks();
    run_for(5 * cycle + 2000);

    // Refusals, one rule at a time, while that list keeps running
    admin_sub_len = '0;
    flat_list(3, 500, total);
    base = now_ns + 4 * Margin;
    cycle = 4000;
    admin_len = 0;
    expect_refusal("empty main list", base, cycle);
    admin_len = 10'(MainDepth + 1);
    expect_refusal("main list over 512", base, cycle);
    admin_len = 3;
    admin_sub_len[5] = 6'(SubDepth + 1);
    write_entry(1, call_word(5, 2), 0);
    expect_refusal("called sub-list over 32", base, cycle);
    admin_sub_len[5] = 0;
    expect_refusal("call of an empty sub-list", base, cycle);
    admin_sub_len[5] = 2;
    write_entry(MainDepth + 5 * SubDepth + 0, set_word(2'd0, 8'h0F), 100);
    write_entry(MainDepth + 5 * SubDepth + 1, call_word(6, 1), 100);
    admin_sub_len[6] = 1;
    write_entry(MainDepth + 6 * SubDepth + 0, set_word(2'd0, 8'hF0), 100);
    expect_refusal("call inside a sub-list", base, cycle);
    write_entry(MainDepth + 5 * SubDepth + 1, set_word(2'd1, 8'h33), 100);
    write_entry(1, call_word(5, 0), 0);
    expect_refusal("repeat of zero", base, cycle);
    write_entry(1, call_word(5, 2), 0);
    write_entry(MainDepth + 5 * SubDepth + 1, set_word(2'd1, 8'h33), MinIntervalNs - 1);
    expect_refusal("short interval in a called sub-list", base, cycle);
    write_entry(MainDepth + 5 * SubDepth + 1, set_word(2'd1, 8'h33), 100);
    write_entry(2, set_word(2'd2, 8'h55), MinIntervalNs - 1);
    expect_refusal("short interval in the main list", base, cycle);
    write_entry(2, set_word(2'd2, 8'h55), 300);
    expect_refusal("cycle time below the minimum", base, MinIntervalNs - 1);
    set_admin(base, cycle);
    ctrl.admin_base_time.ns = 32'(NsPerSecond);
    begin
      int refusals_before;
      refusals_before = refusals_seen;
      ctrl.config_change = 1'b1;
      @(negedge clk);
      ctrl.config_change = 1'b0;
      repeat (RefusalTimeout) @(negedge clk);
      if (refusals_seen == refusals_before) begin
        $error("base nanoseconds over 10^9: change not refused");
        errors++;
      end
    end
    calc_error = 1'b1;
    expect_refusal("calculator error", now_ns - 1000 * cycle, cycle, 1'b1);
    calc_error = 1'b0;

    // A write to the operational window is ignored
    tbl_access(1'b0, 1'b1, 0, 1'b1, '0, saved);
    tbl_access(1'b1, 1'b1, 0, 1'b1, ~saved, rdata);
    tbl_access(1'b0, 1'b1, 0, 1'b1, '0, rdata);
    if (rdata != saved) begin
      $error("write to the operational window took effect");
      errors++;
    end

    // Repeat 255 of a sub-list of 32 ns intervals, plus an uncalled sub-list
    // with a call in it, which is never checked
    admin_sub_len = '0;
    admin_sub_len[9] = 6'($urandom_range(6, 2));
    for (int j = 0; j < int'(admin_sub_len[9]); j++) begin
      write_entry(MainDepth + 9 * SubDepth + j, set_word(2'($urandom_range(2)), 8'($urandom)),
                  MinIntervalNs);
    end
    admin_sub_len[3] = 1;
    write_entry(MainDepth + 3 * SubDepth, call_word(9, 1), 0);
    write_entry(0, set_word(2'd0, 8'h81), 100);
    write_entry(1, call_word(9, 255), 0);
    write_entry(2, set_word(2'd2, 8'h7E), 200);
    admin_len = 3;
    total = 300 + 255 * longint'(admin_sub_len[9]) * MinIntervalNs;
    cycle = $urandom_range(1) ? total + 5000 : total - 2000;
    base = now_ns + Margin + 10000;
    // An admin write withdraws the pending change and is taken, and the
    // same list is then requested again
    request_change(base, cycle, 1'b0);
    tbl_access(1'b0, 1'b0, 0, 1'b1, '0, saved);
    tbl_access(1'b1, 1'b0, 0, 1'b1, saved, rdata);
    if (info.config_pending) begin
      $error("admin write while pending did not withdraw the change");
      errors++;
    end
    request_change(base, cycle, 1'b1);
    wait_change_done();
    check_banks();
    check_lead = 1'b1;
    ready_percent = 60;
    run_for(2 * cycle);
    check_lead = 1'b0;
    ready_percent = 70;
    $display("repeat test: minimum lead %0d ns against a horizon of %0d ns", min_lead, horizon_ns);

    // After a long stall the events now due must come at one every two cycles
    ready_percent = 0;
    repeat (BurstStallCycles) @(negedge clk);
    best_run = 0;
    measure_rate = 1'b1;
    ready_percent = 100;
    repeat (BurstStallCycles / 2) @(negedge clk);
    measure_rate  = 1'b0;
    ready_percent = 70;
    if (best_run < BurstRunMin) begin
      $error("after a stall only %0d events came at one every two cycles", best_run);
      errors++;
    end
    $display("burst after a stall: %0d events at one every two cycles", best_run);

    // A second ConfigChange during the copy-back waits for the copy
    admin_len = 2;
    cycle = 300 + 255 * longint'(admin_sub_len[9]) * MinIntervalNs - 1000;
    begin
      int start_changes;
      start_changes = changes_seen;
      request_change(now_ns + 3 * Margin - 3 * cycle, cycle, 1'b0);
      while (changes_seen == start_changes) @(negedge clk);
    end
    if (!busy) begin
      $error("copy-back not running after the swap");
      errors++;
    end
    cycle = cycle + 3000;
    admin_len = 3;
    base = now_ns + 2 * Margin;
    request_change(base, cycle, 1'b0);
    while (busy) begin
      @(negedge clk);
      if (info.config_pending) begin
        $error("change during the copy-back acted on refusals_before the copy ended");
        errors++;
      end
    end
    wait_change_done();
    check_banks();
    run_for(2 * cycle);

    // A second ConfigChange while one is pending replaces it
    admin_sub_len = '0;
    flat_list(4, 700, total);
    cycle = total + 100;
    request_change(now_ns + 3 * Margin, cycle, 1'b0);
    run_for(3000);
    admin_len = 2;
    cycle = 2 * total;
    request_change(now_ns + 2 * Margin + 5000, cycle, 1'b1);
    wait_change_done();
    check_banks();
    run_for(4 * cycle);

    // Reset in mid-traffic, a table access in the first cycle after it, then
    // a new list. The bank contents survive the reset.
    @(negedge clk);
    rst_n = 1'b0;
    model_live = 1'b0;
    segments.delete();
    cct_queue.delete();
    ctrl.admin_list_len = '0;
    ctrl.admin_sub_len  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tbl_access(1'b1, 1'b0, 0, 1'b1, 32'd777, rdata);
    tbl_access(1'b0, 1'b0, 0, 1'b1, '0, rdata);
    if (rdata != 32'd777) begin
      $error("table write right after reset read back as %0d", rdata);
      errors++;
    end
    admin_sub_len = '0;
    flat_list($urandom_range(6, 2), 2000, total);
    cycle = longint'($urandom_range(int'(total) - 1, MinIntervalNs));
    request_change(now_ns + Margin + 3000, cycle, 1'b0);
    wait_change_done();
    check_banks();
    run_for(4 * cycle);

    if (events_checked < 100) begin
      $error("only %0d events checked", events_checked);
      errors++;
    end
    $display("%0d events checked, %0d refusals, %0d changes, %0d cycles, %0d with a first list cap",
             events_checked, refusals_seen, changes_seen, cycles, first_caps);
    if (first_caps == 0) begin
      $error("no first list cap seen");
      errors++;
    end
    wait (restart_done);
    errors += restart_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
