// Rate and steps of the synchronized clock
//
// A grandmaster's trim and every write of the local increment become an
// increment job for the arithmetic unit, whose answer is loaded into the
// clock unit together with the rate it was computed for. One job is in flight
// and at most one more waits, taking the latest increment and rate when it
// leaves. Host sets and steps pass straight to the clock unit.
module omp_ts_servo
  import omp_pkg::*;
  import omp_ts_pkg::*;
#(
    // The host path has no sizes of its own
    /* verilator lint_off UNUSEDPARAM */
    parameter omp_ts_cfg_t CFG = OmpTsDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               time_rst_ni,
    input  omp_ts_ctrl_t       ctrl_i,
    input  omp_ts_trim_t       trim_i,
    input  omp_ts_step_t       host_step_i,
    input  omp_ts_inc_load_t   inc_load_i,
    input  omp_ts_clock_info_t clock_info_i,
    output omp_ts_job_req_t    job_o,
    input  omp_ts_job_rsp_t    job_i,
    output omp_ts_rate_load_t  rate_o,
    output omp_ts_step_t       step_o
);

  localparam int unsigned ValueWidth = $bits(omp_ts_interval_t);

  // Requests
  logic trim_taken;
  logic request;

  assign trim_taken = trim_i.valid && ctrl_i.grandmaster;
  assign request    = trim_taken || inc_load_i.valid;

  // Job in flight and the one that waits
  logic         job_valid_q;
  omp_ts_inc_t  job_inc_q;
  omp_ts_rate_t job_rate_q;
  logic         pending_q;
  logic         answer;
  logic         issue;

  assign answer = job_valid_q && job_i.valid;
  assign issue  = (!job_valid_q || answer) && (request || pending_q);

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
    end else if (!time_rst_ni) begin
      target_rate_q <= '0;
    end else begin
      target_rate_q <= latest_rate;
    end
  end

  // A reset of the clock unit alone puts it back to y = 0, and a job already
  // in the arithmetic unit must not bring the old rate back after it
  logic clock_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_reset_q <= 1'b0;
    end else if (!time_rst_ni) begin
      clock_reset_q <= 1'b1;
    end else if (issue) begin
      clock_reset_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      pending_q   <= 1'b0;
      job_inc_q   <= '0;
      job_rate_q  <= '0;
    end else begin
      if (issue) begin
        job_valid_q <= 1'b1;
        job_inc_q   <= latest_inc;
        job_rate_q  <= latest_rate;
      end else if (answer) begin
        job_valid_q <= 1'b0;
      end
      pending_q <= (request || pending_q) && !issue && time_rst_ni;
    end
  end

  assign job_o.valid    = job_valid_q;
  assign job_o.kind     = JobIncrement;
  assign job_o.stamp    = '0;
  assign job_o.value[0] = ValueWidth'(job_inc_q);
  assign job_o.value[1] = ValueWidth'(job_rate_q);

  // Rate load. An answer computed for a local increment that has since been
  // replaced is dropped, so the clock never runs a rate of the old increment
  // against the new one. A host write always brings a job of its own.
  logic         stale;
  logic         load;
  omp_ts_inc_t  rate_inc_q;
  omp_ts_rate_t rate_load_rate_q;

  assign stale = latest_inc != job_inc_q || clock_reset_q || !time_rst_ni;
  assign load  = answer && !job_i.error && !stale;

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

  // Host set or step
  assign step_o          = host_step_i;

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
    clock_info_i.sync_inc,
    clock_info_i.steps,
    job_i.value[1],
    job_i.value[0][ValueWidth-1:IncWidth],
    job_i.stamp
  };

`ifndef SYNTHESIS
  logic waiting;
  assign waiting = job_o.valid && !job_i.valid;

  job_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> $stable(job_o));
  answer_for_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_i.valid |-> job_o.valid);
  answer_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer && !job_i.error |-> job_i.value[0][ValueWidth-1:IncWidth] == '0);
  rate_from_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rate_o.valid |-> $past(answer));
  step_from_host_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_o.valid |-> host_step_i.valid);
`endif

endmodule
