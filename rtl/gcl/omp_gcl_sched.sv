// Scheduler of the gate list engine
//
// Events from the walker go through a three-stage enqueue pipeline that
// follows every class's gate from event to event. Its last stage writes the
// event queue and pushes each finished open run that is long enough for a
// minimum frame into the class's run FIFO. The queue applies each event when
// PTP time plus egress latency plus the lookahead reaches it, and the open
// side tells selection how long every open gate stays open. A cut asked for
// by the walker sets the queue, the run FIFOs and the enqueue state back to
// a queued cycle start. Any time sample that is not 1 or 2 ns past the one
// before starts a catch-up, in which an event already due on the wire takes
// the queue's short path and every open time reads 0 until the open side has
// seen the new time and the wire has caught up with the view.
module omp_gcl_sched
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  omp_time_t                             ptp_time_i,
    input  omp_speed_e                            speed_i,
    input  logic           [          10:0]       egress_latency_i,
    input  logic                                  gate_enable_i,
    input  logic                                  running_i,
    input  logic           [NumClasses-1:0]       idle_gates_i,
    input  logic                                  flush_i,
    input  logic                                  view_zero_i,
    input  logic                                  cut_req_i,
    input  omp_time_t                             cut_limit_i,
    output logic                                  cut_done_o,
    output logic                                  cut_hit_o,
    output logic                                  idle_o,
    output logic                                  applied_o,
    input  logic                                  event_valid_i,
    output logic                                  event_ready_o,
    input  omp_gcl_event_t                        event_i,
    input  omp_time_t                             walk_pos_i,
    input  logic                                  cap_valid_i,
    input  logic                                  cap_first_i,
    input  omp_time_t                             cap_time_i,
    output logic                                  cct_applied_o,
    output logic           [NumClasses-1:0]       open_o,
    output logic           [NumClasses-1:0][31:0] open_ns_o,
    output logic                                  hold_o,
    output logic           [NumClasses-1:0]       wire_gates_o,
    output logic           [NumClasses-1:0]       oper_gates_o
);

  localparam int unsigned QueueDepth = CFG.event_queue_depth;
  localparam int unsigned RunDepth = CFG.run_fifo_depth;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned RunCountWidth = $clog2(RunDepth + 1);
  localparam int unsigned RunPtrWidth = $clog2(RunDepth) + 1;
  localparam int unsigned PosWidth = $clog2(QueueDepth) + 1;
  localparam int unsigned FirstTableDepth = 4;

  // Compact times keep the low seconds bits. Queued events lie within 2^32 ns
  // of now, so four bits rebuild a run end. The walker's position may run
  // further ahead, so the event path keeps eight.
  localparam int unsigned SecWidth = 8;
  localparam int unsigned RunSecWidth = 4;
  localparam int unsigned NsWidth = 30;

  // Run indices count openings per class. They must tell apart every run
  // between the apply stage and the walker, at most half a queue of them.
  localparam int unsigned RunIdxWidth = $clog2(QueueDepth) + 1;

  // Cycles from a PTP sample at the engine's input to open_o: the input
  // register, three in the limit adder, then the compare and the apply
  // register. The lookahead covers that depth alone, rounded down, so the
  // view changes in the first cycle whose own sample has reached the event
  // or one cycle later. The wire then waits for a sample of its own, which
  // no time step can make early.
  localparam int unsigned InputStages = 1;
  localparam int unsigned AdderStages = 3;
  localparam int unsigned ApplyDepth = InputStages + AdderStages + 2;
  localparam int unsigned PsPerNs = 1000;
  localparam int unsigned LookaheadNs = (ApplyDepth * CFG.clock_period_ps) / PsPerNs;

  // Open times leave the open side nine cycles after their PTP sample. The
  // view time is rounded up over that age, the wire delay and one ns of PTP
  // truncation, less the two cycles by which the wire closes after the first
  // sample that reaches a close, so the open time understates by at most
  // 1.3 ns.
  localparam int unsigned WireLagCycles = 2;
  localparam int unsigned OpenDepth = InputStages + AdderStages + 5;
  localparam int unsigned ViewAheadNs = (PsPerNs + (OpenDepth + TxDecisionToWire - WireLagCycles) *
      CFG.clock_period_ps + PsPerNs - 1) / PsPerNs;
  localparam int unsigned ViewOffsetNs = ViewAheadNs - LookaheadNs;

  // Shortest run kept: preamble, minimum frame, FCS and gap
  localparam int unsigned GapBytes = 12;
  localparam int unsigned MinRunBytes = PreambleBytes + MinFrameBytes + FcsBytes + GapBytes;
  localparam int unsigned BytePs10G = 800;
  localparam int unsigned BytePs2G5 = 3200;
  localparam int unsigned BytePs1G = 8000;
  localparam int unsigned MinRun10G = (MinRunBytes * BytePs10G + PsPerNs - 1) / PsPerNs;
  localparam int unsigned MinRun2G5 = (MinRunBytes * BytePs2G5 + PsPerNs - 1) / PsPerNs;
  localparam int unsigned MinRun1G = (MinRunBytes * BytePs1G + PsPerNs - 1) / PsPerNs;

  typedef struct packed {
    logic [SecWidth-1:0] sec;
    logic [NsWidth-1:0]  ns;
  } stamp_t;

  typedef struct packed {
    stamp_t                at;
    logic [NumClasses-1:0] gates;
    omp_gcl_op_e           op;
    logic                  first;
    logic                  cct;
  } event_t;

  function automatic stamp_t compact(omp_time_t full);
    return '{sec: full.sec[SecWidth-1:0], ns: full.ns[NsWidth-1:0]};
  endfunction

  // Minimum run at the link speed
  function automatic logic [31:0] min_run_for(omp_speed_e speed);
    case (speed)
      Speed10G: return MinRun10G;
      Speed2G5: return MinRun2G5;
      Speed1G:  return MinRun1G;
      default:  return MinRun1G;
    endcase
  endfunction

  logic [31:0] min_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_run_q <= MinRun1G;
    end else begin
      min_run_q <= min_run_for(speed_i);
    end
  end

  // Catch-up after an uneven time sample. The next sample is expected 1 or 2
  // ns on, formed a cycle ahead so that the test is two equality compares and
  // the short path can act in the cycle the new time is first seen. The
  // catch-up lasts until the open side's last sample from before the step, or
  // from before the last cycle in which the queue held a state back, put one
  // on the wire at once or applied one without showing it, has left it.
  localparam int unsigned CatchUpCycles = OpenDepth - InputStages - 1;
  localparam int unsigned CatchCountWidth = $clog2(CatchUpCycles + 1);

  function automatic stamp_t advance(stamp_t at, logic [1:0] ns);
    logic [NsWidth:0] sum;
    sum = {1'b0, at.ns} + (NsWidth + 1)'(ns);
    if (sum >= (NsWidth + 1)'(NsPerSecond)) begin
      return '{sec: at.sec + 1'b1, ns: NsWidth'(sum - (NsWidth + 1)'(NsPerSecond))};
    end
    return '{sec: at.sec, ns: sum[NsWidth-1:0]};
  endfunction

  stamp_t                       now;
  stamp_t                       next_short_q;
  stamp_t                       next_long_q;
  logic                         sampled_q;
  logic                         uneven;
  logic                         short_applied;
  logic                         catch_up;
  logic   [CatchCountWidth-1:0] catch_count_q;

  assign now = compact(ptp_time_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q <= 1'b0;
    end else begin
      sampled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    next_short_q <= advance(now, 2'd1);
    next_long_q  <= advance(now, 2'd2);
  end

  assign uneven = sampled_q && now != next_short_q && now != next_long_q;
  assign catch_up = uneven || catch_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      catch_count_q <= '0;
    end else if (uneven || short_applied) begin
      catch_count_q <= CatchCountWidth'(CatchUpCycles);
    end else if (catch_count_q != '0) begin
      catch_count_q <= catch_count_q - 1'b1;
    end
  end

  // Cut of the queue at a cycle start
  logic                                     cut;
  logic                                     cut_search;
  logic   [NumClasses-1:0]                  cut_open;
  logic   [NumClasses-1:0][RunIdxWidth-1:0] cut_idx;
  logic   [NumClasses-1:0][RunPtrWidth-1:0] cut_runs;
  logic   [  PosWidth-1:0]                  cut_pos;
  logic   [  PosWidth-1:0]                  wr_pos;
  logic   [  PosWidth-1:0]                  head_pos;
  logic                                     pop;
  logic   [NumClasses-1:0][RunPtrWidth-1:0] run_wr_ptr;

  // Stage 0: input register
  logic                                     accept;
  logic                                     s0_valid_q;
  event_t                                   s0_q;

  assign accept = event_valid_i && event_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s0_q <= '{
          at: compact(event_i.at),
          gates: event_i.gates,
          op: event_i.op,
          first: event_i.first,
          cct: event_i.cct
      };
    end
  end

  // Stage 1: time since the previous event, and the runs the event may close
  logic   [NumClasses-1:0]                  walker_open_q;
  logic   [NumClasses-1:0]                  s0_closes;
  stamp_t                                   last_at_q;
  logic                                     s1_valid_q;
  event_t                                   s1_q;
  logic   [NumClasses-1:0]                  s1_closes_q;
  logic   [     NsWidth:0]                  s1_ns_delta_q;
  logic   [  SecWidth-1:0]                  s1_sec_delta_q;

  // Applied state, for the restart after a flush
  logic   [NumClasses-1:0]                  applied_gates;
  logic   [NumClasses-1:0][RunIdxWidth-1:0] run_idx;

  assign s0_closes = walker_open_q & ~s0_q.gates;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      walker_open_q <= '1;
    end else if (flush_i) begin
      s1_valid_q    <= 1'b0;
      walker_open_q <= applied_gates;
    end else if (cut) begin
      s1_valid_q    <= 1'b0;
      walker_open_q <= cut_open;
    end else begin
      s1_valid_q <= s0_valid_q;
      if (s0_valid_q) begin
        walker_open_q <= s0_q.gates;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_q           <= s0_q;
      s1_closes_q    <= s0_closes;
      s1_ns_delta_q  <= {1'b0, s0_q.at.ns} - {1'b0, last_at_q.ns};
      s1_sec_delta_q <= s0_q.at.sec - last_at_q.sec;
      last_at_q      <= s0_q.at;
    end
  end

  // Stage 2: the gap, clipped to what a minimum frame needs. Events are in
  // order and under 4.3 s apart, so a seconds delta above one is a long gap.
  localparam int unsigned GapWidth = 10;
  localparam logic [GapWidth-1:0] GapMax = '1;

  logic   [  GapWidth-1:0] s1_gap;
  logic   [NumClasses-1:0] s2_closes_q;
  logic   [  GapWidth-1:0] s2_gap_q;
  logic                    s2_valid_q;
  event_t                  s2_q;

  always_comb begin
    logic [NsWidth:0] wrapped;
    wrapped = s1_ns_delta_q + (NsWidth + 1)'(NsPerSecond);
    if (s1_sec_delta_q == '0) begin
      s1_gap = (s1_ns_delta_q[NsWidth:GapWidth] == '0) ? s1_ns_delta_q[GapWidth-1:0] : GapMax;
    end else if (s1_sec_delta_q == SecWidth'(1'b1)) begin
      s1_gap = (wrapped[NsWidth:GapWidth] == '0) ? wrapped[GapWidth-1:0] : GapMax;
    end else begin
      s1_gap = GapMax;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q        <= s1_q;
      s2_closes_q <= s1_closes_q;
      s2_gap_q    <= s1_gap;
    end
  end

  // Commit: queue write, run push and the committed gate states. Every open
  // run adds up its gaps until it is as long as a minimum frame. After a
  // flush the run in force has an unknown start, so it counts as long.
  logic                                   commit;
  logic [NumClasses-1:0]                  push;
  logic [NumClasses-1:0][RunIdxWidth-1:0] push_idx;
  logic [NumClasses-1:0]                  committed_open_q;
  logic [NumClasses-1:0][RunIdxWidth-1:0] committed_idx_q;
  logic [NumClasses-1:0]                  committed_long_q;
  logic [NumClasses-1:0][   GapWidth-1:0] committed_len_q;
  logic [NumClasses-1:0]                  long_now;
  logic [NumClasses-1:0][   GapWidth-1:0] len_now;

  assign commit = s2_valid_q && !flush_i;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic [GapWidth:0] sum;
      sum = (GapWidth + 1)'(committed_len_q[c]) + (GapWidth + 1)'(s2_gap_q);
      len_now[c] = sum[GapWidth] ? GapMax : sum[GapWidth-1:0];
      long_now[c] = committed_long_q[c] || sum >= (GapWidth + 1)'(min_run_q);
      push[c] = commit && committed_open_q[c] && !s2_q.gates[c] && long_now[c];
      push_idx[c] = committed_idx_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_open_q <= '1;
      committed_idx_q  <= '0;
      committed_long_q <= '1;
      committed_len_q  <= '0;
    end else if (flush_i) begin
      committed_open_q <= applied_gates;
      committed_idx_q  <= run_idx;
      committed_long_q <= '1;
    end else if (cut) begin
      committed_open_q <= cut_open;
      committed_idx_q  <= cut_idx;
      committed_long_q <= '1;
    end else if (commit) begin
      committed_open_q <= s2_q.gates;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (!committed_open_q[c] && s2_q.gates[c]) begin
          committed_idx_q[c]  <= committed_idx_q[c] + 1'b1;
          committed_long_q[c] <= 1'b0;
          committed_len_q[c]  <= '0;
        end else begin
          committed_long_q[c] <= long_now[c];
          committed_len_q[c]  <= len_now[c];
        end
      end
    end
  end

  // A committed open run lasts at least to the oldest event not yet
  // committed, or to the walker's position when there is none.
  stamp_t pos;

  always_comb begin
    if (s2_valid_q) begin
      pos = s2_q.at;
    end else if (s1_valid_q) begin
      pos = s1_q.at;
    end else if (s0_valid_q) begin
      pos = s0_q.at;
    end else if (event_valid_i) begin
      pos = compact(event_i.at);
    end else begin
      pos = compact(walk_pos_i);
    end
  end

  // Room for the event in the queue and in every run FIFO it might fill
  logic [QueueCountWidth-1:0]                    queue_used;
  logic [     NumClasses-1:0][RunCountWidth-1:0] run_count;
  logic [  QueueCountWidth:0]                    queue_taken;
  logic [     NumClasses-1:0]                    run_room;

  assign queue_taken = (QueueCountWidth + 1)'(queue_used) + (QueueCountWidth + 1)'(s0_valid_q) +
      (QueueCountWidth + 1)'(s1_valid_q) + (QueueCountWidth + 1)'(s2_valid_q);

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic [RunCountWidth+1:0] taken;
      taken = (RunCountWidth + 2)'(run_count[c]) +
          (RunCountWidth + 2)'(s0_valid_q && s0_closes[c]) +
          (RunCountWidth + 2)'(s1_valid_q && s1_closes_q[c]) +
          (RunCountWidth + 2)'(s2_valid_q && s2_closes_q[c]);
      run_room[c] = taken < (RunCountWidth + 2)'(RunDepth - 1);
    end
  end

  // Nothing is taken while in reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign idle_o = !s0_valid_q && !s1_valid_q && !s2_valid_q;
  assign applied_o = pop;

  // The room test is registered to keep the count arithmetic off the walker's
  // head register. One entry of each store is held back for the event that
  // can be taken in the cycle the test is stale.
  logic room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= queue_taken < (QueueCountWidth + 1)'(QueueDepth - 1) && &run_room;
    end
  end

  assign event_ready_o = active_q && !flush_i && !cut_req_i && !cut_done_o && room_q;

  // Queue and apply
  logic                  limit_valid;
  logic [  SecWidth-1:0] limit_sec;
  logic [   NsWidth-1:0] limit_ns;
  logic [NumClasses-1:0] run_opens;
  logic [NumClasses-1:0] view_open_d;
  logic                  view_list_d;

  omp_gcl_sched_queue #(
      .CFG        (CFG),
      .SecWidth   (SecWidth),
      .NsWidth    (NsWidth),
      .RunIdxWidth(RunIdxWidth),
      .LookaheadNs(LookaheadNs)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ptp_time_i      (ptp_time_i),
      .egress_latency_i(egress_latency_i),
      .gate_enable_i   (gate_enable_i),
      .running_i       (running_i),
      .idle_gates_i    (idle_gates_i),
      .flush_i         (flush_i),
      .catch_up_i      (catch_up),
      .short_applied_o (short_applied),
      .wr_valid_i      (commit),
      .wr_sec_i        (s2_q.at.sec),
      .wr_ns_i         (s2_q.at.ns),
      .wr_gates_i      (s2_q.gates),
      .wr_op_i         (s2_q.op),
      .wr_first_i      (s2_q.first),
      .wr_cct_i        (s2_q.cct),
      .cut_search_i    (cut_search),
      .cut_i           (cut),
      .cut_pos_i       (cut_pos),
      .wr_pos_o        (wr_pos),
      .head_pos_o      (head_pos),
      .pop_o           (pop),
      .used_o          (queue_used),
      .limit_valid_o   (limit_valid),
      .limit_sec_o     (limit_sec),
      .limit_ns_o      (limit_ns),
      .applied_gates_o (applied_gates),
      .run_opens_o     (run_opens),
      .run_idx_o       (run_idx),
      .view_open_d_o   (view_open_d),
      .view_list_d_o   (view_list_d),
      .cct_applied_o   (cct_applied_o),
      .open_o          (open_o),
      .hold_o          (hold_o),
      .wire_gates_o    (wire_gates_o),
      .oper_gates_o    (oper_gates_o)
  );

  // First-of-cycle table, written with the enqueue state before the start
  stamp_t cut_limit;

  assign cut_limit = compact(cut_limit_i);

  omp_gcl_sched_cut #(
      .Depth      (FirstTableDepth),
      .PosWidth   (PosWidth),
      .SecWidth   (SecWidth),
      .NsWidth    (NsWidth),
      .RunIdxWidth(RunIdxWidth),
      .RunPtrWidth(RunPtrWidth)
  ) u_cut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .add_i     (commit && s2_q.first),
      .add_pos_i (wr_pos),
      .add_sec_i (s2_q.at.sec),
      .add_ns_i  (s2_q.at.ns),
      .add_open_i(committed_open_q),
      .add_idx_i (committed_idx_q),
      .add_runs_i(run_wr_ptr),
      .head_pos_i(head_pos),
      .pop_i     (pop),
      .cut_req_i (cut_req_i),
      .cut_sec_i (cut_limit.sec),
      .cut_ns_i  (cut_limit.ns),
      .search_o  (cut_search),
      .cut_o     (cut),
      .cut_pos_o (cut_pos),
      .cut_open_o(cut_open),
      .cut_idx_o (cut_idx),
      .cut_runs_o(cut_runs),
      .cut_done_o(cut_done_o),
      .cut_hit_o (cut_hit_o)
  );

  // Open times
  stamp_t cap;

  assign cap = compact(cap_time_i);

  omp_gcl_sched_open #(
      .CFG        (CFG),
      .SecWidth   (SecWidth),
      .RunSecWidth(RunSecWidth),
      .NsWidth    (NsWidth),
      .RunIdxWidth(RunIdxWidth),
      .OffsetNs   (ViewOffsetNs)
  ) u_open (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .gate_enable_i  (gate_enable_i),
      .flush_i        (flush_i),
      .view_zero_i    (view_zero_i),
      .catch_up_i     (catch_up),
      .rewind_i       (cut),
      .rewind_ptr_i   (cut_runs),
      .run_wr_ptr_o   (run_wr_ptr),
      .push_i         (push),
      .push_idx_i     (push_idx),
      .push_sec_i     (s2_q.at.sec[RunSecWidth-1:0]),
      .push_ns_i      (s2_q.at.ns),
      .run_count_o    (run_count),
      .tail_open_i    (committed_open_q),
      .tail_idx_i     (committed_idx_q),
      .pos_sec_i      (pos.sec),
      .pos_ns_i       (pos.ns),
      .cap_valid_i    (cap_valid_i),
      .cap_first_i    (cap_first_i),
      .cap_sec_i      (cap.sec),
      .cap_ns_i       (cap.ns),
      .min_run_i      (min_run_q),
      .limit_valid_i  (limit_valid),
      .limit_sec_i    (limit_sec),
      .limit_ns_i     (limit_ns),
      .applied_gates_i(applied_gates),
      .run_opens_i    (run_opens),
      .run_idx_i      (run_idx),
      .view_open_d_i  (view_open_d),
      .view_list_d_i  (view_list_d),
      .open_ns_o      (open_ns_o)
  );

`ifndef SYNTHESIS
  logic      accepted_any_q;
  omp_time_t accepted_at_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_any_q <= 1'b0;
    end else if (flush_i) begin
      accepted_any_q <= 1'b0;
    end else if (accept) begin
      accepted_any_q <= 1'b1;
      accepted_at_q  <= event_i.at;
    end
  end

  initial begin
    assert (LookaheadNs > 0 && ViewAheadNs >= LookaheadNs && MinRun1G < 2 ** GapWidth)
    else $fatal(1, "scheduler constants out of range");
    assert (ApplyDepth == GclApplyDepth)
    else $fatal(1, "apply depth %0d differs from the package's %0d", ApplyDepth, GclApplyDepth);
    assert (CFG.clock_period_ps > 1000 && CFG.clock_period_ps < 2000)
    else $fatal(1, "the catch-up expects samples 1 or 2 ns apart");
  end

  // A catch-up starts with every uneven sample and holds its length
  catch_up_on_uneven_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      uneven |=> catch_count_q == CatchCountWidth'(CatchUpCycles));

  // The walker may withdraw an offer, but never changes it
  walker_holds_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      event_valid_i && !event_ready_o |=> !event_valid_i || $stable(
      event_i
  ));
  events_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && accepted_any_q |-> event_i.at >= accepted_at_q);
  queue_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_taken <= (QueueCountWidth + 1)'(QueueDepth));
  no_accept_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_taken == (QueueCountWidth + 1)'(QueueDepth) |-> !event_ready_o);
  event_normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> event_i.at.ns < NsPerSecond && event_i.op != OpCallSubList);
  for (genvar c = 0; c < NumClasses; c++) begin : g_check
    gate_closed_no_time_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !open_o[c] |-> open_ns_o[c] == '0);
  end
`endif

endmodule
