// Config change, extension and time-step tests, included in tb_top

typedef struct {
  int unsigned first;
  int unsigned last;
} cc_window_t;

// How a step must be taken: no restart, a restart, or either
localparam int unsigned CcStepSmall = 0;
localparam int unsigned CcStepRestart = 1;
localparam int unsigned CcStepEither = 2;
localparam int unsigned CcRestartLimitCycles = 6000;
localparam longint CcLookaheadNs = 13;

// Grid of the list in force, for placing the next change against it
longint cc_base_ns;
longint unsigned cc_cycle_ns;
cc_window_t cc_restarts[$];

function automatic longint cc_grid_at_or_after(input longint base_ns,
                                               input longint unsigned cycle_ns, input longint t_ns);
  longint period;
  period = longint'(cycle_ns);
  return base_ns + omp_ref_pkg::floor_div(t_ns - base_ns + period - 1, period) * period;
endfunction

// First list of a test, from a base on a round time in the future
task automatic cc_start(input gcl_entry_t main_list[$], input longint unsigned cycle_ns,
                        input longint unsigned ext_ns, output longint cct);
  gcl_entry_t subs[16][$];
  gcl_empty_subs(subs);
  gcl_load(main_list, subs, cycle_ns, ext_ns);
  gcl_change(gcl_align(now_ns() + 30_000, 1000), cct);
  cc_base_ns  = cct;
  cc_cycle_ns = cycle_ns;
endtask

