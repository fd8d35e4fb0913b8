// Slave side of the Sync unit
//
// We follow the records of the one port that is Slave and asCapable in
// bridge mode. Its newest Sync waits for a Follow_Up with the same
// sequenceId and sourcePortIdentity, and a matched pair becomes one Sync
// receipt job. The answer gives the servo its result and, while it belongs to
// the newest Sync, gives the Master ports what their Follow_Ups need.
module omp_ts_sync_slave
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg,
    parameter int unsigned IntervalWidth = TickLog + LogIntervalMax
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  omp_ts_ctrl_t                            ctrl_i,
    input  omp_ts_servo_ctrl_t                      servo_ctrl_i,
    input  omp_ts_port_ctrl_t   [CFG.num_ports-1:0] port_ctrl_i,
    input  logic                                    tick_i,
    input  logic                [IntervalWidth-1:0] interval_mask_i,
    input  omp_ts_rx_msg_t      [CFG.num_ports-1:0] msg_i,
    input  omp_ts_pdelay_info_t [CFG.num_ports-1:0] pdelay_info_i,
    output omp_ts_job_req_t                         job_o,
    input  omp_ts_job_rsp_t                         job_i,
    output logic                                    sync_o,
    output logic                                    send_o,
    output logic                                    receipt_valid_o,
    output omp_ts_msg_req_t                         receipt_follow_up_o,
    output omp_ts_job_req_t                         receipt_job_o,
    output omp_ts_sync_result_t                     result_o,
    output omp_ts_sync_info_t                       info_o,
    output omp_ts_sync_evt_t    [CFG.num_ports-1:0] evt_o
);

  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned ValueWidth = $bits(omp_ts_interval_t);
  localparam int unsigned RateOffsetWidth = 32;
  localparam int unsigned TimeoutWidth = $bits(servo_ctrl_i.sync_timeout);

  function automatic logic signed [RateOffsetWidth-1:0] saturate_offset(
      input omp_ts_interval_t value);
    logic [ValueWidth-RateOffsetWidth:0] top;
    top = value[ValueWidth-1:RateOffsetWidth-1];
    if (top == '0 || top == '1) begin
      return value[RateOffsetWidth-1:0];
    end
    return value[ValueWidth-1] ? {1'b1, {(RateOffsetWidth - 1) {1'b0}}} :
        {1'b0, {(RateOffsetWidth - 1) {1'b1}}};
  endfunction

  function automatic omp_ts_rate_t saturate_rate(input omp_ts_interval_t value);
    logic [ValueWidth-RateWidth:0] top;
    top = value[ValueWidth-1:RateWidth-1];
    if (top == '0 || top == '1) begin
      return value[RateWidth-1:0];
    end
    return value[ValueWidth-1] ? {1'b1, {(RateWidth - 1) {1'b0}}} :
        {1'b0, {(RateWidth - 1) {1'b1}}};
  endfunction

  // A Sync and its Follow_Up
  typedef struct packed {
    omp_ts_stamp_t             ingress_local;
    omp_ts_stamp_t             ingress_sync;
    logic [StepCountWidth-1:0] ingress_steps;
    omp_ts_field_t             origin;
    omp_ts_interval_t          correction;
    logic                      tlv_valid;
    logic signed [31:0]        rate_offset;
    omp_ts_tlv_rest_t          tlv_rest;
  } pair_t;

  // Slave port
  logic                 slave_valid;
  logic [PortWidth-1:0] slave_port;
  logic                 slave_valid_q;
  logic [PortWidth-1:0] slave_port_q;
  logic                 changed;

  always_comb begin
    slave_valid = 1'b0;
    slave_port  = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (port_ctrl_i[p].role == RoleSlave && pdelay_info_i[p].as_capable) begin
        slave_valid = !ctrl_i.grandmaster;
        slave_port  = PortWidth'(p);
      end
    end
  end

  assign changed = slave_valid != slave_valid_q || (slave_valid && slave_port != slave_port_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slave_valid_q <= 1'b0;
      slave_port_q  <= '0;
    end else begin
      slave_valid_q <= slave_valid;
      slave_port_q  <= slave_port;
    end
  end

  // Record of the Slave port
  omp_ts_rx_msg_t      record;
  omp_ts_pdelay_info_t link;

  always_comb begin
    record = '0;
    link   = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (slave_port_q == PortWidth'(p)) begin
        record = msg_i[p];
        link   = pdelay_info_i[p];
      end
    end
  end

  omp_ts_rx_msg_t record_q;
  logic           record_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= slave_valid_q && !changed && record.valid &&
          record.kind inside {MsgSync, MsgFollowUp};
    end
  end

  always_ff @(posedge clk_i) begin
    if (record.valid) begin
      record_q <= record;
    end
  end

  // Waiting Sync and pairing
  logic                               is_sync;
  logic                               is_follow_up;
  logic                               same_sync;
  logic                               pair_now;
  logic                               fu_expired;
  omp_ts_rx_msg_t                     wait_q;
  logic                               wait_valid_q;
  logic           [IntervalWidth-1:0] wait_ticks_q;
  logic                               wait_skip_q;

  assign is_sync = record_valid_q && !changed && record_q.kind == MsgSync;
  assign is_follow_up = record_valid_q && !changed && record_q.kind == MsgFollowUp;
  assign same_sync = wait_valid_q && record_q.seq_id == wait_q.seq_id &&
      record_q.source == wait_q.source;
  assign pair_now = is_follow_up && same_sync;
  // The tick after the Sync only starts the count, so the wait lasts between
  // one and two intervals rather than up to one, which at one tick an
  // interval would be no wait at all
  assign fu_expired = wait_valid_q && tick_i && !wait_skip_q &&
      (wait_ticks_q & interval_mask_i) == interval_mask_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      wait_ticks_q <= '0;
      wait_skip_q  <= 1'b0;
    end else begin
      if (changed || pair_now) begin
        wait_valid_q <= 1'b0;
      end else if (is_sync) begin
        wait_valid_q <= 1'b1;
      end else if (fu_expired) begin
        wait_valid_q <= 1'b0;
      end

      if (is_sync) begin
        wait_ticks_q <= '0;
        wait_skip_q  <= 1'b1;
      end else if (wait_valid_q && tick_i) begin
        if (wait_skip_q) begin
          wait_skip_q <= 1'b0;
        end else begin
          wait_ticks_q <= wait_ticks_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_sync) begin
      wait_q <= record_q;
    end
  end

  // Pair waiting for the job place. current says it belongs to the newest
  // Sync, which the Master ports' exchanges follow.
  pair_t pair;
  pair_t pair_q;
  logic  pair_valid_q;
  logic  pair_current_q;
  logic  issue;

  always_comb begin
    pair               = '0;
    pair.ingress_local = wait_q.ingress_local;
    pair.ingress_sync  = wait_q.ingress_sync;
    pair.ingress_steps = wait_q.ingress_steps;
    pair.origin        = record_q.body_time;
    pair.correction    = record_q.correction;
    pair.tlv_valid     = record_q.tlv_valid;
    if (record_q.tlv_valid) begin
      pair.rate_offset = record_q.rate_offset;
      pair.tlv_rest    = record_q.tlv_rest;
    end
  end

  assign issue = pair_valid_q && !job_o.valid && !changed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q   <= 1'b0;
      pair_current_q <= 1'b0;
    end else begin
      if (changed) begin
        pair_valid_q <= 1'b0;
      end else if (pair_now) begin
        pair_valid_q <= 1'b1;
      end else if (issue) begin
        pair_valid_q <= 1'b0;
      end

      if (pair_now) begin
        pair_current_q <= 1'b1;
      end else if (is_sync) begin
        pair_current_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_now) begin
      pair_q <= pair;
    end
  end

  // Sync receipt job
  omp_ts_job_req_t receipt_job;
  pair_t           job_pair_q;
  logic            job_stale_q;
  logic            job_current_q;

  always_comb begin
    receipt_job              = '0;
    receipt_job.valid        = 1'b1;
    receipt_job.kind         = JobSyncReceipt;
    receipt_job.stamp[0]     = pair_q.ingress_sync;
    receipt_job.stamp[1].sec = pair_q.origin.sec;
    receipt_job.stamp[1].ns  = pair_q.origin.ns[NsWidth-1:0];
    receipt_job.value[0]     = pair_q.correction;
    if (link.delay_valid) begin
      receipt_job.value[1] = omp_ts_interval_t'(link.mean_link_delay);
    end
    if (link.nrr_valid) begin
      receipt_job.value[2] = omp_ts_interval_t'(link.nrr);
    end
    receipt_job.value[3] = omp_ts_interval_t'(pair_q.rate_offset);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_o         <= '0;
      job_stale_q   <= 1'b0;
      job_current_q <= 1'b0;
    end else begin
      if (issue) begin
        job_o       <= receipt_job;
        job_stale_q <= 1'b0;
      end else if (job_o.valid && job_i.valid) begin
        job_o.valid <= 1'b0;
        job_stale_q <= 1'b0;
      end else if (changed && job_o.valid) begin
        job_stale_q <= 1'b1;
      end

      if (issue) begin
        job_current_q <= pair_current_q && !is_sync;
      end else if (is_sync) begin
        job_current_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      job_pair_q <= pair_q;
    end
  end

  // Answer. A far offset is still a result, flagged either in the last value
  // or by an error that keeps the stamp.
  logic answered;
  logic live;
  logic usable;
  logic forward;
  logic failed;

  assign answered = job_o.valid && job_i.valid;
  assign live     = answered && !job_stale_q && !changed;
  assign usable   = live && (!job_i.error || job_i.stamp != '0);
  assign forward  = usable && job_current_q && !is_sync;
  assign failed   = live && !usable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_o        <= '0;
      receipt_valid_o <= 1'b0;
    end else begin
      result_o.valid  <= usable;
      receipt_valid_o <= forward;
      if (usable) begin
        result_o.far          <= job_i.error || job_i.value[NumJobValues-1][0];
        result_o.offset       <= job_i.value[0];
        result_o.rate_ratio   <= saturate_rate(job_i.value[1]);
        result_o.gm_time      <= job_i.stamp;
        result_o.ingress_sync <= job_pair_q.ingress_sync;
        result_o.steps        <= job_pair_q.ingress_steps;
      end
    end
  end

  // What the Master ports' Follow_Ups take from the answer, with the pair
  // still in the job registers. Both are held until the next job, which is
  // only issued after a newer Sync has abandoned the exchanges that use them.
  omp_ts_interval_t forward_rate_q;
  omp_ts_interval_t forward_delay_q;

  always_ff @(posedge clk_i) begin
    if (forward) begin
      forward_rate_q  <= job_i.value[1];
      forward_delay_q <= job_i.value[2];
    end
  end

  always_comb begin
    receipt_follow_up_o             = '0;
    receipt_follow_up_o.kind        = MsgFollowUp;
    receipt_follow_up_o.correction  = job_pair_q.correction;
    receipt_follow_up_o.body_time   = job_pair_q.origin;
    receipt_follow_up_o.rate_offset = saturate_offset(forward_rate_q);
    receipt_follow_up_o.tlv_rest    = job_pair_q.tlv_rest;

    receipt_job_o                   = '0;
    receipt_job_o.kind              = JobFollowUp;
    receipt_job_o.stamp[1]          = job_pair_q.ingress_local;
    receipt_job_o.value[0]          = job_pair_q.correction;
    receipt_job_o.value[1]          = forward_rate_q;
    receipt_job_o.value[2]          = forward_delay_q;
  end

  // Master Syncs follow each Slave Sync outside the Sync receipt time-out
  logic timeout_q;

  assign sync_o = is_sync;
  assign send_o = is_sync && !timeout_q;

  // Sync receipt time-out, in sync intervals since the last result or since
  // the port became Slave
  logic [IntervalWidth-1:0] since_ticks_q;
  logic                     since_skip_q;
  logic [ TimeoutWidth-1:0] since_intervals_q;
  logic                     interval_done;
  logic                     timeout_start;
  logic                     holdover_q;

  assign interval_done = tick_i && !since_skip_q &&
      (since_ticks_q & interval_mask_i) == interval_mask_i;
  assign timeout_start = slave_valid_q && !changed && !usable && !timeout_q && interval_done &&
      since_intervals_q + 1'b1 >= servo_ctrl_i.sync_timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_ticks_q     <= '0;
      since_skip_q      <= 1'b1;
      since_intervals_q <= '0;
      timeout_q         <= 1'b0;
      holdover_q        <= 1'b1;
    end else begin
      if (changed || usable) begin
        since_ticks_q     <= '0;
        since_skip_q      <= 1'b1;
        since_intervals_q <= '0;
        timeout_q         <= 1'b0;
      end else if (slave_valid_q && !timeout_q && tick_i) begin
        if (since_skip_q) begin
          since_skip_q <= 1'b0;
        end else if (interval_done) begin
          since_ticks_q     <= '0;
          since_intervals_q <= since_intervals_q + 1'b1;
          timeout_q         <= timeout_start;
        end else begin
          since_ticks_q <= since_ticks_q + 1'b1;
        end
      end

      if (changed || timeout_start) begin
        holdover_q <= 1'b1;
      end else if (usable) begin
        holdover_q <= 1'b0;
      end
    end
  end

  // State
  omp_ts_rate_t rate_ratio_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_ratio_q <= '0;
    end else if (usable) begin
      rate_ratio_q <= saturate_rate(job_i.value[1]);
    end
  end

  assign info_o.holdover    = !ctrl_i.grandmaster && (!slave_valid_q || holdover_q);
  assign info_o.slave_valid = slave_valid_q;
  assign info_o.slave_port  = slave_port_q;
  assign info_o.rate_ratio  = rate_ratio_q;

  // Events at the Slave port
  omp_ts_sync_evt_t event_d;

  always_comb begin
    event_d              = '0;
    event_d.fu_no_match  = is_follow_up && !same_sync;
    event_d.fu_timeout   = fu_expired && !changed && !is_sync && !pair_now;
    event_d.sync_timeout = timeout_start;
    event_d.job_error    = failed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        evt_o[p] <= slave_port_q == PortWidth'(p) ? event_d : '0;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    ctrl_i.domain,
    ctrl_i.ptp_tc,
    ctrl_i.clock_id,
    ctrl_i.log_sync_interval,
    ctrl_i.window,
    ctrl_i.allowed_lost,
    ctrl_i.egress_timeout,
    ctrl_i.delay_thresh,
    ctrl_i.rate_bound,
    servo_ctrl_i.kp,
    servo_ctrl_i.ki,
    servo_ctrl_i.step_thresh,
    servo_ctrl_i.lock_thresh,
    servo_ctrl_i.unlock_thresh,
    link.as_capable,
    link.lost_count,
    pair_q.tlv_valid,
    pair_q.origin.ns[31:NsWidth],
    job_pair_q.tlv_valid,
    job_pair_q.rate_offset,
    job_i.value[NumJobValues-1][ValueWidth-1:1],
    record_q,
    wait_q
  };

