// Config change control of the gate list engine
//
// A ConfigChange snapshots the admin registers and the request time, has the
// admin bank checked, and finds ConfigChangeTime, either the admin base time
// or an answer of the config change calculator. The change is then pending in
// the walker until it reaches CCT, and takes effect when the scheduler applies
// the first event of the new list, which swaps the banks. A time step flushes
// the scheduler and restarts the walker on the list in force at the new time,
// from the cycle start at or before it that the calculator returns, or stops
// the list when the calculator answers with an error. A write to the admin
// bank withdraws a pending change until the walker has switched to it, and
// while no list runs also afterwards, as long as CCT is far enough ahead that
// the walker can simply be flushed and stopped.
module omp_gcl_control
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    localparam int unsigned SubCount = CFG.sub_list_count
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  omp_gcl_ctrl_t                       ctrl_i,
    input  omp_time_t                           ptp_time_i,
    output logic                                check_start_o,
    output logic          [           9:0]      check_list_len_o,
    output logic          [  SubCount-1:0][5:0] check_sub_len_o,
    output logic                                admin_hold_o,
    output logic                                admin_lock_o,
    input  logic                                withdraw_i,
    input  logic                                check_done_i,
    input  logic                                check_ok_i,
    input  logic                                busy_i,
    output logic                                swap_o,
    output omp_cc_req_t                         cc_req_o,
    input  omp_cc_rsp_t                         cc_rsp_i,
    output logic                                pend_valid_o,
    output omp_time_t                           pend_cct_o,
    output logic          [          31:0]      pend_cycle_o,
    output logic          [           9:0]      pend_list_len_o,
    output logic          [  SubCount-1:0][5:0] pend_sub_len_o,
    input  logic                                switch_i,
    input  logic                                cct_applied_i,
    output logic                                cap_valid_o,
    output logic                                cap_first_o,
    output omp_time_t                           cap_time_o,
    output logic                                running_o,
    input  logic          [NumClasses-1:0]      oper_gates_i,
    output omp_gcl_info_t                       info_o,
    output logic                                config_error_o,
    output logic                                config_changed_o,
    input  logic                                step_i,
    input  logic                                walker_running_i,
    input  logic                                oper_bank_i,
    input  logic                                judged_i,
    input  logic                                resumed_i,
    input  logic                                applied_i,
    output omp_time_t                           pend_limit_o,
    output logic                                flush_o,
    output logic                                restart_o,
    output logic                                restart_run_o,
    output logic                                restart_new_o,
    output logic                                restart_hold_o,
    output omp_time_t                           restart_start_o,
    output logic          [          31:0]      restart_target_o,
    output logic                                restart_bank_o,
    output logic          [           9:0]      restart_list_len_o,
    output logic          [  SubCount-1:0][5:0] restart_sub_len_o,
    output logic          [          31:0]      restart_cycle_o,
    output logic                                restarting_o,
    output logic                                restarting_next_o,
    output logic                                restarted_o
);

  localparam int unsigned RefStages = 3;

  typedef enum logic [3:0] {
    CfgIdle,
    CfgCheck,
    CfgBase,
    CfgCalc,
    CfgLimit,
    CfgPending,
    CfgReached,
    CfgFlush,
    CfgStop
  } cfg_state_e;

  typedef enum logic [3:0] {
    RsIdle,
    RsFlush,
    RsWait,
    RsRef,
    RsCompare,
    RsDecide,
    RsCalc,
    RsOffset,
    RsTarget,
    RsLoad,
    RsFast,
    RsSettle,
    RsStop
  } restart_state_e;

  restart_state_e rs_state_q;

  cfg_state_e state_q;
  logic deferred_q;
  logic can_start, start;
  logic early_fail_q;

  // Snapshot of the admin values at the request
  logic [9:0] snap_list_len_q;
  logic [SubCount-1:0][5:0] snap_sub_len_q;
  omp_time_t snap_base_q;
  logic [31:0] snap_cycle_q;
  logic [31:0] snap_ext_q;
  omp_time_t cct_q;

  // Extension limit and restart
  logic limit_done;
  logic rs_take_new;
  logic rs_take_old;
  logic rs_refused;
  omp_time_t rs_base_q;
  omp_time_t rs_ref_q;
  logic [31:0] rs_cycle_q;

  // A request waits while the copy-back runs, while a check or a calculation
  // is under way, and once the walker has reached the pending CCT. It also
  // waits while the walker judges the pending change, because a cut the
  // scheduler has begun must end in the switch.
  logic change_open;
  logic withdraw;
  logic drop;
  logic drop_far_q;

  assign change_open = (state_q == CfgPending) && judged_i && !switch_i;
  assign can_start = !busy_i && (rs_state_q == RsIdle) && !step_i &&
      ((state_q == CfgIdle) || change_open);
  assign start = can_start && (ctrl_i.config_change || deferred_q);

  // Reference time, request plus the margin
  logic ref_valid;
  omp_time_t ref_time;
  logic [RefStages-1:0] ref_tag_q;
  logic ref_ok_q;
  omp_time_t ref_q;

  omp_time_add u_ref_add (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (start),
      .time_i    (ptp_time_i),
      .interval_i(ConfigChangeMarginNs),
      .valid_o   (ref_valid),
      .time_o    (ref_time)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_tag_q <= '0;
      ref_ok_q  <= 1'b0;
      ref_q     <= '0;
    end else if (start) begin
      ref_tag_q <= '0;
      ref_tag_q[0] <= 1'b1;
      ref_ok_q <= 1'b0;
    end else begin
      ref_tag_q <= {ref_tag_q[RefStages-2:0], 1'b0};
      if (ref_valid && ref_tag_q[RefStages-1]) begin
        ref_q <= ref_time;
        ref_ok_q <= 1'b1;
      end
    end
  end

  // Base against the reference, seconds and nanoseconds joined a cycle later
  logic base_sec_gt_q, base_sec_eq_q, base_ns_ge_q, base_cmp_ok_q;
  logic base_not_past;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_cmp_ok_q <= 1'b0;
    end else begin
      base_cmp_ok_q <= ref_ok_q && !start;
    end
  end

  always_ff @(posedge clk_i) begin
    base_sec_gt_q <= snap_base_q.sec > ref_q.sec;
    base_sec_eq_q <= snap_base_q.sec == ref_q.sec;
    base_ns_ge_q  <= snap_base_q.ns >= ref_q.ns;
  end

  assign base_not_past = base_sec_gt_q || (base_sec_eq_q && base_ns_ge_q);

  // Withdrawal by an admin bank write. Before the switch the old list has not
  // been touched and simply runs on. After it, with no list running, the
  // walker holds only the new list and is flushed and stopped.
  assign withdraw = withdraw_i && change_open && (rs_state_q == RsIdle) && !step_i;
  assign drop = withdraw_i && (state_q == CfgReached) && !running_o && drop_far_q &&
      !cct_applied_i && (rs_state_q == RsIdle) && !step_i;

  // Change sequence
  logic refuse;

  always_comb begin
    refuse = 1'b0;
    case (state_q)
      CfgCheck: refuse = check_done_i && (!check_ok_i || early_fail_q);
      CfgCalc:  refuse = cc_rsp_i.ready && cc_rsp_i.error;
      default:  ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CfgIdle;
      deferred_q <= 1'b0;
      early_fail_q <= 1'b0;
      snap_list_len_q <= '0;
      snap_sub_len_q <= '0;
      snap_base_q <= '0;
      snap_cycle_q <= '0;
      snap_ext_q <= '0;
      cct_q <= '0;
      running_o <= 1'b0;
      config_error_o <= 1'b0;
      config_changed_o <= 1'b0;
    end else begin
      config_error_o   <= refuse || rs_refused;
      config_changed_o <= 1'b0;

      if (start) begin
        deferred_q <= 1'b0;
      end else if (ctrl_i.config_change) begin
        deferred_q <= 1'b1;
      end

      if (start) begin
        snap_list_len_q <= ctrl_i.admin_list_len;
        snap_sub_len_q <= ctrl_i.admin_sub_len;
        snap_base_q <= ctrl_i.admin_base_time;
        snap_cycle_q <= ctrl_i.admin_cycle_time;
        snap_ext_q <= ctrl_i.admin_cycle_ext;
        early_fail_q <= (ctrl_i.admin_cycle_time < MinIntervalNs) ||
            (ctrl_i.admin_base_time.ns >= NsPerSecond);
        state_q <= CfgCheck;
      end else begin
        case (state_q)
          CfgCheck: begin
            if (check_done_i) begin
              state_q <= refuse ? CfgIdle : CfgBase;
            end
          end
          CfgBase: begin
            if (base_cmp_ok_q) begin
              if (base_not_past) begin
                cct_q   <= snap_base_q;
                state_q <= CfgLimit;
              end else begin
                state_q <= CfgCalc;
              end
            end
          end
          CfgCalc: begin
            if (cc_rsp_i.ready) begin
              if (!cc_rsp_i.error) begin
                cct_q <= cc_rsp_i.cct;
              end
              state_q <= cc_rsp_i.error ? CfgIdle : CfgLimit;
            end
          end
          CfgLimit: begin
            if (limit_done) begin
              state_q <= CfgPending;
            end
          end
          CfgPending: begin
            if (switch_i || rs_take_new) begin
              state_q <= CfgReached;
            end else if (withdraw) begin
              state_q <= CfgIdle;
            end
          end
          CfgReached: begin
            if (cct_applied_i) begin
              running_o <= 1'b1;
              config_changed_o <= 1'b1;
              state_q <= CfgIdle;
            end else if (rs_refused) begin
              config_changed_o <= 1'b1;
              state_q <= CfgIdle;
            end else if (rs_take_old) begin
              state_q <= CfgPending;
            end else if (drop) begin
              state_q <= CfgFlush;
            end
          end
          CfgFlush: state_q <= CfgStop;
          CfgStop:  state_q <= CfgIdle;
          default:  state_q <= CfgIdle;
        endcase
      end

      // A restart without a cycle start stops the list
      if (rs_refused) begin
        running_o <= 1'b0;
      end
    end
  end

  assign check_start_o = start;
  assign check_list_len_o = ctrl_i.admin_list_len;
  assign check_sub_len_o = ctrl_i.admin_sub_len;

  // Admin bank writes wait while a change is checked or can still be
  // withdrawn, and are refused once the walker runs the new list
  logic admin_hold;

  assign admin_hold = (state_q == CfgCheck) || (state_q == CfgBase) || (state_q == CfgCalc) ||
      (state_q == CfgLimit) || (state_q == CfgPending) || (state_q == CfgFlush) ||
      (state_q == CfgStop) || ((state_q == CfgReached) && !running_o && drop_far_q);
  assign admin_hold_o = admin_hold;
  assign admin_lock_o = (state_q == CfgReached) && !admin_hold;
  assign swap_o = (state_q == CfgReached) && (cct_applied_i || rs_refused);

  // The calculator serves a restart only while no change needs it
  always_comb begin
    if (rs_state_q == RsCalc) begin
      cc_req_o.valid = 1'b1;
      cc_req_o.restart = 1'b1;
      cc_req_o.base = rs_base_q;
      cc_req_o.cycle = rs_cycle_q;
      cc_req_o.ref_time = rs_ref_q;
    end else begin
      cc_req_o.valid = state_q == CfgCalc;
      cc_req_o.restart = 1'b0;
      cc_req_o.base = snap_base_q;
      cc_req_o.cycle = snap_cycle_q;
      cc_req_o.ref_time = ref_q;
    end
  end

  assign pend_valid_o = state_q == CfgPending;
  assign pend_cct_o = cct_q;
  assign pend_cycle_o = snap_cycle_q;
  assign pend_list_len_o = snap_list_len_q;
  assign pend_sub_len_o = snap_sub_len_q;

  // The cap stays on until the walker has judged the change against the
  // queue, because a cut can still shorten what the queue shows.
  assign cap_valid_o = ref_ok_q && ((state_q == CfgCheck) || (state_q == CfgBase) ||
      (state_q == CfgCalc) || (state_q == CfgLimit) || ((state_q == CfgPending) && !judged_i));

  // First list cap. With no list running the admin states have no close in
  // the queue, so their open time runs to CCT once it is known and to the
  // reference before. A CCT four seconds or more ahead is left out, because
  // the compact times of the scheduler cannot reach it and no frame can.
  localparam logic [47:0] NearSeconds = 48'd3;

  logic change_known;
  logic first_cap;
  logic [47:0] near_sec_q;
  logic cct_near_q;

  assign change_known = (state_q == CfgPending) || (state_q == CfgReached);
  assign first_cap = ref_ok_q && !running_o &&
      ((state_q == CfgCheck) || (state_q == CfgBase) || (state_q == CfgCalc) ||
      (state_q == CfgLimit) || (change_known && cct_near_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_sec_q <= '0;
      cct_near_q <= 1'b0;
    end else begin
      near_sec_q <= ptp_time_i.sec + NearSeconds;
      cct_near_q <= cct_q.sec <= near_sec_q;
    end
  end

  assign cap_first_o = first_cap;
  assign cap_time_o  = (change_known && !running_o) ? cct_q : ref_q;

  // CCT far enough ahead for a drop: the new list's first event cannot be in
  // the scheduler yet. The sum lags the time by five cycles, which the
  // margin covers many times over.
  localparam logic [31:0] DropMarginNs = 32'd4096;

  logic drop_add_valid;
  omp_time_t drop_time;
  logic drop_sec_lt_q, drop_sec_eq_q, drop_ns_lt_q, drop_cmp_ok_q;

  omp_time_add u_drop_add (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (1'b1),
      .time_i    (ptp_time_i),
      .interval_i(DropMarginNs),
      .valid_o   (drop_add_valid),
      .time_o    (drop_time)
  );

  always_ff @(posedge clk_i) begin
    drop_sec_lt_q <= drop_time.sec < cct_q.sec;
    drop_sec_eq_q <= drop_time.sec == cct_q.sec;
    drop_ns_lt_q  <= drop_time.ns < cct_q.ns;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_cmp_ok_q <= 1'b0;
      drop_far_q <= 1'b0;
    end else begin
      drop_cmp_ok_q <= drop_add_valid && (state_q == CfgReached);
      drop_far_q <= drop_cmp_ok_q && (state_q == CfgReached) &&
          (drop_sec_lt_q || (drop_sec_eq_q && drop_ns_lt_q));
    end
  end

  // Extension limit. A cycle start at or after CCT less OperCycleTimeExtension
  // is covered by the extension. We subtract by adding 4 or 5 s less the
  // extension to CCT less 4 or 5 s, which the normalizing adder can take.
  // The seconds wrap when CCT is less than the extension, which shows as a
  // limit later than CCT, and the limit is then zero.
  localparam logic [31:0] FourSeconds = 32'd4_000_000_000;
  localparam logic [32:0] FiveSeconds = 33'd5_000_000_000;

  logic ext_long;
  logic [1:0] limit_step_q;
  omp_time_t limit_base_q;
  logic [31:0] limit_interval_q;
  logic limit_add_valid;
  omp_time_t limit_add_time;
  omp_time_t limit_q;

  assign ext_long   = info_o.oper_cycle_ext > FourSeconds;
  assign limit_done = (state_q == CfgLimit) && (limit_step_q == 2'd2) && limit_add_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_step_q <= '0;
      limit_base_q <= '0;
      limit_interval_q <= '0;
      limit_q <= '0;
    end else if (state_q != CfgLimit) begin
      limit_step_q <= '0;
    end else begin
      case (limit_step_q)
        2'd0: begin
          limit_base_q.sec <= cct_q.sec - (ext_long ? 48'd5 : 48'd4);
          limit_base_q.ns <= cct_q.ns;
          limit_interval_q <= ext_long ? 32'(FiveSeconds - {1'b0, info_o.oper_cycle_ext}) :
              FourSeconds - info_o.oper_cycle_ext;
          limit_step_q <= 2'd1;
        end
        2'd1: limit_step_q <= 2'd2;
        default: begin
          if (limit_done) begin
            limit_q <= (limit_add_time.sec > cct_q.sec) ? '0 : limit_add_time;
          end
        end
      endcase
    end
  end

  omp_time_add u_limit_add (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   ((state_q == CfgLimit) && (limit_step_q == 2'd1)),
      .time_i    (limit_base_q),
      .interval_i(limit_interval_q),
      .valid_o   (limit_add_valid),
      .time_o    (limit_add_time)
  );

  assign pend_limit_o = limit_q;

  // Restart after a time step. The reference is the new time plus the
  // lookahead of the apply stage. A change still being checked or computed
  // finishes first, and no new one starts until the restart ends. The
  // restarted pulse marks the flush, which is when selection abandons a
  // suspended preemptable frame.
  localparam int unsigned PsPerNs = 1000;
  localparam int unsigned RestartLeadNs =
      ((GclApplyDepth + TxDecisionToWire) * CFG.clock_period_ps) / PsPerNs;
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned MaxSecondsApart = 5;

  logic rs_again_q;
  logic rs_new_q;
  logic rs_hold_q;
  logic rs_bank_q;
  logic [9:0] rs_list_len_q;
  logic [SubCount-1:0][5:0] rs_sub_len_q;
  omp_time_t rs_start_q;
  logic [31:0] rs_target_q;
  logic [3:0] rs_count_q;
  logic rs_applied_q;
  logic [31:0] lead_q;
  logic rs_ref_valid;
  omp_time_t rs_ref_time;
  logic rs_sec_gt_q, rs_sec_eq_q, rs_ns_ge_q;
  logic rs_lim_sec_gt_q, rs_lim_sec_eq_q, rs_lim_ns_ge_q;
  logic rs_pending;
  logic rs_past_cct;
  logic rs_stop;
  logic change_busy;
  logic [32:0] rs_ns_diff_q;
  logic [2:0] rs_sec_diff_q;
  logic [31:0] rs_offset;
  logic [34:0] rs_sec_ns;

  assign change_busy = (state_q == CfgCheck) || (state_q == CfgBase) || (state_q == CfgCalc) ||
      (state_q == CfgLimit);
  assign rs_pending = (state_q == CfgPending) || (state_q == CfgReached);
  assign rs_past_cct = rs_sec_gt_q || (rs_sec_eq_q && rs_ns_ge_q);
  assign rs_take_new = (rs_state_q == RsDecide) && rs_pending && rs_past_cct;
  assign rs_take_old = (rs_state_q == RsDecide) && !(rs_pending && rs_past_cct);

  // A calculator error stops the restarted list. An error that comes after a
  // further step belongs to the old reference and is dropped, because the
  // restart of that step decides again.
  assign rs_refused = (rs_state_q == RsCalc) && cc_rsp_i.ready && cc_rsp_i.error &&
      !rs_again_q && !step_i;
  assign rs_stop = (rs_take_old && !running_o && !step_i) || rs_refused;

  always_comb begin
    case (rs_sec_diff_q)
      3'd0: rs_sec_ns = '0;
      3'd1: rs_sec_ns = 35'(NsPerSecond);
      3'd2: rs_sec_ns = 35'(2 * longint'(NsPerSecond));
      3'd3: rs_sec_ns = 35'(3 * longint'(NsPerSecond));
      3'd4: rs_sec_ns = 35'(4 * longint'(NsPerSecond));
      default: rs_sec_ns = 35'(MaxSecondsApart * longint'(NsPerSecond));
    endcase
  end

  assign rs_offset = 32'(rs_sec_ns + {{2{rs_ns_diff_q[32]}}, rs_ns_diff_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
    end else begin
      lead_q <= 32'(ctrl_i.egress_latency) + RestartLeadNs;
    end
  end

  omp_time_add u_rs_ref (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   ((rs_state_q == RsWait) && !change_busy && !step_i),
      .time_i    (ptp_time_i),
      .interval_i(lead_q),
      .valid_o   (rs_ref_valid),
      .time_o    (rs_ref_time)
  );

  always_ff @(posedge clk_i) begin
    rs_sec_gt_q <= rs_ref_q.sec > cct_q.sec;
    rs_sec_eq_q <= rs_ref_q.sec == cct_q.sec;
    rs_ns_ge_q <= rs_ref_q.ns >= cct_q.ns;
    rs_lim_sec_gt_q <= rs_start_q.sec > limit_q.sec;
    rs_lim_sec_eq_q <= rs_start_q.sec == limit_q.sec;
    rs_lim_ns_ge_q <= rs_start_q.ns >= limit_q.ns;
    rs_ns_diff_q <= {1'b0, rs_ref_q.ns} - {1'b0, rs_start_q.ns};
    rs_sec_diff_q <= rs_ref_q.sec[2:0] - rs_start_q.sec[2:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_state_q <= RsIdle;
      rs_again_q <= 1'b0;
      rs_new_q <= 1'b0;
      rs_hold_q <= 1'b0;
      rs_bank_q <= 1'b0;
      rs_list_len_q <= '0;
      rs_sub_len_q <= '0;
      rs_base_q <= '0;
      rs_cycle_q <= '0;
      rs_ref_q <= '0;
      rs_start_q <= '0;
      rs_target_q <= '0;
      rs_count_q <= '0;
      rs_applied_q <= 1'b0;
      restarted_o <= 1'b0;
    end else begin
      restarted_o <= rs_state_q == RsFlush;
      if (applied_i) begin
        rs_applied_q <= 1'b1;
      end
      case (rs_state_q)
        RsIdle: begin
          if (step_i && walker_running_i) begin
            rs_state_q <= RsFlush;
          end
        end
        RsFlush:   rs_state_q <= RsWait;
        RsWait: begin
          if (step_i) begin
            rs_state_q <= RsFlush;
          end else if (!change_busy) begin
            rs_count_q <= '0;
            rs_state_q <= RsRef;
          end
        end
        RsRef: begin
          if (step_i) begin
            rs_state_q <= RsFlush;
          end else if (rs_ref_valid && (rs_count_q == 4'd2)) begin
            rs_ref_q   <= rs_ref_time;
            rs_state_q <= RsCompare;
          end else begin
            rs_count_q <= rs_count_q + 1'b1;
          end
        end
        RsCompare: rs_state_q <= step_i ? RsFlush : RsDecide;
        RsDecide: begin
          rs_new_q <= rs_take_new;
          if (step_i) begin
            rs_state_q <= RsFlush;
          end else if (rs_take_new) begin
            rs_base_q <= snap_base_q;
            rs_cycle_q <= snap_cycle_q;
            rs_bank_q <= ~oper_bank_i;
            rs_list_len_q <= snap_list_len_q;
            rs_sub_len_q <= snap_sub_len_q;
            rs_state_q <= RsCalc;
          end else if (running_o) begin
            rs_base_q <= info_o.oper_base_time;
            rs_cycle_q <= info_o.oper_cycle_time;
            rs_bank_q <= oper_bank_i;
            rs_list_len_q <= info_o.oper_list_len;
            rs_sub_len_q <= info_o.oper_sub_len;
            rs_state_q <= RsCalc;
          end else begin
            rs_state_q <= RsIdle;
          end
        end
        RsCalc: begin
          if (step_i) begin
            rs_again_q <= 1'b1;
          end
          if (cc_rsp_i.ready) begin
            rs_again_q <= 1'b0;
            rs_start_q <= cc_rsp_i.cct;
            if (rs_again_q || step_i) begin
              rs_state_q <= RsFlush;
            end else if (cc_rsp_i.error) begin
              rs_count_q <= '0;
              rs_state_q <= RsStop;
            end else begin
              rs_state_q <= RsOffset;
            end
          end
        end
        RsOffset:  rs_state_q <= step_i ? RsFlush : RsTarget;
        RsTarget: begin
          rs_hold_q <= !rs_new_q && (state_q == CfgPending) &&
              (rs_lim_sec_gt_q || (rs_lim_sec_eq_q && rs_lim_ns_ge_q));
          if (!rs_new_q && (state_q == CfgPending) &&
              (rs_lim_sec_gt_q || (rs_lim_sec_eq_q && rs_lim_ns_ge_q))) begin
            rs_target_q <= rs_cycle_q - 1'b1;
          end else begin
            rs_target_q <= rs_offset;
          end
          rs_state_q <= step_i ? RsFlush : RsLoad;
        end
        RsLoad: begin
          rs_applied_q <= 1'b0;
          rs_state_q   <= step_i ? RsFlush : RsFast;
        end
        RsFast: begin
          if (step_i) begin
            rs_state_q <= RsFlush;
          end else if (resumed_i) begin
            rs_count_q <= '0;
            rs_state_q <= RsSettle;
          end
        end
        RsSettle: begin
          if (step_i) begin
            rs_state_q <= RsFlush;
          end else if (rs_applied_q || applied_i) begin
            rs_count_q <= rs_count_q + 1'b1;
            if (rs_count_q == 4'(SettleCycles - 1)) begin
              rs_state_q <= RsIdle;
            end
          end
        end

        // RESTARTING stays up until the stopped list's admin states have
        // reached the wire, so software that waits for it reads them in
        // OPER_GATE_STATES. A step here acts as one in RsIdle.
        RsStop: begin
          rs_count_q <= rs_count_q + 1'b1;
          if (step_i && walker_running_i) begin
            rs_state_q <= RsFlush;
          end else if (rs_count_q == 4'(SettleCycles - 1)) begin
            rs_state_q <= RsIdle;
          end
        end
        default:   rs_state_q <= RsIdle;
      endcase
    end
  end

  assign flush_o = (rs_state_q == RsFlush) || (state_q == CfgFlush);
  assign restart_o = (rs_state_q == RsLoad) || rs_stop || (state_q == CfgStop);
  assign restart_run_o = rs_state_q == RsLoad;
  assign restart_new_o = rs_new_q;
  assign restart_hold_o = rs_hold_q;
  assign restart_start_o = rs_start_q;
  assign restart_target_o = rs_target_q;
  assign restart_bank_o = (state_q == CfgStop) ? oper_bank_i : rs_bank_q;
  assign restart_list_len_o = rs_list_len_q;
  assign restart_sub_len_o = rs_sub_len_q;
  assign restart_cycle_o = rs_cycle_q;
  assign restarting_o = rs_state_q != RsIdle;

  // Restart state of the next cycle, for the scheduler to clear its open
  // times in the same edge as RESTARTING rises. It repeats the transitions
  // into RsIdle above, and rs_next_a checks that the two agree.
  logic rs_idle_next;

  always_comb begin
    case (rs_state_q)
      RsIdle: rs_idle_next = !(step_i && walker_running_i);
      RsDecide: rs_idle_next = !step_i && !rs_take_new && !running_o;
      RsCalc: rs_idle_next = 1'b0;
      RsStop: rs_idle_next = !(step_i && walker_running_i) && (rs_count_q == 4'(SettleCycles - 1));
      RsSettle: begin
        rs_idle_next = !step_i && (rs_applied_q || applied_i) &&
            (rs_count_q == 4'(SettleCycles - 1));
      end
      RsFlush, RsWait, RsRef, RsCompare, RsOffset, RsTarget, RsLoad, RsFast: rs_idle_next = 1'b0;
      default: rs_idle_next = 1'b1;
    endcase
  end

  assign restarting_next_o = !rs_idle_next;

  // Operational values, taken over at the swap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_o.oper_list_len <= '0;
      info_o.oper_sub_len <= '0;
      info_o.oper_base_time <= '0;
      info_o.oper_cycle_time <= '0;
      info_o.oper_cycle_ext <= '0;
    end else if (swap_o) begin
      info_o.oper_list_len <= snap_list_len_q;
      info_o.oper_sub_len <= snap_sub_len_q;
      info_o.oper_base_time <= snap_base_q;
      info_o.oper_cycle_time <= snap_cycle_q;
      info_o.oper_cycle_ext <= snap_ext_q;
    end
  end

  assign info_o.oper_gate_states = oper_gates_i;
  assign info_o.config_pending = (state_q == CfgBase) || (state_q == CfgCalc) ||
      (state_q == CfgLimit) || (state_q == CfgPending) || (state_q == CfgReached);
  assign info_o.config_change_time = cct_q;
  assign info_o.busy = busy_i;
  assign info_o.restarting = restarting_o;

  // Fields of the control struct used by the scheduler, the walker and the
  // step detector
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.gate_enable, ctrl_i.admin_gate_states, ctrl_i.step_threshold};

`ifndef SYNTHESIS
  cc_req_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cc_req_o.valid && !cc_rsp_i.ready |=> cc_req_o.valid && $stable(
      cc_req_o
  ));
  cc_rsp_only_when_asked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cc_rsp_i.ready |-> cc_req_o.valid);
  switch_only_when_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) switch_i |-> pend_valid_o);
  cct_applied_only_when_reached_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cct_applied_i |-> state_q == CfgReached);
  no_start_during_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !busy_i);
  pending_cct_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_valid_o && $past(
      pend_valid_o
  ) |-> $stable(
      pend_cct_o
  ));
  withdraw_before_switch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) withdraw |-> !switch_i && judged_i);
  drop_without_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == CfgFlush |-> !running_o && !cct_applied_i && rs_state_q == RsIdle);
  restart_calc_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_state_q == RsCalc |-> !change_busy);
  no_change_starts_in_restart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> rs_state_q == RsIdle);
  rs_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restarting_next_o |=> restarting_o);
  rs_next_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restarting_next_o |=> !restarting_o);
  refusal_keeps_running_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refuse |-> !swap_o && !pend_valid_o);
  restart_new_list_reached_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_state_q == RsCalc |-> rs_new_q == (state_q == CfgReached));
  restart_error_stops_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_refused |-> restart_o && !restart_run_o && !cct_applied_i
      ##1 !running_o && config_error_o && rs_state_q == RsStop);
  restart_error_past_cct_swaps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_refused && rs_new_q |-> swap_o ##1 config_changed_o && state_q == CfgIdle);
  restart_error_keeps_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_refused && !rs_new_q |-> !swap_o ##1 !config_changed_o && $stable(
      state_q
  ) && $stable(
      cct_q
  ));
  first_cap_without_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_first_o |-> !running_o);
  late_restart_answer_dropped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rs_state_q == RsCalc && cc_rsp_i.ready && (rs_again_q || step_i) |-> !restart_o
      ##1 rs_state_q == RsFlush && !config_error_o);
`endif

endmodule
