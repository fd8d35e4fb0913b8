// Unit testbench of the egress queue manager
module tb_eq_mgr;
  import omp_pkg::*;

  localparam realtime HalfPeriod = 0.938ns;
  localparam int unsigned WatchdogCycles = 10_000_000;
  localparam int unsigned SettleCycles = 40;
  localparam int unsigned MacSduBytes = 1524;
  localparam int unsigned LenCarryBytes = 2048;
  // Cycles from a start to the first word on the channel, as for a whole frame
  localparam int unsigned FirstWordCycles = 4;

  // Frame kinds by what the queue manager must do with them
  typedef enum int {
    KindGood,
    KindSduKnown,
    KindOver,
    KindError
  } kind_e;

  typedef enum int {
    Pending,
    Delivered,
    Skipped
  } fate_e;

  class frame_c;
    int unsigned id;
    int unsigned cls;
    int unsigned len;
    bit len_valid;
    int unsigned len_field;
    bit len_carry;
    bit error;
    bit ct_eligible;
    bit ct;
    int unsigned limit;
    int unsigned size;
    kind_e kind;
    int unsigned cut_words;
    byte unsigned data[];
    // Timing seen by the scoreboard
    longint t_first;
    longint t_last;
    longint t_finish;
    bit enable_at_first;
    bit toggled;
    fate_e fate;
    bit flushed;
    bit truncated;

    function int unsigned words();
      return (len + 3) / 4;
    endfunction

    function int unsigned lines_of(int unsigned bytes);
      return (bytes + 7) / 8;
    endfunction
  endclass

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
  end

  // DUT
  omp_eq_ctrl_t ctrl;
  omp_fab_tx_req_t fab_req;
  logic fab_len_carry;
  omp_fab_tx_rsp_t fab_rsp;
  omp_head_t [NumClasses-1:0] heads;
  omp_start_t [NumMacs-1:0] starts;
  omp_chan_t [NumMacs-1:0] chans;
  omp_chan_ctl_t [NumMacs-1:0] chan_ctls;
  omp_eq_evt_t evt;

  omp_eq_mgr #(
      .CFG      (OmpDefaultCfg),
      .fab_req_t(omp_fab_tx_req_t),
      .fab_rsp_t(omp_fab_tx_rsp_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .fab_req_i      (fab_req),
      .fab_len_carry_i(fab_len_carry),
      .fab_rsp_o      (fab_rsp),
      .head_o         (heads),
      .start_i        (starts),
      .chan_o         (chans),
      .chan_ctl_i     (chan_ctls),
      .evt_o          (evt)
  );

  // Test knobs, changed by the phases
  bit [NumClasses-1:0] express_map;
  bit [NumClasses-1:0] hold_class;
  bit [NumClasses-1:0] send_class;
  bit fabric_on;
  bit use_room;
  int unsigned gap_pct;
  int unsigned frame_gap_max;
  int unsigned take_pct[NumMacs];
  int unsigned flush_pct;
  int unsigned dry_flush_pct;
  int unsigned error_pct;
  int unsigned lenvalid_pct;
  int unsigned liar_pct;
  int unsigned carry_pct;
  int unsigned early_gap;
  bit first_word_check;
  int unsigned ct_pct;
  int unsigned len_min;
  int unsigned len_max;
  bit rate_mode;
  bit long_preempt;
  bit in_reset;

  // Scoreboard state
  frame_c expect_q[NumClasses][$];
  frame_c history[NumClasses][$];
  int unsigned evt_sdu[NumClasses];
  int unsigned evt_room[NumClasses];
  int unsigned evt_error[NumClasses];
  int unsigned evt_ct_error;
  int unsigned want_ct_error;
  longint t_toggle[$];
  int unsigned next_id;
  int unsigned errors;

  // Coverage tallies, printed at the end
  int unsigned cov_sdu;
  int unsigned cov_room;
  int unsigned cov_error;
  int unsigned cov_ct_error;
  int unsigned cov_ct_started_open;
  int unsigned cov_dry;
  int unsigned cov_flush;
  int unsigned cov_flush_open;
  int unsigned cov_truncated;
  int unsigned cov_delivered;
  int unsigned cov_toggles;
  int unsigned cov_resets;
  int unsigned cov_reset_word;
  int unsigned cov_other_flowed;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // Event monitor
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (evt.drop_sdu[c]) evt_sdu[c]++;
        if (evt.drop_room[c]) evt_room[c]++;
        if (evt.drop_error[c]) evt_error[c]++;
      end
      if (evt.ct_error) evt_ct_error++;
    end
  end

  //--------------------------------------------------------------------------
  // Fabric driver
  //--------------------------------------------------------------------------
  frame_c tx_frame;
  int unsigned tx_word;
  int unsigned tx_gap;
  int unsigned tx_wait;

  function automatic frame_c make_frame(int unsigned cls);
    frame_c f = new();
    int unsigned pick;
    f.id = next_id++;
    f.cls = cls;
    f.t_last = 64'h7fff_ffff_ffff_ffff;
    pick = $urandom_range(99);
    if (long_preempt && !express_map[cls]) begin
      f.len = $urandom_range(600, 1524);
    end else if (len_min == len_max) begin
      f.len = len_min;
    end else if (pick < 30) begin
      f.len = $urandom_range(len_min, (len_min + 63 < len_max) ? len_min + 63 : len_max);
    end else if (pick < 40) begin
      f.len = $urandom_range((len_max > 40) ? len_max - 40 : len_min, len_max);
    end else begin
      f.len = $urandom_range(len_min, len_max);
    end
    f.len_valid = $urandom_range(99) < lenvalid_pct;
    f.len_field = f.len;
    // Tagged length of 2048 to 2053 bytes, stated as the carry and 0 to 5
    if ($urandom_range(99) < carry_pct) begin
      f.len = $urandom_range(LenCarryBytes, LenCarryBytes + 5);
      f.len_valid = 1'b1;
      f.len_carry = 1'b1;
      f.len_field = f.len - LenCarryBytes;
    end
    if (f.len_valid && $urandom_range(99) < liar_pct) begin
      // Longer than the fabric said, or shorter
      if ($urandom_range(1) && f.len > 8) f.len_field = f.len - $urandom_range(1, 8);
      else f.len_field = f.len + $urandom_range(0, 8);
    end
    f.error = $urandom_range(99) < error_pct;
    f.ct_eligible = $urandom_range(99) < ct_pct;
    f.data = new[f.len];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    f.data[0] = 8'(f.id);
    if (f.len > 1) f.data[1] = 8'(f.id >> 8);
    if (f.len > 2) f.data[2] = 8'(cls);
    return f;
  endfunction

  // Classify at the first word, from the control the DUT sees then
  function automatic void classify(frame_c f);
    int unsigned sdu = (ctrl.max_sdu[f.cls] == '0) ? MacSduBytes : ctrl.max_sdu[f.cls];
    int unsigned bytes;
    f.ct = f.ct_eligible && ctrl.ct_enable[f.cls];
    f.enable_at_first = ctrl.enable;
    f.size = ctrl.size[f.cls];
    f.limit = f.len_valid ? f.len_field : sdu;
    if (f.len_valid && (f.len_carry || f.len_field > sdu)) begin
      f.kind = KindSduKnown;
    end else if (f.len > f.limit) begin
      f.kind = KindOver;
      // Word that goes past the limit
      bytes = 0;
      f.cut_words = 0;
      for (int w = 0; w < f.words(); w++) begin
        bytes += (w == f.words() - 1) ? f.len - 4 * w : 4;
        if (bytes > f.limit) begin
          f.cut_words = w;
          break;
        end
      end
    end else if (f.error) begin
      f.kind = KindError;
    end else begin
      f.kind = KindGood;
    end
    f.fate = Pending;
  endfunction

  function automatic int unsigned pick_class();
    int unsigned c;
    for (int tries = 0; tries < 64; tries++) begin
      c = $urandom_range(NumClasses - 1);
      if (send_class[c] && (!use_room || fab_rsp.room[c])) return c;
    end
    return NumClasses;
  endfunction

  // Drive at the falling edge from what the DUT shows after the rising edge
  task automatic fabric_step();
    fab_req = '0;
    fab_len_carry = 1'b0;
    if (!fabric_on && tx_frame == null) return;
    if (tx_frame == null) begin
      int unsigned c;
      if (tx_gap > 0) begin
        tx_gap--;
        return;
      end
      c = pick_class();
      if (c == NumClasses) return;
      tx_frame = make_frame(c);
      tx_word  = 0;
    end
    // Words 2 and 3 each wait early_gap cycles, so a frame has one line
    // written for a while
    if ((tx_word == 2 || tx_word == 3) && tx_wait < early_gap) begin
      tx_wait++;
      return;
    end
    if (tx_word > 0 && $urandom_range(99) < gap_pct) return;
    fab_req.valid = 1'b1;
    fab_req.first = tx_word == 0;
    fab_req.last = tx_word == tx_frame.words() - 1;
    fab_req.tc = TcWidth'(tx_frame.cls);
    fab_req.ct_eligible = tx_frame.ct_eligible;
    fab_req.len_valid = tx_frame.len_valid;
    fab_req.len = LenWidth'(tx_frame.len_field);
    fab_req.bytes = fab_req.last ? 3'(tx_frame.len - 4 * tx_word) : 3'd4;
    fab_req.error = fab_req.last && tx_frame.error;
    for (int b = 0; b < 4; b++) begin
      if (4 * tx_word + b < tx_frame.len) fab_req.data[8*b+:8] = tx_frame.data[4*tx_word+b];
    end
    fab_len_carry = tx_frame.len_carry;
    if (!fab_req.first) begin
      fab_req.tc  = TcWidth'($urandom);
      fab_req.len = LenWidth'($urandom);
      fab_len_carry = 1'($urandom);
    end
  endtask

  // Handshake at the rising edge
  task automatic fabric_accept();
    if (!(fab_req.valid && fab_rsp.ready)) return;
    tx_wait = 0;
    if (tx_word == 0) begin
      classify(tx_frame);
      tx_frame.t_first = cycle;
      expect_q[tx_frame.cls].push_back(tx_frame);
      history[tx_frame.cls].push_back(tx_frame);
    end
    if (fab_req.last) begin
      tx_frame.t_last = cycle;
      tx_frame = null;
      tx_gap = $urandom_range(frame_gap_max);
    end else begin
      tx_word++;
    end
  endtask

  //--------------------------------------------------------------------------
  // MAC sinks
  //--------------------------------------------------------------------------
  typedef struct {
    bit busy;
    int unsigned cls;
    longint t_start;
    int unsigned head_len;
    bit head_ct;
    frame_c frame;
    int unsigned taken;
    int flush_at;
    int unsigned dry;
    int dry_limit;
    int unsigned rate_acc;
    longint t_first_word;
    int open_id;
    int unsigned open_words;
    int unsigned lead;
    bit first_late;
  } sink_t;

  sink_t sink[NumMacs];
  longint rate_last_take[NumMacs];
  int unsigned rate_frames;
  int unsigned rate_words;
  longint rate_t0;
  int unsigned rate_underruns;
  int unsigned rate_max_restart;
  int unsigned rate_idle_slots;
  int unsigned rate_max_first;
  int unsigned ct_first_max;

  // Identify a started frame from its first word, skipping dropped ones
  function automatic frame_c identify(int unsigned c, logic [31:0] word);
    while (expect_q[c].size() > 0) begin
      frame_c f = expect_q[c][0];
      bit match = 1'b1;
      for (int b = 0; b < 4 && b < f.len; b++) begin
        if (word[8*b+:8] != f.data[b]) match = 1'b0;
      end
      if (match && !(f.kind == KindSduKnown) && !(f.kind == KindOver && (!f.ct || f.cut_words == 0))
          && !(f.kind == KindError && !f.ct)) begin
        void'(expect_q[c].pop_front());
        return f;
      end
      f.fate = Skipped;
      void'(expect_q[c].pop_front());
    end
    return null;
  endfunction

  function automatic int unsigned deliver_words(frame_c f);
    return (f.kind == KindOver) ? f.cut_words : f.words();
  endfunction

  task automatic sink_word(int m, omp_chan_t w);
    sink_t s = sink[m];
    frame_c f;
    int unsigned last_index;
    if (s.taken == 0) begin
      f = identify(s.cls, w.data);
      if (f == null) begin
        fail($sformatf("mac %0d class %0d: started frame matches nothing sent", m, s.cls));
        sink[m].busy = 1'b0;
        return;
      end
      sink[m].frame = f;
      sink[m].t_first_word = cycle;
      f.fate = Delivered;
      cov_delivered++;
      if (!f.enable_at_first && !toggled_near(f.t_first, f.t_first))
        fail($sformatf("frame %0d sent while the queues were stopped came out", f.id));
      // Head rules
      if (!f.ct && s.t_start <= f.t_last)
        fail($sformatf("frame %0d offered before its last word", f.id));
      if (f.ct != s.head_ct)
        fail($sformatf("frame %0d cut_through %0d offered %0d", f.id, f.ct, s.head_ct));
      if (!f.ct && s.head_len != f.len)
        fail($sformatf("frame %0d head len %0d, expected %0d", f.id, s.head_len, f.len));
      if (!f.ct && w.len != LenWidth'(f.len))
        fail($sformatf("frame %0d channel len %0d, expected %0d", f.id, w.len, f.len));
      if (f.ct && s.head_len != f.len && s.head_len != f.limit)
        fail($sformatf(
             "frame %0d head len %0d, expected %0d or %0d", f.id, s.head_len, f.len, f.limit));
      if (f.ct && s.t_start <= f.t_last) cov_ct_started_open++;
      if (s.open_id == int'(f.id) && s.open_words < ctrl.ct_threshold)
        fail($sformatf(
             "frame %0d started with %0d words in, threshold %0d",
             f.id,
             s.open_words,
             ctrl.ct_threshold
             ));
    end
    f = sink[m].frame;
    last_index = deliver_words(f) - 1;
    if (!w.valid) fail("took an invalid word");
    if (w.tc != TcWidth'(s.cls)) fail($sformatf("frame %0d tc %0d", f.id, w.tc));
    if (w.first != (s.taken == 0))
      fail($sformatf("frame %0d first flag at word %0d", f.id, s.taken));
    if (s.taken > last_index) begin
      fail($sformatf("frame %0d longer than %0d words", f.id, last_index + 1));
    end else begin
      for (int b = 0; b < 4; b++) begin
        int unsigned i = 4 * s.taken + b;
        if (i < f.len && (!w.last || b < w.bytes) && w.data[8*b+:8] != f.data[i])
          fail($sformatf(
               "frame %0d byte %0d is %02x, expected %02x", f.id, i, w.data[8*b+:8], f.data[i]));
      end
    end
    if (w.last != (s.taken == last_index))
      fail($sformatf(
           "frame %0d last flag %0d at word %0d of %0d", f.id, w.last, s.taken, last_index + 1));
    if (w.last) begin
      bit want_error = (f.kind == KindOver) || (f.kind == KindError);
      int unsigned want_bytes = (f.kind == KindOver) ? 4 : f.len - 4 * last_index;
      if (w.error != want_error) fail($sformatf("frame %0d error flag %0d", f.id, w.error));
      if (w.bytes != 3'(want_bytes))
        fail($sformatf("frame %0d bytes %0d, expected %0d", f.id, w.bytes, want_bytes));
      if (f.kind == KindError) begin
        want_ct_error++;
        cov_ct_error++;
      end
      if (f.kind == KindOver) cov_truncated++;
      f.t_finish   = cycle;
      sink[m].busy = 1'b0;
      if (rate_mode && m == MacExpress) begin
        rate_frames++;
        rate_last_take[m] = cycle;
      end
      // Wire slots of the FCS, the gap and the next preamble
      sink[m].lead = 6;
    end else if (w.error) begin
      fail($sformatf("frame %0d error flag before its end", f.id));
    end
    sink[m].taken++;
  endtask

  // One sink cycle: start, take, flush
  task automatic sink_step(int m);
    bit rate_slot = 1'b0;
    starts[m] = '0;
    chan_ctls[m] = '0;
    // First express word, cut-through or not. The MAC merge does not wait for
    // it below 10 Gb/s.
    if (first_word_check && m == MacExpress && sink[m].busy && sink[m].taken == 0 && !sink[m].first_late) begin
      if (chans[m].valid) begin
        if (cycle - sink[m].t_start > ct_first_max) ct_first_max = cycle - sink[m].t_start;
      end else if (cycle - sink[m].t_start > FirstWordCycles) begin
        sink[m].first_late = 1'b1;
        fail($sformatf(
             "class %0d cut_through %0d: no first word %0d cycles after its start",
             sink[m].cls,
             sink[m].head_ct,
             FirstWordCycles
             ));
      end
    end
    // 10 Gb/s clock enable: 312.5 M of 533 M cycles
    if (rate_mode && m == MacExpress) begin
      sink[m].rate_acc += 586;
      rate_slot = sink[m].rate_acc >= 1000;
      if (rate_slot) sink[m].rate_acc -= 1000;
      if (rate_slot && !sink[m].busy && rate_last_take[m] != 0) begin
        if (sink[m].lead > 0) sink[m].lead--;
        else rate_idle_slots++;
      end
      if (sink[m].busy && sink[m].taken == 0 && chans[m].valid && sink[m].t_first_word == 0) begin
        sink[m].t_first_word = cycle;
        if (cycle - sink[m].t_start > rate_max_first) rate_max_first = cycle - sink[m].t_start;
      end
    end
    if (!sink[m].busy) begin
      for (int c = NumClasses - 1; c >= 0; c--) begin
        if (express_map[c] == (m == MacExpress) && heads[c].valid && !hold_class[c]) begin
          starts[m].valid = 1'b1;
          starts[m].tc = TcWidth'(c);
          sink[m].busy = 1'b1;
          sink[m].cls = c;
          sink[m].t_start = cycle;
          sink[m].head_len = heads[c].len;
          sink[m].head_ct = heads[c].cut_through;
          sink[m].frame = null;
          sink[m].taken = 0;
          sink[m].flush_at = -1;
          sink[m].dry = 0;
          sink[m].dry_limit = 300;
          sink[m].t_first_word = 0;
          sink[m].first_late = 1'b0;
          sink[m].open_id = -1;
          if (long_preempt && rate_mode && m == MacExpress && sink[m].lead < 6) sink[m].lead = 6;
          if (tx_frame != null && tx_frame.cls == c && tx_word > 0) begin
            sink[m].open_id = tx_frame.id;
            sink[m].open_words = tx_word;
          end
          if ($urandom_range(99) < flush_pct) sink[m].flush_at = $urandom_range(1, 40);
          if ($urandom_range(99) < dry_flush_pct) sink[m].dry_limit = $urandom_range(0, 6);
          // The express MAC flushes only on an underrun, which a store-and-forward
          // frame never has
          if (m == MacExpress && !heads[c].cut_through) begin
            sink[m].flush_at  = -1;
            sink[m].dry_limit = -1;
          end
          if (rate_mode && m == MacExpress && rate_frames > 0) begin
            if (cycle - rate_last_take[m] > rate_max_restart)
              rate_max_restart = cycle - rate_last_take[m];
          end
          break;
        end
      end
      return;
    end
    // Take pace: a random share, or the 10 Gb/s clock enable in rate mode
    begin
      bit slot;
      if (rate_mode && m == MacExpress) begin
        slot = rate_slot;
        if (slot && sink[m].lead > 0) begin
          sink[m].lead--;
          slot = 1'b0;
        end else if (slot && sink[m].taken == 0 && !chans[m].valid) begin
          rate_underruns++;
          fail("first word late at the 10 Gb/s rate");
        end
      end else begin
        slot = $urandom_range(99) < take_pct[m];
      end
      if (sink[m].taken > 0 && sink[m].flush_at >= 0 && sink[m].taken >= sink[m].flush_at) begin
        chan_ctls[m].flush = 1'b1;
        sink[m].frame.flushed = 1'b1;
        sink[m].frame.t_finish = cycle;
        if (sink[m].frame.t_last >= cycle) cov_flush_open++;
        cov_flush++;
        sink[m].busy = 1'b0;
      end else if (slot && chans[m].valid) begin
        chan_ctls[m].take = 1'b1;
        sink[m].dry = 0;
        if (rate_mode && m == MacExpress) rate_words++;
        sink_word(m, chans[m]);
      end else if (slot && sink[m].taken > 0) begin
        // Ran dry in the middle of a frame
        sink[m].dry++;
        cov_dry++;
        if (rate_mode && m == MacExpress) rate_underruns++;
        if (rate_mode && m == MacExpress)
          fail($sformatf("frame %0d ran dry at the 10 Gb/s rate", sink[m].frame.id));
        if (sink[m].dry_limit >= 0 && sink[m].dry > sink[m].dry_limit) begin
          chan_ctls[m].flush = 1'b1;
          sink[m].frame.flushed = 1'b1;
          sink[m].frame.t_finish = cycle;
          if (sink[m].frame.t_last >= cycle) cov_flush_open++;
          cov_flush++;
          sink[m].busy = 1'b0;
        end
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Accounting at quiet points
  //--------------------------------------------------------------------------
  function automatic bit toggled_near(longint t0, longint t1);
    foreach (t_toggle[i]) begin
      if (t_toggle[i] + SettleCycles >= t0 && t_toggle[i] <= t1 + SettleCycles) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A room drop needs a class that could have been full when the frame came
  function automatic bit room_plausible(frame_c f);
    int unsigned size = f.size;
    int unsigned slots = size / 8;
    int unsigned lines = 0;
    int unsigned frames = 0;
    int unsigned need = f.lines_of(f.limit);
    if (!f.enable_at_first || toggled_near(f.t_first, f.t_first)) return 1'b1;
    for (int i = 0; i < history[f.cls].size(); i++) begin
      frame_c o = history[f.cls][i];
      bit holds;
      if (o == f) break;
      // A flushed frame keeps its lines until its last word is written
      if (o.fate == Delivered)
        holds = ((o.t_finish > o.t_last) ? o.t_finish : o.t_last) + SettleCycles > f.t_first;
      else if (o.ct && (o.kind == KindError || o.kind == KindOver)) holds = 1'b1;
      else holds = o.t_last + SettleCycles > f.t_first;
      if (holds) begin
        lines += o.lines_of(o.len > o.limit ? o.limit : o.len);
        frames++;
      end
    end
    return lines + need > size || frames >= slots;
  endfunction

  task automatic account(string where);
    for (int c = 0; c < NumClasses; c++) begin
      int unsigned sdu_min = 0, sdu_opt = 0, room_min = 0, room_opt = 0, err_opt = 0;
      int unsigned lost = 0;
      for (int i = 0; i < expect_q[c].size(); i++) expect_q[c][i].fate = Skipped;
      expect_q[c].delete();
      for (int i = 0; i < history[c].size(); i++) begin
        frame_c f = history[c][i];
        bit near = toggled_near(f.t_first, f.t_last) || f.toggled;
        if (f.fate == Delivered) begin
          if (f.kind == KindOver) sdu_min++;
          continue;
        end
        if (near) begin
          lost++;
          continue;
        end
        if (!f.enable_at_first) begin
          room_min++;
          continue;
        end
        unique case (f.kind)
          KindGood: begin
            room_min++;
            if (!room_plausible(f)) begin
              $display("frame %0d t_first %0d t_last %0d limit %0d size %0d ct %0d", f.id,
                       f.t_first, f.t_last, f.limit, f.size, f.ct);
              for (int k = 0; k < history[c].size() && history[c][k] != f; k++) begin
                frame_c o = history[c][k];
                if (o.t_finish + 400 > f.t_first || o.fate != Delivered)
                  $display(
                      "  prior %0d kind %0d fate %0d ct %0d len %0d limit %0d first %0d last %0d finish %0d flushed %0d",
                      o.id,
                      o.kind,
                      o.fate,
                      o.ct,
                      o.len,
                      o.limit,
                      o.t_first,
                      o.t_last,
                      o.t_finish,
                      o.flushed
                  );
              end
            end
            if (!room_plausible(f))
              fail($sformatf(
                   "%s: class %0d frame %0d (%0d bytes) dropped with room to spare",
                   where,
                   c,
                   f.id,
                   f.len
                   ));
          end
          KindSduKnown: sdu_min++;
          KindOver: begin
            sdu_opt++;
            room_opt++;
          end
          KindError: begin
            err_opt++;
            room_opt++;
          end
          default: ;
        endcase
      end
      if (evt_sdu[c] < sdu_min || evt_sdu[c] > sdu_min + sdu_opt + lost
          || evt_room[c] < room_min || evt_room[c] > room_min + room_opt + lost
          || evt_error[c] > err_opt + lost
          || evt_sdu[c] + evt_room[c] + evt_error[c] < sdu_min + room_min + sdu_opt + err_opt
          || evt_sdu[c] + evt_room[c] + evt_error[c] > sdu_min + room_min + sdu_opt + err_opt + lost)
        fail($sformatf(
             {
               "%s: class %0d events sdu %0d room %0d error %0d do not fit ",
               "sdu %0d+%0d room %0d+%0d error %0d lost %0d"
             },
             where,
             c,
             evt_sdu[c],
             evt_room[c],
             evt_error[c],
             sdu_min,
             sdu_opt,
             room_min,
             room_opt,
             err_opt,
             lost
             ));
      cov_sdu += evt_sdu[c];
      cov_room += evt_room[c];
      cov_error += evt_error[c];
      evt_sdu[c]   = 0;
      evt_room[c]  = 0;
      evt_error[c] = 0;
      history[c].delete();
    end
    if (evt_ct_error != want_ct_error)
      fail($sformatf("%s: %0d ct_error events, expected %0d", where, evt_ct_error, want_ct_error));
    evt_ct_error  = 0;
    want_ct_error = 0;
    t_toggle.delete();
  endtask

  //--------------------------------------------------------------------------
  // Cycle loop
  //--------------------------------------------------------------------------
  always @(negedge clk) begin
    if (in_reset) begin
      fab_req = '0;
      fab_len_carry = 1'b0;
      starts = '0;
      chan_ctls = '0;
    end else begin
      fabric_step();
      for (int m = 0; m < NumMacs; m++) sink_step(m);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !in_reset) fabric_accept();
  end

  function automatic bit any_head();
    for (int c = 0; c < NumClasses; c++) begin
      if (heads[c].valid) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Idle until nothing moves: no frame on the fabric, no sink busy, no head
  task automatic drain(string where);
    int unsigned quiet = 0;
    fabric_on  = 1'b0;
    hold_class = '0;
    while (quiet < 200) begin
      @(posedge clk);
      if (cycle % 50000 == 0)
        $display(
            "[%0d] drain %s: tx %0d sinks %0d %0d heads %0d",
            cycle,
            where,
            tx_frame != null,
            sink[0].busy,
            sink[1].busy,
            any_head()
        );
      if (tx_frame == null && !sink[0].busy && !sink[1].busy && !any_head()) quiet++;
      else quiet = 0;
    end
    account(where);
    $display("[%0d] %s done, %0d frames delivered so far, %0d errors", cycle, where, cov_delivered,
             errors);
  endtask

  task automatic run_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic default_ctrl();
    ctrl = '0;
    ctrl.enable = 1'b1;
    ctrl.ct_threshold = 8'd8;
    for (int c = 0; c < NumClasses; c++) begin
      ctrl.base[c] = 12'(512 * c);
      ctrl.size[c] = 13'd512;
      ctrl.max_sdu[c] = 11'd1524;
    end
  endtask

  task automatic default_knobs();
    express_map = 8'b1110_0000;
    hold_class = '0;
    send_class = '1;
    fabric_on = 1'b1;
    use_room = 1'b0;
    gap_pct = 10;
    frame_gap_max = 6;
    take_pct[0] = 70;
    take_pct[1] = 50;
    flush_pct = 3;
    dry_flush_pct = 20;
    error_pct = 5;
    lenvalid_pct = 50;
    liar_pct = 3;
    carry_pct = 0;
    early_gap = 0;
    first_word_check = 1'b0;
    ct_pct = 60;
    len_min = 1;
    len_max = 1524;
    rate_mode = 1'b0;
    long_preempt = 1'b0;
  endtask

  // No errors, liars or flushes, for phases that count every frame
  task automatic fault_free_knobs();
    error_pct = 0;
    liar_pct = 0;
    flush_pct = 0;
    dry_flush_pct = 0;
  endtask

  // Stop the fabric, let the held queues fill up, then release and drain
  task automatic release_held(input string label);
    fabric_on = 1'b0;
    while (tx_frame != null) run_cycles(1);
    run_cycles(40);
    hold_class = '0;
    drain(label);
  endtask

  // Reset in traffic, then a word offered in the first cycle after it
  task automatic phase_reset_in_traffic();
    default_knobs();
    fabric_on = 1'b1;
    run_cycles($urandom_range(2000, 6000));
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    fab_req = '0;
    starts = '0;
    chan_ctls = '0;
    repeat (3) @(negedge clk);
    for (int c = 0; c < NumClasses; c++) begin
      expect_q[c].delete();
      history[c].delete();
      evt_sdu[c]   = 0;
      evt_room[c]  = 0;
      evt_error[c] = 0;
    end
    evt_ct_error = 0;
    want_ct_error = 0;
    tx_frame = null;
    tx_gap = 0;
    tx_wait = 0;
    sink[0].busy = 1'b0;
    sink[1].busy = 1'b0;
    // Release just after a rising edge, so the next falling edge offers a
    // first word that the following rising edge must take
    @(posedge clk);
    #1ps;
    rst_n = 1'b1;
    in_reset = 1'b0;
    cov_resets++;
    @(negedge clk);
    #1ps;
    if (fab_rsp.ready && fab_req.valid && fab_req.first) cov_reset_word++;
    else fail("no word offered and taken in the first cycle after reset");
    run_cycles($urandom_range(3000, 6000));
    drain("reset in traffic");
  endtask

  task automatic phase_random(int unsigned n);
    default_knobs();
    ctrl.ct_threshold = 8'($urandom_range(0, 20));
    run_cycles(n);
    drain("random traffic");
  endtask

  // One class fills while a second keeps flowing
  task automatic phase_full_queue();
    int unsigned full_cls = $urandom_range(0, 4);
    int unsigned flow_cls = $urandom_range(5, 7);
    int unsigned flowed;
    default_knobs();
    send_class = '0;
    send_class[full_cls] = 1'b1;
    send_class[flow_cls] = 1'b1;
    hold_class[full_cls] = 1'b1;
    error_pct = 0;
    liar_pct = 0;
    frame_gap_max = 2;
    flowed = cov_delivered;
    run_cycles(50000);
    if (cov_delivered - flowed < 20) fail("the flowing class stalled beside a full one");
    else cov_other_flowed++;
    drain("full queue");
  endtask

  // Q_MAX_SDU drops, known and found while receiving
  task automatic phase_sdu();
    default_knobs();
    for (int c = 0; c < NumClasses; c++) ctrl.max_sdu[c] = 11'($urandom_range(40, 300));
    ctrl.ct_enable = 8'b1110_0000;
    len_max = 360;
    liar_pct = 10;
    run_cycles(60000);
    drain("max sdu");
    for (int c = 0; c < NumClasses; c++) ctrl.max_sdu[c] = 11'd1524;
    ctrl.ct_enable = '0;
  endtask

  // Q_MAX_SDU 2041 to 2047 needs 256 lines. One class is held while it
  // fills, first with frames of no stated length and then with stated lengths
  // of 2041 to 2047, so only frames that really fit may be admitted.
  task automatic phase_sdu_full_lines();
    int unsigned cls = $urandom_range(0, 7);
    int unsigned first_id;
    default_knobs();
    send_class = '0;
    send_class[cls] = 1'b1;
    hold_class[cls] = 1'b1;
    ctrl.max_sdu[cls] = 11'($urandom_range(2041, 2047));
    fault_free_knobs();
    ct_pct = 0;
    gap_pct = 0;
    frame_gap_max = 0;
    lenvalid_pct = 0;
    len_min = 60;
    len_max = 400;
    first_id = next_id;
    while (next_id - first_id < 60) run_cycles(1);
    release_held("sdu of 256 lines, no length");
    default_knobs();
    send_class = '0;
    send_class[cls] = 1'b1;
    hold_class[cls] = 1'b1;
    fault_free_knobs();
    ct_pct = 0;
    lenvalid_pct = 100;
    len_min = 2041;
    len_max = 2047;
    ctrl.max_sdu[cls] = 11'd2047;
    run_cycles(8000);
    release_held("stated lengths of 256 lines");
    ctrl.max_sdu[cls] = 11'd1524;
  endtask

  // Tagged lengths past 2047 bytes on an express cut-through class with
  // Q_MAX_SDU 2047. Frames of 256 lines that fit fill the queue, first while
  // the class is held and then while it flows, and every long frame must
  // count as DROP_SDU however full the queue is.
  task automatic phase_len_carry();
    int unsigned cls = 7;
    int unsigned first_id;
    for (int round = 0; round < 2; round++) begin
      default_knobs();
      send_class = '0;
      send_class[cls] = 1'b1;
      hold_class[cls] = round == 0;
      ctrl.max_sdu[cls] = 11'd2047;
      ctrl.ct_enable = '0;
      ctrl.ct_enable[cls] = 1'b1;
      ctrl.ct_threshold = 8'($urandom_range(0, 8));
      fault_free_knobs();
      ct_pct = 100;
      gap_pct = 0;
      frame_gap_max = 0;
      take_pct[MacExpress] = 100;
      lenvalid_pct = 100;
      len_min = 2041;
      len_max = 2047;
      carry_pct = 50;
      first_id = next_id;
      while (next_id - first_id < 48) run_cycles(1);
      release_held(round == 0 ? "tagged lengths past 2047, held" :
                                "tagged lengths past 2047, flowing");
    end
    ctrl.max_sdu[cls] = 11'd1524;
    ctrl.ct_enable = '0;
    ctrl.ct_threshold = 8'd8;
    carry_pct = 0;
  endtask

  // Cut-through frames whose first line is written well before their second,
  // at every threshold up to 8 words. The reader stays a line behind the
  // writer, and a started frame must still have its first word on the
  // channel as soon as a whole frame would.
  task automatic phase_ct_first_word();
    int unsigned first_id;
    for (int threshold = 0; threshold <= 8; threshold++) begin
      default_knobs();
      send_class = 8'b1000_0001;
      ctrl.ct_enable = 8'b1110_0000;
      ctrl.ct_threshold = 8'(threshold);
      fault_free_knobs();
      ct_pct = 100;
      gap_pct = 0;
      frame_gap_max = 20;
      take_pct[MacExpress] = 100;
      len_min = 20;
      len_max = 200;
      early_gap = $urandom_range(8, 30);
      first_word_check = 1'b1;
      first_id = next_id;
      while (next_id - first_id < 40) run_cycles(1);
      drain($sformatf("first cut-through word, threshold %0d", threshold));
    end
    $display("FIRST word at most %0d cycles after a start", ct_first_max);
    first_word_check = 1'b0;
    early_gap = 0;
    ctrl.ct_enable = '0;
    ctrl.ct_threshold = 8'd8;
  endtask

  // Q_MAX_SDU 0 leaves the MAC's largest SDU as the limit
  task automatic phase_sdu_zero();
    default_knobs();
    ctrl.max_sdu   = '0;
    ctrl.ct_enable = 8'b1110_0000;
    run_cycles(60000);
    drain("max sdu 0");
    for (int c = 0; c < NumClasses; c++) ctrl.max_sdu[c] = 11'd1524;
    ctrl.ct_enable = '0;
  endtask

  // Cut-through from slow sources, with errors and underrun flushes
  task automatic phase_cut_through();
    default_knobs();
    ctrl.ct_enable = 8'b1110_0000;
    ctrl.ct_threshold = 8'($urandom_range(0, 12));
    send_class = 8'b1110_0001;
    gap_pct = 60;
    error_pct = 20;
    ct_pct = 90;
    dry_flush_pct = 40;
    take_pct[0] = 95;
    run_cycles(60000);
    drain("cut-through");
  endtask

  // Enable low with queued frames, frames while low, new partitions
  task automatic phase_enable_toggle();
    int unsigned base;
    default_knobs();
    ctrl.ct_enable = 8'b1110_0000;
    hold_class = '1;
    run_cycles(3000);
    fabric_on = 1'b0;
    while (tx_frame != null) @(posedge clk);
    run_cycles(10);
    hold_class = '0;
    @(negedge clk);
    ctrl.enable = 1'b0;
    t_toggle.push_back(cycle);
    for (int c = 0; c < NumClasses; c++) begin
      for (int i = 0; i < expect_q[c].size(); i++) expect_q[c][i].toggled = 1'b1;
    end
    cov_toggles++;
    // The offers fall at the edge that stops the queues, so selection never
    // meets a stopped queue with an offered head
    @(posedge clk);
    #1ps;
    if (any_head()) fail("head offered in the first cycle of stopped queues");
    fabric_on = 1'b1;
    run_cycles(2000);
    for (int c = 0; c < NumClasses; c++) begin
      if (heads[c].valid) fail("head offered while the queues are stopped");
    end
    // New partitions, of unequal sizes
    base = 0;
    for (int c = 0; c < NumClasses; c++) begin
      int unsigned size = (c == NumClasses - 1) ? 4096 - base : $urandom_range(64, 700);
      if (base + size > 4096) size = 4096 - base;
      ctrl.base[c] = 12'(base);
      ctrl.size[c] = 13'(size);
      base += size;
    end
    @(negedge clk);
    ctrl.enable = 1'b1;
    t_toggle.push_back(cycle);
    run_cycles(20000);
    drain("enable toggle");
  endtask

  // Back-to-back 64-byte frames on one express class at 10 Gb/s
  task automatic phase_rate();
    default_knobs();
    send_class = 8'b1000_0000;
    use_room = 1'b1;
    len_min = 60;
    len_max = 60;
    gap_pct = 0;
    frame_gap_max = 0;
    error_pct = 0;
    liar_pct = 0;
    ct_pct = 0;
    flush_pct = 0;
    dry_flush_pct = 0;
    rate_mode = 1'b1;
    rate_frames = 0;
    rate_words = 0;
    rate_underruns = 0;
    rate_max_restart = 0;
    rate_max_first = 0;
    sink[MacExpress].lead = 6;
    rate_last_take[MacExpress] = 0;
    run_cycles(500);
    rate_idle_slots = 0;
    rate_t0 = cycle;
    rate_words = 0;
    rate_frames = 0;
    run_cycles(40000);
    $display("RATE %0d frames of 15 words in %0d cycles, %0.5f frames a cycle against %0.5f",
             rate_frames, cycle - rate_t0, real'(rate_frames) / real'(cycle - rate_t0),
             0.586 / 21.0);
    $display(
        "RATE first word %0d cycles after start at most, next start %0d cycle after the last take at most, %0d idle wire slots, %0d underruns",
        rate_max_first, rate_max_restart, rate_idle_slots, rate_underruns);
    if (rate_underruns != 0) fail("underrun at the 10 Gb/s rate");
    if (rate_max_restart > 1) fail("next start later than the cycle after the last take");
    rate_mode = 1'b0;
    drain("rate");
  endtask

  // Express frames at the 10 Gb/s rate beside a preemptable channel that is
  // drained as fast as words come, as the MAC merge's lookahead does
  task automatic phase_rate_beside_preempt();
    default_knobs();
    express_map = 8'b1000_0000;
    send_class = 8'b1000_0001;
    use_room = 1'b1;
    len_min = 60;
    len_max = 60;
    long_preempt = 1'b1;
    gap_pct = 0;
    frame_gap_max = 0;
    error_pct = 0;
    liar_pct = 0;
    ct_pct = 0;
    flush_pct = 0;
    dry_flush_pct = 0;
    take_pct[MacPreempt] = 100;
    rate_mode = 1'b1;
    rate_frames = 0;
    rate_underruns = 0;
    sink[MacExpress].lead = 6;
    rate_last_take[MacExpress] = 0;
    run_cycles(40000);
    $display("RATE beside preemptable: %0d express frames, %0d underruns", rate_frames,
             rate_underruns);
    if (rate_frames < 100) fail("too few express frames beside the preemptable channel");
    if (rate_underruns != 0) fail("express underrun beside the preemptable channel");
    rate_mode = 1'b0;
    long_preempt = 1'b0;
    drain("rate beside preemptable");
  endtask

  // Cycles from the last word accepted to a head offer, on an empty queue
  bit     lat_armed;
  longint lat_head_cycle;

  always @(posedge clk) begin
    if (lat_armed && heads[2].valid) begin
      lat_head_cycle = cycle;
      lat_armed = 1'b0;
    end
  end

  task automatic phase_head_latency();
    longint shortest;
    longint longest;
    default_knobs();
    send_class = 8'b0000_0100;
    hold_class = 8'b0000_0100;
    error_pct = 0;
    liar_pct = 0;
    ct_pct = 0;
    gap_pct = 0;
    flush_pct = 0;
    dry_flush_pct = 0;
    fabric_on = 1'b0;
    shortest = 1000;
    longest = 0;
    run_cycles(20);
    for (int n = 0; n < 60; n++) begin
      frame_c f;
      lat_armed = 1'b1;
      fabric_on = 1'b1;
      while (tx_frame == null) @(posedge clk);
      f = tx_frame;
      fabric_on = 1'b0;
      while (lat_armed) @(posedge clk);
      if (lat_head_cycle - f.t_last < shortest) shortest = lat_head_cycle - f.t_last;
      if (lat_head_cycle - f.t_last > longest) longest = lat_head_cycle - f.t_last;
      hold_class = '0;
      while (heads[2].valid || sink[MacPreempt].busy) @(posedge clk);
      hold_class = 8'b0000_0100;
      run_cycles($urandom_range(1, 4));
    end
    $display("HEAD offered %0d to %0d cycles after the last word was accepted", shortest, longest);
    if (longest > 5) fail($sformatf("head offered %0d cycles after the last word", longest));
    drain("head latency");
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test hung at cycle %0d", cycle);
  end

  initial begin
    errors = 0;
    next_id = 0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    fab_req = '0;
    starts = '0;
    chan_ctls = '0;
    default_ctrl();
    default_knobs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    phase_rate();
    phase_rate_beside_preempt();
    phase_head_latency();
    phase_random(400000);
    repeat (4) phase_full_queue();
    repeat (4) phase_sdu();
    repeat (4) phase_sdu_full_lines();
    repeat (4) phase_len_carry();
    repeat (2) phase_sdu_zero();
    repeat (6) phase_cut_through();
    phase_ct_first_word();
    repeat (6) phase_enable_toggle();
    repeat (6) phase_reset_in_traffic();
    phase_random(400000);

    $display("COVER delivered %0d sdu %0d room %0d error %0d ct_error %0d truncated %0d",
             cov_delivered, cov_sdu, cov_room, cov_error, cov_ct_error, cov_truncated);
    $display("COVER ct started open %0d dry %0d flush %0d flush open %0d toggles %0d resets %0d",
             cov_ct_started_open, cov_dry, cov_flush, cov_flush_open, cov_toggles, cov_resets);
    $display("COVER reset word %0d other class flowed %0d", cov_reset_word, cov_other_flowed);
    if (cov_sdu == 0 || cov_room == 0 || cov_error == 0 || cov_ct_error == 0
        || cov_truncated == 0 || cov_ct_started_open == 0 || cov_dry == 0 || cov_flush_open == 0
        || cov_toggles == 0 || cov_reset_word == 0 || cov_other_flowed == 0)
      fail("a cover point was not reached");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