`ifndef SYNTHESIS
  // Numbers of the Slave Syncs, to tie each pair and answer to its Sync
  int unsigned sync_count_q;
  int unsigned wait_number_q;
  int unsigned pair_number_q;
  int unsigned job_number_q;
  logic        forwarded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_count_q  <= 0;
      wait_number_q <= 0;
      pair_number_q <= 0;
      job_number_q  <= 0;
      forwarded_q   <= 1'b0;
    end else begin
      if (is_sync) begin
        forwarded_q <= 1'b0;
      end else if (forward) begin
        forwarded_q <= 1'b1;
      end
      if (is_sync) begin
        sync_count_q  <= sync_count_q + 1;
        wait_number_q <= sync_count_q + 1;
      end
      if (pair_now) begin
        pair_number_q <= wait_number_q;
      end
      if (issue) begin
        job_number_q <= pair_number_q;
      end
    end
  end

  // verilog_format: off
  pairing_rule_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      pair_now |-> wait_valid_q && record_q.kind == MsgFollowUp &&
      record_q.seq_id == wait_q.seq_id && record_q.source == wait_q.source);
  pair_newest_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      pair_now |-> wait_number_q == sync_count_q);
  forward_newest_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      forward |-> job_number_q == sync_count_q);
  forward_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) issue |-> !forwarded_q);
  nothing_waits_outside_role_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      !slave_valid_q |-> !wait_valid_q && !pair_valid_q);
  job_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      job_o.valid && !job_i.valid |=> job_o.valid && $stable(job_o));
  answer_in_flight_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) job_i.valid |-> job_o.valid);
  one_job_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) issue |-> !job_o.valid);
  stale_answer_dropped_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      answered && job_stale_q |=> !result_o.valid && !receipt_valid_o);
  holdover_on_timeout_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) timeout_q |-> holdover_q);
  timeout_set_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) servo_ctrl_i.sync_timeout != '0);
  // verilog_format: on
`endif

endmodule
