// Local and synchronized clocks
//
// Requests are registered at the edge that ends their cycle and reach the
// accumulators one cycle later, so a new increment, rate, set or step of
// cycle n belongs to edge n+4. The accumulators present the time of the next
// edge, which goes straight to now_o, and ptp_time_o is that time one edge
// later. Only time_rst_n resets this unit.
module omp_ts_clock
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  omp_ts_inc_load_t   inc_load_i,
    input  omp_ts_rate_load_t  rate_load_i,
    input  omp_ts_step_t       step_i,
    output omp_ts_now_t        now_o,
    output omp_time_t          ptp_time_o,
    output omp_ts_clock_info_t info_o
);

  localparam int unsigned PeriodWidth = 64;
  localparam omp_ts_inc_t ResetInc = IncWidth'(
      (PeriodWidth'(CFG.clock_period_ps) << FracWidth) / PeriodWidth'(1000));
  localparam int unsigned PtpNsPad = 32 - NsWidth;

  // Requests
  omp_ts_inc_t       local_inc_q;
  omp_ts_inc_t       sync_inc_q;
  omp_ts_rate_t      rate_q;
  omp_ts_step_t      step_q;
  omp_ts_step_mode_t step_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_inc_q <= ResetInc;
      sync_inc_q  <= ResetInc;
      rate_q      <= '0;
      step_q      <= '0;
      step_mode_q <= '0;
    end else begin
      if (inc_load_i.valid) begin
        local_inc_q <= inc_load_i.inc;
      end
      if (rate_load_i.valid) begin
        sync_inc_q <= rate_load_i.sync_inc;
        rate_q     <= rate_load_i.rate;
      end
      step_q      <= step_i;
      step_mode_q <= step_mode(step_i.valid, step_i.set, step_i.negative);
    end
  end

  // Clocks
  omp_ts_clock_t local_time;
  omp_ts_clock_t sync_time;

  omp_ts_clock_acc #(
      .ResetInc(ResetInc),
      .Stepped (1'b0)
  ) u_local (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i (local_inc_q),
      .step_i('0),
      .mode_i('0),
      .time_o(local_time)
  );

  omp_ts_clock_acc #(
      .ResetInc(ResetInc),
      .Stepped (1'b1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i (sync_inc_q),
      .step_i(step_q),
      .mode_i(step_mode_q),
      .time_o(sync_time)
  );

  // Step count, counted with the edge the step lands on
  logic                      step_landing_q;
  logic [StepCountWidth-1:0] steps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_landing_q <= 1'b0;
      steps_q        <= '0;
    end else begin
      step_landing_q <= step_q.valid;
      if (step_landing_q) begin
        steps_q <= steps_q + 1'b1;
      end
    end
  end

  // Synchronized time of the current edge
  omp_time_t ptp_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptp_time_q <= '0;
    end else begin
      ptp_time_q.sec <= sync_time.sec;
      ptp_time_q.ns  <= {{PtpNsPad{1'b0}}, sync_time.ns};
    end
  end

  // Outputs
  assign ptp_time_o            = ptp_time_q;

  assign now_o.local_time.sec  = local_time.sec;
  assign now_o.local_time.ns   = local_time.ns;
  assign now_o.local_time.frac = local_time.frac[FracWidth-1-:StampFracWidth];
  assign now_o.sync_time.sec   = sync_time.sec;
  assign now_o.sync_time.ns    = sync_time.ns;
  assign now_o.sync_time.frac  = sync_time.frac[FracWidth-1-:StampFracWidth];
  assign now_o.steps           = steps_q;

  assign info_o.local_inc      = local_inc_q;
  assign info_o.sync_inc       = sync_inc_q;
  assign info_o.rate           = rate_q;
  assign info_o.steps          = steps_q;

`ifndef SYNTHESIS
  localparam int unsigned WideWidth = 128;
  localparam int unsigned BoundShift = 9;
  localparam logic [WideWidth-1:0] UnitsPerSec = WideWidth'(NsPerSecond) << FracWidth;
  localparam logic [WideWidth-1:0] TimeModulus = UnitsPerSec << SecWidth;

  function automatic logic [WideWidth-1:0] clock_units(omp_ts_clock_t t);
    return WideWidth'(t.sec) * UnitsPerSec + (WideWidth'(t.ns) << FracWidth) + WideWidth'(t.frac);
  endfunction

  function automatic logic [WideWidth-1:0] time_advance(omp_ts_clock_t later,
                                                        omp_ts_clock_t earlier);
    return (clock_units(later) + TimeModulus - clock_units(earlier)) % TimeModulus;
  endfunction

  // Increments of the edge that now_o shows, and the local increment that
  // the rate in force was computed against
  omp_ts_inc_t   [               1:0] local_inc_pipe_q;
  omp_ts_inc_t   [               1:0] sync_inc_pipe_q;
  omp_ts_inc_t                        rate_base_q;
  omp_ts_clock_t                      local_prev_q;
  omp_ts_clock_t                      sync_prev_q;
  logic                               running_q;
  logic          [StepCountWidth-1:0] steps_prev_q;
  logic          [               2:0] step_history_q;
  logic                               stepped;
  logic          [     WideWidth-1:0] local_advance;
  logic          [     WideWidth-1:0] sync_advance;
  logic          [     WideWidth-1:0] sync_low;
  logic          [     WideWidth-1:0] sync_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_inc_pipe_q <= {ResetInc, ResetInc};
      sync_inc_pipe_q  <= {ResetInc, ResetInc};
      rate_base_q      <= ResetInc;
      local_prev_q     <= '0;
      sync_prev_q      <= '0;
      running_q        <= 1'b0;
      steps_prev_q     <= '0;
      step_history_q   <= '0;
    end else begin
      local_inc_pipe_q <= {local_inc_pipe_q[0], local_inc_q};
      sync_inc_pipe_q  <= {sync_inc_pipe_q[0], sync_inc_q};
      if (rate_load_i.valid) begin
        rate_base_q <= local_inc_q;
      end
      local_prev_q <= local_time;
      sync_prev_q  <= sync_time;
      running_q    <= 1'b1;
      steps_prev_q <= steps_q;
      step_history_q <= {step_history_q[1:0], step_i.valid};
    end
  end

  assign stepped       = steps_q != steps_prev_q;
  assign local_advance = time_advance(local_time, local_prev_q);
  assign sync_advance  = time_advance(sync_time, sync_prev_q);
  assign sync_low      = WideWidth'(rate_base_q) - (WideWidth'(rate_base_q) >> BoundShift);
  assign sync_high     = WideWidth'(rate_base_q) + (WideWidth'(rate_base_q) >> BoundShift);

  local_advance_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      running_q |-> local_advance == WideWidth'(local_inc_pipe_q[1]));
  sync_advance_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      running_q && !stepped |-> sync_advance == WideWidth'(sync_inc_pipe_q[1]));
  sync_forward_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      running_q && !stepped |-> sync_advance != '0);
  sync_rate_bound_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      WideWidth'(sync_inc_q) >= sync_low && WideWidth'(sync_inc_q) <= sync_high);
  step_requested_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      running_q && stepped |-> step_history_q[2]);
  step_count_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      running_q && stepped |-> steps_q == steps_prev_q + 1'b1);
  ptp_time_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      running_q |-> ptp_time_o == {sync_prev_q.sec, {PtpNsPad{1'b0}}, sync_prev_q.ns});
`endif

endmodule
