// Event queue and apply stage of the gate list scheduler
//
// Events wait in a register file and the next 33 are prefetched into flops
// with their wire times. The head is applied when PTP time plus egress
// latency plus the lookahead reaches it, and its state goes through the view
// and lead stages to the wire, which takes a state only once a PTP sample
// has reached its wire time. During a catch-up the last prefetched entry that
// is already due goes to the view and the wire at once, and the ones before
// it are applied without being shown.
module omp_gcl_sched_queue
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter int unsigned SecWidth = 8,
    parameter int unsigned NsWidth = 30,
    parameter int unsigned RunIdxWidth = 11,
    parameter int unsigned LookaheadNs = 11,
    localparam int unsigned CountWidth = $clog2(CFG.event_queue_depth + 1),
    localparam int unsigned PosWidth = $clog2(CFG.event_queue_depth) + 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  omp_time_t                                     ptp_time_i,
    input  logic        [          10:0]                  egress_latency_i,
    input  logic                                          gate_enable_i,
    input  logic                                          running_i,
    input  logic        [NumClasses-1:0]                  idle_gates_i,
    input  logic                                          flush_i,
    input  logic                                          catch_up_i,
    output logic                                          short_applied_o,
    input  logic                                          wr_valid_i,
    input  logic        [  SecWidth-1:0]                  wr_sec_i,
    input  logic        [   NsWidth-1:0]                  wr_ns_i,
    input  logic        [NumClasses-1:0]                  wr_gates_i,
    input  omp_gcl_op_e                                   wr_op_i,
    input  logic                                          wr_first_i,
    input  logic                                          wr_cct_i,
    input  logic                                          cut_search_i,
    input  logic                                          cut_i,
    input  logic        [  PosWidth-1:0]                  cut_pos_i,
    output logic        [  PosWidth-1:0]                  wr_pos_o,
    output logic        [  PosWidth-1:0]                  head_pos_o,
    output logic                                          pop_o,
    output logic        [CountWidth-1:0]                  used_o,
    output logic                                          limit_valid_o,
    output logic        [  SecWidth-1:0]                  limit_sec_o,
    output logic        [   NsWidth-1:0]                  limit_ns_o,
    output logic        [NumClasses-1:0]                  applied_gates_o,
    output logic        [NumClasses-1:0]                  run_opens_o,
    output logic        [NumClasses-1:0][RunIdxWidth-1:0] run_idx_o,
    output logic        [NumClasses-1:0]                  view_open_d_o,
    output logic                                          view_list_d_o,
    output logic                                          cct_applied_o,
    output logic        [NumClasses-1:0]                  open_o,
    output logic                                          hold_o,
    output logic        [NumClasses-1:0]                  wire_gates_o,
    output logic        [NumClasses-1:0]                  oper_gates_o
);

  localparam int unsigned Depth = CFG.event_queue_depth;
  localparam int unsigned AddrWidth = $clog2(Depth);
  // The prefetch holds every entry that a step below the reset value of
  // STEP_THRESHOLD can pass, and the one after it, so such a step shows the
  // state in force in the second cycle after it
  localparam int unsigned NumSlots = (StepThresholdResetNs + 2) / MinIntervalNs + 2;
  localparam int unsigned SlotCountWidth = $clog2(NumSlots + 1);
  localparam int unsigned LeadDepth = 3;
  localparam int unsigned LeadCountWidth = $clog2(LeadDepth + 1);

  // Wait after a restart for the successor of the entry in force
  localparam int unsigned RestartWaitCycles = 8;
  localparam int unsigned RestartWaitWidth = $clog2(RestartWaitCycles + 1);

  typedef logic [AddrWidth:0] queue_ptr_t;

  typedef struct packed {
    logic [SecWidth-1:0]   sec;
    logic [NsWidth-1:0]    ns;
    logic [NumClasses-1:0] gates;
    omp_gcl_op_e           op;
    logic                  first;
    logic                  cct;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  // Compare of a prefetched event against the limit, split at the seconds
  typedef struct packed {
    logic known;
    logic sec_before;
    logic sec_same;
    logic ns_reached;
  } reach_t;

  // Limit: PTP time plus egress latency plus lookahead
  logic      [31:0] lookahead_q;
  omp_time_t        limit;
  logic             limit_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookahead_q <= '0;
    end else begin
      lookahead_q <= 32'(egress_latency_i) + LookaheadNs;
    end
  end

  omp_time_add u_limit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (1'b1),
      .time_i    (ptp_time_i),
      .interval_i(lookahead_q),
      .valid_o   (limit_valid),
      .time_o    (limit)
  );

  assign limit_valid_o = limit_valid;
  assign limit_sec_o   = limit.sec[SecWidth-1:0];
  assign limit_ns_o    = limit.ns[NsWidth-1:0];

  // Wire time of an event, worked out as it enters a slot. A state that
  // leaves for the wire on a sample at or past its wire time shows on
  // tx_gate_state_o two cycles after the port took that sample, the latest a
  // change may come, and never before its time however the time steps.
  typedef struct packed {
    logic [SecWidth-1:0] sec;
    logic [NsWidth-1:0]  ns;
  } stamp_t;

  logic [10:0] latency_q;
  logic [NsWidth:0] billion_less_latency_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_q <= '0;
      billion_less_latency_q <= (NsWidth + 1)'(NsPerSecond);
    end else begin
      latency_q <= egress_latency_i;
      billion_less_latency_q <= (NsWidth + 1)'(NsPerSecond) - (NsWidth + 1)'(egress_latency_i);
    end
  end

  function automatic stamp_t wire_time(logic [SecWidth-1:0] sec, logic [NsWidth-1:0] ns);
    logic [NsWidth:0] early;
    early = {1'b0, ns} - (NsWidth + 1)'(latency_q);
    if (early[NsWidth]) begin
      return '{sec: sec - 1'b1, ns: NsWidth'({1'b0, ns} + billion_less_latency_q)};
    end
    return '{sec: sec, ns: early[NsWidth-1:0]};
  endfunction

  // A state may leave for the wire once the PTP time has reached its stamp
  function automatic logic ripe(stamp_t at, omp_time_t now);
    logic [SecWidth-1:0] sec_delta;
    sec_delta = at.sec - now.sec[SecWidth-1:0];
    return sec_delta[SecWidth-1] || (sec_delta == '0 && at.ns <= now.ns[NsWidth-1:0]);
  endfunction

  // Queue storage
  queue_ptr_t wr_ptr_q;
  queue_ptr_t rd_ptr_q;
  queue_ptr_t used;
  entry_t     wr_entry;
  entry_t     rd_entry;
  logic       rd_issue;
  logic       rd_pending_q;

  assign used = wr_ptr_q - rd_ptr_q;
  assign used_o = CountWidth'(used);

  assign wr_entry = '{
          sec: wr_sec_i,
          ns: wr_ns_i,
          gates: wr_gates_i,
          op: wr_op_i,
          first: wr_first_i,
          cct: wr_cct_i
      };

  omp_rf_1r1w #(
      .Depth(Depth),
      .Width(EntryWidth)
  ) u_events (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i),
      .waddr_i(wr_ptr_q[AddrWidth-1:0]),
      .wdata_i(wr_entry),
      .re_i   (rd_issue),
      .raddr_i(rd_ptr_q[AddrWidth-1:0]),
      .rdata_o(rd_entry)
  );

  // Prefetch slots
  entry_t                          slot_q               [NumSlots];
  entry_t                          slot_d               [NumSlots];
  logic       [      NumSlots-1:0] slot_valid_q;
  logic       [      NumSlots-1:0] slot_valid_d;
  reach_t                          reach_q              [NumSlots];
  reach_t                          reach_d              [NumSlots];
  reach_t                          reach_now            [NumSlots];
  stamp_t                          slot_at_q            [NumSlots];
  stamp_t                          slot_at_d            [NumSlots];
  logic       [      NumSlots-1:0] skip_q;
  logic       [      NumSlots-1:0] skip_now;
  logic       [      NumSlots-1:0] skip_d;
  logic       [SlotCountWidth-1:0] slot_count_q;
  logic       [SlotCountWidth-1:0] slot_count_after_pop;
  logic                            due;
  logic                            pop;
  logic                            pop_room;
  queue_ptr_t                      head_pos_q;
  queue_ptr_t                      cut_keep;
  queue_ptr_t                      cut_ahead;
  queue_ptr_t                      read_ahead;
  logic       [SlotCountWidth-1:0] slot_count_next;

  // Events before the cut position that stay, counted from the head after
  // this cycle's pop, and whether the cut reaches back past the reads
  assign cut_keep = cut_pos_i - head_pos_q - queue_ptr_t'(pop);
  assign cut_ahead = cut_pos_i - head_pos_q;
  assign read_ahead = rd_ptr_q - head_pos_q;

  // Reads are issued on the registered slot count, which keeps one event a
  // cycle flowing with the two-cycle read turnaround.
  assign rd_issue = (used != '0) && !flush_i && !cut_search_i &&
      ((SlotCountWidth + 1)'(slot_count_q) + (SlotCountWidth + 1)'(rd_pending_q) <
       (SlotCountWidth + 1)'(NumSlots));

  always_comb begin
    for (int unsigned j = 0; j < NumSlots; j++) begin
      logic [SecWidth-1:0] sec_delta;
      sec_delta = slot_q[j].sec - limit.sec[SecWidth-1:0];
      reach_now[j].known = slot_valid_q[j] && limit_valid;
      reach_now[j].sec_before = sec_delta[SecWidth-1];
      reach_now[j].sec_same = sec_delta == '0;
      reach_now[j].ns_reached = slot_q[j].ns <= limit.ns[NsWidth-1:0];
    end
  end

  // Late entries, during a catch-up and after a restart. Times are in queue
  // order, so the ripe slots are a prefix and the last of them is the state
  // in force. The slots before it are superseded and are applied without
  // being shown. During a catch-up the last one is shown at once, unless its
  // successor may still be ripe and is not read yet. After a restart it takes
  // the normal path, which keeps the wire two cycles behind the view.
  logic [NumSlots-1:0] slot_ripe;
  logic [NumSlots-1:0] show_slot;
  logic                more_queued;
  logic [RestartWaitWidth-1:0] restart_wait_q;
  logic                restarted_q;
  logic                late_mode;
  logic                direct;
  logic                view_load;

  assign late_mode = catch_up_i || restarted_q;
  assign more_queued = rd_pending_q || used != '0 || restart_wait_q != '0;

  always_comb begin
    for (int unsigned j = 0; j < NumSlots; j++) begin
      slot_ripe[j] = late_mode && slot_valid_q[j] && ripe(slot_at_q[j], ptp_time_i);
    end
    for (int unsigned j = 0; j < NumSlots; j++) begin
      logic next_ripe;
      logic next_known;
      next_ripe = (j + 1 < NumSlots) ? slot_ripe[(j+1)%NumSlots] : 1'b0;
      next_known = (j + 1 < NumSlots) ? slot_valid_q[(j+1)%NumSlots] : 1'b0;
      skip_now[j] = next_ripe;
      show_slot[j] = catch_up_i && slot_ripe[j] && !next_ripe && !skip_q[j] &&
          (next_known || !more_queued);
    end
  end

  assign direct = |show_slot && !flush_i && !cut_i;

  // A state that goes to the view must find room ahead of it, which is judged
  // on registered state alone to keep the time compares off the pop.
  logic [LeadCountWidth-1:0] lead_count_q;
  logic                      view_pending_q;
  logic                      restart_holds;

  assign restart_holds = restart_wait_q != '0 && !slot_valid_q[1];
  assign pop_room = !(lead_count_q >= LeadCountWidth'(LeadDepth - 1) && view_pending_q) &&
      !restart_holds;

  assign due = reach_q[0].known &&
      (reach_q[0].sec_before || (reach_q[0].sec_same && reach_q[0].ns_reached));
  assign pop = slot_valid_q[0] && !flush_i && (skip_q[0] || (due && pop_room));
  assign slot_count_after_pop = slot_count_q - SlotCountWidth'(pop);

  always_comb begin
    slot_count_next = slot_count_after_pop + SlotCountWidth'(rd_pending_q);
    if (cut_i && (queue_ptr_t'(slot_count_next) > cut_keep)) begin
      slot_count_next = SlotCountWidth'(cut_keep);
    end
  end

  always_comb begin
    logic [NumSlots-1:0] skip_mark;
    skip_mark = skip_q | skip_now | (direct ? show_slot : '0);
    for (int unsigned j = 0; j < NumSlots; j++) begin
      slot_d[j] = slot_q[j];
      slot_valid_d[j] = slot_valid_q[j];
      reach_d[j] = reach_now[j];
      slot_at_d[j] = slot_at_q[j];
      skip_d[j] = skip_mark[j];
    end

    if (pop) begin
      for (int unsigned j = 0; j + 1 < NumSlots; j++) begin
        slot_d[j] = slot_q[j+1];
        slot_valid_d[j] = slot_valid_q[j+1];
        reach_d[j] = reach_now[j+1];
        slot_at_d[j] = slot_at_q[j+1];
        skip_d[j] = skip_mark[j+1];
      end
      slot_valid_d[NumSlots-1] = 1'b0;
      reach_d[NumSlots-1] = '0;
      skip_d[NumSlots-1] = 1'b0;
    end

    // A fresh event has no compare yet, so it waits one cycle at the head
    if (rd_pending_q) begin
      for (int unsigned j = 0; j < NumSlots; j++) begin
        if (slot_count_after_pop == SlotCountWidth'(j)) begin
          slot_d[j] = rd_entry;
          slot_valid_d[j] = 1'b1;
          reach_d[j] = '0;
          slot_at_d[j] = wire_time(rd_entry.sec, rd_entry.ns);
          skip_d[j] = 1'b0;
        end
      end
    end

    // Cut: slots at or past the cut position go
    if (cut_i) begin
      for (int unsigned j = 0; j < NumSlots; j++) begin
        if (queue_ptr_t'(j) >= cut_keep) begin
          slot_valid_d[j] = 1'b0;
          skip_d[j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      rd_pending_q <= 1'b0;
      slot_valid_q <= '0;
      slot_count_q <= '0;
      skip_q       <= '0;
      for (int unsigned j = 0; j < NumSlots; j++) begin
        reach_q[j] <= '0;
      end
    end else if (flush_i) begin
      rd_ptr_q     <= wr_ptr_q;
      rd_pending_q <= 1'b0;
      slot_valid_q <= '0;
      slot_count_q <= '0;
      skip_q       <= '0;
      for (int unsigned j = 0; j < NumSlots; j++) begin
        reach_q[j] <= '0;
      end
    end else begin
      if (cut_i) begin
        wr_ptr_q <= cut_pos_i;
        if (cut_ahead < read_ahead) begin
          rd_ptr_q <= cut_pos_i;
        end
      end else if (wr_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      rd_pending_q <= rd_issue;
      slot_valid_q <= slot_valid_d;
      slot_count_q <= slot_count_next;
      skip_q       <= skip_d;
      for (int unsigned j = 0; j < NumSlots; j++) begin
        reach_q[j] <= reach_d[j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < NumSlots; j++) begin
      slot_q[j]    <= slot_d[j];
      slot_at_q[j] <= slot_at_d[j];
    end
  end

  // Queue position of the head slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_pos_q <= '0;
    end else if (flush_i) begin
      head_pos_q <= wr_ptr_q;
    end else if (pop) begin
      head_pos_q <= head_pos_q + 1'b1;
    end
  end

  assign wr_pos_o   = wr_ptr_q;
  assign head_pos_o = head_pos_q;
  assign pop_o      = pop;

  // Restart: the entry in force waits a few cycles at the head for its
  // successor, so that it is left out when the successor is due as well
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restarted_q <= 1'b0;
    end else if (flush_i) begin
      restarted_q <= 1'b1;
    end else if (direct || view_load) begin
      restarted_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_wait_q <= '0;
    end else if (flush_i) begin
      restart_wait_q <= RestartWaitWidth'(RestartWaitCycles);
    end else if (direct || slot_valid_q[1]) begin
      restart_wait_q <= '0;
    end else if (restart_wait_q != '0 && slot_valid_q[0]) begin
      restart_wait_q <= restart_wait_q - 1'b1;
    end
  end

  // Apply
  logic   [NumClasses-1:0]                  gates_q;
  logic   [NumClasses-1:0]                  gates_d;
  logic                                     hold_q;
  logic                                     hold_d;
  logic   [NumClasses-1:0]                  opens;
  logic   [NumClasses-1:0][RunIdxWidth-1:0] run_idx_q;
  logic                                     list_started_q;
  logic                                     list_started_d;
  logic                                     show_list;

  assign opens = pop ? (slot_q[0].gates & ~gates_q) : '0;

  // Hold and list start as they stand after each slot
  logic [NumSlots-1:0] hold_after;
  logic [NumSlots-1:0] cct_upto;

  always_comb begin
    logic hold;
    logic cct;
    hold = hold_q;
    cct  = 1'b0;
    for (int unsigned j = 0; j < NumSlots; j++) begin
      // A first list, also one after a stop, starts without the old hold
      if (slot_q[j].cct && !running_i) begin
        hold = 1'b0;
      end
      if (slot_q[j].op == OpSetHold) begin
        hold = 1'b1;
      end else if (slot_q[j].op == OpSetRelease) begin
        hold = 1'b0;
      end
      cct = cct || slot_q[j].cct;
      hold_after[j] = hold;
      cct_upto[j] = cct;
    end
  end

  // Wire state of the stages: the state shown, the applied gates and hold
  // behind it, and the stamp it waits for
  typedef struct packed {
    logic [NumClasses-1:0] shown;
    logic [NumClasses-1:0] gates;
    logic                  hold;
    stamp_t                at;
  } stage_t;

  stage_t                wire_q;
  logic [NumClasses-1:0] select_gates;
  logic                  select_hold;
  logic                  select_cct;
  stamp_t                select_at;

  always_comb begin
    select_gates = '0;
    select_hold  = 1'b0;
    select_cct   = 1'b0;
    select_at    = '0;
    for (int unsigned j = 0; j < NumSlots; j++) begin
      if (show_slot[j]) begin
        select_gates = select_gates | slot_q[j].gates;
        select_hold  = select_hold | hold_after[j];
        select_cct   = select_cct | cct_upto[j];
        select_at    = select_at | slot_at_q[j];
      end
    end
  end

  always_comb begin
    gates_d = gates_q;
    hold_d  = hold_q;
    if (flush_i) begin
      gates_d = wire_q.gates;
      hold_d  = wire_q.hold;
    end else if (pop) begin
      gates_d = slot_q[0].gates;
      hold_d  = hold_after[0];
    end
  end

  // The list is shown from its first shown event on, before the engine has
  // raised running after the bank swap. A first event that was applied
  // without being shown is remembered for the state that supersedes it.
  logic cct_passed_q;

  assign list_started_d = (view_load && (slot_q[0].cct || cct_passed_q)) ||
      (direct && (select_cct || cct_passed_q)) || (list_started_q && !running_i);
  assign show_list = running_i || list_started_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cct_passed_q <= 1'b0;
    end else if (flush_i || view_load || direct) begin
      cct_passed_q <= 1'b0;
    end else if (pop && slot_q[0].cct) begin
      cct_passed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gates_q        <= '1;
      hold_q         <= 1'b0;
      list_started_q <= 1'b0;
      cct_applied_o  <= 1'b0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        run_idx_q[c] <= '0;
      end
    end else begin
      gates_q        <= gates_d;
      hold_q         <= hold_d;
      list_started_q <= list_started_d;
      cct_applied_o  <= pop && slot_q[0].cct;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (opens[c]) begin
          run_idx_q[c] <= run_idx_q[c] + 1'b1;
        end
      end
    end
  end

  // A restart keeps the gates on the wire, so the enqueue side starts again
  // from them rather than from a state still on its way
  assign applied_gates_o = flush_i ? wire_q.gates : gates_q;
  assign run_opens_o     = opens;
  assign run_idx_o       = run_idx_q;

  // View stage. A pop that a later ripe entry supersedes leaves the view as
  // it is.
  logic [NumClasses-1:0] view_gates_q;
  logic                  view_hold_q;
  stamp_t                view_at_q;
  logic [NumClasses-1:0] view_gates_d;
  logic                  view_hold_d;
  logic [NumClasses-1:0] view_open_d;
  stage_t                view;

  assign view_load = pop && !skip_q[0] && !skip_now[0] && !direct;

  always_comb begin
    view_gates_d = view_gates_q;
    view_hold_d  = view_hold_q;
    if (flush_i) begin
      view_gates_d = wire_q.gates;
      view_hold_d  = wire_q.hold;
    end else if (direct) begin
      view_gates_d = select_gates;
      view_hold_d  = select_hold;
    end else if (view_load) begin
      view_gates_d = slot_q[0].gates;
      view_hold_d  = hold_after[0];
    end

    if (!gate_enable_i) begin
      view_open_d = '1;
    end else if (show_list) begin
      view_open_d = view_gates_d;
    end else begin
      view_open_d = idle_gates_i;
    end
  end

  assign view_open_d_o = view_open_d;
  assign view_list_d_o = gate_enable_i && show_list;
  assign view = '{shown: open_o, gates: view_gates_q, hold: view_hold_q, at: view_at_q};

  // Lead stage and wire. The head of the lead stage leaves once it is ripe,
  // and the latest state that is ripe goes to the wire at once, passing over
  // earlier ones. In even time the view is ripe a cycle after it changes or
  // in the same cycle, so it reaches the wire through the lead stage or
  // straight from the view.
  stage_t                       lead_q[LeadDepth];
  stage_t                       lead_d[LeadDepth];
  logic   [LeadCountWidth-1:0]  lead_count_d;
  stage_t                       lead_last;
  logic                         wire_took_q;
  logic                         lead_leave;
  logic                         lead_held;
  logic                         view_late;
  logic                         last_late;
  logic                         view_move;
  stage_t                       direct_stage;

  assign direct_stage = '{shown: view_open_d, gates: select_gates, hold: select_hold, at: select_at};
  always_comb begin
    lead_last = lead_q[0];
    for (int unsigned j = 1; j < LeadDepth; j++) begin
      if (lead_count_q == LeadCountWidth'(j + 1)) begin
        lead_last = lead_q[j];
      end
    end
  end

  assign view_late = view_pending_q && ripe(view_at_q, ptp_time_i);
  assign last_late = lead_count_q > 1 && ripe(lead_last.at, ptp_time_i);
  assign lead_leave = lead_count_q != '0 && ripe(lead_q[0].at, ptp_time_i);
  assign lead_held = lead_count_q != '0 && !lead_leave;

  always_comb begin
    logic [LeadCountWidth-1:0] count;
    for (int unsigned j = 0; j < LeadDepth; j++) begin
      lead_d[j] = lead_q[j];
    end
    count = lead_count_q;
    if (direct || view_late || last_late) begin
      count = '0;
    end else if (lead_leave) begin
      for (int unsigned j = 0; j + 1 < LeadDepth; j++) begin
        lead_d[j] = lead_q[j+1];
      end
      count = lead_count_q - 1'b1;
    end

    // The view moves on behind whatever stays, and is copied when nothing does
    view_move = view_pending_q && !direct && !view_late &&
        count < LeadCountWidth'(LeadDepth);
    if (count == '0) begin
      lead_d[0] = direct ? direct_stage : view;
    end
    if (view_move) begin
      for (int unsigned j = 0; j < LeadDepth; j++) begin
        if (count == LeadCountWidth'(j)) begin
          lead_d[j] = view;
        end
      end
      count = count + 1'b1;
    end
    lead_count_d = count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_pending_q <= 1'b0;
      lead_count_q   <= '0;
      view_gates_q   <= '1;
      view_hold_q    <= 1'b0;
      open_o         <= '1;
      hold_o         <= 1'b0;
      wire_took_q    <= 1'b0;
      wire_q         <= '{shown: '1, gates: '1, hold: 1'b0, at: '0};
      for (int unsigned j = 0; j < LeadDepth; j++) begin
        lead_q[j] <= '{shown: '1, gates: '1, hold: 1'b0, at: '0};
      end
    end else begin
      view_gates_q <= view_gates_d;
      view_hold_q  <= view_hold_d;
      open_o       <= view_open_d;
      hold_o       <= gate_enable_i && show_list && view_hold_d;

      if (flush_i) begin
        // A state not yet on the wire never reaches it
        view_pending_q <= 1'b0;
        lead_count_q   <= '0;
        lead_q[0]      <= wire_q;
        wire_took_q    <= 1'b0;
      end else begin
        view_pending_q <= view_load || (view_pending_q && !view_move && !view_late && !direct);
        lead_count_q   <= lead_count_d;
        for (int unsigned j = 0; j < LeadDepth; j++) begin
          lead_q[j] <= lead_d[j];
        end
        wire_took_q <= 1'b0;
        if (direct) begin
          wire_q      <= direct_stage;
          wire_took_q <= 1'b1;
        end else if (view_late) begin
          wire_q      <= view;
          wire_took_q <= 1'b1;
        end else if (last_late) begin
          wire_q      <= lead_last;
          wire_took_q <= 1'b1;
        end else if (lead_leave) begin
          wire_q      <= lead_q[0];
          wire_took_q <= 1'b1;
        end else if (lead_count_q == '0) begin
          wire_q <= lead_q[0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (direct) begin
      view_at_q <= select_at;
    end else if (view_load) begin
      view_at_q <= slot_at_q[0];
    end
  end

  assign wire_gates_o = wire_q.shown;
  assign oper_gates_o = wire_q.shown;

  // Anything out of the even-time flow keeps the catch-up going, so that the
  // open times read 0 while the view is ahead of the wire or of the apply
  assign short_applied_o = direct || (|skip_q) || lead_held;

`ifndef SYNTHESIS
  // Applied event times and wire times, rebuilt against the PTP time
  function automatic longint full_ns(logic [47:0] ref_sec, logic [SecWidth-1:0] sec,
                                     logic [NsWidth-1:0] ns);
    logic [SecWidth-1:0] delta;
    longint seconds;
    delta   = sec - ref_sec[SecWidth-1:0];
    seconds = longint'(ref_sec) + longint'($signed(delta));
    return seconds * longint'(NsPerSecond) + longint'(ns);
  endfunction

  logic [NumSlots-1:0] slot_valid_shape;
  logic [NumSlots-1:0] skip_shape;
  logic [NumSlots-1:0] keep_mask;
  logic                applied_any_q;
  logic [SecWidth-1:0] applied_sec_q;
  logic [ NsWidth-1:0] applied_ns_q;

  assign slot_valid_shape = slot_valid_q + 1'b1;
  assign skip_shape = skip_q + 1'b1;

  always_comb begin
    for (int unsigned j = 0; j < NumSlots; j++) begin
      keep_mask[j] = queue_ptr_t'(j) < cut_keep;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_any_q <= 1'b0;
    end else begin
      if (pop) begin
        applied_any_q <= 1'b1;
        applied_sec_q <= slot_q[0].sec;
        applied_ns_q  <= slot_q[0].ns;
      end
      if (flush_i) begin
        applied_any_q <= 1'b0;
      end
    end
  end

  used_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= queue_ptr_t'(Depth));
  write_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> used < queue_ptr_t'(Depth));
  cut_in_quiet_queue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_i |-> cut_search_i && !wr_valid_i && !flush_i);
  cut_inside_queue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_i |-> cut_ahead <= wr_ptr_q - head_pos_q);
  cut_keeps_applied_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_i |-> !(pop && cut_ahead == '0));
  // A skipped entry is due, so a cut at a later cycle start never drops one
  cut_keeps_skipped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_i |-> (skip_d & ~keep_mask) == '0);
  head_position_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_ptr_q - head_pos_q == queue_ptr_t'(slot_count_q) + queue_ptr_t'(rd_pending_q));
  read_has_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue |-> used != '0);
  slots_packed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_valid_shape & slot_valid_q) == '0 && $countones(
      slot_valid_q
  ) == int'(slot_count_q));
  skips_lead_slots_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (skip_shape & skip_q) == '0 && (skip_q & ~slot_valid_q) == '0);
  slots_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(slot_count_q) + int'(rd_pending_q) <= int'(NumSlots));
  view_never_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      view_load |-> !view_pending_q || view_move || view_late);
  applied_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && applied_any_q |-> full_ns(
      ptp_time_i.sec, slot_q[0].sec, slot_q[0].ns
  ) >= full_ns(
      ptp_time_i.sec, applied_sec_q, applied_ns_q
  ));

  // In even time the wire follows the view one or two cycles later
  logic [1:0] catch_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      catch_hist_q <= '0;
    end else begin
      catch_hist_q <= {catch_hist_q[0], catch_up_i};
    end
  end

  wire_follows_view_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ##2 catch_hist_q == '0 |-> wire_gates_o == $past(open_o, 2) ||
      wire_gates_o == $past(open_o, 1));
  // The wire never passes over a state that is pending ahead of it
  stage_t lead_head;

  assign lead_head = lead_q[0];

  wire_keeps_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lead_count_q != '0 && !direct && !view_late && !last_late && !flush_i |=>
      wire_q == $past(wire_q) || wire_q == $past(lead_head));
  hold_follows_apply_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && !gate_enable_i |=> !hold_o);

  // A state goes to the wire only on a sample that has reached its wire time
  omp_time_t last_ptp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ptp_q <= '0;
    end else begin
      last_ptp_q <= ptp_time_i;
    end
  end

  never_early_on_wire_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wire_took_q |-> longint'(last_ptp_q.sec) * longint'(NsPerSecond) + longint'(last_ptp_q.ns) >=
      full_ns(last_ptp_q.sec, wire_q.at.sec, wire_q.at.ns));
`endif

endmodule
