// Peer delay initiator and responder of one port
//
// Every interval the initiator sends a Pdelay_Req and collects t1 to t4 from
// its egress stamp, the Pdelay_Resp and the Pdelay_Resp_Follow_Up. A complete
// exchange pushes (t3, t4) into the rate ratio window, and the arithmetic
// unit then gives neighborRateRatio from the window's ends and meanLinkDelay
// from the exchange. The two jobs run one after the other on copies of their
// operands, so the next exchange can proceed meanwhile. A change of role or
// speed abandons everything, and an answer for abandoned work is dropped.
module omp_ts_pdelay
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter int unsigned PortIndex = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  omp_ts_ctrl_t        ctrl_i,
    input  omp_ts_port_ctrl_t   port_ctrl_i,
    input  logic                tick_i,
    input  omp_ts_rx_msg_t      msg_i,
    output omp_ts_slot_t        req_slot_o,
    input  omp_ts_egress_t      req_egress_i,
    output omp_ts_slot_t        resp_slot_o,
    input  omp_ts_egress_t      resp_egress_i,
    output omp_ts_msg_req_t     initiator_req_o,
    input  logic                initiator_ack_i,
    output omp_ts_msg_req_t     responder_req_o,
    input  logic                responder_ack_i,
    output omp_ts_job_req_t     job_o,
    input  omp_ts_job_rsp_t     job_i,
    output omp_ts_pdelay_info_t info_o,
    output omp_ts_pd_evt_t      evt_o
);

  localparam int unsigned Depth = CFG.window_depth;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned TimerWidth = TickLog + LogIntervalMax + 1;
  localparam int unsigned ShiftWidth = $clog2(TimerWidth);
  localparam int unsigned DelayWidth = $bits(info_o.mean_link_delay);
  localparam logic [15:0] PortNumber = 16'(PortIndex + 1);

  // Enable, and a restart on any change of role or speed
  logic         enable;
  omp_ts_role_e role_q;
  omp_speed_e   speed_q;
  logic         restart;

  assign enable  = port_ctrl_i.role != RoleDisabled;
  assign restart = port_ctrl_i.role != role_q || port_ctrl_i.speed != speed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q  <= RoleDisabled;
      speed_q <= Speed10G;
    end else begin
      role_q  <= port_ctrl_i.role;
      speed_q <= port_ctrl_i.speed;
    end
  end

  // Responder
  logic resp_egress_timeout;

  omp_ts_pdelay_resp u_resp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable),
      .restart_i       (restart),
      .tick_i          (tick_i),
      .egress_timeout_i(ctrl_i.egress_timeout),
      .msg_i           (msg_i),
      .slot_o          (resp_slot_o),
      .egress_i        (resp_egress_i),
      .req_o           (responder_req_o),
      .ack_i           (responder_ack_i),
      .egress_timeout_o(resp_egress_timeout)
  );

  // Interval timer, the first exchange at the first tick
  logic [TimerWidth-1:0] timer_q;
  logic [TimerWidth-1:0] interval_ticks;
  logic                  start;
  logic [ShiftWidth-1:0] shift;

  assign shift = ShiftWidth'(TickLog + int'(port_ctrl_i.log_pdelay_interval));
  assign interval_ticks = TimerWidth'(1) << shift;
  assign start = enable && !restart && tick_i && timer_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (!enable || restart) begin
      timer_q <= '0;
    end else if (tick_i) begin
      timer_q <= timer_q == '0 ? interval_ticks - 1'b1 : timer_q - 1'b1;
    end
  end

  // Exchange state. A response is matched against the last exchange until
  // the next one starts, so a second response after completion is seen too.
  logic                   started_q;
  logic                   open_q;
  logic                   sent_q;
  logic            [15:0] seq_q;
  logic            [ 7:0] log_q;
  logic                   t1_valid_q;
  logic                   resp_valid_q;
  logic                   follow_valid_q;
  logic                   multiple_q;
  omp_ts_stamp_t          t1_q;
  omp_ts_stamp_t          t2_q;
  omp_ts_stamp_t          t3_q;
  omp_ts_stamp_t          t4_q;
  omp_ts_port_id_t        responder_q;

  // Record matching
  omp_ts_port_id_t        own_id;
  logic                   for_us;
  logic                   fraction_ok;
  logic                   ns_ok;
  logic                   is_resp;
  logic                   is_follow;
  logic                   resp_match;
  logic                   follow_match;
  logic                   resp_take;
  logic                   resp_again;
  logic                   follow_take;
  logic                   bad_correction;
  logic                   no_match;
  omp_ts_stamp_t          body_stamp;

  assign own_id.clock_id = ctrl_i.clock_id;
  assign own_id.port_num = PortNumber;

  assign is_resp = enable && msg_i.valid && msg_i.kind == MsgPdelayResp;
  assign is_follow = enable && msg_i.valid && msg_i.kind == MsgPdelayRespFollowUp;
  assign for_us = msg_i.requesting == own_id && msg_i.source.clock_id != ctrl_i.clock_id &&
      msg_i.seq_id == seq_q && started_q;
  assign fraction_ok = msg_i.correction[63:16] == '0;
  assign ns_ok = msg_i.body_time.ns < NsPerSecond;

  assign resp_match = is_resp && for_us;
  assign follow_match = is_follow && for_us && open_q && resp_valid_q && !follow_valid_q &&
      msg_i.source == responder_q;

  assign bad_correction = (resp_match || follow_match) && !(fraction_ok && ns_ok);
  assign resp_take = resp_match && fraction_ok && ns_ok && open_q && !resp_valid_q && !restart;
  assign resp_again = resp_match && fraction_ok && ns_ok && resp_valid_q && !restart;
  assign follow_take = follow_match && fraction_ok && ns_ok && !restart;
  assign no_match = (is_resp && !resp_match) || (is_follow && !follow_match);

  assign body_stamp.sec = msg_i.body_time.sec;
  assign body_stamp.ns = msg_i.body_time.ns[NsWidth-1:0];
  assign body_stamp.frac = msg_i.correction[15:0];

  logic t1_take;
  logic complete;

  assign t1_take  = open_q && !t1_valid_q && req_egress_i.valid && !restart;
  assign complete = open_q && t1_valid_q && resp_valid_q && follow_valid_q && !multiple_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      open_q         <= 1'b0;
      sent_q         <= 1'b0;
      seq_q          <= PdelaySeqStart - 1'b1;
      log_q          <= '0;
      t1_valid_q     <= 1'b0;
      resp_valid_q   <= 1'b0;
      follow_valid_q <= 1'b0;
      multiple_q     <= 1'b0;
    end else if (!enable || restart) begin
      started_q      <= 1'b0;
      open_q         <= 1'b0;
      sent_q         <= 1'b0;
      t1_valid_q     <= 1'b0;
      resp_valid_q   <= 1'b0;
      follow_valid_q <= 1'b0;
      multiple_q     <= 1'b0;
    end else if (start) begin
      started_q      <= 1'b1;
      open_q         <= 1'b1;
      sent_q         <= 1'b0;
      seq_q          <= seq_q + 1'b1;
      log_q          <= port_ctrl_i.log_pdelay_interval;
      t1_valid_q     <= 1'b0;
      resp_valid_q   <= 1'b0;
      follow_valid_q <= 1'b0;
      multiple_q     <= 1'b0;
    end else begin
      if (initiator_ack_i) begin
        sent_q <= 1'b1;
      end
      if (t1_take) begin
        t1_valid_q <= 1'b1;
      end
      if (resp_take) begin
        resp_valid_q <= 1'b1;
      end
      if (resp_again) begin
        multiple_q <= 1'b1;
      end
      if (follow_take) begin
        follow_valid_q <= 1'b1;
      end
      if (complete) begin
        open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_take) begin
      t1_q <= req_egress_i.local_time;
    end
    if (resp_take) begin
      t2_q        <= body_stamp;
      t4_q        <= msg_i.ingress_local;
      responder_q <= msg_i.source;
    end
    if (follow_take) begin
      t3_q <= body_stamp;
    end
  end

  // Pdelay_Req, held until the builder takes it. The slot stays open until
  // t1 comes back or the exchange ends.
  always_comb begin
    initiator_req_o              = '0;
    initiator_req_o.valid        = open_q && !sent_q;
    initiator_req_o.kind         = MsgPdelayReq;
    initiator_req_o.seq_id       = seq_q;
    initiator_req_o.log_interval = log_q;
  end

  assign req_slot_o.valid  = open_q && !t1_valid_q;
  assign req_slot_o.seq_id = seq_q;

  // Lost exchanges: one still open when the next starts
  logic        lost;
  logic [15:0] lost_count_q;

  assign lost = start && open_q && !multiple_q && !complete;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_count_q <= '0;
    end else if (!enable || restart) begin
      lost_count_q <= '0;
    end else if (complete) begin
      lost_count_q <= '0;
    end else if (lost && lost_count_q != '1) begin
      lost_count_q <= lost_count_q + 1'b1;
    end
  end

  // Rate ratio window of (t3, t4) pairs
  omp_ts_stamp_t [     Depth-1:0] window_t3_q;
  omp_ts_stamp_t [     Depth-1:0] window_t4_q;
  logic          [IndexWidth-1:0] head_q;
  logic          [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (!enable || restart) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (complete) begin
      head_q <= head_q == IndexWidth'(Depth - 1) ? '0 : head_q + 1'b1;
      if (count_q != CountWidth'(Depth)) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (complete) begin
      window_t3_q[head_q] <= t3_q;
      window_t4_q[head_q] <= t4_q;
    end
  end

  // Newest and oldest entries of the span the register asks for
  logic [CountWidth-1:0] span;
  logic [IndexWidth-1:0] newest;
  logic [IndexWidth-1:0] oldest;
  logic [  IndexWidth:0] oldest_raw;

  assign span = CountWidth'(ctrl_i.window) < count_q ? CountWidth'(ctrl_i.window) : count_q;
  assign newest = head_q == '0 ? IndexWidth'(Depth - 1) : head_q - 1'b1;
  assign oldest_raw = {1'b0, head_q} - (IndexWidth + 1)'(span);
  assign oldest = oldest_raw[IndexWidth] ? IndexWidth'(oldest_raw + (IndexWidth + 1)'(Depth)) :
      oldest_raw[IndexWidth-1:0];

  // Jobs: the rate ratio, then the link delay with the ratio in force. A
  // completed exchange leaves its operands here, and a newer one replaces
  // them if the jobs have not started yet.
  typedef enum logic [1:0] {
    JobIdle,
    JobRatio,
    JobDelay
  } job_state_e;

  job_state_e            job_state_q;
  logic                  pending_q;
  logic                  ratio_due_q;
  logic                  stale_q;
  omp_ts_stamp_t   [3:0] delay_stamps_q;
  omp_ts_job_req_t       job_q;
  logic                  answer;

  assign answer = job_q.valid && job_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      ratio_due_q <= 1'b0;
    end else if (!enable || restart) begin
      pending_q   <= 1'b0;
      ratio_due_q <= 1'b0;
    end else if (complete) begin
      pending_q   <= 1'b1;
      ratio_due_q <= count_q != '0;
    end else if (job_state_q == JobIdle && !job_q.valid && pending_q) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (complete) begin
      delay_stamps_q <= {t2_q, t3_q, t1_q, t4_q};
    end
  end

  // neighborRateRatio and meanLinkDelay
  logic                         nrr_valid_q;
  logic signed [          31:0] nrr_q;
  logic                         delay_valid_q;
  logic signed [DelayWidth-1:0] delay_q;
  logic                         as_capable_q;

  logic                         ratio_answer;
  logic                         delay_answer;
  logic                         ratio_ok;
  logic                         delay_fits;
  logic signed [          31:0] ratio_low;
  logic                         ratio_fits;

  assign ratio_answer = answer && job_state_q == JobRatio && !stale_q;
  assign delay_answer = answer && job_state_q == JobDelay && !stale_q;
  assign ratio_low = job_i.value[0][31:0];
  assign ratio_fits = job_i.value[0][63:31] == '0 || job_i.value[0][63:31] == '1;
  assign ratio_ok = !job_i.error && ratio_fits && ratio_low <= $signed(
      NrrBound
  ) && ratio_low >= -$signed(
      NrrBound
  );
  assign delay_fits = job_i.value[0][63:DelayWidth-1] == '0 ||
      job_i.value[0][63:DelayWidth-1] == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= JobIdle;
      job_q       <= '0;
      stale_q     <= 1'b0;
    end else begin
      if (answer) begin
        job_q.valid <= 1'b0;
        stale_q     <= 1'b0;
      end
      if ((!enable || restart) && job_q.valid && !answer) begin
        stale_q <= 1'b1;
      end

      unique case (job_state_q)
        JobIdle: begin
          if (!job_q.valid && pending_q && enable && !restart) begin
            job_q <= '0;
            if (ratio_due_q) begin
              job_state_q    <= JobRatio;
              job_q.valid    <= 1'b1;
              job_q.kind     <= JobRateRatio;
              job_q.stamp[0] <= window_t3_q[newest];
              job_q.stamp[1] <= window_t3_q[oldest];
              job_q.stamp[2] <= window_t4_q[newest];
              job_q.stamp[3] <= window_t4_q[oldest];
            end else begin
              job_state_q    <= JobDelay;
              job_q.valid    <= 1'b1;
              job_q.kind     <= JobLinkDelay;
              job_q.stamp    <= delay_stamps_q;
              job_q.value[0] <= nrr_valid_q ? omp_ts_interval_t'(nrr_q) : '0;
            end
          end
        end
        JobRatio: begin
          if (answer) begin
            if (stale_q || !enable || restart) begin
              job_state_q <= JobIdle;
            end else begin
              job_state_q <= JobDelay;
              job_q <= '0;
              job_q.valid <= 1'b1;
              job_q.kind <= JobLinkDelay;
              job_q.stamp <= delay_stamps_q;
              job_q.value[0] <= ratio_ok ? job_i.value[0] :
                  nrr_valid_q ? omp_ts_interval_t'(nrr_q) : '0;
            end
          end
        end
        JobDelay: begin
          if (answer) begin
            job_state_q <= JobIdle;
          end
        end
        default: job_state_q <= JobIdle;
      endcase
    end
  end

  assign job_o = job_q;

  // The delay is compared with its threshold a cycle after its answer
  logic        delay_new_q;
  logic [47:0] thresh_units;
  logic        delay_high;

  assign thresh_units = {ctrl_i.delay_thresh, 16'h0000};
  assign delay_high   = !delay_q[DelayWidth-1] && 48'(delay_q) > thresh_units;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nrr_valid_q   <= 1'b0;
      nrr_q         <= '0;
      delay_valid_q <= 1'b0;
      delay_q       <= '0;
      delay_new_q   <= 1'b0;
    end else if (!enable || restart) begin
      nrr_valid_q   <= 1'b0;
      nrr_q         <= '0;
      delay_valid_q <= 1'b0;
      delay_q       <= '0;
      delay_new_q   <= 1'b0;
    end else begin
      if (ratio_answer && ratio_ok) begin
        nrr_valid_q <= 1'b1;
        nrr_q       <= job_i.value[0][31:0];
      end
      delay_new_q <= delay_answer && !job_i.error;
      if (delay_answer && !job_i.error) begin
        delay_valid_q <= 1'b1;
        if (delay_fits) begin
          delay_q <= job_i.value[0][DelayWidth-1:0];
        end else if (job_i.value[0][63]) begin
          delay_q <= {1'b1, {(DelayWidth - 1) {1'b0}}};
        end else begin
          delay_q <= {1'b0, {(DelayWidth - 1) {1'b1}}};
        end
      end
    end
  end

  // asCapable
  logic as_capable_d;
  logic multiple_event;

  assign multiple_event = resp_again && !multiple_q;

  always_comb begin
    as_capable_d = as_capable_q;
    if (delay_new_q && !multiple_q) begin
      as_capable_d = !delay_high && lost_count_q <= 16'(ctrl_i.allowed_lost);
    end
    if (lost && lost_count_q >= 16'(ctrl_i.allowed_lost)) begin
      as_capable_d = 1'b0;
    end
    if (multiple_event) begin
      as_capable_d = 1'b0;
    end
    if (!enable || restart) begin
      as_capable_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      as_capable_q <= 1'b0;
    end else begin
      as_capable_q <= as_capable_d;
    end
  end

  // The responder's time-out and a lost exchange both come on a tick, so the
  // responder's is counted a cycle later to keep the two apart
  logic resp_timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_timeout_q <= 1'b0;
    end else begin
      resp_timeout_q <= resp_egress_timeout;
    end
  end

  // Results and events
  assign info_o.as_capable      = as_capable_q;
  assign info_o.nrr_valid       = nrr_valid_q;
  assign info_o.nrr             = nrr_q;
  assign info_o.delay_valid     = delay_valid_q;
  assign info_o.mean_link_delay = delay_q;
  assign info_o.lost_count      = lost_count_q;

  always_comb begin
    evt_o                   = '0;
    evt_o.no_match          = no_match;
    evt_o.lost              = lost;
    evt_o.multiple          = resp_again;
    evt_o.delay_high        = delay_new_q && delay_high;
    evt_o.nrr_range         = ratio_answer && !ratio_ok && enable && !restart;
    evt_o.egress_timeout    = resp_timeout_q || (lost && !t1_valid_q);
    evt_o.bad_correction    = bad_correction;
    evt_o.as_capable_change = as_capable_d != as_capable_q;
    evt_o.exchange_done     = complete;
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    ctrl_i.grandmaster,
    ctrl_i.domain,
    ctrl_i.ptp_tc,
    ctrl_i.log_sync_interval,
    ctrl_i.rate_bound,
    port_ctrl_i.mac,
    port_ctrl_i.rx_latency,
    port_ctrl_i.tx_latency,
    req_egress_i.sync_time,
    req_egress_i.steps,
    msg_i.two_step,
    msg_i.log_interval,
    msg_i.tlv_valid,
    msg_i.rate_offset,
    msg_i.tlv_rest,
    msg_i.ingress_sync,
    msg_i.ingress_steps,
    msg_i.body_time.ns[31:NsWidth],
    job_i.value,
    job_i.stamp
  };

`ifndef SYNTHESIS
  one_job_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      job_o.valid && !job_i.valid |=> job_o.valid && $stable(
      job_o
  ));
  answer_for_job_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) job_i.valid |-> job_o.valid);
  request_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      initiator_req_o.valid && !initiator_ack_i && !start && enable && !restart |=>
      initiator_req_o.valid && $stable(
      initiator_req_o
  ));
  slot_while_awaited_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      open_q && !t1_valid_q |-> req_slot_o.valid && req_slot_o.seq_id == seq_q);
  window_count_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) count_q <= CountWidth'(Depth));
  job_with_state_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) job_q.valid == (job_state_q != JobIdle));
  ratio_job_needs_pairs_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      job_state_q == JobRatio && !stale_q |-> count_q >= CountWidth'(2));
  capable_needs_delay_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) as_capable_q |-> delay_valid_q);
  interval_range_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      enable |-> int'(port_ctrl_i.log_pdelay_interval) >= LogIntervalMin &&
      int'(port_ctrl_i.log_pdelay_interval) <= LogIntervalMax);
`endif

endmodule