// Next list, with its base offset_ns after a cycle start of the list in
// force that lies well beyond the request
task automatic cc_change_after_start(
    input gcl_entry_t main_list[$], input longint unsigned cycle_ns, input longint unsigned ext_ns,
    input longint offset_ns, output longint old_start, output longint cct);
  gcl_entry_t subs[16][$];
  longint unsigned old_ext;
  string kind;
  gcl_empty_subs(subs);
  old_ext = gcl_ext_ns;
  gcl_load(main_list, subs, cycle_ns, ext_ns);
  old_start = cc_grid_at_or_after(
      cc_base_ns, cc_cycle_ns, now_ns() + ConfigChangeMarginNs + 2 * longint'(cc_cycle_ns) + 5000);
  gcl_change(old_start + offset_ns, cct);
  if (cct != old_start + offset_ns)
    tb_fail($sformatf("CCT %0d for a base %0d in the future", cct, old_start + offset_ns));
  if (offset_ns <= longint'(old_ext)) kind = "extended";
  else if (offset_ns < longint'(cc_cycle_ns)) kind = "cut";
  else kind = "on the grid";
  $display("gcl: change %0d ns after the old cycle start %0d, old extension %0d, %s", offset_ns,
           old_start, old_ext, kind);
  cc_base_ns  = cct;
  cc_cycle_ns = cycle_ns;
endtask

// The model must hold one state over a stretch, as a check of the model
function automatic void cc_expect_held(input string label, input longint from_ns,
                                       input longint to_ns);
  longint times[$];
  bit [7:0] states[$];
  gcl_ref.changes_between(from_ns, to_ns, times, states);
  if (times.size() != 0)
    tb_fail($sformatf(
            "%s: the model changes the gates at %0d inside the held stretch [%0d,%0d]",
            label,
            times[0],
            from_ns,
            to_ns
            ));
endfunction

// Time steps

// Step the time and follow the engine through it. A step above the
// threshold must raise RESTARTING, hold the gates and start no frame until
// it falls, then resume on the model's schedule at the new time. resume_ns
// is the time from which the gates must follow the model again. Changes and
// starts in the first 16 cycles are let through, because the step takes 4
// cycles to detect and events already passed to the output still land.
task automatic cc_step(input longint delta_ns, input int unsigned mode, input string label,
                       output longint resume_ns);
  longint before_ns;
  longint after_ns;
  longint end_ns;
  longint limit_ns;
  longint times[$];
  bit [7:0] states[$];
  int unsigned step_cycle;
  int unsigned high_cycle;
  int unsigned end_cycle;
  logic [31:0] status;
  bit restart_seen;

  gcl_changes.delete();
  gcl_recording = 1'b1;
  before_ns = now_ns();
  step_cycle = cycle;
  time_step(delta_ns);
  @(posedge clk);
  after_ns = now_ns();
  if (mode != CcStepSmall)
    gcl_ref.time_step(before_ns + gcl_latency, after_ns + gcl_latency + CcLookaheadNs);
  $display("gcl: %s: time stepped by %0d ns, %0d to %0d", label, delta_ns, before_ns, after_ns);

  // RESTARTING
  restart_seen = 1'b0;
  high_cycle = step_cycle;
  end_cycle = step_cycle;
  end_ns = after_ns;
  limit_ns = after_ns + ((mode == CcStepSmall) ? 2000 :
      longint'(CcRestartLimitCycles) * ClockPeriodPs / 1000 + 1000);
  forever begin
    reg_read(RegGclStatus, status);
    if (status[2]) begin
      restart_seen = 1'b1;
      high_cycle   = cycle;
    end else if (restart_seen) begin
      end_ns = now_ns();
      end_cycle = cycle;
      break;
    end
    if (now_ns() > limit_ns) break;
  end

  // Events up to the time before a backward step have been applied already
  if (mode == CcStepSmall || (mode == CcStepEither && !restart_seen)) begin
    if (mode == CcStepSmall && restart_seen)
      tb_fail($sformatf("%s: a step of %0d ns raised RESTARTING", label, delta_ns));
    resume_ns = ((after_ns > before_ns) ? after_ns : before_ns) +
        ((mode == CcStepSmall) ? 200 : 2000);
    gcl_wait_until(resume_ns);
    return;
  end
  if (!restart_seen) begin
    tb_fail($sformatf("%s: a step of %0d ns never raised RESTARTING", label, delta_ns));
    resume_ns = limit_ns;
    return;
  end
  if (status[2]) begin
    tb_fail($sformatf("%s: RESTARTING still high %0d ns after the step", label, now_ns() - after_ns
            ));
    resume_ns = now_ns();
    return;
  end
  measure($sformatf("restart_%s_cycles", label), end_cycle - step_cycle, CcRestartLimitCycles);
  cc_restarts.push_back('{first: step_cycle + 12 + ce_period_cycles(gcl_speed),
                        last: high_cycle - 1});

  // Gates held while restarting
  foreach (gcl_changes[i]) begin
    if (gcl_changes[i].cycle > step_cycle + 16 && gcl_changes[i].cycle + 16 < high_cycle)
      tb_fail($sformatf(
              "%s: gates changed to %02h during the restart, %0d cycles after the step",
              label,
              gcl_changes[i].gates,
              gcl_changes[i].cycle - step_cycle
              ));
  end

  // Entry in force straight after
  resume_ns = end_ns + 100;
  gcl_wait_until(resume_ns);
  gcl_ref.changes_between(now_ns() + gcl_latency - 40, now_ns() + gcl_latency + 40, times, states);
  if (times.size() == 0 && tx_gate_state !== gcl_ref.gates_at(now_ns() + gcl_latency))
    tb_fail($sformatf(
            "%s: gates %02h after the restart, the schedule has %02h",
            label,
            tx_gate_state,
            gcl_ref.gates_at(
                now_ns() + gcl_latency
            )
            ));
endtask

// No mPacket may start inside a restart
function automatic void cc_check_restart_starts();
  foreach (mpackets[i]) begin
    foreach (cc_restarts[k]) begin
      if (mpackets[i].start_cycle > cc_restarts[k].first &&
          mpackets[i].start_cycle <= cc_restarts[k].last)
        tb_fail($sformatf(
                "frame %0d started at cycle %0d inside a restart (%0d to %0d)",
                mpackets[i].id,
                mpackets[i].start_cycle,
                cc_restarts[k].first,
                cc_restarts[k].last
                ));
    end
  end
endfunction

// Classes 6 and 7 never close, for traffic across steps
function automatic void cc_list_open_high(output gcl_entry_t main_list[$],
                                          output longint unsigned cycle_ns);
  main_list = '{
      omp_ref_pkg::set_gates(8'hCF, 8000),
      omp_ref_pkg::set_gates(8'hF0, 6000),
      omp_ref_pkg::set_gates(8'hD3, 9000),
      omp_ref_pkg::set_gates(8'hFC, 8250)
  };
  cycle_ns = 31_250;
endfunction

// The same with most of the cycle in sub-list passes and a call as the
// last main entry. A step to 20 us into the cycle lands in the passes of
// sub-list 5.
function automatic void cc_list_open_high_hier(output gcl_entry_t main_list[$],
                                               output gcl_entry_t subs[16][$],
                                               output longint unsigned cycle_ns);
  for (int k = 0; k < 16; k++) subs[k].delete();
  subs[0] = '{
      omp_ref_pkg::set_gates(8'hC1, 1500),
      omp_ref_pkg::set_gates(8'hD2, 1000),
      omp_ref_pkg::set_gates(8'hE4, 2000)
  };
  subs[5] = '{omp_ref_pkg::set_gates(8'hC8, 1000), omp_ref_pkg::set_gates(8'hF0, 1500)};
  main_list = '{
      omp_ref_pkg::set_gates(8'hCF, 4000),
      omp_ref_pkg::call_sub(0, 3),
      omp_ref_pkg::set_gates(8'hF0, 1250),
      omp_ref_pkg::call_sub(5, 5)
  };
  cycle_ns = 31_250;
endfunction

// Frames of classes 6 and 7 queued across a step
task automatic cc_send_high(input int unsigned len, ref tb_frame frames[$]);
  tb_frame first;
  tb_frame f;
  for (int n = 0; n < 3; n++) begin
    gcl_send(7, len, f);
    frames.push_back(f);
    if (n == 0) first = f;
    gcl_send(6, len, f);
    frames.push_back(f);
  end
  gcl_wait_accepted(first);
endtask

// Base time zero, 1.7 x 10^18 ns before the request
task automatic cc_test_base_zero();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint from_ns;

  set_time(64'd1_700_000_000_000_000_000 + 987_654_321);
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_mill(main_list, cycle_ns);
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(0, cct);
  if (cct % longint'(cycle_ns) != 0) tb_fail($sformatf("CCT %0d off the grid of base 0", cct));
  gcl_wait_until(cct + 3 * longint'(cycle_ns));

  gcl_list_hier(main_list, subs);
  gcl_load(main_list, subs, 2300, 0);
  gcl_change(0, cct);
  if (cct % 2300 != 0) tb_fail($sformatf("CCT %0d off the grid of base 0", cct));
  gcl_wait_until(cct + 4 * 2300);
  gcl_recording = 1'b0;
  gcl_check_timing("cc_base_zero", from_ns, now_ns());
endtask

// Extension and truncation of the last old cycle. Both lists fill their
// cycle, so an extended cycle holds its last entry until the change.
function automatic void cc_list_a(output gcl_entry_t main_list[$], output longint unsigned cycle_ns,
                                  input longint unsigned scale);
  main_list = '{
      omp_ref_pkg::set_gates(8'h0F, 4000 * scale),
      omp_ref_pkg::set_gates(8'hF0, 3000 * scale),
      omp_ref_pkg::set_gates(8'h3C, 3000 * scale)
  };
  cycle_ns = 10_000 * scale;
endfunction

function automatic void cc_list_b(output gcl_entry_t main_list[$], output longint unsigned cycle_ns,
                                  input longint unsigned scale);
  main_list = '{
      omp_ref_pkg::set_gates(8'h81, 2000 * scale),
      omp_ref_pkg::set_gates(8'h7E, 3000 * scale),
      omp_ref_pkg::set_gates(8'h18, 3000 * scale)
  };
  cycle_ns = 8000 * scale;
endfunction

// Changes inside OperCycleTimeExtension after an old cycle start extend the
// cycle before it, others cut the old cycle in progress. The lists take
// turns, so the old list is A for the first change, B for the second.
task automatic cc_test_extend(input bit extended);
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  gcl_entry_t next_list[$];
  longint unsigned cycle_a;
  longint unsigned cycle_b;
  longint unsigned next_cycle;
  longint offsets[$];
  longint cct;
  longint old_start;
  longint from_ns;

  gcl_setup(gcl_speed, 0, 8'hFF);
  cc_list_a(list_a, cycle_a, 1);
  cc_list_b(list_b, cycle_b, 1);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_a, 3000, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_a));

  // Inside, near both ends. Outside by 1 ns, inside an entry, on the grid.
  if (extended) offsets = '{1500, 2999, 1, 2000};
  else offsets = '{3001, 4000, longint'(cycle_a), 3001};
  foreach (offsets[i]) begin
    next_list  = (i % 2 == 0) ? list_b : list_a;
    next_cycle = (i % 2 == 0) ? cycle_b : cycle_a;
    cc_change_after_start(next_list, next_cycle, 3000, offsets[i], old_start, cct);
    if (extended) cc_expect_held("inside", old_start - 3000 + 1, cct - 1);
    gcl_wait_until(cct + 3 * longint'(next_cycle));
  end

  // A list longer than its cycle: the entry that the cycle end cuts off
  // does not run in the extended part either, 0x44 holds until CCT
  if (extended) begin
    next_list = '{
        omp_ref_pkg::set_gates(8'h11, 4000),
        omp_ref_pkg::set_gates(8'h22, 4000),
        omp_ref_pkg::set_gates(8'h44, 4000),
        omp_ref_pkg::set_gates(8'h88, 2000)
    };
    cc_change_after_start(next_list, 10_000, 3000, 4000, old_start, cct);
    gcl_wait_until(cct + 2 * 10_000);
    cc_change_after_start(list_b, cycle_b, 5000, 2500, old_start, cct);
    cc_expect_held("cut-off entry", old_start - 2000 + 1, cct - 1);
    gcl_wait_until(cct + 2 * longint'(cycle_b));

    // Cycles of 2000 ns under an extension of 5000 ns: three starts skipped
    next_list = '{omp_ref_pkg::set_gates(8'h03, 1000), omp_ref_pkg::set_gates(8'h0C, 1000)};
    cc_change_after_start(next_list, 2000, 5000, 3000, old_start, cct);
    gcl_wait_until(cct + 3 * 2000);
    cc_change_after_start(list_a, cycle_a, 3000, 1000, old_start, cct);
    cc_expect_held("three starts", cct - 6000 + 1, cct - 1);
    gcl_wait_until(cct + 2 * longint'(cycle_a));
  end
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("cc_%s_%s", extended ? "extend" : "truncate", gcl_speed_text(gcl_speed)
                   ), from_ns, now_ns());
endtask

// The change lands exactly OperCycleTimeExtension after the old cycle start,
// which IEEE 802.1Qbv still counts as an extension
task automatic cc_test_extend_edge();
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  longint unsigned cycle_a;
  longint unsigned cycle_b;
  longint cct;
  longint old_start;
  longint from_ns;

  gcl_setup(gcl_speed, 0, 8'hFF);
  cc_list_a(list_a, cycle_a, 1);
  cc_list_b(list_b, cycle_b, 1);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_a, 3000, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_a));
  cc_change_after_start(list_b, cycle_b, 3000, 3000, old_start, cct);
  cc_expect_held("edge", old_start - 3000 + 1, cct - 1);
  gcl_wait_until(cct + 3 * longint'(cycle_b));
  cc_change_after_start(list_a, cycle_a, 3000, 3000, old_start, cct);
  cc_expect_held("edge", old_start - 3000 + 1, cct - 1);
  gcl_wait_until(cct + 3 * longint'(cycle_a));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("cc_extend_edge_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// The extension that counts is the old list's own. A to B with 1000 ns on A
// and 4000 ns on B is a cut, B to A with the same values is an extension.
task automatic cc_test_extend_oper();
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  longint unsigned cycle_a;
  longint unsigned cycle_b;
  longint cct;
  longint old_start;
  longint from_ns;
  logic [31:0] value;

  gcl_setup(gcl_speed, 0, 8'hFF);
  cc_list_a(list_a, cycle_a, 1);
  cc_list_b(list_b, cycle_b, 1);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_a, 1000, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_a));
  reg_read(RegOperCycleExt, value);
  if (value != 1000) tb_fail($sformatf("OPER_CYCLE_EXT reads %0d, expected 1000", value));
  cc_change_after_start(list_b, cycle_b, 4000, 2500, old_start, cct);
  gcl_wait_until(cct + 3 * longint'(cycle_b));
  reg_read(RegOperCycleExt, value);
  if (value != 4000) tb_fail($sformatf("OPER_CYCLE_EXT reads %0d, expected 4000", value));
  cc_change_after_start(list_a, cycle_a, 1000, 2500, old_start, cct);
  cc_expect_held("old extension", old_start - 3000 + 1, cct - 1);
  gcl_wait_until(cct + 3 * longint'(cycle_a));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("cc_extend_oper_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// An extension over an old cycle start that the walker has already queued.
// At 1 Gb/s with 500 ns egress latency the horizon is about 12.9 us, and the
// old cycle start lies about 11.5 us after the request.
task automatic cc_test_extend_cut();
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_a;
  longint unsigned cycle_b;
  longint cct;
  longint old_start;
  longint base_ns;
  longint from_ns;

  gcl_setup(gcl_speed, 500, 8'hFF);
  gcl_empty_subs(subs);
  list_a = '{
      omp_ref_pkg::set_gates(8'h0F, 10_000),
      omp_ref_pkg::set_gates(8'hF0, 11_250),
      omp_ref_pkg::set_gates(8'h3C, 10_000)
  };
  cycle_a = 31_250;
  cc_list_b(list_b, cycle_b, 3);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_a, 12_000, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_a));

  gcl_load(list_b, subs, cycle_b, 12_000);
  old_start = cc_grid_at_or_after(cc_base_ns, cycle_a, now_ns() + 13_000);
  gcl_wait_until(old_start - 11_700);
  base_ns = old_start + 10_000;
  $display("gcl: old cycle start %0d, %0d ns after the request", old_start, old_start - now_ns());
  gcl_change(base_ns, cct);
  if (cct != base_ns)
    tb_fail($sformatf("CCT %0d, expected the base %0d (request too late?)", cct, base_ns));
  cc_expect_held("queued start", old_start - 10_000 + 1, cct - 1);
  cc_base_ns  = cct;
  cc_cycle_ns = cycle_b;
  gcl_wait_until(cct + 3 * longint'(cycle_b));

  // And back to A through the ordinary path
  cc_change_after_start(list_a, cycle_a, 12_000, 6000, old_start, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_a));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("cc_extend_cut_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// AdminBaseTime 100 ms ahead. The old list must keep running after the
// request, and the new one take over at the base. The 100 ms go by in
// steps of 800 ns a cycle, below STEP_THRESHOLD, which the engine must
// take as time passing, so the run stays short.
task automatic cc_test_far();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint base_ns;
  longint from_ns;
  longint value_ns;
  logic [31:0] status;
  bit restarted;

  set_time(64'd1_700_000_000_000_000_000 + 400_000_000);
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_mill(main_list, cycle_ns);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(main_list, cycle_ns, 0, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_ns));

  gcl_list_flat(main_list, cycle_ns);
  gcl_load(main_list, subs, cycle_ns, 0);
  base_ns = gcl_align(now_ns(), 1000) + 100_000_000 + 7;
  gcl_change(base_ns, cct);
  if (cct != base_ns) tb_fail($sformatf("CCT %0d for a base %0d 100 ms ahead", cct, base_ns));

  // Old list goes on after the request
  gcl_wait_until(now_ns() + 4 * 31_250);
  gcl_recording = 1'b0;
  gcl_check_timing("cc_far_old", from_ns, now_ns());

  // Fast forward to 200 us before the base
  restarted = 1'b0;
  watchdog_cycles = cycle + 2_000_000;
  while (now_ns() < base_ns - 200_000) begin
    repeat (1000) begin
      if (now_ns() < base_ns - 200_000) time_step(800);
    end
    reg_read(RegGclStatus, status);
    if (status[2]) restarted = 1'b1;
    if (!status[0]) begin
      tb_fail("CONFIG_PENDING cleared on the way to a base 100 ms ahead");
      break;
    end
  end
  if (restarted) tb_fail("steps of 800 ns raised RESTARTING");
  gcl_read_time(RegCctNs, value_ns);
  if (value_ns != base_ns)
    tb_fail($sformatf("CCT reads %0d on the way, expected %0d", value_ns, base_ns));

  // Around the base at the normal rate
  gcl_changes.delete();
  from_ns = now_ns() + 20_000;
  gcl_recording = 1'b1;
  gcl_wait_until(base_ns + 3 * longint'(cycle_ns));
  gcl_recording = 1'b0;
  gcl_check_timing("cc_far_base", from_ns, now_ns());
  reg_read(RegGclStatus, status);
  if (status[0]) tb_fail("CONFIG_PENDING still set after the base");
  gcl_read_time(RegOperBaseNs, value_ns);
  if (value_ns != base_ns)
    tb_fail($sformatf("OPER_BASE reads %0d, expected %0d", value_ns, base_ns));
endtask

// Review case: OperBaseTime 1000.0 s, a forward step to 1000.5 s, then a
// backward one to 998.5 s. The schedule must go on at once on the cycle
// grid, which before the base runs backwards from it.
task automatic cc_test_step_base();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint base_ns;
  longint forward_ns;
  longint from_ns;
  longint value_ns;
  logic [31:0] status;
  tb_frame frames[$];

  base_ns = 64'd1000 * NsPerSecond;
  set_time(base_ns - 45_000);
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  if ($test$plusargs("HIER")) begin
    cc_list_open_high_hier(main_list, subs, cycle_ns);
    forward_ns = 20_000;
  end else begin
    cc_list_open_high(main_list, cycle_ns);
    forward_ns = 0;
  end
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(base_ns, cct);
  if (cct != base_ns) tb_fail($sformatf("CCT %0d, expected %0d", cct, base_ns));
  gcl_wait_until(cct + 2 * longint'(cycle_ns));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("step_base_before_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());

  // Forward to 1000.5 s
  cc_send_high(1000, frames);
  cc_step(base_ns + NsPerSecond / 2 + forward_ns - now_ns(), CcStepRestart, $sformatf(
          "step_forward_%s", gcl_speed_text(gcl_speed)), from_ns);
  gcl_wait_until(from_ns + 3 * longint'(cycle_ns));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("step_forward_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());

  // Back to 998.5 s, before the base
  cc_send_high(1000, frames);
  cc_step(-2 * longint'(NsPerSecond), CcStepRestart, $sformatf(
          "step_back_%s", gcl_speed_text(gcl_speed)), from_ns);
  if (now_ns() >= base_ns) tb_fail("the backward step did not land before the base");
  gcl_wait_until(from_ns + 3 * longint'(cycle_ns));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("step_back_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());

  reg_read(RegGclStatus, status);
  if (status[0]) tb_fail("CONFIG_PENDING set after the steps");
  gcl_read_time(RegOperBaseNs, value_ns);
  if (value_ns != base_ns) tb_fail($sformatf("OPER_BASE reads %0d after the steps", value_ns));
  wait_all_sent(200_000);
  cc_check_restart_starts();
endtask

// Steps while a change is pending: back, forward short of CCT, then
// forward past the CCT of another change, which must start the new list at
// once
task automatic cc_test_step_pending();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint base_ns;
  longint from_ns;
  longint value_ns;
  logic [31:0] status;
  logic [31:0] value;

  set_time(64'd1_700_000_000_000_000_000 + 999_000_000);
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_flat(main_list, cycle_ns);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(main_list, cycle_ns, 0, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_ns));

  // Pending change 300 us ahead
  gcl_list_hier(main_list, subs);
  gcl_load(main_list, subs, 3500, 0);
  base_ns = gcl_align(now_ns() + 300_000, 1000) + 11;
  gcl_change(base_ns, cct);
  gcl_wait_until(now_ns() + 10_000);
  gcl_recording = 1'b0;
  gcl_check_timing("step_pending_before", from_ns, now_ns());

  cc_step(-100_000, CcStepRestart, "step_pending_back", from_ns);
  reg_read(RegGclStatus, status);
  if (!status[0]) tb_fail("CONFIG_PENDING lost in a backward step");
  gcl_read_time(RegCctNs, value_ns);
  if (value_ns != base_ns)
    tb_fail($sformatf("CCT reads %0d after a step, expected %0d", value_ns, base_ns));
  gcl_wait_until(from_ns + 30_000);
  gcl_recording = 1'b0;
  gcl_check_timing("step_pending_back", from_ns, now_ns());

  cc_step(50_000, CcStepRestart, "step_pending_forward", from_ns);
  reg_read(RegGclStatus, status);
  if (!status[0]) tb_fail("CONFIG_PENDING lost in a forward step short of CCT");
  gcl_wait_until(base_ns + 4 * 3500);
  gcl_recording = 1'b0;
  gcl_check_timing("step_pending_forward", from_ns, now_ns());
  reg_read(RegOperCycleTime, value);
  if (value != 3500) tb_fail($sformatf("OPER_CYCLE_TIME reads %0d after CCT", value));

  // Another change, stepped past
  gcl_list_flat(main_list, cycle_ns);
  gcl_empty_subs(subs);
  gcl_load(main_list, subs, cycle_ns, 0);
  base_ns = gcl_align(now_ns() + 200_000, 1000) + 29;
  gcl_change(base_ns, cct);
  apb_write(RegIrqStatus, 32'hF);
  cc_step(base_ns + 50_000 - now_ns(), CcStepRestart, "step_past_cct", from_ns);
  reg_read(RegGclStatus, status);
  if (status[0]) tb_fail("CONFIG_PENDING still set after a step past CCT");
  reg_read(RegIrqStatus, value);
  if (!value[0]) tb_fail("IRQ_STATUS.CONFIG_CHANGED not set by a step past CCT");
  reg_read(RegOperCycleTime, value);
  if (value != cycle_ns)
    tb_fail($sformatf("OPER_CYCLE_TIME reads %0d after a step past CCT", value));
  gcl_read_time(RegOperBaseNs, value_ns);
  if (value_ns != base_ns)
    tb_fail($sformatf("OPER_BASE reads %0d after a step past CCT", value_ns));
  gcl_read_time(RegCctNs, value_ns);
  if (value_ns != cct)
    tb_fail($sformatf("CCT reads %0d after a step past it, was %0d", value_ns, cct));
  gcl_wait_until(from_ns + 4 * longint'(cycle_ns));
  gcl_recording = 1'b0;
  gcl_check_timing("step_past_cct", from_ns, now_ns());
  cc_check_restart_starts();
endtask

// Steps below STEP_THRESHOLD change nothing, and the threshold is the
// programmed one
task automatic cc_test_step_small();
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint cct;
  longint from_ns;
  longint steps[$];

  set_time(64'd1_700_000_000_000_000_000 + 999_000_000);
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_list_hier(main_list, subs);
  gcl_load(main_list, subs, 3500, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + 25_000, 1000), cct);
  cc_base_ns  = cct;
  cc_cycle_ns = 3500;
  gcl_wait_until(cct + 3 * 3500);
  gcl_recording = 1'b0;
  gcl_check_timing("step_small_before", from_ns, now_ns());

  steps = '{600, -20, -900, 990};
  foreach (steps[i]) begin
    string label;
    label = $sformatf("step_small_%0d", i);
    cc_step(steps[i], CcStepSmall, label, from_ns);
    gcl_wait_until(from_ns + 3 * 3500);
    gcl_recording = 1'b0;
    gcl_check_timing(label, from_ns, now_ns());
  end

  // Threshold of 100 ns: 500 ns restarts
  apb_write(RegStepThreshold, 32'd100);
  cc_step(500, CcStepRestart, "step_threshold_100", from_ns);
  gcl_wait_until(from_ns + 3 * 3500);
  gcl_recording = 1'b0;
  gcl_check_timing("step_threshold_100", from_ns, now_ns());
  apb_write(RegStepThreshold, 32'd1000);
  cc_check_restart_starts();
endtask

// A step whose reference lands on an old cycle start that the pending
// change's extension skips. The old list must show the state of its last
// cycle end until CCT.
task automatic cc_test_step_extend();
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_a;
  longint unsigned cycle_b;
  longint cct;
  longint old_start;
  longint from_ns;
  longint resume_ns;

  set_time(64'd1_700_000_000_000_000_000 + 999_000_000);
  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  cc_list_a(list_a, cycle_a, 1);
  cc_list_b(list_b, cycle_b, 1);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_a, 3000, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_a));
  cc_change_after_start(list_b, cycle_b, 3000, 1500, old_start, cct);
  gcl_recording = 1'b0;
  gcl_check_timing("step_extend_before", from_ns, now_ns());

  cc_step(old_start + 500 - CcLookaheadNs - now_ns(), CcStepRestart, "step_extend", resume_ns);
  if (gcl_ref.gates_at(resume_ns) != 8'h3C)
    tb_fail("step_extend: the model leaves the last cycle end state before CCT");
  gcl_wait_until(cct + 3 * longint'(cycle_b));
  gcl_recording = 1'b0;
  gcl_check_timing("step_extend", resume_ns, now_ns());
  cc_check_restart_starts();
endtask

// Steps with no list: nothing changes. Steps while the first list waits
// for its CCT: it keeps waiting, or starts at once when the step passes CCT.
task automatic cc_test_step_first(input bit past);
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint base_ns;
  longint from_ns;
  longint value_ns;
  logic [31:0] status;
  string label;

  set_time(64'd1_700_000_000_000_000_000 + 999_000_000);
  gcl_setup(gcl_speed, 0, 8'hA5);
  wait_cycles(100);
  cc_step(1_000_000, CcStepSmall, "step_no_list", from_ns);
  if (tx_gate_state !== 8'hA5)
    tb_fail($sformatf("gates %02h after a step with no list, ADMIN_GATE_STATES a5", tx_gate_state));

  gcl_empty_subs(subs);
  gcl_list_flat(main_list, cycle_ns);
  gcl_load(main_list, subs, cycle_ns, 0);
  base_ns = gcl_align(now_ns() + 200_000, 1000) + 7;
  gcl_change(base_ns, cct);
  label = past ? "step_first_past" : "step_first_back";
  cc_step(past ? base_ns + 30_000 - now_ns() : -50_000, CcStepEither, label, from_ns);
  reg_read(RegGclStatus, status);
  if (!past && !status[0]) tb_fail("the first list stopped waiting after a step");
  if (past && status[0]) tb_fail("CONFIG_PENDING still set after a step past the first CCT");
  gcl_read_time(RegCctNs, value_ns);
  if (value_ns != base_ns)
    tb_fail($sformatf("CCT reads %0d after a step, expected %0d", value_ns, base_ns));
  gcl_wait_until((past ? from_ns : cct) + 3 * longint'(cycle_ns));
  gcl_recording = 1'b0;
  gcl_check_timing(label, from_ns, now_ns());
endtask

// The change cuts the old cycle before its Set-And-Hold-MAC, whose release
// lies after it too. Hold must never be requested, so a preemptable frame
// queued where the old hold would have stood starts at once, whole.
task automatic cc_test_hold_cut();
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  longint unsigned cycle_ns;
  longint unsigned hold_ns;
  longint cct;
  longint old_start;
  longint from_ns;
  longint late_ns;
  logic [31:0] holds_before;
  logic [31:0] holds_after;
  tb_frame f;
  int index;

  gcl_setup(gcl_speed, 0, 8'hFF);
  apb_write(RegSelCtrl, 32'h01);
  apb_write(RegMmCtrl, 32'h000A_0003);
  cycle_ns = omp_ref_pkg::bytes_ns(4000, gcl_speed);
  hold_ns = omp_ref_pkg::bytes_ns(200, gcl_speed);
  list_a = '{
      omp_ref_pkg::set_gates(8'h7F, omp_ref_pkg::bytes_ns(1200, gcl_speed)),
      omp_ref_pkg::set_hold(8'hBF, omp_ref_pkg::bytes_ns(800, gcl_speed)),
      omp_ref_pkg::set_release(8'hDF, cycle_ns - omp_ref_pkg::bytes_ns(2000, gcl_speed))
  };
  list_b = '{
      omp_ref_pkg::set_gates(8'hFF, omp_ref_pkg::bytes_ns(3000, gcl_speed)),
      omp_ref_pkg::set_gates(8'hEF, cycle_ns - omp_ref_pkg::bytes_ns(3000, gcl_speed))
  };
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_ns, 0, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_ns));
  cc_change_after_start(list_b, cycle_ns, 0, omp_ref_pkg::bytes_ns(1000, gcl_speed), old_start,
                        cct);
  if (gcl_ref.hold_at(cct - 1) || gcl_ref.hold_at(cct + longint'(hold_ns)))
    tb_fail("hold_cut: the model requests hold across the change");

  // Hold count once the last old hold has been released
  gcl_wait_until(old_start + longint'(omp_ref_pkg::bytes_ns(400, gcl_speed)));
  reg_read(RegHoldCount, holds_before);
  $display("gcl: HOLD_COUNT %0d before the change", holds_before);

  // Ready where the old hold would stand
  gcl_wait_until(cct + longint'(omp_ref_pkg::bytes_ns(300, gcl_speed)) - 700);
  gcl_send(0, 600, f);
  gcl_wait_seen(f.id, cct + 4 * longint'(cycle_ns), index);
  gcl_check_frame(f, 1'b1, "hold_cut", late_ns);
  if (index >= 0 && seen[index].fragments != 1)
    tb_fail($sformatf(
            "preemptable frame went in %0d fragments after the change", seen[index].fragments));
  gcl_wait_until(cct + 3 * longint'(cycle_ns));
  reg_read(RegHoldCount, holds_after);
  if (holds_after != holds_before)
    tb_fail($sformatf(
            "HOLD_COUNT went from %0d to %0d after a change that cut the old hold",
            holds_before,
            holds_after
            ));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("hold_cut_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// A ConfigChange written while the copy-back runs takes effect when it
// ends. It changes the cycle time and the base of the list just copied, and
// its request time is the end of the copy, which a 1000 ns grid pins down.
task automatic cc_test_busy();
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_ns;
  longint cct;
  longint cct_second;
  longint base_ns;
  longint from_ns;
  longint busy_high_ns;
  longint busy_low_ns;
  longint earliest;
  longint latest;
  logic [31:0] status;
  logic [31:0] value;
  bit pending;

  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_flat(list_a, cycle_ns);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_ns, 0, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_ns));
  list_b = '{omp_ref_pkg::set_gates(8'h0F, 400), omp_ref_pkg::set_gates(8'hF0, 600)};
  gcl_load(list_b, subs, 1000, 0);
  gcl_change(gcl_align(now_ns() + 40_000, 1000) + 300, cct);

  // Catch BUSY
  gcl_wait_until(cct - 2000);
  status = 0;
  while (!status[1] && now_ns() < cct + 15_000) reg_read(RegGclStatus, status);
  if (!status[1]) begin
    tb_fail("GCL_STATUS.BUSY never seen after CCT");
    return;
  end
  busy_high_ns = now_ns();
  $display("gcl: copy-back seen %0d ns after CCT", busy_high_ns - cct);

  // Second change while the copy runs
  base_ns = 3;
  apb_write(RegAdminCycleTime, 32'd1200);
  apb_write(RegAdminBaseNs, 32'(base_ns));
  apb_write(RegAdminBaseSecLo, 32'd0);
  apb_write(RegAdminBaseSecHi, 32'd0);
  apb_write(RegGclConfigChange, 32'd1);
  reg_read(RegGclStatus, status);
  if (!status[1]) tb_fail("the copy-back ended before the second request, case not exercised");

  while (status[1]) begin
    busy_high_ns = now_ns();
    reg_read(RegGclStatus, status);
  end
  busy_low_ns = now_ns();
  $display("gcl: copy-back ended between %0d and %0d, %0d ns after CCT", busy_high_ns, busy_low_ns,
           busy_low_ns - cct);
  pending = status[0];
  for (int i = 0; i < 3000 && !pending; i++) begin
    reg_read(RegGclStatus, status);
    pending = status[0];
  end
  if (!pending) begin
    tb_fail("the request made during the copy-back never set CONFIG_PENDING");
    return;
  end
  wait_cycles(300);
  gcl_read_time(RegCctNs, cct_second);
  earliest = busy_high_ns - 40 + ConfigChangeMarginNs;
  latest   = busy_low_ns + 200 + ConfigChangeMarginNs + 1200;
  if ((cct_second - base_ns) % 1200 != 0 || cct_second < earliest || cct_second > latest)
    tb_fail($sformatf(
            "second CCT %0d, expected on the 1200 ns grid between %0d and %0d",
            cct_second,
            earliest,
            latest
            ));
  gcl_ref.set_list(list_b, subs, base_ns, 1200, 0);
  void'(gcl_ref.config_change(cct_second - ConfigChangeMarginNs));
  $display("gcl: second change CCT %0d", cct_second);
  gcl_wait_until(cct_second + 6 * 1200);
  reg_read(RegOperCycleTime, value);
  if (value != 1200) tb_fail($sformatf("OPER_CYCLE_TIME reads %0d after the second change", value));
  reg_read(RegOperListLen, value);
  if (value != 2) tb_fail($sformatf("OPER_LIST_LEN reads %0d after the second change", value));
  gcl_recording = 1'b0;
  gcl_check_timing("cc_busy", from_ns, now_ns());
endtask

// Review case: classes 1 and 0 preemptable, class 1 open for the first
// 15 us of a 31.25 us cycle with a backlog of maximum frames, class 0 open
// for the rest. Class 0 must get its frame out in its own window every cycle.
task automatic cc_test_review_window();
  gcl_entry_t main_list[$];
  longint unsigned cycle_ns;
  longint cct;
  longint from_ns;
  longint cycle_start;
  longint late_ns;
  tb_frame backlog[$];
  tb_frame class_zero[$];
  longint sent_in[$];
  tb_frame f;
  logic [31:0] value;
  int index;

  gcl_setup(gcl_speed, 0, 8'h00);
  apb_write(RegSelCtrl, 32'h03);
  apb_write(RegMmCtrl, 32'h000A_0003);
  main_list = '{omp_ref_pkg::set_gates(8'h02, 15_000), omp_ref_pkg::set_gates(8'h01, 16_250)};
  cycle_ns = 31_250;
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(main_list, cycle_ns, 0, cct);

  gcl_wait_until(cct - 10_000);
  for (int n = 0; n < 2; n++) begin
    gcl_send(1, 1518, f);
    backlog.push_back(f);
  end
  for (int k = 0; k < 6; k++) begin
    cycle_start = cct + k * longint'(cycle_ns);
    gcl_wait_until(cycle_start + 2000);
    gcl_send(0, 500, f);
    class_zero.push_back(f);
    sent_in.push_back(cycle_start);

    // Keep two maximum frames of class 1 waiting
    while (now_ns() < cycle_start + longint'(cycle_ns) - 2000) begin
      int unfinished;
      unfinished = 0;
      foreach (backlog[i]) if (gcl_seen_index(backlog[i].id) < 0) unfinished++;
      if (unfinished < 2 && k < 5) begin
        gcl_send(1, 1518, f);
        backlog.push_back(f);
      end
      wait_cycles(500);
    end
  end
  wait_all_sent(400_000);
  gcl_recording = 1'b0;

  foreach (class_zero[k]) begin
    gcl_check_frame(class_zero[k], 1'b0, "review_window", late_ns);
    index = gcl_seen_index(class_zero[k].id);
    if (index >= 0 && seen[index].start_ns >= sent_in[k] + longint'(cycle_ns))
      tb_fail($sformatf(
              "class 0 frame queued in the cycle at %0d missed its window, started at %0d",
              sent_in[k],
              seen[index].start_ns
              ));
  end
  foreach (backlog[i]) begin
    gcl_check_frame(backlog[i], 1'b0, "review_window", late_ns);
    index = gcl_seen_index(backlog[i].id);
    if (index >= 0 && seen[index].fragments != 1)
      tb_fail($sformatf(
              "class 1 frame %0d went in %0d fragments", backlog[i].id, seen[index].fragments));
  end
  gcl_report_counters();
  reg_read(RegAbandon, value);
  if (value != 0) tb_fail($sformatf("ABANDON is %0d", value));
  gcl_check_timing($sformatf("review_window_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// Review case: a preemptable frame cut for an express frame, then three
// maximum express frames back to back, longer than one OperCycleTime, while
// the preemptable gate stays open. The remainder must resume.
task automatic cc_test_review_burst();
  gcl_entry_t main_list[$];
  longint unsigned cycle_ns;
  longint cct;
  longint from_ns;
  longint burst_start;
  longint burst_end;
  tb_frame preempt_frame;
  tb_frame express[$];
  tb_frame f;
  logic [31:0] value;
  int unsigned start_before;
  int index;

  gcl_setup(gcl_speed, 0, 8'h00);
  apb_write(RegSelCtrl, 32'h01);
  apb_write(RegMmCtrl, 32'h000A_0003);
  main_list = '{omp_ref_pkg::set_gates(8'hFF, 20_000), omp_ref_pkg::set_gates(8'hF7, 11_250)};
  cycle_ns = 31_250;
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(main_list, cycle_ns, 0, cct);
  gcl_wait_until(cct + 1000);

  // Express frames once the preemptable one is on the wire
  start_before = wire_start_cycle;
  gcl_send(0, 1500, preempt_frame);
  for (int waited = 0; waited < 20_000; waited++) begin
    if (wire_start_cycle != start_before && wire_start_kind == KindStart) break;
    @(posedge clk);
  end
  for (int c = 7; c >= 5; c--) begin
    gcl_send(c, 1518, f);
    express.push_back(f);
  end
  wait_all_sent(200_000);
  gcl_recording = 1'b0;

  index = gcl_seen_index(preempt_frame.id);
  if (index < 0) tb_fail("the preemptable frame was never delivered");
  else if (seen[index].fragments < 2)
    tb_fail("the preemptable frame was not cut, case not exercised");
  burst_start = 0;
  burst_end   = 0;
  foreach (express[k]) begin
    int i;
    i = gcl_seen_index(express[k].id);
    if (i < 0) continue;
    if (k == 0) burst_start = seen[i].start_ns;
    burst_end = seen[i].end_ns;
  end
  $display("gcl: express burst from %0d to %0d, %0d ns against a cycle of %0d ns", burst_start,
           burst_end, burst_end - burst_start, cycle_ns);
  if (burst_end - burst_start <= longint'(cycle_ns))
    tb_fail("the express burst was not longer than a cycle, case not exercised");
  gcl_report_counters();
  reg_read(RegAbandon, value);
  if (value != 0) tb_fail($sformatf("ABANDON is %0d after an express burst", value));
  if (partner_discards != 0) tb_fail($sformatf("%0d partner discards", partner_discards));
  gcl_check_timing($sformatf("review_burst_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// Withdrawal of a pending change by a write to the admin bank

// The model forgets a change that was pending at t_ns
function automatic void cc_model_withdraw(input longint t_ns);
  while (gcl_ref.segments.size() > 0 && gcl_ref.segments[$].start_ns > t_ns) begin
    void'(gcl_ref.segments.pop_back());
  end
  if (gcl_ref.segments.size() > 0) gcl_ref.segments[$].end_ns = omp_ref_pkg::NoEnd;
endfunction

// Write one admin bank word while a change is pending. The write must be
// taken without PSLVERR and clear CONFIG_PENDING.
task automatic cc_withdraw(input logic [31:0] word);
  logic [31:0] rdata;
  logic [31:0] status;
  logic slverr;
  longint t_ns;
  reg_read(RegGclStatus, status);
  if (!status[0]) tb_fail("no change pending before the withdrawing write");
  t_ns = now_ns();
  apb_access(1'b1, RegAdminList, word, rdata, slverr);
  if (slverr) tb_fail("admin bank write to withdraw a pending change answered PSLVERR");
  reg_read(RegGclStatus, status);
  if (status[0]) tb_fail("CONFIG_PENDING still set after an admin bank write");
  apb_read(RegAdminList, rdata, slverr);
  if (slverr || rdata != word)
    tb_fail($sformatf("admin entry 0 reads 0x%08h after its withdrawing write", rdata));
  cc_model_withdraw(t_ns);
  $display("gcl: pending change withdrawn at %0d", t_ns);
endtask

// A change to B with its base some 80 us ahead is withdrawn and C changed
// in. The old list A must run on over B's base. With in_window set, C lands
// inside the extension window after an old cycle start.
task automatic cc_test_withdraw(input bit in_window);
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  gcl_entry_t list_c[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_a;
  longint unsigned cycle_b;
  longint unsigned cycle_c;
  longint cct;
  longint cct_b;
  longint old_start;
  longint from_ns;
  string label;

  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  cc_list_a(list_a, cycle_a, 1);
  cc_list_b(list_b, cycle_b, 1);
  list_c = '{
      omp_ref_pkg::set_gates(8'h33, 2500),
      omp_ref_pkg::set_gates(8'hCC, 2500),
      omp_ref_pkg::set_gates(8'h5A, 2000)
  };
  cycle_c = 7000;
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_a, 3000, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_a));

  gcl_load(list_b, subs, cycle_b, 3000);
  gcl_change(gcl_align(now_ns() + 80_000, 1000) + 500, cct_b);
  gcl_wait_until(now_ns() + 5000);
  cc_withdraw({16'd0, list_c[0].gates, 8'd0});

  // C before B's base, in_window or outside the extension after an old start
  cc_change_after_start(list_c, cycle_c, 2000, in_window ? 1500 : 5000, old_start, cct);
  if (cct >= cct_b) tb_fail($sformatf("C's CCT %0d not before B's base %0d", cct, cct_b));
  if (in_window) cc_expect_held("extended", old_start - 3000 + 1, cct - 1);
  gcl_wait_until(cct_b + 3 * longint'(cycle_c));
  gcl_recording = 1'b0;
  label = $sformatf("cc_withdraw%s_%s", in_window ? "_ext" : "", gcl_speed_text(gcl_speed));
  gcl_check_timing(label, from_ns, now_ns());
endtask

// With no list running the walker takes a change at once. It must still be
// withdrawn while CCT is far, and the gates stay at ADMIN_GATE_STATES over
// the withdrawn base.
task automatic cc_test_withdraw_first();
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  gcl_entry_t subs[16][$];
  longint unsigned cycle_a;
  longint unsigned cycle_b;
  longint cct;
  longint cct_a;
  longint from_ns;

  gcl_setup(gcl_speed, 0, 8'h5A);
  gcl_empty_subs(subs);
  cc_list_a(list_a, cycle_a, 1);
  cc_list_b(list_b, cycle_b, 1);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_load(list_a, subs, cycle_a, 0);
  gcl_change(gcl_align(now_ns() + 40_000, 1000) + 250, cct_a);
  gcl_wait_until(now_ns() + 3000);
  cc_withdraw({16'd0, list_b[0].gates, 8'd0});
  gcl_load(list_b, subs, cycle_b, 0);
  gcl_change(cct_a + 20_000 + 750, cct);
  cc_expect_held("withdrawn first list", from_ns + 1000, cct - 1);
  gcl_wait_until(cct + 3 * longint'(cycle_b));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("cc_withdraw_first_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// Admin bank writes that cannot be taken answer PSLVERR and change nothing:
// one after the walker has switched to the new list, shortly before CCT,
// and one during the copy-back. The admin window must then read back the
// new operational list.
task automatic cc_test_copy_write();
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  gcl_entry_t subs[16][$];
  logic [15:0] addrs[$];
  logic [31:0] values[$];
  longint unsigned cycle_a;
  longint unsigned cycle_b;
  longint cct;
  longint from_ns;
  logic [31:0] status;
  logic [31:0] rdata;
  logic slverr;
  bit busy_seen;

  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  cc_list_a(list_a, cycle_a, 1);
  cc_list_b(list_b, cycle_b, 1);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_a, 0, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_a));
  gcl_load(list_b, subs, cycle_b, 0);
  gcl_change(gcl_align(now_ns() + 30_000, 1000) + 100, cct);

  // Past the switch, which comes within the horizon of CCT
  gcl_wait_until(cct - 400);
  apb_access(1'b1, RegAdminList + 16'd4, 32'd12345, rdata, slverr);
  if (!slverr) tb_fail("admin bank write just before CCT answered without PSLVERR");
  reg_read(RegGclStatus, status);
  if (!status[0] && now_ns() < cct) tb_fail("the refused write withdrew the change");

  // During the copy-back
  busy_seen = 1'b0;
  while (!busy_seen && now_ns() < cct + 15_000) begin
    reg_read(RegGclStatus, status);
    busy_seen = status[1];
  end
  if (!busy_seen) tb_fail("GCL_STATUS.BUSY never seen after CCT");
  apb_access(1'b1, RegAdminList, 32'h0000_FF03, rdata, slverr);
  if (!slverr) tb_fail("admin bank write during the copy-back answered without PSLVERR");
  reg_read(RegGclStatus, status);
  if (!status[1]) tb_fail("the copy-back ended before the write, case not exercised");
  gcl_wait_not_busy();

  // Both windows hold B
  omp_ref_pkg::gcl_apb_writes(list_b, subs, 0, cycle_b, 0, addrs, values);
  foreach (addrs[i]) begin
    if (addrs[i] >= RegAdminList && addrs[i] < RegOperList) begin
      reg_expect(addrs[i], values[i], "admin entry after the copy-back");
      reg_expect(addrs[i] + (RegOperList - RegAdminList), values[i], "operational entry");
    end
  end
  gcl_wait_until(cct + 4 * longint'(cycle_b));
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("cc_copy_write_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

// A read of the admin bank made right after the ConfigChange request, while
// the engine checks a long list. It must wait and then answer with the word
// written, and must leave the change pending.
task automatic cc_test_check_read();
  gcl_entry_t list_a[$];
  gcl_entry_t list_b[$];
  gcl_entry_t subs[16][$];
  logic [15:0] addrs[$];
  logic [31:0] values[$];
  logic [31:0] word;
  logic [31:0] rdata;
  logic [31:0] status;
  logic slverr;
  longint unsigned cycle_a;
  longint cct;
  longint cct_read;
  longint cct_early;
  longint cct_late;
  longint base_ns;
  longint from_ns;
  longint request_early;
  longint request_late;
  int unsigned start_cycle;
  int unsigned idle_cycles;
  int unsigned check_cycles;
  longint unsigned seconds;
  bit pending;

  gcl_setup(gcl_speed, 0, 8'hFF);
  gcl_empty_subs(subs);
  gcl_list_flat(list_a, cycle_a);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  cc_start(list_a, cycle_a, 0, cct);
  gcl_wait_until(cct + 2 * longint'(cycle_a));

  // Long list, so that the check outlasts the request
  for (int i = 0; i < 120; i++) list_b.push_back(omp_ref_pkg::set_gates(8'(i * 29 + 3), 100));
  gcl_load(list_b, subs, 12_000, 0);
  omp_ref_pkg::gcl_apb_writes(list_b, subs, 0, 12_000, 0, addrs, values);
  word = 'x;
  foreach (addrs[i]) if (addrs[i] == RegAdminList) word = values[i];

  start_cycle = cycle;
  apb_read(RegAdminList, rdata, slverr);
  idle_cycles = cycle - start_cycle;
  if (slverr || rdata !== word)
    tb_fail($sformatf("admin entry 0 reads 0x%08h (PSLVERR %0b) before the change, expected 0x%08h",
                      rdata, slverr, word));

  // Request, then read at once
  base_ns = gcl_align(now_ns() + 60_000, 1000) + 300;
  seconds = longint'(base_ns) / NsPerSecond;
  apb_write(RegAdminBaseNs, 32'(base_ns % NsPerSecond));
  apb_write(RegAdminBaseSecLo, seconds[31:0]);
  apb_write(RegAdminBaseSecHi, {16'd0, seconds[47:32]});
  gcl_ref.set_list(list_b, subs, base_ns, 12_000, 0);
  request_early = now_ns();
  apb_write(RegGclConfigChange, 32'd1);
  request_late = now_ns();
  start_cycle = cycle;
  apb_read(RegAdminList, rdata, slverr);
  check_cycles = cycle - start_cycle;
  $display("gcl: admin read took %0d cycles idle and %0d cycles during the check", idle_cycles,
           check_cycles);
  if (slverr) tb_fail("an admin bank read during the check answered PSLVERR");
  if (rdata !== word)
    tb_fail($sformatf("admin entry 0 reads 0x%08h during the check, expected 0x%08h", rdata, word));
  if (check_cycles <= idle_cycles)
    tb_fail("the admin read did not wait, so it never met the check (case not exercised)");

  // The change goes ahead as if the read had not been made
  pending = 1'b0;
  for (int i = 0; i < 3000 && !pending; i++) begin
    reg_read(RegGclStatus, status);
    pending = status[0];
  end
  if (!pending) begin
    tb_fail("CONFIG_PENDING never set after a read during the check");
    return;
  end
  wait_cycles(300);
  gcl_read_time(RegCctNs, cct_read);
  void'(omp_ref_pkg::cct_compute(base_ns, 12_000, request_early + ConfigChangeMarginNs, cct_early));
  void'(omp_ref_pkg::cct_compute(base_ns, 12_000, request_late + ConfigChangeMarginNs, cct_late));
  if (cct_read == cct_late) begin
    cct = gcl_ref.config_change(request_late);
  end else begin
    if (cct_read != cct_early)
      tb_fail($sformatf("CCT reads %0d, expected %0d or %0d", cct_read, cct_early, cct_late));
    cct = gcl_ref.config_change(request_early);
  end
  gcl_wait_until(cct + 2 * 12_000);
  gcl_recording = 1'b0;
  gcl_check_timing($sformatf("cc_check_read_%s", gcl_speed_text(gcl_speed)), from_ns, now_ns());
endtask

task automatic run_cc_test(input string name, output bit found);
  found = 1'b1;
  gcl_speed = gcl_speed_of(name);
  case (gcl_stem(
      name
  ))
    "gcl_cc_base_zero": cc_test_base_zero();
    "gcl_cc_extend": cc_test_extend(1'b1);
    "gcl_cc_truncate": cc_test_extend(1'b0);
    "gcl_cc_extend_edge": cc_test_extend_edge();
    "gcl_cc_extend_oper": cc_test_extend_oper();
    "gcl_cc_extend_cut": cc_test_extend_cut();
    "gcl_cc_far": cc_test_far();
    "gcl_step_base": cc_test_step_base();
    "gcl_step_base_hier": cc_test_step_base();
    "gcl_step_pending": cc_test_step_pending();
    "gcl_step_small": cc_test_step_small();
    "gcl_step_extend": cc_test_step_extend();
    "gcl_step_first_back": cc_test_step_first(1'b0);
    "gcl_step_first_past": cc_test_step_first(1'b1);
    "gcl_cc_hold_cut": cc_test_hold_cut();
    "gcl_cc_busy": cc_test_busy();
    "gcl_review_window": cc_test_review_window();
    "gcl_review_burst": cc_test_review_burst();
    "gcl_cc_withdraw": cc_test_withdraw(1'b0);
    "gcl_cc_withdraw_ext": cc_test_withdraw(1'b1);
    "gcl_cc_withdraw_first": cc_test_withdraw_first();
    "gcl_cc_copy_write": cc_test_copy_write();
    "gcl_cc_check_read": cc_test_check_read();
    default: found = 1'b0;
  endcase
endtask
