// Reset from unknown state: control outputs of the time synchronization core's netlist after reset
module tb_tsync_reset_x;
  import omp_pkg::*;
  import omp_ts_pkg::*;

  localparam omp_ts_cfg_t Cfg = OmpTsDefaultCfg;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam real ClockPeriodNs = 1.876;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 2 * Cfg.tick_cycles + 1000;

  logic            clk;
  logic            rst_n;
  logic            time_rst_n;
  omp_apb_req_t    apb_req;
  omp_apb_rsp_t    apb_rsp;
  omp_time_t       ptp_time;
  omp_fab_tx_req_t [NumPorts-1:0] msg_req;
  omp_fab_tx_rsp_t [NumPorts-1:0] msg_rsp;
  omp_xgmii_t      [NumPorts-1:0] xgmii_tx;
  logic            [NumPorts-1:0] tx_ce;
  omp_ts_phase_t   [NumPorts-1:0] tx_phase;
  omp_xgmii_t      [NumPorts-1:0] xgmii_rx;
  logic            [NumPorts-1:0] rx_ce;
  omp_ts_phase_t   [NumPorts-1:0] rx_phase;
  logic            irq;

  omp_tsync u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_rst_n(time_rst_n),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .ptp_time_o(ptp_time),
      .msg_req_o (msg_req),
      .msg_rsp_i (msg_rsp),
      .xgmii_tx_i(xgmii_tx),
      .tx_ce_i   (tx_ce),
      .tx_phase_i(tx_phase),
      .xgmii_rx_i(xgmii_rx),
      .rx_ce_i   (rx_ce),
      .rx_phase_i(rx_phase),
      .irq_o     (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriodNs / 2.0) clk = ~clk;
  end

  // Idle ports at 10G, fabric ready
  initial begin
    apb_req  = '0;
    msg_rsp  = {NumPorts{omp_fab_tx_rsp_t'{ready: 1'b1, room: '1}}};
    xgmii_tx = {NumPorts{XgmiiIdleWord}};
    xgmii_rx = {NumPorts{XgmiiIdleWord}};
    tx_ce    = '1;
    rx_ce    = '1;
    tx_phase = '0;
    rx_phase = '0;
  end

  // Control outputs and the time, sampled between edges. The ports' gate
  // schedules act on ptp_time_o, so it is held to the same rule.
  function automatic string unknown_outputs();
    string text;
    text = "";
    if ($isunknown(apb_rsp.pready)) text = {text, " pready"};
    if ($isunknown(apb_rsp.pslverr)) text = {text, " pslverr"};
    for (int p = 0; p < NumPorts; p++) begin
      if ($isunknown(msg_req[p].valid)) text = {text, $sformatf(" msg_req[%0d] valid", p)};
      else if (msg_req[p].valid && $isunknown({msg_req[p].first, msg_req[p].last, msg_req[p].error}))
        text = {text, $sformatf(" msg_req[%0d] first, last or error", p)};
    end
    if ($isunknown(ptp_time)) text = {text, " ptp_time"};
    if ($isunknown(irq)) text = {text, " irq"};
    return text;
  endfunction

  int unsigned x_flops;
  int unsigned x_reset_flops;
  int flop_file;

`include "reset_x_flops.svh"

  initial begin
    int unsigned failures;
    string missing;
    string flop_path;
    failures = 0;

    // Both resets, released together just after a falling edge
    rst_n      = 1'b0;
    time_rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    #0.1;
    rst_n      = 1'b1;
    time_rst_n = 1'b1;

    // Two interval ticks and more
    for (int unsigned cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      missing = unknown_outputs();
      if (missing != "") begin
        failures++;
        if (failures <= 10) $error("cycle %0d after reset: unknown%s", cycle, missing);
      end
    end

    // Flops that no reset or input has set
    if (!$value$plusargs("FLOPS=%s", flop_path)) flop_path = "x_flops.txt";
    flop_file = $fopen(flop_path, "w");
    x_flops = 0;
    x_reset_flops = 0;
    count_x_flops();
    $fclose(flop_file);
    $display("flops still unknown %0d of %0d after %0d cycles, %0d of the %0d with a reset (%s)",
             x_flops, NumFlops, CheckCycles, x_reset_flops, NumResetFlops, flop_path);

    if (failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d cycles with an unknown control output", failures);
    $finish;
  end
endmodule
