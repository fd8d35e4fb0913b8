// Unit test of the gate list scheduler
module tb_gcl_sched;
  import omp_pkg::*;

  localparam longint PeriodPs = 1876;
  localparam longint PsPerNs = 1000;
  localparam longint NsPerSec = 1_000_000_000;
  localparam longint Forever = 64'h3fff_ffff_ffff_ffff;
  localparam int MaxEvents = 8192;
  localparam int EpochCycles = 1_500_000;
  localparam int TotalCycles = 12_000_000;
  localparam longint SlackPs = 3000;
  localparam longint MaxOpenPs = longint'(32'hffff_ffff) * PsPerNs;
  localparam longint ReadAllowance = 8;

  typedef enum int {
    EpochNormal,
    EpochDense,
    EpochFar,
    EpochStep
  } epoch_kind_e;

  // Clock and time base
  logic   clk;
  logic   rst_n = 1'b0;
  longint now_ps = 0;
  longint cycle = 0;
  bit     reset_req = 1'b1;
  longint jump_ps = -1;

  initial begin
    clk = 1'b0;
    forever #0.938 clk = ~clk;
  end

  function automatic omp_time_t ns_to_time(longint ns);
    omp_time_t t;
    t.sec = 48'(ns / NsPerSec);
    t.ns  = 32'(ns % NsPerSec);
    return t;
  endfunction

  // Stimulus and DUT
  omp_time_t                             ptp_time;
  omp_speed_e                            speed = Speed10G;
  logic           [          10:0]       egress_latency = '0;
  logic                                  gate_enable = 1'b1;
  logic                                  running = 1'b0;
  logic           [NumClasses-1:0]       idle_gates = '1;
  logic                                  flush = 1'b0;
  logic                                  cut_req = 1'b0;
  omp_time_t                             cut_limit = '0;
  logic                                  cut_done;
  logic                                  cut_hit;
  logic                                  sched_idle;
  logic                                  applied;
  logic                                  event_valid = 1'b0;
  logic                                  event_ready;
  omp_gcl_event_t                        event_data = '0;
  omp_time_t                             walk_pos = '0;
  logic                                  cap_valid = 1'b0;
  logic                                  cap_first = 1'b0;
  omp_time_t                             cap_time = '0;
  omp_speed_e                            cfg_speed = Speed10G;
  logic           [NumClasses-1:0]       cfg_idle = '1;
  logic                                  cct_applied;
  logic           [NumClasses-1:0]       open;
  logic           [NumClasses-1:0][31:0] open_ns;
  logic                                  hold;
  logic           [NumClasses-1:0]       wire_gates;
  logic           [NumClasses-1:0]       oper_gates;

  assign ptp_time = '{
          sec: 48'(now_ps / (NsPerSec * PsPerNs)),
          ns: 32'((now_ps % (NsPerSec * PsPerNs)) / PsPerNs)
      };

  // The engine registers PTP time once before the scheduler sees it
  omp_time_t ptp_time_q;

  always_ff @(posedge clk) begin
    ptp_time_q <= ptp_time;
  end

  omp_gcl_sched dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ptp_time_i      (ptp_time_q),
      .speed_i         (speed),
      .egress_latency_i(egress_latency),
      .gate_enable_i   (gate_enable),
      .running_i       (running),
      .idle_gates_i    (idle_gates),
      .flush_i         (flush),
      .view_zero_i     (1'b0),
      .cut_req_i       (cut_req),
      .cut_limit_i     (cut_limit),
      .cut_done_o      (cut_done),
      .cut_hit_o       (cut_hit),
      .idle_o          (sched_idle),
      .applied_o       (applied),
      .event_valid_i   (event_valid),
      .event_ready_o   (event_ready),
      .event_i         (event_data),
      .walk_pos_i      (walk_pos),
      .cap_valid_i     (cap_valid),
      .cap_first_i     (cap_first),
      .cap_time_i      (cap_time),
      .cct_applied_o   (cct_applied),
      .open_o          (open),
      .open_ns_o       (open_ns),
      .hold_o          (hold),
      .wire_gates_o    (wire_gates),
      .oper_gates_o    (oper_gates)
  );

  // Schedule of the epoch
  longint            ev_at               [MaxEvents];
  logic        [7:0] ev_gates            [MaxEvents];
  omp_gcl_op_e       ev_op               [MaxEvents];
  bit                ev_first            [MaxEvents];
  bit                ev_hold             [MaxEvents];
  longint            ev_n0               [MaxEvents];
  longint            ev_late             [MaxEvents];
  longint            ev_accepted         [MaxEvents];
  int                ev_next_close       [MaxEvents] [NumClasses];
  int                ev_run_open         [MaxEvents] [NumClasses];
  int                num_events;
  int                send_limit;

  // Epoch settings and progress
  epoch_kind_e       kind;
  longint            latency_ns;
  longint            min_run_ns;
  longint            horizon_ns;
  bit                pos_ahead;
  int                flush_gap;
  longint            disable_start_cycle;
  longint            disable_end_cycle;
  longint            abort_cycle;
  longint            cap_start_cycle;
  longint            cap_end_cycle;
  longint            cap_at_ns;
  bit                first_cap_epoch;
  longint            first_cap_cycle;
  int                sent;
  int                n0_next;
  int                cur;
  int                view_idx;
  int                flush_idx;
  longint            cut_attempt_cycle;
  int                cut_phase;
  int                cut_target;
  int                cut_wait;
  int                cut_idx;
  int                cuts_done;
  longint            cut_resume_ns;
  int                cuts_in_slots;
  longint            last_cut_cycle;
  bit                flush_done;
  bit                list_shown;
  int                cct_pulses;
  longint            cct_cycle;
  bit                cct_caught_up;
  longint            running_at;
  bit                epoch_active;
  longint            last_flush_cycle;
  longint            last_jump_cycle;
  longint            last_step_cycle;
  int                passed_count;
  bit                directed = 1'b0;
  int                step_in_force = -1;
  int                step_passed;
  longint            worst_prefetched = 0;
  longint            worst_beyond = 0;
  int                worst_beyond_passed = 0;
  int                step_beyond;
  int                applied_count;
  longint            skipped = 0;
  longint            next_step_cycle;
  int                steps_done;
  int                steps_passing;
  int                steps_checked;
  longint            last_disable_cycle;
  int                max_outstanding;
  longint            ready_low_cycles;

  // Short histories
  logic        [7:0] open_hist           [        2];
  logic              hold_hist           [        2];
  longint            last_catch_cycle = -1000;
  longint            quiet_pos;
  int                quiet_cycles;

  // Counters
  longint            checks_wire;
  longint            checks_open_ns;
  longint            checks_lower;
  longint            checks_short;
  longint            checks_first;
  int                errors;
  longint            lateness            [        4];

  function automatic longint rand_range(longint lo, longint hi);
    longint span;
    span = hi - lo + 1;
    return lo + longint'({$urandom(), $urandom()} % span);
  endfunction

  function automatic longint pick_interval(epoch_kind_e k);
    int roll;
    if (k == EpochDense) begin
      return 32;
    end
    if (k == EpochFar) begin
      return rand_range(300_000_000, 64'd4_200_000_000);
    end
    roll = $urandom_range(999);
    if (roll < 30) begin
      return rand_range(1, 8);
    end else if (roll < 450) begin
      return rand_range(32, 200);
    end else if (roll < 800) begin
      return rand_range(200, 2000);
    end else if (roll < 960) begin
      return rand_range(2000, 10000);
    end else begin
      return rand_range(10000, 50000);
    end
  endfunction

  // Run lookups, recomputed whenever the schedule changes
  function automatic void index_runs();
    for (int c = 0; c < NumClasses; c++) begin
      int next;
      next = -1;
      for (int i = num_events - 1; i >= 0; i--) begin
        ev_next_close[i][c] = next;
        if (!ev_gates[i][c]) begin
          next = i;
        end
      end
      for (int i = 0; i < num_events; i++) begin
        if (!ev_gates[i][c]) begin
          ev_run_open[i][c] = -1;
        end else if (i > 0 && ev_gates[i-1][c]) begin
          ev_run_open[i][c] = ev_run_open[i-1][c];
        end else begin
          ev_run_open[i][c] = i;
        end
      end
    end
  endfunction

  function automatic void add_events(int count, longint first_at);
    longint at;
    logic [7:0] gates;
    int flip[NumClasses];
    for (int c = 0; c < NumClasses; c++) begin
      flip[c] = $urandom_range(10, 70);
    end
    at = first_at;
    gates = (num_events > 0) ? ev_gates[num_events-1] : 8'($urandom());
    for (int n = 0; n < count && num_events < MaxEvents; n++) begin
      int i;
      int roll;
      i = num_events;
      if (n > 0) begin
        at = at + pick_interval(kind);
      end
      for (int c = 0; c < NumClasses; c++) begin
        if ($urandom_range(99) < flip[c]) begin
          gates[c] = !gates[c];
        end
      end
      ev_at[i] = at;
      ev_gates[i] = gates;
      roll = $urandom_range(99);
      ev_op[i] = (roll < 10) ? OpSetHold : (roll < 20) ? OpSetRelease : OpSetGates;
      ev_first[i] = (n == 0) || ($urandom_range(9) == 0);
      ev_hold[i] = (ev_op[i] == OpSetHold) ? 1'b1 : (ev_op[i] == OpSetRelease) ? 1'b0 :
          (i > 0) ? ev_hold[i-1] : 1'b0;
      ev_n0[i] = -1;
      ev_late[i] = -1;
      ev_accepted[i] = -1;
      num_events++;
    end
    index_runs();
  endfunction

  // A gap in the schedule long enough for a flush or a disable window
  function automatic int find_gap(int from, longint span_ns);
    for (int i = from; i + 1 < send_limit; i++) begin
      if (ev_at[i+1] - ev_at[i] >= span_ns) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic logic [8:0] state_of(int index);
    if (index < 0) begin
      return {1'b0, idle_gates};
    end
    return {ev_hold[index], ev_gates[index]};
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Wire timing and order of applied states
  function automatic void check_wire(longint t_ns);
    logic [8:0] seen;
    int nxt;
    bit can_advance;

    // Events reach their earliest wire cycle
    while (n0_next < send_limit && t_ns >= ev_at[n0_next] - latency_ns) begin
      if (ev_accepted[n0_next] < 0 || ev_accepted[n0_next] + 20 > cycle) begin
        $fatal(1, "stimulus handed event %0d over too late", n0_next);
      end
      ev_n0[n0_next]   = cycle;
      ev_late[n0_next] = cycle + 2;
      if (n0_next > 0 && ev_late[n0_next-1] + 1 > ev_late[n0_next]) begin
        ev_late[n0_next] = ev_late[n0_next-1] + 1;
      end
      // Events passed by a step: the state in force by cycle 2 when it and
      // its successor were prefetched, and as the reads allow when not
      if (cycle == last_step_cycle) begin
        int beyond;
        passed_count++;
        beyond = n0_next + 2 - (applied_count + int'(dut.u_queue.slot_count_q));
        ev_late[n0_next] = cycle + 2;
        if (beyond > 0) begin
          ev_late[n0_next] += longint'(beyond) + ReadAllowance;
        end
        step_beyond = beyond;
      end
      n0_next++;
    end
    if (cycle == last_step_cycle + 1 && passed_count > 0) begin
      step_in_force = n0_next - 1;
      step_passed = step_beyond;
    end

    if (wire_gates !== oper_gates) begin
      fail("oper gates differ from wire gates");
    end
    if (wire_gates !== open_hist[1] && wire_gates !== open_hist[0] &&
        cycle - last_step_cycle > 10 && cycle - last_catch_cycle > 3) begin
      fail("wire gates are not the view of one or two cycles before");
    end

    // While disabled the events still drain, so afterwards the wire may be
    // at any event that has reached its earliest cycle
    if (cycle - last_disable_cycle < 6) begin
      while (cur + 1 < n0_next && ev_late[cur+1] <= cycle) begin
        cur++;
      end
      return;
    end

    checks_wire++;
    // The wire shows the view of one or two cycles before, and the hold
    // comes from whichever of the two matches a state that may show. A state
    // put on the wire at once has no view state before it, so near a
    // catch-up the hold is taken from the state it matches.
    seen = {hold_hist[1], wire_gates};
    if (cur + 1 < n0_next && ev_n0[cur+1] + 2 <= cycle && seen != state_of(cur + 1) &&
        {hold_hist[0], wire_gates} == state_of(cur + 1)) begin
      seen[8] = hold_hist[0];
    end else if (seen != state_of(cur) && !(cur + 1 < n0_next && seen == state_of(cur + 1)) &&
                 wire_gates === open_hist[0]) begin
      seen[8] = hold_hist[0];
    end
    if (cycle - last_catch_cycle < 4) begin
      for (int j = n0_next - 1; j >= cur; j--) begin
        if (j > cur && ev_n0[j] + 2 > cycle) continue;
        if (wire_gates == state_of(j) % 256) begin
          seen[8] = state_of(j) >> 8;
          break;
        end
      end
    end
    if (cycle - last_disable_cycle == 6 && seen != state_of(cur)) begin
      for (int j = cur + 1; j < n0_next; j++) begin
        if (state_of(j) == seen) begin
          cur = j;
          break;
        end
      end
    end
    // A state shows two cycles after its earliest cycle at the soonest
    nxt = cur + 1;
    can_advance = nxt < n0_next && ev_n0[nxt] + 2 <= cycle;
    if (seen != state_of(cur)) begin
      int skip_to;
      // An entry whose successor is due as well need not be shown, so the
      // wire may go on to any entry that is due
      skip_to = -1;
      for (int j = n0_next - 1; j > nxt; j--) begin
        if (ev_n0[j] + 2 > cycle) continue;
        if (state_of(j) == seen || (cycle - last_catch_cycle < 4 && state_of(j) % 256 == seen % 256)) begin
          skip_to = j;
          break;
        end
      end
      if (can_advance && seen == state_of(nxt) && skip_to < 0) begin
        cur = nxt;
        lateness[(cycle-ev_n0[cur]>3)?3 : cycle-ev_n0[cur]]++;
      end else if (skip_to >= 0) begin
        cur = skip_to;
        skipped += cur - nxt;
        lateness[(cycle-ev_n0[cur]>3)?3 : cycle-ev_n0[cur]]++;
      end else begin
        fail($sformatf(
             "wire shows %h, expected %h (event %0d) or %h (event %0d, due %0s)",
             seen,
             state_of(
                 cur
             ),
             cur,
             state_of(
                 nxt
             ),
             nxt,
             can_advance ? "now" : "later"
             ));
        // resynchronize on the next matching state to avoid an error cascade
        while (cur + 1 < n0_next && state_of(
            cur
        ) != seen) begin
          cur++;
        end
      end
    end else if (can_advance && state_of(nxt) == state_of(cur)) begin
      cur = nxt;
    end
    // The latest due entry may carry the state already shown
    if (n0_next - 1 > cur && state_of(n0_next - 1) == seen && ev_n0[n0_next-1] + 2 <= cycle) begin
      skipped += n0_next - 2 - cur;
      cur = n0_next - 1;
    end
    if (step_in_force >= 0 && cur >= step_in_force) begin
      if (step_passed > 0 && cycle - last_step_cycle > worst_beyond) begin
        worst_beyond = cycle - last_step_cycle;
        worst_beyond_passed = step_passed;
      end
      if (step_passed <= 0 && cycle - last_step_cycle > worst_prefetched) begin
        worst_prefetched = cycle - last_step_cycle;
      end
      step_in_force = -1;
    end
    if (n0_next - 1 > cur && ev_late[n0_next-1] <= cycle) begin
      fail($sformatf("event %0d (at %0d ns) not on the wire by its deadline", n0_next - 1,
                     ev_at[n0_next-1]));
      cur = n0_next - 1;
    end
  endfunction

  // Open time against the schedule
  function automatic void check_open_ns(longint t_ps);
    longint view_ps;
    bit list_view;
    bit cap_on;
    bit cap_settled;
    longint cap_left_ps;

    // The flush cycle still shows what was known before it, and a jump of
    // the time base takes the pipeline a few cycles
    if (cycle - last_disable_cycle < 10 || cycle == last_flush_cycle ||
        cycle - last_cut_cycle < 3 ||
        cycle - last_jump_cycle < 12 || cycle - last_step_cycle < 2) begin
      return;
    end
    if (cycle - last_step_cycle < 12) begin
      steps_checked++;
    end

    // A frame decided now reaches the wire two cycles on, and the wire shows
    // a close two cycles after the first sample that reaches it, so the two
    // cancel in the open time
    view_ps = t_ps + latency_ns * PsPerNs;
    list_view = list_shown;

    // The view may show the first list's state put there at once ahead of
    // its cct pulse, and every open time reads 0 in a catch-up
    if (!list_view && cycle - last_catch_cycle < 4) begin
      return;
    end
    if (!list_view) begin
      longint first_left_ps;
      first_left_ps = ev_at[0] * PsPerNs - view_ps;
      if (first_left_ps < 0) begin
        first_left_ps = 0;
      end
      for (int c = 0; c < NumClasses; c++) begin
        longint got_ps;
        got_ps = longint'(open_ns[c]) * PsPerNs;
        if (open[c] !== idle_gates[c] || (!idle_gates[c] && open_ns[c] !== 32'h0)) begin
          fail($sformatf("idle view of class %0d: open %b, open_ns %0d", c, open[c], open_ns[c]));
        end else if (!idle_gates[c]) begin
          continue;
        end else if (!first_cap_epoch) begin
          if (open_ns[c] !== 32'hffff_ffff) begin
            fail($sformatf("idle view of class %0d: open_ns %0d without a first list", c,
                           open_ns[c]));
          end
        end else if (first_cap_cycle >= 0 && cycle >= first_cap_cycle + 8) begin
          // Capped at the first list's CCT
          checks_first++;
          if (got_ps > first_left_ps || got_ps < first_left_ps - SlackPs) begin
            fail($sformatf("idle view of class %0d: open_ns %0d with %0d ps to the first list", c,
                           open_ns[c], first_left_ps));
          end
        end
      end
      return;
    end

    while (view_idx + 1 < num_events && ev_at[view_idx+1] * PsPerNs <= view_ps) begin
      view_idx++;
    end
    if (view_idx < 0 || ev_at[view_idx] * PsPerNs > view_ps) begin
      return;
    end

    cap_on = cap_start_cycle >= 0 && cycle >= cap_start_cycle + 8 && cycle < cap_end_cycle;
    cap_settled = cap_start_cycle < 0 || cycle >= cap_end_cycle + 8 ||
        (cycle >= cap_start_cycle + 8 && cycle < cap_end_cycle);
    cap_left_ps = cap_at_ns * PsPerNs - view_ps;

    for (int c = 0; c < NumClasses; c++) begin
      longint got_ps;
      longint true_ps;
      longint end_ns;
      int close_idx;
      int open_idx;
      bit is_long;
      bit override;

      if (!open[c]) begin
        if (open_ns[c] != 0) begin
          fail($sformatf("closed class %0d has open_ns %0d", c, open_ns[c]));
        end
        continue;
      end
      checks_open_ns++;
      got_ps = longint'(open_ns[c]) * PsPerNs;

      if (!ev_gates[view_idx][c]) begin
        // The view still shows a run that has ended
        if (open_ns[c] != 0) begin
          fail($sformatf("class %0d open_ns %0d after its run ended", c, open_ns[c]));
        end
        continue;
      end

      close_idx = ev_next_close[view_idx][c];
      open_idx = ev_run_open[view_idx][c];
      end_ns = (close_idx < 0) ? Forever : ev_at[close_idx];
      true_ps = (close_idx < 0) ? Forever : end_ns * PsPerNs - view_ps;
      if (cap_on && cap_left_ps < true_ps) begin
        true_ps = cap_left_ps;
      end
      if (true_ps < 0) begin
        true_ps = 0;
      end
      if (got_ps > true_ps) begin
        fail($sformatf("class %0d open_ns %0d overstates %0d ps", c, open_ns[c], true_ps));

        continue;
      end

      // Runs shorter than a minimum frame are left out
      override = open_idx <= 0 ||
          (open_idx <= flush_idx && (close_idx < 0 || close_idx > flush_idx)) ||
          (open_idx < cut_idx && (close_idx < 0 || close_idx >= cut_idx));
      is_long = close_idx < 0 || (end_ns - ev_at[open_idx] >= min_run_ns) || override;
      if (!is_long) begin
        checks_short++;
        if (open_ns[c] != 0) begin
          fail($sformatf(
               "class %0d open_ns %0d in a run of %0d ns", c, open_ns[c], end_ns - ev_at[open_idx]
               ));

        end
        continue;
      end

      // Close to the truth from the first cycle of the run, once its end has
      // been queued for a while and the run before it ended 20 ns earlier
      if (!cap_settled || cycle - last_flush_cycle < 12 || cycle - last_cut_cycle < 12 ||
          cycle - last_step_cycle < 12 || cycle - last_catch_cycle < 3 || true_ps < 10_000 ||
          (open_idx > 0 && ev_at[open_idx] - ev_at[open_idx-1] < 20)) begin
        continue;
      end
      if (close_idx >= 0 && ev_accepted[close_idx] >= 0 && ev_accepted[close_idx] + 10 <= cycle)
      begin
        checks_lower++;
        if (got_ps < true_ps - SlackPs) begin
          fail($sformatf("class %0d open_ns %0d understates %0d ps", c, open_ns[c], true_ps));
        end
      end else if (quiet_cycles >= 12) begin
        longint bound_ps;
        bound_ps = quiet_pos * PsPerNs - view_ps;
        if (cap_on && cap_left_ps < bound_ps) begin
          bound_ps = cap_left_ps;
        end
        if (bound_ps > MaxOpenPs) begin
          bound_ps = MaxOpenPs;
        end
        // Less than a minimum frame from the walker's position reads 0
        if (bound_ps < (min_run_ns + 2) * PsPerNs) begin
          bound_ps = 0;
        end
        checks_lower++;
        if (got_ps < bound_ps - SlackPs) begin
          fail($sformatf(
               "class %0d open_ns %0d below the walker's position by %0d ps",
               c,
               open_ns[c],
               bound_ps - got_ps
               ));
        end
      end
    end
  endfunction

  // Per-cycle model, checks and walker
  longint pos_ns;
  bit     walker_idle;

  always @(posedge clk) begin
    longint t_ps;
    longint t_ns;
    t_ps = now_ps;
    t_ns = t_ps / PsPerNs;

    if (epoch_active) begin
      // Outputs of the cycle that ends here
      if (cct_applied) begin
        cct_pulses++;
        cct_cycle  = cycle;
        cct_caught_up = cycle - last_catch_cycle < 4;
        list_shown = 1'b1;
        if (running_at < 0) begin
          running_at = cycle + 3;
        end
      end
      if (!gate_enable) begin
        last_disable_cycle = cycle;
      end
      if (cycle > 0 && disable_view_expected()) begin
        if (open !== '1 || hold !== 1'b0) begin
          fail("gate disabled but the view is not all open without hold");
        end
        for (int c = 0; c < NumClasses; c++) begin
          if (open_ns[c] !== 32'hffff_ffff) begin
            fail($sformatf("gate disabled but open_ns[%0d] is %0d", c, open_ns[c]));
          end
        end
      end

      check_wire(t_ns);
      check_open_ns(t_ps);
      if (applied) begin
        applied_count++;
      end

      // Walker handshake
      if (event_valid && event_ready) begin
        ev_accepted[sent] = cycle;
        sent++;
      end
      if (sent - cur > max_outstanding) begin
        max_outstanding = sent - cur;
      end
      if (!event_ready) begin
        ready_low_cycles++;
      end

      // Running follows the first cct application
      if (running_at >= 0 && cycle >= running_at) begin
        running <= 1'b1;
      end

      // Flush in a gap
      flush <= 1'b0;
      if (!flush_done && flush_gap >= 0 && t_ns + latency_ns >= ev_at[flush_gap] + 1500) begin
        flush_done = 1'b1;
        flush <= 1'b1;
        last_flush_cycle = cycle + 1;
        flush_idx = flush_gap;
        num_events = flush_gap + 1;
        send_limit = num_events + $urandom_range(40, 120);
        sent = flush_gap + 1;
        add_events(send_limit - num_events + 8, t_ns + latency_ns + rand_range(2500, 6000));
        pos_ns = ev_at[sent];
        walk_pos <= ns_to_time(pos_ns);
      end

      // Cut at the latest queued cycle start. The offer stops and the
      // enqueue pipeline drains first, as the walker does.
      cut_req <= 1'b0;
      if (cut_phase == 0 && cut_attempt_cycle >= 0 && cycle >= cut_attempt_cycle) begin
        // Any of the four latest queued starts, which the table still holds.
        // A start that left a full table never comes back after a cut, so
        // only starts queued since the last cut count.
        int starts_seen;
        int pick;
        starts_seen = 0;
        pick = $urandom_range(3);
        for (int i = sent - 1; i > n0_next + 1 && i >= cut_idx && starts_seen < 4; i--) begin
          if (ev_first[i]) begin
            if (ev_at[i] - latency_ns - t_ns > 300 && ev_accepted[i] >= 0) begin
              cut_target = i;
              cut_phase  = 1;
              cut_wait   = 0;
            end
            if (starts_seen == pick) break;
            starts_seen++;
          end
        end
      end else if (cut_phase == 1) begin
        cut_wait++;
        if (cut_wait == 5) begin
          cut_req   <= 1'b1;
          cut_limit <= ns_to_time(ev_at[cut_target]);
          cut_phase = 2;
        end
      end else if (cut_phase == 2 && cut_done) begin
        if (dut.u_queue.cut_ahead < dut.u_queue.read_ahead) begin
          cuts_in_slots++;
        end
        if (!cut_hit) begin
          fail($sformatf("cut at event %0d found no cycle start", cut_target));
        end
        cut_phase = (cuts_done % 4 == 3) ? 3 : 0;
        cut_attempt_cycle = cycle + $urandom_range(500, 8000);
        cut_idx = cut_target;
        last_cut_cycle = cycle;
        cuts_done++;
        // The walker goes on at CCT, after every event it had handed over or
        // shown as its position
        cut_resume_ns = ((pos_ns > ev_at[sent-1]) ? pos_ns : ev_at[sent-1]) + rand_range(1, 2000);
        num_events = cut_target;
        send_limit = num_events + $urandom_range(40, 120);
        sent = cut_target;
        add_events(send_limit - num_events + 8, cut_resume_ns);
      end

      // Gate disabled for a while, events keep draining
      if (cycle == disable_start_cycle) begin
        gate_enable <= 1'b0;
      end
      if (cycle == disable_end_cycle) begin
        gate_enable <= 1'b1;
      end

      // Cap while a config change would be computed
      if (cycle == cap_start_cycle) begin
        cap_at_ns = t_ns + 20_000 - $urandom_range(0, 15_000);
        cap_valid <= 1'b1;
        cap_time  <= ns_to_time(cap_at_ns);
      end
      if (cycle == cap_end_cycle) begin
        cap_valid <= 1'b0;
      end

      // Cap at the first list's CCT until the list is shown
      if (first_cap_epoch && !list_shown) begin
        if (first_cap_cycle < 0) begin
          first_cap_cycle = cycle;
        end
        cap_first <= 1'b1;
        cap_time  <= ns_to_time(ev_at[0]);
      end else begin
        cap_first <= 1'b0;
      end

      // Offer the next event, nothing in the flush cycle and the one before
      walker_idle = 1'b1;
      if ((flush_done && cycle <= last_flush_cycle) || cut_phase == 1 || cut_phase == 2 ||
          cycle == last_cut_cycle) begin
        event_valid <= 1'b0;
        walker_idle = 1'b0;
      end else if (event_valid && !event_ready) begin
        // Held until taken
        walker_idle = 1'b0;
      end else if (sent < send_limit && ev_at[sent] <= t_ns + horizon_ns && $urandom_range(
              9
          ) != 0) begin
        walker_idle = 1'b0;
        event_valid <= 1'b1;
        event_data <= '{
            at: ns_to_time(ev_at[sent]),
            gates: ev_gates[sent],
            op: ev_op[sent],
            first: ev_first[sent],
            cct: sent == 0
        };
        pos_ns = (pos_ahead && sent + 1 < num_events) ? ev_at[sent+1] : ev_at[sent];
      end else begin
        event_valid <= 1'b0;
        pos_ns = (sent < num_events) ? ev_at[sent] : ev_at[num_events-1];
      end
      walk_pos <= ns_to_time(pos_ns);

      if (walker_idle && pos_ns == quiet_pos) begin
        quiet_cycles++;
      end else begin
        quiet_cycles = 0;
      end
      quiet_pos = pos_ns;
    end

    if (!rst_n && event_ready) begin
      fail("event ready while in reset");
    end

    open_hist[1] = open_hist[0];
    open_hist[0] = open;
    hold_hist[1] = hold_hist[0];
    hold_hist[0] = hold;
    if (dut.catch_up) begin
      last_catch_cycle = cycle;
    end

    if (!epoch_active && !directed) begin
      flush <= 1'b0;
      event_valid <= 1'b0;
      cap_valid <= 1'b0;
      cap_first <= 1'b0;
      gate_enable <= 1'b1;
      running <= 1'b0;
      walk_pos <= ns_to_time(pos_ns);
    end
    rst_n <= !reset_req;
    egress_latency <= 11'(latency_ns);
    speed <= cfg_speed;
    idle_gates <= cfg_idle;
    // Far schedules skip the idle time between events
    if (epoch_active && kind == EpochFar && n0_next < send_limit &&
        ev_accepted[n0_next] >= 0 && ev_accepted[n0_next] + 30 < cycle &&
        ev_at[n0_next] - latency_ns - now_ps / PsPerNs > 30_000 && cycle - last_jump_cycle > 50) begin
      jump_ps = (ev_at[n0_next] - latency_ns - 10_000) * PsPerNs;
      last_jump_cycle = cycle + 1;
    end
    // Forward steps, from a few ns to past several queued events, and now and
    // then a second one a few cycles after the first. A step never passes an
    // event that the walker has not handed over.
    if (epoch_active && kind == EpochStep && cycle >= next_step_cycle && n0_next < send_limit) begin
      longint reach_ns;
      longint step_ns;
      int i;
      reach_ns = Forever;
      for (i = n0_next; i < send_limit; i++) begin
        if (ev_accepted[i] < 0 || ev_accepted[i] + 25 > cycle) begin
          reach_ns = ev_at[i] - latency_ns - now_ps / PsPerNs - 200;
          break;
        end
      end
      case ($urandom_range(3))
        0: step_ns = rand_range(3, 40);
        1: step_ns = rand_range(40, 1000);
        2: step_ns = (n0_next < send_limit) ? ev_at[n0_next] - latency_ns - now_ps / PsPerNs +
            rand_range(0, 400) : 100;
        default: step_ns = rand_range(1000, 12_000);
      endcase
      if (step_ns > reach_ns) begin
        step_ns = reach_ns;
      end
      if (step_ns >= 3) begin
        jump_ps = now_ps + PeriodPs + step_ns * PsPerNs;
        if (n0_next < send_limit && ev_at[n0_next] - latency_ns <= jump_ps / PsPerNs) begin
          steps_passing++;
        end
        last_step_cycle = cycle + 1;
        passed_count = 0;
        steps_done++;
      end
      next_step_cycle = cycle + (($urandom_range(3) == 0) ? $urandom_range(2, 9) :
          $urandom_range(200, 3000));
    end
    if (jump_ps >= 0) begin
      now_ps <= jump_ps;
      jump_ps = -1;
    end else begin
      now_ps <= now_ps + PeriodPs;
    end
    cycle <= cycle + 1;
    if (cycle > TotalCycles) begin
      $fatal(1, "watchdog: test ran past %0d cycles", TotalCycles);
    end
  end

  // The enable is registered once on its way to the view
  logic enable_q;
  always @(posedge clk) begin
    enable_q <= gate_enable;
  end

  function automatic bit disable_view_expected();
    return !enable_q;
  endfunction

  // One epoch: reset, configure, run a schedule
  task automatic run_epoch(epoch_kind_e epoch_kind, longint latency, omp_speed_e link_speed);
    longint start_ns;
    longint deadline;
    int count;

    epoch_active = 1'b0;
    reset_req = 1'b1;
    repeat (3) @(posedge clk);

    kind = epoch_kind;
    latency_ns = latency;
    cfg_speed = link_speed;
    cfg_idle = 8'($urandom());
    min_run_ns = (link_speed == Speed10G) ? 68 : (link_speed == Speed2G5) ? 269 : 672;
    horizon_ns = (kind == EpochFar) ? 64'd4_200_000_000 : (kind == EpochDense) ?
        500_000 : ($urandom_range(2) == 0) ? 3_000 : ($urandom_range(1) == 0) ? 20_000 : 400_000;
    pos_ahead = $urandom_range(1);

    // Start somewhere in a second, often just before it turns
    if ($urandom_range(1) == 0) begin
      start_ns = longint'($urandom_range(100, 4000)) * NsPerSec + NsPerSec -
          rand_range(10_000, 200_000);
    end else begin
      start_ns = longint'($urandom_range(100, 4000)) * NsPerSec + rand_range(0, NsPerSec - 1);
    end
    jump_ps = start_ns * PsPerNs;
    pos_ns  = start_ns;
    repeat (2) @(posedge clk);

    num_events = 0;
    count = (kind == EpochDense) ? 1600 : (kind == EpochFar) ? 150 : $urandom_range(150, 260);
    send_limit = count;
    add_events(count + 8, start_ns + latency + 4_000 + rand_range(0, 2000));
    if (kind == EpochFar) begin
      // One run of class 0 lasts 256 s and 10 ns, so its seconds wrap in
      // an eight-bit field and only the nanoseconds are left to compare
      int close_at;
      longint shift;
      close_at = 2;
      while (close_at + 1 < count && ev_at[close_at] - ev_at[1] < 256 * NsPerSec) begin
        close_at++;
      end
      shift = ev_at[close_at] - (ev_at[1] + 256 * NsPerSec + 10);
      for (int i = close_at; i < num_events; i++) begin
        ev_at[i] -= shift;
      end
      for (int i = 0; i < num_events; i++) begin
        ev_gates[i][0] = i > 0 && i < close_at;
      end
      index_runs();
    end
    sent = 0;
    applied_count = 0;
    n0_next = 0;
    cur = -1;
    view_idx = -1;
    flush_idx = -1;
    cut_phase = 0;
    cut_idx = -1;
    last_cut_cycle = -1000;
    flush_done = 1'b0;
    list_shown = 1'b0;
    cct_pulses = 0;
    cct_cycle = -1;
    running_at = -1;
    last_flush_cycle = -1000;
    last_jump_cycle = -1000;
    last_step_cycle = -1000;
    next_step_cycle = cycle + 3000;
    last_disable_cycle = -1000;
    max_outstanding = 0;
    ready_low_cycles = 0;
    pos_ns = start_ns;
    quiet_pos = start_ns;
    quiet_cycles = 0;

    flush_gap = (kind == EpochNormal && $urandom_range(2) != 0) ? find_gap(10, 5_000) : -1;
    cut_attempt_cycle = (kind == EpochNormal && flush_gap < 0) ?
        cycle + $urandom_range(2000, 40_000) : -1;
    if (kind == EpochNormal && $urandom_range(1) == 0) begin
      disable_start_cycle = cycle + 2000 + $urandom_range(0, 100_000);
      disable_end_cycle   = disable_start_cycle + $urandom_range(100, 3000);
    end else begin
      disable_start_cycle = -1;
      disable_end_cycle   = -1;
    end
    abort_cycle = (kind == EpochNormal && $urandom_range(3) == 0) ?
        cycle + $urandom_range(20_000, 200_000) : -1;
    first_cap_epoch = $urandom_range(1);
    first_cap_cycle = -1;
    if (kind != EpochFar && !first_cap_epoch && $urandom_range(1) == 0) begin
      cap_start_cycle = cycle + 4000 + $urandom_range(0, 40_000);
      cap_end_cycle   = cap_start_cycle + $urandom_range(500, 6000);
    end else begin
      cap_start_cycle = -1;
      cap_end_cycle   = -1;
    end

    $display(
        "epoch: %s latency %0d ns, %s, %0d events, horizon %0d ns, flush %0d, disable %0d, cap %0d, first cap %0d, abort %0d",
        kind.name(), latency, link_speed.name(), count, horizon_ns, flush_gap, disable_start_cycle,
        cap_start_cycle, first_cap_epoch, abort_cycle);

    reset_req = 1'b0;
    repeat (8) @(posedge clk);
    epoch_active = 1'b1;

    deadline = cycle + EpochCycles;
    while (!(n0_next >= send_limit && cur >= send_limit - 1 &&
             cycle > ev_late[send_limit-1] + 4) && cycle != abort_cycle) begin
      @(posedge clk);
      if (cycle > deadline) begin
        $fatal(1, "watchdog: epoch stuck with %0d of %0d events sent, %0d on the wire", sent,
               send_limit, cur + 1);
      end
    end
    epoch_active = 1'b0;

    // A reset in mid-traffic ends the epoch early
    if (cycle == abort_cycle) begin
      $display("  aborted by reset with %0d events sent, %0d on the wire", sent, cur + 1);
      return;
    end

    if (cct_pulses != 1) begin
      fail($sformatf("%0d cct pulses in the epoch", cct_pulses));
    end else if (cct_cycle < ev_n0[0] || cct_cycle + 1 > ev_late[0] + (cct_caught_up ? 3 : 0))
    begin
      fail("cct pulse out of step with its event on the wire");
    end
    if (kind == EpochDense && ready_low_cycles == 0) begin
      fail("the dense schedule never filled the queue");
    end
    $display("  done: %0d events on the wire, at most %0d outstanding, ready low %0d cycles",
             cur + 1, max_outstanding, ready_low_cycles);
  endtask

  // Directed cases around time steps. The schedule is handed over from a
  // list, and the wire and the time are sampled every cycle.
  typedef struct {
    longint   at;
    logic [7:0] gates;
  } feed_t;

  feed_t     feed_q[$];
  longint    sample_t[$];
  logic [7:0] sample_wire[$];
  int        directed_cases;

  always @(posedge clk) begin
    if (directed) begin
      sample_t.push_back(now_ps / PsPerNs);
      sample_wire.push_back(wire_gates);
      if (event_valid && event_ready) begin
        void'(feed_q.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    if (directed) begin
      event_valid = feed_q.size() != 0 && !flush;
      if (feed_q.size() != 0) begin
        event_data = '{
            at: ns_to_time(feed_q[0].at),
            gates: feed_q[0].gates,
            op: OpSetGates,
            first: 1'b0,
            cct: 1'b0
        };
        walk_pos = ns_to_time(feed_q[0].at);
      end
    end
  end

  task automatic directed_start(longint latency, longint start_ns);
    directed = 1'b1;
    feed_q.delete();
    reset_req = 1'b1;
    repeat (3) @(posedge clk);
    latency_ns = latency;
    cfg_speed = Speed10G;
    cfg_idle = 8'h00;
    jump_ps = start_ns * PsPerNs;
    repeat (2) @(posedge clk);
    reset_req = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    running = 1'b1;
  endtask

  // Wait at a falling edge until the next cycle lies the given number of
  // cycles before the first one whose time reaches wire_ns
  task automatic directed_wait_before(longint wire_ns, int cycles_before);
    forever begin
      longint left_ps;
      @(negedge clk);
      left_ps = wire_ns * PsPerNs - now_ps;
      if (left_ps > 0 && (left_ps + PeriodPs - 1) / PeriodPs == cycles_before + 1) begin
        break;
      end
    end
  endtask

  // Gates from a sample on, in the time base of the sample
  function automatic int first_sample_at(int from, longint wire_ns);
    for (int i = from; i < sample_t.size(); i++) begin
      if (sample_t[i] >= wire_ns) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Backward step of step_ns, landing cycles_before cycles ahead of an
  // entry. The entry must change the wire no earlier than its time on the
  // new time base and at most two cycles later.
  task automatic directed_back_step(longint latency);
    longint start_ns;
    longint first_ns;
    longint steps[3];
    int index;
    start_ns = 2000 * NsPerSec + 200_000;
    first_ns = start_ns + latency + 6000;
    directed_start(latency, start_ns);
    for (int i = 0; i < 160; i++) begin
      feed_q.push_back('{at: first_ns + 3000 * i, gates: (i % 2 == 0) ? 8'h0F : 8'hF0});
    end
    steps = '{200, 550, 900};
    index = 3;
    for (int m = 0; m <= 7; m++) begin
      foreach (steps[s]) begin
        longint wire_ns;
        logic [7:0] old_gates;
        logic [7:0] new_gates;
        int from;
        int due;
        int seen;
        wire_ns = first_ns + 3000 * index - latency;
        old_gates = (index % 2 == 0) ? 8'hF0 : 8'h0F;
        new_gates = ~old_gates;
        directed_wait_before(wire_ns, m);
        jump_ps = now_ps + PeriodPs - steps[s] * PsPerNs;
        from = sample_t.size() + 1;
        repeat (int'((steps[s] * PsPerNs) / PeriodPs) + 40) @(posedge clk);
        due = first_sample_at(from, wire_ns);
        seen = -1;
        for (int i = from + 2; i < sample_t.size(); i++) begin
          if (sample_wire[i] == new_gates && seen < 0) begin
            seen = i;
          end
        end
        directed_cases++;
        if (due < 0 || seen < due || seen > due + 2) begin
          fail($sformatf(
               "backward step of %0d ns %0d cycles before an entry, latency %0d: gates %h came %0d cycles from its time",
               steps[s], m, latency, new_gates, seen - due));
        end
        for (int i = from; i < due && i < sample_t.size(); i++) begin
          if (sample_wire[i] !== old_gates) begin
            fail($sformatf("backward step of %0d ns, latency %0d: gates %h %0d cycles early",
                           steps[s], latency, sample_wire[i], due - i));
            break;
          end
        end
        index += 2;
      end
    end
    directed = 1'b0;
  endtask

  // Restart: a step of restart_ns, and 4 cycles later the flush. The entry
  // in force comes from the walker a while later and its successor two
  // cycles behind it. No state of the old queue may reach the wire, and when
  // the successor is due as well the entry in force is not shown.
  task automatic directed_restart(longint latency, longint restart_ns, bit superseded);
    longint start_ns;
    longint first_ns;
    longint wire_ns;
    longint new_ns;
    int from;
    int seen;
    int shown_force;
    start_ns = 3000 * NsPerSec + 500_000;
    first_ns = start_ns + latency + 6000;
    directed_start(latency, start_ns);
    for (int i = 0; i < 8; i++) begin
      feed_q.push_back('{at: first_ns + 3000 * i, gates: (i % 2 == 0) ? 8'h0F : 8'hF0});
    end
    wire_ns = first_ns + 3000 - latency;
    directed_wait_before(wire_ns, 3);
    new_ns = now_ps / PsPerNs + restart_ns;
    jump_ps = now_ps + PeriodPs + restart_ns * PsPerNs;
    from = sample_t.size() + 1;
    repeat (4) @(negedge clk);
    flush = 1'b1;
    feed_q.delete();
    @(negedge clk);
    flush = 1'b0;
    repeat (100) @(negedge clk);
    // Entry in force at the reference, and a successor that is due by now
    // or one that is not
    feed_q.push_back('{at: new_ns + latency - 1000, gates: 8'h3C});
    feed_q.push_back('{at: new_ns + latency + (superseded ? 60 : 3000), gates: 8'hC3});
    feed_q.push_back('{at: new_ns + latency + 6000, gates: 8'h0F});
    repeat (60) @(posedge clk);
    seen = -1;
    shown_force = -1;
    for (int i = from; i < sample_t.size(); i++) begin
      if (sample_wire[i] == 8'h3C && shown_force < 0) shown_force = i;
      if (sample_wire[i] == 8'hC3 && seen < 0) seen = i;
      if (sample_wire[i] != 8'h0F && sample_wire[i] != 8'h3C && sample_wire[i] != 8'hC3) begin
        fail($sformatf("restart by %0d ns: gates %h of the old queue on the wire %0d cycles after the step",
                       restart_ns, sample_wire[i], i - from));
        break;
      end
    end
    directed_cases++;
    if (superseded && (shown_force >= 0 || seen < 0)) begin
      fail($sformatf("restart by %0d ns: superseded entry in force shown (%0d), successor at %0d",
                     restart_ns, shown_force - from, seen - from));
    end
    if (!superseded && (shown_force < 0 || seen >= 0)) begin
      fail($sformatf("restart by %0d ns: entry in force at %0d, successor at %0d", restart_ns,
                     shown_force - from, seen - from));
    end
    directed = 1'b0;
  endtask

  // Eight entries of 100 ns and one of 5200 ns. A step from 60 ns before a
  // cycle start to 70 ns before entry k + 1 passes k entries, and the state
  // of entry k must be on the wire by cycle 2.
  task automatic directed_forward_step(longint latency);
    longint start_ns;
    longint base_ns;
    start_ns = 1500 * NsPerSec + 300_000;
    base_ns = start_ns + latency + 12_000;
    directed_start(latency, start_ns);
    for (int c = 0; c < 12; c++) begin
      for (int e = 0; e < 8; e++) begin
        feed_q.push_back('{at: base_ns + 6000 * c + 100 * e, gates: 8'(1 << e)});
      end
      feed_q.push_back('{at: base_ns + 6000 * c + 800, gates: 8'hFF});
    end
    for (int k = 1; k <= 7; k++) begin
      longint cycle_ns;
      int from;
      int seen;
      cycle_ns = base_ns + 6000 * k - latency;
      directed_wait_before(cycle_ns - 60, 0);
      jump_ps = (cycle_ns + 100 * k - 70) * PsPerNs;
      from = sample_t.size() + 1;
      repeat (20) @(posedge clk);
      seen = -1;
      for (int i = from; i < sample_t.size(); i++) begin
        if (sample_wire[i] == 8'(1 << (k - 1))) begin
          seen = i - from;
          break;
        end
      end
      directed_cases++;
      if (seen < 0 || seen > 2) begin
        fail($sformatf("forward step past %0d entries, latency %0d: state in force in cycle %0d", k,
                       latency, seen));
      end
    end
    directed = 1'b0;
  endtask

  initial begin
    omp_speed_e speeds[3];
    longint latencies[3];
    int rotate;

    speeds = '{Speed10G, Speed2G5, Speed1G};
    latencies = '{0, 400, 2047};
    epoch_active = 1'b0;
    errors = 0;
    cuts_done = 0;
    cuts_in_slots = 0;
    steps_done = 0;
    steps_passing = 0;
    steps_checked = 0;
    last_step_cycle = -1000;
    next_step_cycle = -1;
    checks_wire = 0;
    checks_open_ns = 0;
    checks_lower = 0;
    checks_short = 0;
    checks_first = 0;
    lateness = '{default: 0};
    latency_ns = 0;
    pos_ns = 0;
    cap_start_cycle = -1;
    cap_end_cycle = -1;
    disable_start_cycle = -1;
    disable_end_cycle = -1;
    abort_cycle = -1;
    rotate = $urandom_range(2);
    directed_cases = 0;

    foreach (latencies[i]) begin
      directed_back_step(latencies[i]);
    end
    directed_restart(latencies[rotate], -300_000, 1'b0);
    directed_restart(latencies[rotate], -1_250_000, 1'b0);
    directed_restart(latencies[rotate], -300_000, 1'b1);
    directed_forward_step(0);
    directed_forward_step(latencies[rotate]);
    $display("directed: %0d cases", directed_cases);

    for (int e = 0; e < 12; e++) begin
      run_epoch(EpochNormal, latencies[e%3], speeds[(e+rotate+e/3)%3]);
    end
    run_epoch(EpochDense, latencies[rotate], speeds[(rotate+1)%3]);
    run_epoch(EpochDense, latencies[(rotate+1)%3], speeds[rotate]);
    run_epoch(EpochFar, latencies[(rotate+2)%3], speeds[(rotate+2)%3]);
    for (int e = 0; e < 3; e++) begin
      run_epoch(EpochStep, latencies[(e+rotate)%3], speeds[e]);
    end

    $display(
        "checks: %0d wire, %0d open_ns (%0d lower bounds, %0d short runs, %0d before the first list), %0d cuts, %0d into the prefetch",
        checks_wire, checks_open_ns, checks_lower, checks_short, checks_first, cuts_done,
        cuts_in_slots);
    $display("steps: %0d, %0d past an event, %0d open times checked in the 12 cycles after one",
             steps_done, steps_passing, steps_checked);
    if (cuts_done == 0) begin
      fail("no cut was made");
    end
    if (steps_passing == 0 || steps_checked == 0) begin
      fail("no step passed an event");
    end
    if (checks_first == 0) begin
      fail("no open time was checked against a first list");
    end
    $display("wire changes 0, 1, 2 and 3 or more cycles after the earliest cycle: %0d %0d %0d %0d",
             lateness[0], lateness[1], lateness[2], lateness[3]);
    $display(
        "state in force after a step, latest cycle: %0d when prefetched, %0d beyond (%0d entries past the slots), %0d entries skipped",
        worst_prefetched, worst_beyond, worst_beyond_passed, skipped);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
