// Reset from unknown state: control outputs of the netlist after reset
module tb_reset_x;
  import omp_pkg::*;

  localparam real ClockPeriodNs = 1.876;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 2000;

  logic            clk;
  logic            rst_n;
  omp_apb_req_t    apb_req;
  omp_apb_rsp_t    apb_rsp;
  omp_time_t       ptp_time;
  omp_fab_tx_req_t fab_tx_req;
  omp_fab_tx_rsp_t fab_tx_rsp;
  omp_fab_rx_req_t fab_rx_req;
  omp_fab_rx_rsp_t fab_rx_rsp;
  omp_xgmii_t      xgmii_tx;
  omp_xgmii_t      xgmii_rx;
  logic [NumClasses-1:0] tx_gate_state;
  logic            irq;

  omp_tsn_port u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .ptp_time_i     (ptp_time),
      .fab_tx_req_i   (fab_tx_req),
      .fab_tx_rsp_o   (fab_tx_rsp),
      .fab_rx_req_o   (fab_rx_req),
      .fab_rx_rsp_i   (fab_rx_rsp),
      .xgmii_tx_o     (xgmii_tx),
      .tx_ce_i        (1'b1),
      .tx_gate_state_o(tx_gate_state),
      .xgmii_rx_i     (xgmii_rx),
      .rx_ce_i        (1'b1),
      .irq_o          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriodNs / 2.0) clk = ~clk;
  end

  // Idle neighbours, time running
  initial begin
    apb_req    = '0;
    fab_tx_req = '0;
    fab_rx_rsp = '{ready: 1'b1};
    xgmii_rx   = XgmiiIdleWord;
    ptp_time   = '{sec: 48'd1000, ns: 32'd0};
  end

  always @(posedge clk) ptp_time.ns <= ptp_time.ns + 32'd2;

  // Control outputs, sampled between edges
  function automatic string unknown_outputs();
    string text;
    text = "";
    if ($isunknown(apb_rsp.pready)) text = {text, " pready"};
    if ($isunknown(apb_rsp.pslverr)) text = {text, " pslverr"};
    if ($isunknown(fab_tx_rsp.ready)) text = {text, " fab_tx ready"};
    if ($isunknown(fab_rx_req.valid)) text = {text, " fab_rx valid"};
    if ($isunknown(xgmii_tx.ctrl)) text = {text, " xgmii_tx ctrl"};
    if ($isunknown(tx_gate_state)) text = {text, " tx_gate_state"};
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

    // Reset, released just after a falling edge
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    #0.1 rst_n = 1'b1;

    for (int unsigned cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      missing = unknown_outputs();
      if (missing != "") begin
        failures++;
        if (failures <= 10) $error("cycle %0d after reset: unknown%s", cycle, missing);
      end
    end

    // Flops that no reset or traffic has set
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
