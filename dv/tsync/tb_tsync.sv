// Top-level testbench of omp_tsync
module tb_tsync;
  import omp_pkg::*;
  import omp_ts_pkg::*;
  import omp_ts_tb_pkg::*;

`ifndef TS_TB_PORTS
`define TS_TB_PORTS 2
`endif

  localparam int unsigned NumCores = 3;
  localparam int unsigned NumPorts = `TS_TB_PORTS;
  localparam longint NeverCycle = longint'(1) << 62;
  localparam int unsigned ApbTimeoutCycles = 1000;
  localparam int unsigned ReportLimit = 20;

  localparam omp_ts_cfg_t CoreCfg = '{
      num_ports: NumPorts,
      window_depth: 8,
      tick_cycles: 8134,
      clock_period_ps: 1876
  };

  // Results
  int unsigned tb_error_count;
  int unsigned tb_check_count;

  function automatic longint now_fs();
    return longint'($realtime * 1.0e6);
  endfunction

  function automatic void tb_fail(input string message);
    tb_error_count++;
    $error("%0.3f ns: %s", $realtime, message);
  endfunction

  function automatic void tb_check(input bit ok, input string message);
    tb_check_count++;
    if (!ok) tb_fail(message);
  endfunction

  function automatic void measure(input string name, input real value, input string unit,
                                  input real target);
    $display("MEASURE %s %0.6f %s target %0.6f", name, value, unit, target);
    if (value > target) tb_fail($sformatf("%s is %0.6f %s, target %0.6f", name, value, unit, target));
  endfunction

  // Settings, read from plusargs by harness_defaults and changed by a test
  // before harness_start
  int unsigned num_cores = 2;
  real core_ppm[NumCores];
  omp_speed_e port_speed[NumCores][NumPorts];
  int unsigned msg_backpressure_pct[NumCores][NumPorts];
  bit msg_stall[NumCores][NumPorts];
  int unsigned bg_load_pct[NumCores][NumPorts];
  int unsigned bg_max_bytes = 1514;
  int unsigned queue_delay_max_ns = 200;
  bit ptp_check_on[NumCores];
  longint fixed_delay_fs = -1;
  bit harness_started;

  // Register settings of each core, as configure_core wrote them
  logic [7:0] cfg_domain[NumCores];
  logic [2:0] cfg_ptp_tc[NumCores];
  logic [31:0] cfg_rx_latency[NumCores][NumPorts];
  logic [31:0] cfg_tx_latency[NumCores][NumPorts];
  bit cfg_latency_written[NumCores][NumPorts];

  // Clocks and resets. edge_count is the index of the last rising edge, so
  // after an edge the cycle that it starts has the same index.
  logic clk[NumCores];
  longint edge_count[NumCores];
  ts_clock_model clock_model[NumCores];
  logic rst_n[NumCores];
  logic time_rst_n[NumCores];
  longint core_reset_from_cycle[NumCores];
  longint core_out_of_reset_cycle[NumCores];

  // Core pins
  omp_apb_req_t apb_req[NumCores];
  omp_apb_rsp_t apb_rsp[NumCores];
  omp_time_t ptp_time[NumCores];
  omp_fab_tx_req_t [NumPorts-1:0] msg_req[NumCores];
  omp_fab_tx_rsp_t [NumPorts-1:0] msg_rsp[NumCores];
  omp_xgmii_t [NumPorts-1:0] xgmii_tx[NumCores];
  logic [NumPorts-1:0] tx_ce[NumCores];
  omp_ts_phase_t [NumPorts-1:0] tx_phase[NumCores];
  omp_xgmii_t [NumPorts-1:0] xgmii_rx[NumCores];
  logic [NumPorts-1:0] rx_ce[NumCores];
  omp_ts_phase_t [NumPorts-1:0] rx_phase[NumCores];
  logic irq[NumCores];

  // Reference-plane start of the word on each XGMII, beside the word
  longint tx_slot_fs[NumCores][NumPorts];
  longint rx_slot_fs[NumCores][NumPorts];

  // Port, PCS and link models
  ts_stream tx_stream[NumCores][NumPorts];
  ts_stream rx_source[NumCores][NumPorts];
  longint rx_slot0_fs[NumCores][NumPorts];
  longint rx_word_fs[NumCores][NumPorts];
  ts_link links[$];
  int port_link[NumCores][NumPorts];
  int port_link_dir[NumCores][NumPorts];

  // Monitors
  ts_xgmii_decoder tx_decoder[NumCores][NumPorts];
  ts_xgmii_decoder rx_decoder[NumCores][NumPorts];
  ts_frame tx_frames[NumCores][NumPorts][$];
  ts_frame rx_frames[NumCores][NumPorts][$];
  ts_frame msg_log[NumCores][NumPorts][$];
  real spec_worst_ns;
  int unsigned spec_checks;
  int unsigned ptp_checks[NumCores];
  int unsigned ptp_errors[NumCores];
  int unsigned reset_cycles_checked[NumCores];

  // Message stream state of the port model
  bit msg_open[NumCores][NumPorts];
  bit msg_cut_pending[NumCores][NumPorts];
  bit msg_offer_pending[NumCores][NumPorts];
  omp_fab_tx_req_t msg_offer_word[NumCores][NumPorts];
  ts_frame msg_current[NumCores][NumPorts];
  int unsigned msg_len[NumCores][NumPorts];
  int unsigned msg_protocol_errors[NumCores][NumPorts];
  int unsigned msg_restarts[NumCores][NumPorts];
  int unsigned msg_cut_frames[NumCores][NumPorts];
  longint msg_first_offer_after_reset[NumCores][NumPorts];

  initial begin
    for (int c = 0; c < NumCores; c++) begin
      clk[c] = 1'b0;
      rst_n[c] = 1'b0;
      time_rst_n[c] = 1'b0;
      edge_count[c] = -1;
      core_reset_from_cycle[c] = PowerUpResetCycle;
      core_out_of_reset_cycle[c] = NeverCycle;
      apb_req[c] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        msg_rsp[c][p] = '{ready: 1'b0, room: '1};
        xgmii_tx[c][p] = XgmiiIdleWord;
        xgmii_rx[c][p] = XgmiiIdleWord;
        tx_ce[c][p] = 1'b0;
        rx_ce[c][p] = 1'b0;
        tx_phase[c][p] = '0;
        rx_phase[c][p] = '0;
        port_link[c][p] = -1;
        port_link_dir[c][p] = 0;
        msg_first_offer_after_reset[c][p] = -1;
      end
    end
  end

  // Cores
  for (genvar gc = 0; gc < NumCores; gc++) begin : g_core
