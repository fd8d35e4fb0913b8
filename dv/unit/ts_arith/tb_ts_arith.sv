// Unit test of the arithmetic unit against wide integer arithmetic
module tb_ts_arith;
  import omp_pkg::*;
  import omp_ts_pkg::*;

  localparam omp_ts_cfg_t Cfg = '{
      num_ports: 8,
      window_depth: 8,
      tick_cycles: 8134,
      clock_period_ps: 1876
  };
  localparam int unsigned NumReq = num_requesters(Cfg.num_ports);
  localparam realtime ClockPeriod = 1.876ns;
  localparam int unsigned WatchdogCycles = 5_000;
  localparam int unsigned RandomJobs = 3_000;
  localparam int unsigned ResetRounds = 12;
  localparam int unsigned MinGoodAnswers = 100;

  // Cycles from valid to the start of service on an idle unit, and from
  // the start of service to the answer
  localparam longint StartDelay = 2;
  localparam longint CyclesRateRatio = 29;
  localparam longint CyclesLinkDelay = 16;
  localparam longint CyclesIncrement = 17;
  localparam longint CyclesSyncReceipt = 36;
  localparam longint CyclesFollowUp = 21;
  localparam longint CyclesServo = 18;
  localparam longint CyclesUnknown = 2;

  // Longest waits to the start of service at eight ports, every place
  // holding one job: every other place's job ahead of a non-urgent one, and
  // a rate ratio job, the Sync receipt and seven Follow_Up jobs ahead of a
  // Follow_Up job
  localparam longint NonUrgentWait = 1 + 8 * (CyclesRateRatio - 1) + 8 * (CyclesFollowUp - 1) +
      (CyclesSyncReceipt - 1);
  localparam longint UrgentWait = (CyclesRateRatio - 1) + (CyclesSyncReceipt - 1) +
      7 * (CyclesFollowUp - 1);

  typedef logic signed [127:0] wide_t;
  localparam wide_t UnitsPerNs = 128'sd65536;
  localparam wide_t UnitsPerSec = 128'sd1_000_000_000 * UnitsPerNs;
  localparam wide_t One = 128'sd1;
  localparam wide_t OffsetLimit = One <<< 31;
  localparam wide_t IntervalLimit = One <<< 47;
  localparam wide_t IncLimit = One <<< 36;
  localparam wide_t RateLimit = One <<< 33;
  localparam wide_t DelayLimit = One <<< 46;
  localparam wide_t CorrectionLimit = One <<< 62;
  localparam wide_t RatioLimit = One <<< 39;
  localparam wide_t ServoLimit = One <<< 45;
  localparam wide_t NrrLimit = wide_t'(NrrBound);
  localparam longint Never = -1_000_000;

  typedef struct packed {
    logic                                error;
    omp_ts_interval_t [NumJobValues-1:0] value;
    omp_ts_stamp_t                       stamp;
  } answer_t;

  logic                         clk;
  logic                         rst_n;
  omp_ts_job_req_t [NumReq-1:0] req;
  omp_ts_job_rsp_t [NumReq-1:0] rsp;

  omp_ts_arith #(
      .CFG   (Cfg),
      .NumReq(NumReq)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .rsp_o (rsp)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Reference model
  function automatic wide_t stamp_units(input omp_ts_stamp_t stamp);
    return wide_t'(stamp.sec) * UnitsPerSec + wide_t'(stamp.ns) * UnitsPerNs + wide_t'(stamp.frac);
  endfunction

  function automatic omp_ts_stamp_t stamp_of(input wide_t total);
    omp_ts_stamp_t stamp;
    stamp.sec  = SecWidth'(total / UnitsPerSec);
    stamp.ns   = NsWidth'((total % UnitsPerSec) / UnitsPerNs);
    stamp.frac = StampFracWidth'(total % UnitsPerNs);
    return stamp;
  endfunction

  function automatic wide_t stamp_diff(input omp_ts_stamp_t a, input omp_ts_stamp_t b,
                                       inout logic error);
    wide_t seconds;
    seconds = wide_t'(a.sec) - wide_t'(b.sec);
    if (seconds > 127 || seconds < -127) begin
      error = 1'b1;
    end
    return stamp_units(a) - stamp_units(b);
  endfunction

  function automatic int unsigned bit_length(input wide_t value);
    for (int b = 127; b >= 0; b--) begin
      if (value[b]) begin
        return b + 1;
      end
    end
    return 0;
  endfunction

  function automatic wide_t magnitude(input wide_t value);
    return value < 0 ? -value : value;
  endfunction

  function automatic logic fits_signed(input wide_t value, input int unsigned width);
    return value >= -(One <<< (width - 1)) && value < (One <<< (width - 1));
  endfunction

  function automatic logic fits_unsigned(input wide_t value, input int unsigned width);
    return value >= 0 && value < (One <<< width);
  endfunction

  function automatic wide_t rate_product(input wide_t value, input wide_t rate);
    return (value * rate) >>> 41;
  endfunction

  // Rate ratio of the Sync receipt, link delay in local time and the
  // interval from the origin to the Sync's ingress
  function automatic wide_t receipt_ratio(input wide_t cum, input wide_t nrr);
    return cum + nrr + rate_product(cum, nrr);
  endfunction

  function automatic wide_t receipt_delay(input wide_t delay, input wide_t nrr);
    return delay - rate_product(delay, nrr);
  endfunction

  int unsigned errors;

  function automatic answer_t model_sync_receipt(input omp_ts_job_req_t job);
    answer_t       answer;
    wide_t         correction;
    wide_t         delay;
    wide_t         nrr;
    wide_t         cum;
    wide_t         ratio;
    wide_t         local_delay;
    wide_t         interval;
    wide_t         offset;
    omp_ts_stamp_t gm_time;
    logic          far;
    correction  = wide_t'(job.value[0]);
    delay       = wide_t'(job.value[1]);
    nrr         = wide_t'(job.value[2]);
    cum         = wide_t'(job.value[3]);
    answer      = '0;
    ratio       = receipt_ratio(cum, nrr);
    local_delay = receipt_delay(delay, nrr);
    interval    = correction + local_delay + rate_product(local_delay, ratio);
    if (!fits_signed(cum, 32) || !fits_signed(nrr, 32) || !fits_signed(delay, 47) ||
        interval < 0 || interval >= UnitsPerSec || 32'(job.stamp[1].ns) >= NsPerSecond) begin
      answer.error = 1'b1;
      return answer;
    end
    gm_time = stamp_of(stamp_units(job.stamp[1]) + interval);
    far     = 1'b0;
    offset  = stamp_diff(job.stamp[0], gm_time, far);
    answer.value[0] = far ? '0 : omp_ts_interval_t'(offset);
    answer.value[1] = omp_ts_interval_t'(ratio);
    answer.value[2] = omp_ts_interval_t'(local_delay);
    answer.value[3] = omp_ts_interval_t'(far);
    answer.stamp    = gm_time;
    return answer;
  endfunction

  function automatic answer_t model_follow_up(input omp_ts_job_req_t job);
    answer_t answer;
    wide_t   correction;
    wide_t   ratio;
    wide_t   residence;
    logic    error;
    correction = wide_t'(job.value[0]);
    ratio      = wide_t'(job.value[1]);
    answer     = '0;
    error      = 1'b0;
    residence  = stamp_diff(job.stamp[0], job.stamp[1], error) + wide_t'(job.value[2]);
    if (error || !fits_signed(ratio, 40) || !fits_signed(correction, 63) ||
        !fits_unsigned(residence, 47)) begin
      answer.error = 1'b1;
      return answer;
    end
    answer.value[0] = omp_ts_interval_t'(correction + residence + rate_product(residence, ratio));
    return answer;
  endfunction

  function automatic answer_t model_servo(input omp_ts_job_req_t job);
    answer_t answer;
    wide_t   offset;
    wide_t   ratio;
    wide_t   sum;
    wide_t   kp;
    wide_t   ki;
    offset = wide_t'(job.value[0]);
    ratio  = wide_t'(job.value[1]);
    sum    = wide_t'(job.value[2]) + offset;
    kp     = wide_t'(job.value[3][63:32]);
    ki     = wide_t'(job.value[3][31:0]);
    answer = '0;
    if (!fits_signed(offset, 46) || !fits_signed(sum, 46) || !fits_signed(ratio, 40)) begin
      answer.error = 1'b1;
      return answer;
    end
    answer.value[0] = omp_ts_interval_t'(ratio - ((kp * offset) >>> 16) - ((ki * sum) >>> 16));
    answer.value[1] = omp_ts_interval_t'(sum);
    return answer;
  endfunction

  function automatic answer_t model(input omp_ts_job_req_t job);
    answer_t     answer;
    logic        error;
    wide_t       dt3;
    wide_t       dt4;
    wide_t       divisor;
    wide_t       result;
    wide_t       exact;
    wide_t       rate;
    wide_t       inc;
    int unsigned shift;
    case (job.kind)
      JobSyncReceipt: return model_sync_receipt(job);
      JobFollowUp:    return model_follow_up(job);
      JobServo:       return model_servo(job);
      default:        ;
    endcase
    error  = 1'b0;
    result = 0;
    case (job.kind)
      JobRateRatio: begin
        dt3 = stamp_diff(job.stamp[0], job.stamp[1], error);
        dt4 = stamp_diff(job.stamp[2], job.stamp[3], error);
        if (dt4 <= 0) begin
          error = 1'b1;
        end else begin
          shift   = bit_length(dt4) > 32 ? bit_length(dt4) - 32 : 0;
          divisor = dt4 >>> shift;
          result  = ((dt3 - dt4) <<< (41 - shift)) / divisor;
          if (result >= OffsetLimit || result <= -OffsetLimit) begin
            error = 1'b1;
          end
          // the shortened divisor must stay inside the specification's bound
          exact = ((dt3 - dt4) <<< 41) / dt4;
          if (!error && magnitude(result - exact) > (magnitude(exact) >>> 31) + 1) begin
            errors++;
            $error("rate ratio %0d is too far from the exact %0d", result, exact);
          end
        end
      end
      JobLinkDelay: begin
        rate = wide_t'(job.value[0]);
        if (rate >= OffsetLimit || rate < -OffsetLimit) begin
          error = 1'b1;
        end
        dt3 = stamp_diff(job.stamp[0], job.stamp[1], error);
        dt4 = stamp_diff(job.stamp[2], job.stamp[3], error);
        if (dt3 < 0 || dt3 >= IntervalLimit || dt4 < 0 || dt4 >= IntervalLimit) begin
          error = 1'b1;
        end
        result = (dt3 + ((dt3 * rate) >>> 41) - dt4) >>> 1;
      end
      JobIncrement: begin
        inc  = wide_t'(job.value[0]);
        rate = wide_t'(job.value[1]);
        if (inc < 0 || inc >= IncLimit || rate < -RateLimit || rate >= RateLimit) begin
          error = 1'b1;
        end
        result = inc + ((inc * rate) >>> 41);
        if (result < 0 || result >= IncLimit) begin
          error = 1'b1;
        end
      end
      default: begin
        error = 1'b1;
      end
    endcase
    answer          = '0;
    answer.error    = error;
    answer.value[0] = error ? '0 : omp_ts_interval_t'(result);
    return answer;
  endfunction

  function automatic longint service_cycles(input omp_ts_job_e kind);
    case (kind)
      JobRateRatio:   return CyclesRateRatio;
      JobLinkDelay:   return CyclesLinkDelay;
      JobIncrement:   return CyclesIncrement;
      JobSyncReceipt: return CyclesSyncReceipt;
      JobFollowUp:    return CyclesFollowUp;
      JobServo:       return CyclesServo;
      default:        return CyclesUnknown;
    endcase
  endfunction

  // Requesters. Each place presents the jobs of its plan in order, each
  // after its delay in cycles from the answer of the one before, or from
  // the cycle the plan was filled.
  typedef struct {
    omp_ts_job_req_t job;
    int unsigned     delay;
  } plan_t;

  plan_t       plan          [NumReq] [$];
  logic        pending       [NumReq];
  logic        armed         [NumReq];
  int unsigned delay_left    [NumReq];
  longint      arrival       [NumReq];
  logic        urgent        [NumReq];
  answer_t     expected      [NumReq];
  longint      last_wait     [NumReq];
  longint      last_turn     [NumReq];
  longint      cycle;
  longint      last_answer;
  longint      quiet_cycles;
  int unsigned reset_left;
  logic        keep_on_reset [NumReq];
  int unsigned answers;
  int unsigned error_answers;
  int unsigned far_answers;
  int unsigned kind_answers  [     8];
  int unsigned kind_good     [     8];
  longint      measured      [     8];
  longint      worst_wait;
  longint      worst_urgent_wait;

  function automatic logic ahead(input int unsigned other, input int unsigned place);
    if (urgent[other] != urgent[place]) begin
      return urgent[other];
    end
    return arrival[other] < arrival[place] || (arrival[other] == arrival[place] && other < place);
  endfunction

  task automatic check_answer(input int unsigned place);
    longint start;
    longint service;
    start = arrival[place] + StartDelay;
    if (last_answer - 1 > start) begin
      start = last_answer - 1;
    end
    service = cycle - start;
    measured[req[place].kind] = service;
    last_wait[place] = start - arrival[place];
    last_turn[place] = cycle - arrival[place];
    if (!urgent[place] && last_wait[place] > worst_wait) begin
      worst_wait = last_wait[place];
    end
    if (urgent[place] && last_wait[place] > worst_urgent_wait) begin
      worst_urgent_wait = last_wait[place];
    end
    if (service != service_cycles(req[place].kind)) begin
      errors++;
      $error("place %0d kind %0d: answered %0d cycles after the start of service, expected %0d",
             place, req[place].kind, service, service_cycles(req[place].kind));
    end
    for (int unsigned other = 0; other < NumReq; other++) begin
      if (other != place && pending[other] && arrival[other] <= start - StartDelay && ahead(
              other, place
          )) begin
        errors++;
        $error("place %0d served at cycle %0d ahead of place %0d (arrivals %0d and %0d)", place,
               start, other, arrival[place], arrival[other]);
      end
    end
    if (rsp[place].error !== expected[place].error || rsp[place].value !== expected[place].value ||
        rsp[place].stamp !== expected[place].stamp) begin
      errors++;
      $error("place %0d kind %0d: answer error %0b values %0d %0d %0d %0d stamp %0h", place,
             req[place].kind, rsp[place].error, rsp[place].value[0], rsp[place].value[1],
             rsp[place].value[2], rsp[place].value[3], rsp[place].stamp);
      $display("  expected error %0b values %0d %0d %0d %0d stamp %0h", expected[place].error,
               expected[place].value[0], expected[place].value[1], expected[place].value[2],
               expected[place].value[3], expected[place].stamp);
    end
    answers++;
    kind_answers[req[place].kind]++;
    if (expected[place].error) begin
      error_answers++;
    end else begin
      kind_good[req[place].kind]++;
      if (req[place].kind == JobSyncReceipt && expected[place].value[3] != 0) begin
        far_answers++;
      end
    end
    last_answer = cycle;
  endtask

  // Every input of the unit is driven here, once per edge
  always @(posedge clk) begin
    omp_ts_job_req_t drive;
    plan_t           entry;
    int unsigned     answered;
    answered = 0;
    for (int unsigned place = 0; place < NumReq; place++) begin
      drive = req[place];
      if (rsp[place].valid === 1'b1) begin
        answered++;
        if (!pending[place]) begin
          errors++;
          $error("answer to place %0d, which holds no job", place);
        end else begin
          check_answer(place);
        end
        pending[place] = 1'b0;
        drive = '0;
      end else if (rsp[place].valid !== 1'b0 && rst_n) begin
        errors++;
        $error("answer valid of place %0d unknown", place);
      end

      if (reset_left > 0) begin
        if (!keep_on_reset[place]) begin
          pending[place] = 1'b0;
          drive          = '0;
        end
      end else if (!rst_n) begin
        if (pending[place]) begin
          arrival[place] = cycle + 1;
        end
      end else if (!pending[place] && plan[place].size() > 0) begin
        if (!armed[place]) begin
          armed[place]      = 1'b1;
          delay_left[place] = plan[place][0].delay;
        end
        if (delay_left[place] == 0) begin
          entry           = plan[place].pop_front();
          drive           = entry.job;
          drive.valid     = 1'b1;
          expected[place] = model(drive);
          pending[place]  = 1'b1;
          armed[place]    = 1'b0;
          arrival[place]  = cycle + 1;
          urgent[place]   = job_urgent(drive.kind);
        end else begin
          delay_left[place]--;
        end
      end
      req[place] <= drive;
    end

    if (answered > 1) begin
      errors++;
      $error("%0d answers in one cycle", answered);
    end

    if (reset_left > 0) begin
      rst_n <= 1'b0;
      reset_left--;
      last_answer = Never;
    end else begin
      rst_n <= 1'b1;
    end

    if (answered > 0 || !rst_n || !pending.or()) begin
      quiet_cycles = 0;
    end else begin
      quiet_cycles++;
    end
    if (quiet_cycles > longint'(WatchdogCycles)) begin
      $fatal(1, "watchdog: no answer for %0d cycles", quiet_cycles);
    end
    cycle++;
  end

  // Every time difference of the datapath, including those whose error no
  // job type can show (seconds 128 apart backwards)
  typedef struct {
    logic  error;
    wide_t diff;
  } tdiff_t;

  tdiff_t      tdiff_expected[$];
  int unsigned tdiff_checks;

  always @(posedge clk) begin
    tdiff_t expected_diff;
    if (!rst_n) begin
      tdiff_expected.delete();
    end else begin
      if (u_dut.u_tdiff.valid_o) begin
        expected_diff = tdiff_expected.pop_front();
        tdiff_checks++;
        if (u_dut.u_tdiff.error_o !== expected_diff.error ||
            (!expected_diff.error && wide_t'(u_dut.u_tdiff.diff_o) != expected_diff.diff)) begin
          errors++;
          $error("time difference %0d error %0b, expected %0d error %0b", u_dut.u_tdiff.diff_o,
                 u_dut.u_tdiff.error_o, expected_diff.diff, expected_diff.error);
        end
      end
      if (u_dut.u_tdiff.valid_i) begin
        expected_diff.error = 1'b0;
        expected_diff.diff =
            stamp_diff(u_dut.u_tdiff.minuend_i, u_dut.u_tdiff.subtrahend_i, expected_diff.error);
        tdiff_expected.push_back(expected_diff);
      end
    end
  end

  // Operands
  function automatic wide_t random_bits(input int unsigned width);
    wide_t value;
    value = wide_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    return (width >= 127) ? value & ~(One <<< 127) : value & ((One <<< width) - 1);
  endfunction

  function automatic logic coin();
    return $urandom_range(0, 1) == 1;
  endfunction

  function automatic wide_t random_signed(input int unsigned width);
    return random_bits(width) - (One <<< (width - 1));
  endfunction

  function automatic wide_t random_base();
    return wide_t'($urandom_range(1_000, 32'hFFFF_FFFF)) * (One <<< $urandom_range(0, 14)) *
        UnitsPerSec + random_bits(60) % UnitsPerSec;
  endfunction

  function automatic omp_ts_job_req_t make_job(
      input omp_ts_job_e kind, input wide_t first_new, input wide_t first_old,
      input wide_t second_new, input wide_t second_old, input wide_t value0, input wide_t value1);
    omp_ts_job_req_t job;
    job          = '0;
    job.kind     = kind;
    job.stamp[0] = stamp_of(first_new);
    job.stamp[1] = stamp_of(first_old);
    job.stamp[2] = stamp_of(second_new);
    job.stamp[3] = stamp_of(second_old);
    job.value[0] = omp_ts_interval_t'(value0);
    job.value[1] = omp_ts_interval_t'(value1);
    job.value[2] = omp_ts_interval_t'(random_bits(64));
    job.value[3] = omp_ts_interval_t'(random_bits(64));
    return job;
  endfunction

  // Numerator that puts the rate ratio on exactly the given offset. The
  // divisor must have at least 42 significant bits.
  function automatic wide_t numerator_for(input wide_t dt4, input wide_t offset);
    int unsigned shift;
    wide_t       divisor;
    wide_t       step;
    wide_t       size;
    shift   = bit_length(dt4) - 32;
    divisor = dt4 >>> shift;
    step    = One <<< (41 - shift);
    size    = (magnitude(offset) * divisor + step - 1) / step;
    return offset < 0 ? -size : size;
  endfunction

  function automatic omp_ts_job_req_t rate_ratio_job(input wide_t dt3, input wide_t dt4);
    wide_t t3_old;
    wide_t t4_old;
    t3_old = random_base();
    t4_old = random_base();
    return make_job(
        JobRateRatio, t3_old + dt3, t3_old, t4_old + dt4, t4_old, random_bits(64), random_bits(64)
    );
  endfunction

  function automatic omp_ts_job_req_t link_delay_job(input wide_t d41, input wide_t d32,
                                                     input wide_t rate);
    wide_t t1;
    wide_t t2;
    t1 = random_base();
    t2 = random_base();
    return make_job(JobLinkDelay, t1 + d41, t1, t2 + d32, t2, rate, random_bits(64));
  endfunction

  function automatic omp_ts_job_req_t increment_job(input wide_t inc, input wide_t rate);
    wide_t t1;
    t1 = random_base();
    return make_job(JobIncrement, t1, t1, t1, t1, inc, rate);
  endfunction

  function automatic wide_t random_dt4();
    case ($urandom_range(
        0, 9
    ))
      0: return wide_t'($urandom_range(1, 16));
      1: return random_bits($urandom_range(1, 32)) + 1;
      2: return random_bits($urandom_range(33, 47));
      3, 4: return random_bits(60) % (126 * UnitsPerSec) + 1;
      5: return -random_bits($urandom_range(0, 40));
      6: return (One <<< $urandom_range(0, 52)) - wide_t'($urandom_range(0, 1));
      default: return wide_t'($urandom_range(1, 1000)) * (One <<< 27) + random_bits(20);
    endcase
  endfunction

  function automatic omp_ts_job_req_t random_rate_ratio();
    wide_t dt4;
    wide_t dt3;
    wide_t offset;
    dt4 = random_dt4();
    case ($urandom_range(
        0, 7
    ))
      0: dt3 = dt4;
      1: dt3 = random_signed(48);
      2: begin
        offset = random_signed(33);
        dt3    = dt4 + (dt4 * offset >>> 41);
      end
      3: begin
        if (dt4 >= (One <<< 41)) begin
          offset = (coin() ? OffsetLimit - 1 : OffsetLimit) + random_signed(2);
          offset = coin() ? offset : -offset;
          dt3    = dt4 + numerator_for(dt4, offset);
        end else begin
          dt3 = dt4 + random_signed(12);
        end
      end
      default: begin
        offset = random_signed(31);
        dt3    = dt4 + (dt4 * offset >>> 41) + random_signed(4);
      end
    endcase
    return rate_ratio_job(dt3, dt4);
  endfunction

  function automatic wide_t random_interval();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return IntervalLimit - 1 - random_bits(3);
      2: return IntervalLimit + random_bits(3);
      3: return -random_bits($urandom_range(0, 30)) - 1;
      4: return random_bits(47);
      default: return random_bits($urandom_range(1, 46));
    endcase
  endfunction

  function automatic wide_t random_rate_offset();
    case ($urandom_range(
        0, 9
    ))
      0: return OffsetLimit - 1;
      1: return -(OffsetLimit - 1);
      2: return -OffsetLimit;
      3: return OffsetLimit + random_bits(4);
      4: return random_signed(40);
      5: return wide_t'($urandom_range(0, 439_804_651)) * (coin() ? 1 : -1);
      default: return random_signed(32);
    endcase
  endfunction

  function automatic omp_ts_job_req_t random_link_delay();
    wide_t d41;
    wide_t d32;
    d41 = random_interval();
    case ($urandom_range(
        0, 4
    ))
      0: d32 = random_interval();
      1: d32 = d41;
      default: d32 = d41 > 0 ? random_bits(60) % d41 : random_interval();
    endcase
    return link_delay_job(d41, d32, random_rate_offset());
  endfunction

  function automatic omp_ts_job_req_t random_increment();
    wide_t inc;
    wide_t rate;
    case ($urandom_range(
        0, 9
    ))
      0: inc = 0;
      1: inc = IncLimit - 1;
      2: inc = IncLimit + random_bits(4);
      3: inc = -random_bits(8) - 1;
      4: inc = 128'sh1_E041_8937;
      default: inc = random_bits(36);
    endcase
    case ($urandom_range(
        0, 9
    ))
      0: rate = RateLimit - 1;
      1: rate = -(RateLimit - 1);
      2: rate = -RateLimit;
      3: rate = RateLimit + random_bits(3);
      4: rate = random_signed(45);
      5: rate = wide_t'($urandom_range(0, 32'd2_199_023_256)) * (coin() ? 1 : -1);
      default: rate = random_signed(34);
    endcase
    return increment_job(inc, rate);
  endfunction

  // Sync receipt operands around the limits. The correction is chosen to
  // put the interval on the wanted value, and the ingress the wanted number
  // of seconds from the grandmaster time (or an offset from it).
  function automatic wide_t random_cum();
    case ($urandom_range(
        0, 11
    ))
      0: return 0;
      1: return OffsetLimit - 1;
      2: return -OffsetLimit;
      3: return OffsetLimit + random_bits(3);
      4: return -OffsetLimit - 1 - random_bits(3);
      5, 6: return random_signed(32);
      default: return random_signed(31) % (4 * NrrLimit);
    endcase
  endfunction

  function automatic wide_t random_nrr();
    case ($urandom_range(
        0, 11
    ))
      0: return 0;
      1: return OffsetLimit - 1;
      2: return -OffsetLimit;
      3: return OffsetLimit + random_bits(3);
      4: return random_signed(32);
      5: return coin() ? NrrLimit : -NrrLimit;
      default: return random_signed(30) % NrrLimit;
    endcase
  endfunction

  function automatic wide_t random_delay();
    case ($urandom_range(
        0, 11
    ))
      0: return 0;
      1: return DelayLimit - 1;
      2: return -DelayLimit;
      3: return DelayLimit + random_bits(3);
      4: return -DelayLimit - 1 - random_bits(3);
      5: return random_bits(36);
      6: return -random_bits(20);
      default: return random_bits($urandom_range(1, 34));
    endcase
  endfunction

  function automatic wide_t random_receipt_interval();
    case ($urandom_range(
        0, 11
    ))
      0: return 0;
      1: return UnitsPerSec - 1;
      2: return UnitsPerSec + random_bits(2);
      3: return -1 - random_bits(2);
      4: return random_bits(16);
      5: return UnitsPerSec - 1 - random_bits(16);
      default: return random_bits(60) % UnitsPerSec;
    endcase
  endfunction

  function automatic omp_ts_stamp_t random_origin();
    omp_ts_stamp_t origin;
    origin      = stamp_of(random_base());
    origin.frac = '0;
    case ($urandom_range(
        0, 11
    ))
      0: origin.ns = NsWidth'(NsPerSecond - 1);
      1: origin.ns = NsWidth'(NsPerSecond - 1 - $urandom_range(0, 1000));
      2: origin.frac = StampFracWidth'($urandom());
      3: origin.ns = NsWidth'(NsPerSecond + $urandom_range(0, 3));
      4: origin.ns = {NsWidth{1'b1}};
      5: begin
        origin.sec = {SecWidth{1'b1}};
        origin.ns  = NsWidth'(NsPerSecond - 1 - $urandom_range(0, 3));
      end
      6: origin.ns = '0;
      default: ;
    endcase
    return origin;
  endfunction

  function automatic omp_ts_job_req_t sync_receipt_job(
      input omp_ts_stamp_t ingress, input omp_ts_stamp_t origin, input wide_t correction,
      input wide_t delay, input wide_t nrr, input wide_t cum);
    omp_ts_job_req_t job;
    job          = '0;
    job.kind     = JobSyncReceipt;
    job.stamp[0] = ingress;
    job.stamp[1] = origin;
    job.stamp[2] = stamp_of(random_base());
    job.stamp[3] = stamp_of(random_base());
    job.value[0] = omp_ts_interval_t'(correction);
    job.value[1] = omp_ts_interval_t'(delay);
    job.value[2] = omp_ts_interval_t'(nrr);
    job.value[3] = omp_ts_interval_t'(cum);
    return job;
  endfunction

  // apart: seconds of the ingress past the grandmaster time, or with
  // use_offset the exact offset
  function automatic omp_ts_job_req_t sync_receipt_at(
      input omp_ts_stamp_t origin, input wide_t interval, input wide_t delay, input wide_t nrr,
      input wide_t cum, input logic use_offset, input wide_t offset, input int apart);
    wide_t         ratio;
    wide_t         local_delay;
    wide_t         correction;
    omp_ts_stamp_t gm_time;
    omp_ts_stamp_t ingress;
    ratio       = receipt_ratio(cum, nrr);
    local_delay = receipt_delay(delay, nrr);
    correction  = interval - local_delay - rate_product(local_delay, ratio);
    gm_time     = stamp_of(stamp_units(origin) + (interval > 0 ? interval : 0));
    if (use_offset) begin
      ingress = stamp_of(magnitude(stamp_units(gm_time) + offset));
    end else begin
      ingress      = stamp_of(random_bits(60) % UnitsPerSec);
      ingress.sec  = SecWidth'(wide_t'(gm_time.sec) + wide_t'(apart));
    end
    return sync_receipt_job(ingress, origin, correction, delay, nrr, cum);
  endfunction

  function automatic omp_ts_job_req_t random_sync_receipt();
    omp_ts_job_req_t job;
    wide_t           offset;
    int              apart;
    logic            use_offset;
    use_offset = 1'b1;
    apart      = 0;
    case ($urandom_range(
        0, 9
    ))
      0: offset = 0;
      1: offset = random_signed(64) % (100 * UnitsPerSec);
      2: begin
        use_offset = 1'b0;
        apart      = $urandom_range(125, 130) * (coin() ? 1 : -1);
      end
      3: begin
        use_offset = 1'b0;
        apart      = $urandom_range(0, 20_000) - 10_000;
      end
      default: offset = random_signed($urandom_range(8, 48));
    endcase
    job = sync_receipt_at(random_origin(), random_receipt_interval(), random_delay(), random_nrr(),
                          random_cum(), use_offset, offset, apart);
    if ($urandom_range(0, 15) == 0) begin
      job.value[0] = omp_ts_interval_t'(coin() ? random_bits(64) :
                                        (coin() ? CorrectionLimit : -CorrectionLimit - 1));
    end
    return job;
  endfunction

  // Follow_Up operands: a residence from the Sync's ingress to a Master
  // Sync's egress, and the link delay that completes it
  function automatic omp_ts_job_req_t follow_up_job(input omp_ts_stamp_t egress,
                                                    input omp_ts_stamp_t ingress,
                                                    input wide_t correction, input wide_t ratio,
                                                    input wide_t local_delay);
    omp_ts_job_req_t job;
    job          = '0;
    job.kind     = JobFollowUp;
    job.stamp[0] = egress;
    job.stamp[1] = ingress;
    job.stamp[2] = stamp_of(random_base());
    job.stamp[3] = stamp_of(random_base());
    job.value[0] = omp_ts_interval_t'(correction);
    job.value[1] = omp_ts_interval_t'(ratio);
    job.value[2] = omp_ts_interval_t'(local_delay);
    job.value[3] = omp_ts_interval_t'(random_bits(64));
    return job;
  endfunction

  function automatic omp_ts_job_req_t follow_up_with(input wide_t residence, input wide_t span,
                                                     input wide_t correction, input wide_t ratio);
    wide_t ingress;
    ingress = random_base();
    return follow_up_job(stamp_of(ingress + span), stamp_of(ingress), correction, ratio,
                         residence - span);
  endfunction

  function automatic wide_t random_ratio();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return RatioLimit - 1;
      2: return -RatioLimit;
      3: return coin() ? RatioLimit + random_bits(2) : -RatioLimit - 1 - random_bits(2);
      4: return random_signed(40);
      default: return random_signed(33);
    endcase
  endfunction

  function automatic wide_t random_correction();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return CorrectionLimit - 1;
      2: return -CorrectionLimit;
      3: return coin() ? CorrectionLimit + random_bits(2) : -CorrectionLimit - 1 - random_bits(2);
      4: return random_signed(63);
      default: return random_bits($urandom_range(1, 50));
    endcase
  endfunction

  function automatic omp_ts_job_req_t random_follow_up();
    omp_ts_job_req_t job;
    omp_ts_stamp_t   ingress;
    omp_ts_stamp_t   egress;
    wide_t           residence;
    wide_t           span;
    logic            error;
    case ($urandom_range(
        0, 9
    ))
      0: residence = 0;
      1: residence = IntervalLimit - 1;
      2: residence = IntervalLimit + random_bits(2);
      3: residence = -1 - random_bits(2);
      4: residence = random_bits(47);
      default: residence = random_bits($urandom_range(16, 40));
    endcase
    case ($urandom_range(
        0, 9
    ))
      0: span = 0;
      1: span = -random_bits(40);
      2: span = random_signed(56);
      default: span = random_bits($urandom_range(10, 44));
    endcase
    job = follow_up_with(residence, span, random_correction(), random_ratio());
    if ($urandom_range(0, 7) == 0) begin
      ingress    = stamp_of(random_base());
      egress     = stamp_of(random_bits(60) % UnitsPerSec);
      egress.sec = SecWidth'(wide_t'(ingress.sec) + $urandom_range(125, 130) * (coin() ? 1 : -1));
      error      = 1'b0;
      span       = stamp_diff(egress, ingress, error);
      job.stamp[0] = egress;
      job.stamp[1] = ingress;
      job.value[2] = omp_ts_interval_t'(residence - span);
    end
    return job;
  endfunction

  // Servo operands: offset, rate ratio, the sum before this offset and the
  // two gains
  function automatic omp_ts_job_req_t servo_job(input wide_t offset, input wide_t ratio,
                                                input wide_t sum, input logic [31:0] kp,
                                                input logic [31:0] ki);
    omp_ts_job_req_t job;
    job          = '0;
    job.kind     = JobServo;
    job.stamp[0] = stamp_of(random_base());
    job.stamp[1] = stamp_of(random_base());
    job.stamp[2] = stamp_of(random_base());
    job.stamp[3] = stamp_of(random_base());
    job.value[0] = omp_ts_interval_t'(offset);
    job.value[1] = omp_ts_interval_t'(ratio);
    job.value[2] = omp_ts_interval_t'(sum);
    job.value[3] = {kp, ki};
    return job;
  endfunction

  function automatic wide_t random_servo_value();
    case ($urandom_range(
        0, 11
    ))
      0: return 0;
      1: return ServoLimit - 1;
      2: return -ServoLimit;
      3: return ServoLimit + random_bits(2);
      4: return -ServoLimit - 1 - random_bits(2);
      5: return random_signed(64);
      6: return random_signed(46);
      default: return random_signed($urandom_range(2, 40));
    endcase
  endfunction

  function automatic logic [31:0] random_gain();
    case ($urandom_range(
        0, 7
    ))
      0: return '0;
      1: return '1;
      2: return 32'h8000_0000;
      3: return $urandom();
      default: return 32'($urandom_range(0, 1 << $urandom_range(0, 24)));
    endcase
  endfunction

  function automatic omp_ts_job_req_t random_servo();
    wide_t offset;
    wide_t sum;
    offset = random_servo_value();
    sum    = random_servo_value();
    return servo_job(offset, random_ratio(), coin() ? sum - offset : sum, random_gain(),
                     random_gain());
  endfunction

  function automatic omp_ts_job_req_t random_unknown();
    omp_ts_job_req_t job;
    job      = rate_ratio_job(random_bits(40), random_bits(40) + 1);
    job.kind = omp_ts_job_e'(coin() ? 3'd6 : 3'd7);
    return job;
  endfunction

  function automatic omp_ts_job_req_t random_job();
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2, 3: return random_rate_ratio();
      4, 5, 6, 7: return random_link_delay();
      8, 9: return random_increment();
      10, 11, 12: return random_sync_receipt();
      13, 14, 15: return random_follow_up();
      16, 17, 18: return random_servo();
      default: return random_unknown();
    endcase
  endfunction

  // A job of the kind that the place sends in the system
  function automatic omp_ts_job_req_t place_job(input int unsigned place);
    if (place < Cfg.num_ports) begin
      return coin() ? random_rate_ratio() : random_link_delay();
    end else if (place < req_slave(Cfg.num_ports)) begin
      return random_follow_up();
    end else if (place == req_slave(Cfg.num_ports)) begin
      return random_sync_receipt();
    end
    return coin() ? random_servo() : random_increment();
  endfunction

  // Scenario helpers
  task automatic push(input int unsigned place, input omp_ts_job_req_t job,
                      input int unsigned delay);
    plan[place].push_back('{job: job, delay: delay});
  endtask

  function automatic logic all_idle();
    for (int unsigned place = 0; place < NumReq; place++) begin
      if (pending[place] || plan[place].size() > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_idle();
    do begin
      @(negedge clk);
    end while (!all_idle());
    repeat (2) @(negedge clk);
  endtask

  task automatic run_alone(input int unsigned place, input omp_ts_job_req_t job);
    push(place, job, 0);
    wait_idle();
  endtask

  function automatic omp_ts_stamp_t plain_origin();
    omp_ts_stamp_t origin;
    origin      = stamp_of(random_base());
    origin.frac = '0;
    return origin;
  endfunction

  // Each job type alone on an idle unit
  task automatic service_times();
    run_alone(0, rate_ratio_job(UnitsPerSec / 1000 + 12_345, UnitsPerSec / 1000));
    run_alone(3, link_delay_job(One <<< 30, One <<< 20, 1_000_000));
    run_alone(NumReq - 1, increment_job(128'sh1_E041_8937, -5_000_000));
    run_alone(req_slave(Cfg.num_ports), sync_receipt_at(plain_origin(), UnitsPerSec / 3,
                                                        One <<< 25, 1_000_000, -3_000_000,
                                                        1'b1, 123_456_789, 0));
    run_alone(req_master(Cfg.num_ports, 2), follow_up_with(One <<< 40, One <<< 39, 1_000, 4_000_000));
    run_alone(req_servo(Cfg.num_ports), servo_job(1_000_000, 2_000_000, -5_000_000, 32'd4096,
                                                  32'd64));
    run_alone(NumReq - 2, random_unknown());
    $display("service cycles: rate ratio %0d, link delay %0d, increment %0d", measured[JobRateRatio],
             measured[JobLinkDelay], measured[JobIncrement]);
    $display("service cycles: Sync receipt %0d, Follow_Up %0d, servo %0d, unknown kinds %0d",
             measured[JobSyncReceipt], measured[JobFollowUp], measured[JobServo],
             measured[6] + measured[7]);
    $display("cycles from valid to the start of service when idle: %0d", last_wait[NumReq-2]);
  endtask

  task automatic rate_edge_cases();
    omp_ts_stamp_t   a;
    omp_ts_stamp_t   b;
    omp_ts_job_req_t job;
    wide_t           dt4;

    // divisor tiny, zero and negative
    run_alone(1, rate_ratio_job(1, 1));
    run_alone(1, rate_ratio_job(2, 1));
    run_alone(1, rate_ratio_job(1, 0));
    run_alone(1, rate_ratio_job(5, -1));
    run_alone(1, rate_ratio_job(OffsetLimit, OffsetLimit));

    // divisor huge, offsets at the limits either side
    dt4 = 126 * UnitsPerSec + 999_999_999 * UnitsPerNs;
    run_alone(2, rate_ratio_job(dt4 + numerator_for(dt4, OffsetLimit - 1), dt4));
    run_alone(2, rate_ratio_job(dt4 + numerator_for(dt4, -(OffsetLimit - 1)), dt4));
    run_alone(2, rate_ratio_job(dt4 + numerator_for(dt4, OffsetLimit), dt4));
    run_alone(2, rate_ratio_job(dt4 + numerator_for(dt4, -OffsetLimit), dt4));
    dt4 = One <<< 41;
    run_alone(2, rate_ratio_job(dt4 + numerator_for(dt4 + 17, OffsetLimit - 1), dt4 + 17));
    run_alone(2, rate_ratio_job(dt4 + numerator_for(dt4 + 17, -OffsetLimit), dt4 + 17));
    dt4 = (One <<< 32) - 1;
    run_alone(2, rate_ratio_job(dt4 + (dt4 >>> 10), dt4));
    run_alone(2, rate_ratio_job(dt4 - (dt4 >>> 10), dt4));
    run_alone(2, rate_ratio_job(dt4 + 1, dt4));

    // seconds 127 and 128 apart, both ways
    for (int unsigned apart = 126; apart <= 129; apart++) begin
      a = stamp_of(random_base());
      b = a;
      b.sec = a.sec + SecWidth'(apart);
      b.ns = NsWidth'($urandom_range(0, NsPerSecond - 1));
      job = rate_ratio_job(UnitsPerSec, UnitsPerSec);
      job.stamp[0] = b;
      job.stamp[1] = a;
      job.stamp[2] = b;
      job.stamp[3] = a;
      run_alone(4, job);
      job.stamp[0] = a;
      job.stamp[1] = b;
      run_alone(4, job);
      job = link_delay_job(0, 0, 0);
      job.stamp[0] = b;
      job.stamp[1] = a;
      run_alone(4, job);
    end

    // nanosecond and fraction borrow across a second
    a = stamp_of(random_base());
    a.ns = NsWidth'(NsPerSecond - 1);
    a.frac = 16'hFFFF;
    b = a;
    b.sec = a.sec + 1;
    b.ns = 0;
    b.frac = 0;
    job = rate_ratio_job(UnitsPerSec, UnitsPerSec);
    job.stamp[0] = b;
    job.stamp[1] = a;
    job.stamp[2] = b;
    job.stamp[3] = a;
    run_alone(5, job);
    job = link_delay_job(0, 0, 0);
    job.stamp[0] = b;
    job.stamp[1] = a;
    b.frac = 1;
    job.stamp[2] = b;
    job.stamp[3] = a;
    run_alone(5, job);

    // link delay limits
    run_alone(6, link_delay_job(IntervalLimit - 1, 0, OffsetLimit - 1));
    run_alone(6, link_delay_job(IntervalLimit - 1, IntervalLimit - 1, -OffsetLimit));
    run_alone(6, link_delay_job(IntervalLimit, 0, 0));
    run_alone(6, link_delay_job(0, IntervalLimit, 0));
    run_alone(6, link_delay_job(-1, 0, 0));
    run_alone(6, link_delay_job(5, 6, 0));
    run_alone(6, link_delay_job(1_000_000, 0, OffsetLimit));
    run_alone(6, link_delay_job(1_000_000, 3, -(OffsetLimit - 1)));
    run_alone(6, link_delay_job(0, 0, 0));

    // increment limits
    run_alone(NumReq - 1, increment_job(IncLimit - 1, -(RateLimit - 1)));
    run_alone(NumReq - 1, increment_job(IncLimit - 1, 1));
    run_alone(NumReq - 1, increment_job(IncLimit - 1, 0));
    run_alone(NumReq - 1, increment_job(1, RateLimit - 1));
    run_alone(NumReq - 1, increment_job(IncLimit - 1, -RateLimit));
    run_alone(NumReq - 1, increment_job(IncLimit, 0));
    run_alone(NumReq - 1, increment_job(100, RateLimit));
    run_alone(NumReq - 1, increment_job(0, -RateLimit));
  endtask

  task automatic sync_receipt_edge_cases();
    int unsigned     place;
    omp_ts_stamp_t   origin;
    omp_ts_job_req_t job;
    wide_t           delay;
    wide_t           nrr;
    wide_t           cum;
    wide_t           cum_edges   [] = '{0, OffsetLimit - 1, -OffsetLimit, OffsetLimit, -OffsetLimit - 1};
    wide_t           delay_edges [] = '{0, DelayLimit - 1, -DelayLimit, DelayLimit, -DelayLimit - 1};
    place = req_slave(Cfg.num_ports);
    delay = One <<< 30;
    nrr   = -NrrLimit;
    cum   = NrrLimit;

    // interval at its ends, with and without a wrap of the nanoseconds
    origin    = plain_origin();
    origin.ns = NsWidth'(NsPerSecond - 1);
    run_alone(place, sync_receipt_at(origin, 0, delay, nrr, cum, 1'b1, 0, 0));
    run_alone(place, sync_receipt_at(origin, UnitsPerNs - 1, delay, nrr, cum, 1'b1, 5, 0));
    run_alone(place, sync_receipt_at(origin, UnitsPerNs, delay, nrr, cum, 1'b1, -5, 0));
    run_alone(place, sync_receipt_at(origin, UnitsPerSec - 1, delay, nrr, cum, 1'b1, 0, 0));
    run_alone(place, sync_receipt_at(origin, UnitsPerSec, delay, nrr, cum, 1'b1, 0, 0));
    run_alone(place, sync_receipt_at(origin, -1, delay, nrr, cum, 1'b1, 0, 0));
    origin.ns = '0;
    run_alone(place, sync_receipt_at(origin, UnitsPerSec - 1, delay, nrr, cum, 1'b1, 0, 0));

    // a wrap that comes only from the fraction's carry
    origin.ns   = NsWidth'(NsPerSecond - 1);
    origin.frac = 16'd1;
    run_alone(place, sync_receipt_at(origin, UnitsPerNs - 1, delay, nrr, cum, 1'b1, 0, 0));
    origin.ns   = NsWidth'(NsPerSecond - 3);
    origin.frac = 16'hFFFF;
    run_alone(place, sync_receipt_at(origin, 2 * UnitsPerNs + 1, delay, nrr, cum, 1'b1, 0, 0));
    run_alone(place, sync_receipt_at(origin, 2 * UnitsPerNs, delay, nrr, cum, 1'b1, 0, 0));
    origin.frac = '0;

    // the seconds wrap, and origins not normalized
    origin.sec = {SecWidth{1'b1}};
    origin.ns  = NsWidth'(NsPerSecond - 1);
    run_alone(place, sync_receipt_at(origin, UnitsPerNs, delay, nrr, cum, 1'b1, 0, 0));
    origin     = plain_origin();
    origin.ns  = NsWidth'(NsPerSecond);
    run_alone(place, sync_receipt_at(origin, 0, delay, nrr, cum, 1'b1, 0, 0));
    origin.ns  = {NsWidth{1'b1}};
    run_alone(place, sync_receipt_at(origin, 0, delay, nrr, cum, 1'b1, 0, 0));

    // ingress 127 and 128 seconds from the grandmaster time, both ways
    for (int apart = 126; apart <= 129; apart++) begin
      run_alone(place, sync_receipt_at(plain_origin(), random_bits(40), delay, nrr, cum, 1'b0, 0,
                                       apart));
      run_alone(place, sync_receipt_at(plain_origin(), random_bits(40), delay, nrr, cum, 1'b0, 0,
                                       -apart));
    end

    // operand limits
    foreach (cum_edges[index]) begin
      run_alone(place, sync_receipt_at(plain_origin(), UnitsPerSec / 2, delay, nrr,
                                       cum_edges[index], 1'b1, 77, 0));
      run_alone(place, sync_receipt_at(plain_origin(), UnitsPerSec / 2, delay, cum_edges[index],
                                       cum, 1'b1, 77, 0));
      run_alone(place, sync_receipt_at(plain_origin(), UnitsPerSec / 2, delay, cum_edges[index],
                                       cum_edges[cum_edges.size()-1-index], 1'b1, 77, 0));
    end
    foreach (delay_edges[index]) begin
      run_alone(place, sync_receipt_at(plain_origin(), UnitsPerSec - 1, delay_edges[index],
                                       OffsetLimit - 1, OffsetLimit - 1, 1'b1, -77, 0));
      run_alone(place, sync_receipt_at(plain_origin(), 0, delay_edges[index], -OffsetLimit,
                                       -OffsetLimit, 1'b1, -77, 0));
    end
    job = sync_receipt_at(plain_origin(), 0, delay, nrr, cum, 1'b1, 0, 0);
    job.value[0] = {1'b0, {63{1'b1}}};
    run_alone(place, job);
    job.value[0] = {1'b1, {63{1'b0}}};
    run_alone(place, job);
  endtask

  task automatic follow_up_edge_cases();
    int unsigned     place;
    omp_ts_stamp_t   ingress;
    omp_ts_stamp_t   egress;
    omp_ts_job_req_t job;
    logic            error;
    wide_t           span;
    place = req_master(Cfg.num_ports, Cfg.num_ports - 1);

    // residence at its ends
    run_alone(place, follow_up_with(0, One <<< 30, 0, 0));
    run_alone(place, follow_up_with(IntervalLimit - 1, One <<< 46, CorrectionLimit - 1,
                                    RatioLimit - 1));
    run_alone(place, follow_up_with(IntervalLimit - 1, 0, -CorrectionLimit, -RatioLimit));
    run_alone(place, follow_up_with(IntervalLimit, One <<< 30, 0, 0));
    run_alone(place, follow_up_with(-1, One <<< 30, 0, 0));
    run_alone(place, follow_up_with(5, -(One <<< 30), 0, 0));

    // rate ratio and correction limits
    run_alone(place, follow_up_with(One <<< 40, One <<< 30, 0, RatioLimit));
    run_alone(place, follow_up_with(One <<< 40, One <<< 30, 0, -RatioLimit - 1));
    run_alone(place, follow_up_with(One <<< 40, One <<< 30, CorrectionLimit, 0));
    run_alone(place, follow_up_with(One <<< 40, One <<< 30, -CorrectionLimit - 1, 0));

    // egress 127 and 128 seconds from the ingress, both ways
    for (int apart = 126; apart <= 129; apart++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        ingress    = stamp_of(random_base());
        egress     = stamp_of(random_bits(60) % UnitsPerSec);
        egress.sec = SecWidth'(wide_t'(ingress.sec) + wide_t'(sign * apart));
        error      = 1'b0;
        span       = stamp_diff(egress, ingress, error);
        job        = follow_up_job(egress, ingress, 1, RatioLimit - 1, (One <<< 35) - span);
        run_alone(place, job);
      end
    end
  endtask

  task automatic servo_edge_cases();
    int unsigned place;
    place = req_servo(Cfg.num_ports);
    run_alone(place, servo_job(ServoLimit - 1, -RatioLimit, 0, '1, '1));
    run_alone(place, servo_job(-ServoLimit, RatioLimit - 1, ServoLimit - 1, '1, '1));
    run_alone(place, servo_job(-ServoLimit, RatioLimit - 1, 0, '1, '1));
    run_alone(place, servo_job(ServoLimit - 1, 0, 1, 32'd1, 32'd1));
    run_alone(place, servo_job(ServoLimit, 0, -ServoLimit, 32'd1, 32'd1));
    run_alone(place, servo_job(-ServoLimit - 1, 0, ServoLimit, 32'd1, 32'd1));
    run_alone(place, servo_job(0, RatioLimit, 0, 32'd1, 32'd1));
    run_alone(place, servo_job(0, -RatioLimit - 1, 0, 32'd1, 32'd1));
    run_alone(place, servo_job(-1, 0, 0, 32'd1, 32'd1));
    run_alone(place, servo_job(-1, 0, -1, 32'd65535, 32'd65537));
    run_alone(place, servo_job(0, 0, (One <<< 63) - 1, '0, '0));
    run_alone(place, servo_job(1, 0, (One <<< 63) - 1, '0, '0));
  endtask

  // Every place at once with mixed classes, several rounds
  task automatic all_at_once(input int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned place = 0; place < NumReq; place++) begin
        push(place, random_job(), 0);
      end
      wait_idle();
    end
  endtask

  // Arrivals spread over a few cycles, then each place's next job back to
  // back with its answer
  task automatic staggered(input int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned place = 0; place < NumReq; place++) begin
        push(place, random_job(), $urandom_range(0, 60));
        push(place, random_job(), 0);
        push(place, random_job(), $urandom_range(0, 1));
      end
      wait_idle();
    end
  endtask

  // One place back to back, alone and against the others
  task automatic back_to_back();
    for (int unsigned n = 0; n < 30; n++) begin
      push(7, random_job(), 0);
    end
    wait_idle();
    for (int unsigned n = 0; n < 20; n++) begin
      push(0, random_unknown(), 0);
      push(NumReq - 1, random_job(), 0);
      push(Cfg.num_ports, random_unknown(), 0);
    end
    wait_idle();
    for (int unsigned n = 0; n < 20; n++) begin
      push(req_slave(Cfg.num_ports), random_sync_receipt(), 0);
      push(req_master(Cfg.num_ports, 0), random_follow_up(), 0);
      push(req_servo(Cfg.num_ports), random_servo(), 0);
    end
    wait_idle();
  endtask

  // The last non-urgent place arrives as a rate ratio job is granted, with
  // every other place holding a job of its own kind: the longest wait of a
  // non-urgent job
  task automatic longest_wait();
    omp_ts_job_req_t job;
    longint          bound;
    push(0, random_rate_ratio(), 0);
    for (int unsigned place = 1; place < NumReq; place++) begin
      if (place < Cfg.num_ports) begin
        job = random_rate_ratio();
      end else if (place == req_servo(Cfg.num_ports)) begin
        job = random_increment();
      end else begin
        job = place_job(place);
      end
      push(place, job, 1);
    end
    wait_idle();
    bound = NonUrgentWait;
    $display(
        "longest wait of a non-urgent job, %0d places busy: %0d cycles to the start of service",
        NumReq, last_wait[NumReq-1]);
    if (last_wait[NumReq-1] != bound) begin
      errors++;
      $error("longest wait %0d differs from the sum of the service times %0d", last_wait[NumReq-1],
             bound);
    end
  endtask

  // Eight Follow_Up jobs and a Sync receipt arrive as a rate ratio job is
  // granted. Either they all arrive in one cycle, and the Follow_Up places
  // go first, or the Sync receipt arrives one cycle ahead of them.
  task automatic follow_up_burst(input logic sync_first, output longint worst);
    longint bound;
    push(0, random_rate_ratio(), 0);
    for (int unsigned port = 0; port < Cfg.num_ports; port++) begin
      push(req_master(Cfg.num_ports, port), random_follow_up(), sync_first ? 2 : 1);
    end
    push(req_slave(Cfg.num_ports), random_sync_receipt(), 1);
    wait_idle();
    worst = 0;
    for (int unsigned port = 0; port < Cfg.num_ports; port++) begin
      if (last_turn[req_master(Cfg.num_ports, port)] > worst) begin
        worst = last_turn[req_master(Cfg.num_ports, port)];
      end
    end
    if (sync_first) begin
      bound = CyclesRateRatio + (CyclesSyncReceipt - 1) +
          longint'(Cfg.num_ports) * (CyclesFollowUp - 1);
    end else begin
      bound = 1 + CyclesRateRatio + longint'(Cfg.num_ports) * (CyclesFollowUp - 1);
    end
    if (sync_first) begin
      $display("Follow_Up burst behind a Sync receipt: last answer %0d cycles after its arrival",
               worst);
    end else begin
      $display("Follow_Up burst: last answer %0d cycles after its arrival", worst);
    end
    if (worst != bound || (sync_first && worst - CyclesFollowUp != UrgentWait)) begin
      errors++;
      $error("Follow_Up burst took %0d cycles, expected %0d", worst, bound);
    end
  endtask

  // Reset with jobs waiting and in service. Some requesters keep their job
  // through the reset and count as new arrivals after it.
  task automatic reset_rounds(input int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned place = 0; place < NumReq; place++) begin
        push(place, random_job(), $urandom_range(0, 4));
        push(place, random_job(), $urandom_range(0, 2));
      end
      repeat ($urandom_range(3, 150)) @(negedge clk);
      for (int unsigned place = 0; place < NumReq; place++) begin
        keep_on_reset[place] = coin();
        if (!keep_on_reset[place]) begin
          plan[place].delete();
          armed[place] = 1'b0;
        end
      end
      reset_left = $urandom_range(1, 4);
      wait_idle();
    end
  endtask

  task automatic random_traffic(input int unsigned jobs);
    int unsigned place;
    for (int unsigned n = 0; n < jobs; n++) begin
      place = $urandom_range(0, NumReq - 1);
      push(place, random_job(), $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 400));
    end
    wait_idle();
  endtask

  // Every place sends the jobs of its own kind. An urgent place sends its
  // next job no sooner than the longest wait after its answer, as Sync
  // intervals are far longer, so every wait stays within its bound.
  task automatic system_traffic(input int unsigned jobs);
    int unsigned place;
    int unsigned delay;
    worst_wait        = 0;
    worst_urgent_wait = 0;
    for (int unsigned n = 0; n < jobs; n++) begin
      place = $urandom_range(0, NumReq - 1);
      if (place >= Cfg.num_ports && place <= req_slave(Cfg.num_ports)) begin
        delay = $urandom_range(32'(NonUrgentWait + 1), 32'(2 * NonUrgentWait));
      end else begin
        delay = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 300);
      end
      push(place, place_job(place), delay);
    end
    wait_idle();
    $display("longest wait in system traffic to the start of service: %0d cycles non-urgent, %0d urgent",
             worst_wait, worst_urgent_wait);
    if (worst_wait > NonUrgentWait || worst_urgent_wait > UrgentWait) begin
      errors++;
      $error("waits %0d and %0d beyond the bounds %0d and %0d", worst_wait, worst_urgent_wait,
             NonUrgentWait, UrgentWait);
    end
  endtask

  longint burst_worst;
  longint burst_behind_sync;

  initial begin
    errors            = 0;
    answers           = 0;
    error_answers     = 0;
    far_answers       = 0;
    cycle             = 0;
    last_answer       = Never;
    quiet_cycles      = 0;
    worst_wait        = 0;
    worst_urgent_wait = 0;
    tdiff_checks      = 0;
    reset_left        = 4;
    rst_n             = 1'b0;
    for (int unsigned place = 0; place < NumReq; place++) begin
      req[place]           = '0;
      pending[place]       = 1'b0;
      armed[place]         = 1'b0;
      keep_on_reset[place] = 1'b0;
      last_wait[place]     = 0;
      last_turn[place]     = 0;
    end
    for (int unsigned kind = 0; kind < 8; kind++) begin
      kind_answers[kind] = 0;
      kind_good[kind]    = 0;
      measured[kind]     = 0;
    end
    repeat (8) @(negedge clk);

    service_times();
    rate_edge_cases();
    sync_receipt_edge_cases();
    follow_up_edge_cases();
    servo_edge_cases();
    all_at_once(40);
    staggered(15);
    back_to_back();
    longest_wait();
    follow_up_burst(1'b0, burst_worst);
    follow_up_burst(1'b1, burst_behind_sync);
    reset_rounds(ResetRounds);
    random_traffic(RandomJobs);
    system_traffic(RandomJobs);

    $display("%0d answers checked, %0d with error", answers, error_answers);
    $display("answers without error: rate ratio %0d of %0d, link delay %0d of %0d, increment %0d of %0d",
             kind_good[JobRateRatio], kind_answers[JobRateRatio], kind_good[JobLinkDelay],
             kind_answers[JobLinkDelay], kind_good[JobIncrement], kind_answers[JobIncrement]);
    $display("answers without error: Sync receipt %0d of %0d (%0d far), Follow_Up %0d of %0d, servo %0d of %0d",
             kind_good[JobSyncReceipt], kind_answers[JobSyncReceipt], far_answers,
             kind_good[JobFollowUp], kind_answers[JobFollowUp], kind_good[JobServo],
             kind_answers[JobServo]);
    $display("%0d time differences checked", tdiff_checks);
    foreach (kind_good[kind]) begin
      if (kind <= JobIncrement && kind_good[kind] < MinGoodAnswers) begin
        errors++;
        $error("only %0d answers without error for job kind %0d", kind_good[kind], kind);
      end
    end
    if (far_answers == 0) begin
      errors++;
      $error("no Sync receipt answered with the far flag");
    end
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
