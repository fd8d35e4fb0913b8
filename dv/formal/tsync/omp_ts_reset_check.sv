// Core reset on rst_n alone: the clock unit runs on with its rate and takes no step
//
// The quiet spell starts when the core enters a reset on rst_n while the
// clock unit runs, and ends when the core is out of reset and the host writes
// or the Sync unit gives a result, or when the clock unit is reset too.
// Through it the clock unit must see no new local increment, rate or step.
// The one load allowed is the servo's refresh after the release, which keeps
// the rate and carries LOCAL_INC x (1 + y). Its registers may still take a
// request of the cycle before the spell, so the increments are compared from
// the second cycle of the spell and the step count from the fourth, when a
// step asked for just before it has landed. From the sixth cycle on, and six
// cycles after a refresh, the clock unit's pipeline holds only increments of
// the spell, and ptp_time_o must advance by the whole nanoseconds of the
// synchronized increment or one more.
module omp_ts_reset_check
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input logic               clk_i,
    input logic               rst_core_ni,
    input logic               rst_time_ni,
    input omp_apb_req_t       apb_req_i,
    input logic               sync_result_valid_i,
    input omp_ts_inc_load_t   inc_load_i,
    input omp_ts_rate_load_t  rate_load_i,
    input omp_ts_step_t       step_i,
    input omp_ts_clock_info_t info_i,
    input omp_time_t          ptp_time_i
);

  localparam int unsigned LandingCycles = 3;
  localparam int unsigned SteadyCycles = 6;
  localparam int unsigned AgeWidth = 3;

  // Cycles out of reset after which the refresh has landed
  localparam int unsigned RefreshCycles = 48;
  localparam int unsigned ReleaseWidth = 6;

  // The spell and its age
  logic                     quiet_q;
  logic      [AgeWidth-1:0] age_q;
  logic                     new_cause;
  logic                     quiet;
  omp_ts_clock_info_t       info_q;
  omp_time_t                ptp_time_q;

  assign new_cause = rst_core_ni && ((apb_req_i.psel && apb_req_i.pwrite) || sync_result_valid_i);
  assign quiet = rst_time_ni && (!rst_core_ni || (quiet_q && !new_cause));

  // Refresh in the spell, and the time since the core's release
  logic                         loaded_q;
  logic      [    AgeWidth-1:0] settle_q;
  logic      [ReleaseWidth-1:0] released_q;

  always_ff @(posedge clk_i or negedge rst_time_ni) begin
    if (!rst_time_ni) begin
      quiet_q    <= 1'b0;
      age_q      <= '0;
      info_q     <= '0;
      ptp_time_q <= '0;
      loaded_q   <= 1'b0;
      settle_q   <= '0;
      released_q <= '0;
    end else begin
      quiet_q    <= quiet;
      info_q     <= info_i;
      ptp_time_q <= ptp_time_i;
      loaded_q   <= rate_load_i.valid;
      if (!quiet) begin
        age_q <= '0;
      end else if (!(&age_q)) begin
        age_q <= age_q + 1'b1;
      end
      if (rate_load_i.valid) begin
        settle_q <= AgeWidth'(SteadyCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (!rst_core_ni) begin
        released_q <= '0;
      end else if (!(&released_q)) begin
        released_q <= released_q + 1'b1;
      end
    end
  end

  logic no_request;
  logic increments_kept;
  logic steps_kept;
  logic time_continues;

  assign no_request = !inc_load_i.valid && !step_i.valid
      && (!rate_load_i.valid || rate_load_i.rate == info_i.rate);
  assign increments_kept = info_i.local_inc == info_q.local_inc && info_i.rate == info_q.rate
      && (info_i.sync_inc == info_q.sync_inc || loaded_q);
  assign steps_kept = info_i.steps == info_q.steps;

  // Advance of ptp_time_o, across a second boundary too
  logic [31:0] inc_ns;
  logic [31:0] advance;

  assign inc_ns = 32'(info_i.sync_inc[IncWidth-1:FracWidth]);
  assign advance = ptp_time_i.sec == ptp_time_q.sec ? ptp_time_i.ns - ptp_time_q.ns
      : ptp_time_i.ns + NsPerSecond - ptp_time_q.ns;
  assign time_continues = (ptp_time_i.sec == ptp_time_q.sec
      || ptp_time_i.sec == ptp_time_q.sec + 1'b1) && (advance == inc_ns || advance == inc_ns + 1);

`ifdef FORMAL
  no_clock_request_a :
  assert property (@(posedge clk_i) !rst_time_ni || !quiet || no_request);
  increments_kept_a :
  assert property (@(posedge clk_i) !rst_time_ni || !quiet || age_q == '0 || increments_kept);
  steps_kept_a :
  assert property (@(posedge clk_i) !rst_time_ni || !quiet
      || age_q < AgeWidth'(LandingCycles) || steps_kept);
  time_continues_a :
  assert property (@(posedge clk_i) !rst_time_ni || !quiet
      || age_q < AgeWidth'(SteadyCycles) || settle_q != '0 || time_continues);
`else
  // LOCAL_INC x (1 + y) as the increment job gives it, and whether it fits
  logic signed [79:0] local_wide;
  logic signed [79:0] scaled;
  logic signed [79:0] load_scaled;
  logic               consistent;
  logic               load_consistent;

  assign local_wide = signed'(80'(info_i.local_inc));
  assign scaled = local_wide + ((local_wide * 80'(info_i.rate)) >>> 41);
  assign load_scaled = local_wide + ((local_wide * 80'(rate_load_i.rate)) >>> 41);
  assign consistent = scaled[79:IncWidth] != '0 || info_i.sync_inc == IncWidth'(scaled);
  assign load_consistent = load_scaled[79:IncWidth] != '0
      || rate_load_i.sync_inc == IncWidth'(load_scaled);

  // verilog_format: off
  no_clock_request_a :
  assert property (@(posedge clk_i) disable iff (rst_time_ni !== 1'b1) quiet |-> no_request)
  else $error("clock unit request during a reset on rst_n alone");
  increments_kept_a :
  assert property (@(posedge clk_i) disable iff (rst_time_ni !== 1'b1) quiet && age_q != '0 |-> increments_kept)
  else $error("clock increment changed by a reset on rst_n alone");
  steps_kept_a :
  assert property (@(posedge clk_i) disable iff (rst_time_ni !== 1'b1)
      quiet && age_q >= AgeWidth'(LandingCycles) |-> steps_kept)
  else $error("synchronized clock stepped by a reset on rst_n alone");
  time_continues_a :
  assert property (@(posedge clk_i) disable iff (rst_time_ni !== 1'b1)
      quiet && age_q >= AgeWidth'(SteadyCycles) && settle_q == '0 |-> time_continues)
  else $error("ptp_time_o jumped from %0d.%09d to %0d.%09d during a reset on rst_n alone",
              ptp_time_q.sec, ptp_time_q.ns, ptp_time_i.sec, ptp_time_i.ns);
  refresh_consistent_a :
  assert property (@(posedge clk_i) disable iff (rst_time_ni !== 1'b1)
      quiet && rate_load_i.valid |-> load_consistent)
  else $error("refresh after a reset on rst_n alone loads SYNC_INC 0x%09h against LOCAL_INC 0x%09h",
              rate_load_i.sync_inc, info_i.local_inc);
  consistent_after_release_a :
  assert property (@(posedge clk_i) disable iff (rst_time_ni !== 1'b1)
      quiet && rst_core_ni && released_q >= ReleaseWidth'(RefreshCycles) |-> consistent)
  else $error("SYNC_INC 0x%09h is not LOCAL_INC 0x%09h x (1 + RATE) after a reset on rst_n alone",
              info_i.sync_inc, info_i.local_inc);
  // verilog_format: on
`endif

endmodule
