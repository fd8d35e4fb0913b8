// Testbench of omp_tsync joined to two omp_tsn_port instances
module tb_tsync_ports;
  import omp_pkg::*;
  import omp_ts_pkg::*;
  import omp_ts_tb_pkg::*;

  // Core 0 is the core under test. Its ports 0 and 1 drive real ports, each
  // linked to a peer core, and its port 2 faces the grandmaster core.
  localparam int unsigned NumCores = 4;
  localparam int unsigned CorePorts = 3;
  localparam int unsigned NumRealPorts = 2;
  localparam int unsigned NumTargets = NumCores + NumRealPorts;
  localparam int CoreDut = 0;
  localparam int CorePeerA = 1;
  localparam int CorePeerB = 2;
  localparam int CoreGm = 3;
  localparam int DutGmPort = 2;
  localparam longint NeverCycle = longint'(1) << 62;
  localparam int unsigned ApbTimeoutCycles = 20000;
  localparam int unsigned ReportLimit = 20;

  localparam omp_ts_cfg_t DutCfg = '{
      num_ports: CorePorts,
      window_depth: 8,
      tick_cycles: 8134,
      clock_period_ps: 1876
  };

  localparam omp_ts_cfg_t FarCfg = '{
      num_ports: 1,
      window_depth: 8,
      tick_cycles: 8134,
      clock_period_ps: 1876
  };

  typedef logic signed [127:0] pt_wide_t;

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
    tb_check(value <= target, $sformatf("%s is %0.6f %s, target %0.6f", name, value, unit, target));
  endfunction

  // Settings
  bit dut_grandmaster;
  bit core_used[NumCores];
  int unsigned core_ports[NumCores];
  real core_ppm[NumCores];
  omp_speed_e speed;
  int sync_log;
  int pdelay_log;
  int unsigned load_pct;
  int unsigned max_frame_bytes;
  int unsigned egress_latency_ns;
  bit harness_started;

  // Clocks and resets
  logic clk[NumCores];
  longint edge_count[NumCores];
  ts_clock_model clock_model[NumCores];
  logic rst_n[NumCores];
  logic time_rst_n[NumCores];
  logic port_rst_n;
  longint out_of_reset_cycle[NumCores];

  // Core pins
  omp_apb_req_t apb_req[NumTargets];
  omp_apb_rsp_t apb_rsp[NumTargets];
  omp_time_t ptp_time[NumCores];
  omp_fab_tx_req_t [CorePorts-1:0] msg_req[NumCores];
  omp_fab_tx_rsp_t [CorePorts-1:0] msg_rsp[NumCores];
  omp_xgmii_t [CorePorts-1:0] core_xgmii_tx[NumCores];
  logic [CorePorts-1:0] core_tx_ce[NumCores];
  omp_ts_phase_t [CorePorts-1:0] core_tx_phase[NumCores];
  omp_xgmii_t [CorePorts-1:0] core_xgmii_rx[NumCores];
  logic [CorePorts-1:0] core_rx_ce[NumCores];
  omp_ts_phase_t [CorePorts-1:0] core_rx_phase[NumCores];
  logic irq[NumCores];

  // PCS outputs, one variable per port so that each has a single driver
  omp_xgmii_t model_tx_word[NumCores][CorePorts];
  logic tx_ce[NumCores][CorePorts];
  omp_ts_phase_t tx_phase[NumCores][CorePorts];
  longint tx_slot[NumCores][CorePorts];
  longint tx_slot_fs[NumCores][CorePorts];
  omp_xgmii_t rx_word[NumCores][CorePorts];
  logic rx_ce[NumCores][CorePorts];
  omp_ts_phase_t rx_phase[NumCores][CorePorts];
  longint rx_slot_fs[NumCores][CorePorts];
  logic model_msg_ready[NumCores][CorePorts];

  // Real ports
  omp_fab_tx_req_t port_fab_req[NumRealPorts];
  omp_fab_tx_rsp_t port_fab_rsp[NumRealPorts];
  omp_fab_rx_req_t port_rx_req[NumRealPorts];
  omp_xgmii_t port_xgmii_tx[NumRealPorts];
  logic [NumClasses-1:0] port_gates[NumRealPorts];
  logic port_irq[NumRealPorts];

  // Fabric model and merge
  omp_fab_tx_req_t fabric_req[NumRealPorts];
  logic fabric_ready[NumRealPorts];
  logic merge_core_ready[NumRealPorts];

  // Word grids and links
  longint tx_slot0_fs[NumCores][CorePorts];
  longint rx_slot0_fs[NumCores][CorePorts];
  longint word_period_fs;
  ts_stream model_stream[NumCores][CorePorts];
  omp_xgmii_t real_wire[NumRealPorts][longint];
  int far_core[NumCores][CorePorts];
  int far_port[NumCores][CorePorts];
  longint link_delay_fs[NumCores][CorePorts];

  // Monitors
  ts_xgmii_decoder tx_decoder[NumCores][CorePorts];
  ts_xgmii_decoder rx_decoder[NumCores][CorePorts];
  ts_frame tx_frames[NumCores][CorePorts][$];
  ts_frame rx_frames[NumCores][CorePorts][$];
  ts_frame msg_log[NumCores][CorePorts][$];
  logic [31:0] cfg_rx_latency[NumCores][CorePorts];
  logic [31:0] cfg_tx_latency[NumCores][CorePorts];
  bit cfg_latency_written[NumCores][CorePorts];
  real spec_worst_ns;
  int unsigned spec_checks;

  initial begin
    port_rst_n = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      clk[c] = 1'b0;
      rst_n[c] = 1'b0;
      time_rst_n[c] = 1'b0;
      edge_count[c] = -1;
      out_of_reset_cycle[c] = NeverCycle;
      for (int p = 0; p < CorePorts; p++) begin
        model_tx_word[c][p] = XgmiiIdleWord;
        tx_ce[c][p] = 1'b0;
        tx_phase[c][p] = '0;
        rx_word[c][p] = XgmiiIdleWord;
        rx_ce[c][p] = 1'b0;
        rx_phase[c][p] = '0;
        model_msg_ready[c][p] = 1'b0;
        far_core[c][p] = -1;
        far_port[c][p] = -1;
      end
    end
    for (int t = 0; t < NumTargets; t++) apb_req[t] = '0;
    for (int p = 0; p < NumRealPorts; p++) fabric_req[p] = '0;
  end

  // Cores
  for (genvar gc = 0; gc < NumCores; gc++) begin : g_core
    for (genvar gp = 0; gp < CorePorts; gp++) begin : g_pins
      if (gc == CoreDut && gp < NumRealPorts) begin : g_real
        assign core_xgmii_tx[gc][gp] = port_xgmii_tx[gp];
        assign msg_rsp[gc][gp] = '{ready: merge_core_ready[gp], room: '1};
      end else begin : g_model
        assign core_xgmii_tx[gc][gp] = model_tx_word[gc][gp];
        assign msg_rsp[gc][gp] = '{ready: model_msg_ready[gc][gp], room: '1};
      end
      assign core_tx_ce[gc][gp] = tx_ce[gc][gp];
      assign core_tx_phase[gc][gp] = tx_phase[gc][gp];
      assign core_xgmii_rx[gc][gp] = rx_word[gc][gp];
      assign core_rx_ce[gc][gp] = rx_ce[gc][gp];
      assign core_rx_phase[gc][gp] = rx_phase[gc][gp];
    end

    if (gc == CoreDut) begin : g_dut
      omp_tsync #(
          .CFG(DutCfg)
      ) u_core (
          .clk       (clk[gc]),
          .rst_n     (rst_n[gc]),
          .time_rst_n(time_rst_n[gc]),
          .apb_req_i (apb_req[gc]),
          .apb_rsp_o (apb_rsp[gc]),
          .ptp_time_o(ptp_time[gc]),
          .msg_req_o (msg_req[gc]),
          .msg_rsp_i (msg_rsp[gc]),
          .xgmii_tx_i(core_xgmii_tx[gc]),
          .tx_ce_i   (core_tx_ce[gc]),
          .tx_phase_i(core_tx_phase[gc]),
          .xgmii_rx_i(core_xgmii_rx[gc]),
          .rx_ce_i   (core_rx_ce[gc]),
          .rx_phase_i(core_rx_phase[gc]),
          .irq_o     (irq[gc])
      );
    end else begin : g_far
      omp_tsync #(
          .CFG(FarCfg)
      ) u_core (
          .clk       (clk[gc]),
          .rst_n     (rst_n[gc]),
          .time_rst_n(time_rst_n[gc]),
          .apb_req_i (apb_req[gc]),
          .apb_rsp_o (apb_rsp[gc]),
          .ptp_time_o(ptp_time[gc]),
          .msg_req_o (msg_req[gc][0:0]),
          .msg_rsp_i (msg_rsp[gc][0:0]),
          .xgmii_tx_i(core_xgmii_tx[gc][0:0]),
          .tx_ce_i   (core_tx_ce[gc][0:0]),
          .tx_phase_i(core_tx_phase[gc][0:0]),
          .xgmii_rx_i(core_xgmii_rx[gc][0:0]),
          .rx_ce_i   (core_rx_ce[gc][0:0]),
          .rx_phase_i(core_rx_phase[gc][0:0]),
          .irq_o     (irq[gc])
      );
    end

    // Clock with an exact period in femtoseconds
    initial begin : clock_gen
      longint high_fs;
      longint low_fs;
      longint index;
      wait (harness_started);
      if (core_used[gc]) begin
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

  // Ports on the clock of the core under test
  for (genvar gp = 0; gp < NumRealPorts; gp++) begin : g_port
    omp_tsn_port u_port (
        .clk            (clk[CoreDut]),
        .rst_n          (port_rst_n),
        .apb_req_i      (apb_req[NumCores+gp]),
        .apb_rsp_o      (apb_rsp[NumCores+gp]),
        .ptp_time_i     (ptp_time[CoreDut]),
        .fab_tx_req_i   (port_fab_req[gp]),
        .fab_tx_rsp_o   (port_fab_rsp[gp]),
        .fab_rx_req_o   (port_rx_req[gp]),
        .fab_rx_rsp_i   ('{ready: 1'b1}),
        .xgmii_tx_o     (port_xgmii_tx[gp]),
        .tx_ce_i        (tx_ce[CoreDut][gp]),
        .tx_gate_state_o(port_gates[gp]),
        .xgmii_rx_i     (rx_word[CoreDut][gp]),
        .rx_ce_i        (rx_ce[CoreDut][gp]),
        .irq_o          (port_irq[gp])
    );
  end

  // Merge of the core's messages into the port's transmit stream. A first
  // word from the core inside its own unfinished frame is held back while
  // the merge ends that frame with an error word.
  typedef enum logic [1:0] {
    OwnerNone,
    OwnerCore,
    OwnerFabric
  } merge_owner_e;

  merge_owner_e merge_owner[NumRealPorts];
  merge_owner_e merge_pick[NumRealPorts];
  logic merge_abort[NumRealPorts];
  int unsigned merge_aborts[NumRealPorts];

  for (genvar gp = 0; gp < NumRealPorts; gp++) begin : g_merge
    always_comb begin
      omp_fab_tx_req_t core_word;
      core_word = msg_req[CoreDut][gp];
      merge_abort[gp] = 1'b0;
      merge_pick[gp] = merge_owner[gp];
      if (merge_owner[gp] == OwnerNone) begin
        if (core_word.valid && core_word.first) merge_pick[gp] = OwnerCore;
        else if (fabric_req[gp].valid && fabric_req[gp].first) merge_pick[gp] = OwnerFabric;
      end else if (merge_owner[gp] == OwnerCore && core_word.valid && core_word.first) begin
        merge_abort[gp] = 1'b1;
      end

      port_fab_req[gp] = '0;
      merge_core_ready[gp] = 1'b0;
      fabric_ready[gp] = 1'b0;
      if (merge_abort[gp]) begin
        port_fab_req[gp].valid = 1'b1;
        port_fab_req[gp].last = 1'b1;
        port_fab_req[gp].bytes = 3'd1;
        port_fab_req[gp].error = 1'b1;
      end else if (merge_pick[gp] == OwnerCore) begin
        port_fab_req[gp] = core_word;
        merge_core_ready[gp] = port_fab_rsp[gp].ready;
      end else if (merge_pick[gp] == OwnerFabric) begin
        port_fab_req[gp] = fabric_req[gp];
        fabric_ready[gp] = port_fab_rsp[gp].ready;
      end
    end

    always @(posedge clk[CoreDut] or negedge port_rst_n) begin
      if (!port_rst_n) begin
        merge_owner[gp] <= OwnerNone;
      end else if (port_fab_req[gp].valid && port_fab_rsp[gp].ready) begin
        if (merge_abort[gp]) merge_aborts[gp]++;
        merge_owner[gp] <= port_fab_req[gp].last ? OwnerNone : merge_pick[gp];
      end else begin
        merge_owner[gp] <= merge_pick[gp];
      end
    end
  end

  // Edges and time
  task automatic wait_edge(input int c);
    case (c)
      0: @(posedge clk[0]);
      1: @(posedge clk[1]);
      2: @(posedge clk[2]);
      default: @(posedge clk[3]);
    endcase
  endtask

  task automatic wait_negedge(input int c);
    case (c)
      0: @(negedge clk[0]);
      1: @(negedge clk[1]);
      2: @(negedge clk[2]);
      default: @(negedge clk[3]);
    endcase
  endtask

  task automatic wait_cycles(input int c, input longint count);
    repeat (count) wait_edge(c);
  endtask

  task automatic wait_until_edge(input int c, input longint edge_index);
    while (edge_count[c] < edge_index) wait_edge(c);
  endtask

  function automatic int target_clock(input int t);
    return (t < NumCores) ? t : CoreDut;
  endfunction

  // APB, targets 0 to 3 are cores and 4 and 5 ports
  bit apb_busy[NumTargets];

  task automatic apb_access(input int t, input bit write, input logic [15:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic slverr, output longint setup_cycle);
    omp_apb_req_t req;
    int c;
    int unsigned wait_states;
    c = target_clock(t);
    while (apb_busy[t]) wait_edge(c);
    apb_busy[t] = 1'b1;
    wait_edge(c);
    setup_cycle = edge_count[c];
    req = '{psel: 1'b1, penable: 1'b0, pwrite: write, paddr: addr, pwdata: wdata, pstrb: 4'hF,
            pprot: 3'd0};
    apb_req[t] <= req;
    wait_edge(c);
    req.penable = 1'b1;
    apb_req[t] <= req;
    wait_states = 0;
    forever begin
      wait_edge(c);
      if (apb_rsp[t].pready === 1'b1) break;
      wait_states++;
      if (wait_states > ApbTimeoutCycles) begin
        $fatal(1, "APB target %0d: access to 0x%04h got no PREADY in %0d cycles", t, addr,
               wait_states);
      end
    end
    rdata = apb_rsp[t].prdata;
    slverr = apb_rsp[t].pslverr;
    apb_req[t] <= '0;
    apb_busy[t] = 1'b0;
  endtask

  task automatic apb_write(input int t, input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused_rdata;
    logic slverr;
    longint unused_cycle;
    apb_access(t, 1'b1, addr, data, unused_rdata, slverr, unused_cycle);
    tb_check(!slverr, $sformatf("APB target %0d: write of 0x%08h to 0x%04h answered PSLVERR", t,
                                data, addr));
  endtask

  task automatic reg_read(input int t, input logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    longint unused_cycle;
    apb_access(t, 1'b0, addr, 32'd0, data, slverr, unused_cycle);
    tb_check(!slverr, $sformatf("APB target %0d: read of 0x%04h answered PSLVERR", t, addr));
  endtask

  // Identities
  function automatic logic [63:0] core_clock_id(input int c);
    return 64'h0200_5EFF_FE20_0000 | 64'(c);
  endfunction

  function automatic logic [47:0] port_mac(input int c, input int p);
    return 48'h02_00_5E_20_00_00 | 48'(c << 8) | 48'(p);
  endfunction

  // Settings from plusargs
  task automatic harness_defaults();
    int value;
    real ppm;
    dut_grandmaster = $test$plusargs("DUT_GM");
    speed = Speed10G;
    if ($value$plusargs("SPEED=%d", value)) speed = omp_speed_e'(value);
    sync_log = -16;
    pdelay_log = -16;
    if ($value$plusargs("LOG_SYNC=%d", value)) sync_log = value;
    if ($value$plusargs("LOG_PDELAY=%d", value)) pdelay_log = value;
    load_pct = 30;
    if ($value$plusargs("LOAD=%d", value)) load_pct = value;
    max_frame_bytes = (speed == Speed1G) ? 300 : (speed == Speed2G5) ? 600 : 1500;
    if ($value$plusargs("MAX_FRAME=%d", value)) max_frame_bytes = value;
    egress_latency_ns = 8;
    if ($value$plusargs("EGRESS_LATENCY=%d", value)) egress_latency_ns = value;
    core_ppm[CoreDut] = 60.0;
    core_ppm[CorePeerA] = -80.0;
    core_ppm[CorePeerB] = 30.0;
    core_ppm[CoreGm] = -40.0;
    if ($value$plusargs("PPM0=%f", ppm)) core_ppm[0] = ppm;
    if ($value$plusargs("PPM1=%f", ppm)) core_ppm[1] = ppm;
    if ($value$plusargs("PPM2=%f", ppm)) core_ppm[2] = ppm;
    if ($value$plusargs("PPM3=%f", ppm)) core_ppm[3] = ppm;
    for (int c = 0; c < NumCores; c++) begin
      core_used[c] = !(dut_grandmaster && c == CoreGm);
      core_ports[c] = (c == CoreDut) ? CorePorts : 1;
    end
  endtask

  function automatic longint random_delay_fs();
    int value;
    if ($value$plusargs("DELAY_NS=%d", value)) return longint'(value) * FsPerNs;
    return longint'($urandom_range(50_000, 1_000_000)) * 1000 + longint'($urandom_range(0, 999));
  endfunction

  // Links are symmetric unless +ASYM is given
  function automatic void join_ports(input int c_a, input int p_a, input int c_b, input int p_b);
    far_core[c_a][p_a] = c_b;
    far_port[c_a][p_a] = p_b;
    far_core[c_b][p_b] = c_a;
    far_port[c_b][p_b] = p_a;
    link_delay_fs[c_a][p_a] = random_delay_fs();
    link_delay_fs[c_b][p_b] = $test$plusargs("ASYM") ? random_delay_fs() : link_delay_fs[c_a][p_a];
  endfunction

  function automatic bit is_real(input int c, input int p);
    return c == CoreDut && p < NumRealPorts;
  endfunction

  // Models, clocks and resets. A receive grid is its far end's transmit
  // grid, later by both PCS latencies and the delay of that direction.
  task automatic harness_start();
    word_period_fs = word_fs(speed);
    join_ports(CoreDut, 0, CorePeerA, 0);
    join_ports(CoreDut, 1, CorePeerB, 0);
    if (!dut_grandmaster) join_ports(CoreDut, DutGmPort, CoreGm, 0);

    for (int c = 0; c < NumCores; c++) begin
      longint period;
      if (!core_used[c]) continue;
      period = longint'(real'(NominalPeriodFs) / (1.0 + core_ppm[c] * 1.0e-6));
      clock_model[c] = new(period, longint'($urandom_range(1000, 32'(period))));
      $display("core %0d: %0.3f ppm, period %0d fs, first edge at %0d fs", c, core_ppm[c], period,
               clock_model[c].first_edge_fs);
      for (int p = 0; p < core_ports[c]; p++) begin
        tx_slot0_fs[c][p] = longint'($urandom_range(0, 32'(word_period_fs - 1)));
        model_stream[c][p] = new(c, p, speed, tx_slot0_fs[c][p]);
        tx_decoder[c][p] = new(c, p, DirTx);
        tx_decoder[c][p].medium_offset_fs = tx_pcs_latency_fs(speed);
        rx_decoder[c][p] = new(c, p, DirRx);
        rx_decoder[c][p].medium_offset_fs = -rx_pcs_latency_fs(speed);
      end
    end

    for (int c = 0; c < NumCores; c++) begin
      if (!core_used[c]) continue;
      for (int p = 0; p < core_ports[c]; p++) begin
        int peer_core;
        int peer_port;
        peer_core = far_core[c][p];
        peer_port = far_port[c][p];
        if (peer_core < 0) continue;
        model_stream[c][p].linked = !is_real(c, p);
        rx_slot0_fs[peer_core][peer_port] = tx_slot0_fs[c][p] + tx_pcs_latency_fs(speed) +
            link_delay_fs[c][p] + rx_pcs_latency_fs(speed);
        $display("link: core %0d port %0d to core %0d port %0d, %0d fs, %s%s", c, p, peer_core, peer_port,
                 link_delay_fs[c][p], speed_name(speed), is_real(c, p) ? ", real port" : "");
      end
    end

    harness_started = 1'b1;
    for (int c = 0; c < NumCores; c++) begin
      if (!core_used[c]) continue;
      fork
        automatic int core = c;
        begin
          repeat (6 + $urandom_range(0, 4)) wait_edge(core);
          wait_negedge(core);
          rst_n[core] = 1'b1;
          time_rst_n[core] = 1'b1;
          if (core == CoreDut) port_rst_n = 1'b1;
          out_of_reset_cycle[core] = edge_count[core] + 2;
          clock_model[core].reset_release(edge_count[core] + 3);
        end
      join_none
    end
    wait fork;
    for (int c = 0; c < NumCores; c++) begin
      if (core_used[c]) wait_until_edge(c, out_of_reset_cycle[c] + 2);
    end
  endtask

  // Monitors of the ending cycle, then the PCS of the next
  task automatic core_edge(input int c);
    longint cycle;
    longint edge_fs;
    longint next_edge_fs;
    cycle = edge_count[c] - 1;
    edge_fs = clock_model[c].edge_fs(edge_count[c]);
    next_edge_fs = edge_fs + clock_model[c].period_fs;

    if (cycle >= 0) begin
      for (int p = 0; p < core_ports[c]; p++) begin
        monitor_xgmii(c, p, cycle);
        if (!is_real(c, p)) collect_message(c, p, cycle, edge_fs);
      end
      if (c == CoreDut) dut_cycle_done(cycle);
    end

    for (int p = 0; p < core_ports[c]; p++) begin
      longint slot;
      longint slot_start;

      // Transmit PCS
      slot = floor_div(edge_fs - tx_slot0_fs[c][p], word_period_fs) + 1;
      slot_start = tx_slot0_fs[c][p] + slot * word_period_fs;
      if (slot_start <= next_edge_fs) begin
        if (!is_real(c, p)) model_tx_word[c][p] <= model_stream[c][p].tx_word(slot);
        tx_ce[c][p] <= 1'b1;
        tx_phase[c][p] <= phase_value(next_edge_fs - slot_start);
        tx_slot[c][p] <= slot;
        tx_slot_fs[c][p] <= slot_start;
      end else begin
        tx_ce[c][p] <= 1'b0;
      end

      // Receive PCS
      slot = floor_div(edge_fs - rx_slot0_fs[c][p], word_period_fs) + 1;
      slot_start = rx_slot0_fs[c][p] + slot * word_period_fs;
      if (slot_start <= next_edge_fs) begin
        rx_word[c][p] <= far_word(c, p, slot);
        rx_ce[c][p] <= 1'b1;
        rx_phase[c][p] <= phase_value(next_edge_fs - slot_start);
        rx_slot_fs[c][p] <= slot_start;
      end else begin
        rx_ce[c][p] <= 1'b0;
      end

      if (!is_real(c, p)) model_msg_ready[c][p] <= 1'b1;
    end
  endtask

  // Word of a slot of the far end's grid
  function automatic omp_xgmii_t far_word(input int c, input int p, input longint slot);
    int peer_core;
    int peer_port;
    omp_xgmii_t word;
    peer_core = far_core[c][p];
    peer_port = far_port[c][p];
    if (peer_core < 0) return XgmiiIdleWord;
    if (!is_real(peer_core, peer_port)) return model_stream[peer_core][peer_port].rx_word(slot);
    if (!real_wire[peer_port].exists(slot)) return XgmiiIdleWord;
    word = real_wire[peer_port][slot];
    real_wire[peer_port].delete(slot);
    return word;
  endfunction

  task automatic monitor_xgmii(input int c, input int p, input longint cycle);
    ts_frame frame;
    if (tx_ce[c][p]) begin
      omp_xgmii_t word;
      word = core_xgmii_tx[c][p];
      if (is_real(c, p)) real_wire[p][tx_slot[c][p]] = word;
      frame = tx_decoder[c][p].feed(word, tx_slot_fs[c][p], cycle, byte_fs(speed));
      if (frame != null && frame.ptp != null) begin
        frame.send_fs = frame.medium_fs;
        spec_stamp(frame);
        tx_frames[c][p].push_back(frame);
      end
    end
    if (rx_ce[c][p]) begin
      frame = rx_decoder[c][p].feed(rx_word[c][p], rx_slot_fs[c][p], cycle, byte_fs(speed));
      if (frame != null && frame.ptp != null) begin
        frame.send_fs = frame.medium_fs - link_delay_fs[far_core[c][p]][far_port[c][p]];
        spec_stamp(frame);
        rx_frames[c][p].push_back(frame);
      end
    end
  endtask

  // Stamp by the formula, held against the true local time at the medium.
  // A port whose latency registers are not yet written is left out.
  function automatic void spec_stamp(input ts_frame frame);
    int c;
    longint edge_index;
    longint phase;
    logic signed [97:0] value;
    logic signed [97:0] exact;
    real error_ns;
    c = frame.core;
    frame.spec_valid = 1'b0;
    if (frame.bytes.size() == 0 || frame.data_lane != 0) return;
    if (!cfg_latency_written[c][frame.port]) return;
    edge_index = frame.data_cycle + 1;
    if (edge_index < clock_model[c].zero_edge() + 16) return;
    phase = longint'(phase_value(clock_model[c].edge_fs(edge_index) - frame.ref_fs));
    value = $signed({2'b00, clock_model[c].time_at_edge(edge_index)}) - (98'(phase) <<< 16);
    if (frame.dir == DirTx) value += 98'(cfg_tx_latency[c][frame.port]) <<< 16;
    else value -= 98'(cfg_rx_latency[c][frame.port]) <<< 16;
    frame.spec_stamp = longint'(value >>> 16);
    frame.spec_valid = 1'b1;
    exact = $signed({2'b00, clock_model[c].local_at(frame.medium_fs)});
    error_ns = real'((98'(frame.spec_stamp) <<< 16) - exact) / TwoPow32;
    if (error_ns < 0) error_ns = -error_ns;
    spec_checks++;
    if (error_ns > spec_worst_ns) spec_worst_ns = error_ns;
    if (error_ns > 0.005) begin
      tb_fail($sformatf("testbench models: the formula's stamp is %0.6f ns off the true local time: %s",
                        error_ns, frame.describe()));
    end
  endfunction

  // Message streams of ports without a real port
  ts_frame msg_current[NumCores][CorePorts];
  int unsigned msg_errors;

  function automatic void msg_error(input int c, input int p, input string message);
    msg_errors++;
    if (msg_errors <= ReportLimit) tb_fail($sformatf("core %0d port %0d: message stream: %s", c, p, message));
  endfunction

  task automatic collect_message(input int c, input int p, input longint cycle, input longint edge_fs);
    omp_fab_tx_req_t word;
    int unsigned count;
    word = msg_req[c][p];
    if (cycle < PowerUpResetCycle) return;
    if (word.valid !== 1'b1 || model_msg_ready[c][p] !== 1'b1) return;
    if (word.first) begin
      if (msg_current[c][p] != null) msg_error(c, p, "first word inside an unfinished frame");
      msg_current[c][p] = new();
      msg_current[c][p].core = c;
      msg_current[c][p].port = p;
      msg_current[c][p].dir = DirTx;
      msg_current[c][p].offer_cycle = cycle;
      msg_current[c][p].take_cycle = cycle;
    end else if (msg_current[c][p] == null) begin
      msg_error(c, p, "word without first outside a frame");
      return;
    end
    count = word.last ? word.bytes : 4;
    for (int i = 0; i < count; i++) msg_current[c][p].bytes.push_back(word.data[8*i+:8]);
    if (word.last) begin
      ts_frame frame;
      frame = msg_current[c][p];
      frame.end_cycle = cycle;
      frame.parse(1'b0);
      msg_log[c][p].push_back(frame);
      model_stream[c][p].push_core_frame(frame.bytes, 1'b0,
                                         edge_fs + longint'($urandom_range(0, 200)) * FsPerNs);
      msg_current[c][p] = null;
    end
  endtask

  function automatic bit test_name_is(input string name, input string base);
    if (name == base) return 1'b1;
    if (name.len() <= base.len() + 1) return 1'b0;
    return name.substr(0, base.len() - 1) == base && name[base.len()] == "_";
  endfunction

  function automatic void print_summary();
    $display("testbench models: %0d frame stamps by the formula, worst %0.6f ns off the true local time",
             spec_checks, spec_worst_ns);
    for (int c = 0; c < NumCores; c++) begin
      if (!core_used[c]) continue;
      for (int p = 0; p < core_ports[c]; p++) begin
        $display("core %0d port %0d: %0d message frames, %0d gPTP frames sent, %0d received, %0d other mPackets or bad frames",
                 c, p, msg_log[c][p].size(), tx_frames[c][p].size(), rx_frames[c][p].size(),
                 rx_decoder[c][p].bad_frames);
      end
    end
  endfunction

  `include "tests_ports.svh"

  initial begin : main
    string test_name;
    bit found;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    harness_defaults();
    $display("running %s", test_name);
    run_ports_test(test_name, found);
    if (!found) $fatal(1, "unknown test %s", test_name);
    print_summary();
    if (tb_check_count == 0) tb_fail("the test checked nothing");
    if (tb_error_count != 0) $fatal(1, "%s: %0d errors", test_name, tb_error_count);
    $display("%0d checks", tb_check_count);
    $display("TEST PASSED");
    $finish;
  end

  initial begin : watchdog
    int value;
    real limit_us;
    limit_us = 8000.0;
    if ($value$plusargs("WATCHDOG_US=%d", value)) limit_us = value;
    #(limit_us * 1000.0);
    print_summary();
    $fatal(1, "watchdog: no end after %0.0f us", limit_us);
  end

endmodule
