// Unit testbench of transmission selection
module tb_tx_sel;
  import omp_pkg::*;

  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned RandomCycles = 150_000;
  localparam longint ClockPs = 1876;
  localparam longint Billion = 1_000_000_000;
  localparam int unsigned StaleNs = 2;
  localparam int unsigned MaxStepNs = 64;
  localparam int unsigned EndlessNs = 32'hFFFF_FFFF;
  // The DUT pairs each count with the step of the cycle before and takes
  // three stages from count to abandon.
  localparam int unsigned TimerSlackNs = 2;
  localparam int unsigned TimerLagCycles = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #0.938 clk = ~clk;

  // DUT
  omp_sel_ctrl_t                   ctrl;
  omp_time_t                       ptp;
  omp_gate_view_t                  gate;
  omp_head_t      [NumClasses-1:0] head;
  omp_mm_stat_t                    mm;
  omp_start_t     [   NumMacs-1:0] start;
  omp_sel_cmd_t                    cmd;
  omp_sel_evt_t                    evt;

  omp_tx_sel u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ctrl_i    (ctrl),
      .ptp_time_i(ptp),
      .gate_i    (gate),
      .head_i    (head),
      .mm_stat_i (mm),
      .start_o   (start),
      .cmd_o     (cmd),
      .evt_o     (evt)
  );

  // Inputs for the next cycle
  omp_sel_ctrl_t                   n_ctrl;
  omp_gate_view_t                  n_gate;
  omp_head_t      [NumClasses-1:0] n_head;
  omp_mm_stat_t                    n_mm;
  longint                          time_ps;
  longint                          time_offset_ns;

  // Stub controls
  bit                              auto_gates;
  bit                              auto_heads;
  bit                              auto_events;
  bit                              auto_mac;
  int                              mac_lat;
  int                              head_lat;
  int                              suspend_pct;
  int                              arrival_pct;

  // MAC merge stub
  typedef enum int {
    PIdle,
    PSend,
    PSuspended
  } pmac_state_e;

  int           e_busy;
  pmac_state_e  p_state;
  int           p_busy;
  int           p_tc;
  int           p_rem;
  bit           p_active;
  omp_mm_stat_t mac_stat;
  omp_mm_stat_t mac_stat_prev;

  // Head stub
  int           pop_at           [NumClasses];

  // Gate stub
  int           closed_for       [NumClasses];

  // Checking
  longint       cycle;
  int           errors;
  bit           model_on;
  omp_sel_cmd_t exp_cmd;
  bit           exp_abandon_free;
  bit           exp_resume_cond;
  omp_sel_cmd_t hist1;
  omp_sel_cmd_t hist2;
  longint       prev_open        [NumClasses];
  int           prev_speed;
  int           prev_afs;
  // Config changes seen one and two cycles ago: the room takes three cycles
  // to follow a change of speed or addFragSize
  bit   [1:0]   changed_hist;
  longint       prev_ns;
  longint       model_acc;
  longint       reach_cycle;
  bit           step_check;

  // Tallies
  int           n_express;
  int           n_preempt;
  int           n_both;
  int           n_held;
  int           n_waiting;
  int           n_resume;
  int           n_abandon;
  int           n_abandon_timer;
  int           n_resets;

  // Spec arithmetic
  function automatic int eff_speed(omp_speed_e s);
    return (s == Speed1G || s == Speed2G5) ? int'(s) : int'(Speed10G);
  endfunction

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && (a < 0)) q = q - 1;
    return q;
  endfunction

  // Bytes that fit in t ns, rounded down
  function automatic longint bytes_in(longint t, int s);
    case (s)
      int'(Speed1G): return floor_div(t, 8);
      int'(Speed2G5): return floor_div(5 * t, 16);
      default: return floor_div(5 * t, 4);
    endcase
  endfunction

  // The specification's fit test in integers
  function automatic bit fits(longint wire_bytes, longint t, int s);
    if (t == longint'(EndlessNs)) return 1'b1;
    case (s)
      int'(Speed1G): return 8 * wire_bytes <= t;
      int'(Speed2G5): return 16 * wire_bytes <= 5 * t;
      default: return 4 * wire_bytes <= 5 * t;
    endcase
  endfunction

  function automatic longint budget_of(longint t, int s);
    longint b;
    if (t == longint'(EndlessNs)) return longint'(BudgetNone);
    b = bytes_in(t, s) - GuardSlackBytes;
    if (b < 0) b = 0;
    if (b > 16'hFFFE) b = 16'hFFFE;
    return b;
  endfunction

  function automatic longint wire_of(longint len);
    return PreambleBytes + ((len < MinFrameBytes) ? MinFrameBytes : len) + FcsBytes;
  endfunction

  function automatic longint wait_allowance(int frag);
    return ExpressWaitBaseBytes + ExpressWaitStepBytes * frag;
  endfunction

  // Open time seen by a decision: last cycle's, less the one-cycle margin
  function automatic longint stale_open(int c);
    if (prev_open[c] == longint'(EndlessNs)) return prev_open[c];
    return prev_open[c] - StaleNs;
  endfunction

  // Reference model: expected commands from this cycle's inputs
  task automatic model_eval();
    bit           steady;
    bit           emac_taken;
    bit           pmac_taken;
    bit           abandon_taken;
    bit           in_frame;
    bit           e_ok;
    bit           p_ok;
    int           e_top;
    int           p_top;
    bit           tracking;
    bit           room_ok;
    bit           immediate;
    int           s;
    int           frag;
    longint       piece;
    longint       t;
    longint       b;
    longint       step;
    omp_sel_cmd_t e;

    e = exp_cmd;
    s = eff_speed(ctrl.speed);
    frag = int'(ctrl.add_frag_size);
    steady = (s == prev_speed) && (frag == prev_afs) && changed_hist == '0 && !gate.restarting;

    emac_taken = hist1.emac_start || hist2.emac_start;
    pmac_taken = hist1.pmac_start || hist1.pmac_resume || hist2.pmac_start || hist2.pmac_resume;
    abandon_taken = hist1.pmac_abandon || hist2.pmac_abandon;
    in_frame = (!mm.pmac_free && !mm.pmac_suspended) || pmac_taken;

    // With preemption active a start or resume on one MAC waits while the
    // other has a command in flight, and a preemptable one also behind an
    // express frame chosen in the same cycle
    if (mm.preempt_active) begin
      e_ok = mm.emac_free && !emac_taken && !pmac_taken;
      p_ok = mm.pmac_free && !pmac_taken && !emac_taken;
    end else begin
      e_ok = mm.emac_free && !emac_taken && mm.pmac_free && !pmac_taken;
      p_ok = e_ok;
    end

    // Highest ready class of each kind
    e_top = -1;
    p_top = -1;
    for (int c = 0; c < NumClasses; c++) begin
      longint w;
      t = stale_open(c);
      w = wire_of(head[c].len) + GuardSlackBytes;
      if (!head[c].valid || !gate.open[c] || !steady) continue;
      if (!ctrl.preemptable[c]) begin
        if (in_frame) w += wait_allowance(frag);
        if (e_ok && fits(w, t, prev_speed)) e_top = c;
      end else begin
        if (p_ok && !gate.hold && !mm.pmac_suspended && fits(w, t, prev_speed)) p_top = c;
      end
    end
    if (!mm.preempt_active && e_top >= 0 && p_top >= 0) begin
      if (e_top > p_top) p_top = -1;
      else e_top = -1;
    end
    if (mm.preempt_active && e_top >= 0 && p_top >= 0) begin
      p_top = -1;
      n_held++;
    end

    e.emac_start = e_top >= 0;
    if (e_top >= 0 && in_frame) n_waiting++;
    e.pmac_start = p_top >= 0;
    if (e_top >= 0) e.emac_tc = TcWidth'(e_top);
    if (p_top >= 0) begin
      e.pmac_tc = TcWidth'(p_top);
      e.pmac_budget = 16'(budget_of(stale_open(p_top), prev_speed));
    end

    // Suspended remainder
    tracking = mm.pmac_suspended && !pmac_taken && !abandon_taken;
    t = stale_open(mm.pmac_tc);
    b = budget_of(t, prev_speed);
    piece = 64 * (1 + frag);
    room_ok = gate.open[mm.pmac_tc] &&
        ((PreambleBytes + mm.pmac_remaining + FcsBytes <= b) ||
         (PreambleBytes + piece <= b && mm.pmac_remaining >= MinFrameBytes + piece - FcsBytes));

    // Suspended time, forward ns difference modulo 10^9 capped per cycle
    step = longint'(ptp.ns) - prev_ns;
    if (step < 0) step += Billion;
    if (step > MaxStepNs) step = MaxStepNs;
    if (!tracking) begin
      model_acc   = 0;
      reach_cycle = -1;
    end else begin
      if (!room_ok) model_acc += step;
      if (reach_cycle < 0 && gate.oper_cycle_time != 0 &&
          model_acc + TimerSlackNs >= gate.oper_cycle_time)
        reach_cycle = cycle;
    end

    immediate = gate.changed || gate.restarted || !mm.preempt_active || s != prev_speed;
    e.pmac_abandon = tracking && (immediate || (reach_cycle >= 0 && cycle >= reach_cycle + TimerLagCycles));
    exp_abandon_free = tracking && !e.pmac_abandon && reach_cycle >= 0;
    exp_resume_cond = tracking && !immediate && room_ok && !gate.hold && steady &&
        mm.emac_free && !emac_taken && e_top < 0;
    e.pmac_resume = exp_resume_cond && !e.pmac_abandon;
    if (e.pmac_resume) begin
      e.pmac_tc = mm.pmac_tc;
      e.pmac_budget = 16'(b);
    end

    // Starts stay inside the exact fit with this cycle's open time
    if (step_check) begin
      if (e.emac_start && gate.open_ns[e_top] + StaleNs >= prev_open[e_top] && !fits(
              wire_of(
                  head[e_top].len
              ) + GuardSlackBytes + (in_frame ? wait_allowance(
                  frag
              ) : 0),
              gate.open_ns[e_top],
              s
          )) begin
        $error("cycle %0d: express class %0d does not fit the open time %0d", cycle, e_top,
               gate.open_ns[e_top]);
        errors++;
      end
      if (e.pmac_start && gate.open_ns[p_top] + StaleNs >= prev_open[p_top] && !fits(
              wire_of(head[p_top].len) + GuardSlackBytes, gate.open_ns[p_top], s
          )) begin
        $error("cycle %0d: preemptable class %0d does not fit the open time %0d", cycle, p_top,
               gate.open_ns[p_top]);
        errors++;
      end
    end

    exp_cmd = e;

    // State for the next cycle
    for (int c = 0; c < NumClasses; c++) prev_open[c] = gate.open_ns[c];
    changed_hist = {changed_hist[0], (s != prev_speed) || (frag != prev_afs)};
    prev_speed = s;
    prev_afs = frag;
    prev_ns = ptp.ns;
  endtask

  // Compare this cycle's outputs with the expectation from the last one
  task automatic model_check();
    omp_sel_cmd_t e;
    e = exp_cmd;
    // A head that vanishes without a pop cancels the start decided on it
    e.emac_start = e.emac_start && head[e.emac_tc].valid;
    e.pmac_start = e.pmac_start && head[e.pmac_tc].valid;
    if (exp_abandon_free && cmd.pmac_abandon) begin
      e.pmac_abandon = 1'b1;
      if (e.pmac_resume) begin
        e.pmac_resume = 1'b0;
        e.pmac_tc = hist1.pmac_tc;
        e.pmac_budget = hist1.pmac_budget;
      end
      n_abandon_timer++;
    end
    if (cmd !== e) begin
      $error("cycle %0d: cmd %p, expected %p", cycle, cmd, e);
      errors++;
    end
    if (start[MacExpress] !== {e.emac_start, e.emac_tc} ||
        start[MacPreempt] !== {e.pmac_start, e.pmac_tc}) begin
      $error("cycle %0d: start %p does not match cmd", cycle, start);
      errors++;
    end
    if (evt.abandon !== e.pmac_abandon) begin
      $error("cycle %0d: abandon event %0b", cycle, evt.abandon);
      errors++;
    end
    exp_cmd = e;
    hist2   = hist1;
    hist1   = e;
    if (e.emac_start) n_express++;
    if (e.pmac_start) n_preempt++;
    if (e.emac_start && e.pmac_start) n_both++;
    if (e.pmac_resume) n_resume++;
    if (e.pmac_abandon) n_abandon++;
  endtask

  // MAC merge stub, reacting to this cycle's commands
  task automatic mac_step();
    if (cmd.emac_start) e_busy = $urandom_range(80, 16);
    else if (e_busy > 0) e_busy--;

    if (cmd.pmac_abandon) begin
      if (p_state != PSuspended) begin
        $error("cycle %0d: abandon without a suspended frame", cycle);
        errors++;
      end
      p_state = PIdle;
    end
    if (cmd.pmac_start || cmd.pmac_resume) begin
      if (cmd.pmac_resume && p_state != PSuspended) begin
        $error("cycle %0d: resume without a suspended frame", cycle);
        errors++;
      end
      if (cmd.pmac_start && (p_state != PIdle)) begin
        $error("cycle %0d: preemptable start on a busy MAC", cycle);
        errors++;
      end
      p_state = PSend;
      p_busy  = $urandom_range(100, 16);
      p_tc    = cmd.pmac_tc;
    end else if (p_state == PSend) begin
      if (p_busy > 0) p_busy--;
      if (p_busy == 0) p_state = PIdle;
      else if (p_active && $urandom_range(99, 0) < suspend_pct) begin
        p_state = PSuspended;
        p_rem   = $urandom_range(0, 1) ? $urandom_range(200, 60) : $urandom_range(1500, 60);
      end
    end

    mac_stat_prev = mac_stat;
    mac_stat.emac_free = e_busy == 0;
    mac_stat.pmac_free = p_state == PIdle && e_busy == 0;
    mac_stat.pmac_suspended = p_state == PSuspended;
    mac_stat.pmac_tc = TcWidth'(p_tc);
    mac_stat.pmac_remaining = LenWidth'(p_rem);
    mac_stat.preempt_active = p_active;
    n_mm = (mac_lat == 1) ? mac_stat : mac_stat_prev;
    n_mm.preempt_active = p_active;
  endtask

  function automatic logic [LenWidth-1:0] random_len();
    case ($urandom_range(
        5, 0
    ))
      0: return LenWidth'($urandom_range(61, 1));
      1: return LenWidth'($urandom_range(128, 56));
      2: return LenWidth'($urandom_range(1528, 1400));
      3: return LenWidth'($urandom_range(2047, 1900));
      default: return LenWidth'($urandom_range(1528, 60));
    endcase
  endfunction

  // Queue manager stub: pop on start, new heads at random
  task automatic head_step();
    for (int c = 0; c < NumClasses; c++) begin
      if ((cmd.emac_start && cmd.emac_tc == c) || (cmd.pmac_start && cmd.pmac_tc == c)) begin
        pop_at[c] = head_lat;
      end
      if (pop_at[c] > 0) begin
        pop_at[c]--;
        if (pop_at[c] == 0) n_head[c].valid = 1'b0;
      end else if (auto_heads && pop_at[c] == 0) begin
        if (!n_head[c].valid && $urandom_range(99, 0) < arrival_pct) begin
          n_head[c].valid = 1'b1;
          n_head[c].len = random_len();
          n_head[c].cut_through = 1'b0;
        end else if (n_head[c].valid && n_head[c].len > 1 && $urandom_range(999, 0) == 0) begin
          n_head[c].len = n_head[c].len - LenWidth'($urandom_range(int'(n_head[c].len) - 1, 1));
        end
      end
    end
  endtask

  function automatic logic [31:0] random_open();
    case ($urandom_range(
        9, 0
    ))
      0: return EndlessNs;
      1: return 32'($urandom_range(1 << 22, 1 << 19));
      2, 3: return 32'($urandom_range(20_000, 2_000));
      default: return 32'($urandom_range(2_000, 40));
    endcase
  endfunction

  // Gate list stub: open runs counting down with the clock
  task automatic gate_step(int delta);
    for (int c = 0; c < NumClasses; c++) begin
      if (!auto_gates) continue;
      if (n_gate.open[c]) begin
        if (n_gate.open_ns[c] == EndlessNs) begin
          if ($urandom_range(1999, 0) == 0) n_gate.open_ns[c] = 32'($urandom_range(2000, 100));
        end else if (n_gate.open_ns[c] <= delta) begin
          n_gate.open[c] = 1'b0;
          n_gate.open_ns[c] = '0;
          closed_for[c] = $urandom_range(400, 1);
        end else begin
          n_gate.open_ns[c] = n_gate.open_ns[c] - delta;
          // The walker sees further now and then
          if ($urandom_range(499, 0) == 0) begin
            n_gate.open_ns[c] = n_gate.open_ns[c] + $urandom_range(3000, 1);
          end
        end
      end else if (closed_for[c] > 0) begin
        closed_for[c]--;
      end else begin
        n_gate.open[c] = 1'b1;
        n_gate.open_ns[c] = random_open();
      end
    end
  endtask

  // Hold, restarts, config changes and preemption status
  task automatic event_step();
    n_gate.changed   = 1'b0;
    n_gate.restarted = 1'b0;
    if (!auto_events) return;
    if ($urandom_range(299, 0) == 0) n_gate.hold = !n_gate.hold;
    if (n_gate.restarting) begin
      if ($urandom_range(19, 0) == 0) n_gate.restarting = 1'b0;
    end else if ($urandom_range(2999, 0) == 0) begin
      n_gate.restarting = 1'b1;
      n_gate.restarted  = 1'b1;
    end
    if ($urandom_range(2999, 0) == 0) n_gate.changed = 1'b1;
    if ($urandom_range(1999, 0) == 0) p_active = !p_active;
  endtask

  function automatic omp_time_t time_now();
    longint total_ns;
    omp_time_t t;
    total_ns = time_ps / 1000 + time_offset_ns;
    t.sec = 48'(total_ns / Billion);
    t.ns = 32'(total_ns % Billion);
    return t;
  endfunction

  // One clock: apply inputs, check outputs, run the model and the stubs
  task automatic tick();
    longint earlier_ns;
    ctrl <= n_ctrl;
    gate <= n_gate;
    head <= n_head;
    mm   <= n_mm;
    ptp  <= time_now();
    @(posedge clk);
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (model_on) model_check();
    model_eval();
    if (auto_mac) mac_step();
    head_step();
    earlier_ns = time_ps / 1000 + time_offset_ns;
    time_ps = time_ps + ClockPs;
    gate_step(int'(time_ps / 1000 + time_offset_ns - earlier_ns));
    event_step();
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // Quiet inputs: idle MACs, no heads, every gate open without end
  task automatic quiet(omp_speed_e speed, logic [1:0] frag);
    n_ctrl.speed = speed;
    n_ctrl.preemptable = 8'h0F;
    n_ctrl.add_frag_size = frag;
    auto_gates = 1'b0;
    auto_heads = 1'b0;
    auto_events = 1'b0;
    auto_mac = 1'b1;
    suspend_pct = 0;
    arrival_pct = 0;
    p_active = 1'b1;
    n_gate.open = '1;
    n_gate.hold = 1'b0;
    n_gate.restarting = 1'b0;
    n_gate.oper_cycle_time = 32'd10_000;
    for (int c = 0; c < NumClasses; c++) begin
      n_gate.open_ns[c] = EndlessNs;
      n_head[c] = '0;
    end
    // Let both MACs finish and the remainder go
    run(3);
    for (int i = 0; i < 200 && !(mm.emac_free && mm.pmac_free); i++) begin
      if (p_state == PSuspended) begin
        n_gate.changed = 1'b1;
        tick();
      end else begin
        tick();
      end
    end
    run(4);
  endtask

  // Did a start of this class show up within the next cycles
  task automatic watch_start(int mac, int c, int cycles, output bit seen,
                             output logic [15:0] budget);
    seen   = 1'b0;
    budget = '0;
    repeat (cycles) begin
      tick();
      if (start[mac].valid && start[mac].tc == c) begin
        seen   = 1'b1;
        budget = cmd.pmac_budget;
      end
    end
  endtask

  // Gate time in which a frame of this many wire bytes fits exactly
  function automatic longint exact_open(longint wire_bytes, int s);
    case (s)
      int'(Speed1G): return 8 * wire_bytes + StaleNs;
      int'(Speed2G5): return (16 * wire_bytes + 4) / 5 + StaleNs;
      default: return (4 * wire_bytes + 4) / 5 + StaleNs;
    endcase
  endfunction

  // Fit to the byte and one byte over
  task automatic case_fit(omp_speed_e speed, logic [1:0] frag, bit express, bit waiting);
    int            c;
    int            mac;
    longint        len;
    longint        wire_bytes;
    longint        open;
    bit            seen;
    logic   [15:0] budget;

    quiet(speed, frag);
    c = express ? 5 : 2;
    mac = express ? MacExpress : MacPreempt;
    len = 1500;
    wire_bytes = wire_of(len) + GuardSlackBytes + (waiting ? wait_allowance(int'(frag)) : 0);
    // Pick a length whose wire bytes divide evenly at the faster speeds
    while (wire_bytes % 5 != 0) begin
      len++;
      wire_bytes++;
    end
    open = exact_open(wire_bytes, eff_speed(speed));
    n_gate.open_ns[c] = 32'(open);
    if (waiting) begin
      p_state = PSend;
      p_busy  = 1000;
    end
    run(3);

    // One byte over
    n_head[c].valid = 1'b1;
    n_head[c].len   = LenWidth'(len + 1);
    watch_start(mac, c, 8, seen, budget);
    if (seen) fail($sformatf("class %0d started one byte over at speed %0d", c, speed));

    // Exactly fitting after the length shrinks by one
    n_head[c].len = LenWidth'(len);
    watch_start(mac, c, 3, seen, budget);
    if (!seen) fail($sformatf("class %0d did not start at the exact fit, speed %0d", c, speed));
    if (!express && budget != 16'(bytes_in(
            open - StaleNs, eff_speed(speed)
        ) - GuardSlackBytes)) begin
      fail($sformatf("budget %0d at the exact fit", budget));
    end
    p_busy = 0;
  endtask

  // Selection without preemption and with both kinds at once
  task automatic case_priority();
    bit          seen;
    logic [15:0] budget;

    quiet(Speed10G, 2'd0);
    p_active = 1'b0;
    run(3);
    n_head[1] = '{valid: 1'b1, len: 11'd100, cut_through: 1'b0};
    n_head[6] = '{valid: 1'b1, len: 11'd100, cut_through: 1'b0};
    n_head[3] = '{valid: 1'b1, len: 11'd100, cut_through: 1'b0};
    tick();
    tick();
    if (!(cmd.emac_start && cmd.emac_tc == 6) || cmd.pmac_start) begin
      fail("without preemption class 6 alone should start");
    end
    tick();
    if (cmd.pmac_start || cmd.emac_start) fail("a second start while the MACs are busy");
    e_busy = 0;
    run(4);
    if (n_head[3].valid) fail("class 3 did not start after the express MAC freed");

    // Express and preemptable ready together: the express frame goes first
    // and the preemptable one once the express MAC is free again
    quiet(Speed1G, 2'd1);
    n_head[6] = '{valid: 1'b1, len: 11'd64, cut_through: 1'b0};
    n_head[3] = '{valid: 1'b1, len: 11'd64, cut_through: 1'b0};
    n_head[2] = '{valid: 1'b1, len: 11'd64, cut_through: 1'b0};
    tick();
    tick();
    if (!(cmd.emac_start && cmd.emac_tc == 6) || cmd.pmac_start) begin
      fail("class 6 should start alone ahead of class 3");
    end
    e_busy = 30;
    watch_start(MacPreempt, 3, 20, seen, budget);
    if (seen) fail("class 3 started behind a busy express MAC");
    e_busy = 0;
    watch_start(MacPreempt, 3, 4, seen, budget);
    if (!seen) fail("class 3 did not start after the express MAC freed");
    if (budget != BudgetNone) fail("budget without a gate close");

    // A remainder resumes only once the express MAC is free, so that its
    // budget counts from a start that no express frame can delay
    quiet(Speed10G, 2'd0);
    e_busy = 40;
    suspend(1, 200);
    watch_resume(20, seen, budget);
    if (seen) fail("resume beside a busy express MAC");
    e_busy = 0;
    watch_resume(4, seen, budget);
    if (!seen) fail("no resume after the express MAC freed");

    // Open time past 2^20 ns
    quiet(Speed1G, 2'd1);
    n_gate.open_ns[3] = 32'd5_000_000;
    run(2);
    n_head[3] = '{valid: 1'b1, len: 11'd64, cut_through: 1'b0};
    watch_start(MacPreempt, 3, 3, seen, budget);
    if (!seen || budget != 16'hFFFE) fail($sformatf("budget %0d of a far gate close", budget));

    // An express frame behind a preemptable frame, with its gate closing just
    // past 2^20 ns, so the low bits of the open time alone are near zero
    quiet(Speed10G, 2'd0);
    p_state = PSend;
    p_busy = 1000;
    n_gate.open_ns[5] = 32'(1 << 20) + 32'd3;
    run(3);
    n_head[5] = '{valid: 1'b1, len: 11'd1500, cut_through: 1'b0};
    watch_start(MacExpress, 5, 3, seen, budget);
    if (!seen) fail("express frame behind a preemptable frame refused a gate 1 ms away");
    p_state = PIdle;
    p_busy  = 0;
  endtask

  // Hold stops preemptable starts and nothing else
  task automatic case_hold();
    bit          seen;
    logic [15:0] budget;

    quiet(Speed2G5, 2'd0);
    n_gate.hold = 1'b1;
    n_head[2]   = '{valid: 1'b1, len: 11'd500, cut_through: 1'b0};
    n_head[4]   = '{valid: 1'b1, len: 11'd500, cut_through: 1'b0};
    watch_start(MacPreempt, 2, 30, seen, budget);
    if (seen) fail("preemptable start during hold");
    if (n_head[4].valid) fail("express frame held back by hold");
    // Class 4 may still be on the express MAC, which goes first
    n_gate.hold = 1'b0;
    watch_start(MacPreempt, 2, 100, seen, budget);
    if (!seen) fail("no preemptable start after release");

    // Restart and closed gates block every start
    quiet(Speed2G5, 2'd0);
    n_gate.restarting = 1'b1;
    n_gate.open[4] = 1'b0;
    n_head[4] = '{valid: 1'b1, len: 11'd500, cut_through: 1'b0};
    n_head[5] = '{valid: 1'b1, len: 11'd500, cut_through: 1'b0};
    watch_start(MacExpress, 5, 20, seen, budget);
    if (seen) fail("start while restarting");
    n_gate.restarting = 1'b0;
    watch_start(MacExpress, 5, 3, seen, budget);
    if (!seen) fail("no start after the restart");
    watch_start(MacExpress, 4, 120, seen, budget);
    if (seen) fail("start behind a closed gate");
  endtask

  // Suspend the preemptable MAC with this remainder
  task automatic suspend(int c, int remaining);
    p_state = PSuspended;
    p_tc = c;
    p_rem = remaining;
    run(3);
  endtask

  // Wait for a resume and return its budget
  task automatic watch_resume(int cycles, output bit seen, output logic [15:0] budget);
    seen   = 1'b0;
    budget = '0;
    repeat (cycles) begin
      tick();
      if (cmd.pmac_resume) begin
        seen   = 1'b1;
        budget = cmd.pmac_budget;
      end
    end
  endtask

  // Resume with the whole remainder or a legal piece, to the byte
  task automatic case_resume(omp_speed_e speed, logic [1:0] frag);
    int            s;
    int            piece;
    int            short_rem;
    longint        open;
    bit            seen;
    logic   [15:0] budget;

    s = eff_speed(speed);
    piece = 64 * (1 + int'(frag));
    short_rem = MinFrameBytes + piece - FcsBytes - 1;

    // Remainder one byte too short for a piece: it needs 8 + R + 4 bytes
    quiet(speed, frag);
    n_gate.oper_cycle_time = 0;
    open = exact_open(PreambleBytes + short_rem + FcsBytes + GuardSlackBytes, s);
    n_gate.open_ns[1] = 32'(open - 1);
    suspend(1, short_rem);
    watch_resume(10, seen, budget);
    if (seen) fail("whole remainder resumed with one byte of budget short");
    n_gate.open_ns[1] = 32'(open);
    watch_resume(3, seen, budget);
    if (!seen) fail("whole remainder did not resume");
    if (budget != 16'(bytes_in(
            open - StaleNs, s
        ) - GuardSlackBytes) || budget < PreambleBytes + short_rem + FcsBytes) begin
      fail($sformatf("whole remainder budget %0d", budget));
    end

    // A legal piece, and a remainder one byte too short for one
    quiet(speed, frag);
    n_gate.oper_cycle_time = 0;
    open = exact_open(PreambleBytes + piece + GuardSlackBytes, s);
    n_gate.open_ns[1] = 32'(open);
    suspend(1, short_rem);
    watch_resume(10, seen, budget);
    if (seen) fail("resume of a remainder too short for a piece");
    p_rem = short_rem + 1;
    n_gate.open_ns[1] = 32'(open - 1);
    watch_resume(10, seen, budget);
    if (seen) fail("resume with the piece one byte over");
    n_gate.open_ns[1] = 32'(open);
    watch_resume(3, seen, budget);
    if (!seen) fail("legal piece did not resume");
    if (budget != 16'(bytes_in(
            open - StaleNs, s
        ) - GuardSlackBytes) || budget < PreambleBytes + piece) begin
      fail($sformatf("piece budget %0d", budget));
    end
  endtask

  // Timer: counts while the gate is closed or has no room
  task automatic case_abandon_timer(omp_speed_e speed);
    longint start_cycle;
    longint took;
    quiet(speed, 2'd2);
    n_gate.oper_cycle_time = 32'd3_000;
    n_gate.open[1] = 1'b0;
    suspend(1, 1000);
    start_cycle = cycle;
    for (int i = 0; i < 3000 && p_state == PSuspended; i++) tick();
    took = (cycle - start_cycle) * ClockPs / 1000;
    if (p_state == PSuspended) fail("closed gate: no abandon within 3000 cycles");
    if (took < 3000 - 20 || took > 3000 + 40) fail($sformatf("timer abandon after %0d ns", took));

    // Open without room for a piece counts as well
    quiet(speed, 2'd2);
    n_gate.oper_cycle_time = 32'd2_000;
    n_gate.open_ns[1] = 32'd100;
    suspend(1, 1000);
    for (int i = 0; i < 2000 && p_state == PSuspended; i++) tick();
    if (p_state == PSuspended) fail("no room: no abandon");

    // No list, no timer
    quiet(speed, 2'd2);
    n_gate.oper_cycle_time = 0;
    n_gate.open[1] = 1'b0;
    suspend(1, 1000);
    run(3000);
    if (p_state != PSuspended) fail("abandon without a cycle time");

    // A time step adds at most MaxStepNs, and the ns wrap counts as usual
    quiet(speed, 2'd2);
    n_gate.oper_cycle_time = 32'd2_000;
    n_gate.open[1] = 1'b0;
    suspend(1, 1000);
    start_cycle = cycle;
    run(100);
    time_offset_ns += 5_000_000;
    run(3);
    time_offset_ns += Billion - longint'(time_now().ns) - 100;
    for (int i = 0; i < 2000 && p_state == PSuspended; i++) tick();
    took = (cycle - start_cycle) * ClockPs / 1000;
    if (p_state == PSuspended) fail("no abandon across a time step and the second wrap");
    if (took < 2000 - 2 * MaxStepNs - 20 || took > 2000 + 40) begin
      fail($sformatf("abandon after %0d ns across a time step", took));
    end
  endtask

  // Immediate causes
  task automatic case_abandon_now();
    quiet(Speed10G, 2'd0);
    n_gate.open[1] = 1'b0;
    suspend(1, 1000);
    n_gate.changed = 1'b1;
    run(3);
    if (p_state == PSuspended) fail("config change did not abandon");

    quiet(Speed10G, 2'd0);
    n_gate.open[1] = 1'b0;
    suspend(1, 1000);
    n_gate.restarted  = 1'b1;
    n_gate.restarting = 1'b1;
    run(3);
    if (p_state == PSuspended) fail("restart did not abandon");

    quiet(Speed10G, 2'd0);
    n_gate.open[1] = 1'b0;
    suspend(1, 1000);
    p_active = 1'b0;
    run(3);
    if (p_state == PSuspended) fail("preemption going inactive did not abandon");

    quiet(Speed10G, 2'd0);
    n_gate.open[1] = 1'b0;
    suspend(1, 1000);
    n_ctrl.speed = Speed2G5;
    run(3);
    if (p_state == PSuspended) fail("speed change did not abandon");

    // Speed 3 acts as 10 Gb/s, so it is no change
    quiet(Speed10G, 2'd0);
    n_gate.open[1] = 1'b0;
    suspend(1, 1000);
    n_ctrl.speed = omp_speed_e'(2'd3);
    run(3);
    if (p_state != PSuspended) fail("speed 3 abandoned a 10 Gb/s remainder");
  endtask

  // A long express burst or hold must not abandon a remainder whose gate stays open
  task automatic case_express_burst();
    quiet(Speed1G, 2'd0);
    n_gate.oper_cycle_time = 32'd2_000;
    n_gate.open_ns[1] = 32'd1_000_000;
    n_gate.hold = 1'b1;
    suspend(1, 1000);
    arrival_pct = 100;
    auto_heads = 1'b1;
    n_ctrl.preemptable = 8'h03;
    for (int i = 0; i < 3000; i++) begin
      tick();
      if (cmd.pmac_abandon) fail("abandon while hold kept an open remainder back");
    end
    if (p_state != PSuspended) fail("remainder left suspension during hold");
    // The remainder resumes once hold is released and the burst is over
    n_gate.hold = 1'b0;
    auto_heads  = 1'b0;
    for (int i = 0; i < 2000 && p_state != PSend; i++) tick();
    if (p_state != PSend) fail("no resume after the hold and the burst");
    auto_heads = 1'b1;

    // The MAC merge runs the remainder behind the burst
    p_state = PSuspended;
    p_rem = 1000;
    for (int i = 0; i < 3000; i++) begin
      tick();
      if (cmd.pmac_abandon) fail("abandon during an express burst");
      if (p_state == PSend) p_busy = 1000;
    end
    auto_heads = 1'b0;
  endtask

  // A head that turns valid starts in the next cycle
  task automatic case_latency();
    quiet(Speed1G, 2'd0);
    for (int c = 0; c < NumClasses; c++) n_gate.open_ns[c] = 32'd40_000;
    run(3);
    n_head[7] = '{valid: 1'b1, len: 11'd1500, cut_through: 1'b0};
    tick();
    tick();
    if (!(cmd.emac_start && cmd.emac_tc == 7)) fail("head ready to start took more than a cycle");
  endtask

  // A head withdrawn in the cycle after the decision, as when ENABLE is
  // cleared, cancels the start towards the queues and the MAC merge alike
  task automatic case_withdrawn_head(int c);
    int mac = (c >= 4) ? MacExpress : MacPreempt;
    bit decided = 1'b0;
    quiet(Speed10G, 2'd0);
    n_head[c] = '{valid: 1'b1, len: 11'd100, cut_through: 1'b0};
    for (int i = 0; i < 4 && !decided; i++) begin
      tick();
      #(ClockPs * 1ps / 8);
      decided = start[mac].valid;
    end
    if (!decided) fail($sformatf("class %0d did not start", c));
    n_head[c] = '0;
    head <= n_head;
    #(ClockPs * 1ps / 8);
    if (start[mac].valid || cmd.emac_start || cmd.pmac_start)
      fail($sformatf("class %0d started after its head was withdrawn", c));
    run(2);
  endtask

  // Reset in the middle of traffic. The queues and the MAC merge share the
  // reset, so the stubs start empty, and the model restarts from the reset
  // values of the DUT's registers.
  task automatic reset_mid_traffic();
    rst_n <= 1'b0;
    model_on = 1'b0;
    run(3);
    if (cmd !== '0 || start !== '0 || evt !== '0) fail("outputs not idle in reset");
    e_busy = 0;
    p_state = PIdle;
    p_busy = 0;
    mac_stat = '0;
    mac_stat_prev = '0;
    for (int c = 0; c < NumClasses; c++) begin
      n_head[c] = '0;
      pop_at[c] = 0;
    end
    run(2);
    rst_n <= 1'b1;
    exp_cmd = '0;
    hist1 = '0;
    hist2 = '0;
    exp_abandon_free = 1'b0;
    model_acc = 0;
    reach_cycle = -1;
    for (int c = 0; c < NumClasses; c++) prev_open[c] = 0;
    prev_speed = int'(Speed1G);
    prev_afs   = 0;
    changed_hist = 2'b11;
    model_on   = 1'b1;
    n_resets++;
  endtask

  // Random traffic at one speed and addFragSize
  task automatic random_phase(omp_speed_e speed, logic [1:0] frag, int cycles);
    quiet(speed, frag);
    n_ctrl.preemptable = 8'($urandom_range(255, 0));
    n_gate.oper_cycle_time = $urandom_range(3, 0) == 0 ? 0 : 32'($urandom_range(4000, 300));
    auto_gates = 1'b1;
    auto_heads = 1'b1;
    auto_events = 1'b1;
    suspend_pct = 3;
    arrival_pct = 5;
    step_check = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      n_gate.open[c] = $urandom_range(1, 0);
      n_gate.open_ns[c] = n_gate.open[c] ? random_open() : '0;
      closed_for[c] = $urandom_range(50, 0);
    end
    for (int i = 0; i < cycles; i++) begin
      // The gate view counts down, so a start must fit this cycle's time too
      step_check = !n_gate.restarting;
      tick();
      if (mm.pmac_free && !mm.pmac_suspended && $urandom_range(999, 0) == 0) begin
        n_ctrl.speed = omp_speed_e'($urandom_range(3, 0));
      end
      if ($urandom_range(4999, 0) == 0) n_ctrl.add_frag_size = 2'($urandom_range(3, 0));
      if ($urandom_range(49_999, 0) == 0) reset_mid_traffic();
    end
    step_check = 1'b0;
    auto_gates = 1'b0;
    auto_events = 1'b0;
    n_gate.restarting = 1'b0;
  endtask

  int seed_value;

  initial begin
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    cycle = 0;
    errors = 0;
    model_on = 1'b0;
    exp_cmd = '0;
    hist1 = '0;
    hist2 = '0;
    time_ps = 64'd999_990_000 * 1000 - 64'd50_000_000;
    time_offset_ns = 0;
    mac_lat = 1;
    head_lat = 1;
    e_busy = 0;
    p_state = PIdle;
    p_busy = 0;
    p_tc = 0;
    p_rem = 0;
    p_active = 1'b1;
    mac_stat = '0;
    mac_stat_prev = '0;
    n_ctrl = '0;
    n_gate = '0;
    n_head = '0;
    n_mm = '0;
    reach_cycle = -1;
    model_acc = 0;
    step_check = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      pop_at[c] = 0;
      closed_for[c] = 0;
      prev_open[c] = 0;
    end
    n_ctrl.speed = Speed10G;
    prev_speed = int'(Speed10G);
    prev_afs = 3;
    changed_hist = 2'b11;
    {n_express, n_preempt, n_both, n_held, n_waiting, n_resume, n_abandon, n_abandon_timer, n_resets} = '0;

    run(4);
    rst_n <= 1'b1;
    run(2);
    model_on = 1'b1;

    // Directed cases
    for (int s = 0; s < 3; s++) begin
      for (int f = 0; f < 4; f++) begin
        case_fit(omp_speed_e'(s), 2'(f), 1'b1, 1'b0);
        case_fit(omp_speed_e'(s), 2'(f), 1'b1, 1'b1);
        case_fit(omp_speed_e'(s), 2'(f), 1'b0, 1'b0);
        case_resume(omp_speed_e'(s), 2'(f));
      end
      case_abandon_timer(omp_speed_e'(s));
    end
    case_priority();
    case_hold();
    case_abandon_now();
    case_express_burst();
    case_latency();
    case_withdrawn_head(6);
    case_withdrawn_head(2);

    // Random phases, with the stat latency of the MAC merge and the pop
    // latency of the queues at one or two cycles
    for (int s = 0; s < 4; s++) begin
      for (int f = 0; f < 4; f++) begin
        mac_lat  = $urandom_range(2, 1);
        head_lat = $urandom_range(2, 1);
        random_phase(omp_speed_e'(s), 2'(f), RandomCycles);
      end
    end

    $display(
        "express %0d (%0d waiting), preemptable %0d (%0d held behind express), both %0d, resumes %0d, abandons %0d",
        n_express, n_waiting, n_preempt, n_held, n_both, n_resume, n_abandon);
    $display("resets in traffic %0d", n_resets);
    if (n_resets == 0 || n_held == 0 || n_both != 0 || n_waiting == 0 || n_resume < 10 || n_abandon < 10 || n_abandon_timer == 0) begin
      fail("random traffic missed a kind of decision");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
