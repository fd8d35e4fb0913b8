// Clock unit proof: free increments, rates, sets and steps
module omp_ts_clock_formal
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input logic              clk_i,
    input omp_ts_inc_load_t  inc_load_i,
    input omp_ts_rate_load_t rate_load_i,
    input omp_ts_step_t      step_i
);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  omp_ts_now_t        now;
  omp_time_t          ptp_time;
  omp_ts_clock_info_t info;

  omp_ts_clock u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .inc_load_i (inc_load_i),
      .rate_load_i(rate_load_i),
      .step_i     (step_i),
      .now_o      (now),
      .ptp_time_o (ptp_time),
      .info_o     (info)
  );

  // A step's nanoseconds are below 10^9
  assume_step_normalized_a :
  assume property (@(posedge clk_i) !step_i.valid || 32'(step_i.value.ns) < NsPerSecond);

  // Invariants for the induction: the checker's copies of the requests
  // match the clock unit's registers
  copies_match_a :
  assert property (@(posedge clk_i) !rst_n
      || (u_dut.u_clock_check.local_inc_q[0] == u_dut.local_inc_q
      && u_dut.u_clock_check.sync_inc_q[0] == u_dut.sync_inc_q
      && u_dut.u_clock_check.step_q[0] == u_dut.step_q
      && u_dut.step_mode_q == step_mode(u_dut.step_q.valid, u_dut.step_q.set, u_dut.step_q.negative)
      && u_dut.u_clock_check.step_q[1].valid == u_dut.step_landing_q));

  // Reachability: a backward step landing across a second, a set followed
  // by a nanosecond wrap, and a rate load in force
  cover_back_step_c :
  cover property (@(posedge clk_i) rst_n && u_dut.u_clock_check.landing
      && !u_dut.u_clock_check.landed.set && u_dut.u_clock_check.landed.negative
      && now.sync_time.sec != u_dut.u_clock_check.sync_prev_q.sec);
  cover_wrap_after_set_c :
  cover property (@(posedge clk_i) rst_n && !u_dut.u_clock_check.landing
      && now.sync_time.sec == u_dut.u_clock_check.sync_prev_q.sec + 1'b1
      && now.sync_time.sec != '0 && now.sync_time.sec != 48'd1);
  cover_rate_in_force_c :
  cover property (@(posedge clk_i) rst_n && !u_dut.u_clock_check.landing
      && u_dut.u_clock_check.sync_inc_q[2] != u_dut.u_clock_check.local_inc_q[2]);

endmodule
