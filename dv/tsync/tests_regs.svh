// Register, clock-control and interrupt tests
task automatic run_regs_test(input string name, output bit found);
  found = 1'b1;
  if (test_name_is(name, "ts_regs_reset")) regs_reset_test();
  else if (test_name_is(name, "ts_regs_refused")) regs_refused_test();
  else if (test_name_is(name, "ts_regs_counters")) regs_counters_test();
  else if (test_name_is(name, "ts_clock_host")) clock_host_test();
  else if (test_name_is(name, "ts_irq")) irq_test();
  else if (test_name_is(name, "ts_regs_servo")) regs_servo_test();
  else if (test_name_is(name, "ts_regs_sync_egress_queued")) regs_sync_egress_queued_test();
  else found = 1'b0;
endtask

localparam logic [31:0] RegsPortMask = 32'((64'd1 << NumPorts) - 1);
localparam logic [31:0] RateBoundMax = 32'd2199023256;
localparam logic [31:0] NsPerSecond = 32'd1_000_000_000;

// Servo and Sync words of the global page
localparam logic [15:0] RegsServoKp = 16'h0A0;
localparam logic [15:0] RegsServoKi = 16'h0A4;
localparam logic [15:0] RegsStepThresh = 16'h0A8;
localparam logic [15:0] RegsLockThresh = 16'h0AC;
localparam logic [15:0] RegsUnlockThresh = 16'h0B0;
localparam logic [15:0] RegsSyncTimeout = 16'h0B4;
localparam logic [15:0] RegsServoStatus = 16'h0B8;
localparam logic [15:0] RegsOffsetLo = 16'h0BC;
localparam logic [15:0] RegsOffsetHi = 16'h0C0;
localparam logic [15:0] RegsRateRatioLo = 16'h0C4;
localparam logic [15:0] RegsRateRatioHi = 16'h0C8;
localparam logic [15:0] RegsServoSteps = 16'h0CC;
localparam logic [15:0] RegsServoStale = 16'h0D0;

// Interrupt bits above the ports
localparam int unsigned RegsIrqLockChange = 8;
localparam int unsigned RegsIrqHoldoverChange = 9;
localparam int unsigned RegsIrqSyncTimeout = 10;
localparam logic [31:0] RegsIrqServoMask = 32'h0000_0700;
localparam logic [31:0] RegsIrqMask = RegsPortMask | RegsIrqServoMask;

// SERVO_STATUS fields
localparam logic [31:0] RegsStatusLocked = 32'h1;
localparam logic [31:0] RegsStatusHoldover = 32'h2;
localparam logic [31:0] RegsStatusSlaveValid = 32'h4;

// HOLDOVER reads 1 after a reset outside grandmaster mode while no port is
// Slave, so SERVO_STATUS reads 0x2 although the map's reset column gives 0
localparam logic [31:0] RegsServoStatusReset = RegsStatusHoldover;

// Port counters, the Sync unit's from k = 22 on
localparam int unsigned RegsNumCounters = 27;
localparam int unsigned RegsCntSyncFuNoMatch = 22;
localparam int unsigned RegsCntSyncFuTimeout = 23;
localparam int unsigned RegsCntSyncReceiptTimeout = 24;
localparam int unsigned RegsCntSyncEgressTimeout = 25;
localparam int unsigned RegsCntSyncJobError = 26;

