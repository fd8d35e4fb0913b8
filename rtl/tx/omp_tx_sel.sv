// Transmission selection
//
// Each cycle we pick by strict priority at most one express and one
// preemptable frame to start, and resume or abandon a suspended preemptable
// frame. The guard band arithmetic runs one cycle ahead: from last cycle's
// open_ns and speed every class gets its byte budget and the room left for
// frame data, taken StaleNs short to cover the cycle of age, so the decision
// cycle only compares head lengths with registered room and runs the priority
// encoders. The abandon timer sums suspended time from ptp_time_i in a short
// pipeline of its own.
module omp_tx_sel
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  omp_sel_ctrl_t                   ctrl_i,
    input  omp_time_t                       ptp_time_i,
    input  omp_gate_view_t                  gate_i,
    input  omp_head_t      [NumClasses-1:0] head_i,
    input  omp_mm_stat_t                    mm_stat_i,
    output omp_start_t     [   NumMacs-1:0] start_o,
    output omp_sel_cmd_t                    cmd_o,
    output omp_sel_evt_t                    evt_o
);

  // Guard band arithmetic. Open times of 2^OpenWidth ns and more saturate
  // every budget at every speed, so only the low bits are scaled.
  localparam int unsigned OpenWidth = 20;
  localparam int unsigned ScaledWidth = OpenWidth + 4;
  localparam int unsigned RoomWidth = LenWidth + 1;
  localparam int unsigned BudgetWidth = 16;
  localparam int unsigned StaleNs = 2;
  localparam int unsigned FrameOverheadBytes = PreambleBytes + FcsBytes;
  localparam int unsigned PieceStepBytes = CFG.frag_step_bytes;
  localparam logic [RoomWidth-1:0] RoomMax = '1;
  localparam logic [BudgetWidth-1:0] BudgetMax = BudgetNone - 1'b1;

  // Abandon timer
  localparam int unsigned MaxStepNs = 64;
  localparam int unsigned StepWidth = 7;
  localparam int unsigned AccWidth = 33;
  localparam logic [32:0] Billion = 33'(NsPerSecond);

  logic [1:0] add_frag_size;
  assign add_frag_size = ctrl_i.add_frag_size;

  // Speed 3 acts as 10 Gb/s
  omp_speed_e speed;
  assign speed = (ctrl_i.speed == Speed1G || ctrl_i.speed == Speed2G5) ? ctrl_i.speed : Speed10G;

  // Rate constants per speed. They are worked out from the registered speed
  // and addFragSize and held in flops, because the speed decode fans out to
  // every class's room and the room's adders leave no time for it.
  typedef struct packed {
    omp_speed_e             speed;
    logic                   quad;
    logic [ScaledWidth-1:0] budget_offset;
    logic [ScaledWidth-1:0] room_offset;
    logic [ScaledWidth-1:0] wait_offset;
  } rate_t;

  // Cycles from a config change to a room that reflects it, beyond the one
  // cycle that config_steady already covers
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);

  omp_speed_e        speed_q;
  logic        [1:0] add_frag_size_q;
  rate_t             rate;
  rate_t             rate_q;
  int unsigned       rate_divisor;
  int unsigned       stale_scaled;
  int unsigned       wait_bytes;

  always_comb begin
    rate.speed = speed_q;
    case (speed_q)
      Speed1G: begin
        rate.quad    = 1'b0;
        rate_divisor = 8;
        stale_scaled = StaleNs;
      end
      Speed2G5: begin
        rate.quad    = 1'b1;
        rate_divisor = 16;
        stale_scaled = 5 * StaleNs;
      end
      Speed10G: begin
        rate.quad    = 1'b1;
        rate_divisor = 4;
        stale_scaled = 5 * StaleNs;
      end
      default: begin
        rate.quad    = 1'b1;
        rate_divisor = 4;
        stale_scaled = 5 * StaleNs;
      end
    endcase
    wait_bytes = express_wait_bytes(CFG.min_frame_bytes, CFG.frag_step_bytes, 32'(add_frag_size_q));
    rate.budget_offset = ScaledWidth'(stale_scaled + rate_divisor * GuardSlackBytes);
    rate.room_offset = ScaledWidth'(stale_scaled + rate_divisor * (GuardSlackBytes + FrameOverheadBytes));
    rate.wait_offset = rate.room_offset + ScaledWidth'(rate_divisor * wait_bytes);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q <= '0;
    end else begin
      rate_q <= rate;
    end
  end

  function automatic logic [ScaledWidth-1:0] scaled_to_bytes(logic [ScaledWidth-1:0] scaled,
                                                             omp_speed_e speed_sel);
    case (speed_sel)
      Speed1G:  return scaled >> 3;
      Speed2G5: return scaled >> 4;
      Speed10G: return scaled >> 2;
      default:  return scaled >> 2;
    endcase
  endfunction

  function automatic logic [RoomWidth-1:0] clamp_room(logic [ScaledWidth-1:0] sum,
                                                      omp_speed_e speed_sel);
    logic [ScaledWidth-1:0] bytes;
    bytes = scaled_to_bytes(sum, speed_sel);
    if (sum[ScaledWidth-1]) begin
      return '0;
    end else if (|bytes[ScaledWidth-1:RoomWidth]) begin
      return RoomMax;
    end
    return bytes[RoomWidth-1:0];
  endfunction

  // Budget, room alone and room behind a preemptable piece, per class
  logic [NumClasses-1:0][BudgetWidth-1:0] budget_q;
  logic [NumClasses-1:0][  RoomWidth-1:0] room_q;
  logic [NumClasses-1:0][  RoomWidth-1:0] wait_room_q;

  for (genvar c = 0; c < NumClasses; c++) begin : g_room
    logic [  OpenWidth-1:0] open_low;
    logic                   open_far;
    logic                   open_endless;
    logic [ScaledWidth-1:0] quad_term;
    logic [ScaledWidth-1:0] budget_sum;
    logic [ScaledWidth-1:0] room_sum;
    logic [ScaledWidth-1:0] wait_sum;
    logic [ScaledWidth-1:0] budget_bytes;
    logic [BudgetWidth-1:0] budget;

    assign open_low     = gate_i.open_ns[c][OpenWidth-1:0];
    assign open_far     = |gate_i.open_ns[c][31:OpenWidth];
    assign open_endless = &gate_i.open_ns[c];
    assign quad_term    = rate_q.quad ? ScaledWidth'({open_low, 2'b00}) : '0;

    assign budget_sum   = quad_term + ScaledWidth'(open_low) - rate_q.budget_offset;
    assign room_sum     = quad_term + ScaledWidth'(open_low) - rate_q.room_offset;
    assign wait_sum     = quad_term + ScaledWidth'(open_low) - rate_q.wait_offset;

    assign budget_bytes = scaled_to_bytes(budget_sum, rate_q.speed);

    always_comb begin
      if (open_endless) begin
        budget = BudgetNone;
      end else if (open_far) begin
        budget = BudgetMax;
      end else if (budget_sum[ScaledWidth-1]) begin
        budget = '0;
      end else if (|budget_bytes[ScaledWidth-1:BudgetWidth] || &budget_bytes[BudgetWidth-1:0]) begin
        budget = BudgetMax;
      end else begin
        budget = budget_bytes[BudgetWidth-1:0];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        budget_q[c]    <= '0;
        room_q[c]      <= '0;
        wait_room_q[c] <= '0;
      end else begin
        budget_q[c] <= budget;
        room_q[c] <= (open_far || open_endless) ? RoomMax : clamp_room(room_sum, rate_q.speed);
        wait_room_q[c] <= (open_far || open_endless) ? RoomMax : clamp_room(wait_sum, rate_q.speed);
      end
    end
  end

  // Room reflects the speed and addFragSize of three cycles ago
  logic [SettleWidth-1:0] settle_q;
  logic config_changing;
  logic config_steady;

  assign config_changing = speed != speed_q || add_frag_size != add_frag_size_q;
  assign config_steady   = !config_changing && settle_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SettleWidth'(SettleCycles);
    end else if (config_changing) begin
      settle_q <= SettleWidth'(SettleCycles);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  // The MAC merge shows a command in mm_stat_i one or two cycles after cmd_o
  // carries it, so a MAC counts as taken for those two cycles.
  omp_sel_cmd_t cmd_q;
  logic         emac_started_q;
  logic         pmac_started_q;
  logic         abandoned_q;
  logic         emac_taken;
  logic         pmac_taken;
  logic         abandon_taken;

  assign emac_taken    = cmd_q.emac_start || emac_started_q;
  assign pmac_taken    = cmd_q.pmac_start || cmd_q.pmac_resume || pmac_started_q;
  assign abandon_taken = cmd_q.pmac_abandon || abandoned_q;

  // MAC state
  logic preempt_active;
  logic emac_avail;
  logic pmac_avail;
  logic pmac_in_frame;
  logic express_mac_ok;
  logic preempt_mac_ok;

  assign preempt_active = mm_stat_i.preempt_active;
  assign emac_avail = mm_stat_i.emac_free && !emac_taken;
  assign pmac_avail = mm_stat_i.pmac_free && !pmac_taken;
  assign pmac_in_frame = (!mm_stat_i.pmac_free && !mm_stat_i.pmac_suspended) || pmac_taken;
  assign express_mac_ok = preempt_active ? emac_avail && !pmac_taken : emac_avail && pmac_avail;
  assign preempt_mac_ok = preempt_active ? pmac_avail && !emac_taken : emac_avail && pmac_avail;

  // Heads that may start
  logic [NumClasses-1:0] ready;
  logic [NumClasses-1:0] fits_alone;
  logic [NumClasses-1:0] fits_waiting;
  logic [NumClasses-1:0] express_req;
  logic [NumClasses-1:0] preempt_req;

  for (genvar c = 0; c < NumClasses; c++) begin : g_fit
    logic [RoomWidth-1:0] frame_bytes;

    assign frame_bytes = (head_i[c].len < LenWidth'(CFG.min_frame_bytes)) ?
        RoomWidth'(CFG.min_frame_bytes) : RoomWidth'(head_i[c].len);
    assign fits_alone[c] = frame_bytes <= room_q[c];
    assign fits_waiting[c] = frame_bytes <= wait_room_q[c];
    assign ready[c] = head_i[c].valid && gate_i.open[c];
  end

  logic starts_allowed;
  assign starts_allowed = !gate_i.restarting && config_steady;

  // An express frame goes on the wire ahead of a preemptable start or resume
  // that is not there yet, and their guard band does not count it. With
  // preemption active they therefore wait while an express frame is chosen or
  // its command is in flight, and the MAC merge holds pmac_free low while it
  // waits or is on the wire. An express start likewise waits for a
  // preemptable command in flight, and then for emac_free.
  logic express_any;

  assign express_req = ready & ~ctrl_i.preemptable & (pmac_in_frame ? fits_waiting : fits_alone) &
      {NumClasses{starts_allowed && express_mac_ok}};
  assign express_any = |express_req;
  assign preempt_req = ready & ctrl_i.preemptable & fits_alone &
      {NumClasses{starts_allowed && preempt_mac_ok && !gate_i.hold && !mm_stat_i.pmac_suspended &&
      !(preempt_active && express_any)}};

  // Strict priority, class 7 highest
  function automatic logic [TcWidth-1:0] top_class(logic [NumClasses-1:0] req);
    logic [TcWidth-1:0] top;
    top = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (req[c]) begin
        top = TcWidth'(c);
      end
    end
    return top;
  endfunction

  logic               preempt_any;
  logic [TcWidth-1:0] express_tc;
  logic [TcWidth-1:0] preempt_tc;
  logic               express_win;
  logic               preempt_win;

  assign preempt_any = |preempt_req;
  assign express_tc  = top_class(express_req);
  assign preempt_tc  = top_class(preempt_req);

  // Without preemption one frame at a time, higher class of either kind
  assign express_win = express_any && (preempt_active || !preempt_any || express_tc > preempt_tc);
  assign preempt_win = preempt_any && (preempt_active || !express_any || preempt_tc > express_tc);

  // Suspended remainder
  logic                 tracking;
  logic [  TcWidth-1:0] suspended_tc;
  logic [RoomWidth-1:0] suspended_room;
  logic [RoomWidth-1:0] piece_room;
  logic [RoomWidth-1:0] piece_remaining;
  logic                 remainder_fits;
  logic                 piece_fits;
  logic                 resume_room;
  logic                 speed_changed;
  logic                 expired_q;
  logic                 abandon;
  logic                 resume;

  // A legal first piece is 64 x (1 + addFragSize) bytes on the wire
  assign piece_room = RoomWidth'(PieceStepBytes * (1 + 32'(add_frag_size)) - FcsBytes);
  assign piece_remaining = RoomWidth'(CFG.min_frame_bytes + PieceStepBytes *
                                      (1 + 32'(add_frag_size)) - FcsBytes);

  assign tracking = mm_stat_i.pmac_suspended && !pmac_taken && !abandon_taken;
  assign suspended_tc = mm_stat_i.pmac_tc;
  assign suspended_room = room_q[suspended_tc];
  assign remainder_fits = RoomWidth'(mm_stat_i.pmac_remaining) <= suspended_room;
  assign piece_fits = suspended_room >= piece_room &&
      RoomWidth'(mm_stat_i.pmac_remaining) >= piece_remaining;
  assign resume_room = gate_i.open[suspended_tc] && (remainder_fits || piece_fits);

  assign speed_changed = speed != speed_q;
  assign abandon = tracking &&
      (expired_q || gate_i.changed || gate_i.restarted || !preempt_active || speed_changed);
  assign resume = tracking && !abandon && resume_room && !gate_i.hold && starts_allowed &&
      emac_avail && !express_any;

  // Abandon timer. The step is the forward difference of successive ns
  // fields, modulo 10^9 and limited to MaxStepNs so that a time step adds
  // little. It counts only while the remainder's own gate keeps it back.
  logic [         31:0] ns_q;
  logic [         31:0] ns_prev_q;
  logic [         32:0] step_raw;
  logic [         32:0] step_wrapped;
  logic [StepWidth-1:0] step;
  logic [StepWidth-1:0] step_q;
  logic                 count_q;
  logic [ AccWidth-1:0] acc_q;

  assign step_raw = {1'b0, ns_q} - {1'b0, ns_prev_q};
  assign step_wrapped = {1'b0, ns_q} - {1'b0, ns_prev_q} + Billion;

  always_comb begin
    if (step_raw <= 33'(MaxStepNs)) begin
      step = step_raw[StepWidth-1:0];
    end else if (step_wrapped <= 33'(MaxStepNs)) begin
      step = step_wrapped[StepWidth-1:0];
    end else begin
      step = StepWidth'(MaxStepNs);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ns_q      <= '0;
      ns_prev_q <= '0;
      step_q    <= '0;
      count_q   <= 1'b0;
      acc_q     <= '0;
      expired_q <= 1'b0;
    end else begin
      ns_q      <= ptp_time_i.ns;
      ns_prev_q <= ns_q;
      step_q    <= step;
      count_q   <= tracking && !resume_room;
      if (!tracking) begin
        acc_q <= '0;
      end else if (count_q && !acc_q[AccWidth-1]) begin
        acc_q <= acc_q + AccWidth'(step_q);
      end
      expired_q <= tracking && gate_i.oper_cycle_time != '0 &&
          acc_q >= AccWidth'(gate_i.oper_cycle_time);
    end
  end

  // Commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q           <= '0;
      emac_started_q  <= 1'b0;
      pmac_started_q  <= 1'b0;
      abandoned_q     <= 1'b0;
      speed_q         <= Speed1G;
      add_frag_size_q <= '0;
    end else begin
      emac_started_q     <= cmd_q.emac_start;
      pmac_started_q     <= cmd_q.pmac_start || cmd_q.pmac_resume;
      abandoned_q        <= cmd_q.pmac_abandon;
      speed_q            <= speed;
      add_frag_size_q    <= add_frag_size;

      cmd_q.emac_start   <= express_win;
      cmd_q.pmac_start   <= preempt_win;
      cmd_q.pmac_resume  <= resume;
      cmd_q.pmac_abandon <= abandon;
      if (express_win) begin
        cmd_q.emac_tc <= express_tc;
      end
      if (preempt_win) begin
        cmd_q.pmac_tc     <= preempt_tc;
        cmd_q.pmac_budget <= budget_q[preempt_tc];
      end else if (resume) begin
        cmd_q.pmac_tc     <= suspended_tc;
        cmd_q.pmac_budget <= budget_q[suspended_tc];
      end
    end
  end

  // A start goes out only while its head is still offered. A head withdrawn in
  // the cycle after the decision (ENABLE cleared, or a cut-through frame that
  // failed) cancels the start towards both the queues and the MAC merge.
  logic emac_start;
  logic pmac_start;

  assign emac_start = cmd_q.emac_start && head_i[cmd_q.emac_tc].valid;
  assign pmac_start = cmd_q.pmac_start && head_i[cmd_q.pmac_tc].valid;

  always_comb begin
    cmd_o = cmd_q;
    cmd_o.emac_start = emac_start;
    cmd_o.pmac_start = pmac_start;
  end

  assign start_o[MacExpress].valid = emac_start;
  assign start_o[MacExpress].tc = cmd_q.emac_tc;
  assign start_o[MacPreempt].valid = pmac_start;
  assign start_o[MacPreempt].tc = cmd_q.pmac_tc;
  assign evt_o.abandon = cmd_q.pmac_abandon;

  logic unused_cfg;
  assign unused_cfg = ^{CFG, head_i[0].cut_through, ptp_time_i.sec};

`ifndef SYNTHESIS
  // Starts
  express_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      express_win |-> head_i[express_tc].valid && gate_i.open[express_tc] && !gate_i.restarting);
  preempt_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      preempt_win |-> head_i[preempt_tc].valid && gate_i.open[preempt_tc] && !gate_i.restarting);
  express_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      express_win |-> !ctrl_i.preemptable[express_tc]);
  preempt_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      preempt_win |-> ctrl_i.preemptable[preempt_tc]);
  express_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      express_win |-> mm_stat_i.emac_free && !emac_taken);
  preempt_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      preempt_win |-> mm_stat_i.pmac_free && !pmac_taken);
  preempt_blocked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      preempt_win |-> !mm_stat_i.pmac_suspended && !gate_i.hold);
  one_at_a_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !preempt_active |-> !(express_win && preempt_win));

  // One command per MAC
  pmac_one_cmd_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {cmd_o.pmac_start, cmd_o.pmac_resume, cmd_o.pmac_abandon}
  ));
  express_spaced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o.emac_start |=> !cmd_o.emac_start);
  preempt_spaced_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_o.pmac_start || cmd_o.pmac_resume |=> !cmd_o.pmac_start && !cmd_o.pmac_resume);

  // Suspended remainder
  resume_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resume |-> mm_stat_i.pmac_suspended && gate_i.open[suspended_tc] && !gate_i.hold);
  abandon_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abandon |-> mm_stat_i.pmac_suspended);
  abandon_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o.pmac_abandon |=> !cmd_o.pmac_abandon);
  abandon_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_o.abandon == cmd_o.pmac_abandon);

  // The MAC merge answers within two cycles
  emac_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_o.emac_start |-> ##[1:2] !mm_stat_i.emac_free);
  pmac_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_o.pmac_start |-> ##[1:2] !mm_stat_i.pmac_free);
  pmac_left_suspension_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_o.pmac_resume || cmd_o.pmac_abandon |-> ##[1:2] !mm_stat_i.pmac_suspended);

  // Starts only on an offered head
  for (genvar m = 0; m < NumMacs; m++) begin : g_start_sva
    start_on_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        start_o[m].valid |-> head_i[start_o[m].tc].valid);
  end

  // Outputs
  outputs_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({start_o, cmd_o, evt_o}));
`endif

endmodule
