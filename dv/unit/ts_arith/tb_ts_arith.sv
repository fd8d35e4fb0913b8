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

  // Cycles from valid to the start of service on an idle unit, and from
  // the start of service to the answer
  localparam longint StartDelay = 2;
  localparam longint CyclesRateRatio = 45;
  localparam longint CyclesLinkDelay = 25;
  localparam longint CyclesIncrement = 21;
  localparam longint CyclesLater = 2;

  typedef logic signed [127:0] wide_t;
  localparam wide_t UnitsPerNs = 128'sd65536;
  localparam wide_t UnitsPerSec = 128'sd1_000_000_000 * UnitsPerNs;
  localparam wide_t One = 128'sd1;
  localparam wide_t OffsetLimit = One <<< 31;
  localparam wide_t IntervalLimit = One <<< 47;
  localparam wide_t IncLimit = One <<< 36;
  localparam wide_t RateLimit = One <<< 33;
  localparam longint Never = -1_000_000;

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

  int unsigned errors;

  function automatic void model(input omp_ts_job_req_t job, output logic error,
                                output omp_ts_interval_t value0, output omp_ts_interval_t value1);
    wide_t       dt3;
    wide_t       dt4;
    wide_t       divisor;
    wide_t       result;
    wide_t       exact;
    wide_t       rate;
    wide_t       inc;
    int unsigned shift;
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
    value0 = error ? '0 : omp_ts_interval_t'(result);
    value1 = '0;
  endfunction

  function automatic longint service_cycles(input omp_ts_job_e kind);
    case (kind)
      JobRateRatio: return CyclesRateRatio;
      JobLinkDelay: return CyclesLinkDelay;
      JobIncrement: return CyclesIncrement;
      default: return CyclesLater;
    endcase
  endfunction

  // Requesters. Each place presents the jobs of its plan in order, each
  // after its delay in cycles from the answer of the one before, or from
  // the cycle the plan was filled.
  typedef struct {
    omp_ts_job_req_t job;
    int unsigned     delay;
  } plan_t;

  plan_t            plan          [NumReq] [$];
  logic             pending       [NumReq];
  logic             armed         [NumReq];
  int unsigned      delay_left    [NumReq];
  longint           arrival       [NumReq];
  logic             urgent        [NumReq];
  logic             expect_error  [NumReq];
  omp_ts_interval_t expect_value0 [NumReq];
  omp_ts_interval_t expect_value1 [NumReq];
  longint           last_wait     [NumReq];
  longint           cycle;
  longint           last_answer;
  longint           quiet_cycles;
  int unsigned      reset_left;
  logic             keep_on_reset [NumReq];
  int unsigned      answers;
  int unsigned      error_answers;
  int unsigned      kind_answers  [     8];
  int unsigned      kind_good     [     8];
  longint           measured      [     8];
  longint           worst_wait;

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
    if (!urgent[place] && last_wait[place] > worst_wait) begin
      worst_wait = last_wait[place];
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
    if (rsp[place].error !== expect_error[place] ||
        rsp[place].value[0] !== expect_value0[place] || rsp[place].value[1] !== expect_value1[place]) begin
      errors++;
      $error("place %0d kind %0d: answer error %0b value %0d %0d, expected error %0b value %0d %0d",
             place, req[place].kind, rsp[place].error, rsp[place].value[0], rsp[place].value[1],
             expect_error[place], expect_value0[place], expect_value1[place]);
    end
    answers++;
    kind_answers[req[place].kind]++;
    if (expect_error[place]) begin
      error_answers++;
    end else begin
      kind_good[req[place].kind]++;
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
          entry       = plan[place].pop_front();
          drive       = entry.job;
          drive.valid = 1'b1;
          model(drive, expect_error[place], expect_value0[place], expect_value1[place]);
          pending[place] = 1'b1;
          armed[place]   = 1'b0;
          arrival[place] = cycle + 1;
          urgent[place]  = job_urgent(drive.kind);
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
  // job type can show yet (seconds 128 apart backwards)
  typedef struct {
    logic  error;
    wide_t diff;
  } tdiff_t;

  tdiff_t      tdiff_expected[$];
  int unsigned tdiff_checks;

  always @(posedge clk) begin
    tdiff_t expected;
    if (!rst_n) begin
      tdiff_expected.delete();
    end else begin
      if (u_dut.u_tdiff.valid_o) begin
        expected = tdiff_expected.pop_front();
        tdiff_checks++;
        if (u_dut.u_tdiff.error_o !== expected.error ||
            (!expected.error && wide_t'(u_dut.u_tdiff.diff_o) != expected.diff)) begin
          errors++;
          $error("time difference %0d error %0b, expected %0d error %0b", u_dut.u_tdiff.diff_o,
                 u_dut.u_tdiff.error_o, expected.diff, expected.error);
        end
      end
      if (u_dut.u_tdiff.valid_i) begin
        expected.error = 1'b0;
        expected.diff =
            stamp_diff(u_dut.u_tdiff.minuend_i, u_dut.u_tdiff.subtrahend_i, expected.error);
        tdiff_expected.push_back(expected);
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

  function automatic omp_ts_job_req_t random_later();
    omp_ts_job_req_t job;
    job = rate_ratio_job(random_bits(40), random_bits(40) + 1);
    case ($urandom_range(
        0, 4
    ))
      0: job.kind = JobSyncReceipt;
      1: job.kind = JobFollowUp;
      2: job.kind = JobServo;
      3: job.kind = omp_ts_job_e'(3'd6);
      default: job.kind = omp_ts_job_e'(3'd7);
    endcase
    return job;
  endfunction

  function automatic omp_ts_job_req_t random_job();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return random_rate_ratio();
      3, 4, 5: return random_link_delay();
      6, 7: return random_increment();
      default: return random_later();
    endcase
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

  // Each job type alone on an idle unit
  task automatic service_times();
    omp_ts_job_req_t job;
    run_alone(0, rate_ratio_job(UnitsPerSec / 1000 + 12_345, UnitsPerSec / 1000));
    run_alone(3, link_delay_job(One <<< 30, One <<< 20, 1_000_000));
    run_alone(NumReq - 1, increment_job(128'sh1_E041_8937, -5_000_000));
    job      = random_later();
    job.kind = JobServo;
    run_alone(NumReq - 2, job);
    $display("service cycles: rate ratio %0d, link delay %0d, increment %0d, later kinds %0d",
             measured[JobRateRatio], measured[JobLinkDelay], measured[JobIncrement],
             measured[JobServo]);
    $display("cycles from valid to the start of service when idle: %0d", last_wait[NumReq-2]);
  endtask

  task automatic edge_cases();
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
      push(0, random_later(), 0);
      push(NumReq - 1, random_job(), 0);
      push(Cfg.num_ports, random_later(), 0);
    end
    wait_idle();
  endtask

  // The last non-urgent place arrives as a rate ratio job is granted, with
  // every other place holding a job: the longest wait of a non-urgent job
  task automatic longest_wait();
    omp_ts_job_req_t job;
    push(0, random_rate_ratio(), 0);
    for (int unsigned place = 1; place < NumReq; place++) begin
      if (place < Cfg.num_ports) begin
        job = random_rate_ratio();
      end else if (place < NumReq - 1) begin
        job      = random_later();
        job.kind = (place == req_slave(Cfg.num_ports)) ? JobSyncReceipt : JobFollowUp;
      end else begin
        job = random_increment();
      end
      push(place, job, 1);
    end
    wait_idle();
    $display(
        "longest wait of a non-urgent job, %0d places busy: %0d cycles to the start of service",
        NumReq, last_wait[NumReq-1]);
    if (last_wait[NumReq-1] != 1 + longint'(Cfg.num_ports) * (CyclesRateRatio - 1) +
        (longint'(Cfg.num_ports) + 1) * (CyclesLater - 1)) begin
      errors++;
      $error("longest wait %0d differs from the sum of the service times", last_wait[NumReq-1]);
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

  initial begin
    errors        = 0;
    answers       = 0;
    error_answers = 0;
    cycle         = 0;
    last_answer   = Never;
    quiet_cycles  = 0;
    worst_wait    = 0;
    tdiff_checks  = 0;
    reset_left    = 4;
    rst_n         = 1'b0;
    for (int unsigned place = 0; place < NumReq; place++) begin
      req[place]           = '0;
      pending[place]       = 1'b0;
      armed[place]         = 1'b0;
      keep_on_reset[place] = 1'b0;
      last_wait[place]     = 0;
    end
    for (int unsigned kind = 0; kind < 8; kind++) begin
      kind_answers[kind] = 0;
      kind_good[kind]    = 0;
      measured[kind]     = 0;
    end
    repeat (8) @(negedge clk);

    service_times();
    edge_cases();
    all_at_once(40);
    staggered(15);
    back_to_back();
    longest_wait();
    reset_rounds(ResetRounds);
    random_traffic(RandomJobs);

    $display("%0d answers checked, %0d with error", answers, error_answers);
    $display(
        "answers without error: rate ratio %0d of %0d, link delay %0d of %0d, increment %0d of %0d",
        kind_good[JobRateRatio], kind_answers[JobRateRatio], kind_good[JobLinkDelay],
        kind_answers[JobLinkDelay], kind_good[JobIncrement], kind_answers[JobIncrement]);
    $display("longest wait of a non-urgent job seen: %0d cycles", worst_wait);
    $display("%0d time differences checked", tdiff_checks);
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
