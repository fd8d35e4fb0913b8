// Core reset proof between clock edges: one port, resets free at any step
module omp_ts_reset_edge_formal
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    (* gclk *) input logic step_clk,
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
  localparam int unsigned InitCycles = 3;

  // Two solver steps per core cycle. The clock rises at every odd step, and
  // the resets may change at any step, so also half way between two edges.
  logic clk = 1'b0;

  always_ff @(posedge step_clk) begin
    clk <= !clk;
  end

  // Both resets for the first cycles, and later whenever the inputs ask
  logic [1:0] init_count_q = '0;
  logic       init;
  logic       rst_n;
  logic       time_rst_n;

  assign init = init_count_q != 2'(InitCycles);

  always_ff @(posedge clk) begin
    if (init) begin
      init_count_q <= init_count_q + 1'b1;
    end
  end

  assign rst_n      = !init && !rst_i;
  assign time_rst_n = !init && !time_rst_i;

  // Host
  omp_apb_req_t apb_req;
  omp_apb_rsp_t apb_rsp;

  omp_ts_host_formal u_host (
      .clk_i     (clk),
      .init_i    (init),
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
      .clk       (clk),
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

  // The clock unit's requests, registers and clocks, and what the servo and
  // the host see of its reset, one step back
  typedef struct packed {
    omp_ts_inc_load_t  inc_load;
    omp_ts_rate_load_t rate_load;
    omp_ts_step_t      step;
  } requests_t;

  typedef struct packed {
    omp_ts_inc_t  local_inc;
    omp_ts_inc_t  sync_inc;
    omp_ts_rate_t rate;
    omp_ts_step_t step;
  } registers_t;

  typedef struct packed {
    omp_ts_clock_t             local_time;
    omp_ts_clock_t             sync_time;
    logic [StepCountWidth-1:0] steps;
    logic                      inc_after_clock_reset;
    omp_apb_rsp_t              apb_rsp;
  } clock_state_t;

  requests_t    requests;
  registers_t   registers;
  clock_state_t clock_state;
  requests_t    requests_q;
  registers_t   registers_q;
  clock_state_t clock_state_q;
  omp_time_t    ptp_time_q;
  logic         clk_q;
  logic         rst_n_q;
  logic         time_rst_n_q;
  logic         started_q = 1'b0;
  logic         rose;
  logic         time_unit_running;

  assign requests = '{
          inc_load: u_dut.u_clock.inc_load_i,
          rate_load: u_dut.u_clock.rate_load_i,
          step: u_dut.u_clock.step_i
      };
  assign registers = '{
          local_inc: u_dut.u_clock.local_inc_q,
          sync_inc: u_dut.u_clock.sync_inc_q,
          rate: u_dut.u_clock.rate_q,
          step: u_dut.u_clock.step_q
      };
  assign clock_state = '{
          local_time: u_dut.u_clock.local_time,
          sync_time: u_dut.u_clock.sync_time,
          steps: u_dut.u_clock.steps_q,
          inc_after_clock_reset: u_dut.u_servo.inc_after_clock_reset_q,
          apb_rsp: apb_rsp
      };

  always_ff @(posedge step_clk) begin
    requests_q    <= requests;
    registers_q   <= registers;
    clock_state_q <= clock_state;
    ptp_time_q    <= ptp_time;
    clk_q         <= clk;
    rst_n_q       <= rst_n;
    time_rst_n_q  <= time_rst_n;
    started_q     <= 1'b1;
  end

  assign rose = clk && !clk_q;

  // Start as after the second edge of the power-up reset
  always_comb begin
    if (!started_q) begin
      assume (u_dut.rst_core_q == '0 && u_dut.rst_time_q == '0);
    end
  end
  assign time_unit_running = u_dut.rst_time_n;

  // Nothing the clock unit takes in or holds moves between two edges, and
  // neither does what the servo and the host see of its reset, whatever the
  // two resets do: one falling while the other is low waits for the clock
  // as well.
  always_comb begin
    if (started_q && !rose) begin
      requests_on_edge_a : assert (requests == requests_q);
      registers_on_edge_a : assert (registers == registers_q);
      clock_on_edge_a : assert (clock_state == clock_state_q);
      time_on_edge_a : assert (ptp_time == ptp_time_q);
    end
  end

  // Reachability: rst_n falls half way through a cycle in which a request
  // is on its way to the clock unit, and the core then enters reset with
  // the clock unit running
  logic falling_between;
  logic cut_q;

  assign falling_between = started_q && !rose && rst_n_q && !rst_n && time_unit_running;

  always_ff @(posedge step_clk) begin
    if (!started_q || !time_unit_running) begin
      cut_q <= 1'b0;
    end else if (falling_between && (requests.inc_load.valid || requests.rate_load.valid
                                     || requests.step.valid)) begin
      cut_q <= 1'b1;
    end
  end

  // Reachability: time_rst_n alone falls half way through a cycle with the
  // clock running, and the clock unit then enters reset
  logic time_falling_between;
  logic time_cut_q;

  assign time_falling_between = started_q && !rose && time_rst_n_q && !time_rst_n && rst_n
      && ptp_time_q != '0;

  always_ff @(posedge step_clk) begin
    if (!started_q || !rst_n) begin
      time_cut_q <= 1'b0;
    end else if (time_falling_between) begin
      time_cut_q <= 1'b1;
    end
  end

  // Reachability: each reset falls half way through a cycle while the other
  // is already low and its part is in reset
  logic time_falls_in_core_reset;
  logic core_falls_in_time_reset;

  assign time_falls_in_core_reset = started_q && !rose && time_rst_n_q && !time_rst_n && !rst_n
      && !u_dut.rst_core_n && time_unit_running && ptp_time_q != '0;
  assign core_falls_in_time_reset = started_q && !rose && rst_n_q && !rst_n && !time_rst_n
      && !time_unit_running && u_dut.rst_core_n;

  always_comb begin
    cover_time_falls_in_core_reset_c : cover (time_falls_in_core_reset);
    cover_core_falls_in_time_reset_c : cover (core_falls_in_time_reset);
    cover_inc_load_cut_c : cover (falling_between && requests.inc_load.valid);
    cover_step_cut_c : cover (falling_between && requests.step.valid);
    cover_core_in_reset_c : cover (cut_q && !u_dut.rst_core_n && time_unit_running);
    cover_time_falling_between_c : cover (time_falling_between);
    cover_clock_in_reset_c : cover (time_cut_q && !time_unit_running && rst_n);
  end

endmodule