`ifdef TS_TB_NETLIST
    // A synthesized netlist has no parameters and stands for the core at its
    // default configuration, so the testbench must be built to match it.
    if (CoreCfg != OmpTsDefaultCfg) begin : g_cfg_mismatch
      initial $fatal(1, "the netlist is the core at %0d ports, the testbench has %0d",
                     OmpTsDefaultCfg.num_ports, NumPorts);
    end

    omp_tsync u_core (
`else
    omp_tsync #(
        .CFG(CoreCfg)
    ) u_core (
`endif
        .clk       (clk[gc]),
        .rst_n     (rst_n[gc]),
        .time_rst_n(time_rst_n[gc]),
        .apb_req_i (apb_req[gc]),
        .apb_rsp_o (apb_rsp[gc]),
        .ptp_time_o(ptp_time[gc]),
        .msg_req_o (msg_req[gc]),
        .msg_rsp_i (msg_rsp[gc]),
        .xgmii_tx_i(xgmii_tx[gc]),
        .tx_ce_i   (tx_ce[gc]),
        .tx_phase_i(tx_phase[gc]),
        .xgmii_rx_i(xgmii_rx[gc]),
        .rx_ce_i   (rx_ce[gc]),
        .rx_phase_i(rx_phase[gc]),
        .irq_o     (irq[gc])
    );

    // Clock with an exact period in femtoseconds. The first edge comes at
    // the clock model's first_edge_fs from time 0.
    initial begin : clock_gen
      longint high_fs;
      longint low_fs;
      longint index;
      wait (harness_started);
      if (gc < num_cores) begin
        high_fs = clock_model[gc].period_fs / 2;
        low_fs = clock_model[gc].period_fs - high_fs;
        #(real'(clock_model[gc].first_edge_fs) / 1.0e6);
        index = 0;
        forever begin
          edge_count[gc] = index;
          clk[gc] = 1'b1;
          #(real'(high_fs) / 1.0e6);
          clk[gc] = 1'b0;
          #(real'(low_fs) / 1.0e6);
          index++;
        end
      end
    end

    always @(posedge clk[gc]) begin
      if (harness_started) core_edge(gc);
    end
  end

  // Settings
  task automatic harness_defaults();
    int value;
    real ppm;
    if ($value$plusargs("CORES=%d", value)) num_cores = value;
    if (num_cores < 1 || num_cores > NumCores) $fatal(1, "CORES must be 1 to %0d", NumCores);
    for (int c = 0; c < NumCores; c++) begin
      core_ppm[c] = (c == 0) ? 100.0 : (c == 1) ? -100.0 : 50.0;
      ptp_check_on[c] = 1'b1;
      cfg_domain[c] = 8'd0;
      cfg_ptp_tc[c] = 3'd7;
      for (int p = 0; p < NumPorts; p++) begin
        port_speed[c][p] = Speed10G;
        msg_backpressure_pct[c][p] = 0;
        msg_stall[c][p] = 1'b0;
        bg_load_pct[c][p] = 0;
      end
    end
    if ($value$plusargs("PPM0=%f", ppm)) core_ppm[0] = ppm;
    if ($value$plusargs("PPM1=%f", ppm)) core_ppm[1] = ppm;
    if ($value$plusargs("PPM2=%f", ppm)) core_ppm[2] = ppm;
    if ($value$plusargs("SPEED=%d", value)) set_all_speeds(omp_speed_e'(value));
    if ($value$plusargs("BACKPRESSURE=%d", value)) set_all_backpressure(value);
    if ($value$plusargs("BG_LOAD=%d", value)) set_all_background(value);
    if ($value$plusargs("BG_MAX=%d", value)) bg_max_bytes = value;
    if ($value$plusargs("QUEUE_NS=%d", value)) queue_delay_max_ns = value;
    if ($value$plusargs("DELAY_NS=%d", value)) fixed_delay_fs = longint'(value) * FsPerNs;
  endtask

  function automatic void set_all_speeds(input omp_speed_e speed);
    for (int c = 0; c < NumCores; c++) for (int p = 0; p < NumPorts; p++) port_speed[c][p] = speed;
  endfunction

  function automatic void set_all_backpressure(input int unsigned percent);
    for (int c = 0; c < NumCores; c++)
    for (int p = 0; p < NumPorts; p++) msg_backpressure_pct[c][p] = percent;
  endfunction

  function automatic void set_all_background(input int unsigned percent);
    for (int c = 0; c < NumCores; c++) for (int p = 0; p < NumPorts; p++) bg_load_pct[c][p] = percent;
  endfunction

  // Links, joined before harness_start
  function automatic int link_connect(input int core_a, input int port_a, input int core_b,
                                      input int port_b, input longint delay_ab_fs,
                                      input longint delay_ba_fs);
    ts_link link;
    if (harness_started) $fatal(1, "links are joined before harness_start");
    if (port_link[core_a][port_a] >= 0 || port_link[core_b][port_b] >= 0) begin
      $fatal(1, "core %0d port %0d or core %0d port %0d is already linked", core_a, port_a,
             core_b, port_b);
    end
    link = new(core_a, port_a, core_b, port_b, delay_ab_fs, delay_ba_fs);
    links.push_back(link);
    port_link[core_a][port_a] = links.size() - 1;
    port_link_dir[core_a][port_a] = 1;
    port_link[core_b][port_b] = links.size() - 1;
    port_link_dir[core_b][port_b] = 0;
    return links.size() - 1;
  endfunction

  function automatic longint random_delay_fs();
    if (fixed_delay_fs >= 0) return fixed_delay_fs;
    return longint'($urandom_range(0, 1_000_000_000));
  endfunction

  // Two cores: port p to port p. Three: a ring over ports 0 and 1, and port
  // p of core 0 to port p of core 1 above that.
  function automatic void harness_default_links();
    if (num_cores == 2) begin
      for (int p = 0; p < NumPorts; p++) begin
        void'(link_connect(0, p, 1, p, random_delay_fs(), random_delay_fs()));
      end
    end else if (num_cores == 3) begin
      void'(link_connect(0, 0, 1, 0, random_delay_fs(), random_delay_fs()));
      void'(link_connect(1, 1, 2, 0, random_delay_fs(), random_delay_fs()));
      void'(link_connect(2, 1, 0, 1, random_delay_fs(), random_delay_fs()));
      for (int p = 2; p < NumPorts; p++) begin
        void'(link_connect(0, p, 1, p, random_delay_fs(), random_delay_fs()));
      end
    end
  endfunction

  // Models, then clocks and both resets of every core
  task automatic harness_start();
    if (now_fs() != 0) $fatal(1, "harness_start must be called at time 0");
    for (int c = 0; c < num_cores; c++) begin
      longint period;
      period = longint'(real'(NominalPeriodFs) / (1.0 + core_ppm[c] * 1.0e-6));
      clock_model[c] = new(period, longint'($urandom_range(1000, 32'(period))));
      $display("core %0d: %0.3f ppm, period %0d fs, first edge at %0d fs", c, core_ppm[c], period,
               clock_model[c].first_edge_fs);
      for (int p = 0; p < NumPorts; p++) begin
        omp_speed_e speed;
        speed = port_speed[c][p];
        tx_stream[c][p] = new(c, p, speed, longint'($urandom_range(0, 32'(word_fs(speed) - 1))));
        tx_stream[c][p].bg_load_pct = bg_load_pct[c][p];
        tx_stream[c][p].bg_max_bytes = bg_max_bytes;
        tx_decoder[c][p] = new(c, p, DirTx);
        tx_decoder[c][p].medium_offset_fs = tx_pcs_latency_fs(speed);
        rx_decoder[c][p] = new(c, p, DirRx);
        rx_decoder[c][p].medium_offset_fs = -rx_pcs_latency_fs(speed);
        rx_source[c][p] = null;
        rx_slot0_fs[c][p] = longint'($urandom_range(0, 32'(word_fs(speed) - 1)));
        rx_word_fs[c][p] = word_fs(speed);
      end
    end

    // Each direction of a link: the receiving port's word grid is the
    // sender's, later by both PCS latencies and the delay
    foreach (links[l]) begin
      for (int dir = 0; dir < 2; dir++) begin
        int from_core;
        int from_port;
        int to_core;
        int to_port;
        ts_stream source;
        from_core = links[l].core[dir];
        from_port = links[l].port[dir];
        to_core = links[l].core[1-dir];
        to_port = links[l].port[1-dir];
        if (from_core >= num_cores || to_core >= num_cores) $fatal(1, "link %0d joins a core not in use", l);
        if (port_speed[from_core][from_port] != port_speed[to_core][to_port]) begin
          $fatal(1, "link %0d joins ports of different speeds", l);
        end
        source = tx_stream[from_core][from_port];
        source.linked = 1'b1;
        source.faults = links[l].faults[dir];
        rx_source[to_core][to_port] = source;
        rx_slot0_fs[to_core][to_port] = source.slot0_fs +
            tx_pcs_latency_fs(source.speed) + links[l].delay_fs[dir] +
            rx_pcs_latency_fs(source.speed);
        $display("link %0d: core %0d port %0d to core %0d port %0d, %0d fs, %s", l, from_core,
                 from_port, to_core, to_port, links[l].delay_fs[dir], speed_name(source.speed));
      end
    end

    harness_started = 1'b1;
    for (int c = 0; c < num_cores; c++) begin
      fork
        automatic int core = c;
        begin
          longint release_cycle;
          repeat (6 + $urandom_range(0, 4)) wait_edge(core);
          release_reset(core, 1'b1, 1'b1, release_cycle);
        end
      join_none
    end
    wait fork;
    for (int c = 0; c < num_cores; c++) wait_out_of_reset(c);
  endtask

  // Edges and time
  task automatic wait_edge(input int c);
    case (c)
      0: @(posedge clk[0]);
      1: @(posedge clk[1]);
      default: @(posedge clk[2]);
    endcase
  endtask

  task automatic wait_negedge(input int c);
    case (c)
      0: @(negedge clk[0]);
      1: @(negedge clk[1]);
      default: @(negedge clk[2]);
    endcase
  endtask

  task automatic wait_cycles(input int c, input int unsigned count);
    repeat (count) wait_edge(c);
  endtask

  // Returns at the first rising edge whose index is at least edge_index
  task automatic wait_until_edge(input int c, input longint edge_index);
    while (edge_count[c] < edge_index) wait_edge(c);
  endtask

  task automatic wait_until_fs(input longint t_fs);
    longint now;
    now = now_fs();
    if (t_fs > now) #(real'(t_fs - now) / 1.0e6);
  endtask

  task automatic wait_us(input real us);
    #(us * 1000.0);
  endtask

  // Local time of a core at a true time, in 2^-16 ns and in ns
  function automatic longint local_stamp(input int c, input longint t_fs);
    return fine_to_stamp(clock_model[c].local_at(t_fs));
  endfunction

  function automatic real local_ns(input int c, input longint t_fs);
    return fine_to_ns(clock_model[c].local_at(t_fs));
  endfunction

  // Resets change at a falling edge, in the cycle that the last rising edge
  // started. Each reset has its own two-flop synchronizer with no clear, so
  // after a fall in cycle m its part works normally in cycles m and m + 1
  // and is in reset from m + 2, also when the other reset is already low or
  // falls at the same time. After a release in cycle m the core is out of
  // reset from cycle m + 2 and the first edge that the clock unit sees out
  // of reset, its zero edge, is m + 3.
  task automatic assert_reset(input int c, input bit core, input bit time_unit);
    longint cycle;
    wait_negedge(c);
    cycle = edge_count[c];
    if (core && rst_n[c]) begin
      rst_n[c] = 1'b0;
      core_reset_from_cycle[c] = cycle + 2;
      core_out_of_reset_cycle[c] = NeverCycle;
    end
    if (time_unit && time_rst_n[c]) begin
      time_rst_n[c] = 1'b0;
      clock_model[c].reset_assert(cycle + 2);
    end
  endtask

  // Model state of a core that has just entered reset, before the monitors
  // of its first cycle in reset
  function automatic void enter_core_reset(input int c);
    cfg_ptp_tc[c] = 3'd7;
    cfg_domain[c] = 8'd0;
    for (int p = 0; p < NumPorts; p++) begin
      if (msg_open[c][p]) msg_cut_pending[c][p] = 1'b1;
      else msg_current[c][p] = null;
      msg_offer_pending[c][p] = 1'b0;
      msg_first_offer_after_reset[c][p] = -1;
    end
  endfunction

  task automatic release_reset(input int c, input bit core, input bit time_unit,
                               output longint release_cycle);
    wait_negedge(c);
    release_cycle = edge_count[c];
    if (core) begin
      rst_n[c] = 1'b1;
      core_out_of_reset_cycle[c] = release_cycle + 2;
    end
    if (time_unit) begin
      time_rst_n[c] = 1'b1;
      clock_model[c].reset_release(release_cycle + 3);
    end
  endtask

  task automatic wait_out_of_reset(input int c);
    while (edge_count[c] < core_out_of_reset_cycle[c] || edge_count[c] <
           clock_model[c].zero_edge() || !clock_model[c].running()) begin
      wait_edge(c);
    end
  endtask

  function automatic bit core_in_reset(input int c, input longint cycle);
    return cycle >= core_reset_from_cycle[c] && cycle < core_out_of_reset_cycle[c];
  endfunction

  // APB. apb_access_from puts the setup phase in the cycle that the last
  // rising edge started, so it is called right after wait_edge.
  bit apb_busy[NumCores];

  task automatic apb_access_from(input int c, input bit write, input logic [15:0] addr,
                                 input logic [31:0] wdata, output logic [31:0] rdata,
                                 output logic slverr, output int unsigned wait_states);
    omp_apb_req_t req;
    req = '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: write,
        paddr: addr,
        pwdata: wdata,
        pstrb: 4'hF,
        pprot: 3'd0
    };
    apb_req[c] <= req;
    wait_edge(c);
    req.penable = 1'b1;
    apb_req[c] <= req;
    wait_states = 0;
    forever begin
      wait_edge(c);
      if (apb_rsp[c].pready === 1'b1) break;
      wait_states++;
      if (wait_states > ApbTimeoutCycles) begin
        $fatal(1, "core %0d: APB access to 0x%03h got no PREADY in %0d cycles", c, addr,
               wait_states);
      end
    end
    rdata = apb_rsp[c].prdata;
    slverr = apb_rsp[c].pslverr;
    apb_req[c] <= '0;
  endtask

  task automatic apb_access(input int c, input bit write, input logic [15:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic slverr);
    int unsigned wait_states;
    while (apb_busy[c]) wait_edge(c);
    apb_busy[c] = 1'b1;
    wait_edge(c);
    apb_access_from(c, write, addr, wdata, rdata, slverr, wait_states);
    apb_busy[c] = 1'b0;
  endtask

  task automatic apb_write(input int c, input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused_rdata;
    logic slverr;
    apb_access(c, 1'b1, addr, data, unused_rdata, slverr);
    if (slverr) tb_fail($sformatf("core %0d: APB write to 0x%03h answered PSLVERR", c, addr));
  endtask

  task automatic apb_read(input int c, input logic [15:0] addr, output logic [31:0] data,
                          output logic slverr);
    apb_access(c, 1'b0, addr, 32'd0, data, slverr);
  endtask

  task automatic reg_read(input int c, input logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    apb_read(c, addr, data, slverr);
    if (slverr) tb_fail($sformatf("core %0d: APB read of 0x%03h answered PSLVERR", c, addr));
  endtask

  task automatic reg_expect(input int c, input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    reg_read(c, addr, value);
    tb_check(value === expected, $sformatf("core %0d: %s (0x%03h) reads 0x%08h, expected 0x%08h",
                                           c, what, addr, value, expected));
  endtask

  // Register set-ups
  function automatic logic [63:0] core_clock_id(input int c);
    return 64'h0200_5EFF_FE10_0000 | 64'(c);
  endfunction

  function automatic logic [47:0] port_mac(input int c, input int p);
    return 48'h02_00_5E_10_00_00 | 48'(c << 8) | 48'(p);
  endfunction

  // Global settings for peer delay: domain 0, PTP class 6, window 8, two
  // lost exchanges allowed, 64 ticks of egress time-out and a delay
  // threshold far above any link
  task automatic configure_core(input int c);
    logic [63:0] clock_id;
    clock_id = core_clock_id(c);
    cfg_domain[c] = 8'd0;
    cfg_ptp_tc[c] = 3'd6;
    apb_write(c, RegCtrl, {13'd0, cfg_ptp_tc[c], cfg_domain[c], 8'd0});
    apb_write(c, RegClockIdHi, clock_id[63:32]);
    apb_write(c, RegClockIdLo, clock_id[31:0]);
    apb_write(c, RegPdCtrl, {16'd0, 8'd64, 4'd2, 4'd8});
    apb_write(c, RegPdDelayThresh, 32'd100000);
  endtask

  // Latency registers of a port, as the testbench is about to write them
  function automatic void set_latency_model(input int c, input int p, input omp_speed_e speed);
    cfg_rx_latency[c][p] = latency_register(rx_pcs_latency_fs(speed));
    cfg_tx_latency[c][p] = latency_register(tx_pcs_latency_fs(speed));
    cfg_latency_written[c][p] = 1'b1;
  endfunction

  task automatic configure_port(input int c, input int p, input omp_ts_role_e role,
                                input int log_interval);
    logic [47:0] mac;
    omp_speed_e speed;
    mac = port_mac(c, p);
    speed = port_speed[c][p];
    apb_write(c, port_addr(p, PortMacHi), {16'd0, mac[47:32]});
    apb_write(c, port_addr(p, PortMacLo), mac[31:0]);
    set_latency_model(c, p, speed);
    apb_write(c, port_addr(p, PortRxLatency), cfg_rx_latency[c][p]);
    apb_write(c, port_addr(p, PortTxLatency), cfg_tx_latency[c][p]);
    apb_write(c, port_addr(p, PortCtrl), port_ctrl_value(role, speed, log_interval));
  endtask

  // Every port of every core in use not Disabled, running peer delay
  task automatic configure_all(input int log_interval);
    for (int c = 0; c < num_cores; c++) begin
      fork
        automatic int core = c;
        begin
          configure_core(core);
          for (int p = 0; p < NumPorts; p++) configure_port(core, p, RoleMaster, log_interval);
        end
      join_none
    end
    wait fork;
  endtask

  // Work of every rising edge: monitors of the cycle that the edge ends,
  // then the words and ready of the cycle that it starts
  task automatic core_edge(input int c);
    longint cycle;
    longint edge_fs;
    longint next_edge_fs;
    cycle = edge_count[c] - 1;
    edge_fs = clock_model[c].edge_fs(edge_count[c]);
    next_edge_fs = edge_fs + clock_model[c].period_fs;

    if (cycle >= 0) begin
      if (cycle == core_reset_from_cycle[c]) enter_core_reset(c);
      check_time_output(c, cycle);
      check_reset_outputs(c, cycle);
      for (int p = 0; p < NumPorts; p++) begin
        monitor_xgmii(c, p, cycle);
        collect_message(c, p, cycle, edge_fs);
      end
    end

    for (int p = 0; p < NumPorts; p++) begin
      longint slot;
      longint slot_start;

      // Transmit PCS
      slot = floor_div(edge_fs - tx_stream[c][p].slot0_fs, tx_stream[c][p].word_period_fs) + 1;
      slot_start = tx_stream[c][p].slot_fs(slot);
      if (slot_start <= next_edge_fs) begin
        xgmii_tx[c][p] <= tx_stream[c][p].tx_word(slot);
        tx_ce[c][p] <= 1'b1;
        tx_phase[c][p] <= phase_value(next_edge_fs - slot_start);
        tx_slot_fs[c][p] <= slot_start;
      end else begin
        tx_ce[c][p] <= 1'b0;
      end

      // Receive PCS
      slot = floor_div(edge_fs - rx_slot0_fs[c][p], rx_word_fs[c][p]) + 1;
      slot_start = rx_slot0_fs[c][p] + slot * rx_word_fs[c][p];
      if (slot_start <= next_edge_fs) begin
        xgmii_rx[c][p] <= (rx_source[c][p] != null) ? rx_source[c][p].rx_word(slot) : XgmiiIdleWord;
        rx_ce[c][p] <= 1'b1;
        rx_phase[c][p] <= phase_value(next_edge_fs - slot_start);
        rx_slot_fs[c][p] <= slot_start;
      end else begin
        rx_ce[c][p] <= 1'b0;
      end

      // Fabric ready
      msg_rsp[c][p] <= '{
          ready: !msg_stall[c][p] && ($urandom_range(0, 99) >= msg_backpressure_pct[c][p]),
          room: '1
      };
    end
  endtask

  // ptp_time_o of cycle n is the synchronized time of edge n, which equals
  // the local time while no rate or step has been asked for
  task automatic check_time_output(input int c, input longint cycle);
    omp_time_t expected;
    if (!ptp_check_on[c] || cycle < PowerUpResetCycle) return;
    expected = fine_to_time(clock_model[c].time_at_edge(cycle));
    ptp_checks[c]++;
    if (ptp_time[c] !== expected) begin
      ptp_errors[c]++;
      if (ptp_errors[c] <= ReportLimit) begin
        tb_fail($sformatf("core %0d cycle %0d: ptp_time_o %0d.%09d, expected %0d.%09d", c, cycle,
                          ptp_time[c].sec, ptp_time[c].ns, expected.sec, expected.ns));
      end
    end
  endtask

  task automatic check_reset_outputs(input int c, input longint cycle);
    if (!core_in_reset(c, cycle)) return;
    reset_cycles_checked[c]++;
    if (apb_rsp[c].pready !== 1'b0) tb_fail($sformatf("core %0d cycle %0d: PREADY high in reset", c, cycle));
    if (irq[c] !== 1'b0) tb_fail($sformatf("core %0d cycle %0d: irq_o high in reset", c, cycle));
    for (int p = 0; p < NumPorts; p++) begin
      if (msg_req[c][p].valid !== 1'b0) begin
        tb_fail($sformatf("core %0d port %0d cycle %0d: msg_req_o valid in reset", c, p, cycle));
      end
    end
  endtask

  task automatic monitor_xgmii(input int c, input int p, input longint cycle);
    ts_frame frame;
    if (tx_ce[c][p]) begin
      frame = tx_decoder[c][p].feed(xgmii_tx[c][p], tx_slot_fs[c][p], cycle,
                                    byte_fs(port_speed[c][p]));
      if (frame != null) begin
        frame.send_fs = frame.medium_fs;
        spec_stamp(frame);
        tx_frames[c][p].push_back(frame);
      end
    end
    if (rx_ce[c][p]) begin
      frame = rx_decoder[c][p].feed(xgmii_rx[c][p], rx_slot_fs[c][p], cycle,
                                    byte_fs(port_speed[c][p]));
      if (frame != null) begin
        int link;
        int dir;
        link = port_link[c][p];
        dir = port_link_dir[c][p];
        spec_stamp(frame);
        rx_frames[c][p].push_back(frame);
        if (link >= 0) begin
          frame.send_fs = frame.medium_fs - links[link].delay_fs[dir];
          links[link].frames[dir].push_back(frame);
        end
      end
    end
  endtask

  // The stamp that the specification's formula gives for a frame, from the
  // clock of the edge that transferred its first data byte, the phase driven
  // with that word and the latency register. Checked here against the true
  // local time at the medium, so the models themselves are held to the
  // target. Frames near a clock reset are left out, and so are those of a
  // port whose latency registers the testbench has not yet written (in the
  // background traffic at bring-up, for example).
  function automatic void spec_stamp(input ts_frame frame);
    int c;
    longint edge_index;
    longint phase;
    logic signed [97:0] value;
    real error_ns;
    c = frame.core;
    frame.spec_valid = 1'b0;
    if (frame.bytes.size() == 0 || frame.data_lane != 0) return;
    if (!cfg_latency_written[c][frame.port]) return;
    edge_index = frame.data_cycle + 1;
    if (!clock_model[c].running() || edge_index < clock_model[c].zero_edge() + 16) return;
    if (clock_model[c].edge_at(frame.medium_fs) < clock_model[c].zero_edge() + 16) return;
    phase = longint'(phase_value(clock_model[c].edge_fs(edge_index) - frame.ref_fs));
    value = $signed({2'b00, clock_model[c].time_at_edge(edge_index)}) - (98'(phase) <<< 16);
    if (frame.dir == DirTx) value += 98'(cfg_tx_latency[c][frame.port]) <<< 16;
    else value -= 98'(cfg_rx_latency[c][frame.port]) <<< 16;
    frame.spec_stamp = longint'(value >>> 16);
    frame.spec_valid = 1'b1;
    error_ns = stamp_error_ns(c, frame.spec_stamp, frame.medium_fs);
    if (error_ns < 0) error_ns = -error_ns;
    spec_checks++;
    if (error_ns > spec_worst_ns) spec_worst_ns = error_ns;
    if (error_ns > 0.005) begin
      tb_fail($sformatf("testbench models: the formula's stamp is %0.6f ns off the true local time: %s",
                        error_ns, frame.describe()));
    end
  endfunction

  // Port model, fabric side: takes the core's message frames, checks the
  // stream rules and queues each frame for the wire
  function automatic void msg_error(input int c, input int p, input longint cycle,
                                    input string message);
    msg_protocol_errors[c][p]++;
    if (msg_protocol_errors[c][p] <= ReportLimit) begin
      tb_fail($sformatf("core %0d port %0d cycle %0d: message stream: %s", c, p, cycle, message));
    end
  endfunction

  task automatic collect_message(input int c, input int p, input longint cycle,
                                 input longint edge_fs);
    omp_fab_tx_req_t word;
    int unsigned count;
    word = msg_req[c][p];
    if (cycle < PowerUpResetCycle || core_in_reset(c, cycle)) return;

    if (word.valid !== 1'b1) begin
      if (msg_offer_pending[c][p]) begin
        msg_error(c, p, cycle, "valid dropped before the word was taken");
      end else if (msg_open[c][p] && !msg_cut_pending[c][p]) begin
        msg_error(c, p, cycle, "valid dropped inside a frame");
      end
      msg_offer_pending[c][p] = 1'b0;
      return;
    end

    // A word offered for the first time
    if (msg_offer_pending[c][p]) begin
      if (word !== msg_offer_word[c][p]) msg_error(c, p, cycle, "word changed before it was taken");
    end else if (word.first) begin
      if (msg_open[c][p]) begin
        if (msg_cut_pending[c][p]) finish_cut(c, p, edge_fs);
        else msg_error(c, p, cycle, "first word inside an unfinished frame");
        msg_open[c][p] = 1'b0;
      end
      if (msg_first_offer_after_reset[c][p] < 0) msg_first_offer_after_reset[c][p] = cycle;
      msg_current[c][p] = new();
      msg_current[c][p].core = c;
      msg_current[c][p].port = p;
      msg_current[c][p].dir = DirTx;
      msg_current[c][p].offer_cycle = cycle;
      if (word.tc !== cfg_ptp_tc[c] || word.len_valid !== 1'b1 || word.ct_eligible !== 1'b0 ||
          word.error !== 1'b0 || word.seq_gen_valid !== 1'b0) begin
        msg_error(c, p, cycle, $sformatf(
                  "first word metadata tc %0d len_valid %0b ct_eligible %0b error %0b seq_gen_valid %0b",
                  word.tc, word.len_valid, word.ct_eligible, word.error, word.seq_gen_valid));
      end
    end else if (!msg_open[c][p]) begin
      msg_error(c, p, cycle, "word without first outside a frame");
    end else if (msg_cut_pending[c][p]) begin
      msg_error(c, p, cycle, "the stream went on after a reset without a first word");
    end

    if (msg_rsp[c][p].ready !== 1'b1) begin
      msg_offer_pending[c][p] = 1'b1;
      msg_offer_word[c][p] = word;
      return;
    end
    msg_offer_pending[c][p] = 1'b0;
    if (msg_current[c][p] == null) return;

    // Word taken
    if (word.first) begin
      msg_open[c][p] = 1'b1;
      msg_current[c][p].take_cycle = cycle;
      msg_len[c][p] = word.len;
    end
    count = 4;
    if (word.last) begin
      count = word.bytes;
      if (count < 1 || count > 4) begin
        msg_error(c, p, cycle, $sformatf("last word with bytes = %0d", count));
        count = 4;
      end
    end
    for (int i = 0; i < count; i++) msg_current[c][p].bytes.push_back(word.data[8*i+:8]);
    if (word.last) finish_message(c, p, cycle, edge_fs);
  endtask

  function automatic longint queue_delay_fs();
    return longint'($urandom_range(0, queue_delay_max_ns)) * FsPerNs;
  endfunction

  function automatic void finish_message(input int c, input int p, input longint cycle,
                                         input longint edge_fs);
    ts_frame frame;
    frame = msg_current[c][p];
    frame.end_cycle = cycle;
    frame.parse(1'b0);
    if (msg_len[c][p] != frame.bytes.size()) begin
      msg_error(c, p, cycle, $sformatf("len %0d for a frame of %0d bytes", msg_len[c][p],
                                       frame.bytes.size()));
    end
    msg_log[c][p].push_back(frame);
    tx_stream[c][p].push_core_frame(frame.bytes, 1'b0, edge_fs + queue_delay_fs());
    msg_open[c][p] = 1'b0;
    msg_current[c][p] = null;
  endfunction

  // A frame cut by a reset goes on the wire as far as it came, ending with
  // /E/, once the next first word shows that it will not be finished
  function automatic void finish_cut(input int c, input int p, input longint edge_fs);
    ts_frame frame;
    frame = msg_current[c][p];
    frame.cut = 1'b1;
    frame.parse(1'b0);
    msg_log[c][p].push_back(frame);
    tx_stream[c][p].push_core_frame(frame.bytes, 1'b1, edge_fs);
    msg_cut_frames[c][p]++;
    msg_cut_pending[c][p] = 1'b0;
    msg_open[c][p] = 1'b0;
    msg_current[c][p] = null;
  endfunction

  // Responder stamps of one port against its true local time. t2 of each
  // Pdelay_Resp is checked at the medium arrival of its Pdelay_Req, t3 of
  // each Pdelay_Resp_Follow_Up at the medium crossing of its Pdelay_Resp.
  // Both frames of a pair must lie in the window.
  function automatic ts_frame find_request(input int c, input int p, input ts_frame response);
    for (int i = rx_frames[c][p].size() - 1; i >= 0; i--) begin
      ts_frame request;
      request = rx_frames[c][p][i];
      if (request.medium_fs >= response.medium_fs) continue;
      if (!request.is_type(MsgPdelayReq) || !request.fcs_ok || request.error_end) continue;
      if (request.ptp.seq_id == response.ptp.seq_id &&
          request.ptp.source_clock == response.ptp.requesting_clock &&
          request.ptp.source_port == response.ptp.requesting_port) begin
        return request;
      end
    end
    return null;
  endfunction

  function automatic ts_frame find_response(input int c, input int p, input int follow_up_index);
    ts_frame follow_up;
    follow_up = tx_frames[c][p][follow_up_index];
    for (int i = follow_up_index - 1; i >= 0; i--) begin
      ts_frame response;
      response = tx_frames[c][p][i];
      if (!response.is_type(MsgPdelayResp) || response.error_end) continue;
      if (response.ptp.seq_id == follow_up.ptp.seq_id &&
          response.ptp.requesting_clock == follow_up.ptp.requesting_clock &&
          response.ptp.requesting_port == follow_up.ptp.requesting_port) begin
        return response;
      end
    end
    return null;
  endfunction

  function automatic real stamp_error_ns(input int c, input longint observed, input longint t_fs);
    logic signed [97:0] observed_fine;
    logic signed [97:0] exact_fine;
    observed_fine = 98'(observed) <<< 16;
    exact_fine = $signed({2'b00, clock_model[c].local_at(t_fs)});
    return real'(observed_fine - exact_fine) / TwoPow32;
  endfunction

  function automatic void audit_responder_stamps(input int c, input int p, input longint from_fs,
                                                 input longint to_fs,
                                                 inout ts_stamp_audit_t audit,
                                                 input real tolerance_ns = 0.01);
    for (int i = 0; i < tx_frames[c][p].size(); i++) begin
      ts_frame frame;
      ts_frame earlier;
      real error_ns;
      frame = tx_frames[c][p][i];
      if (frame.ptp == null || frame.error_end || !frame.sfd_ok) continue;
      if (frame.medium_fs < from_fs || frame.medium_fs > to_fs) continue;
      if (frame.is_type(MsgPdelayResp)) begin
        earlier = find_request(c, p, frame);
        if (earlier == null) begin
          tb_fail($sformatf("Pdelay_Resp without its Pdelay_Req: %s", frame.describe()));
          continue;
        end
        if (earlier.medium_fs < from_fs) continue;
        error_ns = stamp_error_ns(c, frame.ptp.body_stamp(), earlier.medium_fs);
        audit.rx_count++;
        if (earlier.spec_valid && earlier.spec_stamp == frame.ptp.body_stamp()) audit.rx_exact++;
        if ((error_ns < 0 ? -error_ns : error_ns) > audit.rx_worst_ns) begin
          audit.rx_worst_ns = (error_ns < 0) ? -error_ns : error_ns;
        end
        if (error_ns > tolerance_ns || error_ns < -tolerance_ns) begin
          audit.rx_bad++;
          if (audit.rx_bad <= ReportLimit) begin
            tb_fail($sformatf("t2 off by %0.6f ns (local %0.6f ns at arrival): %s", error_ns,
                              local_ns(c, earlier.medium_fs), frame.describe()));
          end
        end
      end else if (frame.is_type(MsgPdelayRespFollowUp)) begin
        earlier = find_response(c, p, i);
        if (earlier == null) begin
          tb_fail($sformatf("Pdelay_Resp_Follow_Up without its Pdelay_Resp: %s", frame.describe()));
          continue;
        end
        if (earlier.medium_fs < from_fs) continue;
        error_ns = stamp_error_ns(c, frame.ptp.body_stamp(), earlier.medium_fs);
        audit.tx_count++;
        if (earlier.spec_valid && earlier.spec_stamp == frame.ptp.body_stamp()) audit.tx_exact++;
        if ((error_ns < 0 ? -error_ns : error_ns) > audit.tx_worst_ns) begin
          audit.tx_worst_ns = (error_ns < 0) ? -error_ns : error_ns;
        end
        if (error_ns > tolerance_ns || error_ns < -tolerance_ns) begin
          audit.tx_bad++;
          if (audit.tx_bad <= ReportLimit) begin
            tb_fail($sformatf("t3 off by %0.6f ns (local %0.6f ns at crossing): %s", error_ns,
                              local_ns(c, earlier.medium_fs), frame.describe()));
          end
        end
      end
    end
  endfunction

  function automatic void audit_add(inout ts_stamp_audit_t total, input ts_stamp_audit_t part);
    total.rx_count += part.rx_count;
    total.tx_count += part.tx_count;
    total.rx_exact += part.rx_exact;
    total.tx_exact += part.tx_exact;
    total.rx_bad += part.rx_bad;
    total.tx_bad += part.tx_bad;
    if (part.rx_worst_ns > total.rx_worst_ns) total.rx_worst_ns = part.rx_worst_ns;
    if (part.tx_worst_ns > total.tx_worst_ns) total.tx_worst_ns = part.tx_worst_ns;
  endfunction

  // Frames of one type on a monitor queue, sent or arrived after a time
  function automatic int unsigned count_frames(input ts_frame frames[$], input omp_ts_msg_e kind,
                                               input longint from_fs);
    int unsigned count;
    count = 0;
    foreach (frames[i]) begin
      if (frames[i].is_type(kind) && frames[i].fcs_ok && !frames[i].error_end &&
          frames[i].medium_fs >= from_fs) begin
        count++;
      end
    end
    return count;
  endfunction

  // Test names: a list may run a test again under another seed as
  // NAME_suffix
  function automatic bit test_name_is(input string name, input string base);
    if (name == base) return 1'b1;
    if (name.len() <= base.len() + 1) return 1'b0;
    return name.substr(0, base.len() - 1) == base && name[base.len()] == "_";
  endfunction

  // One tick of the interval timer, and the Pdelay_Req interval, in fs
  function automatic longint pdelay_interval_fs(input int log_interval);
    longint tick_fs;
    tick_fs = longint'(CoreCfg.tick_cycles) * NominalPeriodFs;
    if (log_interval + 16 >= 0) return tick_fs << (log_interval + 16);
    return tick_fs;
  endfunction

  // Counts at the end of every test
  task automatic harness_summary();
    $display("testbench models: %0d frame stamps by the formula, worst %0.6f ns off the true local time",
             spec_checks, spec_worst_ns);
    for (int c = 0; c < num_cores; c++) begin
      $display("core %0d: %0d ptp_time_o cycles checked, %0d in reset", c, ptp_checks[c],
               reset_cycles_checked[c]);
      tb_check_count += ptp_checks[c];
      for (int p = 0; p < NumPorts; p++) begin
        $display(
            "core %0d port %0d: %0d message frames, %0d cut, %0d wire frames sent (%0d background), %0d received (%0d bad)",
            c, p, msg_log[c][p].size(), msg_cut_frames[c][p], tx_frames[c][p].size(),
            tx_stream[c][p].bg_frames, rx_frames[c][p].size(), rx_decoder[c][p].bad_frames);
      end
    end
  endtask

  // Tests
  `include "tests_stamp.svh"
  `include "tests_reset.svh"
  `include "tests_pdelay.svh"
  `include "tests_sync.svh"
  `include "tests_regs.svh"
  `include "tests_errors.svh"
  `include "tests_model.svh"
  `include "tests_host.svh"
  `include "tests_random.svh"

  initial begin : main
    string test_name;
    bit found;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    harness_defaults();
    $display("running %s", test_name);
    run_stamp_test(test_name, found);
    if (!found) run_reset_test(test_name, found);
    if (!found) run_pdelay_test(test_name, found);
    if (!found) run_sync_test(test_name, found);
    if (!found) run_regs_test(test_name, found);
    if (!found) run_errors_test(test_name, found);
    if (!found) run_model_test(test_name, found);
    if (!found) run_host_test(test_name, found);
    if (!found) run_random_test(test_name, found);
    if (!found) $fatal(1, "unknown test %s", test_name);

    if (harness_started) harness_summary();
    if (tb_check_count == 0) tb_fail("the test checked nothing");
    if (tb_error_count != 0) $fatal(1, "%s: %0d errors", test_name, tb_error_count);
    $display("%0d checks", tb_check_count);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog in true time
  initial begin : watchdog
    int value;
    real limit_us;
    limit_us = 20000.0;
    if ($value$plusargs("WATCHDOG_US=%d", value)) limit_us = value;
    #(limit_us * 1000.0);
    $fatal(1, "watchdog: no end after %0.0f us", limit_us);
  end

endmodule
