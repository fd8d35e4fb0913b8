// Formal harness of selection and the MAC merge transmit
//
// Selection and the MAC merge are connected as in the top. The queue manager
// and the gate list engine are replaced by free inputs held to the behaviour
// the real units guarantee, and the clock enable follows the exact word rate
// of the link at the 1.876 ns clock or, with CeHigh, is held high. Every
// assumption is an assume property below, under its own label.
module omp_tx_formal
  import omp_pkg::*;
#(
    parameter int unsigned SpeedCode = 2,
    parameter int unsigned MinLen = 20,
    parameter int unsigned CfgMinFrameBytes = 60,
    parameter int unsigned CfgFragStepBytes = 64,
    parameter int unsigned MaxLen = 200,
    parameter int unsigned OpenNsWidth = 12,
    parameter int unsigned ActiveClasses = NumClasses,
    parameter bit GateList = 1'b1,
    parameter bit Witness = 1'b0,
    parameter bit FocusVerify = 1'b0,
    parameter bit PinnedRun = 1'b0,
    parameter int unsigned RunStart = 0,
    parameter int unsigned RunNs = 90,
    parameter int unsigned Phase = 0,
    parameter int unsigned ExpressAt = 0,
    parameter int unsigned CyclesPerMs = 16,
    parameter bit CheckGate = 1'b1,
    parameter bit CheckWait = 1'b1,
    parameter bit CeHigh = 1'b0,
    localparam int unsigned PsWidth = 10,
    localparam int unsigned PhaseWidth = 13
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    // Held for the whole run
    input logic      [NumClasses-1:0]                  preemptable_i,
    input logic      [           1:0]                  add_frag_size_i,
    input logic                                        preempt_enable_i,
    input logic                                        verify_disable_i,
    input logic      [           7:0]                  verify_time_ms_i,
    input logic      [NumClasses-1:0]                  endless_i,
    input logic      [PhaseWidth-1:0]                  ce_phase_i,
    // Free every cycle
    input omp_time_t                                   ptp_time_i,
    input logic                                        hold_i,
    input logic                                        restarting_i,
    input logic                                        changed_i,
    input logic                                        restarted_i,
    input logic      [          31:0]                  oper_cycle_time_i,
    input logic      [NumClasses-1:0][OpenNsWidth-1:0] run_ns_i,
    input logic      [NumClasses-1:0][    PsWidth-1:0] run_ps_i,
    input logic      [NumClasses-1:0][OpenNsWidth-1:0] open_ns_i,
    input logic      [NumClasses-1:0]                  head_valid_i,
    input logic      [NumClasses-1:0][   LenWidth-1:0] head_len_i,
    input logic      [   NumMacs-1:0][   LenWidth-1:0] chan_len_i,
    input logic      [   NumMacs-1:0]                  chan_offer_i,
    input logic      [   NumMacs-1:0]                  chan_dry_i,
    input logic      [   NumMacs-1:0][           31:0] chan_data_i
);

  // Channel word on offer by this many cycles after start_o, then every cycle
  localparam int unsigned ChannelFirstWordCycles = 3;
  localparam int unsigned AgeWidth = 3;
  localparam int unsigned WordCountWidth = LenWidth - 1;

  // Clock enable: 469 words every 800, 3200 or 8000 cycles of 1.876 ns
  localparam int unsigned CeStep = 469;
  localparam int unsigned CeDenominator = (SpeedCode == 2) ? 800 : (SpeedCode == 1) ? 3200 : 8000;

  // Clock period and ns scale of the open time test
  localparam int unsigned PeriodPs = 1876;
  localparam int unsigned PsPerNs = 1000;

  function automatic omp_cfg_t formal_cfg();
    omp_cfg_t cfg;
    cfg = OmpDefaultCfg;
    cfg.cycles_per_ms = CyclesPerMs;
    cfg.min_frame_bytes = CfgMinFrameBytes;
    cfg.frag_step_bytes = CfgFragStepBytes;
    return cfg;
  endfunction

  localparam omp_cfg_t FormalCfg = formal_cfg();

  // Reset from the first cycle, released once
  logic past_q = 1'b0;
  logic released_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_q     <= 1'b1;
    released_q <= released_q || rst_ni;
  end

  // Cycles since reset, for pinned schedules
  logic [7:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_q != '1) begin
      count_q <= count_q + 8'd1;
    end
  end

  reset_first_m :
  assume property (@(posedge clk_i) past_q || !rst_ni);
  reset_once_m :
  assume property (@(posedge clk_i) !released_q || rst_ni);

  // Settings held
  logic [NumClasses-1:0] preemptable_q;
  logic [           1:0] add_frag_size_q;
  logic                  preempt_enable_q;
  logic                  verify_disable_q;
  logic [           7:0] verify_time_ms_q;
  logic [NumClasses-1:0] endless_q;

  always_ff @(posedge clk_i) begin
    preemptable_q    <= preemptable_i;
    add_frag_size_q  <= add_frag_size_i;
    preempt_enable_q <= preempt_enable_i;
    verify_disable_q <= verify_disable_i;
    verify_time_ms_q <= verify_time_ms_i;
    endless_q        <= endless_i;
  end

  settings_held_m :
  assume property (@(posedge clk_i) !rst_ni || !past_q || (preemptable_i == preemptable_q &&
      add_frag_size_i == add_frag_size_q && preempt_enable_i == preempt_enable_q &&
      verify_disable_i == verify_disable_q && verify_time_ms_i == verify_time_ms_q &&
      endless_i == endless_q));

  omp_sel_ctrl_t sel_ctrl;
  omp_mm_ctrl_t  mm_ctrl;

  assign sel_ctrl.speed         = omp_speed_e'(SpeedCode);
  assign sel_ctrl.preemptable   = preemptable_i;
  assign sel_ctrl.add_frag_size = add_frag_size_i;
  assign mm_ctrl.speed          = omp_speed_e'(SpeedCode);
  assign mm_ctrl.preempt_enable = preempt_enable_i;
  assign mm_ctrl.verify_disable = verify_disable_i;
  assign mm_ctrl.verify_time_ms = verify_time_ms_i;
  assign mm_ctrl.add_frag_size  = add_frag_size_i;

  // Clock enable
  logic [PhaseWidth-1:0] ce_acc_q;
  logic [  PhaseWidth:0] ce_sum;
  logic                  tx_ce;

  assign ce_sum = {1'b0, ce_acc_q} + (PhaseWidth + 1)'(CeStep);
  assign tx_ce  = CeHigh || ce_sum >= (PhaseWidth + 1)'(CeDenominator);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_acc_q <= ce_phase_i;
    end else if (tx_ce) begin
      ce_acc_q <= PhaseWidth'(ce_sum - (PhaseWidth + 1)'(CeDenominator));
    end else begin
      ce_acc_q <= PhaseWidth'(ce_sum);
    end
  end

  ce_phase_m :
  assume property (@(posedge clk_i) rst_ni || ce_phase_i < PhaseWidth'(CeDenominator));

  // Gate schedule. Per class, run_ns_i and run_ps_i give how long the view
  // gate stays open from this cycle on, in ns and ps (below 1000). While more
  // than one clock period is left it counts down by exactly 1.876 ns, so a gate
  // closes only when its run has ended. Once a run has ended the next one may
  // start with any length. open_ns never exceeds the run.
  logic           [NumClasses-1:0][OpenNsWidth-1:0] run_ns_q;
  logic           [NumClasses-1:0][    PsWidth-1:0] run_ps_q;
  omp_gate_view_t                                   gate_view;
  logic           [NumClasses-1:0]                  view_open;
  logic           [NumClasses-1:0]                  view_open_q;
  logic           [NumClasses-1:0]                  wire_gates;

  always_ff @(posedge clk_i) begin
    run_ns_q <= run_ns_i;
    run_ps_q <= run_ps_i;
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_gate
    if (GateList && c < ActiveClasses) begin : g_active
      logic                   borrow;
      logic [OpenNsWidth-1:0] next_ns;
      logic [    PsWidth-1:0] next_ps;
      logic                   run_left;

      assign borrow = run_ps_q[c] < PsWidth'(PeriodPs - PsPerNs);
      assign next_ps  = borrow ? run_ps_q[c] + PsWidth'(2 * PsPerNs - PeriodPs) :
          run_ps_q[c] - PsWidth'(PeriodPs - PsPerNs);
      assign next_ns = run_ns_q[c] - OpenNsWidth'(1) - OpenNsWidth'(borrow);
      assign run_left = run_ns_q[c] > OpenNsWidth'(1) ||
          (run_ns_q[c] == OpenNsWidth'(1) && run_ps_q[c] > PsWidth'(PeriodPs - PsPerNs));

      assign view_open[c] = endless_i[c] || run_ns_i[c] != '0 || run_ps_i[c] != '0;
      assign gate_view.open_ns[c] = endless_i[c] ? '1 : 32'(open_ns_i[c]);

      run_ps_range_m :
      assume property (@(posedge clk_i) !rst_ni || run_ps_i[c] < PsWidth'(PsPerNs));
      run_counts_down_m :
      assume property (@(posedge clk_i) !rst_ni || !past_q || endless_i[c] || !run_left ||
          (run_ns_i[c] == next_ns && run_ps_i[c] == next_ps));
      open_ns_within_run_m :
      assume property (@(posedge clk_i) !rst_ni || endless_i[c] || open_ns_i[c] <= run_ns_i[c]);
    end else begin : g_idle
      assign view_open[c] = 1'b1;
      assign gate_view.open_ns[c] = '1;
    end
  end

  assign gate_view.open            = view_open;
  assign gate_view.hold            = hold_i;
  assign gate_view.restarting      = restarting_i;
  assign gate_view.changed         = changed_i;
  assign gate_view.restarted       = restarted_i;
  assign gate_view.oper_cycle_time = oper_cycle_time_i;

  // Wire gates follow the view TxDecisionToWire cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_open_q <= '1;
      wire_gates  <= '1;
    end else begin
      view_open_q <= view_open;
      wire_gates  <= view_open_q;
    end
  end

  // Design under proof
  omp_head_t     [NumClasses-1:0] heads;
  omp_start_t    [   NumMacs-1:0] starts;
  omp_chan_t     [   NumMacs-1:0] chans;
  omp_chan_ctl_t [   NumMacs-1:0] chan_ctls;
  omp_sel_cmd_t                   sel_cmd;
  omp_sel_evt_t                   sel_evt;
  omp_mm_stat_t                   mm_stat;
  omp_mm_info_t                   mm_info;
  omp_mm_evt_t                    mm_evt;
  omp_xgmii_t                     xgmii_tx;

  omp_tx_sel #(
      .CFG(FormalCfg)
  ) u_tx_sel (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ctrl_i    (sel_ctrl),
      .ptp_time_i(ptp_time_i),
      .gate_i    (gate_view),
      .head_i    (heads),
      .mm_stat_i (mm_stat),
      .start_o   (starts),
      .cmd_o     (sel_cmd),
      .evt_o     (sel_evt)
  );

  omp_mm_tx #(
      .CFG    (FormalCfg),
      .xgmii_t(omp_xgmii_t)
  ) u_mm_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (mm_ctrl),
      .cmd_i       (sel_cmd),
      .stat_o      (mm_stat),
      .hold_i      (gate_view.hold),
      .wire_gates_i(wire_gates),
      .chan_i      (chans),
      .chan_ctl_o  (chan_ctls),
      .verify_req_i(1'b0),
      .verify_rsp_i(1'b0),
      .tx_ce_i     (tx_ce),
      .xgmii_tx_o  (xgmii_tx),
      .info_o      (mm_info),
      .evt_o       (mm_evt)
  );

  // Queue heads. A head stays and keeps its length until a start pops it.
  logic [NumClasses-1:0]               pop;
  logic [NumClasses-1:0]               held_q;
  logic [NumClasses-1:0][LenWidth-1:0] head_len_q;

  always_comb begin
    pop = '0;
    for (int unsigned m = 0; m < NumMacs; m++) begin
      if (starts[m].valid) begin
        pop[starts[m].tc] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      head_len_q <= '0;
    end else begin
      held_q     <= head_valid_i & ~pop;
      head_len_q <= head_len_i;
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_head
    assign heads[c].valid       = head_valid_i[c];
    assign heads[c].len         = head_len_i[c];
    assign heads[c].cut_through = 1'b0;

    head_length_m :
    assume property (@(posedge clk_i) !rst_ni ||
        head_len_i[c] >= LenWidth'(MinLen) && head_len_i[c] <= LenWidth'(MaxLen));
    if (c >= ActiveClasses) begin : g_idle
      head_idle_m :
      assume property (@(posedge clk_i) !rst_ni || !head_valid_i[c]);
    end
    head_held_m :
    assume property (@(posedge clk_i) !rst_ni || !held_q[c] ||
        (head_valid_i[c] && head_len_i[c] == head_len_q[c]));
  end

  // Read channels. The frame that a start opens has the head length, which
  // also comes with its first word. Its first word is on offer within
  // ChannelFirstWordCycles, and from then a word is on offer every cycle until
  // the last is taken. Only the express channel may carry a cut-through frame,
  // which can be shorter than its head length and run dry after its first
  // word.
  for (genvar m = 0; m < NumMacs; m++) begin : g_chan
    logic                      active_q;
    logic                      dry_q;
    logic                      offered_q;
    logic [      AgeWidth-1:0] age_q;
    logic [WordCountWidth-1:0] words_q;
    logic [WordCountWidth-1:0] index_q;
    logic [               2:0] last_bytes_q;
    logic [       TcWidth-1:0] tc_q;
    logic                      must_offer;
    logic                      valid;
    logic                      last;
    logic                      take;
    logic [      LenWidth-1:0] start_len;
    logic [      LenWidth-1:0] head_len_q;

    assign start_len  = chan_len_i[m];
    assign must_offer = active_q && !dry_q && age_q >= AgeWidth'(ChannelFirstWordCycles);
    assign valid      = active_q && (offered_q || must_offer || (chan_offer_i[m] && !dry_q));
    assign last       = index_q == words_q - 1'b1;
    assign take       = chan_ctls[m].take && valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q     <= 1'b0;
        dry_q        <= 1'b0;
        offered_q    <= 1'b0;
        age_q        <= '0;
        words_q      <= '0;
        index_q      <= '0;
        last_bytes_q <= '0;
        tc_q         <= '0;
        head_len_q   <= '0;
      end else if (starts[m].valid) begin
        active_q     <= 1'b1;
        dry_q        <= 1'b0;
        offered_q    <= 1'b0;
        age_q        <= AgeWidth'(1);
        words_q      <= WordCountWidth'((start_len + 3) >> 2);
        index_q      <= '0;
        last_bytes_q <= (start_len[1:0] == 2'b00) ? 3'd4 : {1'b0, start_len[1:0]};
        tc_q         <= starts[m].tc;
        head_len_q   <= head_len_i[starts[m].tc];
      end else if (chan_ctls[m].flush || (take && last)) begin
        active_q  <= 1'b0;
        offered_q <= 1'b0;
      end else if (active_q) begin
        if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
        offered_q <= valid && !take;
        if (take) begin
          index_q <= index_q + 1'b1;
        end
        if (m == MacExpress && chan_dry_i[m] && (index_q != '0 || take)) begin
          dry_q <= 1'b1;
        end
      end
    end

    assign chans[m].valid = valid;
    assign chans[m].data  = chan_data_i[m];
    assign chans[m].bytes = last ? last_bytes_q : 3'd4;
    assign chans[m].first = index_q == '0;
    assign chans[m].last  = last;
    assign chans[m].error = 1'b0;
    assign chans[m].tc    = tc_q;
    assign chans[m].len   = head_len_q;

    channel_length_m :
    assume property (@(posedge clk_i) !rst_ni || !starts[m].valid ||
        (start_len != '0 && start_len <= head_len_i[starts[m].tc] &&
         (m == MacExpress || start_len == head_len_i[starts[m].tc])));

    // The queue manager accepts a start only on a free channel
    channel_free_at_start_a :
    assert property (@(posedge clk_i) !rst_ni || !starts[m].valid || !active_q);
  end

  // A cover search pins the inputs that only widen the search: steady
  // channels of zero bytes, no hold or restart, preemption on without
  // verification and addFragSize 0, class 0 alone preemptable and always
  // queued with MaxLen
  // bytes, one frame of class 1 with MinLen bytes queued ExpressAt cycles
  // after reset, exact open times and one clock enable phase.
  if (Witness) begin : g_witness
    logic express_taken_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        express_taken_q <= 1'b0;
      end else if (pop[1]) begin
        express_taken_q <= 1'b1;
      end
    end

    witness_m :
    assume property (@(posedge clk_i) !rst_ni || (chan_offer_i == '1 && chan_dry_i == '0 &&
        !hold_i && !restarting_i && !changed_i && !restarted_i && preempt_enable_i &&
        verify_disable_i && endless_i == '0 && open_ns_i == run_ns_i &&
        preemptable_i == NumClasses'(1) && add_frag_size_i == '0 && head_valid_i[0] &&
        chan_data_i == '0 &&
        head_len_i[0] == LenWidth'(MaxLen) && head_len_i[1] == LenWidth'(MinLen) &&
        (ExpressAt == 0 || head_valid_i[1] == (count_q >= 8'(ExpressAt) && !express_taken_q))));
    witness_phase_m :
    assume property (@(posedge clk_i) rst_ni || ce_phase_i == PhaseWidth'(Phase));
    for (genvar m = 0; m < NumMacs; m++) begin : g_whole
      witness_whole_m :
      assume property (@(posedge clk_i) !rst_ni || !starts[m].valid ||
          chan_len_i[m] == head_len_i[starts[m].tc]);
    end
  end

  // One gate run of class 0, RunNs long with an exact open time, opening
  // RunStart cycles after reset, and one clock enable phase. It pins a
  // schedule for a trace that is known to be of interest.
  if (PinnedRun) begin : g_pinned
    logic run_zero;

    assign run_zero = run_ns_i[0] == '0 && run_ps_i[0] == '0;

    pinned_run_m :
    assume property (@(posedge clk_i) !rst_ni || (open_ns_i[0] == run_ns_i[0] && (
        (count_q < 8'(RunStart) && run_zero) ||
        (count_q == 8'(RunStart) && run_ns_i[0] == OpenNsWidth'(RunNs) && run_ps_i[0] == '0) ||
        (count_q > 8'(RunStart) && (g_gate[0].g_active.run_left || run_zero)))));
    pinned_phase_m :
    assume property (@(posedge clk_i) rst_ni || ce_phase_i == PhaseWidth'(Phase));
  end

  // A preemptable start that meets a verify mPacket: class 0 preemptable
  // with whole 60-byte frames of zero bytes always queued, preemption enabled
  // but not yet verified, a 3 ms verify timer and steady channels.
  if (FocusVerify) begin : g_focus
    focus_m :
    assume property (@(posedge clk_i) !rst_ni || (preemptable_i == NumClasses'(1) &&
        preempt_enable_i && !verify_disable_i && verify_time_ms_i == 8'd3 &&
        chan_offer_i == '1 && chan_dry_i == '0 && !hold_i && !restarting_i && !changed_i &&
        !restarted_i && endless_i == '0 && head_valid_i[0] && chan_data_i == '0));
  end

  // Properties
  omp_tx_props #(
      .CFG                   (FormalCfg),
      .xgmii_t               (omp_xgmii_t),
      .ChannelFirstWordCycles(ChannelFirstWordCycles),
      .CheckGate             (CheckGate),
      .CheckWait             (CheckWait)
  ) u_props (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cmd_i               (sel_cmd),
      .preempt_active_i    (mm_stat.preempt_active),
      .add_frag_size_i     (add_frag_size_i),
      .express_chan_valid_i(chans[MacExpress].valid),
      .tx_ce_i             (tx_ce),
      .xgmii_i             (xgmii_tx),
      .wire_gates_i        (wire_gates),
      .ptp_time_i          ('0)
  );

  // Express start given while the preemptable MAC holds a frame. The wait
  // that follows can overrun no sooner than one allowance later.
  if (CheckWait) begin : g_wait_cover
    express_behind_preempt_c :
    cover property (@(posedge clk_i) rst_ni && sel_cmd.emac_start && !mm_stat.pmac_free &&
        mm_stat.preempt_active);
  end

  // A frame that would still be sending at the close, had it started: its
  // head was ready under an open gate with its MAC free, and its wire time at
  // 10 Gb/s (0.8 ns a byte) was longer than the run left
  logic [NumClasses-1:0] unfit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unfit_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        int unsigned wire_bytes;
        wire_bytes = PreambleBytes + FcsBytes + ((32'(head_len_i[c]) < CfgMinFrameBytes) ?
            CfgMinFrameBytes : 32'(head_len_i[c]));
        unfit_q[c] <= head_valid_i[c] && view_open[c] && !endless_i[c] && count_q > 8'd3 &&
            !restarting_i && (preemptable_i[c] ? mm_stat.pmac_free && !hold_i &&
            !mm_stat.pmac_suspended : mm_stat.emac_free) &&
            32'(run_ns_i[c]) * 5 < wire_bytes * 4;
      end
    end
  end

  // A preemptable frame cut for an express frame and still suspended when its
  // gate closes, the frame that would still be sending had it not been cut
  logic [NumClasses-1:0] wire_gates_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_gates_q <= '1;
    end else begin
      wire_gates_q <= wire_gates;
    end
  end

  if (CheckGate) begin : g_gate_cover
    unfit_at_close_c :
    cover property (@(posedge clk_i) rst_ni && |(unfit_q & view_open_q & ~view_open));
    cut_at_close_c :
    cover property (@(posedge clk_i) rst_ni && mm_stat.pmac_suspended &&
        wire_gates_q[mm_stat.pmac_tc] && !wire_gates[mm_stat.pmac_tc]);
  end

endmodule
