// Reference model of the gate schedule, guard band and express wait
package omp_ref_pkg;
  import omp_pkg::*;

  // Times are absolute nanoseconds (seconds x 10^9 + nanoseconds)
  localparam longint NoEnd = 64'sh3FFF_FFFF_FFFF_FFFF;
  localparam longint unsigned OpenForever = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam longint Refused = -1;
  localparam longint unsigned ClockPeriodPs = 1876;
  localparam int unsigned IdleExpressCycles = 20;
  localparam int unsigned MainListMax = 512;
  localparam int unsigned SubListCount = 16;
  localparam int unsigned SubListMax = 32;

  // List operations as held in gcl_entry.op
  localparam int unsigned OpGates = 0;
  localparam int unsigned OpHold = 1;
  localparam int unsigned OpRelease = 2;
  localparam int unsigned OpCall = 3;

  localparam longint unsigned SlackBytes = 64'(GuardSlackBytes);
  localparam longint unsigned MinInterval = 64'(MinIntervalNs);
  localparam longint MarginNs = 64'(ConfigChangeMarginNs);
  localparam longint unsigned NsPerSec = 64'(NsPerSecond);

  // Wire bytes and guard band

  function automatic int unsigned wire_bytes(input int unsigned len);
    return PreambleBytes + ((len > MinFrameBytes) ? len : MinFrameBytes) + FcsBytes;
  endfunction

  function automatic longint unsigned byte_time_ps(input omp_speed_e s);
    case (s)
      Speed1G:  return 8000;
      Speed2G5: return 3200;
      default:  return 800;
    endcase
  endfunction

  // Nanoseconds that bytes take on the wire, rounded up
  function automatic longint unsigned bytes_ns(input longint unsigned bytes, input omp_speed_e s);
    return (bytes * byte_time_ps(s) + 999) / 1000;
  endfunction

  // bytes is the whole amount the guard band counts, wire bytes plus slack
  function automatic bit fits(input int unsigned bytes, input omp_speed_e s,
                              input longint unsigned open_ns);
    longint unsigned open_capped;
    longint unsigned count;
    open_capped = (open_ns > 64'h0000_00FF_FFFF_FFFF) ? 64'h0000_00FF_FFFF_FFFF : open_ns;
    count = longint'(bytes);
    case (s)
      Speed1G:  return 8 * count <= open_capped;
      Speed2G5: return 16 * count <= 5 * open_capped;
      default:  return 4 * count <= 5 * open_capped;
    endcase
  endfunction

  function automatic bit frame_fits(input int unsigned len, input omp_speed_e s,
                                    input longint unsigned open_ns);
    return fits(wire_bytes(len) + GuardSlackBytes, s, open_ns);
  endfunction

  // Shortest open time in which a frame of len bytes fits
  function automatic longint unsigned min_open_ns(input int unsigned len, input omp_speed_e s);
    longint unsigned count;
    count = 64'(wire_bytes(len)) + SlackBytes;
    case (s)
      Speed1G:  return 8 * count;
      Speed2G5: return (16 * count + 4) / 5;
      default:  return (4 * count + 4) / 5;
    endcase
  endfunction

  // Longest frame that fits an open time, 0 if none does
  function automatic int unsigned max_fit_len(input omp_speed_e s, input longint unsigned open_ns);
    int unsigned len;
    len = 0;
    for (int unsigned candidate = 1; candidate <= 2047; candidate++) begin
      if (frame_fits(candidate, s, open_ns)) len = candidate;
    end
    return len;
  endfunction

  // Byte budget handed to the MAC merge with a start or resume
  function automatic int unsigned pmac_budget(input omp_speed_e s, input longint unsigned open_ns);
    longint unsigned raw;
    if (open_ns >= OpenForever) return 32'hFFFF;
    case (s)
      Speed1G:  raw = open_ns >> 3;
      Speed2G5: raw = (5 * open_ns) >> 4;
      default:  raw = (5 * open_ns) >> 2;
    endcase
    raw = (raw > SlackBytes) ? raw - SlackBytes : 0;
    return (raw > 64'hFFFE) ? 32'hFFFE : 32'(raw);
  endfunction

  // Express wait

  // Longest preemptable frame that has no legal cut, in data bytes
  function automatic int unsigned uncuttable_len(input int unsigned add_frag_size);
    return 64 * add_frag_size + 119;
  endfunction

  // Wait built up from the cut rules: the longer of an uncuttable frame and a
  // minimum fragment with its mCRC, then the largest gap the deficit idle
  // count allows, which also covers the lane 0 alignment.
  function automatic int unsigned express_wait_derived_bytes(input int unsigned add_frag_size);
    int unsigned whole;
    int unsigned fragment;
    int unsigned piece;
    whole = PreambleBytes + uncuttable_len(add_frag_size) + FcsBytes;
    fragment = PreambleBytes + 64 * (1 + add_frag_size) - 4 + FcsBytes;
    piece = (whole > fragment) ? whole : fragment;
    return piece + 15;
  endfunction

  // The specification's allowance plus the start slack, never below the
  // derived wait
  function automatic int unsigned express_wait_bound_bytes(input int unsigned add_frag_size);
    int unsigned allowance;
    int unsigned derived;
    allowance = ExpressWaitBaseBytes + ExpressWaitStepBytes * add_frag_size + GuardSlackBytes;
    derived   = express_wait_derived_bytes(add_frag_size);
    return (allowance > derived) ? allowance : derived;
  endfunction

  function automatic int unsigned express_wait_bound_cycles(input omp_speed_e s,
                                                            input int unsigned add_frag_size);
    longint unsigned wait_ps;
    wait_ps = longint'(express_wait_bound_bytes(add_frag_size)) * byte_time_ps(s);
    return int'((wait_ps + ClockPeriodPs - 1) / ClockPeriodPs) + IdleExpressCycles;
  endfunction

  // Rounds towards minus infinity, because a restart can put the time
  // before the base
  function automatic longint floor_div(input longint value, input longint divisor);
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  // Config change time, and the restart point of a time step

  function automatic bit cct_compute(input longint base_ns, input longint unsigned cycle_ns,
                                     input longint reference_ns, output longint cct);
    longint unsigned elapsed;
    longint unsigned remainder;
    cct = 0;
    if (cycle_ns == 0) return 1'b0;
    if (base_ns >= reference_ns) begin
      cct = base_ns;
      return 1'b1;
    end
    elapsed = reference_ns - base_ns;
    remainder = elapsed % cycle_ns;
    cct = (remainder == 0) ? reference_ns : reference_ns + longint'(cycle_ns - remainder);
    return 1'b1;
  endfunction

  function automatic longint restart_point(input longint base_ns, input longint unsigned cycle_ns,
                                           input longint reference_ns);
    longint unsigned remainder;
    if (base_ns <= reference_ns) begin
      remainder = (reference_ns - base_ns) % cycle_ns;
      return reference_ns - longint'(remainder);
    end
    remainder = (base_ns - reference_ns) % cycle_ns;
    return (remainder == 0) ? reference_ns : reference_ns + longint'(remainder) - longint'(cycle_ns);
  endfunction

  // Lists

  typedef struct {
    int unsigned op;
    bit [7:0] gates;
    int unsigned sub_list;
    int unsigned repeat_count;
    longint unsigned interval;
  } gcl_entry;

  typedef gcl_entry gcl_list_t[$];

  function automatic gcl_entry set_gates(input bit [7:0] gates, input longint unsigned interval);
    gcl_entry entry;
    entry = '{op: OpGates, gates: gates, sub_list: 0, repeat_count: 0, interval: interval};
    return entry;
  endfunction

  function automatic gcl_entry set_hold(input bit [7:0] gates, input longint unsigned interval);
    gcl_entry entry;
    entry = '{op: OpHold, gates: gates, sub_list: 0, repeat_count: 0, interval: interval};
    return entry;
  endfunction

  function automatic gcl_entry set_release(input bit [7:0] gates, input longint unsigned interval);
    gcl_entry entry;
    entry = '{op: OpRelease, gates: gates, sub_list: 0, repeat_count: 0, interval: interval};
    return entry;
  endfunction

  function automatic gcl_entry call_sub(input int unsigned sub_list,
                                        input int unsigned repeat_count);
    gcl_entry entry;
    entry = '{
        op: OpCall,
        gates: 0,
        sub_list: sub_list,
        repeat_count: repeat_count,
        interval: 0
    };
    return entry;
  endfunction

  // Register writes that program a list into the admin bank. The config
  // change request itself is left to the caller.
  function automatic void gcl_apb_writes(
      input gcl_entry main_list[$], input gcl_entry sub_lists[16][$], input longint base_ns,
      input longint unsigned cycle_ns, input longint unsigned ext_ns, ref logic [15:0] addrs[$],
      ref logic [31:0] values[$]);
    longint unsigned seconds;
    addrs.delete();
    values.delete();

    // Entries first, lengths after
    foreach (main_list[i]) begin
      gcl_entry_words(main_list[i], 16'h8000 + 16'(8 * i), addrs, values);
    end
    for (int k = 0; k < SubListCount; k++) begin
      for (int j = 0; j < sub_lists[k].size(); j++) begin
        if (j < SubListMax) begin
          gcl_entry_words(sub_lists[k][j], 16'h8000 + 16'(8 * (512 + 32 * k + j)), addrs, values);
        end
      end
      addrs.push_back(16'h0440 + 16'(4 * k));
      values.push_back(32'(sub_lists[k].size()));
    end
    addrs.push_back(16'h0408);
    values.push_back(32'(main_list.size()));

    // Cycle and base
    seconds = longint'(base_ns) / NsPerSec;
    addrs.push_back(16'h040C);
    values.push_back(cycle_ns[31:0]);
    addrs.push_back(16'h0410);
    values.push_back(ext_ns[31:0]);
    addrs.push_back(16'h0414);
    values.push_back(32'(longint'(base_ns) % NsPerSec));
    addrs.push_back(16'h0418);
    values.push_back(seconds[31:0]);
    addrs.push_back(16'h041C);
    values.push_back({16'd0, seconds[47:32]});
  endfunction

  function automatic void gcl_entry_words(input gcl_entry entry, input logic [15:0] addr,
                                          ref logic [15:0] addrs[$], ref logic [31:0] values[$]);
    logic [31:0] word;
    word = '0;
    word[1:0] = entry.op[1:0];
    if (entry.op == OpCall) begin
      word[19:16] = entry.sub_list[3:0];
      word[31:24] = entry.repeat_count[7:0];
    end else begin
      word[15:8] = entry.gates;
    end
    addrs.push_back(addr);
    values.push_back(word);
    addrs.push_back(addr + 16'd4);
    values.push_back(entry.interval[31:0]);
  endfunction

  // One operational list and the span of time it runs
  class gcl_segment;
    longint start_ns;
    longint end_ns;
    longint request_ns;
    longint base_ns;
    longint unsigned cycle_ns;
    longint unsigned ext_ns;
    bit [7:0] gates[$];
    int unsigned ops[$];
    longint offsets[$];
    int last_hold[$];
    bit hold_in;
    int full_hold;
    longint resume_ns;
  endclass

  // Flat IEEE 802.1Qbv model of the configured lists
  class gcl_model;
    bit gate_enabled;
    bit [7:0] admin_gate_states;

    // Cycle timer extension of IEEE 802.1Qbv, with the old list's own
    // OperCycleTimeExtension
    bit extension_enabled;

    gcl_entry admin_main[$];
    gcl_entry admin_sub[16][$];
    longint admin_base_ns;
    longint unsigned admin_cycle_ns;
    longint unsigned admin_ext_ns;

    gcl_segment segments[$];
    int unsigned config_errors;
    string refusal;

    function new();
      gate_enabled = 1'b1;
      admin_gate_states = 8'hFF;
      extension_enabled = 1'b1;
      config_errors = 0;
    endfunction

    function void set_list(input gcl_entry main_list[$], input gcl_entry sub_lists[16][$],
                           input longint base_ns, input longint unsigned cycle_ns,
                           input longint unsigned ext_ns);
      admin_main = main_list;
      for (int k = 0; k < SubListCount; k++) admin_sub[k] = sub_lists[k];
      admin_base_ns  = base_ns;
      admin_cycle_ns = cycle_ns;
      admin_ext_ns   = ext_ns;
    endfunction

    // Refusal rules, first broken rule in refusal
    // The rules look at every entry of the flat list, also one that a cycle
    // end cuts off. A sub-list that is never called counts for nothing.
    function bit admin_valid();
      refusal = "";
      if (admin_main.size() == 0) refusal = "main list empty";
      else if (admin_main.size() > MainListMax) refusal = "main list longer than 512";
      else if (admin_cycle_ns < MinInterval) refusal = "cycle time below MinIntervalNs";
      if (refusal != "") return 1'b0;

      foreach (admin_main[i]) begin
        if (admin_main[i].op == OpCall) begin
          int unsigned k;
          k = admin_main[i].sub_list;
          if (admin_main[i].repeat_count == 0) refusal = $sformatf("entry %0d repeat zero", i);
          else if (k >= SubListCount) refusal = $sformatf("entry %0d calls sub-list %0d", i, k);
          else if (admin_sub[k].size() == 0)
            refusal = $sformatf("entry %0d calls empty sub-list %0d", i, k);
          else if (admin_sub[k].size() > SubListMax)
            refusal = $sformatf("sub-list %0d longer than 32", k);
          else begin
            for (int j = 0; j < admin_sub[k].size(); j++) begin
              if (admin_sub[k][j].op == OpCall)
                refusal = $sformatf("sub-list %0d entry %0d is a call", k, j);
              else if (admin_sub[k][j].interval < MinInterval)
                refusal = $sformatf("sub-list %0d entry %0d interval below minimum", k, j);
            end
          end
        end else if (admin_main[i].interval < MinInterval) begin
          refusal = $sformatf("entry %0d interval below minimum", i);
        end
        if (refusal != "") return 1'b0;
      end
      return 1'b1;
    endfunction

    // Expand the admin list into a new segment
    function gcl_segment flatten();
      gcl_segment seg;
      longint offset;
      int hold_state;
      seg = new();
      seg.base_ns = admin_base_ns;
      seg.cycle_ns = admin_cycle_ns;
      seg.ext_ns = admin_ext_ns;
      offset = 0;
      hold_state = -1;
      foreach (admin_main[i]) begin
        if (admin_main[i].op == OpCall) begin
          for (int unsigned r = 0; r < admin_main[i].repeat_count; r++) begin
            for (int j = 0; j < admin_sub[admin_main[i].sub_list].size(); j++) begin
              append_entry(seg, admin_sub[admin_main[i].sub_list][j], offset, hold_state);
            end
          end
        end else begin
          append_entry(seg, admin_main[i], offset, hold_state);
        end
      end

      // Hold after a full cycle, -1 when no entry inside the cycle changes it
      seg.full_hold = -1;
      foreach (seg.offsets[i]) begin
        if (seg.offsets[i] < longint'(seg.cycle_ns)) seg.full_hold = seg.last_hold[i];
      end
      return seg;
    endfunction

    function void append_entry(gcl_segment seg, input gcl_entry entry, inout longint offset,
                               inout int hold_state);
      if (entry.op == OpHold) hold_state = 1;
      if (entry.op == OpRelease) hold_state = 0;
      seg.gates.push_back(entry.gates);
      seg.ops.push_back(entry.op);
      seg.offsets.push_back(offset);
      seg.last_hold.push_back(hold_state);
      offset += longint'(entry.interval);
    endfunction

    // Request a config change at request_ns. Returns ConfigChangeTime, or
    // Refused when the admin list breaks a rule.
    function longint config_change(input longint request_ns);
      gcl_segment seg;
      longint cct;
      if (!admin_valid()) begin
        config_errors++;
        return Refused;
      end
      if (!cct_compute(admin_base_ns, admin_cycle_ns, request_ns + MarginNs, cct)) begin
        refusal = "calculator error";
        config_errors++;
        return Refused;
      end

      // A change still pending is replaced
      while (segments.size() > 0 && segments[$].start_ns > request_ns) begin
        void'(segments.pop_back());
        if (segments.size() > 0) segments[$].end_ns = NoEnd;
      end
      seg = flatten();
      seg.start_ns = cct;
      seg.end_ns = NoEnd;
      seg.request_ns = request_ns;
      seg.hold_in = 1'b0;
      if (segments.size() > 0) begin
        segments[$].end_ns = cct;
        seg.hold_in = hold_at(cct - 1);
      end
      segments.push_back(seg);
      return cct;
    endfunction

    // Restart after a time step above STEP_THRESHOLD. before_ns is the
    // schedule time before the step, reference_ns the new time plus the
    // egress latency and the apply lookahead. A pending list keeps its
    // ConfigChangeTime, or starts at once when the reference has passed it.
    // The list in force restarts on its own grid, also before its base. Hold
    // stays as it was until the entry in force or a later one changes it. The
    // gates held during the restart itself are not modelled.
    function void time_step(input longint before_ns, input longint reference_ns);
      gcl_segment running;
      gcl_segment pending;
      gcl_segment restarted;
      longint cycle_start;
      longint cycle_end;
      bit hold;
      if (!gate_enabled || segments.size() == 0) return;
      running = find_segment(before_ns);
      pending = (segments[$].start_ns > before_ns) ? segments[$] : null;
      hold = hold_at(before_ns);
      if (pending != null && reference_ns >= pending.start_ns) begin
        running = pending;
        pending = null;
      end
      if (running == null) return;

      // Every old cycle start after the restart point is still to come, so
      // the extension of a pending change can skip it
      if (pending != null)
        pending.request_ns = restart_point(running.base_ns, running.cycle_ns, reference_ns) - 1;
      cycle_bounds(running, reference_ns, cycle_start, cycle_end);

      restarted = new running;
      restarted.start_ns = cycle_start;
      restarted.end_ns = (pending == null) ? NoEnd : pending.start_ns;
      restarted.hold_in = hold;
      restarted.resume_ns = reference_ns;
      segments.delete();
      segments.push_back(restarted);
      if (pending != null) begin
        segments.push_back(pending);
        pending.hold_in = hold_at(pending.start_ns - 1);
      end
    endfunction

    function gcl_segment find_segment(input longint t_ns);
      for (int i = segments.size() - 1; i >= 0; i--) begin
        if (segments[i].start_ns <= t_ns) return segments[i];
      end
      return null;
    endfunction

    // Cycle in force at t_ns. While a change is pending, every old cycle
    // start in [CCT - OperCycleTimeExtension, CCT) that comes after the
    // request is skipped, and the cycle before it runs on to CCT. An old
    // cycle that holds CCT and is not extended is cut there.
    function void cycle_bounds(gcl_segment seg, input longint t_ns, output longint cycle_start,
                               output longint cycle_end);
      longint cycle;
      longint skip_from;
      longint first_skip;
      cycle = longint'(seg.cycle_ns);
      cycle_start = seg.base_ns + floor_div(t_ns - seg.base_ns, cycle) * cycle;
      cycle_end = cycle_start + cycle;
      if (cycle_end > seg.end_ns) cycle_end = seg.end_ns;
      if (!extension_enabled || seg.end_ns == NoEnd) return;

      skip_from = seg.end_ns - longint'(seg.ext_ns);
      if (skip_from <= next_request(seg)) skip_from = next_request(seg) + 1;
      first_skip = seg.base_ns + floor_div(skip_from - seg.base_ns + cycle - 1, cycle) * cycle;
      if (first_skip >= seg.end_ns || first_skip - cycle < seg.start_ns) return;
      if (cycle_start >= first_skip - cycle) begin
        cycle_start = first_skip - cycle;
        cycle_end   = seg.end_ns;
      end
    endfunction

    // Offset into the cycle. Entries that a cycle end cuts off do not run in
    // an extended cycle either, so the state at the cycle end holds.
    function longint cycle_offset(gcl_segment seg, input longint t_ns, input longint cycle_start);
      longint offset;
      offset = t_ns - cycle_start;
      return (offset >= longint'(seg.cycle_ns)) ? longint'(seg.cycle_ns) - 1 : offset;
    endfunction

    function longint next_request(gcl_segment seg);
      foreach (segments[i]) begin
        if (segments[i] == seg && i + 1 < segments.size()) return segments[i+1].request_ns;
      end
      return NoEnd;
    endfunction

    // Last entry with offset at or below the cycle offset
    function int find_entry(gcl_segment seg, input longint offset);
      int low;
      int high;
      int middle;
      low  = 0;
      high = seg.offsets.size() - 1;
      while (low < high) begin
        middle = (low + high + 1) / 2;
        if (seg.offsets[middle] <= offset) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    function bit [7:0] gates_at(input longint t_ns);
      gcl_segment seg;
      longint cycle_start;
      longint cycle_end;
      if (!gate_enabled) return 8'hFF;
      seg = find_segment(t_ns);
      if (seg == null) return admin_gate_states;
      cycle_bounds(seg, t_ns, cycle_start, cycle_end);
      return seg.gates[find_entry(seg, cycle_offset(seg, t_ns, cycle_start))];
    endfunction

    function bit hold_at(input longint t_ns);
      gcl_segment seg;
      longint cycle_start;
      longint cycle_end;
      bit hold;
      int index;
      int resume_index;
      if (!gate_enabled) return 1'b0;
      seg = find_segment(t_ns);
      if (seg == null) return 1'b0;
      cycle_bounds(seg, t_ns, cycle_start, cycle_end);
      hold = seg.hold_in;
      if (cycle_start != seg.start_ns && seg.full_hold >= 0) hold = seg.full_hold[0];
      index = find_entry(seg, cycle_offset(seg, t_ns, cycle_start));

      // A restart applies the entry in force, not the ones it skipped
      if (cycle_start == seg.start_ns && seg.resume_ns > cycle_start) begin
        resume_index = find_entry(seg, cycle_offset(seg, seg.resume_ns, cycle_start));
        for (int i = resume_index; i <= index; i++) begin
          if (seg.ops[i] == OpHold) hold = 1'b1;
          if (seg.ops[i] == OpRelease) hold = 1'b0;
        end
      end else if (seg.last_hold[index] >= 0) begin
        hold = seg.last_hold[index][0];
      end
      return hold;
    endfunction

    // Next time after t_ns at which an entry, a cycle or a list starts
    function longint next_event_after(input longint t_ns);
      gcl_segment seg;
      longint cycle_start;
      longint cycle_end;
      int index;
      seg = find_segment(t_ns);
      if (seg == null) begin
        if (segments.size() > 0) return segments[0].start_ns;
        return NoEnd;
      end
      cycle_bounds(seg, t_ns, cycle_start, cycle_end);
      index = find_entry(seg, cycle_offset(seg, t_ns, cycle_start)) + 1;
      if (index < seg.offsets.size() && seg.offsets[index] < longint'(seg.cycle_ns) &&
          cycle_start + seg.offsets[index] < cycle_end)
        return cycle_start + seg.offsets[index];
      return cycle_end;
    endfunction

    // Gate changes in (t0, t1], only those that change the states
    function void changes_between(input longint t0, input longint t1, ref longint times[$],
                                  ref bit [7:0] states[$]);
      longint t_now;
      longint t_next;
      bit [7:0] current;
      bit [7:0] next_states;
      times.delete();
      states.delete();
      if (!gate_enabled) return;
      current = gates_at(t0);
      t_now   = t0;
      forever begin
        t_next = next_event_after(t_now);
        if (t_next > t1 || t_next >= NoEnd) break;
        next_states = gates_at(t_next);
        if (next_states != current) begin
          times.push_back(t_next);
          states.push_back(next_states);
        end
        current = next_states;
        t_now   = t_next;
      end
    endfunction

    // Hold changes in (t0, t1]
    function void hold_changes_between(input longint t0, input longint t1, ref longint times[$],
                                       ref bit states[$]);
      longint t_now;
      longint t_next;
      bit current;
      bit next_hold;
      times.delete();
      states.delete();
      if (!gate_enabled) return;
      current = hold_at(t0);
      t_now   = t0;
      forever begin
        t_next = next_event_after(t_now);
        if (t_next > t1 || t_next >= NoEnd) break;
        next_hold = hold_at(t_next);
        if (next_hold != current) begin
          times.push_back(t_next);
          states.push_back(next_hold);
        end
        current = next_hold;
        t_now   = t_next;
      end
    endfunction

    // How long gate c stays open from t_ns, 0 when it is closed
    function longint unsigned open_remaining(input int unsigned c, input longint t_ns);
      longint t_now;
      longint t_next;
      gcl_segment last;
      if (!gates_at(t_ns) [c]) return 0;
      if (!gate_enabled || segments.size() == 0) return OpenForever;

      // Before the first list an admin state runs only to its CCT
      if (t_ns < segments[0].start_ns) return longint'(segments[0].start_ns - t_ns);
      last  = segments[$];
      t_now = t_ns;
      forever begin
        t_next = next_event_after(t_now);
        if (t_next >= NoEnd) return OpenForever;
        if (!gates_at(t_next) [c]) return longint'(t_next - t_ns);

        // Two whole cycles of the last list open means open for good
        if (t_next >= last.start_ns) begin
          longint from;
          from = (t_ns > last.start_ns) ? t_ns : last.start_ns;
          if (t_next - from >= 2 * longint'(last.cycle_ns)) return OpenForever;
        end
        t_now = t_next;
      end
    endfunction

    // Next time at or after t_ns at which gate c is open, NoEnd if never
    function longint next_open(input int unsigned c, input longint t_ns, input longint limit_ns);
      longint t_now;
      t_now = t_ns;
      while (!gates_at(
          t_now
      ) [c]) begin
        t_now = next_event_after(t_now);
        if (t_now >= limit_ns || t_now >= NoEnd) return NoEnd;
      end
      return t_now;
    endfunction

    // Earliest time at or after ready_ns at which a frame of class c may start
    // (gate open and the frame fits), with the end of that open window.
    // NoEnd when it fits nowhere before limit_ns.
    function longint earliest_fit(input int unsigned c, input int unsigned len, input omp_speed_e s,
                                  input longint ready_ns, input longint limit_ns,
                                  output longint window_end);
      longint t_now;
      longint unsigned remaining;
      t_now = ready_ns;
      window_end = NoEnd;
      forever begin
        t_now = next_open(c, t_now, limit_ns);
        if (t_now >= NoEnd) return NoEnd;
        remaining = open_remaining(c, t_now);
        if (frame_fits(len, s, remaining)) begin
          window_end = (remaining >= OpenForever) ? NoEnd : t_now + longint'(remaining);
          return t_now;
        end
        t_now += longint'(remaining);
      end
    endfunction

    // Judge where a frame started. start_ns is the schedule time of its first
    // word (wire time plus the egress latency), ready_ns when it could first
    // have started. tolerance_ns covers the apply slack. With exclusive set
    // nothing else competed, so it must not have passed a window where it
    // fits by more than tolerance_ns. late_ns is one more than the spare time
    // of a fitting window that was passed, and 0 when none was.
    function string check_start(input int unsigned c, input int unsigned len, input omp_speed_e s,
                                input longint ready_ns, input longint start_ns,
                                input longint tolerance_ns, input bit exclusive,
                                output longint late_ns);
      longint t_now;
      longint window_start;
      longint window_end;
      longint unsigned remaining;
      longint first_fit_start;
      longint first_fit_slack;
      longint unsigned need;
      late_ns = 0;
      first_fit_start = NoEnd;
      first_fit_slack = 0;
      need = min_open_ns(len, s);
      t_now = ready_ns;
      forever begin
        window_start = next_open(c, t_now, start_ns + tolerance_ns + 1);
        if (window_start >= NoEnd)
          return $sformatf(
              "class %0d frame of %0d bytes started at %0d with its gate closed", c, len, start_ns
          );
        remaining  = open_remaining(c, window_start);
        window_end = (remaining >= OpenForever) ? NoEnd : window_start + longint'(remaining);
        if (frame_fits(len, s, remaining) && first_fit_start == NoEnd) begin
          first_fit_start = window_start;
          first_fit_slack = longint'(remaining) - longint'(need);
        end
        if (start_ns >= window_start - tolerance_ns && start_ns < window_end) begin
          if (!frame_fits(len, s, remaining))
            return $sformatf(
                "class %0d frame of %0d bytes started at %0d in a window [%0d,%0d) it does not fit (needs %0d ns)",
                c,
                len,
                start_ns,
                window_start,
                window_end,
                need
            );
          if (exclusive && first_fit_start < window_start) begin
            late_ns = first_fit_slack + 1;
            if (first_fit_slack > tolerance_ns)
              return $sformatf(
                  "class %0d frame of %0d bytes passed window at %0d with %0d ns to spare, started at %0d",
                  c,
                  len,
                  first_fit_start,
                  first_fit_slack,
                  start_ns
              );
          end
          return "";
        end
        if (window_end >= NoEnd) return $sformatf("class %0d start %0d not placed", c, start_ns);
        t_now = window_end;
      end
    endfunction
  endclass

  // Earliest starts of queued frames on one wire without preemption: strict
  // priority among the frames whose gate is open and that fit, one at a time,
  // a 12-byte gap after each. Preemptable classes also wait out hold.
  typedef struct {
    int unsigned tc;
    int unsigned len;
    longint ready_ns;
  } ref_frame;

  typedef struct {
    longint start_ns;
    longint end_ns;
    longint window_end_ns;
  } ref_slot;

  function automatic void plan_frames(gcl_model model, input ref_frame frames[$],
                                      input bit [7:0] preemptable, input omp_speed_e s,
                                      input longint limit_ns, ref ref_slot slots[$]);
    int heads[8][$];
    longint t_now;
    longint t_next;
    int chosen;
    slots.delete();
    foreach (frames[i]) begin
      ref_slot empty;
      empty = '{start_ns: NoEnd, end_ns: NoEnd, window_end_ns: NoEnd};
      slots.push_back(empty);
      heads[frames[i].tc].push_back(i);
    end
    t_now = NoEnd;
    foreach (frames[i]) if (frames[i].ready_ns < t_now) t_now = frames[i].ready_ns;

    while (t_now < limit_ns) begin
      chosen = -1;
      for (int c = 7; c >= 0 && chosen < 0; c--) begin
        if (heads[c].size() > 0) begin
          int index;
          index = heads[c][0];
          if (frames[index].ready_ns <= t_now && !(preemptable[c] && model.hold_at(
                  t_now
              )) && frame_fits(
                  frames[index].len, s, model.open_remaining(c, t_now)
              ))
            chosen = c;
        end
      end
      if (chosen >= 0) begin
        int index;
        longint unsigned remaining;
        index = heads[chosen].pop_front();
        remaining = model.open_remaining(chosen, t_now);
        slots[index].start_ns = t_now;
        slots[index].end_ns = t_now + longint'(bytes_ns(64'(wire_bytes(frames[index].len)), s));
        slots[index].window_end_ns = (remaining >= OpenForever) ? NoEnd :
            t_now + longint'(remaining);
        t_now = slots[index].end_ns + longint'(bytes_ns(12, s));
        continue;
      end

      // Nothing can start: move to the next list event or arrival
      t_next = model.next_event_after(t_now);
      foreach (frames[i]) begin
        if (frames[i].ready_ns > t_now && frames[i].ready_ns < t_next) t_next = frames[i].ready_ns;
      end
      if (t_next >= NoEnd) break;
      t_now = t_next;
    end
  endfunction

endpackage
