// Rate and steps of the synchronized clock
//
// In grandmaster mode the host's trim and every write of the local increment
// become an increment job, whose answer is loaded into the clock unit with the
// rate it was computed for. Otherwise each usable Sync result either steps
// the clock by minus its offset, or goes through the PI servo job and then an
// increment job with the clamped y. We hold one place at the arithmetic unit,
// and while it is busy one increment request and one Sync result can wait.
module omp_ts_servo
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    // The servo has no sizes of its own
    /* verilator lint_off UNUSEDPARAM */
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                time_rst_ni,
    input  omp_ts_ctrl_t        ctrl_i,
    input  omp_ts_trim_t        trim_i,
    input  omp_ts_step_t        host_step_i,
    input  omp_ts_inc_load_t    inc_load_i,
    input  omp_ts_clock_info_t  clock_info_i,
    input  omp_ts_servo_ctrl_t  servo_ctrl_i,
    input  omp_ts_sync_result_t sync_result_i,
    input  omp_ts_sync_info_t   sync_info_i,
    output omp_ts_job_req_t     job_o,
    input  omp_ts_job_rsp_t     job_i,
    output omp_ts_rate_load_t   rate_o,
    output omp_ts_step_t        step_o,
    output omp_ts_servo_info_t  info_o,
    output omp_ts_servo_evt_t   evt_o
);

  localparam int unsigned ValueWidth = $bits(omp_ts_interval_t);
  localparam int unsigned GainWidth = 32;
  localparam int unsigned ThreshWidth = 32;
  localparam int unsigned FracShift = 16;

  // Offsets and sums as wide as the servo job takes them (2^29 ns)
  localparam int unsigned ServoWidth = 46;

  // y is compared with the bound only when it fits this width
  localparam int unsigned ClampWidth = 34;

  typedef logic signed [ServoWidth-1:0] servo_value_t;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqDecide,
    SeqStep,
    SeqServo,
    SeqClamp,
    SeqNegate,
    SeqLimit
  } seq_e;

  // We see the clock unit's reset through a synchronizer, two cycles after
  // the clock unit. Whatever reaches the clock unit in the two cycles before
  // we see the reset is lost in its reset.
  logic clock_running;

  omp_sync u_clock_running (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (time_rst_ni),
      .q_o   (clock_running)
  );

  // Modes
  logic following;
  logic trim_taken;

  assign following  = !ctrl_i.grandmaster && clock_running;
  assign trim_taken = trim_i.valid && ctrl_i.grandmaster;

  // Holdover as the Sync unit reports it. It reads high from reset, as the
  // Sync unit does, so a reset alone signals no change.
  logic holdover_q;
  logic holdover_change_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdover_q        <= 1'b1;
      holdover_change_q <= 1'b0;
    end else begin
      holdover_q        <= sync_info_i.holdover;
      holdover_change_q <= sync_info_i.holdover != holdover_q;
    end
  end

  // Sequencer state, declared here for the intake
  seq_e                      seq_q;
  logic                      take;
  logic                      decide_stale;
  logic                      decide_step;
  logic                      decide_servo;
  logic                      servo_step_valid;
  logic                      step_underway_q;
  logic [StepCountWidth-1:0] step_base_q;

  // A step of ours is on its way until the clock counts it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_underway_q <= 1'b0;
      step_base_q     <= '0;
    end else if (!following) begin
      step_underway_q <= 1'b0;
    end else if (decide_step) begin
      step_underway_q <= 1'b1;
      step_base_q     <= clock_info_i.steps;
    end else if (clock_info_i.steps != step_base_q) begin
      step_underway_q <= 1'b0;
    end
  end

  // Intake. A result from a Sync captured before the latest step, or before
  // the one on its way, would measure that step again.
  logic                accept;
  logic                arrival_stale;
  logic                wait_valid_q;
  omp_ts_sync_result_t wait_q;

  assign accept        = sync_result_i.valid && following && !sync_info_i.holdover;
  assign arrival_stale = sync_result_i.steps != clock_info_i.steps || step_underway_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
    end else if (!following || sync_info_i.holdover) begin
      wait_valid_q <= 1'b0;
    end else if (accept && !arrival_stale) begin
      wait_valid_q <= 1'b1;
    end else if (take) begin
      wait_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !arrival_stale) begin
      wait_q <= sync_result_i;
    end
  end

  // Judgement of the waiting result, taken with it
  logic                   offset_negative;
  logic                   offset_fits;
  logic [ ServoWidth-1:0] offset_folded;
  logic [ThreshWidth-1:0] offset_ns;
  logic                   over_step;
  logic                   within_lock;
  logic                   within_unlock;

  assign offset_negative = wait_q.offset[ValueWidth-1];
  assign offset_fits = wait_q.offset[ValueWidth-1:ServoWidth-1] == '0 ||
      wait_q.offset[ValueWidth-1:ServoWidth-1] == '1;
  assign offset_folded = wait_q.offset[ServoWidth-1:0] ^ {ServoWidth{offset_negative}};
  assign offset_ns = ThreshWidth'(offset_folded[ServoWidth-1:FracShift]);

  // A negative offset is folded to its magnitude less one unit
  assign over_step = offset_ns > servo_ctrl_i.step_thresh ||
      (offset_ns == servo_ctrl_i.step_thresh &&
       (offset_negative || offset_folded[FracShift-1:0] != '0));
  assign within_lock = below_thresh(offset_folded, offset_negative, servo_ctrl_i.lock_thresh);
  assign within_unlock = below_thresh(offset_folded, offset_negative, servo_ctrl_i.unlock_thresh);

  // Sequencer
  omp_ts_sync_result_t current_q;
  logic                step_needed_q;
  logic                within_lock_q;
  logic                within_unlock_q;
  logic                feed_forward_q;
  logic                servo_sent_q;
  logic                servo_in_flight;
  logic                servo_answer;
  logic                issue_servo;
  omp_ts_step_t        servo_step;

  assign take = seq_q == SeqIdle && wait_valid_q && following && !sync_info_i.holdover &&
      !servo_in_flight;
  assign decide_stale = seq_q == SeqDecide && following &&
      (current_q.steps != clock_info_i.steps || step_underway_q);
  assign decide_step = seq_q == SeqDecide && following && !decide_stale && step_needed_q;
  assign decide_servo = seq_q == SeqDecide && following && !decide_stale && !step_needed_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      current_q       <= wait_q;
      step_needed_q   <= wait_q.far || !offset_fits || over_step;
      within_lock_q   <= within_lock;
      within_unlock_q <= within_unlock;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q          <= SeqIdle;
      feed_forward_q <= 1'b0;
    end else if (!following) begin
      seq_q <= SeqIdle;
    end else begin
      case (seq_q)
        SeqIdle: begin
          if (take) begin
            seq_q <= SeqDecide;
          end
        end
        SeqDecide: begin
          if (decide_stale) begin
            seq_q <= SeqIdle;
          end else if (step_needed_q) begin
            seq_q <= SeqStep;
          end else begin
            seq_q          <= SeqServo;
            feed_forward_q <= 1'b0;
          end
        end
        // A far result carries no rate ratio to feed forward
        SeqStep: begin
          if (servo_step.valid) begin
            seq_q          <= current_q.far ? SeqIdle : SeqServo;
            feed_forward_q <= 1'b1;
          end
        end
        SeqServo: begin
          if (servo_answer) begin
            seq_q <= job_i.error ? SeqIdle : SeqClamp;
          end
        end
        SeqClamp: begin
          seq_q <= SeqNegate;
        end
        SeqNegate: begin
          seq_q <= SeqLimit;
        end
        SeqLimit: begin
          seq_q <= SeqIdle;
        end
        default: begin
          seq_q <= SeqIdle;
        end
      endcase
    end
  end

  // Step by the grandmaster time less the synchronized time of the Sync
  omp_ts_servo_step u_step (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (decide_step),
      .minuend_i   (current_q.gm_time),
      .subtrahend_i(current_q.ingress_sync),
      .step_o      (servo_step)
  );

  assign servo_step_valid = servo_step.valid && seq_q == SeqStep && following;

  // Servo answer, clamp and integral sum. The sum is held while y clamps.
  logic         [ ValueWidth-1:0] y_q;
  servo_value_t                   sum_q;
  servo_value_t                   sum_next_q;
  logic                           y_fits;
  logic signed  [   ClampWidth:0] y_low;
  logic signed  [   ClampWidth:0] bound_wide;
  logic signed  [   ClampWidth:0] y_above;
  logic                           over_q;
  logic                           under_q;
  logic         [ThreshWidth-1:0] bound_q;
  logic         [ThreshWidth-1:0] limit_q;
  omp_ts_rate_t                   limit_negative_q;
  omp_ts_rate_t                   servo_rate;
  logic                           servo_rate_valid;

  always_ff @(posedge clk_i) begin
    if (servo_answer) begin
      y_q        <= job_i.value[0];
      sum_next_q <= job_i.value[1][ServoWidth-1:0];
    end
  end

  assign y_fits = y_q[ValueWidth-1:ClampWidth-1] == '0 || y_q[ValueWidth-1:ClampWidth-1] == '1;
  assign y_low = signed'({y_q[ClampWidth-1], y_q[ClampWidth-1:0]});
  assign bound_wide = signed'((ClampWidth + 1)'(bound_q));
  assign y_above = y_low + bound_wide;

  // The bound is compared and negated in stages of its own, each from a
  // register
  always_ff @(posedge clk_i) begin
    bound_q <= ctrl_i.rate_bound;
    if (seq_q == SeqClamp) begin
      over_q  <= !y_q[ValueWidth-1] && (!y_fits || y_low > bound_wide);
      under_q <= y_q[ValueWidth-1] && (!y_fits || y_above < 0);
      limit_q <= bound_q;
    end
    if (seq_q == SeqNegate) begin
      limit_negative_q <= RateWidth'(-signed'({1'b0, limit_q}));
    end
  end

  always_comb begin
    if (over_q) begin
      servo_rate = RateWidth'(limit_q);
    end else if (under_q) begin
      servo_rate = limit_negative_q;
    end else begin
      servo_rate = y_q[RateWidth-1:0];
    end
  end

  assign servo_rate_valid = seq_q == SeqLimit && following;

  // An answer with its error flag means the sum left the job's range, so we
  // start the sum again rather than stall on it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (!following || decide_step) begin
      sum_q <= '0;
    end else if (servo_answer && job_i.error) begin
      sum_q <= '0;
    end else if (servo_rate_valid && !over_q && !under_q) begin
      sum_q <= sum_next_q;
    end
  end

  // Lock and the last offset used
  logic             locked_q;
  logic             locked_d;
  logic             lock_change_q;
  omp_ts_interval_t offset_q;

  always_comb begin
    locked_d = locked_q;
    if (!following || sync_info_i.holdover || decide_step) begin
      locked_d = 1'b0;
    end else if (decide_servo) begin
      locked_d = locked_q ? within_unlock_q : within_lock_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      lock_change_q <= 1'b0;
      offset_q      <= '0;
    end else begin
      locked_q      <= locked_d;
      lock_change_q <= locked_d != locked_q;
      if ((decide_step || decide_servo) && !current_q.far) begin
        offset_q <= current_q.offset;
      end
    end
  end

  // Job place. Increment requests go first, and one more waits.
  logic                           job_valid_q;
  omp_ts_job_e                    job_kind_q;
  servo_value_t                   job_first_q;
  omp_ts_rate_t                   job_rate_q;
  servo_value_t                   job_sum_q;
  logic         [2*GainWidth-1:0] job_gains_q;
  logic                           pending_q;
  logic                           answer;
  logic                           place_free;
  logic                           inc_request;
  logic                           inc_waiting;
  logic                           issue_inc;
  logic                           pending_old_q;
  logic                           refresh_q;

  assign answer = job_valid_q && job_i.valid;
  assign place_free = !job_valid_q || answer;
  assign inc_request = trim_taken || inc_load_i.valid || servo_rate_valid;
  assign inc_waiting = inc_request || (refresh_q && clock_running) || (pending_q && !pending_old_q);
  assign issue_inc = place_free && inc_waiting;
  assign issue_servo  = place_free && !inc_waiting && seq_q == SeqServo && !servo_sent_q &&
      following;
  assign servo_in_flight = job_valid_q && job_kind_q == JobServo;
  assign servo_answer = answer && job_kind_q == JobServo && servo_sent_q && seq_q == SeqServo &&
      following;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      servo_sent_q <= 1'b0;
    end else if (!following || servo_answer) begin
      servo_sent_q <= 1'b0;
    end else if (issue_servo) begin
      servo_sent_q <= 1'b1;
    end
  end

  // Latest rate and increment. The clock unit holds the rate, so we follow
  // it whenever no change of ours is on its way. That also covers a reset on
  // either side.
  omp_ts_rate_t target_rate_q;
  logic         rate_valid_q;
  logic         underway;
  omp_ts_rate_t latest_rate;
  omp_ts_inc_t  latest_inc;

  assign underway = job_valid_q || pending_q || rate_valid_q;

  always_comb begin
    if (trim_taken) begin
      latest_rate = trim_i.rate;
    end else if (servo_rate_valid) begin
      latest_rate = servo_rate;
    end else if (underway) begin
      latest_rate = target_rate_q;
    end else begin
      latest_rate = clock_info_i.rate;
    end
    latest_inc = inc_load_i.valid ? inc_load_i.inc : clock_info_i.local_inc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_rate_q <= '0;
    end else if (!clock_running && !trim_taken) begin
      target_rate_q <= '0;
    end else begin
      target_rate_q <= latest_rate;
    end
  end

  // A reset of the clock unit alone puts it back to y = 0, and no request
  // made before it may bring the old rate back. A waiting request is dropped
  // once we see the reset, unless a newer one has come since.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_old_q <= 1'b0;
    end else if (inc_request) begin
      pending_old_q <= 1'b0;
    end else if (!clock_running) begin
      pending_old_q <= 1'b1;
    end
  end

  // Refresh after a core reset. The clock unit runs through a reset on rst_n
  // and can take a new local increment whose job that reset cut, so once we
  // see the clock unit running we ask for one job from its own increment and
  // rate. Any increment job issued while it runs will do, because its answer
  // is loaded with the rate it was computed for.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_q <= 1'b1;
    end else if (issue_inc && clock_running) begin
      refresh_q <= 1'b0;
    end
  end

  // An increment job in flight is judged by a flag that the clock unit's
  // reset clears at once, so the answer of a job issued before or during that
  // reset is dropped however short the reset was. The flag is only read into
  // the rate load, which goes to the clock unit while it is still in reset.
  logic inc_after_clock_reset_q;

  always_ff @(posedge clk_i or negedge time_rst_ni) begin
    if (!time_rst_ni) begin
      inc_after_clock_reset_q <= 1'b0;
    end else if (issue_inc) begin
      inc_after_clock_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_kind_q  <= JobIncrement;
      pending_q   <= 1'b0;
    end else begin
      if (issue_inc) begin
        job_valid_q <= 1'b1;
        job_kind_q  <= JobIncrement;
      end else if (issue_servo) begin
        job_valid_q <= 1'b1;
        job_kind_q  <= JobServo;
      end else if (answer) begin
        job_valid_q <= 1'b0;
      end
      pending_q <= inc_waiting && !issue_inc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_inc) begin
      job_first_q <= ServoWidth'(latest_inc);
      job_rate_q  <= latest_rate;
      job_sum_q   <= '0;
      job_gains_q <= '0;
    end else if (issue_servo) begin
      job_first_q <= feed_forward_q ? '0 : current_q.offset[ServoWidth-1:0];
      job_rate_q  <= current_q.rate_ratio;
      job_sum_q   <= feed_forward_q ? '0 : sum_q;
      job_gains_q <= {servo_ctrl_i.kp, servo_ctrl_i.ki};
    end
  end

  assign job_o.valid    = job_valid_q;
  assign job_o.kind     = job_kind_q;
  assign job_o.stamp    = '0;
  assign job_o.value[0] = ValueWidth'(job_first_q);
  assign job_o.value[1] = ValueWidth'(job_rate_q);
  assign job_o.value[2] = ValueWidth'(job_sum_q);
  assign job_o.value[3] = job_gains_q;

  // Rate load. An answer computed for a local increment that has since been
  // replaced is dropped, so the clock never runs a rate of the old increment
  // against the new one. A host write always brings a job of its own.
  logic         stale;
  logic         load;
  omp_ts_inc_t  rate_inc_q;
  omp_ts_rate_t rate_load_rate_q;

  assign stale = latest_inc != job_first_q[IncWidth-1:0] || !inc_after_clock_reset_q;
  assign load  = answer && job_kind_q == JobIncrement && !job_i.error && !stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_valid_q <= 1'b0;
    end else begin
      rate_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      rate_inc_q       <= job_i.value[0][IncWidth-1:0];
      rate_load_rate_q <= job_rate_q;
    end
  end

  assign rate_o.valid    = rate_valid_q;
  assign rate_o.rate     = rate_load_rate_q;
  assign rate_o.sync_inc = rate_inc_q;

  // Steps. The host steps only in grandmaster mode and the servo only
  // outside it.
  always_comb begin
    step_o = host_step_i;
    if (servo_step_valid) begin
      step_o = servo_step;
    end
  end

  // State and events. A stale result found while another arrives stale is
  // counted a cycle later.
  logic stale_event;
  logic stale_extra_q;

  assign stale_event = (accept && arrival_stale) || decide_stale || stale_extra_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_extra_q <= 1'b0;
    end else begin
      stale_extra_q <= accept && arrival_stale && decide_stale;
    end
  end

  assign info_o.locked         = locked_q;
  assign info_o.holdover       = holdover_q;
  assign info_o.offset         = offset_q;

  assign evt_o.stepped         = servo_step_valid;
  assign evt_o.stale           = stale_event;
  assign evt_o.lock_change     = lock_change_q;
  assign evt_o.holdover_change = holdover_change_q;

  // Magnitude of an offset folded by its sign against a threshold in 2^-16 ns
  function automatic logic below_thresh(input logic [ServoWidth-1:0] folded, input logic negative,
                                        input logic [ThreshWidth-1:0] thresh);
    logic high_zero;
    high_zero = folded[ServoWidth-1:ThreshWidth] == '0;
    return high_zero && (folded[ThreshWidth-1:0] < thresh ||
        (folded[ThreshWidth-1:0] == thresh && !negative));
  endfunction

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
    clock_info_i.sync_inc,
    servo_ctrl_i.sync_timeout,
    sync_info_i.slave_valid,
    sync_info_i.slave_port,
    sync_info_i.rate_ratio,
    job_i.value[1][ValueWidth-1:ServoWidth],
    job_i.value[2],
    job_i.value[3],
    job_i.stamp,
    wait_q.valid,
    current_q.valid
  };

`ifndef SYNTHESIS
  // verilog_format: off
  logic waiting;
  assign waiting = job_o.valid && !job_i.valid;

  job_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) waiting |=> $stable(job_o));
  answer_for_job_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) job_i.valid |-> job_o.valid);
  answer_fits_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      answer && job_kind_q == JobIncrement && !job_i.error |->
      job_i.value[0][ValueWidth-1:IncWidth] == '0);
  rate_from_answer_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) rate_o.valid |-> $past(answer));
  step_from_host_or_servo_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      step_o.valid |-> host_step_i.valid || servo_step_valid);
  host_or_servo_step_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      !(host_step_i.valid && servo_step_valid));
  servo_step_outside_grandmaster_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      servo_step_valid |-> !ctrl_i.grandmaster && !servo_step.set);
  servo_rate_bounded_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      servo_rate_valid |-> (servo_rate < 0 ? -servo_rate : servo_rate) <= RateWidth'(limit_q));
  servo_rate_outside_grandmaster_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      servo_rate_valid |-> !ctrl_i.grandmaster);
  sum_held_when_clamped_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      servo_rate_valid && (over_q || under_q) |=> $stable(sum_q));
  lock_needs_threshold_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      locked_d && !locked_q |-> decide_servo && within_lock_q);
  // verilog_format: on
`endif

endmodule
