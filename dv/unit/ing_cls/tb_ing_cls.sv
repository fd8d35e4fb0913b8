// Unit testbench of the receive classifier
module tb_ing_cls;
  import omp_pkg::*;

  localparam realtime HalfPeriod = 0.938ns;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned NumStreams = OmpDefaultCfg.num_streams;

  // Streams, gates and recovery functions in use
  localparam int unsigned UsedEntries = 24;
  localparam int unsigned UsedGates = 4;
  localparam int unsigned UsedFuncs = 4;
  localparam int unsigned NumDas = 12;

  // Pipeline times from a key at the CAM, and budgets
  localparam int unsigned KeyToRead = 4;
  localparam int unsigned KeyToAsk = 5;
  localparam int unsigned KeyToMerge = 7;
  localparam int unsigned KeyToDecision = 8;
  localparam int unsigned HeaderBudget = 9;
  localparam int unsigned EndToBlock = 2;
  localparam int unsigned EndToRecovery = 1;
  localparam int unsigned VerdictBudget = 8;
  // Cycles from a frame's last tap word to its end from the buffer
  localparam int unsigned EndLag = 9;
  // Cycles kept clear of recovery requests around a recovery end
  localparam int unsigned RecoveryGuard = 4;

  // Window word addresses
  localparam int unsigned WinCamIdx = 0;
  localparam int unsigned WinFilterIdx = 1;
  localparam int unsigned WinGateIdx = 2;
  localparam int unsigned WinFrerIdx = 3;
  localparam int unsigned FilterWord = 'h200 >> 2;
  localparam int unsigned StatusWord = 'h400 >> 2;
  localparam int unsigned CounterWord = 'h800 >> 2;
  localparam int unsigned GateWords = 'h80 >> 2;
  localparam int unsigned GateStatusWord = 'h20 >> 2;
  localparam int unsigned RcvCounterWord = 'h200;

  // First cycle in which a register read of the recovery window sees a
  // count, after the decision (discards at the decision) or after the end
  // from the buffer (counts at the commit), with the counters otherwise idle
  localparam int unsigned DecisionToCount = 2;
  localparam int unsigned EndToCount = 6;

  typedef enum int {
    RcvPassed,
    RcvDiscarded,
    RcvOutOfOrder,
    RcvRogue,
    RcvLost,
    RcvTagless,
    RcvResets,
    NumRcvCounters
  } rcv_cnt_e;

  typedef enum int {
    CntMatching,
    CntPassing,
    CntNotPassing,
    CntSduDiscard
  } cnt_e;

  // Reference tables
  typedef struct {
    bit          valid;
    logic [47:0] da;
    bit          vlan_valid;
    logic [11:0] vid;
  } cam_entry_t;

  typedef struct {
    int unsigned max_sdu;
    bit          block_oversize;
    bit          cut_through;
    int unsigned gate;
    bit          gate_enable;
    int unsigned recov;
    bit          recov_enable;
  } filter_t;

  typedef struct {
    bit         open;
    bit         ipv_valid;
    logic [2:0] ipv;
    bit         cir_enable;
    bit         cir;
  } gate_t;

  typedef struct {
    int unsigned     history_length;
    bit              take_no_seq;
    bit              take_any;
    logic [15:0]     recov_seq;
    longint unsigned history;
  } recov_t;

  class frame_c;
    int unsigned id;
    int unsigned mac;
    longint t_first;
    longint t_hdr;
    longint t_last;
    longint t_key;
    longint t_dec;
    int unsigned words;
    int unsigned bytes;
    bit wire_error;
    omp_hdr_t hdr;
    omp_time_t arrival;

    // Reference results
    bit hit;
    int unsigned handle;
    filter_t filter;
    bit blocked;
    bit gate_closed;
    bit recov_pass;
    omp_ing_dec_t dec;
    bit recov_end;

    // End as the buffer gives it
    bit end_good;
    bit end_oversize;
    longint t_end;
  endclass

  // Clock, reset and DUT
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  omp_time_t ptp_time;
  logic time_step;
  omp_rx_tap_t [NumMacs-1:0] taps;
  omp_hdr_t [NumMacs-1:0] hdrs;
  omp_ing_dec_t [NumMacs-1:0] decs;
  omp_ing_end_t [NumMacs-1:0] ends;
  omp_ing_verdict_t verdict;
  omp_cc_req_t cc_req;
  omp_cc_rsp_t cc_rsp;
  omp_tbl_req_t [3:0] tbl_req;
  omp_tbl_rsp_t [3:0] tbl_rsp;
  omp_cls_evt_t evt;

  omp_ing_cls #(
      .CFG(OmpDefaultCfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ptp_time_i      (ptp_time),
      .time_step_i     (time_step),
      .tap_i           (taps),
      .hdr_i           (hdrs),
      .dec_o           (decs),
      .end_i           (ends),
      .verdict_o       (verdict),
      .cc_req_o        (cc_req),
      .cc_rsp_i        (cc_rsp),
      .cam_tbl_req_i   (tbl_req[WinCamIdx]),
      .cam_tbl_rsp_o   (tbl_rsp[WinCamIdx]),
      .filter_tbl_req_i(tbl_req[WinFilterIdx]),
      .filter_tbl_rsp_o(tbl_rsp[WinFilterIdx]),
      .sg_tbl_req_i    (tbl_req[WinGateIdx]),
      .sg_tbl_rsp_o    (tbl_rsp[WinGateIdx]),
      .frer_tbl_req_i  (tbl_req[WinFrerIdx]),
      .frer_tbl_rsp_o  (tbl_rsp[WinFrerIdx]),
      .evt_o           (evt)
  );

  // Reference state
  cam_entry_t cam[NumStreams];
  filter_t filters[NumStreams];
  bit blocked[NumStreams];
  gate_t gates[16];
  recov_t recovs[64];
  longint unsigned rcv_counts[64][NumRcvCounters];
  longint unsigned counters[NumStreams][4];
  logic [47:0] da_pool[NumDas];
  logic [15:0] next_seq[NumStreams];

  // Traffic state
  bit sources_on;
  bit pair_mode;
  int unsigned runt_pct;
  int unsigned error_pct;
  int unsigned next_id;
  int unsigned errors;
  longint gen_next[NumMacs];
  frame_c gen_frame[NumMacs];
  frame_c keyed[$];
  frame_c dec_wait[NumMacs][$];
  frame_c end_wait[NumMacs][$];
  frame_c verdict_wait[$];
  bit verdict_expect[$];
  longint verdict_due[$];
  longint end_times[$];

  // Coverage tallies
  int unsigned cov_decisions;
  int unsigned cov_hit;
  int unsigned cov_blocked;
  int unsigned cov_gate_closed;
  int unsigned cov_recov_discard;
  int unsigned cov_recov_pass;
  int unsigned cov_recov_uncounted;
  int unsigned cov_commit_refused;
  int unsigned cov_ipv;
  int unsigned cov_oversize;
  int unsigned cov_block_set;
  int unsigned cov_verdict_discard;
  int unsigned cov_verdict_pass;
  int unsigned cov_late;
  int unsigned cov_collide;
  int unsigned cov_reset;
  int unsigned cov_table;
  int unsigned cov_churn;
  longint max_verdict_latency;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  //--------------------------------------------------------------------------
  // Reference model
  //--------------------------------------------------------------------------
  function automatic void model_reset();
    foreach (cam[i]) cam[i] = '{valid: 0, da: '0, vlan_valid: 0, vid: '0};
    foreach (filters[i]) begin
      filters[i] = '{0, 0, 0, 0, 0, 0, 0};
      blocked[i] = 1'b0;
      for (int k = 0; k < 4; k++) counters[i][k] = 0;
    end
    foreach (gates[g]) gates[g] = '{open: 1, ipv_valid: 0, ipv: '0, cir_enable: 0, cir: 0};
    foreach (rcv_counts[f, c]) rcv_counts[f][c] = 0;
    foreach (recovs[f]) begin
      recovs[f] = '{
          history_length: 32,
          take_no_seq: 0,
          take_any: 1,
          recov_seq: 16'hFFFF,
          history: 0
      };
    end
  endfunction

  function automatic int cam_search(omp_hdr_t hdr);
    for (int i = 0; i < NumStreams; i++) begin
      if (cam[i].valid && cam[i].da == hdr.da && cam[i].vlan_valid == hdr.vlan_valid
          && (!hdr.vlan_valid || cam[i].vid == hdr.vid)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int unsigned history_length(int unsigned f);
    int unsigned h = recovs[f].history_length;
    if (h == 0) return 1;
    if (h > 32) return 32;
    return h;
  endfunction

  // Vector recovery check of one sequence number on the committed state
  function automatic bit recov_check(int unsigned f, bit seq_valid, logic [15:0] seq);
    int d;
    int unsigned h = history_length(f);
    if (!seq_valid) return recovs[f].take_no_seq;
    if (recovs[f].take_any) return 1;
    d = int'($signed(16'(seq - recovs[f].recov_seq)));
    if (d >= int'(h) || d <= -int'(h)) return 0;
    if (d <= 0) return !recovs[f].history[-d];
    return 1;
  endfunction

  // Counter of a discard on the committed state: rogue, duplicate or tagless
  function automatic void count_discard(int unsigned f, bit seq_valid, logic [15:0] seq);
    int d;
    int unsigned h = history_length(f);
    if (!seq_valid) return;
    d = int'($signed(16'(seq - recovs[f].recov_seq)));
    if (d >= int'(h) || d <= -int'(h)) rcv_counts[f][RcvRogue]++;
    else rcv_counts[f][RcvDiscarded]++;
  endfunction

  // Repeated check at a good end, written back and counted only when it
  // passes; a refusal counts as at a decision
  function automatic bit recov_commit(int unsigned f, bit seq_valid, logic [15:0] seq);
    int d;
    int unsigned h = history_length(f);
    if (!recov_check(f, seq_valid, seq)) begin
      count_discard(f, seq_valid, seq);
      cov_commit_refused++;
      return 0;
    end
    rcv_counts[f][RcvPassed]++;
    if (!seq_valid) return 1;
    if (recovs[f].take_any) begin
      recovs[f].take_any  = 0;
      recovs[f].recov_seq = seq;
      recovs[f].history   = 1;
      return 1;
    end
    d = int'($signed(16'(seq - recovs[f].recov_seq)));
    if (d > 0) begin
      for (int k = h - d; k < int'(h); k++) begin
        if (!recovs[f].history[k]) rcv_counts[f][RcvLost]++;
      end
      if (d != 1) rcv_counts[f][RcvOutOfOrder]++;
      recovs[f].history   = (recovs[f].history << d) | 1;
      recovs[f].recov_seq = seq;
    end else begin
      rcv_counts[f][RcvOutOfOrder]++;
      recovs[f].history[-d] = 1'b1;
    end
    return 1;
  endfunction

  // Filter read, CamLatency after the key
  function automatic void model_read(frame_c f);
    int h = cam_search(f.hdr);
    f.hit = h >= 0;
    f.handle = f.hit ? h : 0;
    f.filter = f.hit ? filters[h] : '{0, 0, 0, 0, 0, 0, 0};
    f.blocked = f.hit && blocked[h];
  endfunction

  // Gate lookup and recovery decision, issued together
  function automatic void model_ask(frame_c f);
    f.gate_closed = 0;
    f.recov_pass  = 1;
    if (!f.hit || f.blocked) return;
    if (f.filter.gate_enable) begin
      gate_t g = gates[f.filter.gate];
      f.gate_closed = !g.open || g.cir;
      if (f.gate_closed && g.cir_enable) gates[f.filter.gate].cir = 1;
    end
    if (f.filter.recov_enable) begin
      f.recov_pass = recov_check(f.filter.recov, f.hdr.rtag_valid, f.hdr.seq);
      // Only a frame that its gate passed reaches recovery and its counters
      if (f.gate_closed) begin
        cov_recov_uncounted++;
      end else begin
        if (!f.hdr.rtag_valid) rcv_counts[f.filter.recov][RcvTagless]++;
        if (!f.recov_pass) count_discard(f.filter.recov, f.hdr.rtag_valid, f.hdr.seq);
      end
    end
  endfunction

  function automatic void model_merge(frame_c f);
    bit pass;
    gate_t g = gates[f.filter.gate];
    omp_ing_dec_t d = '0;
    pass = !f.hit || (!f.blocked && !f.gate_closed && (!f.filter.recov_enable || f.recov_pass));
    d.valid = 1;
    d.pass = pass;
    d.cut_through = !f.hit || (pass && f.filter.cut_through);
    d.max_sdu = f.hit ? LenWidth'(f.filter.max_sdu) : '0;
    d.stream_valid = f.hit;
    d.stream = f.hit ? StreamWidth'(f.handle) : '0;
    d.prio = f.hdr.pcp;
    if (f.hit && !f.blocked && f.filter.gate_enable && g.ipv_valid) begin
      d.prio = g.ipv;
      cov_ipv++;
    end
    d.seq_valid = f.hdr.rtag_valid;
    d.seq = f.hdr.seq;
    f.dec = d;
    f.recov_end = f.hit && !f.blocked && f.filter.recov_enable && pass;
    if (f.hit) begin
      cov_hit++;
      counters[f.handle][CntMatching]++;
      if (f.blocked) begin
        counters[f.handle][CntSduDiscard]++;
        cov_blocked++;
      end else if (f.gate_closed) begin
        counters[f.handle][CntNotPassing]++;
        cov_gate_closed++;
      end else begin
        counters[f.handle][CntPassing]++;
      end
      if (f.filter.recov_enable && !f.blocked && !f.gate_closed) begin
        if (f.recov_pass) cov_recov_pass++;
        else cov_recov_discard++;
      end
    end
  endfunction

  //--------------------------------------------------------------------------
  // Table access
  //--------------------------------------------------------------------------
  task automatic tbl_access(int unsigned win, bit write, int unsigned addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int unsigned wait_cycles = 0;
    @(negedge clk);
    tbl_req[win].valid = 1'b1;
    tbl_req[win].write = write;
    tbl_req[win].addr  = 14'(addr);
    tbl_req[win].wdata = wdata;
    forever begin
      @(posedge clk);
      if (tbl_rsp[win].ready) break;
      if (++wait_cycles > 200) begin
        fail($sformatf("window %0d word %0h not answered", win, addr));
        break;
      end
    end
    rdata = tbl_rsp[win].rdata;
    error = tbl_rsp[win].error;
    @(negedge clk);
    tbl_req[win] = '0;
  endtask

  task automatic tbl_write(int unsigned win, int unsigned addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    tbl_access(win, 1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("window %0d write of word %0h refused", win, addr));
  endtask

  task automatic tbl_read(int unsigned win, int unsigned addr, output logic [31:0] rdata);
    bit error;
    tbl_access(win, 1'b0, addr, '0, rdata, error);
    if (error) fail($sformatf("window %0d read of word %0h refused", win, addr));
  endtask

  task automatic tbl_expect(int unsigned win, int unsigned addr, logic [31:0] want, string what);
    logic [31:0] got;
    tbl_read(win, addr, got);
    cov_table++;
    if (got !== want) fail($sformatf("%s: read %08h, expected %08h", what, got, want));
  endtask

  task automatic tbl_expect_error(int unsigned win, int unsigned addr, bit write);
    logic [31:0] rdata;
    bit error;
    tbl_access(win, write, addr, 32'hFFFF_FFFF, rdata, error);
    cov_table++;
    if (!error) fail($sformatf("window %0d word %0h not refused", win, addr));
  endtask

  function automatic logic [31:0] filter_word(filter_t f);
    logic [31:0] w = '0;
    w[10:0]  = 11'(f.max_sdu);
    w[11]    = f.block_oversize;
    w[12]    = f.cut_through;
    w[19:16] = 4'(f.gate);
    w[20]    = f.gate_enable;
    w[29:24] = 6'(f.recov);
    w[30]    = f.recov_enable;
    return w;
  endfunction

  function automatic logic [31:0] gate_ctrl(gate_t g);
    logic [31:0] w = '0;
    w[1]   = g.open;
    w[6:4] = g.ipv;
    w[7]   = g.ipv_valid;
    w[8]   = g.cir_enable;
    return w;
  endfunction

  function automatic filter_t random_filter();
    filter_t f;
    f.max_sdu = ($urandom_range(3) == 0) ? $urandom_range(60, 200) : 0;
    f.block_oversize = $urandom_range(2) == 0;
    f.cut_through = $urandom_range(1);
    f.gate = $urandom_range(UsedGates - 1);
    f.gate_enable = $urandom_range(1);
    f.recov = $urandom_range(UsedFuncs - 1);
    f.recov_enable = $urandom_range(1);
    return f;
  endfunction

  // Stream filters rewritten while frames are classified
  bit churn_on;
  bit churn_valid;
  int unsigned churn_handle;
  filter_t churn_filter;

  task automatic churn();
    while (churn_on) begin
      repeat ($urandom_range(100, 400)) @(negedge clk);
      if (!churn_on) break;
      churn_handle = $urandom_range(UsedEntries - 1);
      churn_filter = random_filter();
      churn_valid  = 1'b1;
      tbl_write(WinFilterIdx, FilterWord + churn_handle, filter_word(churn_filter));
    end
  endtask

  // Random stream tables, written through the windows and read back
  task automatic program_tables();
    logic [31:0] w;
    for (int i = 0; i < NumDas; i++) da_pool[i] = {16'h0100 + 16'(i), 32'($urandom)};
    for (int i = 0; i < UsedEntries; i++) begin
      cam_entry_t e;
      e.valid = $urandom_range(9) != 0;
      e.da = da_pool[$urandom_range(NumDas-1)];
      e.vlan_valid = $urandom_range(1);
      e.vid = e.vlan_valid ? 12'($urandom_range(1, 3)) : '0;
      // Valid is cleared first and set last
      tbl_write(WinCamIdx, 4 * i + 2, '0);
      tbl_write(WinCamIdx, 4 * i + 0, e.da[47:16]);
      tbl_write(WinCamIdx, 4 * i + 1, {16'd0, e.da[15:0]});
      tbl_write(WinCamIdx, 4 * i + 2, {e.valid, 18'd0, e.vlan_valid, e.vid});
      cam[i] = e;
    end
    for (int i = 0; i < UsedEntries; i++) begin
      filter_t f = random_filter();
      filters[i] = f;
      tbl_write(WinFilterIdx, FilterWord + i, filter_word(f) | 32'h8000_0000);
    end
    for (int g = 0; g < UsedGates; g++) begin
      gate_t s;
      s.open = $urandom_range(3) != 0;
      s.ipv_valid = $urandom_range(1);
      s.ipv = 3'($urandom);
      s.cir_enable = $urandom_range(1);
      s.cir = gates[g].cir;
      gates[g] = s;
      tbl_write(WinGateIdx, GateWords * g, gate_ctrl(s));
    end
    for (int f = 0; f < UsedFuncs; f++) begin
      recovs[f].history_length = (f == 0) ? 32 : $urandom_range(1, 40);
      recovs[f].take_no_seq = $urandom_range(1);
      tbl_write(WinFrerIdx, 4 * f, {
                16'd0, 7'd0, recovs[f].take_no_seq, 2'd0, 6'(recovs[f].history_length)});
    end

    // Read back
    for (int i = 0; i < UsedEntries; i++) begin
      tbl_expect(WinCamIdx, 4 * i + 0, cam[i].da[47:16], "CAM_DA_HI");
      tbl_expect(WinCamIdx, 4 * i + 2, {cam[i].valid, 18'd0, cam[i].vlan_valid, cam[i].vid},
                 "CAM_VLAN");
      tbl_expect(WinFilterIdx, FilterWord + i, filter_word(filters[i]), "STREAM_FILTER");
    end
    for (int g = 0; g < UsedGates; g++) begin
      tbl_read(WinGateIdx, GateWords * g, w);
      if (w[8:0] != gate_ctrl(gates[g])) fail($sformatf("SG_CTRL %0d read %08h", g, w));
    end
    for (int f = 0; f < UsedFuncs; f++) begin
      tbl_read(WinFrerIdx, 4 * f, w);
      if (w[8] != recovs[f].take_no_seq) fail($sformatf("RCV_CTRL %0d read %08h", f, w));
    end
    tbl_expect_error(WinCamIdx, 4 * 3 + 3, 1'b0);
    tbl_expect_error(WinFilterIdx, 0, 1'b0);
    tbl_expect_error(WinFilterIdx, 'h600 >> 2, 1'b1);
    tbl_expect_error(WinFilterIdx, StatusWord + NumStreams, 1'b0);
    tbl_expect_error(WinFilterIdx, 'h1000 >> 2, 1'b0);
  endtask

  // Counters and flags against the reference, then a clear of some of them
  task automatic check_state();
    logic [31:0] w;
    for (int h = 0; h < UsedEntries; h++) begin
      for (int k = 0; k < 4; k++) begin
        tbl_expect(WinFilterIdx, CounterWord + 4 * h + k, 32'(counters[h][k]), $sformatf(
                   "stream %0d counter %0d", h, k));
      end
      tbl_expect(WinFilterIdx, StatusWord + h, 32'(blocked[h]), $sformatf("STREAM_STATUS %0d", h));
    end
    for (int g = 0; g < UsedGates; g++) begin
      tbl_read(WinGateIdx, GateWords * g + GateStatusWord, w);
      if (w[8] != gates[g].cir) fail($sformatf("gate %0d CLOSED_INVALID_RX %0b", g, w[8]));
    end
    for (int f = 0; f < UsedFuncs; f++) begin
      for (int c = 0; c < NumRcvCounters; c++) begin
        tbl_expect(WinFrerIdx, RcvCounterWord + 8 * f + c, 32'(rcv_counts[f][c]), $sformatf(
                   "function %0d recovery counter %0d", f, c));
      end
    end

    // Clears: a write of any value to a counter, W1C of BLOCKED and of
    // CLOSED_INVALID_RX
    for (int h = 0; h < UsedEntries; h++) begin
      if ($urandom_range(1)) begin
        int k = $urandom_range(3);
        tbl_write(WinFilterIdx, CounterWord + 4 * h + k, 32'($urandom));
        counters[h][k] = 0;
        tbl_expect(WinFilterIdx, CounterWord + 4 * h + k, 0, "cleared counter");
      end
      if (blocked[h] && $urandom_range(1)) begin
        tbl_write(WinFilterIdx, StatusWord + h, 32'h0);
        tbl_expect(WinFilterIdx, StatusWord + h, 1, "STREAM_STATUS after a write of 0");
        tbl_write(WinFilterIdx, StatusWord + h, 32'h1);
        blocked[h] = 0;
      end
    end
    for (int g = 0; g < UsedGates; g++) begin
      if (gates[g].cir && $urandom_range(1)) begin
        tbl_write(WinGateIdx, GateWords * g + GateStatusWord, 32'h100);
        gates[g].cir = 0;
      end
    end
    for (int f = 0; f < UsedFuncs; f++) begin
      if ($urandom_range(1)) begin
        int c = $urandom_range(NumRcvCounters - 1);
        tbl_write(WinFrerIdx, RcvCounterWord + 8 * f + c, 32'($urandom));
        rcv_counts[f][c] = 0;
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Frame source: taps and headers as the MAC merge receive and the parser
  // give them, at 10 Gb/s word spacing
  //--------------------------------------------------------------------------
  function automatic longint word_time(frame_c f, int unsigned index);
    return f.t_first + (longint'(index) * 1707) / 1000;
  endfunction

  function automatic frame_c make_frame(int unsigned mac, longint t_first, int hdr_word);
    frame_c f = new();
    int unsigned pick = $urandom_range(99);
    int unsigned entry = $urandom_range(UsedEntries - 1);
    f.id = next_id++;
    f.mac = mac;
    f.t_first = t_first;
    f.hdr = '0;
    f.hdr.valid = 1'b1;
    if (pick < 80) begin
      // A frame of one of the programmed streams, or a near miss
      f.hdr.da = cam[entry].da;
      f.hdr.vlan_valid = cam[entry].vlan_valid;
      f.hdr.vid = cam[entry].vid;
      if ($urandom_range(9) == 0) f.hdr.vlan_valid = !f.hdr.vlan_valid;
      if ($urandom_range(9) == 0) f.hdr.vid = 12'($urandom_range(1, 3));
    end else begin
      f.hdr.da = (pick < 90) ? da_pool[$urandom_range(NumDas-1)] : {$urandom, $urandom};
      f.hdr.vlan_valid = $urandom_range(1);
      f.hdr.vid = 12'($urandom_range(1, 3));
    end
    if (!f.hdr.vlan_valid) f.hdr.vid = '0;
    f.hdr.pcp = f.hdr.vlan_valid ? 3'($urandom) : '0;
    f.hdr.rtag_valid = $urandom_range(9) != 0;
    if (f.hdr.rtag_valid) begin
      // Duplicates, reordering and the odd rogue number around the running
      // sequence number of the stream's recovery function
      int unsigned func = filters[entry].recov;
      logic [15:0] s = next_seq[func];
      int unsigned r = $urandom_range(99);
      if (r < 50) next_seq[func] = s + 1;
      else if (r < 90) s = s - 16'($urandom_range(0, 4));
      else s = s + 16'($urandom_range(2, 60));
      f.hdr.seq = s;
    end
    if (hdr_word < 0) hdr_word = 3 + int'(f.hdr.vlan_valid) + int'(f.hdr.rtag_valid);
    if ($urandom_range(99) < runt_pct) f.words = $urandom_range(hdr_word + 1, 15);
    else if ($urandom_range(9) == 0) f.words = $urandom_range(100, 380);
    else f.words = $urandom_range(16, 50);
    f.bytes = 4 * f.words - 4 - $urandom_range(3);
    f.wire_error = $urandom_range(99) < error_pct;
    f.t_hdr = word_time(f, hdr_word) + 1;
    f.t_last = word_time(f, f.words - 1);
    return f;
  endfunction

  function automatic void source_step();
    taps = '0;
    hdrs = '0;
    for (int m = 0; m < NumMacs; m++) begin
      frame_c f = gen_frame[m];
      if (f == null && sources_on && cycle >= gen_next[m] && !(pair_mode && m == MacPreempt)) begin
        f = make_frame(m, cycle, -1);
        gen_frame[m] = f;
        // Now and then the other MAC starts a frame with the header in the
        // same cycle or a few cycles later
        if (m == MacExpress && gen_frame[MacPreempt] == null && cycle >= gen_next[MacPreempt]
            && (pair_mode || $urandom_range(
                3
            ) == 0)) begin
          int unsigned offset = ($urandom_range(1) == 0) ? 0 : $urandom_range(1, 6);
          frame_c p = make_frame(
              MacPreempt, cycle + offset, 3 + int'(f.hdr.vlan_valid) + int'(f.hdr.rtag_valid)
          );
          // Mostly the other copy of the same frame, as FRER sends it
          if ($urandom_range(3) != 0) p.hdr = f.hdr;
          gen_frame[MacPreempt] = p;
        end
      end
      if (f == null) continue;
      for (int i = 0; i < f.words; i++) begin
        if (word_time(f, i) == cycle) begin
          taps[m].valid = 1'b1;
          taps[m].first = i == 0;
          taps[m].data  = 32'($urandom);
        end
      end
      if (cycle == f.t_first) f.arrival = ptp_time;
      if (cycle == f.t_hdr) begin
        hdrs[m] = f.hdr;
        dec_wait[m].push_back(f);
      end
      if (cycle >= f.t_last && cycle >= f.t_hdr) begin
        gen_frame[m] = null;
        gen_next[m]  = cycle + $urandom_range(8, 40);
      end
    end

    // Keys: express first, the other a cycle later
    if (hdrs[MacExpress].valid && hdrs[MacPreempt].valid) cov_collide++;
    for (int m = 0; m < NumMacs; m++) begin
      if (hdrs[m].valid) begin
        frame_c f = dec_wait[m][$];
        f.t_key = cycle + ((m == MacPreempt && hdrs[MacExpress].valid) ? 1 : 0);
        keyed.push_back(f);
      end
    end
  endfunction

  // Ends as the buffer gives them: with the last word, or at once for a
  // decision that comes after it. A recovery end is held until no recovery
  // request and no other recovery end is near, so that the reference sees
  // the order the recovery unit does.
  function automatic bit recovery_quiet(longint t);
    foreach (keyed[i]) begin
      frame_c k = keyed[i];
      if (k.t_key + KeyToAsk + RecoveryGuard >= t + EndToRecovery
          && k.t_key + KeyToAsk <= t + EndToRecovery + RecoveryGuard) begin
        return 0;
      end
    end
    foreach (end_times[i]) begin
      if (end_times[i] + RecoveryGuard > t && end_times[i] < t + RecoveryGuard) return 0;
    end
    return 1;
  endfunction

  function automatic void end_step();
    ends = '0;
    for (int m = 0; m < NumMacs; m++) begin
      frame_c f;
      longint due;
      if (end_wait[m].size() == 0) continue;
      f   = end_wait[m][0];
      due = f.t_last + EndLag;
      if (f.t_dec + 1 > due) due = f.t_dec + 1;
      if (cycle < due) continue;
      if (f.recov_end && !recovery_quiet(cycle)) continue;
      void'(end_wait[m].pop_front());
      f.t_end = cycle;
      if (f.t_dec + 1 > f.t_last + EndLag) begin
        f.end_good = 0;
        f.end_oversize = 0;
        cov_late++;
      end else if (f.wire_error) begin
        f.end_good = 0;
        f.end_oversize = 0;
      end else begin
        f.end_oversize = f.dec.max_sdu != 0 && f.bytes > f.dec.max_sdu;
        f.end_good = f.dec.pass && !f.end_oversize;
      end
      ends[m].valid = 1'b1;
      ends[m].good = f.end_good;
      ends[m].oversize = f.end_oversize;
      if (f.recov_end) end_times.push_back(cycle);
      model_end(f);
    end
  endfunction

  // Reference effects of an end
  longint block_due[$];
  int unsigned block_handle[$];

  function automatic void model_end(frame_c f);
    if (f.end_oversize && f.hit && !f.blocked) begin
      counters[f.handle][CntSduDiscard]++;
      cov_oversize++;
      block_due.push_back(cycle + EndToBlock);
      block_handle.push_back(f.handle);
    end
    if (f.mac == MacPreempt && f.end_good) begin
      bit v = 1;
      if (f.recov_end) v = recov_commit(f.filter.recov, f.hdr.rtag_valid, f.hdr.seq);
      verdict_expect.push_back(v);
      verdict_due.push_back(cycle + VerdictBudget);
    end else if (f.recov_end && f.end_good) begin
      void'(recov_commit(f.filter.recov, f.hdr.rtag_valid, f.hdr.seq));
    end
  endfunction

  //--------------------------------------------------------------------------
  // Pipeline of the reference and the checks, at the rising edge
  //--------------------------------------------------------------------------
  int unsigned blocked_events;
  int unsigned blocked_expected;

  always @(posedge clk) begin
    if (rst_n) begin
      // A filter write counts from its ready cycle on
      if (churn_valid && tbl_rsp[WinFilterIdx].ready) begin
        filters[churn_handle] = churn_filter;
        churn_valid = 1'b0;
        cov_churn++;
      end

      // An oversize end blocks its stream by the filter of the cycle after
      // it, from the cycle after that
      for (int i = block_due.size() - 1; i >= 0; i--) begin
        if (block_due[i] == cycle + 1 && !filters[block_handle[i]].block_oversize) begin
          block_due.delete(i);
          block_handle.delete(i);
        end else if (block_due[i] == cycle) begin
          if (!blocked[block_handle[i]]) cov_block_set++;
          blocked[block_handle[i]] = 1;
          blocked_expected++;
          block_due.delete(i);
          block_handle.delete(i);
        end
      end
      foreach (keyed[i]) begin
        automatic frame_c f = keyed[i];
        if (f.t_key + KeyToRead == cycle) model_read(f);
        if (f.t_key + KeyToAsk == cycle) model_ask(f);
        if (f.t_key + KeyToMerge == cycle) model_merge(f);
      end
      for (int i = end_times.size() - 1; i >= 0; i--) begin
        if (end_times[i] + 2 * RecoveryGuard < cycle) end_times.delete(i);
      end

      // Decisions
      for (int m = 0; m < NumMacs; m++) begin
        if (decs[m].valid) begin
          frame_c f;
          if (dec_wait[m].size() == 0) begin
            fail($sformatf("mac %0d decision without a header", m));
            continue;
          end
          f = dec_wait[m].pop_front();
          f.t_dec = cycle;
          cov_decisions++;
          if (cycle != f.t_key + KeyToDecision) begin
            fail($sformatf("frame %0d decision at %0d, key at %0d", f.id, cycle, f.t_key));
          end
          if (cycle > f.t_hdr + HeaderBudget) begin
            fail($sformatf("frame %0d decision %0d cycles after its header", f.id, cycle - f.t_hdr
                 ));
          end
          if (decs[m] != f.dec) begin
            fail($sformatf(
                 "frame %0d mac %0d decision %p, expected %p (hit %0b handle %0d)",
                 f.id,
                 m,
                 decs[m],
                 f.dec,
                 f.hit,
                 f.handle
                 ));
          end
          end_wait[m].push_back(f);
          foreach (keyed[i]) begin
            if (keyed[i] == f) begin
              keyed.delete(i);
              break;
            end
          end
        end
      end
      foreach (keyed[i]) begin
        if (keyed[i].t_key + KeyToDecision < cycle) begin
          fail($sformatf("frame %0d got no decision", keyed[i].id));
          keyed.delete(i);
          break;
        end
      end

      // Verdicts, in order and within their budget
      if (verdict.valid) begin
        if (verdict_expect.size() == 0) begin
          fail("verdict without a good preemptable end");
        end else begin
          automatic bit want = verdict_expect.pop_front();
          automatic longint latency = cycle - (verdict_due.pop_front() - VerdictBudget);
          if (latency > max_verdict_latency) max_verdict_latency = latency;
          if (verdict.pass != want)
            fail($sformatf("verdict %0b, expected %0b", verdict.pass, want));
          if (want) cov_verdict_pass++;
          else cov_verdict_discard++;
        end
      end
      if (verdict_due.size() > 0 && verdict_due[0] < cycle) begin
        fail("verdict late");
        void'(verdict_due.pop_front());
        void'(verdict_expect.pop_front());
      end

      if (evt.stream_blocked) blocked_events++;
      if (cc_req.valid) fail("config change request without a config change");
    end
    cycle <= cycle + 1;
  end

  // Arrival times at the gate lookups
  frame_c lookups[$];

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (keyed[i]) begin
        automatic frame_c f = keyed[i];
        if (f.t_key + KeyToAsk == cycle && f.hit && !f.blocked && f.filter.gate_enable) begin
          if (!u_dut.sg_lookup.valid || u_dut.sg_lookup.arrival != f.arrival
              || u_dut.sg_lookup.gate != 4'(f.filter.gate)) begin
            fail($sformatf("frame %0d gate lookup %p, arrival %p", f.id, u_dut.sg_lookup, f.arrival
                 ));
          end
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Sequence
  //--------------------------------------------------------------------------
  task automatic step();
    @(negedge clk);
    ptp_time.ns = ptp_time.ns + 2;
    if (ptp_time.ns >= NsPerSecond) begin
      ptp_time.ns  = ptp_time.ns - NsPerSecond;
      ptp_time.sec = ptp_time.sec + 1;
    end
    source_step();
    end_step();
    if (cycle > WatchdogCycles) $fatal(1, "watchdog");
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Stop the sources and let every frame end
  task automatic drain();
    sources_on = 1'b0;
    while (gen_frame[0] != null || gen_frame[1] != null || keyed.size() > 0
           || end_wait[0].size() > 0 || end_wait[1].size() > 0 || verdict_expect.size() > 0
           || block_due.size() > 0) begin
      step();
    end
    run(20);
    for (int m = 0; m < NumMacs; m++) begin
      if (dec_wait[m].size() != 0) fail($sformatf("mac %0d headers without decisions", m));
    end
  endtask

  task automatic forget_traffic();
    for (int m = 0; m < NumMacs; m++) begin
      gen_frame[m] = null;
      dec_wait[m].delete();
      end_wait[m].delete();
      gen_next[m] = cycle + $urandom_range(2, 20);
    end
    keyed.delete();
    verdict_expect.delete();
    verdict_due.delete();
    end_times.delete();
    block_due.delete();
    block_handle.delete();
  endtask

  task automatic reset_now();
    cov_reset++;
    @(negedge clk);
    rst_n = 1'b0;
    taps  = '0;
    hdrs  = '0;
    ends  = '0;
    forget_traffic();
    model_reset();
    churn_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (decs != '0 || verdict.valid) fail("outputs active in reset");
    rst_n = 1'b1;
  endtask

  task automatic phase(int unsigned cycles, bit with_churn);
    sources_on = 1'b1;
    churn_on   = with_churn;
    fork
      churn();
    join_none
    run(cycles);
    churn_on = 1'b0;
    wait (!churn_valid);
    drain();
    check_state();
  endtask

  //--------------------------------------------------------------------------
  // Directed recovery counting: frames that their stream gate discards,
  // duplicates and rogue numbers on either side of the gate, a preemptable
  // copy refused at its commit, and the first cycle a read sees a count
  //--------------------------------------------------------------------------
  localparam logic [47:0] DaOpen = 48'h0A00_0000_0001;
  localparam logic [47:0] DaShut = 48'h0A00_0000_0002;
  localparam int unsigned DirectFunc = 0;

  function automatic frame_c script_frame(int unsigned mac, logic [47:0] da, bit rtag_valid,
                                          logic [15:0] seq, int unsigned words);
    frame_c f = new();
    f.id = next_id++;
    f.mac = mac;
    f.t_first = cycle + 1;
    f.hdr = '0;
    f.hdr.valid = 1'b1;
    f.hdr.da = da;
    f.hdr.rtag_valid = rtag_valid;
    f.hdr.seq = rtag_valid ? seq : '0;
    f.words = words;
    f.bytes = 4 * words - 4;
    f.wire_error = 1'b0;
    f.t_hdr = word_time(f, 3 + int'(rtag_valid)) + 1;
    f.t_last = word_time(f, f.words - 1);
    return f;
  endfunction

  task automatic send(int unsigned mac, logic [47:0] da, bit rtag_valid, logic [15:0] seq,
                      int unsigned words, output frame_c f);
    while (gen_frame[mac] != null) step();
    f = script_frame(mac, da, rtag_valid, seq, words);
    gen_frame[mac] = f;
  endtask

  task automatic settle();
    while (gen_frame[0] != null || gen_frame[1] != null || keyed.size() > 0
           || end_wait[0].size() > 0 || end_wait[1].size() > 0 || verdict_expect.size() > 0) begin
      step();
    end
    run(40);
  endtask

  // A read of the recovery window that starts in a given cycle while the
  // frames run on
  task automatic read_at(longint start, int unsigned word, output logic [31:0] rdata);
    while (cycle < start) step();
    if (cycle != start) fail($sformatf("read meant for cycle %0d starts at %0d", start, cycle));
    tbl_req[WinFrerIdx].valid = 1'b1;
    tbl_req[WinFrerIdx].write = 1'b0;
    tbl_req[WinFrerIdx].addr  = 14'(word);
    do step(); while (!tbl_rsp[WinFrerIdx].ready);
    rdata = tbl_rsp[WinFrerIdx].rdata;
    // The request ends at the edge that takes the answer
    step();
    tbl_req[WinFrerIdx] = '0;
  endtask

  task automatic expect_rcv(int unsigned c, longint unsigned want, string what);
    if (rcv_counts[DirectFunc][c] != want) begin
      fail($sformatf("%s: model counts %0d, expected %0d", what, rcv_counts[DirectFunc][c], want));
    end
    tbl_expect(WinFrerIdx, RcvCounterWord + 8 * DirectFunc + c, 32'(want), what);
  endtask

  task automatic directed_recovery();
    frame_c f;
    logic [31:0] value;
    filter_t open_filter = '{0, 0, 1, 0, 1, DirectFunc, 1};
    filter_t shut_filter = '{0, 0, 1, 1, 1, DirectFunc, 1};
    gate_t open_gate = '{open: 1, ipv_valid: 0, ipv: '0, cir_enable: 0, cir: 0};
    gate_t shut_gate = '{open: 0, ipv_valid: 0, ipv: '0, cir_enable: 0, cir: 0};

    sources_on = 1'b0;
    for (int i = 0; i < 2; i++) begin
      cam[i] = '{valid: 1, da: i == 0 ? DaOpen : DaShut, vlan_valid: 0, vid: '0};
      tbl_write(WinCamIdx, 4 * i + 2, '0);
      tbl_write(WinCamIdx, 4 * i + 0, cam[i].da[47:16]);
      tbl_write(WinCamIdx, 4 * i + 1, {16'd0, cam[i].da[15:0]});
      tbl_write(WinCamIdx, 4 * i + 2, 32'h8000_0000);
    end
    filters[0] = open_filter;
    filters[1] = shut_filter;
    tbl_write(WinFilterIdx, FilterWord + 0, filter_word(open_filter));
    tbl_write(WinFilterIdx, FilterWord + 1, filter_word(shut_filter));
    for (int h = 0; h < 2; h++) begin
      tbl_write(WinFilterIdx, StatusWord + h, 32'h1);
      blocked[h] = 0;
    end
    gates[0] = open_gate;
    gates[1] = shut_gate;
    for (int g = 0; g < 2; g++) begin
      tbl_write(WinGateIdx, GateWords * g, gate_ctrl(gates[g]));
      tbl_write(WinGateIdx, GateWords * g + GateStatusWord, 32'h100);
    end
    recovs[DirectFunc].history_length = 8;
    recovs[DirectFunc].take_no_seq = 0;
    tbl_write(WinFrerIdx, 4 * DirectFunc, 32'h0000_0008);
    tbl_write(WinFrerIdx, 4 * DirectFunc + 1, 32'h1);
    recovs[DirectFunc].take_any  = 1;
    recovs[DirectFunc].recov_seq = 16'hFFFF;
    recovs[DirectFunc].history   = 0;
    for (int c = 0; c < NumRcvCounters; c++) begin
      tbl_write(WinFrerIdx, RcvCounterWord + 8 * DirectFunc + c, 32'h0);
      rcv_counts[DirectFunc][c] = 0;
    end

    // Behind the closed gate nothing counts and nothing changes
    send(MacExpress, DaOpen, 1, 100, 20, f);
    settle();
    send(MacExpress, DaShut, 1, 100, 20, f);
    send(MacPreempt, DaShut, 1, 200, 20, f);
    settle();
    send(MacExpress, DaShut, 0, 0, 20, f);
    send(MacPreempt, DaShut, 1, 101, 20, f);
    settle();
    expect_rcv(RcvPassed, 1, "PASSED after frames behind a closed gate");
    expect_rcv(RcvDiscarded, 0, "DISCARDED after a duplicate behind a closed gate");
    expect_rcv(RcvRogue, 0, "ROGUE after a rogue number behind a closed gate");
    expect_rcv(RcvTagless, 0, "TAGLESS after a tagless frame behind a closed gate");
    tbl_expect(WinFrerIdx, 4 * DirectFunc + 2, 32'h0000_0064, "RCV_STATE after a closed gate");
    tbl_expect(WinFrerIdx, 4 * DirectFunc + 3, 32'h0000_0001, "RCV_HISTORY after a closed gate");

    // The same frames through the open gate count once each
    send(MacExpress, DaOpen, 1, 100, 20, f);
    send(MacPreempt, DaOpen, 1, 200, 20, f);
    settle();
    send(MacExpress, DaOpen, 0, 0, 20, f);
    settle();
    expect_rcv(RcvDiscarded, 1, "DISCARDED after a duplicate");
    expect_rcv(RcvRogue, 1, "ROGUE after a rogue number");
    expect_rcv(RcvTagless, 1, "TAGLESS after a tagless frame");

    // A long preemptable copy passes its decision, a short express copy
    // decided after it ends first and commits, and the preemptable copy is
    // refused at its commit and counted there once
    send(MacPreempt, DaOpen, 1, 102, 80, f);
    while (f.t_dec == 0) step();
    send(MacExpress, DaOpen, 1, 102, 16, f);
    settle();
    expect_rcv(RcvPassed, 2, "PASSED after two copies");
    expect_rcv(RcvDiscarded, 2, "DISCARDED after a copy refused at its commit");
    expect_rcv(RcvOutOfOrder, 1, "OUT_OF_ORDER after a gap of one");
    expect_rcv(RcvLost, 2, "LOST after a gap of one in a history of 8");
    tbl_expect(WinFrerIdx, 4 * DirectFunc + 2, 32'h0000_0066, "RCV_STATE after two copies");

    // First cycle a read sees a discard counted at the decision
    for (int early = 1; early >= 0; early--) begin
      longint unsigned prior = rcv_counts[DirectFunc][RcvDiscarded];
      send(MacExpress, DaOpen, 1, 102, 20, f);
      while (f.t_dec == 0) step();
      read_at(f.t_dec + DecisionToCount - early, RcvCounterWord + 8 * DirectFunc + RcvDiscarded,
              value);
      if (value != 32'(prior + (early ? 0 : 1))) begin
        fail($sformatf(
             "DISCARDED reads %0d in a read %0d cycles after the decision",
             value,
             DecisionToCount - early
             ));
      end
      settle();
    end

    // First cycle a read sees a pass counted at the commit
    for (int early = 1; early >= 0; early--) begin
      longint unsigned prior = rcv_counts[DirectFunc][RcvPassed];
      send(MacExpress, DaOpen, 1, 16'(103 + 1 - early), 20, f);
      while (f.t_end == 0) step();
      read_at(f.t_end + EndToCount - early, RcvCounterWord + 8 * DirectFunc + RcvPassed, value);
      if (value != 32'(prior + (early ? 0 : 1))) begin
        fail($sformatf(
             "PASSED reads %0d in a read %0d cycles after the end", value, EndToCount - early));
      end
      settle();
    end
    check_state();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 0;
    ptp_time = '{sec: 48'd100, ns: 32'd999_000_000};
    time_step = 1'b0;
    cc_rsp = '0;
    taps = '0;
    hdrs = '0;
    ends = '0;
    tbl_req = '0;
    sources_on = 1'b0;
    pair_mode = 1'b0;
    runt_pct = 5;
    error_pct = 8;
    blocked_events = 0;
    max_verdict_latency = 0;
    churn_on = 1'b0;
    churn_valid = 1'b0;
    cov_churn = 0;
    blocked_expected = 0;
    foreach (next_seq[i]) next_seq[i] = 16'($urandom);
    for (int m = 0; m < NumMacs; m++) begin
      gen_next[m]  = 0;
      gen_frame[m] = null;
    end
    model_reset();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Random tables, several rounds of traffic
    for (int round = 0; round < 6; round++) begin
      program_tables();
      runt_pct  = (round == 2) ? 40 : 5;
      pair_mode = round == 4 || round == 5;
      error_pct = (round == 3) ? 30 : 8;
      phase(8_000, round % 2 == 1);
    end

    directed_recovery();

    // Reset in the middle of traffic, then more traffic
    sources_on = 1'b1;
    run($urandom_range(500, 3_000));
    reset_now();
    check_state();
    for (int round = 0; round < 3; round++) begin
      program_tables();
      pair_mode = round == 1;
      phase(8_000, round != 1);
    end

    if (blocked_events != blocked_expected) begin
      fail($sformatf("STREAM_BLOCKED events %0d, expected %0d", blocked_events, blocked_expected));
    end
    $display("frames %0d decisions %0d hit %0d blocked %0d gate closed %0d ipv %0d", next_id,
             cov_decisions, cov_hit, cov_blocked, cov_gate_closed, cov_ipv);
    $display("recovery pass %0d discard %0d verdicts pass %0d discard %0d, at most %0d cycles",
             cov_recov_pass, cov_recov_discard, cov_verdict_pass, cov_verdict_discard,
             max_verdict_latency);
    $display("oversize %0d blocks %0d late %0d both MACs %0d resets %0d table reads %0d",
             cov_oversize, cov_block_set, cov_late, cov_collide, cov_reset, cov_table);
    $display("filters rewritten under traffic %0d", cov_churn);
    $display("recovery decisions behind a closed gate %0d, commits refused %0d",
             cov_recov_uncounted, cov_commit_refused);
    if (cov_blocked == 0 || cov_gate_closed == 0 || cov_recov_discard == 0 || cov_ipv == 0
        || cov_oversize == 0 || cov_block_set == 0 || cov_verdict_discard == 0 || cov_late == 0
        || cov_collide == 0 || cov_reset == 0 || cov_churn == 0 || cov_recov_uncounted == 0
        || cov_commit_refused == 0) begin
      fail("a case was not reached");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