function automatic logic [15:0] regs_counter_addr(input int p, input int unsigned k);
  return port_addr(p, PortCounters + 16'(4 * k));
endfunction

function automatic string regs_counter_name(input int unsigned k);
  case (k)
    RegsCntSyncFuNoMatch: return "SYNC_FU_NO_MATCH";
    RegsCntSyncFuTimeout: return "SYNC_FU_TIMEOUT";
    RegsCntSyncReceiptTimeout: return "SYNC_RECEIPT_TIMEOUT";
    RegsCntSyncEgressTimeout: return "SYNC_EGRESS_TIMEOUT";
    RegsCntSyncJobError: return "SYNC_JOB_ERROR";
    default: return omp_ts_ref_pkg::counter_name(ts_counter_e'(k));
  endcase
endfunction

// Register map as the interface chapter gives it
typedef enum int {
  AccessRo,
  AccessRw,
  AccessW1c,
  AccessWo,
  AccessCounter,
  AccessStaged
} regs_access_e;

typedef struct {
  logic [15:0] addr;
  string name;
  regs_access_e access;
  logic [31:0] reset;
  logic [31:0] mask;
} regs_entry_t;

function automatic regs_entry_t regs_entry(input logic [15:0] addr, input string name,
                                           input regs_access_e access, input logic [31:0] reset,
                                           input logic [31:0] mask);
  regs_entry_t entry;
  entry.addr = addr;
  entry.name = name;
  entry.access = access;
  entry.reset = reset;
  entry.mask = mask;
  return entry;
endfunction

function automatic void regs_global_table(ref regs_entry_t entries[$]);
  entries.delete();
  entries.push_back(regs_entry(RegId, "ID", AccessRo, IdValue, '1));
  entries.push_back(regs_entry(RegVersion, "VERSION", AccessRo, 32'h1, '1));
  entries.push_back(regs_entry(RegCtrl, "CTRL", AccessRw, CtrlReset, 32'h0007_FF01));
  entries.push_back(regs_entry(RegClockIdHi, "CLOCK_ID_HI", AccessRw, 0, '1));
  entries.push_back(regs_entry(RegClockIdLo, "CLOCK_ID_LO", AccessRw, 0, '1));
  entries.push_back(regs_entry(RegSyncCtrl, "SYNC_CTRL", AccessRw, SyncCtrlReset, 32'hFF));
  entries.push_back(regs_entry(RegPdCtrl, "PD_CTRL", AccessRw, 32'h430 + 32'(CoreCfg.window_depth),
                             32'hFFFF));
  entries.push_back(regs_entry(RegPdDelayThresh, "PD_DELAY_THRESH", AccessRw, PdDelayThreshReset, '1));
  entries.push_back(regs_entry(RegRateBound, "RATE_BOUND", AccessRw, RateBoundReset, '1));
  entries.push_back(regs_entry(RegIrqStatus, "IRQ_STATUS", AccessW1c, 0, RegsIrqMask));
  entries.push_back(regs_entry(RegIrqEnable, "IRQ_ENABLE", AccessRw, 0, RegsIrqMask));
  entries.push_back(regs_entry(RegLocalIncFrac, "LOCAL_INC_FRAC", AccessStaged, LocalIncReset[31:0], '1));
  entries.push_back(regs_entry(RegLocalIncNs, "LOCAL_INC_NS", AccessStaged,
                             {28'd0, LocalIncReset[35:32]}, 32'hF));
  entries.push_back(regs_entry(RegSyncIncFrac, "SYNC_INC_FRAC", AccessRo, LocalIncReset[31:0], '1));
  entries.push_back(regs_entry(RegSyncIncNs, "SYNC_INC_NS", AccessRo, {28'd0, LocalIncReset[35:32]},
                             32'hF));
  entries.push_back(regs_entry(RegRateLo, "RATE_LO", AccessRo, 0, '1));
  entries.push_back(regs_entry(RegRateHi, "RATE_HI", AccessRo, 0, 32'hFF));
  entries.push_back(regs_entry(RegTrim, "TRIM", AccessStaged, 0, '1));
  entries.push_back(regs_entry(RegStepCount, "STEP_COUNT", AccessRo, 0, 32'hFF));
  entries.push_back(regs_entry(RegTimeCapture, "TIME_CAPTURE", AccessWo, 0, '1));
  entries.push_back(regs_entry(RegCapLocalSecHi, "CAP_LOCAL_SEC_HI", AccessRo, 0, 32'hFFFF));
  entries.push_back(regs_entry(RegCapLocalSecLo, "CAP_LOCAL_SEC_LO", AccessRo, 0, '1));
  entries.push_back(regs_entry(RegCapLocalNs, "CAP_LOCAL_NS", AccessRo, 0, 32'h3FFF_FFFF));
  entries.push_back(regs_entry(RegCapLocalFrac, "CAP_LOCAL_FRAC", AccessRo, 0, 32'hFFFF));
  entries.push_back(regs_entry(RegCapSyncSecHi, "CAP_SYNC_SEC_HI", AccessRo, 0, 32'hFFFF));
  entries.push_back(regs_entry(RegCapSyncSecLo, "CAP_SYNC_SEC_LO", AccessRo, 0, '1));
  entries.push_back(regs_entry(RegCapSyncNs, "CAP_SYNC_NS", AccessRo, 0, 32'h3FFF_FFFF));
  entries.push_back(regs_entry(RegCapSyncFrac, "CAP_SYNC_FRAC", AccessRo, 0, 32'hFFFF));
  entries.push_back(regs_entry(RegCapSteps, "CAP_STEPS", AccessRo, 0, 32'hFF));
  entries.push_back(regs_entry(RegSetSecHi, "SET_SEC_HI", AccessRw, 0, 32'hFFFF));
  entries.push_back(regs_entry(RegSetSecLo, "SET_SEC_LO", AccessRw, 0, '1));
  entries.push_back(regs_entry(RegSetNs, "SET_NS", AccessRw, 0, 32'h3FFF_FFFF));
  entries.push_back(regs_entry(RegSetFrac, "SET_FRAC", AccessRw, 0, 32'hFFFF));
  entries.push_back(regs_entry(RegTimeCmd, "TIME_CMD", AccessWo, 0, '1));
  entries.push_back(regs_entry(RegsServoKp, "SERVO_KP", AccessRw, 32'd13194, '1));
  entries.push_back(regs_entry(RegsServoKi, "SERVO_KI", AccessRw, 32'd5278, '1));
  entries.push_back(regs_entry(RegsStepThresh, "STEP_THRESH", AccessRw, 32'd250000, '1));
  entries.push_back(regs_entry(RegsLockThresh, "LOCK_THRESH", AccessRw, 32'd65536, '1));
  entries.push_back(regs_entry(RegsUnlockThresh, "UNLOCK_THRESH", AccessRw, 32'd262144, '1));
  entries.push_back(regs_entry(RegsSyncTimeout, "SYNC_TIMEOUT", AccessRw, 32'd3, 32'hFF));
  entries.push_back(regs_entry(RegsServoStatus, "SERVO_STATUS", AccessRo, RegsServoStatusReset, 32'h77));
  entries.push_back(regs_entry(RegsOffsetLo, "OFFSET_LO", AccessRo, 0, '1));
  entries.push_back(regs_entry(RegsOffsetHi, "OFFSET_HI", AccessRo, 0, '1));
  entries.push_back(regs_entry(RegsRateRatioLo, "RATE_RATIO_LO", AccessRo, 0, '1));
  entries.push_back(regs_entry(RegsRateRatioHi, "RATE_RATIO_HI", AccessRo, 0, 32'hFF));
  entries.push_back(regs_entry(RegsServoSteps, "SERVO_STEPS", AccessCounter, 0, '1));
  entries.push_back(regs_entry(RegsServoStale, "SERVO_STALE", AccessCounter, 0, '1));
endfunction

function automatic void regs_port_table(input int p, ref regs_entry_t entries[$]);
  string prefix;
  prefix = $sformatf("port %0d ", p);
  entries.delete();
  entries.push_back(regs_entry(port_addr(p, PortCtrl), {prefix, "PORT_CTRL"}, AccessRw, PortCtrlReset,
                             32'hFF0F));
  entries.push_back(regs_entry(port_addr(p, PortMacHi), {prefix, "MAC_HI"}, AccessRw, 0, 32'hFFFF));
  entries.push_back(regs_entry(port_addr(p, PortMacLo), {prefix, "MAC_LO"}, AccessRw, 0, '1));
  entries.push_back(regs_entry(port_addr(p, PortRxLatency), {prefix, "RX_LATENCY"}, AccessRw, 0, '1));
  entries.push_back(regs_entry(port_addr(p, PortTxLatency), {prefix, "TX_LATENCY"}, AccessRw, 0, '1));
  entries.push_back(regs_entry(port_addr(p, PortPdStatus), {prefix, "PD_STATUS"}, AccessRo, 0,
                             32'hFFFF_0007));
  entries.push_back(regs_entry(port_addr(p, PortNrr), {prefix, "NRR"}, AccessRo, 0, '1));
  entries.push_back(regs_entry(port_addr(p, PortLinkDelayLo), {prefix, "LINK_DELAY_LO"}, AccessRo, 0,
                             '1));
  entries.push_back(regs_entry(port_addr(p, PortLinkDelayHi), {prefix, "LINK_DELAY_HI"}, AccessRo, 0,
                             32'hFF));
  for (int k = 0; k < RegsNumCounters; k++) begin
    entries.push_back(regs_entry(regs_counter_addr(p, k), {prefix, regs_counter_name(k)},
                               AccessCounter, 0, '1));
  end
endfunction

function automatic bit regs_listed(input logic [15:0] addr, input regs_entry_t entries[$]);
  foreach (entries[i]) if (entries[i].addr == addr) return 1'b1;
  return 1'b0;
endfunction

// Last value written to each read/write register, by address
logic [31:0] regs_shadow[NumCores][logic [15:0]];
string regs_shadow_name[logic [15:0]];

// Access helpers
task automatic regs_write_ok(input int c, input logic [15:0] addr, input logic [31:0] data,
                             input string what);
  logic [31:0] rdata;
  logic slverr;
  apb_access(c, 1'b1, addr, data, rdata, slverr);
  tb_check(slverr === 1'b0, $sformatf("core %0d: write of 0x%08h to %s (0x%03h) answered PSLVERR",
                                      c, data, what, addr));
endtask

task automatic regs_write_refused(input int c, input logic [15:0] addr, input logic [31:0] data,
                                  input string what);
  logic [31:0] rdata;
  logic slverr;
  apb_access(c, 1'b1, addr, data, rdata, slverr);
  tb_check(slverr === 1'b1, $sformatf("core %0d: write of 0x%08h to %s (0x%03h) was not refused",
                                      c, data, what, addr));
endtask

task automatic regs_read_error(input int c, input logic [15:0] addr, input string what);
  logic [31:0] rdata;
  logic slverr;
  apb_access(c, 1'b0, addr, 32'd0, rdata, slverr);
  tb_check(slverr === 1'b1, $sformatf("core %0d: read of %s (0x%04h) gave 0x%08h without PSLVERR",
                                      c, what, addr, rdata));
endtask

task automatic regs_write_error(input int c, input logic [15:0] addr, input string what);
  logic [31:0] rdata;
  logic slverr;
  apb_access(c, 1'b1, addr, $urandom, rdata, slverr);
  tb_check(slverr === 1'b1, $sformatf("core %0d: write to %s (0x%04h) answered without PSLVERR", c,
                                      what, addr));
endtask

// Writes CTRL and keeps the harness's view of the message streams in step
task automatic regs_write_ctrl(input int c, input logic [31:0] data);
  regs_write_ok(c, RegCtrl, data, "CTRL");
  cfg_domain[c] = data[15:8];
  cfg_ptp_tc[c] = data[18:16];
endtask

task automatic regs_set_grandmaster(input int c, input bit grandmaster);
  regs_write_ctrl(c, {13'd0, cfg_ptp_tc[c], cfg_domain[c], 7'd0, grandmaster});
endtask

function automatic logic [7:0] regs_log_interval();
  return 8'($urandom_range(0, 19) - 16);
endfunction

// A legal write of a read/write register, with random unused bits
function automatic logic [31:0] regs_legal_value(input string name);
  logic [31:0] value;
  logic [31:0] noise;
  noise = $urandom;
  value = $urandom;
  case (name)
    "SYNC_CTRL": value = {noise[31:8], regs_log_interval()};
    "PD_CTRL": begin
      value = {noise[31:16], 8'($urandom_range(1, 255)), 4'($urandom_range(0, 15)),
               4'($urandom_range(2, CoreCfg.window_depth))};
    end
    "RATE_BOUND": value = $urandom_range(0, RateBoundMax);
    "SET_NS": value = {noise[31:30], 30'($urandom_range(0, NsPerSecond - 1))};
    "SYNC_TIMEOUT": value = {noise[31:8], 8'($urandom_range(1, 255))};
    "PORT_CTRL": begin
      int role;
      role = $urandom_range(0, 2);
      if (role == 2) role = 3;
      value = {noise[31:16], regs_log_interval(), noise[7:4], 2'($urandom_range(0, 2)), 2'(role)};
    end
    default: ;
  endcase
  return value;
endfunction

function automatic string regs_base_name(input string name);
  for (int i = name.len() - 1; i >= 0; i--) begin
    if (name[i] == " ") return name.substr(i + 1, name.len() - 1);
  end
  return name;
endfunction

task automatic regs_expect_table(input int c, input regs_entry_t entries[$]);
  foreach (entries[i]) reg_expect(c, entries[i].addr, entries[i].reset, entries[i].name);
endtask

// Reset values, read-only and read/write behaviour, and decode
task automatic regs_reset_test();
  regs_entry_t global_table[$];
  regs_entry_t port_table[NumPorts][$];
  if (!$test$plusargs("CORES=")) num_cores = 1;
  harness_start();
  regs_global_table(global_table);
  for (int p = 0; p < NumPorts; p++) regs_port_table(p, port_table[p]);

  for (int c = 0; c < num_cores; c++) begin
    logic [31:0] value;

    // Reset values
    regs_expect_table(c, global_table);
    for (int p = 0; p < NumPorts; p++) regs_expect_table(c, port_table[p]);

    // Read-only registers ignore writes without error
    foreach (global_table[i]) begin
      if (global_table[i].access == AccessRo) begin
        regs_write_ok(c, global_table[i].addr, $urandom, global_table[i].name);
        reg_expect(c, global_table[i].addr, global_table[i].reset, global_table[i].name);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < port_table[p].size(); i++) begin
        if (port_table[p][i].access == AccessRo) begin
          regs_write_ok(c, port_table[p][i].addr, $urandom, port_table[p][i].name);
          reg_expect(c, port_table[p][i].addr, port_table[p][i].reset, port_table[p][i].name);
        end
      end
    end

    // Counters stay at zero through a clearing write
    foreach (global_table[i]) begin
      if (global_table[i].access == AccessCounter) begin
        regs_write_ok(c, global_table[i].addr, $urandom, global_table[i].name);
        reg_expect(c, global_table[i].addr, 32'd0, global_table[i].name);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < port_table[p].size(); i++) begin
        if (port_table[p][i].access == AccessCounter) begin
          regs_write_ok(c, port_table[p][i].addr, $urandom, port_table[p][i].name);
          reg_expect(c, port_table[p][i].addr, 32'd0, port_table[p][i].name);
        end
      end
    end

    // Latched high halves read zero in either order
    reg_expect(c, RegsOffsetHi, 32'd0, "OFFSET_HI before a latch");
    reg_expect(c, RegsOffsetLo, 32'd0, "OFFSET_LO");
    reg_expect(c, RegsOffsetHi, 32'd0, "OFFSET_HI latched by OFFSET_LO");
    reg_expect(c, RegsRateRatioHi, 32'd0, "RATE_RATIO_HI before a latch");
    reg_expect(c, RegsRateRatioLo, 32'd0, "RATE_RATIO_LO");
    reg_expect(c, RegsRateRatioHi, 32'd0, "RATE_RATIO_HI latched by RATE_RATIO_LO");

    // Write-only registers read zero
    regs_write_ok(c, RegTimeCapture, $urandom, "TIME_CAPTURE");
    reg_expect(c, RegTimeCapture, 32'd0, "TIME_CAPTURE");
    reg_expect(c, RegTimeCmd, 32'd0, "TIME_CMD");

    // A captured time ignores writes
    begin
      logic [31:0] captured[$];
      for (logic [15:0] addr = RegCapLocalSecHi; addr <= RegCapSteps; addr += 4) begin
        reg_read(c, addr, value);
        captured.push_back(value);
      end
      tb_check(captured[2] != 0 || captured[1] != 0, $sformatf(
               "core %0d: TIME_CAPTURE left a local time of zero", c));
      for (logic [15:0] addr = RegCapLocalSecHi; addr <= RegCapSteps; addr += 4) begin
        regs_write_ok(c, addr, $urandom, "a capture register");
      end
      for (int i = 0; i < captured.size(); i++) begin
        reg_expect(c, RegCapLocalSecHi + 16'(4 * i), captured[i], "capture register after a write");
      end
    end

    // The local increment's fraction is staged, not loaded
    regs_write_ok(c, RegLocalIncFrac, $urandom, "LOCAL_INC_FRAC");
    reg_expect(c, RegLocalIncFrac, LocalIncReset[31:0], "LOCAL_INC_FRAC after a staged write");
    reg_expect(c, RegLocalIncNs, {28'd0, LocalIncReset[35:32]}, "LOCAL_INC_NS");

    // Read/write registers keep what is written, field by field
    regs_shadow[c].delete();
    foreach (global_table[i]) begin
      if (global_table[i].access != AccessRw || global_table[i].addr == RegCtrl) continue;
      regs_read_write(c, global_table[i]);
    end
    for (int i = 0; i < 4; i++) begin
      logic [31:0] data;
      data = $urandom;
      regs_write_ctrl(c, data);
      reg_expect(c, RegCtrl, data & 32'h0007_FF01, "CTRL");
      regs_shadow[c][RegCtrl] = data & 32'h0007_FF01;
    end
    regs_shadow_name[RegCtrl] = "CTRL";
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < port_table[p].size(); i++) begin
        if (port_table[p][i].access == AccessRw) regs_read_write(c, port_table[p][i]);
      end
    end

    // Every port back to Disabled
    for (int p = 0; p < NumPorts; p++) begin
      value = port_ctrl_value(RoleDisabled, Speed10G, -3);
      regs_write_ok(c, port_addr(p, PortCtrl), value, "PORT_CTRL");
      regs_shadow[c][port_addr(p, PortCtrl)] = value;
    end

    regs_check_decode(c, global_table, port_table[0]);

    // Nothing that was refused above moved a register
    begin
      logic [15:0] addr;
      if (regs_shadow[c].first(addr)) begin
        do reg_expect(c, addr, regs_shadow[c][addr], regs_shadow_name[addr]);
        while (regs_shadow[c].next(addr));
      end
    end
  end
endtask

// Writes all ones, zero and random legal values, each read back through
// the register's mask
task automatic regs_read_write(input int c, input regs_entry_t entry);
  string name;
  logic [31:0] value;
  logic [31:0] expected;
  name = regs_base_name(entry.name);
  for (int i = 0; i < 6; i++) begin
    value = regs_legal_value(name);
    if (i == 0 && name != "PORT_CTRL" && name != "SYNC_CTRL" && name != "PD_CTRL" &&
        name != "RATE_BOUND" && name != "SET_NS") begin
      value = '1;
    end
    if (i == 1 && name != "PD_CTRL" && name != "SYNC_TIMEOUT") value = 32'd0;
    expected = value & entry.mask;
    regs_write_ok(c, entry.addr, value, entry.name);
    reg_expect(c, entry.addr, expected, entry.name);
    regs_shadow[c][entry.addr] = expected;
    regs_shadow_name[entry.addr] = entry.name;
  end
endtask

// Unlisted words, port pages beyond the instance, the 16-bit decode and the
// ignored address bits
task automatic regs_check_decode(input int c, input regs_entry_t global_table[$],
                                 input regs_entry_t port_table[$]);
  int unsigned probes;
  logic [31:0] value;
  probes = 0;

  for (logic [15:0] offset = 0; offset < 16'h100; offset += 4) begin
    if (regs_listed(offset, global_table)) continue;
    regs_read_error(c, offset, "an unlisted global word");
    regs_write_error(c, offset, "an unlisted global word");
    probes++;
  end

  for (int p = 0; p < NumPorts; p++) begin
    for (logic [15:0] offset = 0; offset < 16'h100; offset += 4) begin
      if (regs_listed(port_addr(0, offset), port_table)) continue;
      regs_read_error(c, port_addr(p, offset), $sformatf("an unlisted word of port %0d", p));
      regs_write_error(c, port_addr(p, offset), $sformatf("an unlisted word of port %0d", p));
      probes++;
    end
  end

  for (int p = NumPorts; p < MaxPorts; p++) begin
    for (logic [15:0] offset = 0; offset < 16'h100; offset += 4) begin
      regs_read_error(c, port_addr(p, offset), $sformatf("page of absent port %0d", p));
      regs_write_error(c, port_addr(p, offset), $sformatf("page of absent port %0d", p));
      probes++;
    end
  end

  // Above the last page, and the global page with a high address bit set
  for (int i = 0; i < 24; i++) begin
    logic [15:0] addr;
    addr = 16'($urandom_range(16'h900, 16'hFFFF)) & 16'hFFFC;
    regs_read_error(c, addr, "an address above the port pages");
    regs_write_error(c, addr, "an address above the port pages");
    probes++;
  end
  regs_read_error(c, 16'hFFFC, "the last word");
  foreach (global_table[i]) begin
    logic [15:0] alias_addr;
    alias_addr = global_table[i].addr | (16'h1000 << $urandom_range(0, 3));
    regs_read_error(c, alias_addr, {global_table[i].name, " with a high address bit"});
    probes++;
  end
  for (int p = 0; p < NumPorts; p++) begin
    regs_read_error(c, port_addr(p, PortCtrl) | 16'h8000, "PORT_CTRL with address bit 15");
  end
  $display("core %0d: %0d addresses that decode to nothing", c, probes);

  // PADDR[1:0] is ignored
  for (int low = 1; low < 4; low++) begin
    reg_expect(c, RegId | 16'(low), IdValue, "ID at an unaligned address");
  end
  value = $urandom;
  regs_write_ok(c, RegClockIdLo | 16'h3, value, "CLOCK_ID_LO at an unaligned address");
  reg_expect(c, RegClockIdLo, value, "CLOCK_ID_LO written at an unaligned address");
  regs_shadow[c][RegClockIdLo] = value;
  value = $urandom;
  regs_write_ok(c, port_addr(0, PortMacLo) | 16'h2, value, "MAC_LO at an unaligned address");
  reg_expect(c, port_addr(0, PortMacLo) | 16'h1, value, "MAC_LO read at an unaligned address");
  regs_shadow[c][port_addr(0, PortMacLo)] = value;
endtask

// Refused writes answer PSLVERR and change nothing
task automatic regs_refused_test();
  int c;
  logic [31:0] kept;
  logic [31:0] rdata;
  logic slverr;
  longint release_cycle;
  int signed bound;

  if (!$test$plusargs("CORES=")) num_cores = 1;
  harness_start();
  c = 0;

  // Staged time, so that a command taken by mistake would move the clock
  regs_write_ok(c, RegSetSecHi, 32'h0000_0012, "SET_SEC_HI");
  regs_write_ok(c, RegSetSecLo, $urandom, "SET_SEC_LO");
  regs_write_ok(c, RegSetNs, $urandom_range(1, NsPerSecond - 1), "SET_NS");
  regs_write_ok(c, RegSetFrac, $urandom_range(0, 16'hFFFF), "SET_FRAC");

  // TRIM and TIME_CMD outside grandmaster mode
  regs_set_grandmaster(c, 1'b0);
  bound = int'(RateBoundReset);
  begin
    logic [31:0] trims[$];
    trims = '{32'd0, 32'd1, 32'hFFFF_FFFF, 32'd1000, 32'(-bound), 32'(bound)};
    foreach (trims[i]) regs_write_refused(c, RegTrim, trims[i], "TRIM outside grandmaster mode");
  end
  for (int cmd = 1; cmd <= 3; cmd++) begin
    regs_write_refused(c, RegTimeCmd, cmd, "TIME_CMD outside grandmaster mode");
  end
  regs_expect_clock_idle(c, "outside grandmaster mode");

  // TIME_CMD values other than 1 to 3, and TRIM above RATE_BOUND
  regs_set_grandmaster(c, 1'b1);
  begin
    logic [31:0] commands[$];
    commands = '{32'd0, 32'd4, 32'd5, 32'd7, 32'h101, 32'h102, 32'h8000_0001, 32'hFFFF_FFFF,
                 32'h0000_0010 | 32'($urandom_range(0, 15))};
    foreach (commands[i]) regs_write_refused(c, RegTimeCmd, commands[i], "TIME_CMD");
  end
  begin
    logic [31:0] trims[$];
    trims = '{32'(bound + 1), 32'(-(bound + 1)), 32'h7FFF_FFFF, 32'h8000_0000,
              32'($urandom_range(bound + 1, 32'h7FFF_FFFF)),
              32'(-int'($urandom_range(bound + 1, 32'h7FFF_FFFF)))};
    foreach (trims[i]) regs_write_refused(c, RegTrim, trims[i], "TRIM above RATE_BOUND");
  end
  regs_write_ok(c, RegTrim, 32'd0, "TRIM of zero in grandmaster mode");
  regs_expect_clock_idle(c, "after refused commands in grandmaster mode");

  // RATE_BOUND above 1000 ppm
  begin
    logic [31:0] bounds[$];
    bounds = '{RateBoundMax + 1, 32'hFFFF_FFFF, 32'h9000_0000,
               32'($urandom_range(RateBoundMax + 1, 32'hFFFF_FFFF))};
    foreach (bounds[i]) begin
      regs_write_refused(c, RegRateBound, bounds[i], "RATE_BOUND");
      reg_expect(c, RegRateBound, RateBoundReset, "RATE_BOUND after a refused write");
    end
  end

  // SYNC_CTRL intervals outside -16 to 3
  kept = {24'd0, regs_log_interval()};
  regs_write_ok(c, RegSyncCtrl, kept, "SYNC_CTRL");
  begin
    logic [7:0] intervals[$];
    intervals = '{8'd4, 8'd5, 8'h7F, 8'h80, 8'hEF, 8'($urandom_range(8'h10, 8'hE0))};
    foreach (intervals[i]) begin
      regs_write_refused(c, RegSyncCtrl, {24'($urandom), intervals[i]}, "SYNC_CTRL");
      reg_expect(c, RegSyncCtrl, kept, "SYNC_CTRL after a refused write");
    end
  end
  regs_write_ok(c, RegSyncCtrl, 32'hF0, "SYNC_CTRL of -16");
  regs_write_ok(c, RegSyncCtrl, 32'h03, "SYNC_CTRL of 3");
  reg_expect(c, RegSyncCtrl, 32'h03, "SYNC_CTRL");

  // SYNC_TIMEOUT of zero in [7:0], whatever the bits above
  kept = 32'($urandom_range(1, 255));
  regs_write_ok(c, RegsSyncTimeout, kept, "SYNC_TIMEOUT");
  begin
    logic [31:0] timeouts[$];
    timeouts = '{32'h0, 32'h100, 32'hFFFF_FF00, 32'h8000_0000, {24'($urandom), 8'h00}};
    foreach (timeouts[i]) begin
      regs_write_refused(c, RegsSyncTimeout, timeouts[i], "SYNC_TIMEOUT");
      reg_expect(c, RegsSyncTimeout, kept, "SYNC_TIMEOUT after a refused write");
    end
  end
  regs_write_ok(c, RegsSyncTimeout, 32'h0000_0201, "SYNC_TIMEOUT of 1");
  reg_expect(c, RegsSyncTimeout, 32'd1, "SYNC_TIMEOUT");
  regs_write_ok(c, RegsSyncTimeout, 32'hFFFF_FFFF, "SYNC_TIMEOUT of 255");
  reg_expect(c, RegsSyncTimeout, 32'd255, "SYNC_TIMEOUT");

  // PD_CTRL: WINDOW outside 2 to the depth, EGRESS_TIMEOUT of zero
  kept = {16'd0, 8'd17, 4'd5, 4'(CoreCfg.window_depth - 1)};
  regs_write_ok(c, RegPdCtrl, kept, "PD_CTRL");
  for (int window = 0; window < 16; window++) begin
    if (window >= 2 && window <= int'(CoreCfg.window_depth)) continue;
    regs_write_refused(c, RegPdCtrl, {16'd0, 8'd99, 4'd1, 4'(window)}, "PD_CTRL with a bad WINDOW");
    reg_expect(c, RegPdCtrl, kept, "PD_CTRL after a refused write");
  end
  regs_write_refused(c, RegPdCtrl, {16'd0, 8'd0, 4'd1, 4'd2}, "PD_CTRL with EGRESS_TIMEOUT 0");
  reg_expect(c, RegPdCtrl, kept, "PD_CTRL after a refused write");
  regs_write_ok(c, RegPdCtrl, {16'd0, 8'd1, 4'd0, 4'd2}, "PD_CTRL at the low limits");
  regs_write_ok(c, RegPdCtrl, {16'd0, 8'd255, 4'd15, 4'(CoreCfg.window_depth)},
                "PD_CTRL at the high limits");
  reg_expect(c, RegPdCtrl, {16'd0, 8'd255, 4'd15, 4'(CoreCfg.window_depth)}, "PD_CTRL");

  // PORT_CTRL: SPEED 3 and intervals out of range
  for (int p = 0; p < NumPorts; p++) begin
    kept = port_ctrl_value(RoleDisabled, Speed2G5, -7);
    regs_write_ok(c, port_addr(p, PortCtrl), kept, "PORT_CTRL");
    regs_write_refused(c, port_addr(p, PortCtrl), {16'd0, 8'hFD, 4'd0, 2'd3, 2'(RoleMaster)},
                       "PORT_CTRL with SPEED 3");
    reg_expect(c, port_addr(p, PortCtrl), kept, "PORT_CTRL after a refused write");
    begin
      logic [7:0] intervals[$];
      intervals = '{8'd4, 8'h7F, 8'h80, 8'hEF, 8'($urandom_range(8'h10, 8'hE0))};
      foreach (intervals[i]) begin
        regs_write_refused(c, port_addr(p, PortCtrl),
                           {16'd0, intervals[i], 4'd0, 2'(Speed10G), 2'(RolePassive)},
                           "PORT_CTRL with a bad interval");
        reg_expect(c, port_addr(p, PortCtrl), kept, "PORT_CTRL after a refused write");
      end
    end
  end

  // A second Slave port
  if (NumPorts >= 2) begin
    logic [31:0] slave;
    slave = port_ctrl_value(RoleSlave, Speed10G, 3);
    regs_write_ok(c, port_addr(0, PortCtrl), slave, "port 0 PORT_CTRL Slave");
    regs_write_refused(c, port_addr(1, PortCtrl), slave, "port 1 PORT_CTRL Slave beside port 0");
    reg_expect(c, port_addr(1, PortCtrl), kept, "port 1 PORT_CTRL after a refused Slave");
    regs_write_ok(c, port_addr(0, PortCtrl), slave | 32'h0000_0100, "port 0 PORT_CTRL Slave again");
    regs_write_ok(c, port_addr(0, PortCtrl), port_ctrl_value(RoleMaster, Speed10G, 3),
                  "port 0 PORT_CTRL Master");
    regs_write_ok(c, port_addr(1, PortCtrl), slave, "port 1 PORT_CTRL Slave alone");
    regs_write_refused(c, port_addr(0, PortCtrl), slave, "port 0 PORT_CTRL Slave beside port 1");
    reg_expect(c, port_addr(0, PortCtrl), port_ctrl_value(RoleMaster, Speed10G, 3),
               "port 0 PORT_CTRL after a refused Slave");
    reg_expect(c, port_addr(1, PortCtrl), slave, "port 1 PORT_CTRL");
    for (int p = 0; p < NumPorts; p++) begin
      regs_write_ok(c, port_addr(p, PortCtrl), port_ctrl_value(RoleDisabled, Speed10G, 3),
                    "PORT_CTRL Disabled");
    end
  end

  // SET_NS of 10^9 or more
  kept = $urandom_range(0, NsPerSecond - 1);
  regs_write_ok(c, RegSetNs, kept, "SET_NS");
  begin
    logic [31:0] values[$];
    values = '{NsPerSecond, NsPerSecond + 1, 32'h3FFF_FFFF, 32'hFFFF_FFFF,
               32'($urandom_range(NsPerSecond, 32'h3FFF_FFFF))};
    foreach (values[i]) begin
      regs_write_refused(c, RegSetNs, values[i], "SET_NS");
      reg_expect(c, RegSetNs, kept, "SET_NS after a refused write");
    end
  end
  regs_write_ok(c, RegSetNs, NsPerSecond - 1, "SET_NS of 10^9 - 1");
  reg_expect(c, RegSetNs, NsPerSecond - 1, "SET_NS");
  regs_expect_clock_idle(c, "after the refused writes");

  // Clock registers while the clock unit is in reset. The harness follows
  // the reset on ptp_time_o, so a refused load or step would show there.
  assert_reset(c, 1'b0, 1'b1);
  wait_cycles(c, 2);
  for (logic [15:0] addr = ClockRegFirst; addr <= ClockRegLast; addr += 4) begin
    regs_read_error(c, addr, "a clock register in the clock unit's reset");
    apb_access(c, 1'b1, addr, (addr == RegLocalIncNs) ? 32'd2 : (addr == RegTimeCmd) ? 32'd2 :
               (addr == RegSetNs) ? 32'd5 : 32'd1, rdata, slverr);
    tb_check(slverr === 1'b1, $sformatf(
             "core %0d: write to 0x%03h in the clock unit's reset answered without PSLVERR", c, addr));
  end
  reg_expect(c, RegCtrl, {13'd0, cfg_ptp_tc[c], cfg_domain[c], 8'd1}, "CTRL in the clock unit's reset");

  // The servo words still answer, and still refuse
  begin
    logic [31:0] gain;
    gain = $urandom;
    regs_write_ok(c, RegsServoKp, gain, "SERVO_KP in the clock unit's reset");
    reg_expect(c, RegsServoKp, gain, "SERVO_KP in the clock unit's reset");
    regs_write_refused(c, RegsSyncTimeout, 32'd0, "SYNC_TIMEOUT of 0 in the clock unit's reset");
    reg_expect(c, RegsSyncTimeout, 32'd255, "SYNC_TIMEOUT in the clock unit's reset");
    for (logic [15:0] addr = RegsServoStatus; addr <= RegsServoStale; addr += 4) begin
      apb_access(c, 1'b0, addr, 32'd0, rdata, slverr);
      tb_check(slverr === 1'b0, $sformatf(
               "core %0d: read of 0x%03h in the clock unit's reset answered PSLVERR", c, addr));
    end
  end
  release_reset(c, 1'b0, 1'b1, release_cycle);
  wait_out_of_reset(c);
  wait_cycles(c, 4);
  reg_expect(c, RegSetNs, NsPerSecond - 1, "SET_NS after a refused write in the clock unit's reset");
  reg_expect(c, RegLocalIncNs, {28'd0, LocalIncReset[35:32]}, "LOCAL_INC_NS after the clock unit's reset");
  reg_expect(c, RegLocalIncFrac, LocalIncReset[31:0], "LOCAL_INC_FRAC after the clock unit's reset");
  regs_expect_clock_idle(c, "after the clock unit's reset");
  wait_cycles(c, 200);

  // The limits themselves are taken. The rate moves from here on, so the
  // harness stops comparing the synchronized time with the local clock.
  ptp_check_on[c] = 1'b0;
  regs_write_ok(c, RegTrim, 32'(bound), "TRIM at RATE_BOUND");
  reg_expect(c, RegTrim, 32'(bound), "TRIM");
  regs_write_ok(c, RegTrim, 32'(-bound), "TRIM at -RATE_BOUND");
  reg_expect(c, RegTrim, 32'(-bound), "TRIM");
  regs_write_ok(c, RegTrim, 32'd0, "TRIM");
  regs_write_ok(c, RegRateBound, 32'd1000, "RATE_BOUND of 1000");
  regs_write_refused(c, RegTrim, 32'd1001, "TRIM above a lowered RATE_BOUND");
  regs_write_refused(c, RegTrim, -32'sd1001, "TRIM below a lowered -RATE_BOUND");
  reg_expect(c, RegTrim, 32'd0, "TRIM after refused writes");
  regs_write_ok(c, RegTrim, -32'sd1000, "TRIM at a lowered -RATE_BOUND");
  reg_expect(c, RegTrim, -32'sd1000, "TRIM");
  regs_write_ok(c, RegTrim, 32'd0, "TRIM");
  regs_write_ok(c, RegRateBound, RateBoundMax, "RATE_BOUND of 1000 ppm");
  reg_expect(c, RegRateBound, RateBoundMax, "RATE_BOUND");
  regs_write_ok(c, RegTrim, 32'h8000_0000, "TRIM of -2^31 under the largest RATE_BOUND");
  reg_expect(c, RegTrim, 32'h8000_0000, "TRIM");
  regs_set_grandmaster(c, 1'b0);
  regs_write_refused(c, RegTrim, 32'd0, "TRIM after grandmaster mode was left");
  reg_expect(c, RegTrim, 32'h8000_0000, "TRIM after a refused write");
endtask

// No command or trim has reached the clock unit
task automatic regs_expect_clock_idle(input int c, input string when);
  reg_expect(c, RegTrim, 32'd0, {"TRIM ", when});
  reg_expect(c, RegStepCount, 32'd0, {"STEP_COUNT ", when});
  reg_expect(c, RegRateLo, 32'd0, {"RATE_LO ", when});
  reg_expect(c, RegRateHi, 32'd0, {"RATE_HI ", when});
  reg_expect(c, RegSyncIncFrac, LocalIncReset[31:0], {"SYNC_INC_FRAC ", when});
  reg_expect(c, RegSyncIncNs, {28'd0, LocalIncReset[35:32]}, {"SYNC_INC_NS ", when});
endtask

// Counters
typedef struct {
  int unsigned low[RegsNumCounters];
  int unsigned high[RegsNumCounters];
} counters_range_t;

function automatic bit counters_own_follow_up(input int c, input int p, input ts_frame frame);
  return frame.is_type(MsgPdelayRespFollowUp) && frame.fcs_ok && !frame.error_end &&
      frame.ptp.requesting_clock == core_clock_id(c) && frame.ptp.requesting_port == 16'(p + 1);
endfunction

// Counts that the monitors give for a port since a cycle. TX_STAMPED takes
// every event message on the wire, less those that the caller expects as
// unmatched. Peer delay counters are the caller's.
function automatic void counters_expected(input int c, input int p, input longint from_cycle,
                                          inout counters_range_t range);
  int unsigned event_frames;
  for (int i = 0; i < rx_frames[c][p].size(); i++) begin
    ts_frame frame;
    omp_ts_ref_pkg::rx_verdict_e verdict;
    frame = rx_frames[c][p][i];
    if (frame.end_cycle <= from_cycle) continue;
    verdict = omp_ts_ref_pkg::judge_frame(frame, cfg_domain[c]);
    case (verdict)
      omp_ts_ref_pkg::RxFcsError: range.low[CntRxFcsErr]++;
      omp_ts_ref_pkg::RxShort: range.low[CntRxShort]++;
      omp_ts_ref_pkg::RxUnknown: range.low[CntRxUnknown]++;
      omp_ts_ref_pkg::RxRecord: range.low[omp_ts_ref_pkg::record_counter(frame.bytes[14][3:0])]++;
      default: ;
    endcase
  end
  for (int i = 0; i < msg_log[c][p].size(); i++) begin
    ts_frame frame;
    frame = msg_log[c][p][i];
    if (frame.cut || frame.end_cycle <= from_cycle || frame.ptp == null) continue;
    range.low[omp_ts_ref_pkg::sent_counter(frame.ptp.msg_type)]++;
  end
  event_frames = 0;
  for (int i = 0; i < tx_frames[c][p].size(); i++) begin
    ts_frame frame;
    frame = tx_frames[c][p][i];
    if (frame.end_cycle <= from_cycle || frame.error_end) continue;
    if (frame.is_type(MsgPdelayReq) || frame.is_type(MsgPdelayResp) || frame.is_type(MsgSync)) begin
      event_frames++;
    end
  end
  range.low[CntTxStamped] = (event_frames > range.low[CntTxUnmatched]) ?
      event_frames - range.low[CntTxUnmatched] : 0;
  for (int k = 0; k <= int'(CntTxStamped); k++) range.high[k] = range.low[k];
endfunction

function automatic counters_range_t counters_none();
  counters_range_t range;
  foreach (range.low[k]) begin
    range.low[k] = 0;
    range.high[k] = 0;
  end
  return range;
endfunction

task automatic counters_check(input int c, input int p, input counters_range_t range,
                              input string when);
  logic [31:0] value;
  for (int k = 0; k < RegsNumCounters; k++) begin
    reg_read(c, regs_counter_addr(p, k), value);
    tb_check(value >= range.low[k] && value <= range.high[k], $sformatf(
             "core %0d port %0d %s: %s is %0d, expected %0d to %0d", c, p, when,
             regs_counter_name(k), value, range.low[k], range.high[k]));
  end
endtask

// Every counter of every port: a write of any value clears it
task automatic counters_clear_all(input int c);
  for (int p = 0; p < NumPorts; p++) begin
    for (int k = 0; k < RegsNumCounters; k++) regs_write_ok(c, regs_counter_addr(p, k), $urandom, "counter");
    for (int k = 0; k < RegsNumCounters; k++) begin
      reg_expect(c, regs_counter_addr(p, k), 32'd0, $sformatf("port %0d %s after a clear", p,
                 regs_counter_name(k)));
    end
  end
endtask

// gPTP frame of the domain, without FCS, padded as a port pads it
function automatic void counters_frame(input logic [3:0] kind, input logic [15:0] seq_id,
                                       ref byte unsigned bytes[$]);
  ts_ptp_msg message;
  message = new();
  message.set_type(omp_ts_msg_e'(kind));
  message.source_clock = 64'h0A0B_0CFF_FE0D_0E0F;
  message.source_port = 16'd9;
  message.seq_id = seq_id;
  message.requesting_clock = 64'h0011_22FF_FE33_4455;
  message.requesting_port = 16'd3;
  message.body_sec = 48'd1000;
  message.body_ns = 32'd12345;
  message.encode(bytes);
  while (bytes.size() < MinFrameBytes) bytes.push_back(8'd0);
endfunction

// Frames of every kind, sent to core 1 over the link of port 0
function automatic void counters_inject_mix(input int link);
  byte unsigned bytes[$];
  ts_ptp_msg message;

  counters_frame(MsgSync, 16'd100, bytes);
  links[link].inject(0, bytes);
  counters_frame(MsgFollowUp, 16'd100, bytes);
  links[link].inject(0, bytes);
  counters_frame(MsgAnnounce, 16'd101, bytes);
  links[link].inject(0, bytes);
  counters_frame(4'h9, 16'd102, bytes);
  links[link].inject(0, bytes);
  counters_frame(4'hE, 16'd103, bytes);
  links[link].inject(0, bytes);

  // Bad FCS
  counters_frame(MsgSync, 16'd104, bytes);
  append_fcs(bytes);
  bytes[bytes.size()-1] ^= 8'h5A;
  links[link].inject(0, bytes, 1'b0);

  // messageLength short for its type, and a frame cut short of its length
  message = new();
  message.set_type(MsgPdelayReq);
  message.length = LenSync;
  message.encode(bytes);
  while (bytes.size() < MinFrameBytes) bytes.push_back(8'd0);
  links[link].inject(0, bytes);
  counters_frame(MsgFollowUp, 16'd105, bytes);
  while (bytes.size() > 80) void'(bytes.pop_back());
  links[link].inject(0, bytes);

  // Another domain is not this core's
  message = new();
  message.set_type(MsgSync);
  message.domain = 8'd7;
  message.encode(bytes);
  while (bytes.size() < MinFrameBytes) bytes.push_back(8'd0);
  links[link].inject(0, bytes);

  // A response and a follow-up for someone else. The follow-up's
  // correctionField of a whole nanosecond is never judged, because the range
  // is checked only after a match.
  counters_frame(MsgPdelayResp, 16'd106, bytes);
  links[link].inject(0, bytes);
  message = new();
  message.set_type(MsgPdelayRespFollowUp);
  message.source_clock = 64'h0A0B_0CFF_FE0D_0E0F;
  message.requesting_clock = 64'h0011_22FF_FE33_4455;
  message.requesting_port = 16'd3;
  message.seq_id = 16'd107;
  message.correction = 64'h1_0000;
  message.encode(bytes);
  links[link].inject(0, bytes);
endfunction

// A Pdelay_Resp to the next Pdelay_Req of a port, with a correctionField of
// a whole nanosecond. It is injected as soon as the request is on the wire,
// so it arrives ahead of the peer's own response.
task automatic counters_inject_bad_response(input int c, input int p, input int link, input int dir,
                                            input int index, output bit sent);
  longint end_cycle;
  byte unsigned bytes[$];
  ts_ptp_msg request;
  ts_ptp_msg message;
  sent = 1'b0;
  regs_wait_frame(c, p, 1'b0, MsgPdelayReq, 1'b0, index, now_fs() + 40_000 * FsPerNs, end_cycle);
  if (end_cycle < 0) return;
  request = tx_frames[c][p][index - 1].ptp;
  message = new();
  message.set_type(MsgPdelayResp);
  message.source_clock = 64'h0A0B_0CFF_FE0D_0E0F;
  message.source_port = 16'd9;
  message.seq_id = request.seq_id;
  message.requesting_clock = request.source_clock;
  message.requesting_port = request.source_port;
  message.body_sec = 48'd1000;
  message.body_ns = 32'd12345;
  message.correction = 64'h1_0000;
  message.encode(bytes);
  while (bytes.size() < MinFrameBytes) bytes.push_back(8'd0);
  links[link].inject(dir, bytes);
  sent = 1'b1;
endtask

// Waits for the next frame on a monitor queue that a test asks for, from an
// index on. Returns its end cycle, or -1 at the time limit.
task automatic regs_wait_frame(input int c, input int p, input bit receive, input logic [3:0] kind,
                               input bit own_follow_up, inout int index, input longint limit_fs,
                               output longint end_cycle);
  end_cycle = -1;
  while (now_fs() < limit_fs) begin
    int size;
    size = receive ? rx_frames[c][p].size() : tx_frames[c][p].size();
    while (index < size) begin
      ts_frame frame;
      frame = receive ? rx_frames[c][p][index] : tx_frames[c][p][index];
      index++;
      if (frame.ptp == null || frame.ptp.msg_type != kind || frame.error_end) continue;
      if (own_follow_up && !counters_own_follow_up(c, p, frame)) continue;
      end_cycle = frame.end_cycle;
      return;
    end
    wait_edge(c);
  end
endtask

// A clear whose first access cycle is placed against an event of a known
// cycle. Returns 0 if the cycle had passed.
task automatic regs_write_at(input int c, input longint first_access_cycle, input logic [15:0] addr,
                             input logic [31:0] data, output bit placed);
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  placed = edge_count[c] < first_access_cycle - 1;
  if (placed) begin
    wait_until_edge(c, first_access_cycle - 1);
    apb_access_from(c, 1'b1, addr, data, rdata, slverr, wait_states);
    tb_check(!slverr && wait_states == 2, $sformatf(
             "core %0d: timed write to 0x%03h: PSLVERR %0b, %0d wait states", c, addr, slverr,
             wait_states));
  end
  apb_busy[c] = 1'b0;
endtask

task automatic regs_counters_test();
  int log_interval;
  int last;
  longint from_cycle[NumCores];
  counters_range_t range;
  int link0;
  int index;
  int offsets[$];
  int unsigned trials;
  bit bad_response_sent;

  log_interval = 3;
  last = NumPorts - 1;
  if (!$test$plusargs("BG_LOAD=")) set_all_background(10);
  for (int p = 0; p < NumPorts; p++) begin
    int link;
    link = link_connect(0, p, 1, p, longint'($urandom_range(100, 900)) * FsPerNs,
                        longint'($urandom_range(100, 900)) * FsPerNs);
    if (p == 0) link0 = link;
  end
  harness_start();

  // One exchange each way on every link: a Pdelay_Req interval of 8 s
  // leaves exactly the first one inside the run. Both cores leave Disabled
  // together, so that no request meets a port still Disabled.
  for (int c = 0; c < 2; c++) begin
    configure_core(c);
    for (int p = 0; p < NumPorts; p++) configure_port(c, p, RoleDisabled, log_interval);
  end
  for (int c = 0; c < 2; c++) begin
    fork
      automatic int core = c;
      for (int p = 0; p < NumPorts; p++) begin
        apb_write(core, port_addr(p, PortCtrl), port_ctrl_value(RoleMaster, port_speed[core][p],
                                                               log_interval));
      end
    join_none
  end
  wait fork;
  wait_us(45.0);
  for (int c = 0; c < 2; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      range = counters_none();
      counters_expected(c, p, -1, range);
      tb_check(range.low[CntTxPdelayReq] == 1 && range.low[CntRxPdelayRespFu] == 1, $sformatf(
               "core %0d port %0d: %0d Pdelay_Req sent and %0d follow-ups received, expected one exchange",
               c, p, range.low[CntTxPdelayReq], range.low[CntRxPdelayRespFu]));
      counters_check(c, p, range, "after the first exchange");
    end
    counters_clear_all(c);
    from_cycle[c] = edge_count[c];
  end

  // Injected frames of every kind, a delay threshold that every link
  // exceeds on core 1, a response held back on core 0's last port past its
  // egress time-out, and a response with a bad correctionField to core 1
  // port 0's own request
  apb_write(1, RegPdDelayThresh, 32'd1);
  apb_write(0, RegPdCtrl, {16'd0, 8'd1, 4'd2, 4'd8});
  msg_stall[0][last] = 1'b1;
  counters_inject_mix(link0);
  index = tx_frames[1][0].size();
  bad_response_sent = 1'b0;
  fork
    counters_inject_bad_response(1, 0, link0, 0, index, bad_response_sent);
  join_none
  for (int p = 0; p < NumPorts; p++) begin
    apb_write(1, port_addr(p, PortCtrl), port_ctrl_value(RolePassive, port_speed[1][p], log_interval));
  end
  wait_us(60.0);
  tb_check(bad_response_sent, "core 1 port 0 sent no Pdelay_Req to answer with a bad correctionField");
  msg_stall[0][last] = 1'b0;
  wait_us(15.0);

  for (int c = 0; c < 2; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      range = counters_none();
      if (c == 0 && p == last) begin
        range.low[CntTxUnmatched] = 1;
        range.high[CntTxUnmatched] = 1;
        range.low[CntPdEgressTimeout] = 1;
        range.high[CntPdEgressTimeout] = 1;
      end
      if (c == 1) begin
        int unsigned done;
        done = 0;
        for (int i = 0; i < rx_frames[c][p].size(); i++) begin
          if (rx_frames[c][p][i].end_cycle > from_cycle[c] && counters_own_follow_up(c, p, rx_frames[c][p][i])) done++;
        end
        tb_check(done == ((p == last) ? 0 : 1), $sformatf(
                 "core 1 port %0d: %0d exchanges completed, expected %0d", p, done, (p == last) ? 0 : 1));
        range.low[CntPdDelayHigh] = done;
        range.high[CntPdDelayHigh] = done;
      end
      if (c == 1 && p == 0) begin
        range.low[CntPdNoMatch] = 2;
        range.high[CntPdNoMatch] = 2;
        range.low[CntPdBadCorrection] = 1;
        range.high[CntPdBadCorrection] = 1;
      end
      counters_expected(c, p, from_cycle[c], range);
      counters_check(c, p, range, "after faults and injected frames");
    end
  end
  for (int c = 0; c < 2; c++) begin
    reg_expect(c, RegsServoSteps, 32'd0, "SERVO_STEPS without a Slave port");
    reg_expect(c, RegsServoStale, 32'd0, "SERVO_STALE without a Slave port");
  end
  begin
    counters_range_t seen;
    seen = counters_none();
    counters_expected(1, 0, from_cycle[1], seen);
    tb_check(seen.low[CntRxSync] == 1 && seen.low[CntRxFollowUp] == 1 && seen.low[CntRxFcsErr] == 1 &&
             seen.low[CntRxShort] == 2 && seen.low[CntRxUnknown] == 2, $sformatf(
             "core 1 port 0: the injected frames gave %0d Sync, %0d Follow_Up, %0d FCS errors, %0d short, %0d unknown",
             seen.low[CntRxSync], seen.low[CntRxFollowUp], seen.low[CntRxFcsErr], seen.low[CntRxShort],
             seen.low[CntRxUnknown]));
  end
  apb_write(1, RegPdDelayThresh, 32'd100000);
  apb_write(0, RegPdCtrl, {16'd0, 8'd64, 4'd2, 4'd8});

  // Clears placed one cycle before, in and after the cycle of an event:
  // the release of a Sync record 8 cycles after its /T/, and the return of
  // a Pdelay_Req's egress stamp 8 cycles after its /T/
  offsets = '{-1, 0, 1, -1, 0, 1};
  offsets.shuffle();
  trials = 0;
  foreach (offsets[i]) begin
    byte unsigned bytes[$];
    longint end_cycle;
    bit placed;
    logic [31:0] value;
    index = rx_frames[1][0].size();
    counters_frame(MsgSync, 16'(200 + i), bytes);
    links[link0].inject(0, bytes);
    regs_wait_frame(1, 0, 1'b1, MsgSync, 1'b0, index, now_fs() + 20_000 * FsPerNs, end_cycle);
    tb_check(end_cycle >= 0, "an injected Sync did not arrive");
    if (end_cycle < 0) continue;
    regs_write_at(1, end_cycle + longint'(RxReleaseCycles) + longint'(offsets[i]), counter_addr(0, CntRxSync), $urandom, placed);
    tb_check(placed, "the clear of RX_SYNC could not be placed");
    wait_cycles(1, 40);
    reg_read(1, counter_addr(0, CntRxSync), value);
    tb_check(value == ((offsets[i] <= 0) ? 1 : 0), $sformatf(
             "RX_SYNC cleared %0d cycles from the record's release reads %0d, expected %0d",
             offsets[i], value, (offsets[i] <= 0) ? 1 : 0));
    $display("RX_SYNC cleared %0d cycles from the release of the Sync ending in cycle %0d: %0d",
             offsets[i], end_cycle, value);
    trials++;
  end

  offsets.shuffle();
  foreach (offsets[i]) begin
    longint end_cycle;
    bit placed;
    logic [31:0] value;
    index = tx_frames[0][0].size();
    apb_write(0, port_addr(0, PortCtrl), port_ctrl_value((i % 2 == 0) ? RolePassive : RoleMaster,
                                                        port_speed[0][0], log_interval));
    regs_wait_frame(0, 0, 1'b0, MsgPdelayReq, 1'b0, index, now_fs() + 40_000 * FsPerNs, end_cycle);
    tb_check(end_cycle >= 0, "no Pdelay_Req after a role change");
    if (end_cycle < 0) continue;
    regs_write_at(0, end_cycle + longint'(TxStampCycles) + longint'(offsets[i]), counter_addr(0, CntTxStamped), $urandom, placed);
    tb_check(placed, "the clear of TX_STAMPED could not be placed");
    wait_us(5.0);
    reg_read(0, counter_addr(0, CntTxStamped), value);
    tb_check(value == ((offsets[i] <= 0) ? 1 : 0), $sformatf(
             "TX_STAMPED cleared %0d cycles from the stamp's return reads %0d, expected %0d",
             offsets[i], value, (offsets[i] <= 0) ? 1 : 0));
    trials++;
  end
  tb_check(trials == 2 * offsets.size(), $sformatf("%0d of %0d timed clears ran", trials,
                                                   2 * offsets.size()));
endtask

// Synchronized clock model: segments of a start edge, the time of that
// edge and the increment, in 2^-32 ns. A segment anchored on a capture
// knows its time only to 2^-16 ns and carries that tolerance.
typedef bit [127:0] regs_fine_t;

class regs_sync_model;
  longint from_edge[$];
  regs_fine_t base[$];
  regs_fine_t inc[$];
  regs_fine_t tolerance[$];
  longint step_edges[$];

  function void add(input longint edge_index, input regs_fine_t time_value, input regs_fine_t increment,
                    input regs_fine_t slack);
    while (from_edge.size() != 0 && from_edge[$] >= edge_index) begin
      void'(from_edge.pop_back());
      void'(base.pop_back());
      void'(inc.pop_back());
      void'(tolerance.pop_back());
    end
    from_edge.push_back(edge_index);
    base.push_back(time_value);
    inc.push_back(increment);
    tolerance.push_back(slack);
  endfunction

  function int segment(input longint edge_index);
    int found;
    found = -1;
    foreach (from_edge[i]) if (from_edge[i] <= edge_index) found = i;
    return found;
  endfunction

  function regs_fine_t at(input longint edge_index);
    int s;
    s = segment(edge_index);
    if (s < 0) return 0;
    return base[s] + regs_fine_t'(edge_index - from_edge[s]) * inc[s];
  endfunction

  function regs_fine_t slack_at(input longint edge_index);
    int s;
    s = segment(edge_index);
    if (s < 0) return 0;
    return tolerance[s];
  endfunction

  function regs_fine_t increment_at(input longint edge_index);
    int s;
    s = segment(edge_index);
    if (s < 0) return 0;
    return inc[s];
  endfunction

  function logic [7:0] steps_at(input longint edge_index);
    int unsigned count;
    count = 0;
    foreach (step_edges[i]) if (step_edges[i] <= edge_index) count++;
    return 8'(count);
  endfunction
endclass

function automatic omp_time_t regs_fine_time(input regs_fine_t value);
  regs_fine_t whole_ns;
  omp_time_t result;
  whole_ns = value >> 32;
  result.sec = 48'(whole_ns / 1_000_000_000);
  result.ns = 32'(whole_ns % 1_000_000_000);
  return result;
endfunction

function automatic regs_fine_t regs_time_fine(input logic [47:0] sec, input logic [29:0] ns,
                                              input logic [15:0] frac);
  return ((regs_fine_t'(sec) * 1_000_000_000 + regs_fine_t'(ns)) << 32) | (regs_fine_t'(frac) << 16);
endfunction

function automatic string regs_fine_text(input regs_fine_t value);
  omp_time_t whole;
  whole = regs_fine_time(value);
  return $sformatf("%0d.%09d+%04h", whole.sec, whole.ns, 16'(value >> 16));
endfunction

function automatic logic [35:0] regs_sync_increment(input logic [35:0] local_inc,
                                                    input logic signed [39:0] rate);
  logic signed [127:0] increment;
  logic signed [127:0] product;
  increment = $signed({92'd0, local_inc});
  product = increment * $signed({{88{rate[39]}}, rate});
  return 36'(increment + (product >>> 41));
endfunction

// Clock test state, for one core
regs_sync_model clock_model_sync;
int clock_core;
bit clock_live;
omp_time_t clock_held[longint];
int unsigned clock_checks;
int unsigned clock_errors;
int unsigned clock_held_skipped;
logic [35:0] clock_local_inc;
logic signed [39:0] clock_rate;

// ptp_time_o of every cycle against the model, or held for a later check
// while a rate change lands at an edge not yet known
task automatic clock_monitor();
  forever begin
    longint cycle;
    omp_time_t seen;
    wait_edge(clock_core);
    cycle = edge_count[clock_core] - 1;
    seen = ptp_time[clock_core];
    if (cycle <= clock_model[clock_core].zero_edge()) continue;
    if (clock_live) clock_compare(cycle, seen);
    else clock_held[cycle] = seen;
  end
endtask

function automatic void clock_compare(input longint cycle, input omp_time_t seen);
  regs_fine_t expected;
  omp_time_t low;
  omp_time_t high;
  expected = clock_model_sync.at(cycle);
  low = regs_fine_time(expected);
  high = regs_fine_time(expected + clock_model_sync.slack_at(cycle));
  clock_checks++;
  if (seen !== low && seen !== high) begin
    clock_errors++;
    if (clock_errors <= ReportLimit) begin
      tb_fail($sformatf("cycle %0d: ptp_time_o %0d.%09d (0x%08h), expected %0d.%09d", cycle,
                        seen.sec, seen.ns[29:0], seen.ns, low.sec, low.ns));
    end
  end
endfunction

function automatic void clock_release_held();
  foreach (clock_held[cycle]) clock_compare(cycle, clock_held[cycle]);
  clock_held.delete();
  clock_live = 1'b1;
endfunction

// Capture with its setup phase in the cycle that the last edge started,
// giving the captured edge
task automatic clock_capture_from(input int c, output longint captured_edge);
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  captured_edge = edge_count[c] + 2;
  apb_access_from(c, 1'b1, RegTimeCapture, $urandom, rdata, slverr, wait_states);
  tb_check(!slverr && wait_states == 2, $sformatf("TIME_CAPTURE: PSLVERR %0b, %0d wait states",
                                                  slverr, wait_states));
endtask

task automatic clock_capture(input int c, output longint captured_edge);
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  clock_capture_from(c, captured_edge);
  apb_busy[c] = 1'b0;
endtask

task automatic clock_read_capture(input int c, output regs_fine_t local_time,
                                  output regs_fine_t sync_time, output logic [7:0] steps);
  logic [31:0] words[9];
  for (int i = 0; i < 9; i++) reg_read(c, RegCapLocalSecHi + 16'(4 * i), words[i]);
  tb_check(words[0][31:16] == 0 && words[2][31:30] == 0 && words[3][31:16] == 0 &&
           words[4][31:16] == 0 && words[6][31:30] == 0 && words[7][31:16] == 0 &&
           words[8][31:8] == 0, "unused bits of the capture registers are not zero");
  local_time = regs_time_fine({words[0][15:0], words[1]}, words[2][29:0], words[3][15:0]);
  sync_time = regs_time_fine({words[4][15:0], words[5]}, words[6][29:0], words[7][15:0]);
  steps = words[8][7:0];
endtask

// Both captured clocks against the harness's local clock and the model
task automatic clock_check_capture(input int c, input longint captured_edge, input string what);
  regs_fine_t local_time;
  regs_fine_t sync_time;
  regs_fine_t expected_local;
  regs_fine_t expected_sync;
  logic [7:0] steps;
  clock_read_capture(c, local_time, sync_time, steps);
  expected_local = regs_fine_t'(clock_model[c].time_at_edge(captured_edge));
  tb_check((local_time >> 16) == (expected_local >> 16), $sformatf(
           "%s: local capture of edge %0d is %s, expected %s", what, captured_edge,
           regs_fine_text(local_time), regs_fine_text(expected_local)));
  expected_sync = clock_model_sync.at(captured_edge);
  if (clock_model_sync.slack_at(captured_edge) == 0) begin
    tb_check((sync_time >> 16) == (expected_sync >> 16), $sformatf(
             "%s: synchronized capture of edge %0d is %s, expected %s", what, captured_edge,
             regs_fine_text(sync_time), regs_fine_text(expected_sync)));
  end
  tb_check(steps == clock_model_sync.steps_at(captured_edge), $sformatf(
           "%s: CAP_STEPS of edge %0d is %0d, expected %0d", what, captured_edge, steps,
           clock_model_sync.steps_at(captured_edge)));
endtask

task automatic clock_stage(input int c, input regs_fine_t value);
  omp_time_t whole;
  whole = regs_fine_time(value);
  apb_write(c, RegSetSecHi, {16'd0, whole.sec[47:32]});
  apb_write(c, RegSetSecLo, whole.sec[31:0]);
  apb_write(c, RegSetNs, whole.ns);
  apb_write(c, RegSetFrac, {16'd0, value[31:16]});
endtask

// TIME_CMD with its setup phase in the cycle that the last edge started.
// The synchronized time changes at edge S + 6. A capture set up right
// behind it takes that very edge.
task automatic clock_command_from(input int c, input logic [31:0] command, input regs_fine_t staged,
                                  input bit capture);
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  longint step_edge;
  longint captured_edge;
  regs_fine_t unstepped;
  regs_fine_t after;
  step_edge = edge_count[c] + 6;
  apb_access_from(c, 1'b1, RegTimeCmd, command, rdata, slverr, wait_states);
  tb_check(!slverr, $sformatf("TIME_CMD %0d answered PSLVERR", command));
  unstepped = clock_model_sync.at(step_edge);
  case (command)
    32'd1: after = staged;
    32'd2: after = unstepped + staged;
    default: after = unstepped - staged;
  endcase
  clock_model_sync.add(step_edge, after, clock_model_sync.increment_at(step_edge), 0);
  clock_model_sync.step_edges.push_back(step_edge);
  if (capture) begin
    clock_capture_from(c, captured_edge);
    tb_check(captured_edge == step_edge, "the capture behind TIME_CMD missed the step's edge");
  end
endtask

task automatic clock_command(input int c, input logic [31:0] command, input regs_fine_t staged,
                             input string what);
  longint step_edge;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  step_edge = edge_count[c] + 6;
  clock_command_from(c, command, staged, 1'b1);
  apb_busy[c] = 1'b0;
  clock_check_capture(c, step_edge, what);
  $display("%s: synchronized time %s from edge %0d", what, regs_fine_text(clock_model_sync.at(step_edge)),
           step_edge);
endtask

// A write set up in cycle S gives the synchronized clock a new increment.
// We wait for SYNC_INC to show it, capture, and find the one edge from which
// the new increment explains the capture. The chapter allows no edge before
// S + 6.
task automatic clock_find_rate_edge(input int c, input longint setup_cycle, input logic [35:0] new_inc,
                                    input string what);
  logic [31:0] frac;
  logic [31:0] ns;
  longint captured_edge;
  longint deadline;
  regs_fine_t local_time;
  regs_fine_t sync_time;
  logic [7:0] steps;
  int fits;
  longint found;
  regs_fine_t old_inc;

  deadline = edge_count[c] + 20000;
  do begin
    reg_read(c, RegSyncIncFrac, frac);
    reg_read(c, RegSyncIncNs, ns);
  end while ({ns[3:0], frac} != new_inc && edge_count[c] < deadline);
  tb_check({ns[3:0], frac} == new_inc && ns[31:4] == 0, $sformatf(
           "%s: SYNC_INC reads 0x%01h_%08h, expected 0x%09h", what, ns, frac, new_inc));
  wait_cycles(c, 16);
  clock_capture(c, captured_edge);
  clock_read_capture(c, local_time, sync_time, steps);

  old_inc = clock_model_sync.increment_at(setup_cycle);
  fits = 0;
  found = -1;
  for (longint e = setup_cycle + 1; e <= captured_edge; e++) begin
    regs_fine_t candidate;
    candidate = clock_model_sync.at(e - 1) + regs_fine_t'(captured_edge - e + 1) * regs_fine_t'(new_inc);
    if ((candidate >> 16) == (sync_time >> 16)) begin
      fits++;
      found = e;
    end
  end
  if (fits == 1) begin
    tb_check(found >= setup_cycle + 6, $sformatf(
             "%s: the new increment is in force from edge %0d, before edge S + 6 = %0d", what, found,
             setup_cycle + 6));
    clock_model_sync.add(found, clock_model_sync.at(found - 1) + regs_fine_t'(new_inc), regs_fine_t'(new_inc), 0);
    $display("%s: increment 0x%09h from edge %0d, %0d cycles after the write's setup", what, new_inc,
             found, found - setup_cycle);
    clock_release_held();
  end else begin
    tb_fail($sformatf("%s: capture %s of edge %0d fits %0d single changes from 0x%09h to 0x%09h", what,
                      regs_fine_text(sync_time), captured_edge, fits, old_inc, new_inc));
    clock_model_sync.add(captured_edge, sync_time, regs_fine_t'(new_inc), 'hFFFF);
    clock_held_skipped += clock_held.size();
    clock_held.delete();
    clock_live = 1'b1;
  end
  clock_check_capture(c, captured_edge, what);
endtask

// Writes a register that changes the synchronized clock's rate, with its
// setup cycle known, and stops the live check from the first edge that it
// may change
task automatic clock_rate_write(input int c, input logic [15:0] addr, input logic [31:0] data,
                                output longint setup_cycle);
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  setup_cycle = edge_count[c];
  clock_live = 1'b0;
  apb_access_from(c, 1'b1, addr, data, rdata, slverr, wait_states);
  apb_busy[c] = 1'b0;
  tb_check(!slverr, $sformatf("write of 0x%08h to 0x%03h answered PSLVERR", data, addr));
endtask

task automatic clock_expect_rate(input int c, input logic signed [39:0] rate, input string what);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(c, RegRateLo, low);
  reg_read(c, RegRateHi, high);
  tb_check({high[7:0], low} == rate && high[31:8] == 0, $sformatf(
           "%s: RATE reads 0x%02h_%08h, expected 0x%010h", what, high, low, rate));
endtask

// The synchronized clock's rate over a long interval from ptp_time_o,
// against the local clock
task automatic clock_measure_rate(input int c, input int unsigned cycles, input string name);
  longint first_cycle;
  longint last_cycle;
  omp_time_t first_time;
  omp_time_t last_time;
  real sync_ns;
  real local_ns_span;
  real measured_ppm;
  real expected_ppm;
  real resolution_ppm;
  wait_edge(c);
  first_cycle = edge_count[c] - 1;
  first_time = ptp_time[c];
  wait_cycles(c, cycles);
  last_cycle = edge_count[c] - 1;
  last_time = ptp_time[c];
  sync_ns = real'(longint'(last_time.sec - first_time.sec)) * 1.0e9 +
      (real'(last_time.ns) - real'(first_time.ns));
  local_ns_span = fine_to_ns(clock_model[c].time_at_edge(last_cycle) -
                             clock_model[c].time_at_edge(first_cycle));
  measured_ppm = (sync_ns / local_ns_span - 1.0) * 1.0e6;
  expected_ppm = real'(clock_rate) / 2199023255552.0 * 1.0e6;
  resolution_ppm = 1.0 / local_ns_span * 1.0e6;
  $display("synchronized clock over %0d cycles: %0.4f ppm against the local clock, trim %0.4f ppm",
           cycles, measured_ppm, expected_ppm);
  measure(name, (measured_ppm > expected_ppm) ? measured_ppm - expected_ppm : expected_ppm - measured_ppm,
          "ppm", 1.01 * resolution_ppm);
  tb_check_count++;
endtask

task automatic clock_host_test();
  int c;
  int value;
  int unsigned rate_cycles;
  regs_fine_t staged;
  longint setup_cycle;
  longint captured_edge;
  logic [31:0] rdata;
  logic [35:0] new_local;
  logic [7:0] high_before;
  int signed trim;

  rate_cycles = 100_000;
  if ($value$plusargs("RATE_CYCLES=%d", value)) rate_cycles = value;
  if (!$test$plusargs("CORES=")) num_cores = 1;
  c = 0;
  clock_core = c;
  ptp_check_on[c] = 1'b0;
  harness_start();

  clock_model_sync = new();
  clock_model_sync.add(clock_model[c].zero_edge(), 0, regs_fine_t'(LocalIncReset), 0);
  clock_local_inc = LocalIncReset;
  clock_rate = 0;
  clock_live = 1'b1;
  fork
    clock_monitor();
  join_none

  // Both clocks from the zero edge
  clock_capture(c, captured_edge);
  clock_check_capture(c, captured_edge, "capture after reset");
  regs_set_grandmaster(c, 1'b1);

  // Set, close below a second so that the seconds carry a few hundred
  // cycles later
  staged = regs_time_fine(48'($urandom_range(0, 32'hFFFE)) << 32 | 48'($urandom),
                          30'(NsPerSecond - 1 - $urandom_range(0, 800)), 16'($urandom));
  clock_stage(c, staged);
  clock_command(c, 32'd1, staged, "set");
  reg_expect(c, RegStepCount, 32'd1, "STEP_COUNT after a set");
  wait_cycles(c, 600);

  // Forward, then backward
  staged = regs_time_fine(48'($urandom_range(0, 3)), 30'($urandom_range(0, NsPerSecond - 1)),
                          16'($urandom));
  clock_stage(c, staged);
  clock_command(c, 32'd2, staged, "forward step");
  reg_expect(c, RegStepCount, 32'd2, "STEP_COUNT after a forward step");
  staged = regs_time_fine(48'($urandom_range(0, 3)), 30'($urandom_range(0, NsPerSecond - 1)),
                          16'($urandom));
  clock_stage(c, staged);
  clock_command(c, 32'd3, staged, "backward step");
  reg_expect(c, RegStepCount, 32'd3, "STEP_COUNT after a backward step");

  // Steps four cycles apart, through the wrap of the step count
  staged = regs_time_fine(48'd0, 30'($urandom_range(1, 5000)), 16'($urandom));
  clock_stage(c, staged);
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  for (int i = 0; i < 256; i++) clock_command_from(c, (i % 2 == 0) ? 32'd2 : 32'd3, staged, i == 255);
  apb_busy[c] = 1'b0;
  clock_check_capture(c, clock_model_sync.step_edges[$], "capture after 259 steps");
  reg_expect(c, RegStepCount, 32'd3, "STEP_COUNT after 259 steps");

  // Trim, with the new increment found from a capture, then the rate from
  // ptp_time_o over a long interval
  trim = int'($urandom_range(219_902_326, 989_560_464));
  if ($urandom_range(0, 1) == 1) trim = -trim;
  clock_rate_write(c, RegTrim, trim, setup_cycle);
  reg_expect(c, RegTrim, trim, "TRIM");
  clock_rate = 40'(trim);
  clock_find_rate_edge(c, setup_cycle, regs_sync_increment(clock_local_inc, clock_rate), "trim");
  clock_expect_rate(c, clock_rate, "trim");
  reg_expect(c, RegStepCount, 32'd3, "STEP_COUNT after a trim");
  clock_measure_rate(c, rate_cycles, "sync_rate_error_ppm");

  // The opposite trim while RATE_HI is latched by a read of RATE_LO
  reg_read(c, RegRateLo, rdata);
  high_before = clock_rate[39:32];
  trim = -trim;
  clock_rate_write(c, RegTrim, trim, setup_cycle);
  clock_rate = 40'(trim);
  clock_find_rate_edge(c, setup_cycle, regs_sync_increment(clock_local_inc, clock_rate), "opposite trim");
  reg_expect(c, RegRateHi, {24'd0, high_before}, "RATE_HI latched by a read of RATE_LO");
  reg_expect(c, RegRateHi, {24'd0, clock_rate[39:32]}, "RATE_HI without a latch");
  clock_expect_rate(c, clock_rate, "opposite trim");

  // New local increment: the fraction is staged, the nanoseconds load it
  new_local = LocalIncReset + 36'(int'($urandom_range(0, 8_000_000)) - 4_000_000);
  apb_write(c, RegLocalIncFrac, new_local[31:0]);
  reg_expect(c, RegLocalIncFrac, clock_local_inc[31:0], "LOCAL_INC_FRAC while staged");
  clock_rate_write(c, RegLocalIncNs, {28'd0, new_local[35:32]}, setup_cycle);
  clock_model[c].set_increment(setup_cycle + 6, new_local);
  clock_local_inc = new_local;
  reg_expect(c, RegLocalIncFrac, new_local[31:0], "LOCAL_INC_FRAC after the load");
  reg_expect(c, RegLocalIncNs, {28'd0, new_local[35:32]}, "LOCAL_INC_NS after the load");
  clock_find_rate_edge(c, setup_cycle, regs_sync_increment(clock_local_inc, clock_rate), "local increment");

  // A load of the nanoseconds alone keeps the fraction in force
  clock_rate_write(c, RegLocalIncNs, {28'd0, new_local[35:32]}, setup_cycle);
  reg_expect(c, RegLocalIncFrac, new_local[31:0], "LOCAL_INC_FRAC after a second load");
  wait_cycles(c, 200);
  clock_release_held();
  clock_capture(c, captured_edge);
  clock_check_capture(c, captured_edge, "capture after a second load");

  // Trim back to zero
  clock_rate_write(c, RegTrim, 32'd0, setup_cycle);
  clock_rate = 0;
  clock_find_rate_edge(c, setup_cycle, clock_local_inc, "trim of zero");
  clock_expect_rate(c, 0, "trim of zero");
  clock_measure_rate(c, rate_cycles / 4, "sync_rate_zero_error_ppm");

  // Whole nanoseconds: a set with no fraction keeps the synchronized fraction
  // at zero, so a backward step shows any slip of its borrow as a whole
  // nanosecond on ptp_time_o
  new_local = 36'h2_0000_0000;
  apb_write(c, RegLocalIncFrac, new_local[31:0]);
  clock_rate_write(c, RegLocalIncNs, {28'd0, new_local[35:32]}, setup_cycle);
  clock_model[c].set_increment(setup_cycle + 6, new_local);
  clock_local_inc = new_local;
  clock_find_rate_edge(c, setup_cycle, clock_local_inc, "whole nanosecond increment");
  staged = regs_time_fine(48'd7, 30'($urandom_range(0, 1000)), 16'd0);
  clock_stage(c, staged);
  clock_command(c, 32'd1, staged, "set with no fraction");
  for (int i = 0; i < 4; i++) begin
    staged = regs_time_fine(48'd0, 30'($urandom_range(1, 999)), 16'd0);
    clock_stage(c, staged);
    clock_command(c, 32'd3, staged, "backward step of whole nanoseconds");
    wait_cycles(c, 20);
    clock_capture(c, captured_edge);
    clock_check_capture(c, captured_edge, "capture after a backward step of whole nanoseconds");
  end

  // SYNC_INC_NS latched by a read of SYNC_INC_FRAC while a trim of -400 ppm
  // takes the increment below 2 ns
  reg_read(c, RegSyncIncFrac, rdata);
  tb_check(rdata == 32'd0, $sformatf("SYNC_INC_FRAC 0x%08h at an increment of 2 ns", rdata));
  trim = -int'(2199023255552.0 * 400.0e-6);
  clock_rate_write(c, RegTrim, trim, setup_cycle);
  clock_rate = 40'(trim);
  wait_cycles(c, 400);
  reg_expect(c, RegSyncIncNs, 32'd2, "SYNC_INC_NS latched by a read of SYNC_INC_FRAC");
  reg_expect(c, RegSyncIncNs, 32'd1, "SYNC_INC_NS without a latch after a trim of -400 ppm");
  clock_find_rate_edge(c, setup_cycle, regs_sync_increment(clock_local_inc, clock_rate), "trim below 2 ns");
  clock_expect_rate(c, clock_rate, "trim below 2 ns");

  wait_cycles(c, 100);
  $display("ptp_time_o: %0d cycles checked, %0d held cycles left unchecked", clock_checks,
           clock_held_skipped);
  tb_check(clock_checks > 1000 && clock_errors == 0, $sformatf(
           "ptp_time_o: %0d cycles checked, %0d wrong", clock_checks, clock_errors));
  tb_check_count += clock_checks;
endtask

// Interrupts
longint irq_change_cycle[NumCores][$];
bit irq_change_value[NumCores][$];

task automatic irq_monitor(input int c);
  bit last;
  last = 1'b0;
  forever begin
    bit value;
    wait_edge(c);
    value = irq[c] === 1'b1;
    if (value != last) begin
      irq_change_cycle[c].push_back(edge_count[c] - 1);
      irq_change_value[c].push_back(value);
      last = value;
    end
  end
endtask

// First cycle at or after a cycle in which irq_o has a value, or -1
function automatic longint irq_first(input int c, input longint from_cycle, input bit value);
  bit level;
  level = 1'b0;
  for (int i = 0; i < irq_change_cycle[c].size(); i++) begin
    if (irq_change_cycle[c][i] <= from_cycle) level = irq_change_value[c][i];
  end
  if (level == value) return from_cycle;
  for (int i = 0; i < irq_change_cycle[c].size(); i++) begin
    if (irq_change_cycle[c][i] > from_cycle && irq_change_value[c][i] == value) return irq_change_cycle[c][i];
  end
  return -1;
endfunction

// A write with its first access cycle returned, set up in the next cycle
task automatic irq_write(input int c, input logic [15:0] addr, input logic [31:0] data,
                         output longint first_access_cycle);
  logic [31:0] rdata;
  logic slverr;
  int unsigned wait_states;
  while (apb_busy[c]) wait_edge(c);
  apb_busy[c] = 1'b1;
  wait_edge(c);
  first_access_cycle = edge_count[c] + 1;
  apb_access_from(c, 1'b1, addr, data, rdata, slverr, wait_states);
  apb_busy[c] = 1'b0;
  tb_check(!slverr, $sformatf("core %0d: write to 0x%03h answered PSLVERR", c, addr));
endtask

// irq_o in a quiet moment is the OR of the enabled status bits
task automatic irq_check_level(input int c, input string when);
  logic [31:0] status;
  logic [31:0] enable;
  reg_read(c, RegIrqStatus, status);
  reg_read(c, RegIrqEnable, enable);
  wait_cycles(c, 4);
  tb_check(irq[c] === |(status & enable), $sformatf(
           "core %0d %s: irq_o is %b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h", c, when, irq[c],
           status, enable));
endtask

task automatic irq_wait_capable(input int c, input int p, input bit capable, input real limit_us);
  logic [31:0] status;
  longint limit_fs;
  limit_fs = now_fs() + longint'(limit_us * 1.0e9);
  do begin
    wait_us(1.0);
    reg_read(c, port_addr(p, PortPdStatus), status);
  end while (status[0] != capable && now_fs() < limit_fs);
  tb_check(status[0] == capable, $sformatf("core %0d port %0d: asCapable %0b, expected %0b", c, p,
                                           status[0], capable));
endtask

task automatic irq_test();
  int log_interval;
  longint first_access;
  longint change;
  longint latency;
  longint delay_of[2];
  logic [31:0] status;
  int index;
  int unsigned covered[3];
  int unsigned falls;
  longint thresh_low;
  longint thresh_high;
  int unsigned trials;

  log_interval = -16;
  thresh_low = 1;
  thresh_high = 100000;
  for (int p = 0; p < NumPorts; p++) begin
    longint delay_fs;
    delay_fs = longint'($urandom_range(150 + 400 * p, 300 + 400 * p)) * FsPerNs;
    void'(link_connect(0, p, 1, p, delay_fs, delay_fs + longint'($urandom_range(0, 20)) * FsPerNs));
  end
  harness_start();
  fork
    irq_monitor(0);
    irq_monitor(1);
  join_none

  // asCapable rises on every port of both cores
  for (int c = 0; c < 2; c++) begin
    configure_core(c);
    apb_write(c, RegIrqEnable, (c == 1) ? 32'hFFFF_FFFF : 32'd0);
    reg_expect(c, RegIrqEnable, (c == 1) ? RegsIrqMask : 32'd0, "IRQ_ENABLE");
    for (int p = 0; p < NumPorts; p++) configure_port(c, p, RoleMaster, log_interval);
  end
  for (int c = 0; c < 2; c++) for (int p = 0; p < NumPorts; p++) irq_wait_capable(c, p, 1'b1, 100.0);
  for (int c = 0; c < 2; c++) begin
    reg_expect(c, RegIrqStatus, RegsPortMask, "IRQ_STATUS after asCapable rose");
    irq_check_level(c, "with every status bit set");
  end
  tb_check(irq[0] === 1'b0 && irq[1] === 1'b1, $sformatf("irq_o %b on core 0 (masked), %b on core 1",
                                                         irq[0], irq[1]));

  // IRQ_ENABLE masks irq_o, and from the write we learn the cycles from a
  // register change to irq_o
  irq_write(0, RegIrqEnable, 32'd1, first_access);
  wait_cycles(0, 8);
  change = irq_first(0, first_access, 1'b1);
  tb_check(change > first_access && change <= first_access + 2, $sformatf(
           "irq_o rose in cycle %0d for IRQ_ENABLE set in cycle %0d", change, first_access));
  latency = (change > first_access) ? change - first_access : 1;
  irq_write(0, RegIrqEnable, 32'd0, first_access);
  wait_cycles(0, 8);
  tb_check(irq_first(0, first_access, 1'b0) - first_access == latency, $sformatf(
           "irq_o fell %0d cycles after IRQ_ENABLE was cleared, it rose %0d after it was set",
           irq_first(0, first_access, 1'b0) - first_access, latency));
  irq_check_level(0, "masked");

  // Write 1 to clear, bit by bit, and only the bits of the instance
  apb_write(1, RegIrqStatus, 32'd0);
  reg_expect(1, RegIrqStatus, RegsPortMask, "IRQ_STATUS after a write of zero");
  apb_write(1, RegIrqStatus, ~RegsPortMask);
  reg_expect(1, RegIrqStatus, RegsPortMask, "IRQ_STATUS after a write above the ports");
  for (int p = 0; p < NumPorts; p++) begin
    irq_write(1, RegIrqStatus, 32'd1 << p, first_access);
    reg_expect(1, RegIrqStatus, RegsPortMask & ~((32'd2 << p) - 1), $sformatf(
               "IRQ_STATUS after port %0d's bit was cleared", p));
    irq_check_level(1, $sformatf("after port %0d's bit was cleared", p));
  end
  tb_check(irq_first(1, first_access, 1'b0) - first_access == latency, $sformatf(
           "irq_o fell %0d cycles after the clear of the last bit, expected %0d",
           irq_first(1, first_access, 1'b0) - first_access, latency));

  // Only port 0 of core 0 runs from here, so its arithmetic waits for no
  // other port and every exchange takes the same cycles
  for (int p = 1; p < NumPorts; p++) begin
    apb_write(0, port_addr(p, PortCtrl), port_ctrl_value(RoleDisabled, port_speed[0][p], log_interval));
  end
  wait_us(2.0);
  reg_read(0, RegIrqStatus, status);
  tb_check(status == RegsPortMask, $sformatf(
           "core 0: IRQ_STATUS 0x%08h after ports were disabled, expected 0x%08h", status, RegsPortMask));
  apb_write(0, RegIrqStatus, RegsPortMask);
  reg_expect(0, RegIrqStatus, 32'd0, "IRQ_STATUS after a clear of every bit");
  irq_write(0, RegIrqEnable, 32'd1, first_access);

  // A threshold below the link delay makes asCapable fall, the old one
  // brings it back. irq_o shows the cycle of each change, so a clear can
  // be placed against the next one from the cycles after its follow-up's
  // /T/. The documents give no fixed count for those cycles, so each trial
  // is judged by the change that irq_o shows afterwards.
  delay_of = '{-1, -1};
  covered = '{0, 0, 0};
  falls = 0;
  trials = 0;

  // Threshold writes fall between exchanges: the first one well after a
  // follow-up, the others after the change that they follow
  index = rx_frames[0][0].size();
  begin
    longint end_cycle;
    regs_wait_frame(0, 0, 1'b1, MsgPdelayRespFollowUp, 1'b1, index, now_fs() + 40_000 * FsPerNs, end_cycle);
    tb_check(end_cycle >= 0, "no follow-up for port 0 of core 0");
    wait_cycles(0, 400);
  end
  reg_read(0, RegIrqStatus, status);
  tb_check(status == 32'd0, $sformatf("core 0: IRQ_STATUS 0x%08h with asCapable steady", status));
  for (int round = 0; round < 20; round++) begin
    bit falling;
    int kind;
    longint end_cycle;
    longint predicted;
    longint clear_cycle;
    longint event_cycle;
    bit placed;
    if (covered[0] >= 2 && covered[1] >= 2 && covered[2] >= 2) break;
    falling = (round % 2 == 0);
    kind = falling ? 0 : 1;
    if (falling) falls++;
    apb_write(0, RegPdDelayThresh, 32'(falling ? thresh_low : thresh_high));
    regs_wait_frame(0, 0, 1'b1, MsgPdelayRespFollowUp, 1'b1, index, now_fs() + 40_000 * FsPerNs, end_cycle);
    tb_check(end_cycle >= 0, "no follow-up for port 0 of core 0");
    if (end_cycle < 0) break;

    // Clear one cycle before, in or after the predicted change, whichever
    // is still short
    clear_cycle = -1;
    if (delay_of[kind] >= 0) begin
      int target;
      target = (covered[0] <= covered[1] && covered[0] <= covered[2]) ? -1 :
          (covered[1] <= covered[2]) ? 0 : 1;
      predicted = end_cycle + delay_of[kind];
      clear_cycle = predicted + longint'(target);
      regs_write_at(0, clear_cycle, RegIrqStatus, 32'd1, placed);
      tb_check(placed, "the clear of IRQ_STATUS could not be placed");
      if (!placed) clear_cycle = -1;
    end
    wait_cycles(0, 400);
    reg_read(0, RegIrqStatus, status);

    change = irq_first(0, end_cycle, 1'b1);
    tb_check(change > end_cycle, $sformatf("round %0d: irq_o did not rise after the follow-up", round));
    if (change <= end_cycle) continue;
    event_cycle = change - latency;
    tb_check(event_cycle - end_cycle > longint'(RxReleaseCycles), $sformatf(
             "asCapable changed %0d cycles after the follow-up's /T/, before its record's release",
             event_cycle - end_cycle));
    if (delay_of[kind] >= 0 && event_cycle - end_cycle != delay_of[kind]) begin
      $display("asCapable %s %0d cycles after the follow-up's /T/, %0d the time before",
               falling ? "fell" : "rose", event_cycle - end_cycle, delay_of[kind]);
    end
    delay_of[kind] = event_cycle - end_cycle;

    if (clear_cycle < 0) begin
      tb_check(status[0] == 1'b1, "IRQ_STATUS bit 0 was not set by a change of asCapable");
    end else begin
      longint offset;
      offset = clear_cycle - event_cycle;
      tb_check(status[0] == (offset <= 0), $sformatf(
               "IRQ_STATUS bit 0 cleared %0d cycles from asCapable's change reads %0b, expected %0b",
               offset, status[0], offset <= 0));
      $display("IRQ_STATUS cleared %0d cycles from asCapable's change, %0d cycles after the follow-up: %0b",
               offset, event_cycle - end_cycle, status[0]);
      if (offset >= -1 && offset <= 1) covered[offset + 1]++;
      trials++;
    end
    reg_read(0, port_addr(0, PortPdStatus), status);
    tb_check(status[0] == !falling, $sformatf("core 0 port 0: asCapable %0b with threshold %0d ns",
                                              status[0], falling ? thresh_low : thresh_high));
    apb_write(0, RegIrqStatus, 32'd1);
    irq_check_level(0, "after a change and its clear");
  end
  tb_check(covered[0] >= 2 && covered[1] >= 2 && covered[2] >= 2, $sformatf(
           "%0d timed clears ran, %0d one cycle before the change, %0d in it, %0d after it", trials,
           covered[0], covered[1], covered[2]));

  // Core 1 kept its threshold, so port 0 stayed asCapable. Its other
  // ports lost their peers and fell once the lost exchanges passed
  // ALLOWED_LOST.
  reg_expect(1, RegIrqStatus, RegsPortMask & ~32'd1, "IRQ_STATUS of core 1");
  begin
    logic [31:0] count;
    reg_read(0, counter_addr(0, CntPdDelayHigh), count);
    tb_check(count == falls, $sformatf(
             "core 0 port 0: PD_DELAY_HIGH is %0d after %0d exchanges above the threshold", count,
             falls));
  end
endtask

// Servo and Sync words with a running Sync path: core 0 is the grandmaster
// and core 1 port 0 its Slave
localparam int RegsServoLog = -16;
localparam logic [31:0] RegsServoKpFast = 32'd108_085_248;
localparam logic [31:0] RegsServoKiFast = 32'd43_237_376;
localparam logic [31:0] RegsStepThreshFast = 32'd30;
localparam logic [63:0] RegsForeignClock = 64'h0A0B_0CFF_FE0D_0E0F;
localparam logic [31:0] RegsOneNs = 32'd65536;

// One tick, which is one sync interval at 2^-16 s
longint regs_tick_fs;

task automatic regs_wait_ticks(input real count);
  wait_us(real'(regs_tick_fs) * count / 1.0e9);
endtask

// Servo bits of IRQ_STATUS, with every bit that no event of the map sets
// checked for zero
task automatic regs_expect_irq_servo(input int c, input logic [2:0] expected, input string when);
  logic [31:0] status;
  reg_read(c, RegIrqStatus, status);
  tb_check(status[10:8] == expected && (status & ~RegsIrqMask) == 0, $sformatf(
           "core %0d %s: IRQ_STATUS 0x%08h, expected 0b%03b in [10:8]", c, when, status, expected));
endtask

task automatic regs_expect_sync_counters(input int c, input int p, input int unsigned expected[5],
                                         input string when);
  logic [31:0] value;
  for (int k = RegsCntSyncFuNoMatch; k <= RegsCntSyncJobError; k++) begin
    reg_read(c, regs_counter_addr(p, k), value);
    tb_check(value == expected[k - RegsCntSyncFuNoMatch], $sformatf(
             "core %0d port %0d %s: %s is %0d, expected %0d", c, p, when, regs_counter_name(k), value,
             expected[k - RegsCntSyncFuNoMatch]));
  end
endtask

task automatic regs_clear_counter(input int c, input int p, input int unsigned k, input string when);
  regs_write_ok(c, regs_counter_addr(p, k), $urandom, regs_counter_name(k));
  reg_expect(c, regs_counter_addr(p, k), 32'd0, $sformatf("port %0d %s %s", p, regs_counter_name(k), when));
endtask

// Host step of the grandmaster by whole nanoseconds
task automatic regs_gm_step(input logic [31:0] command, input logic [29:0] ns);
  apb_write(0, RegSetSecHi, 32'd0);
  apb_write(0, RegSetSecLo, 32'd0);
  apb_write(0, RegSetNs, {2'd0, ns});
  apb_write(0, RegSetFrac, 32'd0);
  apb_write(0, RegTimeCmd, command);
endtask

// A Sync or Follow_Up from a source that is not the grandmaster, to core 1
// port 0
function automatic void regs_inject_sync(input int link, input logic [3:0] kind, input logic [15:0] seq_id,
                                         input longint correction);
  byte unsigned bytes[$];
  ts_ptp_msg message;
  message = new();
  message.set_type(omp_ts_msg_e'(kind));
  message.source_clock = RegsForeignClock;
  message.source_port = 16'd9;
  message.seq_id = seq_id;
  message.log_interval = 8'(RegsServoLog);
  message.body_sec = 48'd1000;
  message.body_ns = 32'd12345;
  message.correction = correction;
  message.encode(bytes);
  while (bytes.size() < MinFrameBytes) bytes.push_back(8'd0);
  links[link].inject(0, bytes);
endfunction

task automatic regs_wait_slave_follow_up(input string what);
  int index;
  longint end_cycle;
  index = rx_frames[1][0].size();
  regs_wait_frame(1, 0, 1'b1, MsgFollowUp, 1'b0, index, now_fs() + 3 * regs_tick_fs, end_cycle);
  tb_check(end_cycle >= 0, $sformatf("no Follow_Up reached core 1 port 0 %s", what));
endtask

// A high word read after its low word has moved on. The latched read must
// belong to the low word, and the live read after it shows that the value
// did move, or the latch was never tried.
task automatic regs_check_latch(input logic [15:0] low_addr, input logic [15:0] high_addr,
                                input logic [31:0] high_mask, input logic [31:0] low_before,
                                input string name);
  logic [31:0] latched;
  logic [31:0] live;
  logic [31:0] low;
  logic [31:0] high;
  reg_read(1, high_addr, latched);
  reg_read(1, high_addr, live);
  tb_check(latched == ({32{low_before[31]}} & high_mask), $sformatf(
           "%s_HI latched by a read of %s_LO 0x%08h reads 0x%08h", name, name, low_before, latched));
  tb_check(live == ({32{~low_before[31]}} & high_mask), $sformatf(
           "%s_HI without a latch reads 0x%08h after its sign changed, so the latch was not tried",
           name, live));
  reg_read(1, low_addr, low);
  reg_read(1, high_addr, high);
  tb_check(high == ({32{low[31]}} & high_mask) && low[31] != low_before[31], $sformatf(
           "%s reads 0x%08h_%08h after its sign changed from 0x%08h", name, high, low, low_before));
endtask

task automatic regs_servo_test();
  int link0;
  int last;
  logic [31:0] value;
  logic [31:0] low_before;
  logic [31:0] status;
  longint limit_fs;
  bit locked_before;
  real expected_ppm;
  real ratio_ppm;
  int signed trim;
  int unsigned zeros[5];
  int unsigned counts[5];

  last = NumPorts - 1;
  zeros = '{0, 0, 0, 0, 0};
  for (int c = 0; c < 2; c++) ptp_check_on[c] = 1'b0;
  for (int p = 0; p < NumPorts; p++) begin
    int link;
    link = link_connect(0, p, 1, p, longint'($urandom_range(150, 400)) * FsPerNs,
                        longint'($urandom_range(150, 400)) * FsPerNs);
    if (p == 0) link0 = link;
  end
  harness_start();
  regs_tick_fs = pdelay_interval_fs(RegsServoLog);
  tb_check(NumPorts >= 2, "the Sync egress time-out needs a second port");

  // Sync interval of 2^-16 s with its gains and step threshold. Core 1's
  // time-out is held at 255 until the grandmaster runs.
  for (int c = 0; c < 2; c++) begin
    configure_core(c);
    apb_write(c, RegSyncCtrl, {24'd0, 8'(RegsServoLog)});
    apb_write(c, RegsServoKp, RegsServoKpFast);
    apb_write(c, RegsServoKi, RegsServoKiFast);
    apb_write(c, RegsStepThresh, RegsStepThreshFast);
  end
  apb_write(1, RegsSyncTimeout, 32'd255);
  apb_write(1, RegIrqEnable, RegsIrqServoMask);
  for (int p = 0; p < NumPorts; p++) begin
    configure_port(0, p, RoleMaster, RegsServoLog);
    configure_port(1, p, (p == 0) ? RoleSlave : RoleMaster, RegsServoLog);
  end

  // Peer delay up on the Slave's link, with a neighborRateRatio
  limit_fs = now_fs() + 20 * regs_tick_fs;
  do begin
    regs_wait_ticks(0.5);
    reg_read(1, port_addr(0, PortPdStatus), status);
  end while (status[1:0] != 2'b11 && now_fs() < limit_fs);
  tb_check(status[1:0] == 2'b11, $sformatf("core 1 port 0: PD_STATUS 0x%08h before the grandmaster", status));
  irq_wait_capable(0, 0, 1'b1, 400.0);
  reg_expect(1, RegsServoStatus, RegsStatusHoldover | RegsStatusSlaveValid,
             "SERVO_STATUS of a Slave without results");
  reg_expect(0, RegsServoStatus, RegsStatusHoldover, "SERVO_STATUS of a bridge without Slave");
  for (int c = 0; c < 2; c++) regs_expect_irq_servo(c, 3'b000, "before the grandmaster");

  // Grandmaster at 1000 s, so that the Slave's first result steps
  apb_write(0, RegSetSecHi, 32'd0);
  apb_write(0, RegSetSecLo, 32'd1000);
  apb_write(0, RegSetNs, $urandom_range(0, NsPerSecond - 1));
  apb_write(0, RegSetFrac, $urandom_range(0, 16'hFFFF));
  regs_set_grandmaster(0, 1'b1);
  apb_write(0, RegTimeCmd, 32'd1);

  // Entering grandmaster mode ends core 0's holdover
  reg_expect(0, RegsServoStatus, 32'd0, "SERVO_STATUS in grandmaster mode");
  regs_expect_irq_servo(0, 3'b010, "after entering grandmaster mode");
  apb_write(0, RegIrqStatus, 32'd0);
  apb_write(0, RegIrqStatus, RegsIrqServoMask & ~(32'd1 << RegsIrqHoldoverChange));
  regs_expect_irq_servo(0, 3'b010, "after writes of 0 to HOLDOVER_CHANGE");
  apb_write(0, RegIrqEnable, 32'd1 << RegsIrqHoldoverChange);
  irq_check_level(0, "with HOLDOVER_CHANGE enabled");
  tb_check(irq[0] === 1'b1, "core 0: irq_o low with HOLDOVER_CHANGE set and enabled");
  apb_write(0, RegIrqStatus, 32'd1 << RegsIrqHoldoverChange);
  regs_expect_irq_servo(0, 3'b000, "after HOLDOVER_CHANGE was cleared");
  irq_check_level(0, "after HOLDOVER_CHANGE was cleared");
  apb_write(0, RegIrqEnable, 32'd0);

  // Slave locks
  limit_fs = now_fs() + 60 * regs_tick_fs;
  do begin
    wait_us(2.0);
    reg_read(1, RegsServoStatus, status);
  end while (status[0] != 1'b1 && now_fs() < limit_fs);
  tb_check(status[0] == 1'b1, $sformatf("core 1: SERVO_STATUS 0x%08h, the servo did not lock", status));
  regs_wait_ticks(4.0);
  reg_expect(1, RegsServoStatus, RegsStatusLocked | RegsStatusSlaveValid, "SERVO_STATUS when locked");
  reg_expect(1, RegsServoSteps, 32'd1, "SERVO_STEPS after the step to the grandmaster");
  reg_expect(1, RegsServoStale, 32'd0, "SERVO_STALE");
  regs_expect_irq_servo(1, 3'b011, "after the lock");
  irq_check_level(1, "after the lock");
  tb_check(irq[1] === 1'b1, "core 1: irq_o low with LOCK_CHANGE and HOLDOVER_CHANGE set and enabled");
  for (int c = 0; c < 2; c++) begin
    for (int p = 0; p < NumPorts; p++) regs_expect_sync_counters(c, p, zeros, "when locked");
  end

  // Servo counters and bits clear on a write
  regs_write_ok(1, RegsServoSteps, $urandom, "SERVO_STEPS");
  reg_expect(1, RegsServoSteps, 32'd0, "SERVO_STEPS after a clear");
  regs_write_ok(1, RegsServoStale, $urandom, "SERVO_STALE");
  reg_expect(1, RegsServoStale, 32'd0, "SERVO_STALE after a clear");
  apb_write(1, RegIrqStatus, 32'd1 << RegsIrqLockChange);
  regs_expect_irq_servo(1, 3'b010, "after LOCK_CHANGE was cleared");
  apb_write(1, RegIrqStatus, 32'd1 << RegsIrqHoldoverChange);
  regs_expect_irq_servo(1, 3'b000, "after HOLDOVER_CHANGE was cleared");
  irq_check_level(1, "after the servo bits were cleared");

  // OFFSET_HI latched: the grandmaster steps back 8 ns, which gives an
  // offset of about +8 ns, then forward 16 ns, which turns it negative
  regs_gm_step(32'd3, 30'd8);
  limit_fs = now_fs() + 3 * regs_tick_fs;
  do begin
    wait_us(0.5);
    reg_read(1, RegsOffsetLo, low_before);
  end while ($signed(low_before) <= 4 * $signed(RegsOneNs) && now_fs() < limit_fs);
  tb_check($signed(low_before) > 4 * $signed(RegsOneNs), $sformatf(
           "OFFSET_LO 0x%08h after the grandmaster stepped back 8 ns", low_before));
  regs_gm_step(32'd2, 30'd16);
  regs_wait_ticks(1.5);
  regs_check_latch(RegsOffsetLo, RegsOffsetHi, '1, low_before, "OFFSET");
  regs_wait_ticks(6.0);

  // RATE_RATIO_HI latched: a trim of -400 ppm on the grandmaster turns the
  // rateRatio offset from about +200 ppm to about -200 ppm
  expected_ppm = (real'(clock_model[1].period_fs) / real'(clock_model[0].period_fs) - 1.0) * 1.0e6;
  reg_read(1, RegsRateRatioLo, low_before);
  reg_read(1, RegsRateRatioHi, value);
  ratio_ppm = real'($signed({value[7:0], low_before})) / 2199023255552.0 * 1.0e6;
  tb_check(value[31:8] == 0 && ratio_ppm > expected_ppm - 10.0 && ratio_ppm < expected_ppm + 10.0, $sformatf(
           "RATE_RATIO 0x%08h_%08h is %0.3f ppm, expected %0.3f ppm", value, low_before, ratio_ppm,
           expected_ppm));
  reg_read(1, RegsRateRatioLo, low_before);
  trim = -int'(2199023255552.0 * 400.0e-6);
  apb_write(0, RegTrim, 32'(trim));
  regs_wait_ticks(2.5);
  regs_check_latch(RegsRateRatioLo, RegsRateRatioHi, 32'hFF, low_before, "RATE_RATIO");
  expected_ppm = ((1.0 + expected_ppm * 1.0e-6) * (1.0 - 400.0e-6) - 1.0) * 1.0e6;
  reg_read(1, RegsRateRatioLo, low_before);
  reg_read(1, RegsRateRatioHi, value);
  ratio_ppm = real'($signed({value[7:0], low_before})) / 2199023255552.0 * 1.0e6;
  tb_check(ratio_ppm > expected_ppm - 10.0 && ratio_ppm < expected_ppm + 10.0, $sformatf(
           "RATE_RATIO is %0.3f ppm under a trim of -400 ppm, expected %0.3f ppm", ratio_ppm, expected_ppm));
  apb_write(0, RegTrim, 32'd0);
  regs_wait_ticks(6.0);

  // SYNC_FU_NO_MATCH: a Follow_Up that no Sync waits for
  regs_inject_sync(link0, MsgFollowUp, 16'h4321, 0);
  wait_us(3.0);
  counts = '{1, 0, 0, 0, 0};
  regs_expect_sync_counters(1, 0, counts, "after a stray Follow_Up");
  regs_clear_counter(1, 0, RegsCntSyncFuNoMatch, "after a clear");

  // SYNC_JOB_ERROR: a pair of our own whose correctionField of -2 s puts
  // the grandmaster time out of range. It follows a Follow_Up of the
  // grandmaster, so that it replaces no waiting Sync.
  regs_wait_slave_follow_up("before the pair with a job error");
  regs_inject_sync(link0, MsgSync, 16'h4400, 0);
  regs_inject_sync(link0, MsgFollowUp, 16'h4400, -longint'(2_000_000_000) * 65536);
  wait_us(4.0);
  counts = '{0, 0, 0, 0, 1};
  regs_expect_sync_counters(1, 0, counts, "after a pair with a job error");
  regs_clear_counter(1, 0, RegsCntSyncJobError, "after a clear");
  regs_wait_ticks(3.0);

  // Receipt time-out: the grandmaster stops right after a Follow_Up, and a
  // Sync of our own waits for a Follow_Up that never comes
  apb_write(1, RegsSyncTimeout, 32'd2);
  reg_read(1, RegsServoStatus, status);
  locked_before = status[0];
  for (int c = 0; c < 2; c++) apb_write(c, RegIrqStatus, RegsIrqServoMask);
  regs_wait_slave_follow_up("before the grandmaster stops");
  regs_set_grandmaster(0, 1'b0);
  regs_inject_sync(link0, MsgSync, 16'h4500, 0);
  regs_wait_ticks(8.0);
  counts = '{0, 1, 1, 0, 0};
  regs_expect_sync_counters(1, 0, counts, "after the grandmaster stopped");
  reg_expect(1, RegsServoStatus, RegsStatusHoldover | RegsStatusSlaveValid,
             "SERVO_STATUS after a receipt time-out");
  regs_expect_irq_servo(1, {2'b11, locked_before}, "after a receipt time-out");
  irq_check_level(1, "after a receipt time-out");
  tb_check(irq[1] === 1'b1, "core 1: irq_o low with SYNC_TIMEOUT set and enabled");
  reg_expect(0, RegsServoStatus, RegsStatusHoldover, "SERVO_STATUS after grandmaster mode was left");
  regs_expect_irq_servo(0, 3'b010, "after grandmaster mode was left");
  apb_write(1, RegIrqStatus, 32'd1 << RegsIrqSyncTimeout);
  regs_expect_irq_servo(1, {2'b01, locked_before}, "after SYNC_TIMEOUT was cleared");
  irq_check_level(1, "after SYNC_TIMEOUT was cleared");
  regs_clear_counter(1, 0, RegsCntSyncFuTimeout, "after a clear");
  regs_clear_counter(1, 0, RegsCntSyncReceiptTimeout, "after a clear");
  regs_wait_ticks(4.0);
  regs_expect_sync_counters(1, 0, zeros, "in a lasting receipt time-out");
  reg_expect(1, RegsServoSteps, 32'd0, "SERVO_STEPS after host steps below STEP_THRESH");
  reg_expect(1, RegsServoStale, 32'd0, "SERVO_STALE");

  // SYNC_EGRESS_TIMEOUT: the grandmaster sends every four ticks with an
  // egress time-out of two, and a stalled stream holds one Sync at its head
  // past the time-out. Peer delay on that link is put off to 8 s first, so
  // that no Pdelay_Req gets ahead of the Sync.
  apb_write(0, port_addr(last, PortCtrl), port_ctrl_value(RoleMaster, port_speed[0][last], 3));
  apb_write(1, port_addr(last, PortCtrl), port_ctrl_value(RoleMaster, port_speed[1][last], 3));
  regs_wait_ticks(3.0);
  apb_write(0, RegSyncCtrl, {24'd0, 8'(-14)});
  apb_write(0, RegPdCtrl, {16'd0, 8'd2, 4'd2, 4'd8});
  regs_set_grandmaster(0, 1'b1);
  regs_hold_sync(last, 1'b0, "at the head of its stream");
  regs_clear_counter(0, last, RegsCntSyncEgressTimeout, "after a clear");
  regs_wait_ticks(2.0);
  reg_expect(0, regs_counter_addr(last, RegsCntSyncEgressTimeout), 32'd0,
             "SYNC_EGRESS_TIMEOUT once the stream runs again");
endtask

// Holds core 0's stream on a port past the egress time-out of the next
// grandmaster Sync, with Syncs every four ticks and a time-out of two. The
// Sync's exchange must be abandoned and counted once. The Sync is either the
// first frame of the held stream or waits at the frame builder behind one.
task automatic regs_hold_sync(input int last, input bit queued, input string where);
  int unsigned counts[5];
  int index;
  int taken;
  longint end_cycle;
  logic [15:0] stuck_seq;
  bit stuck_found;
  bit follow_up_sent;
  index = tx_frames[0][last].size();
  regs_wait_frame(0, last, 1'b0, MsgFollowUp, 1'b0, index, now_fs() + 10 * regs_tick_fs, end_cycle);
  tb_check(end_cycle >= 0, $sformatf("core 0 port %0d sent no Follow_Up in grandmaster mode", last));

  // The next Sync is asked for four ticks after the one just followed up,
  // and its time-out falls two ticks later, before the Sync after it
  taken = msg_log[0][last].size();
  msg_stall[0][last] = 1'b1;
  regs_wait_ticks(6.5);
  msg_stall[0][last] = 1'b0;
  regs_wait_ticks(1.0);
  counts = '{0, 0, 0, 1, 0};
  regs_expect_sync_counters(0, last, counts, {"after a Sync held ", where});
  tb_check(msg_log[0][last].size() > taken && msg_log[0][last][taken].ptp != null &&
           (msg_log[0][last][taken].ptp.msg_type == MsgSync) != queued, $sformatf(
           "core 0 port %0d: the held stream did not hold the Sync %s", last, where));

  // Its exchange was abandoned, so no Follow_Up carries its sequenceId
  stuck_found = 1'b0;
  follow_up_sent = 1'b0;
  for (int i = index; i < tx_frames[0][last].size(); i++) begin
    ts_frame frame;
    frame = tx_frames[0][last][i];
    if (frame.ptp == null) continue;
    if (!stuck_found && frame.ptp.msg_type == MsgSync) begin
      stuck_found = 1'b1;
      stuck_seq = frame.ptp.seq_id;
    end else if (stuck_found && frame.ptp.msg_type == MsgFollowUp && frame.ptp.seq_id == stuck_seq) begin
      follow_up_sent = 1'b1;
    end
  end
  tb_check(stuck_found && !follow_up_sent, $sformatf(
           "core 0 port %0d: the Sync held %s past its time-out %s", last, where,
           stuck_found ? "was still followed up" : "never reached the wire"));
endtask

// A grandmaster Sync that waits at the frame builder behind a held peer
// delay frame. Its time-out runs from the request, not from the builder.
task automatic regs_sync_egress_queued_test();
  int last;
  last = NumPorts - 1;
  for (int c = 0; c < 2; c++) ptp_check_on[c] = 1'b0;
  for (int p = 0; p < NumPorts; p++) begin
    void'(link_connect(0, p, 1, p, longint'($urandom_range(150, 400)) * FsPerNs,
                       longint'($urandom_range(150, 400)) * FsPerNs));
  end
  harness_start();
  regs_tick_fs = pdelay_interval_fs(RegsServoLog);
  for (int c = 0; c < 2; c++) begin
    configure_core(c);
    for (int p = 0; p < NumPorts; p++) configure_port(c, p, RoleMaster, RegsServoLog);
  end
  irq_wait_capable(0, last, 1'b1, 400.0);

  // ALLOWED_LOST of 15 keeps the port asCapable through the hold
  apb_write(0, RegSyncCtrl, {24'd0, 8'(-14)});
  apb_write(0, RegPdCtrl, {16'd0, 8'd2, 4'd15, 4'd8});
  regs_set_grandmaster(0, 1'b1);
  regs_hold_sync(last, 1'b1, "behind a peer delay frame");
endtask
