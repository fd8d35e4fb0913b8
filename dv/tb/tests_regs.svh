// Register map tests, included in tb_top

typedef enum int unsigned {
  RegsRw,
  RegsRo,
  RegsW1c,
  RegsWo,
  RegsCounter,
  RegsSeqGen,
  RegsList,
  RegsListRo
} regs_kind_e;

// One word of the map. mask holds the bits the document defines (the
// writable ones for RW, W1C and list words). follows_hw marks a read-only
// word whose value the hardware changes.
typedef struct {
  logic [15:0] addr;
  string name;
  regs_kind_e kind;
  logic [31:0] reset_value;
  logic [31:0] mask;
  bit has_reset;
  bit follows_hw;
} regs_reg_t;

localparam logic [15:0] RegsWinFrerGen = 16'h2000;
localparam logic [15:0] RegsWinFrerRcv = 16'h3000;
localparam logic [15:0] RegsWinCam = 16'h4000;
localparam logic [15:0] RegsWinFilter = 16'h5000;
localparam logic [15:0] RegsWinStreamGate = 16'h6000;
localparam logic [15:0] RegsAdminList = 16'h8000;
localparam logic [15:0] RegsOperList = 16'hA000;
localparam int unsigned RegsListEntries = 1024;
localparam int unsigned RegsSeqGens = 64;
localparam int unsigned RegsRecoveries = 64;
localparam int unsigned RegsStreams = 128;
localparam int unsigned RegsGates = 16;
localparam int unsigned RegsGateEntries = 16;
localparam int unsigned RegsWindowWaitLimit = 64;
localparam int unsigned RegsPrintLimit = 8;
localparam logic [47:0] RegsStreamDa = 48'h02_11_22_33_44_55;

regs_reg_t regs_map[$];
int regs_index[int unsigned];
int unsigned regs_fail_count[string];
int unsigned regs_window_waits_max;
int unsigned regs_accesses;
bit regs_monitor;

// Failures

function automatic void regs_fail(input string rule, input string message);
  if (!regs_fail_count.exists(rule)) regs_fail_count[rule] = 0;
  regs_fail_count[rule]++;
  tb_error_count++;
  if (regs_fail_count[rule] <= RegsPrintLimit) $error("cycle %0d: %s [%s]", cycle, message, rule);
endfunction

function automatic void regs_summary();
  foreach (regs_fail_count[rule])
  $display("regs: %0d failures of rule: %s", regs_fail_count[rule], rule);
  $display("regs: %0d accesses, longest window wait %0d cycles", regs_accesses,
           regs_window_waits_max);
endfunction

// Map, from the interface description and the register windows of the
// classifier and FRER units

function automatic void regs_add(input logic [15:0] addr, input string name, input regs_kind_e kind,
                                 input logic [31:0] reset_value, input logic [31:0] mask,
                                 input bit has_reset = 1'b1, input bit follows_hw = 1'b0);
  regs_reg_t entry;
  if (regs_index.exists(addr)) $fatal(1, "register map: 0x%04h listed twice (%s)", addr, name);
  entry = '{
      addr: addr,
      name: name,
      kind: kind,
      reset_value: reset_value,
      mask: mask,
      has_reset: has_reset,
      follows_hw: follows_hw
  };
  regs_index[addr] = regs_map.size();
  regs_map.push_back(entry);
endfunction

function automatic void regs_counter(input logic [15:0] addr, input string name);
  regs_add(addr, name, RegsCounter, 32'd0, 32'hFFFF_FFFF);
endfunction

