// Reference model of the Sync path: message contents, Slave pairing and servo
package omp_ts_sync_ref_pkg;
  import omp_pkg::*;
  import omp_ts_pkg::*;
  import omp_ts_tb_pkg::*;
  import omp_ts_ref_pkg::*;

  localparam int RateShift = 41;
  localparam ts_wide_t RateWordMax = (128'sd1 <<< 31) - 1;
  localparam ts_wide_t RateWordMin = -(128'sd1 <<< 31);
  localparam ts_wide_t FractionUnits = 128'sd65536;

  // Rate arithmetic. Every product with a rate offset is floored, as the
  // arithmetic unit does.

  function automatic ts_wide_t rate_product(input ts_wide_t value, input ts_wide_t rate);
    return (value * rate) >>> RateShift;
  endfunction

  // Link delay in local time, D - floor(D r / 2^41)
  function automatic ts_wide_t local_link_delay(input ts_wide_t delay, input ts_wide_t nrr);
    return delay - rate_product(delay, nrr);
  endfunction

  // Cumulative rate offset past this port, cum + r + floor(cum r / 2^41)
  function automatic ts_wide_t chain_rate(input ts_wide_t cumulative, input ts_wide_t nrr);
    return cumulative + nrr + rate_product(cumulative, nrr);
  endfunction

  function automatic logic signed [31:0] saturate_rate(input ts_wide_t rate);
    if (rate > RateWordMax) return 32'sh7FFF_FFFF;
    if (rate < RateWordMin) return 32'sh8000_0000;
    return 32'(rate);
  endfunction

  // Bridge: correctionField of a Master Follow_Up
  function automatic ts_wide_t relay_correction(input ts_wide_t received, input ts_wide_t egress,
                                                input ts_wide_t ingress, input ts_wide_t delay,
                                                input ts_wide_t rate);
    ts_wide_t span;
    span = egress - ingress + delay;
    return received + span + rate_product(span, rate);
  endfunction

  // Slave: grandmaster time at the Sync's ingress
  function automatic ts_wide_t grandmaster_time(input ts_wide_t origin, input ts_wide_t delay,
                                                input ts_wide_t rate);
    return origin + delay + rate_product(delay, rate);
  endfunction

  // Increment of the synchronized clock for a rate offset
  function automatic logic [35:0] sync_increment(input logic [35:0] local_inc, input ts_wide_t rate);
    ts_wide_t increment;
    increment = ts_wide_t'(local_inc);
    return 36'(increment + rate_product(increment, rate));
  endfunction

  // Seconds of two stamps further apart than the time difference takes
  function automatic bit beyond_difference(input ts_wide_t a, input ts_wide_t b);
    ts_wide_t sec_a;
    ts_wide_t sec_b;
    sec_a = a / UnitsPerSec;
    sec_b = b / UnitsPerSec;
    return sec_a - sec_b > 127 || sec_b - sec_a > 127;
  endfunction

  function automatic ts_wide_t magnitude(input ts_wide_t value);
    return (value < 0) ? -value : value;
  endfunction

  // Synchronized clock of one core, exact where every change is known. It
  // reads the local clock until its first set, step or rate change.
  class sync_clock;
    ts_clock_model local_clock;
    longint seg_from[$];
    ts_wide_t seg_base[$];
    ts_wide_t seg_inc[$];
    longint step_edges[$];

    function new(input ts_clock_model clock);
      local_clock = clock;
    endfunction

    function int segment(input longint edge_index);
      int found;
      found = -1;
      foreach (seg_from[i]) if (seg_from[i] <= edge_index) found = i;
      return found;
    endfunction

    function ts_wide_t at_edge(input longint edge_index);
      int s;
      s = segment(edge_index);
      if (s < 0) return ts_wide_t'(local_clock.time_at_edge(edge_index));
      return seg_base[s] + ts_wide_t'(edge_index - seg_from[s]) * seg_inc[s];
    endfunction

    function ts_wide_t increment_at(input longint edge_index);
      int s;
      s = segment(edge_index);
      if (s >= 0) return seg_inc[s];
      return ts_wide_t'(local_clock.time_at_edge(edge_index + 1)) -
          ts_wide_t'(local_clock.time_at_edge(edge_index));
    endfunction

    function void add_segment(input longint edge_index, input ts_wide_t base, input ts_wide_t inc);
      while (seg_from.size() != 0 && seg_from[$] >= edge_index) begin
        void'(seg_from.pop_back());
        void'(seg_base.pop_back());
        void'(seg_inc.pop_back());
      end
      seg_from.push_back(edge_index);
      seg_base.push_back(base);
      seg_inc.push_back(inc);
    endfunction

    // Host set: 2^-16 ns resolution, the lower fraction bits cleared
    function void set_time(input longint edge_index, input ts_wide_t value);
      add_segment(edge_index, value, increment_at(edge_index));
      step_edges.push_back(edge_index);
    endfunction

    function void step_time(input longint edge_index, input ts_wide_t delta);
      add_segment(edge_index, at_edge(edge_index) + delta, increment_at(edge_index));
      step_edges.push_back(edge_index);
    endfunction

    function void set_increment(input longint edge_index, input ts_wide_t inc);
      add_segment(edge_index, at_edge(edge_index - 1) + inc, inc);
    endfunction

    function logic [7:0] steps_at(input longint edge_index);
      int unsigned count;
      count = 0;
      foreach (step_edges[i]) if (step_edges[i] <= edge_index) count++;
      return 8'(count);
    endfunction

    // Time at a true instant, between the edges around it
    function ts_wide_t at_fs(input longint t_fs);
      longint edge_index;
      longint into_fs;
      ts_wide_t earlier;
      ts_wide_t later;
      edge_index = local_clock.edge_at(t_fs);
      into_fs = t_fs - local_clock.edge_fs(edge_index);
      earlier = at_edge(edge_index);
      later = at_edge(edge_index + 1);
      return earlier + ((later - earlier) * ts_wide_t'(into_fs)) / ts_wide_t'(local_clock.period_fs);
    endfunction
  endclass

  // Tap stamp of a frame in a synchronized clock
  function automatic omp_ts_stamp_t sync_frame_stamp(input sync_clock clock, input ts_frame frame,
                                                     input omp_ts_latency_t latency);
    longint transfer_edge;
    omp_ts_phase_t phase;
    transfer_edge = frame.data_cycle + 1;
    phase = phase_value(clock.local_clock.edge_fs(transfer_edge) - frame.ref_fs);
    return tap_stamp(clock.at_edge(transfer_edge), phase, latency, frame.dir == DirRx);
  endfunction

  // The same from a clock value known to 2^-16 ns only: the two stamps that
  // a time between base and base + 65535 in 2^-32 ns can give
  function automatic void sync_stamp_range(input ts_wide_t base, input ts_clock_model local_clock,
                                           input ts_frame frame, input omp_ts_latency_t latency,
                                           output ts_wide_t low, output ts_wide_t high);
    omp_ts_phase_t phase;
    phase = phase_value(local_clock.edge_fs(frame.data_cycle + 1) - frame.ref_fs);
    low = stamp_units(tap_stamp(base, phase, latency, frame.dir == DirRx));
    high = stamp_units(tap_stamp(base + 65535, phase, latency, frame.dir == DirRx));
  endfunction

  // Messages of the Sync unit

  function automatic ts_ptp_msg sync_message(input port_setup setup, input logic [15:0] seq_id,
                                             input int log_interval);
    ts_ptp_msg message;
    message = new_message(setup, MsgSync, seq_id);
    message.log_interval = 8'(log_interval);
    return message;
  endfunction

  function automatic ts_ptp_msg follow_up_message(input port_setup setup, input logic [15:0] seq_id,
                                                  input int log_interval, input logic [47:0] sec,
                                                  input logic [31:0] ns, input ts_wide_t correction,
                                                  input logic signed [31:0] rate,
                                                  input omp_ts_tlv_rest_t rest);
    ts_ptp_msg message;
    message = new_message(setup, MsgFollowUp, seq_id);
    message.log_interval = 8'(log_interval);
    message.body_sec = sec;
    message.body_ns = ns;
    message.correction = longint'(correction);
    message.rate_offset = rate;
    message.gm_time_base = rest.gm_time_base;
    message.last_gm_phase_change = rest.last_gm_phase_change;
    message.last_gm_freq_change = rest.last_gm_freq_change;
    return message;
  endfunction

  function automatic omp_ts_tlv_rest_t tlv_rest(input ts_ptp_msg message);
    omp_ts_tlv_rest_t rest;
    rest.gm_time_base = message.gm_time_base;
    rest.last_gm_phase_change = message.last_gm_phase_change;
    rest.last_gm_freq_change = message.last_gm_freq_change;
    return rest;
  endfunction

  function automatic bit tlv_good(input ts_ptp_msg message);
    return message.tlv_type == 16'd3 && message.tlv_length == 16'd28 &&
        message.org_id == 24'h0080C2 && message.org_subtype == 24'd1;
  endfunction

  // Peer delay results of a port with the cycle of the record that
  // completed each exchange. A result is in force from some cycle after
  // that record, at most settle cycles later.
  class delay_history;
    longint from_cycle[$];
    ts_wide_t delay[$];
    ts_wide_t nrr[$];

    function void add(input longint cycle, input ts_wide_t mean_delay, input ts_wide_t rate_offset);
      from_cycle.push_back(cycle);
      delay.push_back(mean_delay);
      nrr.push_back(rate_offset);
    endfunction

    // Results that a job between two cycles may have read, oldest first. -1
    // stands for the state before the first exchange.
    function void candidates(input longint first_cycle, input longint last_cycle,
                             input longint settle, ref int found[$]);
      int sure;
      sure = -1;
      found.delete();
      foreach (from_cycle[i]) if (from_cycle[i] + settle < first_cycle) sure = i;
      found.push_back(sure);
      for (int i = sure + 1; i < from_cycle.size(); i++) begin
        if (from_cycle[i] < last_cycle) found.push_back(i);
      end
    endfunction

    // The unit may show a new ratio before the delay computed with it, so a
    // job may read the delay of one exchange with the ratio of the next.
    // Pairs of indices (delay, ratio) of the candidates.
    function void combinations(input int found[$], ref int delay_index[$], ref int nrr_index[$]);
      delay_index.delete();
      nrr_index.delete();
      foreach (found[i]) begin
        delay_index.push_back(found[i]);
        nrr_index.push_back(found[i]);
        if (i + 1 < found.size()) begin
          delay_index.push_back(found[i]);
          nrr_index.push_back(found[i+1]);
        end
      end
    endfunction

    function ts_wide_t delay_of(input int index);
      return (index < 0) ? 0 : delay[index];
    endfunction

    function ts_wide_t nrr_of(input int index);
      return (index < 0) ? 0 : nrr[index];
    endfunction
  endclass

  // What a Slave Sync and Follow_Up pair gives for one choice of the peer
  // delay result. The offset is known to one unit, because the
  // synchronized clock at the ingress is known to 2^-16 ns.
  class pair_outcome;
    int delay_index;
    ts_wide_t nrr;
    ts_wide_t delay;
    ts_wide_t delay_local;
    ts_wide_t rate_ratio;
    ts_wide_t gm_time;
    ts_wide_t offset_low;
    ts_wide_t offset_high;
    bit out_of_range;
  endclass

  // A Sync taken at the Slave port, and its Follow_Up once paired
  class slave_sync;
    int index;
    logic [15:0] seq_id;
    omp_ts_port_id_t source;
    ts_frame frame;
    longint release_cycle;
    ts_wide_t ingress_local;
    bit ingress_known;
    ts_wide_t ingress_sync_low;
    ts_wide_t ingress_sync_high;
    logic [7:0] ingress_steps;

    bit paired;
    ts_ptp_msg follow_up;
    longint follow_up_cycle;
    ts_wide_t origin;
    ts_wide_t cumulative;
    pair_outcome outcomes[$];
    int chosen;
    bit stale;
    bit used;
    bit stepped;
    ts_wide_t taken_offset;

    function new(input int number, input ts_frame sync_frame, input longint cycle,
                 input ts_wide_t ingress);
      index = number;
      frame = sync_frame;
      seq_id = sync_frame.ptp.seq_id;
      source = '{clock_id: sync_frame.ptp.source_clock, port_num: sync_frame.ptp.source_port};
      release_cycle = cycle;
      ingress_local = ingress;
      ingress_known = 1'b0;
      paired = 1'b0;
      chosen = -1;
      stale = 1'b0;
      used = 1'b0;
      stepped = 1'b0;
      taken_offset = 0;
    endfunction

    function bit follow_up_matches(input ts_ptp_msg message);
      return message.seq_id == seq_id && message.source_clock == source.clock_id &&
          message.source_port == source.port_num;
    endfunction

    // Pairing with the Follow_Up: the outcome of every candidate result
    function void pair(input ts_ptp_msg message, input longint cycle, input delay_history history,
                       input int found[$]);
      int delay_choice[$];
      int nrr_choice[$];
      paired = 1'b1;
      follow_up = message;
      follow_up_cycle = cycle;
      origin = message_units(message);
      cumulative = tlv_good(message) ? ts_wide_t'(message.rate_offset) : 0;
      outcomes.delete();
      history.combinations(found, delay_choice, nrr_choice);
      foreach (delay_choice[i]) begin
        pair_outcome outcome;
        outcome = new();
        outcome.delay_index = delay_choice[i];
        outcome.nrr = history.nrr_of(nrr_choice[i]);
        outcome.delay = history.delay_of(delay_choice[i]);
        outcome.delay_local = local_link_delay(outcome.delay, outcome.nrr);
        outcome.rate_ratio = chain_rate(cumulative, outcome.nrr);
        outcome.gm_time = grandmaster_time(origin, outcome.delay_local, outcome.rate_ratio);
        if (ingress_known) begin
          outcome.offset_low = ingress_sync_low - outcome.gm_time;
          outcome.offset_high = ingress_sync_high - outcome.gm_time;
          outcome.out_of_range = beyond_difference(ingress_sync_low, outcome.gm_time);
        end else begin
          outcome.out_of_range = 1'b0;
        end
        outcomes.push_back(outcome);
      end
    endfunction
  endclass

  // A Sync sent on a Master port, with its Slave Sync on a bridge
  class master_sync;
    int port;
    logic [15:0] seq_id;
    longint offer_cycle;
    slave_sync source;
    bit stamped;
    longint stamp_cycle;
    longint stamp_edge;
    ts_wide_t egress_local;
    omp_ts_stamp_t egress_sync;
    bit follow_up_seen;
    bit follow_up_late;
    bit abandoned;

    function new(input int port_index, input logic [15:0] seq, input longint cycle,
                 input slave_sync slave);
      port = port_index;
      seq_id = seq;
      offer_cycle = cycle;
      source = slave;
      stamped = 1'b0;
      follow_up_seen = 1'b0;
      follow_up_late = 1'b0;
      abandoned = 1'b0;
    endfunction

    // The later of the egress stamp and the Slave's Follow_Up record
    function longint trigger();
      if (source == null || source.follow_up_cycle < stamp_cycle) return stamp_cycle;
      return source.follow_up_cycle;
    endfunction

    function bit ready();
      return stamped && (source == null || source.paired);
    endfunction
  endclass

  // One set of register reads, led by a TIME_CAPTURE. Times in 2^-16 ns.
  class probe_sample;
    int core;
    longint first_cycle;
    longint last_cycle;
    longint counters_first;
    longint capture_edge;
    ts_wide_t cap_local;
    ts_wide_t cap_sync;
    logic [7:0] cap_steps;
    logic [35:0] sync_inc;
    ts_wide_t rate;
    logic [7:0] step_count;
    ts_wide_t offset;
    ts_wide_t rate_ratio;
    logic [31:0] status;
    logic [31:0] servo_steps;
    logic [31:0] servo_stale;
    logic [31:0] irq_status;
    logic [31:0] irq_cleared;
    logic irq_pin;
    bit has_counters;
    logic [31:0] counters[MaxPorts][32];
  endclass

  // Settings of the servo, as written to its registers
  class servo_setup;
    longint kp;
    longint ki;
    longint step_thresh_ns;
    longint lock_thresh;
    longint unlock_thresh;
    int unsigned sync_timeout;
    longint rate_bound;
  endclass

  // PI servo of a bridge or end station. Offsets are synchronized less
  // grandmaster time in 2^-16 ns, rates offsets from 1 in 2^-41.
  class servo_model;
    servo_setup setup;
    ts_wide_t sum;
    ts_wide_t rate;
    bit locked;
    bit holdover;
    ts_wide_t last_offset;
    ts_wide_t last_rate_ratio;
    int unsigned results;
    int unsigned steps;
    int unsigned stale;
    int unsigned lock_changes;
    int unsigned holdover_changes;

    function new(input servo_setup settings);
      setup = settings;
      sum = 0;
      rate = 0;
      locked = 1'b0;
      holdover = 1'b0;
      last_offset = 0;
      last_rate_ratio = 0;
      results = 0;
      steps = 0;
      stale = 0;
      lock_changes = 0;
      holdover_changes = 0;
    endfunction

    function ts_wide_t clamp(input ts_wide_t value);
      if (value > ts_wide_t'(setup.rate_bound)) return ts_wide_t'(setup.rate_bound);
      if (value < -ts_wide_t'(setup.rate_bound)) return -ts_wide_t'(setup.rate_bound);
      return value;
    endfunction

    function void set_locked(input bit value);
      if (value != locked) lock_changes++;
      locked = value;
    endfunction

    function void set_holdover(input bit value);
      if (value != holdover) holdover_changes++;
      holdover = value;
    endfunction

    // Above the threshold, or beyond the servo job's range of 2^29 ns
    function bit beyond_step(input ts_wide_t offset);
      return magnitude(offset) > ts_wide_t'(setup.step_thresh_ns) * FractionUnits ||
          magnitude(offset) >= (128'sd1 <<< 45);
    endfunction

    // One offset taken. Returns 1 if it steps the clock.
    // One result taken, in the servo's order of judgement. Returns 1 if it
    // steps the clock. A step leaves y alone after a far result and sets it
    // to the rate ratio otherwise. The sum takes the offset only if y is not
    // clamped.
    function bit take(input ts_wide_t offset, input ts_wide_t rate_ratio, input bit out_of_range);
      ts_wide_t unclamped;
      results++;
      if (!out_of_range) last_offset = offset;
      last_rate_ratio = rate_ratio;
      set_holdover(1'b0);
      if (out_of_range || beyond_step(offset)) begin
        steps++;
        sum = 0;
        set_locked(1'b0);
        if (!out_of_range) rate = clamp(rate_ratio);
        return 1'b1;
      end
      unclamped = rate_ratio - ((ts_wide_t'(setup.kp) * offset) >>> 16) -
          ((ts_wide_t'(setup.ki) * (sum + offset)) >>> 16);
      rate = clamp(unclamped);
      if (rate == unclamped) sum += offset;
      if (magnitude(offset) <= ts_wide_t'(setup.lock_thresh)) set_locked(1'b1);
      else if (magnitude(offset) > ts_wide_t'(setup.unlock_thresh)) set_locked(1'b0);
      return 1'b0;
    endfunction
  endclass

endpackage
