// Unit testbench of the FRER recovery functions
module tb_frer_rcv;
  import omp_pkg::*;

  function automatic omp_cfg_t unit_cfg();
    omp_cfg_t cfg = OmpDefaultCfg;
    cfg.cycles_per_ms = 400;
    return cfg;
  endfunction

  localparam omp_cfg_t Cfg = unit_cfg();
  localparam realtime HalfPeriod = 0.938ns;
  localparam int unsigned NumFunc = Cfg.num_recovery;
  localparam int unsigned HistWidth = Cfg.history_length;
  localparam int unsigned CyclesPerMs = Cfg.cycles_per_ms;
  localparam longint WatchdogCycles = 400_000;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned Express = MacExpress;
  localparam int unsigned Preempt = MacPreempt;

  // Counter slots and register words
  localparam int unsigned CntPassed = 0;
  localparam int unsigned CntDiscarded = 1;
  localparam int unsigned CntOutOfOrder = 2;
  localparam int unsigned CntRogue = 3;
  localparam int unsigned CntLost = 4;
  localparam int unsigned CntTagless = 5;
  localparam int unsigned CntResets = 6;
  localparam int unsigned RegCtrl = 0;
  localparam int unsigned RegReset = 1;
  localparam int unsigned RegState = 2;
  localparam int unsigned RegHistory = 3;
  localparam int unsigned CounterBase = 'h200;

  // A register access that starts this many cycles after the cycle of the
  // answer that counts is the first to read the new count. The counts of one
  // commit reach the counter RAM one after another, lowest counter first.
  localparam int unsigned ReadAfterAnswer = 3;
  localparam int unsigned ReadAfterSecond = 4;
  localparam int unsigned ReadAfterThird = 7;

  // Op kinds as the compute stage holds them
  localparam logic [1:0] KindDecide = 2'd0;
  localparam logic [1:0] KindCommit = 2'd1;
  localparam logic [1:0] KindSweep = 2'd2;
  localparam logic [1:0] KindReset = 2'd3;

  typedef struct {
    bit                 take_any;
    bit [15:0]          recov;
    bit [HistWidth-1:0] history;
    int unsigned        remaining;
  } rec_t;

  typedef struct {
    int unsigned history_length;
    bit          take_no_sequence;
    int unsigned reset_ms;
  } conf_t;

  typedef struct {
    bit          valid;
    bit          commit;
    int unsigned mac;
    int unsigned func;
    bit          seq_valid;
    bit [15:0]   seq;
    bit          counted;
  } op_t;

  typedef enum int {
    Idle,
    Deciding,
    Decided
  } phase_e;

  typedef struct {
    int unsigned func;
    bit          seq_valid;
    bit [15:0]   seq;
  } frame_t;

  // Clock, reset and DUT
  logic          clk;
  logic          rst_n;
  omp_frer_req_t req;
  omp_frer_rsp_t rsp;
  logic          rsp_count;
  omp_frer_end_t fin;
  omp_frer_rsp_t commit;
  omp_tbl_req_t  tbl_req;
  omp_tbl_rsp_t  tbl_rsp;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  omp_frer_rcv #(
      .CFG(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .rsp_o      (rsp),
      .rsp_count_i(rsp_count),
      .end_i      (fin),
      .commit_o   (commit),
      .tbl_req_i  (tbl_req),
      .tbl_rsp_o  (tbl_rsp)
  );

  // Reference state
  rec_t   model       [NumFunc];
  conf_t  conf        [NumFunc];
  longint counts      [NumFunc] [NumCounters];
  op_t    waiting     [      $];
  op_t    entered_now;
  bit exp_rsp_valid, exp_commit_valid, exp_pass, exp_counted;
  int unsigned        exp_mac;
  int unsigned        next_visit;
  bit                 prev_write;
  int unsigned        prev_func;
  longint             visits;
  longint             cycle;
  longint             live_cycles;
  int unsigned        errors;

  // Inputs for the next cycle, set by the test before step()
  bit                 drive_req;
  op_t                next_req;
  bit                 drive_end;
  op_t                next_end;
  bit                 next_good;

  // Register access in progress
  bit                 tbl_busy;
  bit                 tbl_done;
  bit                 tbl_error;
  bit                 tbl_release;
  bit          [31:0] tbl_rdata;

  // Frames of each MAC as the classifier would hold them
  phase_e             phase       [NumMacs];
  frame_t             current     [NumMacs];
  bit                 decided_pass[NumMacs];
  bit                 reached     [NumMacs];
  longint             end_at      [NumMacs];
  frame_t             backlog     [NumMacs] [$];

  // Coverage of the cases the random traffic must reach
  int unsigned cov_queued, cov_bypass, cov_timeout, cov_sw_reset, cov_commit_refused, cov_lost;
  int unsigned cov_rogue, cov_dup, cov_tagless, cov_wrap, cov_uncounted;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // Reference algorithm
  function automatic int unsigned window(int unsigned f);
    int unsigned h = conf[f].history_length;
    if (h == 0) return 1;
    if (h > HistWidth) return HistWidth;
    return h;
  endfunction

  function automatic void clear_function(int unsigned f);
    model[f].take_any = 1'b1;
    model[f].recov = 16'hFFFF;
    model[f].history = '0;
    model[f].remaining = 0;
  endfunction

  // IEEE 802.1CB vector recovery. A decision only counts discards, and only
  // when the classifier says the frame reached recovery (its stream gate
  // passed it); a commit writes and counts when it passes.
  function automatic bit recover(int unsigned f, bit commit_op, bit seq_valid, bit [15:0] seq,
                                 bit counted = 1'b1);
    int d;
    int unsigned h = window(f);
    bit pass;
    rec_t n = model[f];
    int unsigned lost = 0;
    bit ooo = 1'b0;
    bit count_discard = commit_op || counted;

    if (!commit_op && !counted) cov_uncounted++;
    if (!seq_valid) begin
      pass = conf[f].take_no_sequence;
      if (!commit_op && counted) counts[f][CntTagless]++;
      if (commit_op && pass) begin
        model[f].remaining = conf[f].reset_ms;
        counts[f][CntPassed]++;
      end
      if (!commit_op) cov_tagless++;
      return pass;
    end

    d = int'(signed'(16'(seq - model[f].recov)));
    if (model[f].take_any) begin
      pass = 1'b1;
      n.take_any = 1'b0;
      n.recov = seq;
      n.history = HistWidth'(1);
    end else if (d >= int'(h) || d <= -int'(h)) begin
      pass = 1'b0;
      if (count_discard) counts[f][CntRogue]++;
      cov_rogue++;
    end else if (d <= 0) begin
      if (model[f].history[-d]) begin
        pass = 1'b0;
        if (count_discard) counts[f][CntDiscarded]++;
        cov_dup++;
      end else begin
        pass = 1'b1;
        n.history[-d] = 1'b1;
        ooo = 1'b1;
      end
    end else begin
      pass = 1'b1;
      ooo  = d != 1;
      for (int k = 0; k < d; k++) begin
        if (!n.history[h-1]) lost++;
        n.history = n.history << 1;
      end
      n.history[0] = 1'b1;
      n.recov = seq;
      if (seq < model[f].recov) cov_wrap++;
    end

    if (!commit_op) begin
      return pass;
    end
    if (pass) begin
      n.remaining = conf[f].reset_ms;
      model[f] = n;
      counts[f][CntPassed]++;
      if (ooo) counts[f][CntOutOfOrder]++;
      counts[f][CntLost] += lost;
      if (lost != 0) cov_lost++;
    end else begin
      cov_commit_refused++;
    end
    return pass;
  endfunction

  // Sweeper visit: count down, expire on the last tick
  function automatic void sweep(int unsigned f);
    if (model[f].take_any || conf[f].reset_ms == 0) return;
    if (model[f].remaining <= 1) begin
      clear_function(f);
      counts[f][CntResets]++;
      cov_timeout++;
    end else begin
      model[f].remaining--;
    end
  endfunction

  function automatic void reset_model();
    for (int unsigned f = 0; f < NumFunc; f++) begin
      clear_function(f);
      conf[f] = '{history_length: 32, take_no_sequence: 1'b0, reset_ms: 0};
      for (int unsigned c = 0; c < NumCounters; c++) counts[f][c] = 0;
    end
    waiting.delete();
    entered_now = '{default: 0};
    exp_rsp_valid = 1'b0;
    exp_commit_valid = 1'b0;
    exp_counted = 1'b0;
    next_visit = 0;
    prev_write = 1'b0;
    prev_func = 0;
    visits = 0;
    live_cycles = 0;
    for (int m = 0; m < NumMacs; m++) begin
      phase[m] = Idle;
      backlog[m].delete();
    end
  endfunction

  // One cycle. At the falling edge we check the answers due now, run the
  // op in the compute stage through the model, watch the register port,
  // and then drive this cycle's inputs.
  task automatic step();
    op_t dut_op;
    bit  pass;
    bit rsp_now, commit_now;
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog");
    if (!rst_n) begin
      req = '0;
      fin = '0;
      rsp_count = 1'b0;
      return;
    end
    live_cycles++;

    // A register access ends at the edge after its answer
    if (tbl_release) begin
      tbl_req = '0;
      tbl_release = 1'b0;
      tbl_busy = 1'b0;
    end

    // Answers
    if (rsp.valid !== exp_rsp_valid || (exp_rsp_valid && (rsp.mac !== exp_mac || rsp.pass !== exp_pass))) begin
      fail($sformatf(
           "decision answer %0b/%0d/%0b, expected %0b/%0d/%0b",
           rsp.valid,
           rsp.mac,
           rsp.pass,
           exp_rsp_valid,
           exp_mac,
           exp_pass
           ));
    end
    if (commit.valid !== exp_commit_valid
        || (exp_commit_valid && (commit.mac !== exp_mac || commit.pass !== exp_pass))) begin
      fail($sformatf(
           "commit answer %0b/%0d/%0b, expected %0b/%0d/%0b",
           commit.valid,
           commit.mac,
           commit.pass,
           exp_commit_valid,
           exp_mac,
           exp_pass
           ));
    end
    // The classifier says with the answer whether its counts stand
    rsp_count = exp_rsp_valid && exp_counted;
    exp_rsp_valid = 1'b0;
    exp_commit_valid = 1'b0;

    // Compute stage: a frame op in the order we predict, else a sweep or reset
    dut_op.valid = u_dut.read_q.op.valid;
    dut_op.func = u_dut.read_q.op.func;
    if (entered_now.valid) begin
      if (!dut_op.valid || u_dut.read_q.op.kind != (entered_now.commit ? KindCommit : KindDecide)
          || dut_op.func != entered_now.func) begin
        fail($sformatf(
             "op order: function %0d %s expected in the compute stage",
             entered_now.func,
             entered_now.commit ? "commit" : "decision"
             ));
      end
      pass = recover(
          entered_now.func,
          entered_now.commit,
          entered_now.seq_valid,
          entered_now.seq,
          entered_now.counted
      );
      exp_mac = entered_now.mac;
      exp_pass = pass;
      if (entered_now.commit) begin
        exp_commit_valid = 1'b1;
      end else begin
        exp_rsp_valid = 1'b1;
        exp_counted   = entered_now.counted;
        if (phase[entered_now.mac] == Deciding) begin
          phase[entered_now.mac] = Decided;
          decided_pass[entered_now.mac] = pass;
          reached[entered_now.mac] = entered_now.counted;
        end
      end
    end else if (dut_op.valid) begin
      if (u_dut.read_q.op.kind == KindSweep) begin
        if (dut_op.func != next_visit) begin
          fail($sformatf("sweeper visits function %0d, expected %0d", dut_op.func, next_visit));
        end
        next_visit = (dut_op.func + 1) % NumFunc;
        visits++;
        sweep(dut_op.func);
      end else if (u_dut.read_q.op.kind == KindReset) begin
        clear_function(dut_op.func);
        counts[dut_op.func][CntResets]++;
        cov_sw_reset++;
      end else begin
        fail("frame op in the compute stage that was never sent");
      end
    end
    if (dut_op.valid && prev_write && prev_func == dut_op.func) cov_bypass++;
    prev_write = u_dut.read_q.op.valid && u_dut.compute_write;
    prev_func  = dut_op.func;

    // Register port: configuration takes effect for ops read from now on
    if (tbl_req.valid && tbl_rsp.ready) begin
      tbl_done    = 1'b1;
      tbl_release = 1'b1;
      tbl_error = tbl_rsp.error;
      tbl_rdata = tbl_rsp.rdata;
      if (tbl_req.write && tbl_req.addr < 4 * NumFunc && tbl_req.addr % 4 == RegCtrl) begin
        conf[tbl_req.addr/4] = '{
            history_length: tbl_req.wdata[5:0],
            take_no_sequence: tbl_req.wdata[8],
            reset_ms: tbl_req.wdata[31:16]
        };
      end
      if (tbl_req.write && tbl_req.addr >= CounterBase && tbl_req.addr < 2 * CounterBase
          && tbl_req.addr % 8 != 7) begin
        counts[(tbl_req.addr-CounterBase)/8][tbl_req.addr%8] = 0;
      end
    end

    // Inputs of this cycle and the op they put into the read stage
    req = '0;
    fin = '0;
    entered_now = '{default: 0};
    if (drive_end) begin
      fin.valid = 1'b1;
      fin.mac = MacWidth'(next_end.mac);
      fin.good = next_good;
      fin.func = RecovWidth'(next_end.func);
      fin.seq_valid = next_end.seq_valid;
      fin.seq = next_end.seq;
      if (next_good) begin
        entered_now = next_end;
        entered_now.valid = 1'b1;
        entered_now.commit = 1'b1;
      end
    end
    if (drive_req) begin
      req.valid = 1'b1;
      req.mac = MacWidth'(next_req.mac);
      req.func = RecovWidth'(next_req.func);
      req.seq_valid = next_req.seq_valid;
      req.seq = next_req.seq;
      next_req.valid = 1'b1;
      next_req.commit = 1'b0;
      waiting.push_back(next_req);
    end
    if (!entered_now.valid && waiting.size() > 0) begin
      entered_now = waiting.pop_front();
    end
    if (waiting.size() > 0) cov_queued++;
    drive_req = 1'b0;
    drive_end = 1'b0;
  endtask

  // Register access, blocking
  task automatic access (bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata,
                         output bit error);
    tbl_req = '0;
    tbl_req.valid = 1'b1;
    tbl_req.write = write;
    tbl_req.addr = 14'(addr);
    tbl_req.wdata = wdata;
    tbl_busy = 1'b1;
    tbl_done = 1'b0;
    while (!tbl_done) step();
    step();
    rdata = tbl_rdata;
    error = tbl_error;
  endtask

  task automatic write_reg(int unsigned addr, bit [31:0] wdata);
    bit [31:0] rdata;
    bit error;
    access (1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("write to word 0x%0h refused", addr));
  endtask

  task automatic expect_reg(int unsigned addr, bit [31:0] value, bit error_expected = 1'b0);
    bit [31:0] rdata;
    bit error;
    access (1'b0, addr, 0, rdata, error);
    if (error != error_expected) begin
      fail($sformatf("word 0x%0h error %0b, expected %0b", addr, error, error_expected));
    end
    if (!error_expected && rdata != value) begin
      fail($sformatf("word 0x%0h reads 0x%08h, expected 0x%08h", addr, rdata, value));
    end
  endtask

  task automatic configure(int unsigned f, int unsigned history_length, bit take_no_sequence,
                           int unsigned reset_ms);
    write_reg(4 * f + RegCtrl, {16'(reset_ms), 7'd0, take_no_sequence, 2'd0, 6'(history_length)});
  endtask

  task automatic idle(int unsigned n);
    repeat (n) step();
  endtask

  // Wait for counter updates to land, then compare one function's counters
  task automatic expect_counters(int unsigned f);
    idle(40);
    for (int unsigned c = 0; c < NumCounters; c++) begin
      expect_reg(CounterBase + 8 * f + c, 32'(counts[f][c]));
    end
  endtask

  function automatic bit [31:0] state_word(int unsigned f);
    return {model[f].take_any, 15'd0, model[f].recov};
  endfunction

  // Directed frames: a decision, then after the answer an end when it passed.
  // A frame that does not reach recovery (its stream gate discarded it) is
  // decided but never ends there.
  task automatic decide(int unsigned mac, int unsigned f, bit seq_valid, bit [15:0] seq,
                        bit counted = 1'b1);
    next_req = '{
        valid: 1'b1,
        commit: 1'b0,
        mac: mac,
        func: f,
        seq_valid: seq_valid,
        seq: seq,
        counted: counted
    };
    drive_req = 1'b1;
    phase[mac] = Deciding;
    current[mac] = '{func: f, seq_valid: seq_valid, seq: seq};
    step();
  endtask

  task automatic wait_decided(int unsigned mac);
    while (phase[mac] != Decided) step();
    step();
  endtask

  task automatic finish(int unsigned mac, bit good);
    if (decided_pass[mac] && reached[mac]) begin
      next_end = '{
          valid: 1'b1,
          commit: 1'b1,
          mac: mac,
          func: current[mac].func,
          seq_valid: current[mac].seq_valid,
          seq: current[mac].seq,
          counted: 1'b1
      };
      next_good = good;
      drive_end = 1'b1;
    end
    phase[mac] = Idle;
    step();
  endtask

  task automatic frame(int unsigned mac, int unsigned f, bit seq_valid, bit [15:0] seq,
                       bit good = 1'b1, bit counted = 1'b1);
    decide(mac, f, seq_valid, seq, counted);
    wait_decided(mac);
    finish(mac, good);
    idle(2);
  endtask

  task automatic expect_pass(int unsigned mac, bit pass, string what);
    if (decided_pass[mac] != pass) fail($sformatf("%s: model says %0b", what, decided_pass[mac]));
  endtask

  // Cycles from the cycle the next step() drives to the one in which the
  // sweeper's round starts with function 0
  function automatic longint sweep_in();
    return (CyclesPerMs - (live_cycles + 1) % CyclesPerMs) % CyclesPerMs;
  endfunction

  // Directed cases
  task automatic test_wrap_timeout();
    int unsigned f = 1;
    configure(f, 8, 1'b0, 2);
    frame(Express, f, 1'b1, 16'hFFFE);
    frame(Preempt, f, 1'b1, 16'hFFFF);
    idle(CyclesPerMs);
    frame(Express, f, 1'b1, 16'h0000);
    expect_pass(Express, 1'b1, "number after the wrap");
    frame(Preempt, f, 1'b1, 16'hFFFF);
    expect_pass(Preempt, 1'b0, "copy from before the wrap");
    frame(Express, f, 1'b1, 16'h0002);
    expect_reg(4 * f + RegState, 32'h0000_0002);
    expect_reg(4 * f + RegHistory, 32'h0000_001D);
    idle(4 * CyclesPerMs);
    expect_reg(4 * f + RegState, 32'h8000_FFFF);
    expect_reg(4 * f + RegHistory, 32'h0);
    frame(Preempt, f, 1'b1, 16'h0000);
    expect_pass(Preempt, 1'b1, "old number taken after the timeout");
    expect_counters(f);
    if (counts[f][CntResets] != 1) fail("timeout did not reset the function once");
  endtask

  task automatic test_rogue_duplicate();
    int unsigned f = 2;
    configure(f, 4, 1'b0, 0);
    frame(Express, f, 1'b1, 100);
    frame(Express, f, 1'b1, 100);
    expect_pass(Express, 1'b0, "duplicate");
    frame(Preempt, f, 1'b1, 103);
    expect_pass(Preempt, 1'b1, "ahead inside the window");
    frame(Express, f, 1'b1, 101);
    expect_pass(Express, 1'b1, "late inside the window");
    frame(Preempt, f, 1'b1, 101);
    expect_pass(Preempt, 1'b0, "late duplicate");
    frame(Express, f, 1'b1, 107);
    expect_pass(Express, 1'b0, "rogue ahead");
    frame(Express, f, 1'b1, 99);
    expect_pass(Express, 1'b0, "rogue behind");
    frame(Express, f, 1'b1, 100);
    expect_pass(Express, 1'b0, "oldest in the window, seen");
    frame(Express, f, 1'b1, 102);
    expect_pass(Express, 1'b1, "oldest gap filled");
    frame(Express, f, 1'b1, 16'h8000);
    expect_pass(Express, 1'b0, "half the number space away");
    expect_reg(4 * f + RegState, 32'h0000_0067);
    expect_reg(4 * f + RegHistory, 32'h0000_000F);
    expect_counters(f);
  endtask

  task automatic test_bad_first_copy();
    int unsigned f = 3;
    configure(f, 16, 1'b0, 0);
    frame(Preempt, f, 1'b1, 50, 1'b0);
    frame(Express, f, 1'b1, 50);
    expect_pass(Express, 1'b1, "good express copy after a bad preemptable one");
    frame(Express, f, 1'b1, 51, 1'b0);
    frame(Preempt, f, 1'b1, 51);
    expect_pass(Preempt, 1'b1, "good preemptable copy after a bad express one");
    frame(Preempt, f, 1'b1, 51);
    expect_pass(Preempt, 1'b0, "third copy");
    expect_counters(f);
  endtask

  // Two copies of one number, one on each MAC, in every order of their
  // decisions and ends. An order where the preemptable frame acts while the
  // express frame is on the wire is run only when one of the two ends bad,
  // because the wire never allows it and with both good it delivers twice.
  task automatic test_overlap();
    int unsigned f = 4;
    bit [15:0] seq = 16'd1000;
    // Event order as a string of E/e (express decision/end) and P/p
    string orders[6] = '{"EePp", "PpEe", "PEep", "EPep", "EPpe", "PEpe"};
    configure(f, 32, 1'b0, 0);
    frame(Express, f, 1'b1, seq);
    foreach (orders[o]) begin
      for (int goods = 0; goods < 4; goods++) begin
        for (int tight = 0; tight < 2; tight++) begin
          bit good_e = goods[0];
          bit good_p = goods[1];
          bit wire_ok = orders[o] == "EePp" || orders[o] == "PpEe" || orders[o] == "PEep";
          if (!wire_ok && good_e && good_p) continue;
          seq++;
          for (int k = 0; k < 4; k++) begin
            byte ev = orders[o][k];
            bit last = k == 3;
            byte next_ev = last ? "x" : orders[o][k+1];
            int unsigned mac = (ev == "E" || ev == "e") ? Express : Preempt;
            bit is_end = ev == "e" || ev == "p";
            bit next_is_start = next_ev == "E" || next_ev == "P";
            if (!is_end) begin
              next_req = '{
                  valid: 1'b1,
                  commit: 1'b0,
                  mac: mac,
                  func: f,
                  seq_valid: 1'b1,
                  seq: seq,
                  counted: 1'b1
              };
              drive_req = 1'b1;
              phase[mac] = Deciding;
              current[mac] = '{func: f, seq_valid: 1'b1, seq: seq};
              step();
            end else begin
              while (phase[mac] != Decided) step();
              if (decided_pass[mac] && reached[mac]) begin
                next_end = '{
                    valid: 1'b1,
                    commit: 1'b1,
                    mac: mac,
                    func: f,
                    seq_valid: 1'b1,
                    seq: seq,
                    counted: 1'b1
                };
                next_good = mac == Express ? good_e : good_p;
                drive_end = 1'b1;
              end
              phase[mac] = Idle;
              // An end and the next decision in the same cycle
              if (tight && next_is_start) continue;
              step();
            end
          end
          idle(4);
        end
      end
    end
    expect_counters(f);
  endtask

  // A sweep that expires or counts down a function, and a decision or a
  // commit on the same function in the cycles around it. The duplicate
  // decision passes only if the expiry came first, and the commit's reload
  // decides whether the sweep expires the function.
  task automatic test_sweep_hazard();
    int unsigned f = 0;
    int unsigned offsets[6] = '{3, 2, 1, 0, CyclesPerMs - 1, CyclesPerMs - 2};
    for (int use_commit = 0; use_commit < 2; use_commit++) begin
      configure(f, 32, 1'b0, use_commit ? 2 : 1);
      foreach (offsets[i]) begin
        bit [15:0] seq = 16'(2000 + 10 * i + 100 * use_commit);
        frame(Preempt, f, 1'b1, seq);
        if (use_commit) begin
          decide(Express, f, 1'b1, 16'(seq + 1));
          wait_decided(Express);
          while (sweep_in() != longint'(offsets[i])) step();
          finish(Express, 1'b1);
        end else begin
          while (sweep_in() != longint'(offsets[i])) step();
          decide(Express, f, 1'b1, seq);
          wait_decided(Express);
          finish(Express, 1'b1);
        end
        idle(3);
        expect_reg(4 * f + RegState, state_word(f));
      end
    end
    expect_counters(f);
  endtask

  task automatic test_take_any();
    int unsigned f = 6;
    configure(f, 32, 1'b0, 0);
    frame(Express, f, 1'b1, 7);
    frame(Express, f, 1'b1, 9);
    write_reg(4 * f + RegReset, 32'h1);
    idle(3);
    expect_reg(4 * f + RegState, 32'h8000_FFFF);
    expect_reg(4 * f + RegHistory, 32'h0);
    frame(Preempt, f, 1'b1, 40000);
    expect_pass(Preempt, 1'b1, "any number after a reset");
    frame(Express, f, 1'b1, 39999);
    expect_pass(Express, 1'b1, "one behind");
    frame(Express, f, 1'b1, 9);
    expect_pass(Express, 1'b0, "number from before the reset");
    write_reg(4 * f + RegReset, 32'h0);
    expect_reg(4 * f + RegState, state_word(f));
    expect_counters(f);
  endtask

  task automatic test_tagless();
    int unsigned f = 7;
    configure(f, 32, 1'b0, 0);
    frame(Express, f, 1'b0, 0);
    expect_pass(Express, 1'b0, "tagless without TAKE_NO_SEQUENCE");
    configure(f, 32, 1'b1, 3);
    frame(Preempt, f, 1'b0, 0);
    expect_pass(Preempt, 1'b1, "tagless with TAKE_NO_SEQUENCE");
    frame(Express, f, 1'b1, 5);
    // TAKE_NO_SEQUENCE cleared between a decision and its end
    decide(Preempt, f, 1'b0, 0);
    wait_decided(Preempt);
    configure(f, 32, 1'b0, 3);
    finish(Preempt, 1'b1);
    idle(3);
    expect_reg(4 * f + RegState, 32'h0000_0005);
    expect_counters(f);
  endtask

  // Frames that their stream gate discarded reach the recovery function's
  // decision but leave no count and no state. A preemptable frame passed at
  // its decision and refused at its commit counts once.
  task automatic test_gate_discard();
    int unsigned f = 12;
    configure(f, 8, 1'b0, 0);
    frame(Express, f, 1'b1, 500);
    frame(Express, f, 1'b1, 500, 1'b1, 1'b0);
    expect_pass(Express, 1'b0, "duplicate behind a closed gate");
    frame(Preempt, f, 1'b1, 500, 1'b1, 1'b0);
    frame(Express, f, 1'b1, 600, 1'b1, 1'b0);
    expect_pass(Express, 1'b0, "rogue behind a closed gate");
    frame(Preempt, f, 1'b0, 0, 1'b1, 1'b0);
    frame(Express, f, 1'b1, 501, 1'b1, 1'b0);
    expect_pass(Express, 1'b1, "next number behind a closed gate");
    frame(Preempt, f, 1'b1, 503, 1'b1, 1'b0);
    expect_reg(4 * f + RegState, 32'h0000_01F4);
    expect_reg(4 * f + RegHistory, 32'h0000_0001);
    expect_counters(f);
    if (counts[f][CntDiscarded] != 0 || counts[f][CntRogue] != 0 || counts[f][CntTagless] != 0) begin
      fail("frame behind a closed gate counted by recovery");
    end

    // The same frames with the gate open count once each
    frame(Express, f, 1'b1, 500);
    frame(Preempt, f, 1'b1, 600);
    frame(Express, f, 1'b0, 0);

    // Preemptable copy passed early, express copy committed first
    decide(Preempt, f, 1'b1, 502);
    wait_decided(Preempt);
    expect_pass(Preempt, 1'b1, "preemptable copy at its decision");
    frame(Express, f, 1'b1, 502);
    expect_pass(Express, 1'b1, "express copy");
    finish(Preempt, 1'b1);
    idle(2);
    expect_reg(4 * f + RegState, 32'h0000_01F6);
    expect_counters(f);
    if (counts[f][CntDiscarded] != 2 || counts[f][CntRogue] != 1 || counts[f][CntTagless] != 1
        || counts[f][CntPassed] != 2) begin
      fail("gate-passed frames not counted exactly once");
    end
  endtask

  // The first cycle a register read sees a count: for a decision's discard
  // and for a commit's pass, a read that starts one cycle earlier still sees
  // the old value. The counter path is otherwise idle.
  task automatic read_raw(int unsigned addr, output bit [31:0] value);
    bit error;
    access (1'b0, addr, 0, value, error);
    if (error) fail($sformatf("read of word 0x%0h refused", addr));
  endtask

  task automatic test_count_timing();
    int unsigned f = 13;
    bit [31:0] value;
    longint prior;
    configure(f, 8, 1'b0, 0);
    frame(Express, f, 1'b1, 300);
    idle(40);
    for (int early = 1; early >= 0; early--) begin
      prior = counts[f][CntDiscarded];
      decide(Express, f, 1'b1, 300);
      repeat (2) step();
      if (!rsp.valid || rsp.pass) fail("duplicate not answered two cycles after its request");
      repeat (ReadAfterAnswer - early) step();
      read_raw(CounterBase + 8 * f + CntDiscarded, value);
      if (value != 32'(prior + (early ? 0 : 1))) begin
        fail($sformatf(
             "DISCARDED reads %0d %0d cycles after the answer", value, ReadAfterAnswer - early));
      end
      finish(Express, 1'b1);
      idle(40);
    end

    // Every commit two ahead: PASSED, OUT_OF_ORDER and one LOST bit
    configure(f, 4, 1'b0, 0);
    frame(Express, f, 1'b1, 16'(model[f].recov + 2));
    frame(Express, f, 1'b1, 16'(model[f].recov + 2));
    idle(40);
    for (int slot = 0; slot < 3; slot++) begin
      int unsigned counter = slot == 0 ? CntPassed : (slot == 1 ? CntOutOfOrder : CntLost);
      int unsigned first = slot == 0 ? ReadAfterAnswer
          : (slot == 1 ? ReadAfterSecond : ReadAfterThird);
      for (int early = 1; early >= 0; early--) begin
        bit [15:0] seq = 16'(model[f].recov + 2);
        prior = counts[f][counter];
        decide(Express, f, 1'b1, seq);
        wait_decided(Express);
        finish(Express, 1'b1);
        repeat (2) step();
        if (!commit.valid || !commit.pass) fail("commit not answered two cycles after its end");
        repeat (first - early) step();
        read_raw(CounterBase + 8 * f + counter, value);
        if (value != 32'(prior + (early ? 0 : 1))) begin
          fail($sformatf(
               "counter %0d reads %0d %0d cycles after the commit", counter, value, first - early));
        end
        idle(40);
      end
    end
    expect_counters(f);
  endtask

  task automatic test_registers();
    bit [31:0] rdata;
    bit error;
    configure(9, 6'h3F, 1'b1, 16'hBEEF);
    expect_reg(4 * 9 + RegCtrl, 32'hBEEF_013F);
    configure(9, 32, 1'b0, 0);
    expect_reg(4 * 9 + RegCtrl, 32'h0000_0020);
    expect_reg(4 * 10 + RegCtrl, 32'h0000_0020);
    expect_reg(4 * 10 + RegReset, 32'h0);
    access (1'b1, 4 * 10 + RegState, 32'h1234, rdata, error);
    if (error) fail("write to a read-only word refused");
    expect_reg(4 * 10 + RegState, 32'h8000_FFFF);
    access (1'b1, 4 * 10 + RegHistory, 32'h1234, rdata, error);
    expect_reg(4 * 10 + RegHistory, 32'h0);
    expect_reg('h100, 0, 1'b1);
    expect_reg('h1FF, 0, 1'b1);
    expect_reg(CounterBase + 7, 0, 1'b1);
    expect_reg(CounterBase + 8 * 63 + 7, 0, 1'b1);
    expect_reg('h400, 0, 1'b1);
    expect_reg('h3FFF, 0, 1'b1);
    access (1'b1, 'h100, 0, rdata, error);
    if (!error) fail("write to an undecoded word accepted");
    // Counter clear
    frame(Express, 11, 1'b1, 5);
    frame(Express, 11, 1'b1, 5);
    expect_counters(11);
    write_reg(CounterBase + 8 * 11 + CntPassed, 32'hFFFF);
    expect_counters(11);
    if (counts[11][CntDiscarded] != 1) fail("duplicate not counted");
  endtask

  // Random traffic on a few functions, two copies of each number, with
  // losses, bad ends, rogues, tagless frames, software resets and timeouts
  int unsigned active[$];
  bit [15:0] next_seq[NumFunc];

  task automatic traffic(int unsigned cycles, int unsigned min_len, bit with_resets);
    for (int unsigned n = 0; n < cycles; n++) begin
      int unsigned start_mac;
      bit do_start;
      int unsigned end_mac;
      bit do_end;
      bit express_idle = phase[Express] == Idle;

      // New numbers of a stream, usually one copy on each MAC
      if ($urandom_range(99) < 12) begin
        int unsigned f = active[$urandom_range(active.size()-1)];
        frame_t fr = '{func: f, seq_valid: 1'b1, seq: next_seq[f]};
        int unsigned pick = $urandom_range(99);
        if (pick < 3) fr.seq_valid = 1'b0;
        else if (pick < 6) fr.seq = 16'($urandom);
        else if (pick < 12) next_seq[f] += 16'($urandom_range(2, 6));
        else next_seq[f]++;
        for (int m = 0; m < NumMacs; m++) begin
          if ($urandom_range(99) < 90) backlog[m].push_back(fr);
          if ($urandom_range(99) < 3) backlog[m].push_back(fr);
        end
      end

      // End of a frame on one MAC; preemptable only while express is idle
      do_end  = 1'b0;
      end_mac = $urandom_range(1);
      for (int k = 0; k < NumMacs && !do_end; k++) begin
        int unsigned m = (end_mac + k) % NumMacs;
        if (phase[m] == Decided && cycle >= end_at[m] && (m == Express || express_idle)) begin
          do_end  = 1'b1;
          end_mac = m;
        end
      end
      if (do_end) begin
        if (decided_pass[end_mac] && reached[end_mac]) begin
          next_end = '{
              valid: 1'b1,
              commit: 1'b1,
              mac: end_mac,
              func: current[end_mac].func,
              seq_valid: current[end_mac].seq_valid,
              seq: current[end_mac].seq,
              counted: 1'b1
          };
          next_good = $urandom_range(99) < 90;
          drive_end = 1'b1;
        end
        phase[end_mac] = Idle;
      end

      // Start of a frame, one a cycle
      do_start  = 1'b0;
      start_mac = $urandom_range(1);
      for (int k = 0; k < NumMacs && !do_start; k++) begin
        int unsigned m = (start_mac + k) % NumMacs;
        if (phase[m] == Idle && !(do_end && end_mac == m) && backlog[m].size() > 0
            && (m == Express || express_idle) && $urandom_range(
                99
            ) < 30) begin
          do_start  = 1'b1;
          start_mac = m;
        end
      end
      if (do_start) begin
        frame_t fr = backlog[start_mac].pop_front();
        // Now and then the stream gate has discarded the frame
        next_req = '{
            valid: 1'b1,
            commit: 1'b0,
            mac: start_mac,
            func: fr.func,
            seq_valid: fr.seq_valid,
            seq: fr.seq,
            counted: $urandom_range(99) >= 15
        };
        drive_req = 1'b1;
        phase[start_mac] = Deciding;
        current[start_mac] = fr;
        end_at[start_mac] = cycle + $urandom_range(min_len, min_len + 30);
      end

      // Software reset of an active function now and then
      if (with_resets && !tbl_busy && $urandom_range(999) < 2) begin
        tbl_req = '0;
        tbl_req.valid = 1'b1;
        tbl_req.write = 1'b1;
        tbl_req.addr = 14'(4 * active[$urandom_range(active.size()-1)] + RegReset);
        tbl_req.wdata = 32'h1;
        tbl_busy = 1'b1;
      end
      step();
    end
  endtask

  // Let every frame end and the pipeline drain
  task automatic drain();
    while (phase[Express] != Idle || phase[Preempt] != Idle || tbl_busy) begin
      for (int m = 0; m < NumMacs; m++) begin
        if (phase[m] == Decided && !drive_end && (m == Express || phase[Express] == Idle)) begin
          if (decided_pass[m] && reached[m]) begin
            next_end = '{
                valid: 1'b1,
                commit: 1'b1,
                mac: m,
                func: current[m].func,
                seq_valid: current[m].seq_valid,
                seq: current[m].seq,
                counted: 1'b1
            };
            next_good = 1'b1;
            drive_end = 1'b1;
          end
          phase[m] = Idle;
        end
      end
      step();
    end
    idle(4);
    for (int m = 0; m < NumMacs; m++) backlog[m].delete();
  endtask

  task automatic configure_active();
    foreach (active[i]) begin
      int unsigned f = active[i];
      configure(f, $urandom_range(0, 40), $urandom_range(1), $urandom_range(3
                ) == 0 ? 0 : $urandom_range(1, 3));
      next_seq[f] = 16'($urandom);
    end
  endtask

  task automatic test_random();
    active.delete();
    for (int i = 0; i < 6; i++) active.push_back(20 + 7 * i);
    configure_active();
    traffic(20_000, 18, 1'b1);
    traffic(5_000, 3, 1'b1);

    // Reset in the middle of traffic
    repeat ($urandom_range(1, 20)) step();
    rst_n = 1'b0;
    tbl_req = '0;
    tbl_busy = 1'b0;
    tbl_release = 1'b0;
    drive_req = 1'b0;
    drive_end = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    reset_model();
    foreach (active[i]) expect_reg(4 * active[i] + RegState, 32'h8000_FFFF);
    expect_counters(active[0]);
    configure_active();
    traffic(20_000, 18, 1'b1);
    drain();

    // Timeouts off, so counters stand still while we read them
    foreach (active[i]) begin
      configure(active[i], conf[active[i]].history_length, conf[active[i]].take_no_sequence, 0);
    end
    idle(2 * CyclesPerMs);
    foreach (active[i]) begin
      expect_reg(4 * active[i] + RegState, state_word(active[i]));
      expect_reg(4 * active[i] + RegHistory, model[active[i]].history);
      expect_counters(active[i]);
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    tbl_busy = 1'b0;
    tbl_done = 1'b0;
    tbl_release = 1'b0;
    drive_req = 1'b0;
    drive_end = 1'b0;
    req = '0;
    fin = '0;
    tbl_req = '0;
    {cov_queued, cov_bypass, cov_timeout, cov_sw_reset, cov_commit_refused, cov_lost} = '0;
    {cov_rogue, cov_dup, cov_tagless, cov_wrap, cov_uncounted} = '0;
    reset_model();
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;

    test_registers();
    test_wrap_timeout();
    test_rogue_duplicate();
    test_bad_first_copy();
    test_overlap();
    test_sweep_hazard();
    test_take_any();
    test_tagless();
    test_gate_discard();
    test_count_timing();
    test_random();

    // Every function visited once a tick, no round skipped
    if (visits < (live_cycles / CyclesPerMs - 1) * NumFunc) begin
      fail($sformatf("%0d sweeper visits in %0d cycles", visits, live_cycles));
    end
    $display("queued %0d bypass %0d timeout %0d sw reset %0d commit refused %0d lost %0d",
             cov_queued, cov_bypass, cov_timeout, cov_sw_reset, cov_commit_refused, cov_lost);
    $display("rogue %0d duplicate %0d tagless %0d wrap %0d not counted %0d", cov_rogue, cov_dup,
             cov_tagless, cov_wrap, cov_uncounted);
    if (cov_queued == 0 || cov_bypass == 0 || cov_timeout == 0 || cov_sw_reset == 0
        || cov_commit_refused == 0 || cov_lost == 0 || cov_rogue == 0 || cov_dup == 0
        || cov_tagless == 0 || cov_wrap == 0 || cov_uncounted == 0) begin
      fail("a case was not reached");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