function automatic void regs_build_pages();
  string names[$];
  regs_add(16'h0000, "ID", RegsRo, 32'h4F4D_5054, 32'hFFFF_FFFF);
  regs_add(16'h0004, "VERSION", RegsRo, 32'h0001_0000, 32'hFFFF_FFFF);
  regs_add(16'h0008, "PORT_CTRL", RegsRw, 32'h2, 32'h3);
  regs_add(16'h0010, "IRQ_STATUS", RegsW1c, 32'h0, 32'h7F, 1'b1, 1'b1);
  regs_add(16'h0014, "IRQ_ENABLE", RegsRw, 32'h0, 32'h7F);

  // Egress queues
  regs_add(16'h0100, "EQ_CTRL", RegsRw, 32'h0000_0801, 32'h00FF_FF01);
  for (int unsigned c = 0; c < NumClasses; c++) begin
    regs_add(16'h0120 + 16'(4 * c), $sformatf("Q_PART[%0d]", c), RegsRw, {16'd512, 16'(512 * c)},
             32'h1FFF_0FFF);
    regs_add(16'h0140 + 16'(4 * c), $sformatf("Q_MAX_SDU[%0d]", c), RegsRw, 32'd1524, 32'h7FF);
    regs_counter(16'h0180 + 16'(4 * c), $sformatf("DROP_SDU[%0d]", c));
    regs_counter(16'h01A0 + 16'(4 * c), $sformatf("DROP_ROOM[%0d]", c));
    regs_counter(16'h01C0 + 16'(4 * c), $sformatf("DROP_ERROR[%0d]", c));
    regs_counter(16'h0340 + 16'(4 * c), $sformatf("TX_OVERRUN[%0d]", c));
  end
  regs_counter(16'h01E0, "CT_ERROR");

  // Selection and MAC merge
  regs_add(16'h0200, "SEL_CTRL", RegsRw, 32'h0, 32'hFF);
  regs_counter(16'h0210, "ABANDON");
  regs_add(16'h0300, "MM_CTRL", RegsRw, 32'h000A_0000, 32'h00FF_0303);
  regs_add(16'h0304, "MM_STATUS", RegsRo, 32'h1, 32'h17, 1'b1, 1'b1);
  regs_add(16'h0308, "HOLD_ADVANCE", RegsRo, 32'h0, 32'hFFFF, 1'b0, 1'b1);
  regs_add(16'h030C, "RELEASE_ADVANCE", RegsRo, 32'h0, 32'hFFFF, 1'b0, 1'b1);
  names = '{"TX_EXPRESS", "TX_PREEMPT", "FRAG_COUNT_TX", "HOLD_COUNT", "UNDERRUN", "VERIFY_SENT"};
  foreach (names[i]) regs_counter(16'h0320 + 16'(4 * i), names[i]);

  // Gate list engine
  regs_add(16'h0400, "GCL_CTRL", RegsRw, 32'h0000_FF00, 32'h0000_FF01);
  regs_add(16'h0404, "GCL_CONFIG_CHANGE", RegsWo, 32'h0, 32'h1);
  regs_add(16'h0408, "ADMIN_LIST_LEN", RegsRw, 32'h0, 32'h3FF);
  regs_add(16'h040C, "ADMIN_CYCLE_TIME", RegsRw, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h0410, "ADMIN_CYCLE_EXT", RegsRw, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h0414, "ADMIN_BASE_NS", RegsRw, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h0418, "ADMIN_BASE_SEC_LO", RegsRw, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h041C, "ADMIN_BASE_SEC_HI", RegsRw, 32'h0, 32'hFFFF);
  regs_add(16'h0420, "EGRESS_LATENCY", RegsRw, 32'h0, 32'h7FF);
  regs_add(16'h0424, "STEP_THRESHOLD", RegsRw, 32'd1000, 32'hFFFF_FFFF);
  for (int unsigned k = 0; k < 16; k++) begin
    regs_add(16'h0440 + 16'(4 * k), $sformatf("ADMIN_SUB_LEN[%0d]", k), RegsRw, 32'h0, 32'h3F);
    regs_add(16'h04C0 + 16'(4 * k), $sformatf("OPER_SUB_LEN[%0d]", k), RegsRo, 32'h0, 32'h3F);
  end
  regs_add(16'h0480, "GCL_STATUS", RegsRo, 32'h0000_FF00, 32'h0000_FF07, 1'b1, 1'b1);
  regs_add(16'h0484, "OPER_LIST_LEN", RegsRo, 32'h0, 32'h3FF);
  regs_add(16'h0488, "OPER_CYCLE_TIME", RegsRo, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h048C, "OPER_CYCLE_EXT", RegsRo, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h0490, "OPER_BASE_NS", RegsRo, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h0494, "OPER_BASE_SEC_LO", RegsRo, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h0498, "OPER_BASE_SEC_HI", RegsRo, 32'h0, 32'hFFFF);
  regs_add(16'h049C, "CCT_NS", RegsRo, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h04A0, "CCT_SEC_LO", RegsRo, 32'h0, 32'hFFFF_FFFF);
  regs_add(16'h04A4, "CCT_SEC_HI", RegsRo, 32'h0, 32'hFFFF);
  regs_add(16'h04A8, "TICK_GRANULARITY", RegsRo, 32'd10, 32'hFFFF_FFFF);
  regs_counter(16'h04B0, "CONFIG_CHANGE_ERROR");

  // Receive
  names = '{
      "RX_EXPRESS",
      "RX_PREEMPT",
      "FRAG_COUNT_RX",
      "ASSEMBLY_OK",
      "ASSEMBLY_ERROR",
      "SMD_ERROR",
      "FCS_ERROR",
      "MCRC_ERROR",
      "SHORT_FRAGMENT",
      "OVERSIZE",
      "CODE_ERROR",
      "BAD_PREAMBLE"
  };
  foreach (names[i]) regs_counter(16'h0500 + 16'(4 * i), names[i]);
  regs_add(16'h0600, "ING_CTRL", RegsRw, 32'h0000_0801, 32'h0000_FF01);
  names = '{
      "ING_DROP_EXPRESS",
      "ING_DROP_PREEMPT",
      "ING_TO_FABRIC_EXPRESS",
      "ING_TO_FABRIC_PREEMPT"
  };
  foreach (names[i]) regs_counter(16'h0610 + 16'(4 * i), names[i]);
endfunction

function automatic void regs_build_windows();
  string names[$];
  logic [15:0] base;

  // FRER generation
  for (int unsigned f = 0; f < RegsSeqGens; f++)
  regs_add(RegsWinFrerGen + 16'(4 * f), $sformatf("SEQ_GEN[%0d]", f), RegsSeqGen, 32'h0, 32'hFFFF);

  // FRER recovery
  names = '{"PASSED", "DISCARDED", "OUT_OF_ORDER", "ROGUE", "LOST", "TAGLESS", "RESETS"};
  for (int unsigned f = 0; f < RegsRecoveries; f++) begin
    base = RegsWinFrerRcv + 16'(16 * f);
    regs_add(base, $sformatf("RCV_CTRL[%0d]", f), RegsRw, 32'h20, 32'hFFFF_013F);
    regs_add(base + 4, $sformatf("RCV_RESET[%0d]", f), RegsWo, 32'h0, 32'h1);
    regs_add(base + 8, $sformatf("RCV_STATE[%0d]", f), RegsRo, 32'h8000_FFFF, 32'h8000_FFFF, 1'b1,
             1'b1);
    regs_add(base + 12, $sformatf("RCV_HISTORY[%0d]", f), RegsRo, 32'h0, 32'hFFFF_FFFF, 1'b1, 1'b1);
    foreach (names[i])
    regs_counter(RegsWinFrerRcv + 16'h0800 + 16'(32 * f + 4 * i), $sformatf("%s[%0d]", names[i], f
                 ));
  end

  // Stream identification
  for (int unsigned i = 0; i < RegsStreams; i++) begin
    base = RegsWinCam + 16'(16 * i);
    regs_add(base, $sformatf("CAM_DA_HI[%0d]", i), RegsRw, 32'h0, 32'hFFFF_FFFF);
    regs_add(base + 4, $sformatf("CAM_DA_LO[%0d]", i), RegsRw, 32'h0, 32'hFFFF);
    regs_add(base + 8, $sformatf("CAM_VLAN[%0d]", i), RegsRw, 32'h0, 32'h8000_1FFF);
  end

  // Stream filters, status and counters
  names = '{"STREAM_MATCHING", "STREAM_PASSING", "STREAM_NOT_PASSING", "STREAM_SDU_DISCARD"};
  for (int unsigned h = 0; h < RegsStreams; h++) begin
    regs_add(RegsWinFilter + 16'h0200 + 16'(4 * h), $sformatf("STREAM_FILTER[%0d]", h), RegsRw,
             32'h0, 32'h7F1F_1FFF);
    regs_add(RegsWinFilter + 16'h0400 + 16'(4 * h), $sformatf("STREAM_STATUS[%0d]", h), RegsW1c,
             32'h0, 32'h1, 1'b1, 1'b1);
    foreach (names[i])
    regs_counter(RegsWinFilter + 16'h0800 + 16'(16 * h + 4 * i), $sformatf("%s[%0d]", names[i], h));
  end

  // Stream gates
  for (int unsigned g = 0; g < RegsGates; g++) begin
    base = RegsWinStreamGate + 16'(16'h80 * g);
    regs_add(base + 16'h00, $sformatf("SG_CTRL[%0d]", g), RegsRw, 32'h2, 32'h1F3);
    regs_add(base + 16'h04, $sformatf("SG_CONFIG_CHANGE[%0d]", g), RegsWo, 32'h0, 32'h1);
    regs_add(base + 16'h08, $sformatf("SG_ADMIN_LIST_LEN[%0d]", g), RegsRw, 32'h0, 32'h1F);
    regs_add(base + 16'h0C, $sformatf("SG_ADMIN_CYCLE_TIME[%0d]", g), RegsRw, 32'h0, 32'hFFFF_FFFF);
    regs_add(base + 16'h10, $sformatf("SG_ADMIN_CYCLE_EXT[%0d]", g), RegsRw, 32'h0, 32'hFFFF_FFFF);
    regs_add(base + 16'h14, $sformatf("SG_ADMIN_BASE_NS[%0d]", g), RegsRw, 32'h0, 32'hFFFF_FFFF);
    regs_add(base + 16'h18, $sformatf("SG_ADMIN_BASE_SEC_LO[%0d]", g), RegsRw, 32'h0,
             32'hFFFF_FFFF);
    regs_add(base + 16'h1C, $sformatf("SG_ADMIN_BASE_SEC_HI[%0d]", g), RegsRw, 32'h0, 32'hFFFF);
    regs_add(base + 16'h20, $sformatf("SG_STATUS[%0d]", g), RegsRo, 32'h2, 32'h1F3, 1'b1, 1'b1);
    names = '{
        "SG_OPER_LIST_LEN",
        "SG_OPER_CYCLE_TIME",
        "SG_OPER_CYCLE_EXT",
        "SG_OPER_BASE_NS",
        "SG_OPER_BASE_SEC_LO",
        "SG_OPER_BASE_SEC_HI",
        "SG_CCT_NS",
        "SG_CCT_SEC_LO",
        "SG_CCT_SEC_HI"
    };
    foreach (names[i])
    regs_add(base + 16'h24 + 16'(4 * i), $sformatf("%s[%0d]", names[i], g), RegsRo, 32'h0,
             32'hFFFF_FFFF);
    regs_counter(base + 16'h48, $sformatf("SG_CONFIG_CHANGE_ERROR[%0d]", g));
    for (int unsigned j = 0; j < RegsGateEntries; j++) begin
      base = RegsWinStreamGate + 16'h0800 + 16'(16'h80 * g + 8 * j);
      regs_add(base, $sformatf("SG_ADMIN_ENTRY[%0d][%0d].STATE", g, j), RegsList, 32'h0, 32'hF1,
               1'b0);
      regs_add(base + 4, $sformatf("SG_ADMIN_ENTRY[%0d][%0d].INTERVAL", g, j), RegsList, 32'h0,
               32'hFFFF_FFFF, 1'b0);
      base = RegsWinStreamGate + 16'h1000 + 16'(16'h80 * g + 8 * j);
      regs_add(base, $sformatf("SG_OPER_ENTRY[%0d][%0d].STATE", g, j), RegsListRo, 32'h0, 32'hF1,
               1'b0);
      regs_add(base + 4, $sformatf("SG_OPER_ENTRY[%0d][%0d].INTERVAL", g, j), RegsListRo, 32'h0,
               32'hFFFF_FFFF, 1'b0);
    end
  end
endfunction

function automatic void regs_build_map();
  if (regs_map.size() != 0) return;
  regs_build_pages();
  regs_build_windows();
  $display("register map: %0d words besides the list banks", regs_map.size());
endfunction

function automatic bit regs_in_list_bank(input logic [15:0] addr);
  return addr >= RegsAdminList && addr < 16'hC000;
endfunction

function automatic bit regs_decoded(input logic [15:0] addr);
  return regs_index.exists({addr[15:2], 2'b00}) || regs_in_list_bank(addr);
endfunction

function automatic logic [31:0] regs_list_mask(input logic [15:0] addr);
  return addr[2] ? 32'hFFFF_FFFF : 32'hFF0F_FF03;
endfunction

function automatic string regs_name(input logic [15:0] addr);
  logic [15:0] word;
  word = {addr[15:2], 2'b00};
  if (regs_index.exists(word)) return regs_map[regs_index[word]].name;
  if (regs_in_list_bank(word)) begin
    return $sformatf(
        "%s[%0d].%s",
        word < RegsOperList ? "ADMIN_LIST" : "OPER_LIST",
        (word - (word < RegsOperList ? RegsAdminList : RegsOperList)) / 8,
        word[2] ? "INTERVAL" : "OP"
    );
  end
  return "undecoded";
endfunction

// APB access with random PSTRB on writes and a count of wait states. A
// register of the pages takes exactly two; a window word is bounded.
task automatic regs_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output logic slverr);
  int unsigned waited;
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  @(posedge clk);
  apb_req <= '{
      psel: 1'b1,
      penable: 1'b0,
      pwrite: write,
      paddr: addr,
      pwdata: write ? wdata : 32'($urandom),
      pstrb: write ? 4'($urandom) : 4'h0,
      pprot: 3'd0
  };
  @(posedge clk);
  apb_req.penable <= 1'b1;
  waited = 0;
  forever begin
    @(posedge clk);
    if (apb_rsp.pready) break;
    waited++;
    if (waited > ApbTimeoutCycles) $fatal(1, "APB access to 0x%04h got no PREADY", addr);
  end
  rdata  = apb_rsp.prdata;
  slverr = apb_rsp.pslverr;
  apb_req <= '0;
  apb_busy = 1'b0;
  regs_accesses++;

  if (addr < RegsWinFrerGen && regs_decoded(addr)) begin
    if (waited != 2)
      regs_fail("Access: a register access completes with exactly two wait states", $sformatf(
                "%s %s (0x%04h) took %0d wait states",
                write ? "write to" : "read of",
                regs_name(
                    addr
                ),
                addr,
                waited
                ));
  end else if (!regs_in_list_bank(addr)) begin
    if (waited > regs_window_waits_max) regs_window_waits_max = waited;
    if (waited > RegsWindowWaitLimit)
      regs_fail("Register windows: a table access answers within a bounded time", $sformatf(
                "%s 0x%04h took %0d wait states", write ? "write to" : "read of", addr, waited));
  end
endtask

// Read that must answer without PSLVERR
task automatic regs_rd(input logic [15:0] addr, output logic [31:0] data);
  logic slverr;
  regs_access(1'b0, addr, 32'd0, data, slverr);
  if (slverr)
    regs_fail("Map: a decoded register answers without PSLVERR", $sformatf(
              "read of %s (0x%04h) answered PSLVERR", regs_name(addr), addr));
endtask

task automatic regs_wr(input logic [15:0] addr, input logic [31:0] data);
  logic [31:0] unused;
  logic slverr;
  regs_access(1'b1, addr, data, unused, slverr);
  if (slverr)
    regs_fail("Map: a decoded register answers without PSLVERR", $sformatf(
              "write of 0x%08h to %s (0x%04h) answered PSLVERR", data, regs_name(addr), addr));
endtask

task automatic regs_expect(input logic [15:0] addr, input logic [31:0] written,
                           input logic [31:0] expected, input logic [31:0] compare_mask,
                           input string rule);
  logic [31:0] value;
  regs_rd(addr, value);
  if ((value & compare_mask) !== (expected & compare_mask))
    regs_fail(rule, $sformatf(
              "%s (0x%04h): wrote 0x%08h, read 0x%08h, expected 0x%08h (bits 0x%08h)",
              regs_name(
                  addr
              ),
              addr,
              written,
              value,
              expected,
              compare_mask
              ));
endtask

// Reset value, or for a word without one its unused bits
task automatic regs_check_reset(input regs_reg_t entry, input string when);
  if (entry.has_reset)
    regs_expect(entry.addr, 32'hx, entry.reset_value, 32'hFFFF_FFFF, {"Reset value ", when});
  else regs_expect(entry.addr, 32'hx, 32'h0, ~entry.mask, "Unused bits read as zero");
endtask

// Ports while the block is in reset, and in the two cycles after rst_n rises

int unsigned regs_edges_high;

always @(posedge clk) regs_edges_high = rst_n ? regs_edges_high + 1 : 0;

function automatic void regs_check_reset_ports();
  string rule;
  rule = "Reset: no transfer and reset values until two edges after rst_n rises";
  if (apb_rsp.pready !== 1'b0) regs_fail(rule, "PREADY high in reset");
  if (fab_rsp.ready !== 1'b0 || fab_rsp.room !== '0)
    regs_fail(rule, $sformatf("fabric ready %b room 0x%02h in reset", fab_rsp.ready, fab_rsp.room));
  if (fab_rx_req.valid !== 1'b0) regs_fail(rule, "fabric receive valid high in reset");
  if (xgmii_tx !== XgmiiIdleWord)
    regs_fail(rule, $sformatf("xgmii_tx_o 0x%09h in reset", xgmii_tx));
  if (tx_gate_state !== 8'hFF)
    regs_fail(rule, $sformatf("tx_gate_state_o 0x%02h in reset", tx_gate_state));
  if (irq !== 1'b0) regs_fail(rule, "irq_o high in reset");
endfunction

// Sampled just after the falling edge, where the tests move rst_n. The
// negative edge at time zero is the clock's first value, not a cycle.
always @(negedge clk) begin
  #0.1;
  if (regs_monitor && $realtime > 1 && (!rst_n || regs_edges_high < 2)) regs_check_reset_ports();
end

initial begin
  string name;
  if ($value$plusargs("TEST=%s", name)) regs_monitor = name.substr(0, 4) == "regs_";
end

// Undecoded words: PSLVERR for a read and a write
task automatic regs_check_undecoded(input logic [15:0] addr);
  logic [31:0] value;
  logic slverr;
  logic [31:0] data;
  regs_access(1'b0, addr, 32'd0, value, slverr);
  if (slverr !== 1'b1)
    regs_fail("Access: an address that decodes to nothing answers PSLVERR", $sformatf(
              "read of undecoded 0x%04h answered without PSLVERR (read 0x%08h)", addr, value));
  data = $urandom;
  regs_access(1'b1, addr, data, value, slverr);
  if (slverr !== 1'b1)
    regs_fail("Access: an address that decodes to nothing answers PSLVERR", $sformatf(
              "write of 0x%08h to undecoded 0x%04h answered without PSLVERR", data, addr));
endtask

// Entries of a list bank sampled by the tests: the ends of the main list and
// of every sub-list, and random ones
function automatic void regs_list_sample(output int unsigned entries[$], input int unsigned extra);
  entries = '{0, 1, 510, 511};
  for (int unsigned k = 0; k < 16; k++) begin
    entries.push_back(512 + 32 * k);
    entries.push_back(512 + 32 * k + 31);
  end
  repeat (extra) entries.push_back($urandom_range(RegsListEntries - 1));
endfunction

// Tests

// Every word after reset, the list banks sampled, and every undecoded word
task automatic test_regs_reset_values();
  int unsigned entries[$];
  int unsigned undecoded;
  logic [31:0] value;
  regs_build_map();
  foreach (regs_map[i]) regs_check_reset(regs_map[i], "after reset");

  regs_list_sample(entries, 64);
  foreach (entries[i]) begin
    for (int unsigned w = 0; w < 2; w++) begin
      regs_expect(RegsAdminList + 16'(8 * entries[i] + 4 * w), 32'hx, 32'h0, ~regs_list_mask(
                  16'(4 * w)), "Unused bits read as zero");
      regs_expect(RegsOperList + 16'(8 * entries[i] + 4 * w), 32'hx, 32'h0, ~regs_list_mask(
                  16'(4 * w)), "Unused bits read as zero");
    end
  end
  if (irq !== 1'b0)
    regs_fail("irq_o is the OR of the enabled status bits", "irq_o high after reset");

  // Full sweep of the 64 KB space
  undecoded = 0;
  for (int unsigned a = 0; a < 65536; a += 4) begin
    if (!regs_decoded(16'(a))) begin
      regs_check_undecoded(16'(a));
      undecoded++;
    end
  end
  $display("regs: %0d undecoded words swept, each read and written", undecoded);

  // Nothing decoded was hit by the writes of the sweep
  foreach (regs_map[i]) regs_check_reset(regs_map[i], "after writes to every undecoded word");
  regs_summary();
endtask

// Partitions are written only while EQ_CTRL.ENABLE is low
function automatic bit regs_is_partition(input regs_reg_t entry);
  return entry.name.substr(0, 5) == "Q_PART";
endfunction

// Random, ones, zeros and alternating patterns through a word's mask
task automatic regs_patterns(input regs_reg_t entry);
  logic [31:0] patterns[$];
  patterns = '{
      32'hFFFF_FFFF,
      32'h0000_0000,
      32'hAAAA_AAAA,
      32'h5555_5555,
      32'($urandom),
      32'($urandom)
  };
  foreach (patterns[p]) begin
    regs_wr(entry.addr, patterns[p]);
    regs_expect(entry.addr, patterns[p], patterns[p] & entry.mask, 32'hFFFF_FFFF,
                "RW: written value read back through the field mask");
  end
endtask

// Unique values into every RW word of a range, then read back, so that two
// words sharing storage are found
task automatic regs_unique_fill(input logic [15:0] low, input logic [15:0] high);
  logic [31:0] written[int unsigned];
  int unsigned order[$];
  foreach (regs_map[i]) begin
    if (regs_map[i].addr >= low && regs_map[i].addr < high &&
        (regs_map[i].kind == RegsRw || regs_map[i].kind == RegsList)) begin
      written[i] = $urandom;
      if (regs_map[i].name == "EQ_CTRL") written[i][0] = 1'b0;
      regs_wr(regs_map[i].addr, written[i]);
    end
  end
  foreach (written[i])
    regs_expect(regs_map[i].addr, written[i], written[i] & regs_map[i].mask, 32'hFFFF_FFFF,
                "RW: each word holds its own value");

  // Restored last to first, so partitions go back before ENABLE rises
  foreach (written[i]) order.push_front(i);
  foreach (order[n])
    if (regs_map[order[n]].kind == RegsRw)
      regs_wr(regs_map[order[n]].addr, regs_map[order[n]].reset_value);
endtask

// Express frame from the link partner, with an R-tag when seq is not negative
function automatic void regs_rx_frame(input logic [47:0] da, input int seq, input int unsigned len);
  byte unsigned data[$];
  rx_mpacket_t packet;
  for (int i = 5; i >= 0; i--) data.push_back(da[8*i+:8]);
  for (int i = 5; i >= 0; i--) data.push_back(8'(48'h02_00_00_00_00_BB >> (8 * i)));
  data.push_back(8'h88);
  data.push_back(8'hB5);
  while (data.size() < len - 4) data.push_back(byte'($urandom));
  if (seq >= 0) omp_rx_ref_pkg::insert_rtag(data, 16'(seq));
  packet = omp_rx_ref_pkg::express_mpacket(data, "register test frame");
  u_rx_source.queue.push_back(packet);
endfunction

// Fabric frame that gets an R-tag from sequence generation function func
int unsigned regs_gen_seq[RegsSeqGens];

function automatic tb_frame regs_gen_frame(input int unsigned func, input int unsigned len,
                                           input int tc = -1);
  tb_frame frame;
  frame = make_frame(tc < 0 ? $urandom_range(NumClasses - 1) : tc, len);
  frame.seq_gen_valid = 1'b1;
  frame.seq_gen_idx = func;
  frame.wire_data = frame.data;
  omp_rx_ref_pkg::insert_rtag(frame.wire_data, 16'(regs_gen_seq[func]));
  regs_gen_seq[func] = (regs_gen_seq[func] + 1) % 65536;
  return frame;
endfunction

// Until a config change has taken effect: the operational length is the
// admin one and the status bits are clear
task automatic regs_wait_change(input logic [15:0] status_addr, input logic [31:0] bits,
                                input logic [15:0] length_addr, input logic [31:0] length,
                                input string what);
  logic [31:0] status;
  logic [31:0] value;
  for (int unsigned n = 0; n < 200; n++) begin
    regs_rd(status_addr, status);
    regs_rd(length_addr, value);
    if ((status & bits) == 0 && value == length) return;
    wait_cycles(200);
  end
  regs_fail("Config change: admin values become operational at CCT", $sformatf(
            "%s: status 0x%08h and operational length %0d after 40,000 cycles, expected length %0d",
            what,
            status,
            value,
            length
            ));
endtask

task automatic regs_irq_expect(input logic [31:0] status, input string when);
  logic [31:0] enable;
  regs_expect(16'h0010, 32'hx, status, 32'hFFFF_FFFF, {"IRQ_STATUS: set by its event, W1C ", when});
  regs_rd(16'h0014, enable);
  wait_cycles(2);
  if (irq !== |(status & enable))
    regs_fail("irq_o is the OR of the enabled status bits", $sformatf(
              "irq_o %b with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h %s", irq, status, enable, when
              ));
endtask

// Fields, read-only words, W1C bits, write-only words and counters
task automatic test_regs_read_write();
  int unsigned entries[$];
  logic [31:0] previous;
  logic [31:0] value;
  logic [31:0] data;
  logic [15:0] addr;
  int unsigned gate;
  int unsigned func;
  int unsigned handle;
  int unsigned first_frame;
  logic [31:0] admin_list[int unsigned];
  logic [31:0] gate_list[2*RegsGateEntries];
  regs_build_map();

  // PADDR[1:0] are ignored
  for (int unsigned n = 0; n < 24; n++) begin
    regs_reg_t entry;
    do
    entry = regs_map[$urandom_range(regs_map.size()-1)];
    while (entry.kind != RegsRw || regs_is_partition(
        entry
    ));
    data = $urandom;
    regs_access(1'b1, entry.addr | 16'($urandom_range(3)), data, value, previous[0]);
    regs_expect(entry.addr | 16'($urandom_range(3, 1)), data, data & entry.mask, 32'hFFFF_FFFF,
                "Access: PADDR[1:0] are ignored");
    regs_wr(entry.addr, entry.reset_value);
  end

  // RW fields, each word on its own, then restored
  foreach (regs_map[i]) begin
    if (regs_map[i].kind == RegsRw) begin
      if (regs_is_partition(regs_map[i])) regs_wr(16'h0100, 32'h0000_0800);
      regs_patterns(regs_map[i]);
      regs_wr(regs_map[i].addr, regs_map[i].reset_value);
      if (regs_is_partition(regs_map[i])) regs_wr(16'h0100, 32'h0000_0801);
    end
  end
  regs_unique_fill(16'h0000, RegsWinFrerGen);
  regs_unique_fill(RegsWinFrerRcv, RegsWinCam);
  regs_unique_fill(RegsWinCam, RegsWinFilter);
  regs_unique_fill(RegsWinFilter, RegsWinStreamGate);
  regs_unique_fill(RegsWinStreamGate, RegsAdminList);
  foreach (regs_map[i]) if (regs_map[i].kind == RegsList) regs_patterns(regs_map[i]);
  regs_list_sample(entries, 48);
  foreach (entries[i]) begin
    for (int unsigned w = 0; w < 2; w++) begin
      addr = RegsAdminList + 16'(8 * entries[i] + 4 * w);
      data = $urandom;
      regs_wr(addr, data);
      regs_expect(addr, data, data & regs_list_mask(addr), 32'hFFFF_FFFF,
                  "RW: written value read back through the field mask");
      admin_list[addr] = data & regs_list_mask(addr);
    end
  end

  // Read-only words ignore writes. The operational lists hold nothing known
  // until a config change, so they are checked after one below.
  foreach (regs_map[i]) begin
    if (regs_map[i].kind == RegsRo) begin
      regs_rd(regs_map[i].addr, previous);
      data = $urandom_range(1) ? 32'hFFFF_FFFF : ~previous;
      regs_wr(regs_map[i].addr, data);
      if (regs_map[i].has_reset && !regs_map[i].follows_hw)
        regs_expect(regs_map[i].addr, data, regs_map[i].reset_value, 32'hFFFF_FFFF,
                    "RO: a write to a read-only word is ignored");
      else
        regs_expect(regs_map[i].addr, data, previous, 32'hFFFF_FFFF,
                    "RO: a write to a read-only word is ignored");
    end
  end

  // Write-only words read as zero, and a write of 0 requests nothing
  foreach (regs_map[i]) begin
    if (regs_map[i].kind == RegsWo) begin
      data = $urandom & 32'hFFFF_FFFE;
      regs_wr(regs_map[i].addr, data);
      regs_expect(regs_map[i].addr, data, 32'h0, 32'hFFFF_FFFF, "WO: reads as zero");
    end
  end
  wait_cycles(200);
  // Verify mPackets went out while MM_CTRL held some patterns
  foreach (regs_map[i]) begin
    if (regs_map[i].kind == RegsCounter && regs_map[i].name != "VERIFY_SENT")
      regs_expect(regs_map[i].addr, 32'hx, 32'h0, 32'hFFFF_FFFF, "Counter: no event, no count");
  end
  regs_wr(16'h0010, 32'h7F);
  regs_irq_expect(32'h0, "after clearing every bit");

  // SequenceRecoveryReset counts RESETS and leaves TakeAny set
  func = $urandom_range(RegsRecoveries - 1);
  for (int unsigned f = 0; f < RegsRecoveries; f++) begin
    regs_wr(RegsWinFrerRcv + 16'(16 * f + 4), 32'h1);
    regs_expect(RegsWinFrerRcv + 16'(16 * f + 4), 32'h1, 32'h0, 32'hFFFF_FFFF, "WO: reads as zero");
  end
  for (int unsigned f = 0; f < RegsRecoveries; f++) begin
    regs_expect(RegsWinFrerRcv + 16'h0800 + 16'(32 * f + 24), 32'hx, 32'h1, 32'hFFFF_FFFF,
                "FRER recovery: RESETS counts a software reset");
    regs_expect(RegsWinFrerRcv + 16'(16 * f + 8), 32'hx, 32'h8000_FFFF, 32'hFFFF_FFFF,
                "FRER recovery: SequenceRecoveryReset sets TakeAny");
  end

  // SEQ_GEN: any write is SequenceGenerationReset
  foreach (regs_map[i]) begin
    if (regs_map[i].kind == RegsSeqGen) begin
      data = $urandom;
      regs_wr(regs_map[i].addr, data);
      regs_expect(regs_map[i].addr, data, 32'h0, 32'hFFFF_FFFF,
                  "SEQ_GEN: a write of any value sets GenSeqNum to 0");
    end
  end
  regs_gen_seq = '{default: 0};
  for (int unsigned n = 0; n < 6; n++) send_frame(regs_gen_frame(n % 3, $urandom_range(300, 60)));
  wait_all_sent(100_000);
  for (int unsigned f = 0; f < 3; f++)
    regs_expect(RegsWinFrerGen + 16'(4 * f), 32'hx, 32'd2, 32'hFFFF_FFFF,
                "SEQ_GEN: the number the next frame gets");
  data = $urandom;
  regs_wr(RegsWinFrerGen + 16'(4 * 1), data);
  regs_expect(RegsWinFrerGen + 16'(4 * 1), data, 32'h0, 32'hFFFF_FFFF,
              "SEQ_GEN: a write of any value sets GenSeqNum to 0");

  // Refused config changes raise CONFIG_ERROR and SG_CONFIG_ERROR and count
  regs_wr(16'h0014, 32'h0);
  regs_wr(16'h0408, 32'h0);
  regs_wr(16'h0404, 32'h1);
  wait_cycles(400);
  regs_expect(16'h0404, 32'h1, 32'h0, 32'hFFFF_FFFF, "WO: reads as zero");
  regs_expect(16'h04B0, 32'hx, 32'h1, 32'hFFFF_FFFF,
              "Config change: an empty main list is refused and counted");
  regs_expect(16'h0480, 32'hx, 32'h0000_FF00, 32'hFFFF_FFFF,
              "Config change: a refused change leaves nothing pending");
  regs_irq_expect(32'h02, "after a refused gate list change");
  // The gate is enabled first: whether a ConfigChange is acted on while
  // GATE_ENABLED is clear is not documented
  gate = $urandom_range(RegsGates - 1);
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate), 32'h3);
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate + 16'h0C), 32'h0);
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate + 16'h14), 32'hFFFF_FFFF);
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate + 16'h04), 32'h1);
  wait_cycles(400);
  regs_expect(RegsWinStreamGate + 16'(16'h80 * gate + 16'h04), 32'h1, 32'h0, 32'hFFFF_FFFF,
              "WO: reads as zero");
  regs_expect(
      RegsWinStreamGate + 16'(16'h80 * gate + 16'h48), 32'hx, 32'h1, 32'hFFFF_FFFF,
      "Stream gate: a change with cycle time 0 and base ns over 10^9 is refused and counted");
  regs_expect(RegsWinStreamGate + 16'(16'h80 * gate + 16'h20), 32'hx, 32'h2, 32'hFFFF_FFFF,
              "Stream gate: a refused change leaves nothing pending");
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate + 16'h14), 32'h0);
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate), 32'h2);
  regs_irq_expect(32'h22, "after a refused stream gate change");

  // W1C: zeros and other bits leave a bit set, a one clears it
  regs_wr(16'h0014, 32'h02);
  regs_irq_expect(32'h22, "with CONFIG_ERROR enabled");
  regs_wr(16'h0010, 32'hFFFF_FF80);
  regs_irq_expect(32'h22, "after writing only unused bits");
  regs_wr(16'h0010, 32'h0000_0000);
  regs_irq_expect(32'h22, "after writing 0");
  regs_wr(16'h0010, 32'h0000_0002);
  regs_irq_expect(32'h20, "after writing 1 to CONFIG_ERROR");
  regs_wr(16'h0014, 32'h7F);
  regs_irq_expect(32'h20, "with every bit enabled");
  regs_wr(16'h0010, 32'h0000_0020);
  regs_irq_expect(32'h00, "after writing 1 to SG_CONFIG_ERROR");

  // A stream with an oversize frame: counters, BLOCKED, STREAM_BLOCKED, recovery state
  handle = $urandom_range(RegsStreams - 1);
  func   = $urandom_range(RegsRecoveries - 1);
  regs_wr(16'h0014, 32'h40);
  regs_wr(RegsWinCam + 16'(16 * handle), RegsStreamDa[47:16]);
  regs_wr(RegsWinCam + 16'(16 * handle + 4), {16'd0, RegsStreamDa[15:0]});
  regs_wr(RegsWinCam + 16'(16 * handle + 8), 32'h8000_0000);
  regs_wr(RegsWinFilter + 16'h0200 + 16'(4 * handle), {
          1'b0, 1'b1, 6'(func), 11'd0, 1'b0, 1'b1, 11'd100});
  first_frame = u_rx_sink.frames.size();
  regs_rx_frame(RegsStreamDa, 4, 200);
  rx_wait_source(20_000);
  wait_cycles(500);
  regs_expect(RegsWinFilter + 16'h0400 + 16'(4 * handle), 32'hx, 32'h1, 32'hFFFF_FFFF,
              "STREAM_STATUS: BLOCKED set by an oversize frame with BLOCK_OVERSIZE");
  regs_irq_expect(32'h40, "after a stream was blocked");
  regs_rx_frame(RegsStreamDa, 5, 80);
  rx_wait_source(20_000);
  wait_cycles(500);
  regs_wr(RegsWinFilter + 16'h0400 + 16'(4 * handle), 32'hFFFF_FFFE);
  regs_expect(RegsWinFilter + 16'h0400 + 16'(4 * handle), 32'hFFFF_FFFE, 32'h1, 32'hFFFF_FFFF,
              "STREAM_STATUS: W1C, a zero leaves BLOCKED set");
  regs_wr(RegsWinFilter + 16'h0400 + 16'(4 * handle), 32'h1);
  regs_expect(RegsWinFilter + 16'h0400 + 16'(4 * handle), 32'h1, 32'h0, 32'hFFFF_FFFF,
              "STREAM_STATUS: W1C, a one clears BLOCKED");
  regs_wr(16'h0010, 32'h40);
  regs_irq_expect(32'h00, "after writing 1 to STREAM_BLOCKED");
  regs_rx_frame(RegsStreamDa, 7, 80);
  rx_wait_source(20_000);
  wait_cycles(500);
  if (u_rx_sink.frames.size() != first_frame + 1)
    regs_fail(
        "Stream filter: only the third frame passes", $sformatf(
        "%0d stream frames reached the fabric, expected 1", u_rx_sink.frames.size() - first_frame));
  regs_expect(RegsWinFilter + 16'h0800 + 16'(16 * handle), 32'hx, 32'd3, 32'hFFFF_FFFF,
              "STREAM_MATCHING counts every hit");
  regs_expect(RegsWinFilter + 16'h0800 + 16'(16 * handle + 4), 32'hx, 32'd2, 32'hFFFF_FFFF,
              "STREAM_PASSING counts frames not blocked and not gated");
  regs_expect(RegsWinFilter + 16'h0800 + 16'(16 * handle + 12), 32'hx, 32'd2, 32'hFFFF_FFFF,
              "STREAM_SDU_DISCARD counts an oversize end and a decision while BLOCKED");
  regs_expect(RegsWinFrerRcv + 16'h0800 + 16'(32 * func), 32'hx, 32'd1, 32'hFFFF_FFFF,
              "PASSED counts the committed pass only");
  regs_expect(RegsWinFrerRcv + 16'(16 * func + 8), 32'hx, 32'h0000_0007, 32'hFFFF_FFFF,
              "RCV_STATE: RecovSeqNum of the committed frame and TakeAny clear");
  regs_expect(RegsWinFrerRcv + 16'(16 * func + 12), 32'hx, 32'h1, 32'hFFFF_FFFF,
              "RCV_HISTORY: bit 0 only after TakeAny");

  // Counters with a count are cleared by a write of any value
  foreach (regs_map[i]) begin
    if (regs_map[i].kind == RegsCounter) begin
      regs_rd(regs_map[i].addr, previous);
      data = $urandom;
      regs_wr(regs_map[i].addr, data);
      regs_expect(regs_map[i].addr, data, 32'h0, 32'hFFFF_FFFF,
                  previous != 0 ? "Counter: a write of any value clears it" :
                                "Counter: a write to a zero counter leaves it zero");
      if (previous != 0) $display("regs: %s cleared from %0d", regs_map[i].name, previous);
    end
  end
  regs_wr(RegsWinFrerRcv + 16'(16 * func + 4), 32'h1);
  regs_expect(RegsWinFrerRcv + 16'(16 * func + 8), 32'hx, 32'h8000_FFFF, 32'hFFFF_FFFF,
              "FRER recovery: SequenceRecoveryReset sets TakeAny");
  regs_expect(RegsWinFrerRcv + 16'h0800 + 16'(32 * func + 24), 32'hx, 32'h1, 32'hFFFF_FFFF,
              "FRER recovery: RESETS counts a software reset");
  regs_wr(RegsWinCam + 16'(16 * handle + 8), 32'h0);

  // Gate list config change: the admin bank becomes operational, is copied
  // back, and the operational bank ignores writes
  regs_wr(16'h0014, 32'h0);
  regs_wr(RegsAdminList, 32'h0000_FF00);
  regs_wr(RegsAdminList + 4, 32'd1000);
  admin_list[RegsAdminList]   = 32'h0000_FF00;
  admin_list[RegsAdminList+4] = 32'd1000;
  regs_wr(16'h0408, 32'd1);
  regs_wr(16'h040C, 32'd1000);
  regs_wr(16'h0404, 32'h1);
  regs_wait_change(16'h0480, 32'h3, 16'h0484, 32'd1, "gate list");
  regs_expect(16'h0484, 32'hx, 32'd1, 32'hFFFF_FFFF,
              "Config change: admin values become operational");
  regs_expect(16'h0488, 32'hx, 32'd1000, 32'hFFFF_FFFF,
              "Config change: admin values become operational");
  regs_irq_expect(32'h01, "after a gate list change took effect");
  foreach (admin_list[a]) begin
    addr = 16'(a) - RegsAdminList + RegsOperList;
    regs_expect(addr, 32'hx, admin_list[a], 32'hFFFF_FFFF,
                "List banks: the admin bank becomes the operational bank at the swap");
    regs_expect(16'(a), 32'hx, admin_list[a], 32'hFFFF_FFFF,
                "List banks: the operational bank is copied back into the admin bank");
    data = ~admin_list[a];
    regs_wr(addr, data);
    regs_expect(addr, data, admin_list[a], 32'hFFFF_FFFF,
                "RO: a write to a read-only word is ignored");
  end
  regs_wr(16'h0010, 32'h01);

  // Stream gate config change with a full list
  gate = $urandom_range(RegsGates - 1);
  for (int unsigned j = 0; j < RegsGateEntries; j++) begin
    gate_list[2*j]   = $urandom & 32'hF1;
    gate_list[2*j+1] = $urandom_range(3000, 1500);
    regs_wr(RegsWinStreamGate + 16'h0800 + 16'(16'h80 * gate + 8 * j), gate_list[2*j]);
    regs_wr(RegsWinStreamGate + 16'h0800 + 16'(16'h80 * gate + 8 * j + 4), gate_list[2*j+1]);
  end
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate), 32'h3);
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate + 16'h08), RegsGateEntries);
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate + 16'h0C), 32'd50_000);
  regs_wr(RegsWinStreamGate + 16'(16'h80 * gate + 16'h04), 32'h1);
  regs_wait_change(RegsWinStreamGate + 16'(16'h80 * gate + 16'h20), 32'h1,
                   RegsWinStreamGate + 16'(16'h80 * gate + 16'h24), RegsGateEntries, $sformatf(
                   "stream gate %0d", gate));
  regs_expect(RegsWinStreamGate + 16'(16'h80 * gate + 16'h24), 32'hx, RegsGateEntries,
              32'hFFFF_FFFF, "Stream gate config change: admin values become operational");
  regs_expect(RegsWinStreamGate + 16'(16'h80 * gate + 16'h28), 32'hx, 32'd50_000, 32'hFFFF_FFFF,
              "Stream gate config change: admin values become operational");
  regs_irq_expect(32'h10, "after a stream gate change took effect");
  for (int unsigned j = 0; j < 2 * RegsGateEntries; j++) begin
    addr = RegsWinStreamGate + 16'h1000 + 16'(16'h80 * gate + 4 * j);
    regs_expect(addr, 32'hx, gate_list[j], 32'hFFFF_FFFF,
                "Stream gate lists: the operational list is the admin list after a change");
    data = ~gate_list[j];
    regs_wr(addr, data);
    regs_expect(addr, data, gate_list[j], 32'hFFFF_FFFF,
                "RO: a write to a read-only word is ignored");
  end
  regs_wr(16'h0010, 32'h10);
  regs_summary();
endtask

// Reset, then an access whose setup phase is in the third cycle after rst_n
// rises. An APB transfer is held on the bus while rst_n is low.
task automatic regs_reset_access(
    input int unsigned low_cycles, input bit write, input logic [15:0] addr,
    input logic [31:0] wdata, output logic [31:0] rdata, output logic slverr,
    output int unsigned waits, output int unsigned rise_cycle, input tb_frame first_frame = null);
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;

  // Asserted between edges, so that no model samples it in a race with the
  // outputs it clears
  @(negedge clk);
  rst_n = 1'b0;
  fab_queue.delete();
  expected.delete();
  fab_abort_requests++;
  u_rx_source.queue.delete();
  if (first_frame != null) send_frame(first_frame);
  apb_req <= '{
      psel: 1'b1,
      penable: 1'b0,
      pwrite: 1'b1,
      paddr: addr,
      pwdata: ~wdata,
      pstrb: 4'hF,
      pprot: 3'd0
  };
  repeat (low_cycles) begin
    @(posedge clk);
    apb_req.penable <= 1'b1;
  end
  @(posedge clk);
  apb_req <= '0;
  @(negedge clk);
  rst_n = 1'b1;
  rise_cycle = cycle;
  @(posedge clk);
  @(posedge clk);
  apb_req <= '{
      psel: 1'b1,
      penable: 1'b0,
      pwrite: write,
      paddr: addr,
      pwdata: wdata,
      pstrb: write ? 4'hF : 4'h0,
      pprot: 3'd0
  };
  @(posedge clk);
  if (fab_rsp.ready !== 1'b1)
    regs_fail("Reset: every port accepts transfers in the third cycle",
              "fabric ready low in the third cycle after rst_n rises");
  apb_req.penable <= 1'b1;
  waits = 0;
  forever begin
    @(posedge clk);
    if (apb_rsp.pready) break;
    waits++;
    if (waits > ApbTimeoutCycles) $fatal(1, "APB access to 0x%04h after reset got no PREADY", addr);
  end
  rdata  = apb_rsp.prdata;
  slverr = apb_rsp.pslverr;
  apb_req <= '0;
  apb_busy = 1'b0;
endtask

typedef struct {
  logic [15:0] addr;
  logic [31:0] preset;
  logic [31:0] reset_value;
  logic [31:0] mask;
} regs_target_t;

// A page register and one word of each window, each with a value that
// differs from its reset value
function automatic void regs_targets(output regs_target_t targets[$]);
  int unsigned index;
  targets.delete();
  targets.push_back('{16'h0014, 32'h7F, 32'h0, 32'h7F});
  index = $urandom_range(RegsSeqGens - 1);
  targets.push_back('{RegsWinFrerGen + 16'(4 * index), 32'h0, 32'h0, 32'hFFFF});
  index = $urandom_range(RegsRecoveries - 1);
  targets.push_back('{RegsWinFrerRcv + 16'(16 * index), 32'h0123_0105, 32'h20, 32'hFFFF_013F});
  index = $urandom_range(RegsStreams - 1);
  targets.push_back('{RegsWinCam + 16'(16 * index), 32'($urandom) | 1, 32'h0, 32'hFFFF_FFFF});
  index = $urandom_range(RegsStreams - 1);
  targets.push_back('{RegsWinFilter + 16'h0200 + 16'(4 * index), 32'h7F1F_1FFF, 32'h0, 32'h7F1F_1FFF
                    });
  index = $urandom_range(RegsGates - 1);
  targets.push_back('{RegsWinStreamGate + 16'(16'h80 * index + 16'h0C), 32'($urandom) | 1, 32'h0,
                    32'hFFFF_FFFF});
endfunction

task automatic regs_first_access(input regs_target_t target, input bit write, input string when);
  logic [31:0] value;
  logic [31:0] data;
  logic slverr;
  int unsigned waits;
  int unsigned rise_cycle;
  tb_frame first_frame;
  data = write ? 32'($urandom) : 32'h0;

  // A fabric frame is offered from reset on, and taken in the third cycle
  first_frame = make_frame($urandom_range(NumClasses - 1), $urandom_range(200, 60));
  regs_reset_access($urandom_range(12, 3), write, target.addr, data, value, slverr, waits,
                    rise_cycle, first_frame);
  wait_cycles(4);
  if (first_frame.first_accept_cycle != rise_cycle + 2)
    regs_fail("Reset: a fabric word offered in the third cycle is taken", $sformatf(
              "first fabric word taken at edge %0d after rst_n rose, expected the third %s",
              first_frame.first_accept_cycle - rise_cycle + 1,
              when
              ));
  if (slverr !== 1'b0)
    regs_fail("Reset: an APB access in the third cycle is taken", $sformatf(
              "%s of %s (0x%04h) in the first cycle %s answered PSLVERR",
              write ? "write" : "read",
              regs_name(
                  target.addr
              ),
              target.addr,
              when
              ));
  if (target.addr < RegsWinFrerGen && waits != 2)
    regs_fail("Access: a register access completes with exactly two wait states", $sformatf(
              "%s (0x%04h) in the first cycle %s took %0d wait states",
              regs_name(
                  target.addr
              ),
              target.addr,
              when,
              waits
              ));
  if (waits > regs_window_waits_max) regs_window_waits_max = waits;
  if (!write && value !== target.reset_value)
    regs_fail("Reset: every register back at its reset value", $sformatf(
              "%s (0x%04h) wrote 0x%08h before reset, read 0x%08h in the first cycle %s, expected 0x%08h",
              regs_name(
                  target.addr
              ),
              target.addr,
              target.preset,
              value,
              when,
              target.reset_value
              ));
  if (write) begin
    // SEQ_GEN takes any write as a reset to 0
    regs_expect(target.addr, data, target.addr[15:12] == 4'h2 ? 32'h0 : data & target.mask,
                32'hFFFF_FFFF, {"Reset: a write in the first cycle takes effect ", when});
  end
endtask

// Frames in both directions, and every class of the fabric side
task automatic regs_start_traffic(input int unsigned frames, input int unsigned gen_func);
  rx_mpacket_t packets[$];
  int unsigned sizes  [$];
  for (int unsigned n = 0; n < frames; n++) begin
    tb_frame frame;
    if (n % 4 == 0) frame = regs_gen_frame(gen_func, $urandom_range(600, 60));
    else frame = make_frame($urandom_range(NumClasses - 1), $urandom_range(900, 60));
    tx_pace(frame.tc, frame.len(), 4000, 40);
    send_frame(frame);
    rx_send(rx_express($urandom_range(900, 60)));
    omp_rx_ref_pkg::random_cuts(600, 0, 2, sizes);
    rx_preemptable(600, sizes, packets);
    rx_interleave(packets, 1, 200);
  end
endtask

// Wait until a frame is on the wire on both sides
task automatic regs_mid_traffic();
  int unsigned waited;
  wait_cycles($urandom_range(1500, 600));
  waited = 0;
  while (!mon_in_packet || u_rx_source.current == null) begin
    @(posedge clk);
    if (++waited > 50_000) begin
      tb_fail("no frame on both sides of the port to reset in");
      return;
    end
  end
  wait_cycles($urandom_range(20, 4));
endtask

task automatic test_regs_first_cycle();
  regs_target_t targets[$];
  int unsigned gen_func;
  int unsigned truncated;
  regs_build_map();
  gen_func = $urandom_range(RegsSeqGens - 1);

  // irq_o goes low in reset: a refused change raises CONFIG_ERROR first
  regs_wr(16'h0014, 32'h7F);
  regs_wr(16'h0404, 32'h1);
  wait_cycles(400);
  if (irq !== 1'b1)
    regs_fail("irq_o is the OR of the enabled status bits",
              "irq_o low after a refused config change with every bit enabled");

  // Idle port: the value set before reset is gone in the first cycle, and a
  // write in the first cycle holds
  regs_targets(targets);
  foreach (targets[i]) begin
    if (targets[i].addr[15:12] == 4'h2) begin
      regs_gen_seq[targets[i].addr[7:2]] = 0;
      repeat (3) send_frame(regs_gen_frame(targets[i].addr[7:2], 80));
      wait_all_sent(50_000);
      regs_expect(targets[i].addr, 32'hx, 32'h3, 32'hFFFF_FFFF,
                  "SEQ_GEN: the number the next frame gets");
    end else begin
      regs_wr(targets[i].addr, targets[i].preset);
    end
    regs_first_access(targets[i], 1'b0, "after an idle reset");
    regs_first_access(targets[i], 1'b1, "after an idle reset");
  end

  // Reset in the middle of frames in both directions
  rx_setup(Speed10G);
  regs_targets(targets);
  truncated = truncated_packets;
  foreach (targets[i]) begin
    regs_gen_seq[gen_func] = 0;
    regs_start_traffic(40, targets[i].addr[15:12] == 4'h2 ? targets[i].addr[7:2] : gen_func);
    if (targets[i].addr[15:12] != 4'h2) regs_wr(targets[i].addr, targets[i].preset);
    regs_mid_traffic();
    rx_scoring = 1'b0;
    regs_first_access(targets[i], 1'b0, "after a reset in traffic");
    rx_clear_score();
    rx_scored = u_rx_sink.frames.size();
    rx_scoring = 1'b1;
    regs_gen_seq = '{default: 0};
  end
  if (truncated_packets == truncated) tb_fail("no frame on the wire was cut by a reset");

  // Traffic after the last reset
  regs_start_traffic(20, gen_func);
  wait_all_sent(400_000);
  rx_finish(40_000);
  regs_summary();
endtask

// Random accesses against a model while frames run both ways. Writes go to
// words that do not change the traffic: admin values, tables of streams that
// no frame matches, enables of interrupts and counters outside the receive
// page (whose values the receive checks compare).
logic [31:0] regs_model[int unsigned];
bit regs_model_known[int unsigned];
logic [31:0] regs_counter_floor[int unsigned];

function automatic bit regs_safe_write(input regs_reg_t entry);
  string fixed[$];
  fixed = '{
      "PORT_CTRL",
      "EQ_CTRL",
      "SEL_CTRL",
      "MM_CTRL",
      "GCL_CTRL",
      "EGRESS_LATENCY",
      "ING_CTRL"
  };
  foreach (fixed[i]) if (entry.name == fixed[i]) return 1'b0;
  if (entry.name.substr(0, 5) == "Q_PART") return 1'b0;
  if (entry.kind == RegsCounter)
    return !((entry.addr >= 16'h0500 && entry.addr < 16'h0530) ||
             (entry.addr >= 16'h0610 && entry.addr < 16'h0620));
  return entry.kind inside {RegsRw, RegsList, RegsW1c, RegsWo};
endfunction

task automatic regs_random_op(input logic [31:0] start_value[int unsigned]);
  int unsigned index;
  regs_reg_t entry;
  logic [31:0] value;
  logic [31:0] data;
  logic [31:0] expected_value;
  logic [15:0] addr;
  int unsigned choice;
  choice = $urandom_range(99);

  // Undecoded word
  if (choice < 6) begin
    do addr = 16'($urandom) & 16'hFFFC; while (regs_decoded(addr));
    regs_check_undecoded(addr);
    return;
  end

  // Gate list admin bank
  if (choice < 16) begin
    addr = RegsAdminList + 16'($urandom_range(2 * RegsListEntries - 1) * 4);
    if ($urandom_range(1)) begin
      data = $urandom;
      regs_wr(addr, data);
      regs_model[addr] = data & regs_list_mask(addr);
      regs_model_known[addr] = 1'b1;
    end else if (regs_model_known.exists(addr)) begin
      regs_expect(addr, 32'hx, regs_model[addr], 32'hFFFF_FFFF, "Random: admin list read-back");
    end
    return;
  end

  index = $urandom_range(regs_map.size() - 1);
  entry = regs_map[index];
  addr  = entry.addr | 16'($urandom_range(3));
  if ($urandom_range(2) == 0 && regs_safe_write(entry)) begin
    data = $urandom;
    case (entry.kind)
      RegsRw: begin
        if (entry.name.substr(0, 8) == "Q_MAX_SDU") data = $urandom_range(2047, 1524);
        if (entry.name.substr(0, 7) == "CAM_VLAN") data[31] = 1'b0;
        regs_wr(addr, data);
        regs_model[index] = data & entry.mask;
      end
      RegsList: begin
        regs_wr(addr, data);
        regs_model[index] = data & entry.mask;
        regs_model_known[index] = 1'b1;
      end
      RegsW1c: regs_wr(addr, data);
      RegsWo: begin
        if (entry.name.substr(0, 8) == "RCV_RESET") begin
          regs_wr(addr, data | 1);
          addr = RegsWinFrerRcv + 16'h0800 + 16'(32 * ((entry.addr - RegsWinFrerRcv) / 16) + 24);
          regs_model[regs_index[addr]]++;
        end else begin
          regs_wr(addr, data & 32'hFFFF_FFFE);
        end
      end
      RegsCounter: begin
        regs_wr(addr, data);
        regs_model[index] = 0;
        regs_counter_floor[index] = 0;
      end
      default: ;
    endcase
    return;
  end

  // Read against the model. List words hold nothing known until written, and
  // the operational lists stay so in this test.
  if (entry.kind == RegsListRo || (entry.kind == RegsList && !regs_model_known.exists(index)))
    return;
  regs_rd(addr, value);
  case (entry.kind)
    RegsRw, RegsSeqGen: ;
    RegsList: ;
    RegsCounter: begin
      // Counters the traffic moves only grow between clears
      if (entry.addr < RegsWinFrerGen && !(entry.name.substr(
              0, 9
          ) == "TX_OVERRUN") && entry.name != "CONFIG_CHANGE_ERROR") begin
        if (value < regs_counter_floor[index])
          regs_fail(
              "Counter: counts up until cleared", $sformatf(
              "%s (0x%04h) read %0d after %0d", entry.name, addr, value, regs_counter_floor[index]
              ));
        regs_counter_floor[index] = value;
        return;
      end
    end
    RegsRo:
    if (!entry.has_reset) begin
      if (value !== start_value[index])
        regs_fail("RO: value stable while nothing changes it", $sformatf(
                  "%s (0x%04h) read 0x%08h, at the start 0x%08h",
                  entry.name,
                  addr,
                  value,
                  start_value[index]
                  ));
      return;
    end
    default: ;
  endcase
  if (entry.kind == RegsSeqGen) begin
    // Frames of the function may be in flight
    int unsigned func;
    func = (entry.addr - RegsWinFrerGen) / 4;
    if (value > regs_gen_seq[func] || value < regs_model[index])
      regs_fail("SEQ_GEN: the number the next frame gets", $sformatf(
                "%s (0x%04h) read %0d, earlier %0d, frames sent %0d",
                entry.name,
                addr,
                value,
                regs_model[index],
                regs_gen_seq[func]
                ));
    else regs_model[index] = value;
    return;
  end
  expected_value = regs_model[index];
  if (entry.name.substr(0, 8) == "SG_STATUS") begin
    value &= 32'h101;
    expected_value &= 32'h101;
  end
  if (value !== expected_value)
    regs_fail("Random: read-back against the model", $sformatf(
              "%s (0x%04h) read 0x%08h, expected 0x%08h", entry.name, addr, value, expected_value));
endtask

task automatic test_regs_random_traffic();
  logic [31:0] start_value[int unsigned];
  int unsigned frames;
  int unsigned gen_funcs;
  bit tx_done;
  bit rx_done;
  regs_build_map();
  frames = tx_plusarg("FRAMES_N", 500);
  gen_funcs = 4;
  rx_setup(Speed10G);
  fabric_gap_percent   = 10;
  fabric_frame_gap_max = 8;

  // Model at reset, with the words that have no reset value read once
  foreach (regs_map[i]) begin
    regs_model[i] = regs_map[i].kind == RegsSeqGen ? 32'h0 : regs_map[i].reset_value;
    regs_counter_floor[i] = 0;
    if (!regs_map[i].has_reset && regs_map[i].kind == RegsRo)
      regs_rd(regs_map[i].addr, start_value[i]);
  end
  regs_gen_seq = '{default: 0};

  tx_done = 1'b0;
  rx_done = 1'b0;
  fork
    begin
      for (int unsigned n = 0; n < frames; n++) begin
        tb_frame frame;
        int unsigned tc;
        int unsigned len;
        tc  = $urandom_range(NumClasses - 1);
        len = ($urandom_range(3) == 0) ? $urandom_range(1524, 60) : $urandom_range(300, 60);
        tx_pace(tc, len, 4000, 40);
        if ($urandom_range(3) == 0)
          frame = regs_gen_frame($urandom_range(gen_funcs - 1), len > 1500 ? 1500 : len, tc);
        else frame = make_frame(tc, len);
        send_frame(frame);
      end
      tx_done = 1'b1;
    end
    begin
      rx_mpacket_t packets[$];
      int unsigned sizes  [$];
      for (int unsigned n = 0; n < frames; n++) begin
        int unsigned len;
        len = $urandom_range(3) == 0 ? $urandom_range(1500, 60) : $urandom_range(300, 60);
        while (u_rx_source.queue.size() > 8) @(posedge clk);
        if ($urandom_range(1)) begin
          rx_send(rx_express(len));
        end else begin
          omp_rx_ref_pkg::random_cuts(len, 0, 4, sizes);
          rx_preemptable(len, sizes, packets);
          rx_interleave(packets, 1, 200);
        end
      end
      rx_done = 1'b1;
    end
    begin
      while (!tx_done || !rx_done || !fabric_idle() || u_rx_source.busy())
      regs_random_op(start_value);
    end
  join
  wait_all_sent(400_000);
  rx_finish(40_000);

  // Every word against the model once the traffic has ended
  foreach (regs_map[i]) begin
    if (regs_map[i].kind == RegsSeqGen)
      regs_expect(regs_map[i].addr, 32'hx, regs_gen_seq[(regs_map[i].addr-RegsWinFrerGen)/4],
                  32'hFFFF_FFFF, "SEQ_GEN: the number the next frame gets");
    else if (regs_map[i].name.substr(0, 8) == "SG_STATUS")
      regs_expect(regs_map[i].addr, 32'hx, 32'h0, 32'h101, "Random: read-back against the model");
    else if (regs_map[i].kind inside {RegsRw, RegsW1c, RegsWo} ||
             (regs_map[i].kind == RegsRo && regs_map[i].has_reset) ||
             (regs_map[i].kind == RegsCounter && regs_map[i].addr >= RegsWinFrerGen))
      regs_expect(regs_map[i].addr, 32'hx, regs_model[i], 32'hFFFF_FFFF,
                  "Random: read-back against the model");
    else if (regs_map[i].kind == RegsList && regs_model_known.exists(i))
      regs_expect(regs_map[i].addr, 32'hx, regs_model[i], 32'hFFFF_FFFF,
                  "Random: read-back against the model");
  end
  regs_summary();
endtask

// Stream filter and recovery counters read back to back while a stream of
// short frames updates them. Counts only rise, and none may pass the model's
// count once the traffic has ended.
task automatic test_regs_counters_traffic();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  int unsigned frames;
  logic [31:0] stream_reads[omp_cls_ref_pkg::NumStreamCounters][$];
  logic [31:0] rcv_reads[omp_cls_ref_pkg::NumRcvCounters][$];
  bit rx_done;

  frames = tx_plusarg("FRAMES_N", 600);
  watchdog_cycles = cycle + frames * 100 + 400_000;
  cls_setup(Speed10G);
  cls_cam(50, ClsDaB, 1'b0, 0);
  cls_filter(50, 0, 1'b0, -1, 20);
  cls_recovery(20, 32);
  handles = '{50};
  funcs = '{20};

  rx_done = 1'b0;
  fork
    begin
      for (int unsigned n = 0; n < frames; n++) begin
        cls_frame_bytes(ClsDaB, -1, 0, n % 65536, 60, data);
        void'(cls_express(data));
        if (n % 5 == 4) void'(cls_express(data));
        while (u_rx_source.queue.size() > 4) @(posedge clk);
      end
      rx_done = 1'b1;
    end
    begin
      logic [31:0] value;
      while (!rx_done || u_rx_source.busy()) begin
        for (int unsigned c = 0; c < omp_cls_ref_pkg::NumStreamCounters; c++) begin
          reg_read(omp_cls_ref_pkg::stream_counter_addr(50, c), value);
          stream_reads[c].push_back(value);
        end
        for (int unsigned c = 0; c < omp_cls_ref_pkg::NumRcvCounters; c++) begin
          reg_read(omp_cls_ref_pkg::rcv_counter_addr(20, c), value);
          rcv_reads[c].push_back(value);
        end
      end
    end
  join
  cls_finish(handles, funcs);

  // Reads during the traffic
  for (int unsigned c = 0; c < omp_cls_ref_pkg::NumStreamCounters; c++) begin
    foreach (stream_reads[c][i]) begin
      if ((i > 0 && stream_reads[c][i] < stream_reads[c][i-1]) ||
          stream_reads[c][i] > cls_ref.stream_count_max[50][c])
        regs_fail("Counters: a count only rises and never passes the frames counted", $sformatf(
                  "%s[50] read %0d as %0d after %0d, final count at most %0d",
                  omp_cls_ref_pkg::stream_counter_name(c), i, stream_reads[c][i],
                  i > 0 ? stream_reads[c][i-1] : 0, cls_ref.stream_count_max[50][c]));
    end
  end
  for (int unsigned c = 0; c < omp_cls_ref_pkg::NumRcvCounters; c++) begin
    foreach (rcv_reads[c][i]) begin
      if ((i > 0 && rcv_reads[c][i] < rcv_reads[c][i-1]) ||
          rcv_reads[c][i] > cls_ref.frer[20].count[c])
        regs_fail("Counters: a count only rises and never passes the frames counted", $sformatf(
                  "%s[20] read %0d as %0d after %0d, final count %0d",
                  omp_cls_ref_pkg::rcv_counter_name(c), i, rcv_reads[c][i],
                  i > 0 ? rcv_reads[c][i-1] : 0, cls_ref.frer[20].count[c]));
    end
  end
  $display("counters: %0d rounds of reads during %0d frames", rcv_reads[0].size(), frames);
  if (rcv_reads[0].size() < 10) tb_fail("fewer than 10 rounds of counter reads during the traffic");
  regs_summary();
endtask

task automatic run_regs_test(input string name, output bit found);
  found = 1'b1;
  if (name == "regs_reset_values") test_regs_reset_values();
  else if (name == "regs_read_write") test_regs_read_write();
  else if (name == "regs_first_cycle") test_regs_first_cycle();
  else if (name == "regs_counters_traffic") test_regs_counters_traffic();
  else if (name.substr(0, 18) == "regs_random_traffic") test_regs_random_traffic();
  else found = 1'b0;
endtask
