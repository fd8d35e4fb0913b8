// Core reset on rst_n alone: the clock unit runs on with its increments and takes no step
//
// The quiet spell starts when the core enters a reset on rst_n while the
// clock unit runs, and ends when the core is out of reset and the host writes
// or the Sync unit gives a result, or when the clock unit is reset too.
// Through it the clock unit must see no new increment, rate or step. Its
// registers may still take a request of the cycle before the spell, so the
// increments are compared from the second cycle of the spell and the step
// count from the fourth, when a step asked for just before it has landed. From the sixth cycle on, the
// clock unit's pipeline holds only increments of the spell, and ptp_time_o
// must advance by the whole nanoseconds of the synchronized increment or one
// more.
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

  // The spell and its age
  logic                     quiet_q;
  logic      [AgeWidth-1:0] age_q;
  logic                     new_cause;
  logic                     quiet;
  omp_ts_clock_info_t       info_q;
  omp_time_t                ptp_time_q;

  assign new_cause = rst_core_ni && ((apb_req_i.psel && apb_req_i.pwrite) || sync_result_valid_i);
  assign quiet = rst_time_ni && (!rst_core_ni || (quiet_q && !new_cause));

  always_ff @(posedge clk_i or negedge rst_time_ni) begin
    if (!rst_time_ni) begin
      quiet_q    <= 1'b0;
      age_q      <= '0;
      info_q     <= '0;
      ptp_time_q <= '0;
    end else begin
      quiet_q    <= quiet;
      info_q     <= info_i;
      ptp_time_q <= ptp_time_i;
      if (!quiet) begin
        age_q <= '0;
      end else if (!(&age_q)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  logic no_request;
  logic increments_kept;
  logic steps_kept;
  logic time_continues;

  assign no_request = !inc_load_i.valid && !rate_load_i.valid && !step_i.valid;
  assign increments_kept = info_i.local_inc == info_q.local_inc
      && info_i.sync_inc == info_q.sync_inc && info_i.rate == info_q.rate;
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
      || age_q < AgeWidth'(SteadyCycles) || time_continues);
`else
  // verilog_format: off
  no_clock_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_time_ni) quiet |-> no_request)
  else $error("clock unit request during a reset on rst_n alone");
  increments_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_time_ni) quiet && age_q != '0 |-> increments_kept)
  else $error("clock increment changed by a reset on rst_n alone");
  steps_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_time_ni)
      quiet && age_q >= AgeWidth'(LandingCycles) |-> steps_kept)
  else $error("synchronized clock stepped by a reset on rst_n alone");
  time_continues_a :
  assert property (@(posedge clk_i) disable iff (!rst_time_ni)
      quiet && age_q >= AgeWidth'(SteadyCycles) |-> time_continues)
  else $error("ptp_time_o jumped from %0d.%09d to %0d.%09d during a reset on rst_n alone",
              ptp_time_q.sec, ptp_time_q.ns, ptp_time_i.sec, ptp_time_i.ns);
  // verilog_format: on
`endif

endmodule
