// Functional cover points of the top-level suite, bound into tb_top
//
// Every group samples only on its own event, through sample() with the
// values it needs, because Verilator ignores iff in crosses. Hits are read
// from the coverage data, not from get_coverage().
module omp_cover
  import omp_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // State encodings of the units that the groups look into. They follow the
  // order of each unit's own enum and must be changed with it.
  localparam int unsigned MmPhPreamble = 1;
  localparam int unsigned MmSrcExpress = 0;
  localparam int unsigned MmSrcVerify = 2;
  localparam int unsigned MmSrcRespond = 3;
  localparam int unsigned RxKindFirst = 1;
  localparam int unsigned RxKindCont = 2;
  localparam int unsigned WalkFetchSub = 2;
  localparam int unsigned WalkJudgeAsk = 2;
  localparam int unsigned CfgStateBase = 2;
  localparam int unsigned ListsSeqCopyRead = 6;

  // Wire kinds per speed
  localparam int unsigned KindExpress = 0;
  localparam int unsigned KindPreemptSfd = 1;
  localparam int unsigned KindFirstFragment = 2;
  localparam int unsigned KindContinuation = 3;
  localparam int unsigned KindVerify = 4;
  localparam int unsigned KindRespond = 5;

  covergroup cg_speed_kind with function sample (int unsigned speed, int unsigned kind);
    cp_speed: coverpoint speed {
      bins speed_1g = {0};
      bins speed_2g5 = {1};
      bins speed_10g = {2};
    }
    cp_kind: coverpoint kind {
      bins express = {KindExpress};
      bins preempt_sfd = {KindPreemptSfd};
      bins first_fragment = {KindFirstFragment};
      bins continuation = {KindContinuation};
      bins verify = {KindVerify};
      bins respond = {KindRespond};
    }
    x_speed_kind: cross cp_speed, cp_kind;
  endgroup

  // Preemption cuts per addFragSize
  localparam int unsigned CutFirst = 0;
  localparam int unsigned CutLater = 1;
  localparam int unsigned CutLastLegal = 2;

  covergroup cg_preempt_cut with function sample (int unsigned afs, int unsigned position);
    cp_afs: coverpoint afs {
      bins afs0 = {0};
      bins afs1 = {1};
      bins afs2 = {2};
      bins afs3 = {3};
    }
    cp_position: coverpoint position {
      bins first_boundary = {CutFirst};
      bins later_boundary = {CutLater};
      bins last_legal_byte = {CutLastLegal};
    }
    x_afs_position: cross cp_afs, cp_position;
  endgroup

  // Receive errors
  localparam int unsigned RxFcs = 0;
  localparam int unsigned RxMcrc = 1;
  localparam int unsigned RxSmd = 2;
  localparam int unsigned RxShort = 3;
  localparam int unsigned RxOversize = 4;
  localparam int unsigned RxCode = 5;
  localparam int unsigned RxPreamble = 6;
  localparam int unsigned RxRepeatedStart = 7;
  localparam int unsigned RxOrphan = 8;
  localparam int unsigned RxFrameNumber = 9;
  localparam int unsigned RxFragCount = 10;
  localparam int unsigned RxFragCountCode = 11;

  covergroup cg_rx_error with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins fcs = {RxFcs};
      bins mcrc = {RxMcrc};
      bins smd = {RxSmd};
      bins short_fragment = {RxShort};
      bins oversize = {RxOversize};
      bins code = {RxCode};
      bins bad_preamble = {RxPreamble};
      bins repeated_start = {RxRepeatedStart};
      bins orphan = {RxOrphan};
      bins frame_number = {RxFrameNumber};
      bins frag_count = {RxFragCount};
      bins frag_count_code = {RxFragCountCode};
    }
  endgroup

  // Gate list walk
  localparam int unsigned WalkMainEntry = 0;
  localparam int unsigned WalkSubEntry = 1;
  localparam int unsigned WalkRestartMain = 2;
  localparam int unsigned WalkRestartSub = 3;
  localparam int unsigned EdgeNextPass = 0;
  localparam int unsigned EdgeLastPass = 1;
  localparam int unsigned EdgeLastPassListEnd = 2;

  covergroup cg_gcl_depth with function sample (int unsigned depth);
    cp_depth: coverpoint depth {
      bins main_entry = {WalkMainEntry};
      bins sub_entry = {WalkSubEntry};
      bins restart_in_main = {WalkRestartMain};
      bins restart_in_sub = {WalkRestartSub};
    }
  endgroup

  covergroup cg_gcl_repeat with function sample (int unsigned repeats);
    cp_repeat: coverpoint repeats {
      bins once = {1};
      bins several = {[2 : 254]};
      bins most = {255};
    }
  endgroup

  covergroup cg_gcl_pass with function sample (int unsigned pass_edge);
    cp_edge: coverpoint pass_edge {
      bins next_pass = {EdgeNextPass};
      bins last_pass = {EdgeLastPass};
      bins last_pass_list_end = {EdgeLastPassListEnd};
    }
  endgroup

  // Config change and time steps
  localparam int unsigned BaseFuture = 0;
  localparam int unsigned BasePast = 1;
  localparam int unsigned SwitchIdle = 0;
  localparam int unsigned SwitchAtCct = 1;
  localparam int unsigned SwitchExtHead = 2;
  localparam int unsigned SwitchExtQueued = 3;
  localparam int unsigned StepForward = 0;
  localparam int unsigned StepBackward = 1;
  localparam int unsigned StepSmall = 0;
  localparam int unsigned StepRestart = 1;
  localparam int unsigned RestartNewList = 0;
  localparam int unsigned RestartOldList = 1;

  covergroup cg_cc_base with function sample (int unsigned base);
    cp_base: coverpoint base {
      bins base_future = {BaseFuture};
      bins base_past = {BasePast};
    }
  endgroup

  covergroup cg_cc_switch with function sample (int unsigned reason);
    cp_reason: coverpoint reason {
      bins no_list_running = {SwitchIdle};
      bins at_cct = {SwitchAtCct};
      bins extension_at_head = {SwitchExtHead};
      bins extension_queued_start = {SwitchExtQueued};
    }
  endgroup

  covergroup cg_time_step with function sample (int unsigned direction, int unsigned size);
    cp_direction: coverpoint direction {
      bins forward = {StepForward};
      bins backward = {StepBackward};
    }
    cp_size: coverpoint size {
      bins below_threshold = {StepSmall};
      bins restart = {StepRestart};
    }
    x_direction_size: cross cp_direction, cp_size;
  endgroup

  covergroup cg_restart_pending with function sample (int unsigned outcome);
    cp_outcome: coverpoint outcome {
      bins new_list_at_once = {RestartNewList};
      bins old_list_restarted = {RestartOldList};
    }
  endgroup

  // Recovery outcomes
  localparam int unsigned RcvTakeAny = 0;
  localparam int unsigned RcvInOrder = 1;
  localparam int unsigned RcvAhead = 2;
  localparam int unsigned RcvLate = 3;
  localparam int unsigned RcvDuplicate = 4;
  localparam int unsigned RcvRogue = 5;
  localparam int unsigned RcvTaglessPass = 6;
  localparam int unsigned RcvTaglessDiscard = 7;
  localparam int unsigned RcvCommit = 8;
  localparam int unsigned RcvCommitRefused = 9;
  localparam int unsigned RcvTimeout = 10;
  localparam int unsigned RcvSoftwareReset = 11;
  localparam int unsigned RcvWrapInTimeout = 12;

  covergroup cg_recovery with function sample (int unsigned outcome);
    cp_outcome: coverpoint outcome {
      bins take_any = {RcvTakeAny};
      bins in_order = {RcvInOrder};
      bins ahead_with_gap = {RcvAhead};
      bins late_not_seen = {RcvLate};
      bins duplicate = {RcvDuplicate};
      bins rogue = {RcvRogue};
      bins tagless_pass = {RcvTaglessPass};
      bins tagless_discard = {RcvTaglessDiscard};
      bins commit = {RcvCommit};
      bins commit_refused = {RcvCommitRefused};
      bins timeout_reset = {RcvTimeout};
      bins software_reset = {RcvSoftwareReset};
      bins wrap_in_timeout = {RcvWrapInTimeout};
    }
  endgroup

  // Stream gates
  localparam int unsigned SgAdmin = 0;
  localparam int unsigned SgCurrent = 1;
  localparam int unsigned SgPrevious = 2;
  localparam int unsigned SgOpened = 0;
  localparam int unsigned SgClosed = 1;
  localparam int unsigned SgIpvValue = 2;
  localparam int unsigned SgIpvToNull = 3;
  localparam int unsigned SgIpvFromNull = 4;

  covergroup cg_gate_lookup with function sample (int unsigned source, bit open);
    cp_source: coverpoint source {
      bins admin = {SgAdmin};
      bins current = {SgCurrent};
      bins previous = {SgPrevious};
    }
    cp_open: coverpoint open {
      bins closed = {0};
      bins open = {1};
    }
    x_source_open: cross cp_source, cp_open;
  endgroup

  covergroup cg_gate_change with function sample (int unsigned change);
    cp_change: coverpoint change {
      bins opened = {SgOpened};
      bins closed = {SgClosed};
      bins ipv_value = {SgIpvValue};
      bins ipv_to_null = {SgIpvToNull};
      bins ipv_from_null = {SgIpvFromNull};
    }
  endgroup

  // Register accesses that meet a busy table
  localparam int unsigned BusyGclRefused = 0;
  localparam int unsigned BusyGclHeld = 1;
  localparam int unsigned BusyGclWalker = 2;
  localparam int unsigned BusyGclCheck = 3;
  localparam int unsigned BusyGclCopyBack = 4;
  localparam int unsigned BusyGateRam = 5;
  localparam int unsigned BusyFilterCounters = 6;
  localparam int unsigned BusyRecoveryCounters = 7;

  covergroup cg_busy_table with function sample (int unsigned busy);
    cp_busy: coverpoint busy {
      bins gcl_refused = {BusyGclRefused};
      bins gcl_held = {BusyGclHeld};
      bins gcl_walker_read = {BusyGclWalker};
      bins gcl_check = {BusyGclCheck};
      bins gcl_copy_back = {BusyGclCopyBack};
      bins gate_ram = {BusyGateRam};
      bins filter_counters = {BusyFilterCounters};
      bins recovery_counters = {BusyRecoveryCounters};
    }
  endgroup

  cg_speed_kind cov_speed_kind = new;
  cg_preempt_cut cov_preempt_cut = new;
  cg_rx_error cov_rx_error = new;
  cg_gcl_depth cov_gcl_depth = new;
  cg_gcl_repeat cov_gcl_repeat = new;
  cg_gcl_pass cov_gcl_pass = new;
  cg_cc_base cov_cc_base = new;
  cg_cc_switch cov_cc_switch = new;
  cg_time_step cov_time_step = new;
  cg_restart_pending cov_restart_pending = new;
  cg_recovery cov_recovery = new;
  cg_gate_lookup cov_gate_lookup = new;
  cg_gate_change cov_gate_change = new;
  cg_busy_table cov_busy_table = new;

  // Transmit
  logic [2:0] last_phase;

  always @(posedge clk) begin
    int unsigned speed;
    int unsigned position;
    last_phase <= 3'(u_dut.u_mm_tx.phase_q);
    speed = (u_dut.mm_ctrl.speed == Speed1G) ? 0 : (u_dut.mm_ctrl.speed == Speed2G5) ? 1 : 2;
    if (rst_n && u_dut.u_mm_tx.phase_q == MmPhPreamble &&
        last_phase != 3'(MmPhPreamble)) begin
      case (u_dut.u_mm_tx.src_q)
        MmSrcExpress: cov_speed_kind.sample(speed, KindExpress);
        MmSrcVerify:  cov_speed_kind.sample(speed, KindVerify);
        MmSrcRespond: cov_speed_kind.sample(speed, KindRespond);
        default: begin
          if (!u_dut.u_mm_tx.p_smd_q) cov_speed_kind.sample(speed, KindPreemptSfd);
          else if (u_dut.u_mm_tx.p_cont_q) cov_speed_kind.sample(speed, KindContinuation);
          else cov_speed_kind.sample(speed, KindFirstFragment);
        end
      endcase
    end

    if (rst_n && u_dut.u_mm_tx.p_cut_step) begin
      if (u_dut.u_mm_tx.p_sent_q == u_dut.u_mm_tx.u_frag.last_cut_q) position = CutLastLegal;
      else if (u_dut.u_mm_tx.p_frag_bytes_q == u_dut.u_mm_tx.u_frag.min_frag) position = CutFirst;
      else position = CutLater;
      cov_preempt_cut.sample(int'(u_dut.mm_ctrl.add_frag_size), position);
    end
  end

  // Receive errors, with the assembly errors by cause
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.mmrx_evt.fcs_error) cov_rx_error.sample(RxFcs);
      if (u_dut.mmrx_evt.mcrc_error) cov_rx_error.sample(RxMcrc);
      if (u_dut.mmrx_evt.smd_error) cov_rx_error.sample(RxSmd);
      if (u_dut.mmrx_evt.short_fragment) cov_rx_error.sample(RxShort);
      if (u_dut.mmrx_evt.oversize) cov_rx_error.sample(RxOversize);
      if (u_dut.mmrx_evt.code_error) cov_rx_error.sample(RxCode);
      if (u_dut.mmrx_evt.bad_preamble) cov_rx_error.sample(RxPreamble);
      if (u_dut.u_mm_rx.rec.start && u_dut.u_mm_rx.rec.kind == RxKindFirst &&
          u_dut.u_mm_rx.open_q) begin
        cov_rx_error.sample(RxRepeatedStart);
      end
      if (u_dut.u_mm_rx.rec.start && u_dut.u_mm_rx.rec.kind == RxKindCont) begin
        if (!u_dut.u_mm_rx.open_q) cov_rx_error.sample(RxOrphan);
        else if (!u_dut.u_mm_rx.rec.count_valid) cov_rx_error.sample(RxFragCountCode);
        else if (u_dut.u_mm_rx.rec.frame_num != u_dut.u_mm_rx.open_num_q)
          cov_rx_error.sample(RxFrameNumber);
        else if (u_dut.u_mm_rx.rec.frag_count != u_dut.u_mm_rx.expect_q)
          cov_rx_error.sample(RxFragCount);
      end
    end
  end

  // Gate list walk: entries as fetched, calls, pass ends and restarts
  always @(posedge clk) begin
    if (rst_n && u_dut.u_gcl_engine.u_walker.fetch_wait_q && !u_dut.u_gcl_engine.u_walker.walk_clear)
    begin
      if (u_dut.u_gcl_engine.u_walker.fetch_state_q == WalkFetchSub) begin
        cov_gcl_depth.sample(WalkSubEntry);
        if (u_dut.u_gcl_engine.u_walker.sub_last) begin
          if (!u_dut.u_gcl_engine.u_walker.pass_last) cov_gcl_pass.sample(EdgeNextPass);
          else if (u_dut.u_gcl_engine.u_walker.main_last) cov_gcl_pass.sample(EdgeLastPassListEnd);
          else cov_gcl_pass.sample(EdgeLastPass);
        end
      end else if (u_dut.u_gcl_engine.u_walker.rd_op_i == OpCallSubList) begin
        cov_gcl_repeat.sample(int'(u_dut.u_gcl_engine.u_walker.rd_repeat_i));
      end else begin
        cov_gcl_depth.sample(WalkMainEntry);
      end
    end
    if (rst_n && u_dut.u_gcl_engine.u_walker.ff_done) begin
      cov_gcl_depth.sample(u_dut.u_gcl_engine.u_walker.ff_in_sub ? WalkRestartSub : WalkRestartMain);
    end
  end

  // Config change: base against the reference, how the walker switched,
  // and a time step while a change is pending
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_gcl_engine.u_control.state_q == CfgStateBase &&
          u_dut.u_gcl_engine.u_control.base_cmp_ok_q) begin
        cov_cc_base.sample(u_dut.u_gcl_engine.u_control.base_not_past ? BaseFuture : BasePast);
      end
      if (u_dut.u_gcl_engine.u_walker.switch_now) begin
        if (!u_dut.u_gcl_engine.u_walker.running_q) cov_cc_switch.sample(SwitchIdle);
        else if (u_dut.u_gcl_engine.u_walker.judge_q == WalkJudgeAsk)
          cov_cc_switch.sample(SwitchExtQueued);
        else if (u_dut.u_gcl_engine.u_walker.head_covered) cov_cc_switch.sample(SwitchExtHead);
        else cov_cc_switch.sample(SwitchAtCct);
      end
      if (u_dut.u_gcl_engine.u_control.rs_take_new) cov_restart_pending.sample(RestartNewList);
      if (u_dut.u_gcl_engine.u_control.rs_take_old) cov_restart_pending.sample(RestartOldList);
    end
  end

  // Time steps, judged on the PTP samples as the step detector does
  longint last_ns;
  bit last_seen;

  always @(posedge clk) begin
    longint now_ns;
    longint diff;
    longint threshold;
    now_ns = longint'(u_dut.ptp_time_i.sec) * NsPerSecond + longint'(u_dut.ptp_time_i.ns);
    diff = now_ns - last_ns;
    threshold = longint'(u_dut.gcl_ctrl.step_threshold);
    if (rst_n && last_seen) begin
      if (diff > 2 + threshold) cov_time_step.sample(StepForward, StepRestart);
      else if (diff < 1 - threshold) cov_time_step.sample(StepBackward, StepRestart);
      else if (diff > 2) cov_time_step.sample(StepForward, StepSmall);
      else if (diff < 1) cov_time_step.sample(StepBackward, StepSmall);
    end
    last_ns <= now_ns;
    last_seen <= rst_n;
  end

  // Recovery, at the compute stage
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_ing_cls.u_frer.u_vector.decide_i) begin
        if (!u_dut.u_ing_cls.u_frer.u_vector.seq_valid_i) begin
          cov_recovery.sample(u_dut.u_ing_cls.u_frer.u_vector.pass_o ? RcvTaglessPass :
                              RcvTaglessDiscard);
        end else if (u_dut.u_ing_cls.u_frer.u_vector.take_any_i) begin
          cov_recovery.sample(RcvTakeAny);
        end else if (u_dut.u_ing_cls.u_frer.u_vector.rogue) begin
          cov_recovery.sample(RcvRogue);
        end else if (u_dut.u_ing_cls.u_frer.u_vector.ahead) begin
          cov_recovery.sample(u_dut.u_ing_cls.u_frer.u_vector.distance_i == 1 ? RcvInOrder :
                              RcvAhead);
        end else begin
          cov_recovery.sample(u_dut.u_ing_cls.u_frer.u_vector.seen ? RcvDuplicate : RcvLate);
        end
      end
      if (u_dut.u_ing_cls.u_frer.u_vector.commit_i) begin
        cov_recovery.sample(u_dut.u_ing_cls.u_frer.u_vector.pass_o ? RcvCommit : RcvCommitRefused);
        // A pass across the sequence wrap while the reset timer runs
        if (u_dut.u_ing_cls.u_frer.u_vector.pass_o && u_dut.u_ing_cls.u_frer.u_vector.seq_valid_i &&
            u_dut.u_ing_cls.u_frer.u_vector.timer_on && u_dut.u_ing_cls.u_frer.u_vector.ahead &&
            u_dut.u_ing_cls.u_frer.u_vector.seq_i < u_dut.u_ing_cls.u_frer.u_vector.recov_seq_num_i)
          cov_recovery.sample(RcvWrapInTimeout);
      end
      if (u_dut.u_ing_cls.u_frer.u_vector.sweep_i && u_dut.u_ing_cls.u_frer.u_vector.timer_on &&
          u_dut.u_ing_cls.u_frer.u_vector.expire) begin
        cov_recovery.sample(RcvTimeout);
      end
      if (u_dut.u_ing_cls.u_frer.u_vector.reset_i) cov_recovery.sample(RcvSoftwareReset);
    end
  end

  // Stream gates: lookups by the state they answer, and changes of state
  localparam int unsigned NumStreamGates = 16;

  logic [NumStreamGates-1:0] gate_seen;
  logic [NumStreamGates-1:0][4:0] gate_last;

  always @(posedge clk) begin
    logic [4:0] now;
    if (rst_n && u_dut.u_ing_cls.u_gate.la_valid_q) begin
      cov_gate_lookup.sample(!u_dut.u_ing_cls.u_gate.la_listed_q ? SgAdmin :
                             (u_dut.u_ing_cls.u_gate.la_sec_gt_q ||
                              (u_dut.u_ing_cls.u_gate.la_sec_eq_q &&
                               u_dut.u_ing_cls.u_gate.la_ns_ge_q)) ? SgCurrent : SgPrevious,
                             u_dut.u_ing_cls.u_gate.answer_open);
    end
    for (int g = 0; g < NumStreamGates; g++) begin
      now = u_dut.u_ing_cls.u_gate.inst[g].cur;
      if (rst_n && gate_seen[g] && now != gate_last[g]) begin
        if (now[4] && !gate_last[g][4]) cov_gate_change.sample(SgOpened);
        if (!now[4] && gate_last[g][4]) cov_gate_change.sample(SgClosed);
        if (now[3] && gate_last[g][3] && now[2:0] != gate_last[g][2:0])
          cov_gate_change.sample(SgIpvValue);
        if (!now[3] && gate_last[g][3]) cov_gate_change.sample(SgIpvToNull);
        if (now[3] && !gate_last[g][3]) cov_gate_change.sample(SgIpvFromNull);
      end
      gate_last[g] <= now;
      gate_seen[g] <= rst_n;
    end
  end

  // Table accesses that wait or are refused
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_gcl_engine.u_lists.tbl_skip && u_dut.u_gcl_engine.u_lists.tbl_refused)
        cov_busy_table.sample(BusyGclRefused);
      if (u_dut.u_gcl_engine.u_lists.withdraw_o) cov_busy_table.sample(BusyGclHeld);
      if (u_dut.u_gcl_engine.u_lists.tbl_want && u_dut.u_gcl_engine.u_lists.rd_req_i)
        cov_busy_table.sample(BusyGclWalker);
      if (u_dut.u_gcl_engine.u_lists.tbl_open && u_dut.u_gcl_engine.u_lists.seq_state_q != 0) begin
        cov_busy_table.sample(u_dut.u_gcl_engine.u_lists.seq_state_q >= ListsSeqCopyRead ?
                              BusyGclCopyBack : BusyGclCheck);
      end
      if (u_dut.u_ing_cls.u_gate.tbl_ram_req && u_dut.u_ing_cls.u_gate.upd_req)
        cov_busy_table.sample(BusyGateRam);
      if (u_dut.u_ing_cls.u_filter.u_counters.reg_valid_i &&
          !u_dut.u_ing_cls.u_filter.u_counters.reg_busy_q &&
          u_dut.u_ing_cls.u_filter.u_counters.write_back)
        cov_busy_table.sample(BusyFilterCounters);
      if (u_dut.u_ing_cls.u_frer.u_count.u_bank.reg_valid_i &&
          !u_dut.u_ing_cls.u_frer.u_count.u_bank.reg_busy_q &&
          u_dut.u_ing_cls.u_frer.u_count.u_bank.write_back)
        cov_busy_table.sample(BusyRecoveryCounters);
    end
  end

endmodule

bind tb_top omp_cover u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
