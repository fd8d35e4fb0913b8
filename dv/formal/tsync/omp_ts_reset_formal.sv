// Core reset proof: one port, free resets and host writes to the clock registers
module omp_ts_reset_formal
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input logic        clk_i,
    input logic        rst_i,
    input logic        time_rst_i,
    input logic        access_i,
    input logic        write_i,
    input logic [2:0]  register_i,
    input logic [31:0] wdata_i
);

  localparam omp_ts_cfg_t Cfg = '{
      num_ports: 1,
      window_depth: 2,
      tick_cycles: 16,
      clock_period_ps: 1876
  };

  // Both resets in the first cycle, and later whenever the inputs ask
  logic init_q = 1'b1;
  logic rst_n;
  logic time_rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n      = !init_q && !rst_i;
  assign time_rst_n = !init_q && !time_rst_i;

  // Start as after the second edge of the power-up reset
  always_comb begin
    if (init_q) begin
      assume (u_dut.rst_core_q == '0 && u_dut.rst_time_q == '0);
    end
  end

  // Host
  omp_apb_req_t apb_req;
  omp_apb_rsp_t apb_rsp;

  omp_ts_host_formal u_host (
      .clk_i     (clk_i),
      .init_i    (init_q),
      .access_i  (access_i),
      .write_i   (write_i),
      .register_i(register_i),
      .wdata_i   (wdata_i),
      .apb_req_o (apb_req),
      .apb_rsp_i (apb_rsp)
  );

  // One port with an idle link and a fabric that always takes words
  omp_time_t       ptp_time;
  omp_fab_tx_req_t msg_req;
  omp_fab_tx_rsp_t msg_rsp;
  logic            irq;

  assign msg_rsp.ready = 1'b1;
  assign msg_rsp.room  = '1;

  omp_tsync #(
      .CFG(Cfg)
  ) u_dut (
      .clk       (clk_i),
      .rst_n     (rst_n),
      .time_rst_n(time_rst_n),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .ptp_time_o(ptp_time),
      .msg_req_o (msg_req),
      .msg_rsp_i (msg_rsp),
      .xgmii_tx_i(XgmiiIdleWord),
      .tx_ce_i   (1'b0),
      .tx_phase_i('0),
      .xgmii_rx_i(XgmiiIdleWord),
      .rx_ce_i   (1'b0),
      .rx_phase_i('0),
      .irq_o     (irq)
  );

  // Local increment that the rate in force was computed for, taken from the
  // operand of the answer that the clock unit loads. The answer values are
  // free here, so this stands for SYNC_INC = LOCAL_INC x (1 + RATE).
  localparam int unsigned PeriodWidth = 64;
  localparam omp_ts_inc_t ResetInc = IncWidth'(
      (PeriodWidth'(Cfg.clock_period_ps) << FracWidth) / PeriodWidth'(1000));
  localparam int unsigned SettleCycles = 3;

  omp_ts_inc_t operand_q;
  omp_ts_inc_t rate_base_q = ResetInc;
  logic        answer_error_q = 1'b0;
  logic [1:0]  running_q = '0;
  logic        servo_idle;
  logic        settled;

  always_ff @(posedge clk_i) begin
    if (u_dut.u_servo.load) begin
      operand_q <= u_dut.u_servo.job_first_q[IncWidth-1:0];
    end
    if (init_q || !u_dut.rst_time_n) begin
      rate_base_q <= ResetInc;
    end else if (u_dut.rate_load.valid) begin
      rate_base_q <= operand_q;
    end
  end

  // An increment answer with its error flag loads nothing until the next job
  always_ff @(posedge clk_i) begin
    if (init_q || !u_dut.rst_time_n || u_dut.u_servo.issue_inc) begin
      answer_error_q <= 1'b0;
    end else if (u_dut.u_servo.answer && u_dut.u_servo.job_kind_q == JobIncrement &&
                 u_dut.u_servo.job_i.error) begin
      answer_error_q <= 1'b1;
    end
  end

  // Cycles with both resets released
  always_ff @(posedge clk_i) begin
    if (init_q || !u_dut.rst_core_n || !u_dut.rst_time_n) begin
      running_q <= '0;
    end else if (running_q != 2'(SettleCycles)) begin
      running_q <= running_q + 1'b1;
    end
  end

  assign servo_idle = !u_dut.u_servo.job_valid_q && !u_dut.u_servo.pending_q &&
      !u_dut.rate_load.valid && !u_dut.inc_load.valid && !answer_error_q;
  assign settled = u_dut.rst_core_n && u_dut.rst_time_n && running_q == 2'(SettleCycles) &&
      servo_idle;

  // Once the servo is idle out of reset, the rate in force belongs to the
  // local increment in force, also after a core reset that cut its job
  rate_for_local_inc_a :
  assert property (@(posedge clk_i) !settled || rate_base_q == u_dut.u_clock.local_inc_q);

  // Reachability: rst_n falls while the servo's increment job is in the
  // arithmetic unit, or while a host step is on its way in the clock unit,
  // and the core leaves reset with the spell still quiet, and ptp_time_o is
  // checked after a cut step. The core also goes through reset while the
  // clock unit runs a local increment without its rate, and the servo is
  // idle again afterwards.
  logic in_flight_q;
  logic job_cut_q;
  logic step_cut_q;
  logic inc_cut_q;

  always_ff @(posedge clk_i) begin
    in_flight_q <= u_dut.u_servo.job_valid_q && !u_dut.u_servo.job_i.valid;
    if (init_q || !time_rst_n) begin
      job_cut_q  <= 1'b0;
      step_cut_q <= 1'b0;
      inc_cut_q  <= 1'b0;
    end else begin
      if (rst_i) begin
        job_cut_q  <= job_cut_q || in_flight_q;
        step_cut_q <= step_cut_q || u_dut.u_clock.step_q.valid;
      end
      if (!u_dut.rst_core_n && u_dut.u_clock.local_inc_q != rate_base_q) begin
        inc_cut_q <= 1'b1;
      end
    end
  end

  cover_job_cut_c :
  cover property (@(posedge clk_i) job_cut_q && u_dut.rst_core_n && u_dut.u_reset_check.quiet);
  cover_step_cut_c :
  cover property (@(posedge clk_i) step_cut_q && u_dut.rst_core_n && u_dut.u_reset_check.quiet);
  cover_settled_after_inc_cut_c :
  cover property (@(posedge clk_i) inc_cut_q && settled && u_dut.u_reset_check.quiet);
  cover_time_after_step_cut_c :
  cover property (@(posedge clk_i) step_cut_q && u_dut.u_reset_check.quiet
      && u_dut.u_reset_check.age_q >= 3'(u_dut.u_reset_check.SteadyCycles));

endmodule
