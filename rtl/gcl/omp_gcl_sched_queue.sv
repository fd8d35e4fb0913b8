// Event queue and apply stage of the gate list scheduler
//
// Events wait in a register file and the next four are prefetched into
// flops. Each prefetched event is compared with the PTP time plus egress
// latency plus lookahead, seconds and nanoseconds in one stage and joined in
// the next, and the head is applied when it has been reached. One event is
// applied a cycle, in queue order, so a burst of due events is stretched
// rather than merged. After a forward time step the lookahead no longer
// covers the apply path, so during a catch-up an event already due on the
// wire goes to the view and the wire at once and is applied the cycle after.
// A cut drops every event from a queue position on, prefetched ones included,
// but never the head being applied.
module omp_gcl_sched_queue
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter int unsigned SecWidth = 8,
    parameter int unsigned NsWidth = 30,
    parameter int unsigned RunIdxWidth = 11,
    parameter int unsigned LookaheadNs = 13,
    parameter int unsigned InputStages = 1,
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
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SlotCountWidth = $clog2(NumSlots + 1);

  // The short path looks at the head and the event behind it
  localparam int unsigned ShortSlots = 2;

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

  // Wire time of an event: its time less the egress latency. The first two
  // slots keep theirs, worked out as an event enters a slot or moves up.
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

  // An event is due on the wire once the PTP time has reached its wire time
  function automatic logic on_wire(stamp_t at, omp_time_t now);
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
  stamp_t                          wire_at_q            [ShortSlots];
  stamp_t                          wire_at_d            [ShortSlots];
  logic                            short_q;
  logic       [SlotCountWidth-1:0] slot_count_q;
  logic       [SlotCountWidth-1:0] slot_count_after_pop;
  logic                            due;
  logic                            pop;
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

  // Reads are issued on the registered slot count, so four slots keep one
  // event a cycle flowing with the two-cycle read turnaround.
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

  assign due = reach_q[0].known &&
      (reach_q[0].sec_before || (reach_q[0].sec_same && reach_q[0].ns_reached));
  assign pop = slot_valid_q[0] && (due || short_q) && !flush_i;
  assign slot_count_after_pop = slot_count_q - SlotCountWidth'(pop);

  always_comb begin
    slot_count_next = slot_count_after_pop + SlotCountWidth'(rd_pending_q);
    if (cut_i && (queue_ptr_t'(slot_count_next) > cut_keep)) begin
      slot_count_next = SlotCountWidth'(cut_keep);
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NumSlots; j++) begin
      slot_d[j] = slot_q[j];
      slot_valid_d[j] = slot_valid_q[j];
      reach_d[j] = reach_now[j];
    end
    for (int unsigned j = 0; j < ShortSlots; j++) begin
      wire_at_d[j] = wire_time(slot_q[j].sec, slot_q[j].ns);
    end

    if (pop) begin
      for (int unsigned j = 0; j + 1 < NumSlots; j++) begin
        slot_d[j] = slot_q[j+1];
        slot_valid_d[j] = slot_valid_q[j+1];
        reach_d[j] = reach_now[j+1];
      end
      for (int unsigned j = 0; j < ShortSlots; j++) begin
        wire_at_d[j] = wire_time(slot_q[j+1].sec, slot_q[j+1].ns);
      end
      slot_valid_d[NumSlots-1] = 1'b0;
      reach_d[NumSlots-1] = '0;
    end

    // A fresh event has no compare yet, so it waits one cycle at the head
    if (rd_pending_q) begin
      for (int unsigned j = 0; j < NumSlots; j++) begin
        if (slot_count_after_pop == SlotCountWidth'(j)) begin
          slot_d[j] = rd_entry;
          slot_valid_d[j] = 1'b1;
          reach_d[j] = '0;
          if (j < ShortSlots) begin
            wire_at_d[j] = wire_time(rd_entry.sec, rd_entry.ns);
          end
        end
      end
    end

    // Cut: slots at or past the cut position go
    if (cut_i) begin
      for (int unsigned j = 0; j < NumSlots; j++) begin
        if (queue_ptr_t'(j) >= cut_keep) begin
          slot_valid_d[j] = 1'b0;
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
      for (int unsigned j = 0; j < NumSlots; j++) begin
        reach_q[j] <= '0;
      end
    end else if (flush_i) begin
      rd_ptr_q     <= wr_ptr_q;
      rd_pending_q <= 1'b0;
      slot_valid_q <= '0;
      slot_count_q <= '0;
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
      for (int unsigned j = 0; j < NumSlots; j++) begin
        reach_q[j] <= reach_d[j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < NumSlots; j++) begin
      slot_q[j] <= slot_d[j];
    end
    for (int unsigned j = 0; j < ShortSlots; j++) begin
      wire_at_q[j] <= wire_at_d[j];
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

  // Apply
  entry_t                                   head;
  logic   [NumClasses-1:0]                  gates_q;
  logic   [NumClasses-1:0]                  gates_d;
  logic                                     hold_q;
  logic                                     hold_d;
  logic   [NumClasses-1:0]                  opens;
  logic   [NumClasses-1:0][RunIdxWidth-1:0] run_idx_q;
  logic                                     list_started_q;
  logic                                     list_started_d;
  logic                                     show_list;
  logic   [NumClasses-1:0]                  view_open_d;
  logic                                     view_hold_d;

  assign head  = slot_q[0];
  assign opens = pop ? (head.gates & ~gates_q) : '0;

  always_comb begin
    gates_d = gates_q;
    hold_d  = hold_q;
    if (pop) begin
      gates_d = head.gates;

      // A first list, also one after a stop, starts without the old hold
      if (head.cct && !running_i) begin
        hold_d = 1'b0;
      end
      if (head.op == OpSetHold) begin
        hold_d = 1'b1;
      end else if (head.op == OpSetRelease) begin
        hold_d = 1'b0;
      end
    end
  end

  // The list is shown from its first applied event on, before the engine
  // has raised running after the bank swap.
  assign list_started_d = (pop && head.cct) || (list_started_q && !running_i);
  assign show_list = running_i || list_started_d;

  always_comb begin
    if (!gate_enable_i) begin
      view_open_d = '1;
    end else if (show_list) begin
      view_open_d = gates_d;
    end else begin
      view_open_d = idle_gates_i;
    end
  end

  assign view_hold_d = gate_enable_i && show_list && hold_d;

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
      cct_applied_o  <= pop && head.cct;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (opens[c]) begin
          run_idx_q[c] <= run_idx_q[c] + 1'b1;
        end
      end
    end
  end

  assign applied_gates_o = gates_q;
  assign run_opens_o     = opens;
  assign run_idx_o       = run_idx_q;
  assign view_open_d_o   = view_open_d;
  assign view_list_d_o   = gate_enable_i && show_list;

  // Short path. During a catch-up an event already due on the wire skips the
  // lookahead. The head is compared with the registered PTP time alone, and
  // when it is due its state goes to the view at once and the forced pop of
  // the next cycle applies it. The view and the wire keep their order. A state
  // pending in the view stage moves to the wire as soon as it is due and the
  // lead stage holds nothing pending, and a due state with nothing ahead of it
  // goes to the view and the wire together. So the wire still shows every
  // state, one a cycle, and the first state that a step passed reaches it one
  // cycle after the new time is seen. Outside a catch-up nothing changes.
  logic [NumClasses-1:0] ahead_gates;
  omp_gcl_op_e           ahead_op;
  logic                  ahead_cct;
  stamp_t                ahead_at;
  logic                  late_head;
  logic                  late_next;
  logic                  short_due;
  logic                  view_pending_q;
  logic                  lead_pending_q;
  stamp_t                view_at_q;
  logic                  view_late;
  logic                  wire_free;
  logic                  pop_direct;
  logic                  short_direct;
  logic                  short_hold;
  logic                  short_show;
  logic [NumClasses-1:0] short_open;

  assign late_head = slot_valid_q[0] && on_wire(wire_at_q[0], ptp_time_i);
  assign late_next = slot_valid_q[1] && on_wire(wire_at_q[1], ptp_time_i);

  // A forced pop takes an event that is in the view already, so the event
  // behind it may follow in the same cycle. A pop of the normal path holds
  // the view for its own event.
  assign ahead_gates = short_q ? slot_q[1].gates : slot_q[0].gates;
  assign ahead_op = short_q ? slot_q[1].op : slot_q[0].op;
  assign ahead_cct = short_q ? slot_q[1].cct : slot_q[0].cct;
  assign ahead_at = short_q ? wire_at_q[1] : wire_at_q[0];
  assign short_due = catch_up_i && !flush_i && !cut_search_i && !cut_i &&
      (short_q ? late_next : !pop && late_head);

  assign view_late = catch_up_i && view_pending_q && on_wire(view_at_q, ptp_time_i);
  assign wire_free = catch_up_i && !lead_pending_q && !view_pending_q;
  assign pop_direct = wire_free && pop && !short_q && late_head;
  assign short_direct = wire_free && short_due;
  assign short_applied_o = short_due || view_late || pop_direct;

  always_comb begin
    short_hold = (ahead_cct && !running_i) ? 1'b0 : hold_d;
    if (ahead_op == OpSetHold) begin
      short_hold = 1'b1;
    end else if (ahead_op == OpSetRelease) begin
      short_hold = 1'b0;
    end
    short_show = running_i || ahead_cct || list_started_d;
    if (!gate_enable_i) begin
      short_open = '1;
    end else if (short_show) begin
      short_open = ahead_gates;
    end else begin
      short_open = idle_gates_i;
    end
  end

  // View and wire
  logic [NumClasses-1:0] wire_lead_q;
  logic [NumClasses-1:0] wire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_q        <= 1'b0;
      view_pending_q <= 1'b0;
      lead_pending_q <= 1'b0;
      open_o         <= '1;
      hold_o         <= 1'b0;
      wire_lead_q    <= '1;
      wire_q         <= '1;
    end else begin
      short_q <= short_due;

      // View stage
      if (short_due) begin
        open_o         <= short_open;
        hold_o         <= gate_enable_i && short_show && short_hold;
        view_pending_q <= !short_direct;
      end else begin
        open_o         <= view_open_d;
        hold_o         <= view_hold_d;
        view_pending_q <= pop && !short_q && !pop_direct;
      end

      // Lead stage and wire
      if (short_direct) begin
        wire_lead_q    <= short_open;
        wire_q         <= short_open;
        lead_pending_q <= 1'b0;
      end else if (pop_direct) begin
        wire_lead_q    <= view_open_d;
        wire_q         <= view_open_d;
        lead_pending_q <= 1'b0;
      end else if (view_late && !lead_pending_q) begin
        wire_lead_q    <= open_o;
        wire_q         <= open_o;
        lead_pending_q <= 1'b0;
      end else begin
        wire_lead_q    <= open_o;
        wire_q         <= wire_lead_q;
        lead_pending_q <= view_pending_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (short_due) begin
      view_at_q <= ahead_at;
    end else if (pop) begin
      view_at_q <= wire_at_q[0];
    end
  end

  assign wire_gates_o = wire_q;
  assign oper_gates_o = wire_q;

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

  logic   [NumSlots-1:0] slot_valid_shape;
  logic                  applied_any_q;
  logic   [SecWidth-1:0] applied_sec_q;
  logic   [ NsWidth-1:0] applied_ns_q;
  logic   [         2:0] wire_event_q;
  entry_t                wire_entry_q     [3];

  assign slot_valid_shape = slot_valid_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_any_q <= 1'b0;
      wire_event_q  <= '0;
    end else begin
      if (pop) begin
        applied_any_q <= 1'b1;
        applied_sec_q <= head.sec;
        applied_ns_q  <= head.ns;
      end
      wire_event_q <= {wire_event_q[1:0], pop};
      wire_entry_q[0] <= head;
      wire_entry_q[1] <= wire_entry_q[0];
      wire_entry_q[2] <= wire_entry_q[1];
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
  slots_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(slot_count_q) + int'(rd_pending_q) <= int'(NumSlots));
  applied_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && applied_any_q |-> full_ns(
      ptp_time_i.sec, head.sec, head.ns
  ) >= full_ns(
      ptp_time_i.sec, applied_sec_q, applied_ns_q
  ));
  // In even time the wire follows the view two cycles later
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
      ##2 catch_hist_q == '0 |-> wire_gates_o == $past(open_o, 2));
  short_pops_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) short_q && !flush_i |-> pop);
  short_only_late_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      short_due |-> catch_up_i && on_wire(ahead_at, ptp_time_i));
  // The wire never passes over a state that is pending ahead of it
  wire_keeps_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lead_pending_q |=> wire_q == $past(wire_lead_q));
  hold_follows_apply_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && !gate_enable_i |=> !hold_o);
  // A backward time step between the compare and the wire makes an event
  // that was due look early, so the check skips the cycles around one. The
  // step in the cycle of the check itself counts too, because the event
  // reached the wire on the time before it.
  omp_time_t       last_ptp_q;
  logic            stepping_back;
  logic      [7:0] stepped_back_q;

  assign stepping_back = (ptp_time_i.sec < last_ptp_q.sec) ||
      ((ptp_time_i.sec == last_ptp_q.sec) && (ptp_time_i.ns < last_ptp_q.ns));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ptp_q <= '0;
      stepped_back_q <= '0;
    end else begin
      last_ptp_q <= ptp_time_i;
      stepped_back_q <= {stepped_back_q[6:0], stepping_back};
    end
  end

  // The time we see is InputStages cycles old, so the wire is up to that much
  // later, rounded up to whole ns
  localparam int unsigned InputLagNs = (InputStages * CFG.clock_period_ps + 999) / 1000;

  never_early_on_wire_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wire_event_q[2] && !stepping_back && (stepped_back_q == '0) |-> full_ns(
      ptp_time_i.sec, ptp_time_i.sec[SecWidth-1:0], ptp_time_i.ns[NsWidth-1:0]
  ) + longint'(egress_latency_i) + longint'(InputLagNs) >= full_ns(
      ptp_time_i.sec, wire_entry_q[2].sec, wire_entry_q[2].ns
  ));
`endif

endmodule
