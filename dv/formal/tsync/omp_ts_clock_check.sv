// Clock unit: advance per edge, step landing and range of both clocks
//
// The accumulators show in cycle c the time of edge c+1, so the advance seen
// between cycle c-1 and cycle c is the increment in force at edge c+1. We
// keep our own copy of every request and line it up with the edge it belongs
// to, four edges after the cycle it was asked for in. The step count, a
// set's value and a step's sum are checked at the landing edge, and every
// other edge of the synchronized clock must advance by its increment.
// ptp_time_o must show the seconds and whole nanoseconds of the edge before.
module omp_ts_clock_check
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input omp_ts_inc_load_t                inc_load_i,
    input omp_ts_rate_load_t               rate_load_i,
    input omp_ts_step_t                    step_i,
    input omp_ts_clock_t                   local_time_i,
    input omp_ts_clock_t                   sync_time_i,
    input logic        [StepCountWidth-1:0] steps_i,
    input omp_time_t                       ptp_time_i
);

  localparam int unsigned PeriodWidth = 64;
  localparam omp_ts_inc_t ResetInc = IncWidth'(
      (PeriodWidth'(CFG.clock_period_ps) << FracWidth) / PeriodWidth'(1000));

  // Requests lined up with their edge: stage 0 is the cycle after the
  // request, stage 2 the cycle that shows the edge it belongs to
  localparam int unsigned Stages = 3;

  omp_ts_inc_t  [Stages-1:0] local_inc_q;
  omp_ts_inc_t  [Stages-1:0] sync_inc_q;
  omp_ts_step_t [Stages-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_inc_q <= {Stages{ResetInc}};
      sync_inc_q  <= {Stages{ResetInc}};
      step_q      <= '0;
    end else begin
      local_inc_q[0] <= inc_load_i.valid ? inc_load_i.inc : local_inc_q[0];
      sync_inc_q[0]  <= rate_load_i.valid ? rate_load_i.sync_inc : sync_inc_q[0];
      step_q[0]      <= step_i;
      for (int unsigned s = 1; s < Stages; s++) begin
        local_inc_q[s] <= local_inc_q[s-1];
        sync_inc_q[s]  <= sync_inc_q[s-1];
        step_q[s]      <= step_q[s-1];
      end
    end
  end

  // Both clocks of the cycle before. The first cycle out of reset shows the
  // edge of time zero and has no edge before it.
  logic                               running_q;
  omp_ts_clock_t                      local_prev_q;
  omp_ts_clock_t                      sync_prev_q;
  logic          [StepCountWidth-1:0] steps_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      local_prev_q <= '0;
      sync_prev_q  <= '0;
      steps_prev_q <= '0;
    end else begin
      running_q    <= 1'b1;
      local_prev_q <= local_time_i;
      sync_prev_q  <= sync_time_i;
      steps_prev_q <= steps_i;
    end
  end

  // Time of the next edge, and whether a time is not before another
  function automatic omp_ts_clock_t next_time(input omp_ts_clock_t now, input omp_ts_inc_t inc);
    logic [FracWidth:0] frac_sum;
    logic [NsWidth:0]   ns_sum;
    omp_ts_clock_t      next;
    frac_sum  = {1'b0, now.frac} + {1'b0, inc[FracWidth-1:0]};
    ns_sum    = (NsWidth + 1)'(now.ns) + (NsWidth + 1)'(inc[IncWidth-1:FracWidth])
        + (NsWidth + 1)'(frac_sum[FracWidth]);
    next.frac = frac_sum[FracWidth-1:0];
    if (32'(ns_sum) >= NsPerSecond) begin
      next.ns  = NsWidth'(32'(ns_sum) - NsPerSecond);
      next.sec = now.sec + 1'b1;
    end else begin
      next.ns  = ns_sum[NsWidth-1:0];
      next.sec = now.sec;
    end
    return next;
  endfunction

  // A step on the time the edge would otherwise have had, with the
  // nanoseconds wrapped once either way
  function automatic omp_ts_clock_t stepped_time(input omp_ts_clock_t base,
                                                 input omp_ts_step_t step);
    logic        [FracWidth:0] frac_sum;
    logic signed [NsWidth+2:0] ns_sum;
    logic        [FracWidth-1:0] step_frac;
    omp_ts_clock_t              next;
    step_frac = {step.value.frac, {(FracWidth - StampFracWidth) {1'b0}}};
    if (step.negative) begin
      frac_sum = {1'b0, base.frac} - {1'b0, step_frac};
      ns_sum   = (NsWidth + 3)'(base.ns) - (NsWidth + 3)'(step.value.ns)
          - (NsWidth + 3)'(frac_sum[FracWidth]);
      next.sec = base.sec - step.value.sec;
      if (ns_sum < 0) begin
        ns_sum   = ns_sum + (NsWidth + 3)'(NsPerSecond);
        next.sec = next.sec - 1'b1;
      end
    end else begin
      frac_sum = {1'b0, base.frac} + {1'b0, step_frac};
      ns_sum   = (NsWidth + 3)'(base.ns) + (NsWidth + 3)'(step.value.ns)
          + (NsWidth + 3)'(frac_sum[FracWidth]);
      next.sec = base.sec + step.value.sec;
      if (ns_sum >= (NsWidth + 3)'(NsPerSecond)) begin
        ns_sum   = ns_sum - (NsWidth + 3)'(NsPerSecond);
        next.sec = next.sec + 1'b1;
      end
    end
    next.frac = frac_sum[FracWidth-1:0];
    next.ns   = ns_sum[NsWidth-1:0];
    return next;
  endfunction

  function automatic logic not_before(input omp_ts_clock_t later, input omp_ts_clock_t earlier);
    return later.sec == earlier.sec + 1'b1
        || (later.sec == earlier.sec && {later.ns, later.frac} >= {earlier.ns, earlier.frac});
  endfunction

  logic         landing;
  omp_ts_step_t landed;
  logic         local_exact;
  logic         sync_exact;
  logic         sync_forward;
  logic         steps_counted;
  logic         set_exact;
  logic         step_exact;
  logic         ptp_follows;
  logic         ns_in_range;

  assign landed        = step_q[Stages-1];
  assign landing       = landed.valid;
  assign local_exact   = local_time_i == next_time(local_prev_q, local_inc_q[Stages-1]);
  assign sync_exact    = sync_time_i == next_time(sync_prev_q, sync_inc_q[Stages-1]);
  assign sync_forward  = not_before(sync_time_i, sync_prev_q);
  assign steps_counted = steps_i == steps_prev_q + StepCountWidth'(landing);
  assign set_exact     = sync_time_i.sec == landed.value.sec && sync_time_i.ns == landed.value.ns
      && sync_time_i.frac == {landed.value.frac, {(FracWidth - StampFracWidth) {1'b0}}};
  assign step_exact    = sync_time_i == stepped_time(
      next_time(sync_prev_q, sync_inc_q[Stages-1]), landed);
  assign ptp_follows   = ptp_time_i.sec == sync_prev_q.sec && ptp_time_i.ns == 32'(sync_prev_q.ns);
  assign ns_in_range   = 32'(local_time_i.ns) < NsPerSecond && 32'(sync_time_i.ns) < NsPerSecond;

`ifdef FORMAL
  local_advance_a :
  assert property (@(posedge clk_i) !rst_ni || !running_q || local_exact);
  sync_advance_a :
  assert property (@(posedge clk_i) !rst_ni || !running_q || landing || sync_exact);
  sync_forward_a :
  assert property (@(posedge clk_i) !rst_ni || !running_q || landing || sync_forward);
  step_lands_a :
  assert property (@(posedge clk_i) !rst_ni || steps_counted);
  set_lands_a :
  assert property (@(posedge clk_i) !rst_ni || !landing || !landed.set || set_exact);
  step_adds_a :
  assert property (@(posedge clk_i) !rst_ni || !running_q || !landing || landed.set || step_exact);
  ptp_time_a :
  assert property (@(posedge clk_i) !rst_ni || !running_q || ptp_follows);
  ns_in_range_a :
  assert property (@(posedge clk_i) !rst_ni || ns_in_range);
`else
  // verilog_format: off
  local_advance_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) running_q |-> local_exact)
  else $error("local clock did not advance by its increment %0h", local_inc_q[Stages-1]);
  sync_advance_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) running_q && !landing |-> sync_exact)
  else $error("synchronized clock did not advance by its increment %0h", sync_inc_q[Stages-1]);
  sync_forward_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) running_q && !landing |-> sync_forward)
  else $error("synchronized clock went back without a step");
  step_lands_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) steps_counted)
  else $error("step count %0d after %0d, step landing %0b", steps_i, steps_prev_q, landing);
  set_lands_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) landing && landed.set |-> set_exact)
  else $error("set did not land four edges after its request");
  step_adds_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      running_q && landing && !landed.set |-> step_exact)
  else $error("step did not land on the time of its edge four edges after its request");
  ptp_time_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) running_q |-> ptp_follows)
  else $error("ptp_time_o is not the synchronized time of the edge before");
  ns_in_range_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) ns_in_range);
  // verilog_format: on
`endif

endmodule
