// Unit testbench of the MAC merge transmit
module tb_mm_tx;
  import omp_pkg::*;

  localparam omp_cfg_t Cfg = '{
      main_list_depth: 512,
      sub_list_count: 16,
      sub_list_depth: 32,
      event_queue_depth: 1024,
      run_fifo_depth: 32,
      egress_lines: 4096,
      descriptors: 512,
      ingress_lines: 1024,
      max_frame_bytes: 1528,
      min_frame_bytes: 60,
      frag_step_bytes: 64,
      num_streams: 128,
      num_stream_gates: 16,
      num_recovery: 64,
      history_length: 32,
      num_seq_gen: 64,
      stream_gate_depth: 16,
      cycles_per_ms: 400,
      clock_period_ps: 1876
  };
  localparam int VerifyTimeMs = 2;
  localparam int WatchdogCycles = 20_000_000;
  localparam int CeDenominator = 533_333;

  // Clock, reset and clock enable
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tx_ce = 1'b0;
  int   ce_step = 312_500;
  int   ce_acc = 0;
  int   cycle = 0;

  always #0.938 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ce_acc + ce_step >= CeDenominator) begin
      ce_acc <= ce_acc + ce_step - CeDenominator;
      tx_ce  <= 1'b1;
    end else begin
      ce_acc <= ce_acc + ce_step;
      tx_ce  <= 1'b0;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: test hung at cycle %0d", cycle);
    end
  end

  // Device under test
  omp_mm_ctrl_t                   ctrl;
  omp_sel_cmd_t                   cmd;
  omp_mm_stat_t                   stat;
  logic                           hold = 1'b0;
  logic          [NumClasses-1:0] gates = '1;
  omp_chan_t     [   NumMacs-1:0] chan;
  omp_chan_ctl_t [   NumMacs-1:0] chan_ctl;
  logic                           verify_req = 1'b0;
  logic                           verify_rsp = 1'b0;
  omp_xgmii_t                     xgmii;
  omp_mm_info_t                   info;
  omp_mm_evt_t                    evt;

  omp_mm_tx #(
      .CFG(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .cmd_i       (cmd),
      .stat_o      (stat),
      .hold_i      (hold),
      .wire_gates_i(gates),
      .chan_i      (chan),
      .chan_ctl_o  (chan_ctl),
      .verify_req_i(verify_req),
      .verify_rsp_i(verify_rsp),
      .tx_ce_i     (tx_ce),
      .xgmii_tx_o  (xgmii),
      .info_o      (info),
      .evt_o       (evt)
  );

  // Reference CRC-32, bit by bit over bytes
  function automatic logic [31:0] crc_bytes(logic [31:0] crc, byte unsigned value);
    logic [31:0] next;
    next = crc;
    for (int b = 0; b < 8; b++) begin
      if ((next[0] ^ value[b]) == 1'b1) next = (next >> 1) ^ 32'hEDB88320;
      else next = next >> 1;
    end
    return next;
  endfunction

  function automatic logic [31:0] zlib_crc(ref byte unsigned data[$], input int count);
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    for (int n = 0; n < count; n++) crc = crc_bytes(crc, data[n]);
    return ~crc;
  endfunction

  // Frames
  class frame_c;
    int id;
    int mac;
    int tc;
    byte unsigned data[$];
    bit error;
    int underrun_at;
    bit smd;
    bit abandoned;
    function int padded();
      return (data.size() < 60) ? 60 : data.size();
    endfunction
  endclass

  int next_id = 0;
  int errors = 0;

  function automatic frame_c new_frame(int mac, int len);
    frame_c f = new();
    f.id  = next_id++;
    f.mac = mac;
    f.tc  = (mac == MacExpress) ? 6 + $urandom_range(0, 1) : $urandom_range(0, 5);
    for (int n = 0; n < len; n++) f.data.push_back(8'($urandom));
    f.error = 1'b0;
    f.underrun_at = -1;
    f.smd = 1'b0;
    f.abandoned = 1'b0;
    return f;
  endfunction

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Sink state
  byte unsigned        raw                          [$];
  bit                  in_packet = 1'b0;
  bit                  saw_error = 1'b0;
  bit                  after_term = 1'b0;
  int                  gap_bytes = 0;
  bit                  word_hold                    [$];
  bit                  word_wait                    [$];
  bit                  ce_hold = 1'b0;
  bit                  ce_wait = 1'b0;
  bit                  was_active = 1'b0;
  frame_c              open_frame;
  bit                  frame_open = 1'b0;
  int                  open_bytes = 0;
  int                  open_frag = 0;
  int                  open_num = 0;
  int                  next_num = 0;
  logic         [31:0] open_crc = 32'hFFFFFFFF;
  int                  seen_verify = 0;
  int                  seen_respond = 0;
  int                  seen_express = 0;
  int                  seen_preempt = 0;
  int                  seen_fragment = 0;
  int                  seen_error_end = 0;
  int                  seen_cuts = 0;
  int                  seen_discards = 0;
  int                  total_discards = 0;
  int                  seen_last_legal = 0;
  int                  seen_last_legal_express = 0;
  int                  seen_wait_past_last = 0;
  int                  back_gap_sum = 0;
  int                  back_gap_count = 0;
  int                  hold_rises = 0;
  int                  seen_hold_cuts = 0;
  int                  seen_express_cuts = 0;
  int                  seen_budget_cuts = 0;
  int                  start_cycle = 0;
  int                  last_verify_cycle = 0;
  int                  verify_spacing_min = 1 << 30;
  int                  verify_spacing_max = 0;
  int                  verify_rsp_at = -1;
  bit                  auto_respond = 1'b1;

  // Selection stand-in state
  frame_c              express_q                    [$];
  int                  express_ready_q              [$];
  frame_c              preempt_q                    [$];
  frame_c              sfd_expect                   [$];
  frame_c              smd_expect                   [$];
  int                  budget_expect                [$];
  bit                  tb_active = 1'b0;
  bit                  run_selection = 1'b0;
  int                  budget_mode = 0;
  int                  abandon_pct = 0;
  int                  resume_wait = 0;
  int                  resume_delay = 0;
  logic                express_waiting = 1'b0;
  frame_c              current_preempt;
  int                  suspend_count = 0;
  bit                  suspended_seen = 1'b0;
  int                  remaining_unknown = 0;
  int                  issued_express = 0;
  int                  issued_preempt = 0;
  int                  issued_abandon = 0;
  int                  issued_underrun = 0;

  function automatic int min_frag();
    return 64 * (int'(ctrl.add_frag_size) + 1) - 4;
  endfunction

  // Budget for a fragment that starts at offset start of frame f
  function automatic int pick_budget(frame_c f, int start);
    int rest;
    int whole;
    int low;
    rest  = f.padded() - start;
    whole = 12 + rest;
    if (budget_mode == 0 || $urandom_range(0, 3) == 0) return BudgetNone;
    if (!f.smd && $urandom_range(0, 2) == 0) return $urandom_range(12, whole);
    if (!f.smd || rest < min_frag() + 60) return whole + $urandom_range(0, 40);
    low = 12 + min_frag();
    if ($urandom_range(0, 4) == 0) return whole + $urandom_range(0, 8);
    return $urandom_range(low, whole + 8);
  endfunction

  // Channel models
  frame_c ch_frame          [NumMacs];
  int     ch_index          [NumMacs];
  int     ch_delay          [NumMacs];
  bit     ch_busy           [NumMacs];
  int     ch_rate_pct       [NumMacs] = '{100, 100};
  bit     exact_cuts = 1'b1;
  int     late_cuts = 0;

  function automatic omp_chan_t chan_word(int mac);
    omp_chan_t word;
    frame_c f;
    int words;
    word = '0;
    if (!ch_busy[mac] || ch_delay[mac] != 0) return word;
    f = ch_frame[mac];
    words = (f.data.size() + 3) / 4;
    if (ch_index[mac] >= words) return word;
    if (f.underrun_at >= 0 && ch_index[mac] >= f.underrun_at) return word;
    word.valid = 1'b1;
    word.first = ch_index[mac] == 0;
    word.len = LenWidth'(f.data.size());
    word.last = ch_index[mac] == words - 1;
    word.tc = 3'(f.tc);
    word.bytes = word.last ? 3'(f.data.size() - 4 * (words - 1)) : 3'd4;
    word.error = word.last && f.error;
    for (int lane = 0; lane < 4; lane++) begin
      if (4 * ch_index[mac] + lane < f.data.size()) begin
        word.data[8*lane+:8] = f.data[4*ch_index[mac]+lane];
      end
    end
    return word;
  endfunction

  task automatic channel_step();
    for (int mac = 0; mac < NumMacs; mac++) begin
      if (ch_busy[mac]) begin
        if (chan_ctl[mac].take) begin
          if (!chan[mac].valid) fail($sformatf("take without valid on channel %0d", mac));
          if (chan[mac].last) ch_busy[mac] = 1'b0;
          ch_index[mac]++;
          if ($urandom_range(1, 100) > ch_rate_pct[mac]) ch_delay[mac] = $urandom_range(2, 3);
        end
        if (chan_ctl[mac].flush) ch_busy[mac] = 1'b0;
        if (ch_delay[mac] != 0) ch_delay[mac]--;
      end else if (chan_ctl[mac].take || chan_ctl[mac].flush) begin
        fail($sformatf("take or flush on idle channel %0d", mac));
      end
    end
  endtask

  task automatic channel_load(int mac, frame_c f);
    if (ch_busy[mac]) fail($sformatf("channel %0d still busy at a start", mac));
    ch_frame[mac] = f;
    ch_index[mac] = 0;
    ch_delay[mac] = $urandom_range(1, 3);
    ch_busy[mac]  = 1'b1;
  endtask

  // A preemptable start never waits behind an express frame, so the
  // preemptable MAC is never free while the express MAC is busy
  always @(posedge clk) begin
    if (rst_n && stat.pmac_free && !stat.emac_free)
      fail("preemptable MAC free beside a busy express MAC");
  end

  // Selection stand-in and channels, one decision per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd <= '0;
      for (int mac = 0; mac < NumMacs; mac++) begin
        ch_busy[mac] = 1'b0;
        chan[mac] <= '0;
      end
      express_waiting <= 1'b0;
      suspended_seen = 1'b0;
    end else begin
      omp_sel_cmd_t next;
      bit express_ready;
      bit preempt_ready;
      channel_step();
      if (cmd.emac_start) express_waiting <= 1'b1;
      if (chan_ctl[MacExpress].take) express_waiting <= 1'b0;
      if (stat.pmac_suspended && !suspended_seen) suspend_count++;
      suspended_seen = stat.pmac_suspended;
      next = '0;
      express_ready = express_q.size() != 0 && express_ready_q[0] <= cycle;
      preempt_ready = preempt_q.size() != 0;
      if (run_selection) begin
        // With preemption active an express frame may be chosen while a
        // fragment is on the wire, but never beside a preemptable start or
        // resume that has not reached the MAC merge yet
        if (express_ready && stat.emac_free && !cmd.emac_start && !cmd.pmac_start &&
            !cmd.pmac_resume && (tb_active || (stat.pmac_free && !stat.pmac_suspended))) begin
          frame_c f;
          f = express_q.pop_front();
          void'(express_ready_q.pop_front());
          next.emac_start = 1'b1;
          next.emac_tc = 3'(f.tc);
          channel_load(MacExpress, f);
          sfd_expect.push_back(f);
          issued_express++;
        end
        if (preempt_ready && stat.pmac_free && !stat.pmac_suspended && !hold &&
            !cmd.pmac_start && !cmd.pmac_resume && !next.emac_start && !cmd.emac_start &&
            (tb_active || (stat.emac_free && !express_ready))) begin
          frame_c f;
          f = preempt_q.pop_front();
          f.smd = tb_active;
          current_preempt = f;
          next.pmac_start = 1'b1;
          next.pmac_tc = 3'(f.tc);
          next.pmac_budget = 16'(pick_budget(f, 0));
          channel_load(MacPreempt, f);
          if (f.smd) smd_expect.push_back(f);
          else sfd_expect.push_back(f);
          budget_expect.push_back(int'(next.pmac_budget));
          issued_preempt++;
          resume_wait = 0;
        end else if (stat.pmac_suspended && !cmd.pmac_resume && !cmd.pmac_abandon &&
                     !hold && seen_cuts == suspend_count && stat.emac_free &&
                     !next.emac_start && !cmd.emac_start) begin
          resume_wait++;
          if (resume_wait > resume_delay) begin
            resume_wait  = 0;
            resume_delay = $urandom_range(0, 30);
            if ($urandom_range(1, 100) <= abandon_pct) begin
              next.pmac_abandon = 1'b1;
              current_preempt.abandoned = 1'b1;
              issued_abandon++;
            end else begin
              next.pmac_resume = 1'b1;
              if (current_preempt.data.size() - open_bytes > 2000) begin
                if (stat.pmac_remaining != '1) fail("remaining bytes of a frame not yet seen");
              end else if (int'(stat.pmac_remaining) != current_preempt.padded() - open_bytes &&
                           stat.pmac_remaining != '1) begin
                fail($sformatf(
                     "pmac_remaining %0d, expected %0d",
                     stat.pmac_remaining,
                     current_preempt.padded() - open_bytes
                     ));
              end else if (stat.pmac_remaining == '1) begin
                remaining_unknown++;
              end
              next.pmac_tc = stat.pmac_tc;
              next.pmac_budget = 16'(pick_budget(current_preempt, open_bytes));
              budget_expect.push_back(int'(next.pmac_budget));
            end
          end
        end
      end
      cmd <= next;
      for (int mac = 0; mac < NumMacs; mac++) chan[mac] <= chan_word(mac);
    end
  end

  function automatic bit legal_at(frame_c f, int start, int d);
    if (!tb_active || !f.smd) return 1'b0;
    if (d % 4 != 0 || d < min_frag()) return 1'b0;
    return f.padded() - (start + d) >= 60;
  endfunction

  // Check the cut or run-through of one preemptable fragment, boundary by boundary
  task automatic check_cuts(frame_c f, int start, int d, bit cut, int budget);
    int words;
    words = d / 4;
    for (int j = 0; j <= words; j++) begin
      bit legal;
      bit budget_cut;
      bit expect_cut;
      if (!cut && j == words) break;
      legal = legal_at(f, start, 4 * j);
      budget_cut = budget != BudgetNone && !(12 + f.padded() - start <= budget) &&
          !(legal_at(f, start, 4 * j + 4) && 12 + 4 * j + 4 <= budget);
      expect_cut = legal && (word_hold[j] || word_wait[j] || budget_cut);
      if (!cut && j > 0 && word_wait[j] && !word_wait[j-1] && !legal && 4 * j >= min_frag() &&
          legal_at(
              f, start, 4 * j - 4
          ))
        seen_wait_past_last++;
      if (j < words && expect_cut && !exact_cuts) begin
        late_cuts++;
      end else if (j < words && expect_cut) begin
        fail($sformatf(
             "frame %0d: no cut at legal boundary %0d (hold %0d wait %0d budget %0d)",
             f.id,
             start + 4 * j,
             word_hold[j],
             word_wait[j],
             budget_cut
             ));
        return;
      end
      if (j == words && cut) begin
        if (!legal) fail($sformatf("frame %0d: cut at illegal boundary %0d", f.id, start + d));
        else if (!expect_cut)
          fail($sformatf(
               "frame %0d: cut at %0d without reason (len %0d budget %0d hold %0d wait %0d)",
               f.id,
               start + d,
               f.data.size(),
               budget,
               word_hold[j],
               word_wait[j]
               ));
        else if (word_wait[j]) seen_express_cuts++;
        else if (word_hold[j]) seen_hold_cuts++;
        else seen_budget_cuts++;
        if (legal && !legal_at(f, start, 4 * j + 4)) begin
          seen_last_legal++;
          if (word_wait[j] && (j == 0 || !word_wait[j-1])) seen_last_legal_express++;
        end
      end
    end
  endtask

  task automatic compare_frame(frame_c f, ref byte unsigned body[$]);
    if (body.size() != f.padded()) begin
      fail($sformatf("frame %0d: %0d bytes received, %0d expected", f.id, body.size(), f.padded()));
      return;
    end
    for (int n = 0; n < body.size(); n++) begin
      byte unsigned want;
      want = (n < f.data.size()) ? f.data[n] : 8'h00;
      if (body[n] != want) begin
        fail($sformatf("frame %0d: byte %0d is %02x, expected %02x", f.id, n, body[n], want));
        return;
      end
    end
  endtask

  task automatic end_packet();
    byte unsigned body[$];
    logic [31:0] got;
    logic [31:0] fcs;
    byte unsigned code;
    byte unsigned code6;
    int budget;
    if (raw.size() < 8) begin
      fail("short mPacket");
      return;
    end
    for (int n = 0; n < 6; n++) if (raw[n] != 8'h55) fail("bad preamble byte");
    code6 = raw[6];
    code  = raw[7];
    for (int n = 8; n < raw.size(); n++) body.push_back(raw[n]);

    // Ended with /E/
    if (saw_error) begin
      frame_c f;
      seen_error_end++;
      if (code6 != 8'h55 || code != Sfd || sfd_expect.size() == 0) begin
        fail("/E/ outside an express frame");
        return;
      end
      f = sfd_expect.pop_front();
      if (!f.error && f.underrun_at < 0) fail($sformatf("frame %0d ended with /E/", f.id));
      if (f.error && body.size() != f.data.size()) fail("error frame length");
      if (f.underrun_at >= 0 && body.size() != 4 * f.underrun_at) fail("underrun frame length");
      for (int n = 0; n < body.size() && n < f.data.size(); n++) begin
        if (body[n] != f.data[n]) begin
          fail("error frame data");
          break;
        end
      end
      return;
    end

    if (body.size() < 4) begin
      fail("mPacket without CRC");
      return;
    end
    got = {body[body.size()-1], body[body.size()-2], body[body.size()-3], body[body.size()-4]};
    repeat (4) void'(body.pop_back());

    // Verify and respond
    if (code6 == 8'h55 && (code == SmdV || code == SmdR)) begin
      if (body.size() != 60) fail("verify mPacket length");
      foreach (body[n]) if (body[n] != 0) fail("verify mPacket data");
      if (got != (zlib_crc(body, body.size()) ^ 32'hFFFF0000)) fail("verify mCRC");
      if (code == SmdV) begin
        seen_verify++;
        if (seen_verify > 1) begin
          if (start_cycle - last_verify_cycle < verify_spacing_min)
            verify_spacing_min = start_cycle - last_verify_cycle;
          if (start_cycle - last_verify_cycle > verify_spacing_max)
            verify_spacing_max = start_cycle - last_verify_cycle;
        end
        last_verify_cycle = start_cycle;
        if (auto_respond) verify_rsp_at = cycle + $urandom_range(3, 20);
      end else begin
        seen_respond++;
      end
      return;
    end

    // Express frame, or preemptable frame with preemption off
    if (code6 == 8'h55 && code == Sfd) begin
      frame_c f;
      if (sfd_expect.size() == 0) begin
        fail("unexpected SFD frame");
        return;
      end
      f = sfd_expect.pop_front();
      if (f.mac == MacPreempt) begin
        void'(budget_expect.pop_front());
      end
      if (got != zlib_crc(body, body.size())) fail($sformatf("frame %0d: bad FCS", f.id));
      compare_frame(f, body);
      if (f.mac == MacExpress) seen_express++;
      else seen_preempt++;
      return;
    end

    // Start of a preemptable frame
    if (code6 == 8'h55) begin
      int num;
      num = -1;
      for (int n = 0; n < 4; n++) if (code == SmdS[n]) num = n;
      if (num < 0) begin
        fail($sformatf("unknown start code %02x", code));
        return;
      end
      if (frame_open) begin
        if (!open_frame.abandoned)
          fail($sformatf("frame %0d dropped by a new SMD-S", open_frame.id));
        if (smd_expect.size() == 0 || smd_expect[0] != open_frame) fail("abandoned frame order");
        else void'(smd_expect.pop_front());
        frame_open = 1'b0;
        seen_discards++;
        total_discards++;
      end
      if (num != next_num) fail($sformatf("SMD-S %0d, expected %0d", num, next_num));
      next_num = (num + 1) % 4;
      if (smd_expect.size() == 0) begin
        fail("unexpected SMD-S");
        return;
      end
      open_frame = smd_expect[0];
      frame_open = 1'b1;
      open_bytes = 0;
      open_frag  = 0;
      open_num   = num;
    end else begin
      int num;
      int frag;
      num  = -1;
      frag = -1;
      for (int n = 0; n < 4; n++) begin
        if (code6 == SmdC[n]) num = n;
        if (code == FragCount[n]) frag = n;
      end
      if (num < 0 || frag < 0) begin
        fail($sformatf("unknown continuation code %02x %02x", code6, code));
        return;
      end
      if (!frame_open) begin
        fail("continuation without an open frame");
        return;
      end
      if (num != open_num || frag != open_frag) fail("continuation number or frag count");
      open_frag = (open_frag + 1) % 4;
      seen_fragment++;
    end

    // Fragment of the open frame
    begin
      byte unsigned whole[$];
      frame_c f;
      bit final_piece;
      f = open_frame;
      budget = budget_expect.pop_front();
      if (8 + body.size() + 4 > budget)
        fail($sformatf("frame %0d: fragment of %0d bytes over budget %0d", f.id, body.size(), budget
             ));
      for (int n = 0; n < open_bytes && n < f.padded(); n++)
      whole.push_back((n < f.data.size()) ? f.data[n] : 8'h00);
      foreach (body[n]) whole.push_back(body[n]);
      final_piece = got == zlib_crc(whole, whole.size());
      if (!final_piece && got != (zlib_crc(whole, whole.size()) ^ 32'hFFFF0000)) begin
        fail($sformatf("frame %0d: bad mCRC or FCS", f.id));
      end
      check_cuts(f, open_bytes, body.size(), !final_piece, budget);
      if (!final_piece) seen_cuts++;
      open_bytes += body.size();
      if (final_piece) begin
        compare_frame(f, whole);
        void'(smd_expect.pop_front());
        frame_open = 1'b0;
        seen_preempt++;
      end
    end
  endtask


  // Sink: every word taken by the PCS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet  = 1'b0;
      after_term = 1'b0;
      frame_open = 1'b0;
      next_num   = 0;
      raw.delete();
      word_hold.delete();
      word_wait.delete();
      verify_rsp <= 1'b0;
    end else begin
      if (tx_ce) begin
        bit take_hold;
        bit take_wait;
        take_hold = ce_hold;
        take_wait = ce_wait;
        ce_hold   = hold;
        ce_wait   = express_waiting || chan[MacExpress].valid;

        // Decision flags of a body word, from the cycle it was loaded
        if (in_packet && raw.size() >= 8 && (raw.size() - 8) % 4 == 0) begin
          word_hold.push_back(take_hold);
          word_wait.push_back(take_wait);
        end

        for (int lane = 0; lane < 4; lane++) begin
          logic [7:0] value;
          logic       control;
          value   = xgmii.data[8*lane+:8];
          control = xgmii.ctrl[lane];
          if (!in_packet) begin
            if (control && value == XgmiiStart) begin
              if (lane != 0) fail("start outside lane 0");
              if (after_term) begin
                if (gap_bytes < 9) fail($sformatf("gap of %0d bytes", gap_bytes));
                if (gap_bytes <= 15) begin
                  back_gap_sum += gap_bytes;
                  back_gap_count++;
                end
              end
              in_packet = 1'b1;
              start_cycle = cycle;
              saw_error = 1'b0;
              raw.delete();
              word_hold.delete();
              word_wait.delete();
              raw.push_back(8'h55);
            end else if (control && value == XgmiiIdle) begin
              gap_bytes++;
            end else begin
              fail($sformatf("unexpected byte %02x between packets", value));
            end
          end else if (control && value == XgmiiTerminate) begin
            in_packet  = 1'b0;
            after_term = 1'b1;
            gap_bytes  = 1;
            end_packet();
          end else if (control && value == XgmiiError) begin
            saw_error = 1'b1;
          end else if (control) begin
            fail($sformatf("control %02x inside a packet", value));
          end else if (saw_error) begin
            fail("data after /E/");
          end else begin
            raw.push_back(value);
          end
        end
      end
      verify_rsp <= verify_rsp_at == cycle;
    end
  end

  // Event counters
  int ev_express = 0;
  int ev_preempt = 0;
  int ev_fragment = 0;
  int ev_underrun = 0;
  int ev_verify = 0;
  int ev_hold = 0;
  int ev_overrun[NumClasses];

  bit ev_clear = 1'b0;

  always @(posedge clk) begin
    if (ev_clear) begin
      ev_clear = 1'b0;
      ev_express  <= 0;
      ev_preempt  <= 0;
      ev_fragment <= 0;
      ev_underrun <= 0;
      ev_verify   <= 0;
      ev_hold     <= 0;
      for (int c = 0; c < NumClasses; c++) ev_overrun[c] <= 0;
    end else if (rst_n) begin
      ev_express  <= ev_express + int'(evt.tx_express);
      ev_preempt  <= ev_preempt + int'(evt.tx_preempt);
      ev_fragment <= ev_fragment + int'(evt.tx_fragment);
      ev_underrun <= ev_underrun + int'(evt.underrun);
      ev_verify   <= ev_verify + int'(evt.verify_sent);
      ev_hold     <= ev_hold + int'(evt.hold);
      for (int c = 0; c < NumClasses; c++) ev_overrun[c] <= ev_overrun[c] + int'(evt.overrun[c]);
    end
  end

  // Hold requests while enabled
  bit hold_enable = 1'b0;
  bit hold_seen = 1'b0;
  int hold_timer = 0;

  always @(posedge clk) begin
    if (rst_n && hold && !hold_seen && tb_active) hold_rises++;
    hold_seen = hold;
    if (!hold_enable) begin
      hold <= 1'b0;
    end else if (hold_timer == 0) begin
      hold <= !hold;
      hold_timer = hold ? $urandom_range(200, 2500) : $urandom_range(50, 700);
    end else begin
      hold_timer--;
    end
  end

  // Sequence helpers
  task automatic clear_counts();
    seen_express = 0;
    seen_preempt = 0;
    seen_fragment = 0;
    seen_error_end = 0;
    issued_express = 0;
    issued_preempt = 0;
    issued_abandon = 0;
    issued_underrun = 0;
    seen_discards = 0;
    hold_rises = 0;
    ev_clear = 1'b1;
    @(posedge clk);
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    run_selection = 1'b0;
    hold_enable   = 1'b0;
    repeat (cycles) @(posedge clk);
    express_q.delete();
    express_ready_q.delete();
    preempt_q.delete();
    sfd_expect.delete();
    smd_expect.delete();
    budget_expect.delete();
    seen_cuts = 0;
    suspend_count = 0;
    verify_rsp_at = -1;
    clear_counts();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic bit quiet();
    return express_q.size() == 0 && preempt_q.size() == 0 && !ch_busy[0] && !ch_busy[1] &&
        stat.emac_free && stat.pmac_free && !stat.pmac_suspended && !in_packet &&
        cmd == '0 && !hold;
  endfunction

  task automatic wait_quiet(string phase);
    int waited;
    waited = 0;
    while (!quiet()) begin
      @(posedge clk);
      waited++;
      if (waited > 1_500_000) $fatal(1, "%s: traffic did not drain", phase);
    end
    repeat (60) @(posedge clk);
  endtask

  task automatic check_phase(string phase);
    if (sfd_expect.size() != 0)
      fail($sformatf("%s: %0d SFD frames missing", phase, sfd_expect.size()));
    for (int n = 0; n < smd_expect.size(); n++) begin
      if (!smd_expect[n].abandoned)
        fail($sformatf("%s: preemptable frame %0d missing", phase, smd_expect[n].id));
    end
    if (ev_express != seen_express)
      fail($sformatf("%s: tx_express %0d, seen %0d", phase, ev_express, seen_express));
    if (ev_preempt != seen_preempt)
      fail($sformatf("%s: tx_preempt %0d, seen %0d", phase, ev_preempt, seen_preempt));
    if (ev_fragment != seen_fragment)
      fail($sformatf("%s: tx_fragment %0d, seen %0d", phase, ev_fragment, seen_fragment));
    if (ev_hold != hold_rises)
      fail($sformatf("%s: hold events %0d, hold requests %0d", phase, ev_hold, hold_rises));
    if (ev_underrun != issued_underrun)
      fail($sformatf("%s: underrun %0d, issued %0d", phase, ev_underrun, issued_underrun));
    if (seen_express + seen_error_end + seen_preempt !=
        issued_express + issued_preempt - issued_abandon)
      fail($sformatf(
           "%s: %0d frames delivered, %0d sent and %0d abandoned",
           phase,
           seen_express + seen_error_end + seen_preempt,
           issued_express + issued_preempt,
           issued_abandon
           ));
    $display(
        "%s: express %0d preemptable %0d fragments %0d, cuts for express/hold/budget %0d/%0d/%0d",
        phase, seen_express, seen_preempt, seen_fragment, seen_express_cuts, seen_hold_cuts,
        seen_budget_cuts);
    $display("  last-legal cuts %0d, abandoned %0d, ended with /E/ %0d", seen_last_legal,
             issued_abandon, seen_error_end);
    clear_counts();
  endtask

  task automatic set_speed(omp_speed_e speed);
    ctrl.speed = speed;
    unique case (speed)
      Speed10G: ce_step = 312_500;
      Speed2G5: ce_step = 78_125;
      default:  ce_step = 31_250;
    endcase
  endtask

  // Mixed traffic: express frames now and then over a preemptable backlog
  task automatic traffic(int express_count, int preempt_count, int max_len, int spacing);
    int at;
    at = cycle + 20;
    for (int n = 0; n < preempt_count; n++) begin
      preempt_q.push_back(new_frame(MacPreempt, $urandom_range(1, max_len)));
    end
    for (int n = 0; n < express_count; n++) begin
      int len;
      frame_c f;
      len = ($urandom_range(0, 7) == 0) ? $urandom_range(1, 1524) : $urandom_range(1, 300);
      f   = new_frame(MacExpress, len);
      at += $urandom_range(1, spacing);
      express_q.push_back(f);
      express_ready_q.push_back(at);
    end
    run_selection = 1'b1;
  endtask

  // Test sequence
  int seed;
  omp_speed_e speeds[3] = '{Speed10G, Speed2G5, Speed1G};

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    ctrl = '0;
    ctrl.verify_time_ms = 8'(VerifyTimeMs);
    for (int c = 0; c < NumClasses; c++) ev_overrun[c] = 0;
    set_speed(Speed10G);
    // The reference CRC against the CRC-32 check value
    begin
      byte unsigned check[$];
      string text;
      text = "123456789";
      for (int n = 0; n < text.len(); n++) check.push_back(text[n]);
      if (zlib_crc(check, check.size()) != 32'hCBF43926) fail("reference CRC is wrong");
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (xgmii.ctrl != 4'hF) fail("not idle after reset");
    if (info.verify_status != VerifyInitial) fail("verify status after reset");

    // Preemption active without verification, every speed and fragment size
    ctrl.preempt_enable = 1'b1;
    ctrl.verify_disable = 1'b1;
    tb_active = 1'b1;
    repeat (5) @(posedge clk);
    if (!info.preempt_active || info.verify_status != VerifyDisabled) fail("preemption not active");
    foreach (speeds[s]) begin
      set_speed(speeds[s]);
      for (int afs = 0; afs < 4; afs++) begin
        string phase;
        int scale;
        phase = $sformatf("speed %0d afs %0d", speeds[s], afs);
        ctrl.add_frag_size = 2'(afs);
        scale = (speeds[s] == Speed10G) ? 1 : (speeds[s] == Speed2G5) ? 4 : 10;
        budget_mode = 1;
        abandon_pct = 15;
        hold_enable = 1'b1;
        traffic(160 / scale + 4, 240 / scale + 6, (speeds[s] == Speed10G) ? 1524 : 500,
                (speeds[s] == Speed10G) ? 400 : 400 * scale);
        wait_quiet(phase);
        hold_enable = 1'b0;
        check_phase(phase);
        case (speeds[s])
          Speed10G:
          if (info.hold_advance_ns != 16'((((160 + 64 * afs) * 800) + 999) / 1000))
            fail("holdAdvance");
          Speed2G5:
          if (info.hold_advance_ns != 16'((((160 + 64 * afs) * 3200) + 999) / 1000))
            fail("holdAdvance");
          default: if (info.hold_advance_ns != 16'((160 + 64 * afs) * 8)) fail("holdAdvance");
        endcase
      end
    end
    if (info.release_advance_ns != 16'd6) fail("releaseAdvance");

    // Express at every word of a preemptable frame
    foreach (speeds[s]) begin
      int step;
      int span;
      set_speed(speeds[s]);
      step = (speeds[s] == Speed10G) ? 1 : (speeds[s] == Speed2G5) ? 3 : 7;
      for (int afs = 0; afs < 4; afs++) begin
        int len;
        if (speeds[s] != Speed10G && afs > 1) continue;
        ctrl.add_frag_size = 2'(afs);
        budget_mode = 0;
        abandon_pct = 0;
        len = 200 + 64 * afs + $urandom_range(0, 80);
        // Cycles the frame takes on the wire, roughly
        case (speeds[s])
          Speed10G: span = (len + 40) * 2 / 5;
          Speed2G5: span = (len + 40) * 3 / 2;
          default:  span = (len + 40) * 9 / 2;
        endcase
        for (int offset = 0; offset < span; offset += step) begin
          frame_c f;
          preempt_q.push_back(new_frame(MacPreempt, len));
          run_selection = 1'b1;
          while (!cmd.pmac_start) @(posedge clk);
          f = new_frame(MacExpress, $urandom_range(60, 200));
          express_q.push_back(f);
          express_ready_q.push_back(cycle + offset);
          wait_quiet("sweep");
        end
        check_phase($sformatf("sweep speed %0d afs %0d", speeds[s], afs));
      end
    end

    // Slow preemptable channel: the frame length comes with the first word, so
    // cuts still fall on the first legal boundary
    set_speed(Speed10G);
    ch_rate_pct[MacPreempt] = 75;
    budget_mode = 0;
    abandon_pct = 10;
    for (int afs = 0; afs < 4; afs++) begin
      ctrl.add_frag_size = 2'(afs);
      hold_enable = 1'b1;
      traffic(150, 150, 600, 150);
      wait_quiet("slow channel");
      hold_enable = 1'b0;
      check_phase($sformatf("slow channel afs %0d", afs));
    end
    $display("slow channel: %0d cuts after the first legal boundary", late_cuts);
    ch_rate_pct[MacPreempt] = 100;
    exact_cuts = 1'b1;

    // Underrun and error ends on express frames
    ctrl.add_frag_size = 2'd1;
    foreach (speeds[s]) begin
      set_speed(speeds[s]);
      for (int n = 0; n < 12; n++) begin
        frame_c f;
        f = new_frame(MacExpress, $urandom_range(8, 300));
        if (n % 2 == 0) begin
          f.underrun_at = $urandom_range(1, (f.data.size() + 3) / 4 - 1);
          issued_underrun++;
        end else begin
          f.error = 1'b1;
        end
        express_q.push_back(f);
        express_ready_q.push_back(cycle + $urandom_range(0, 300));
        preempt_q.push_back(new_frame(MacPreempt, $urandom_range(1, 400)));
        run_selection = 1'b1;
        wait_quiet("underrun");
      end
      check_phase("underrun and error");
    end

    // Express start word on an idle link, decision to xgmii_tx_o
    foreach (speeds[s]) begin
      int worst;
      set_speed(speeds[s]);
      worst = 0;
      for (int n = 0; n < 30; n++) begin
        int started;
        int delay;
        express_q.push_back(new_frame(MacExpress, $urandom_range(1, 100)));
        express_ready_q.push_back(cycle + $urandom_range(0, 40));
        run_selection = 1'b1;
        while (!cmd.emac_start) @(posedge clk);
        started = cycle;
        delay   = ch_delay[MacExpress];
        while (!(xgmii.ctrl[0] && xgmii.data[7:0] == XgmiiStart)) @(posedge clk);
        if (cycle - started > 19 + delay)
          fail($sformatf("idle-link start after %0d cycles", cycle - started));
        // Below 10 Gb/s the start word goes out with its command
        if (speeds[s] != Speed10G && cycle - started > 1)
          fail($sformatf("idle-link start at speed %0d after %0d cycles", speeds[s], cycle - started
               ));
        if (cycle - started > worst) worst = cycle - started;
        wait_quiet("idle link");
      end
      $display("idle link, speed %0d: start word at most %0d cycles after the decision", speeds[s],
               worst);
      check_phase("idle link");
    end

    // Gate closed under a frame
    set_speed(Speed10G);
    begin
      frame_c f;
      f = new_frame(MacExpress, 200);
      f.tc = 7;
      gates[7] <= 1'b0;
      express_q.push_back(f);
      express_ready_q.push_back(cycle);
      run_selection = 1'b1;
      wait_quiet("overrun");
      if (ev_overrun[7] == 0) fail("no overrun event");
      for (int c = 0; c < 7; c++) if (ev_overrun[c] != 0) fail("overrun on an open gate");
      gates <= '1;
      check_phase("overrun");
    end

    // Preemption off: whole frames with SFD
    ctrl.preempt_enable = 1'b0;
    tb_active = 1'b0;
    repeat (5) @(posedge clk);
    if (info.preempt_active || info.verify_status != VerifyDisabled)
      fail("preemption still active");
    ctrl.verify_disable = 1'b0;
    repeat (5) @(posedge clk);
    if (info.verify_status != VerifyInitial) fail("verify status not initial");
    budget_mode = 1;
    hold_enable = 1'b1;
    set_speed(Speed2G5);
    traffic(60, 90, 800, 800);
    wait_quiet("preemption off");
    hold_enable = 1'b0;
    check_phase("preemption off");

    // Verification succeeds
    auto_respond = 1'b1;
    seen_verify  = 0;
    set_speed(Speed10G);
    ctrl.preempt_enable = 1'b1;
    begin
      int waited;
      waited = 0;
      while (info.verify_status != VerifySucceeded && waited < 20_000) begin
        @(posedge clk);
        waited++;
      end
      if (info.verify_status != VerifySucceeded || !info.preempt_active)
        fail("verification did not succeed");
      if (seen_verify != 1) fail($sformatf("%0d verify mPackets before success", seen_verify));
      if (ev_verify != 1) fail("verify_sent event");
    end
    tb_active   = 1'b1;
    budget_mode = 1;
    abandon_pct = 10;
    traffic(20, 30, 600, 400);
    wait_quiet("verified");
    check_phase("verified");

    // Verification fails after three unanswered verify mPackets
    ctrl.preempt_enable = 1'b0;
    tb_active = 1'b0;
    repeat (10) @(posedge clk);
    auto_respond = 1'b0;
    seen_verify = 0;
    verify_spacing_min = 1 << 30;
    verify_spacing_max = 0;
    clear_counts();
    ctrl.preempt_enable = 1'b1;
    begin
      int waited;
      int verify_cycles;
      int enable_period;
      int spacing_slack;
      int failed_after;
      verify_cycles = VerifyTimeMs * Cfg.cycles_per_ms;

      // Only verify mPackets are on the link here, so none waits for a frame or
      // its gap. A start word can trail the timer by the path to the wire and
      // part of an enable period, and the sink takes it up to one enable period
      // after the DUT puts it out.
      enable_period = (CeDenominator + ce_step - 1) / ce_step;
      spacing_slack = int'(TxDecisionToWire) + 2 * (enable_period - 1);

      waited = 0;
      while (info.verify_status != VerifyFailed &&
             waited < 20 * VerifyTimeMs * Cfg.cycles_per_ms) begin
        @(posedge clk);
        waited++;
        if (info.verify_status != VerifyVerifying && info.verify_status != VerifyFailed)
          fail("status while verifying");
        if (seen_verify > 0 && !in_packet && info.verify_status != VerifyFailed &&
            cycle - last_verify_cycle > verify_cycles + spacing_slack) begin
          fail($sformatf("no verify mPacket and no failed status %0d cycles after a verify start",
                         cycle - last_verify_cycle));
          break;
        end
      end
      failed_after = cycle - last_verify_cycle;

      if (info.verify_status != VerifyFailed || info.preempt_active)
        fail("verification did not fail");
      // The sink takes the last start word up to one enable period late, and the
      // status is read a cycle after it changes
      else if (failed_after < verify_cycles - (enable_period - 1) || failed_after > verify_cycles)
        fail($sformatf("failed status %0d cycles after the last verify start", failed_after));
      if (seen_verify != 3 || ev_verify != 3)
        fail($sformatf("%0d verify mPackets sent", seen_verify));
      if (verify_spacing_min < VerifyTimeMs * Cfg.cycles_per_ms)
        fail($sformatf("verify mPackets %0d cycles apart", verify_spacing_min));
      if (verify_spacing_max > verify_cycles + spacing_slack)
        fail($sformatf("verify mPackets up to %0d cycles apart", verify_spacing_max));
      if (info.verify_status == VerifyFailed && seen_verify > 1)
        $display("verify mPackets %0d to %0d cycles apart, failed status after %0d cycles",
                 verify_spacing_min, verify_spacing_max, failed_after);
    end
    traffic(10, 10, 400, 300);
    wait_quiet("failed");
    check_phase("failed");

    // One SMD-R for every SMD-V received
    seen_respond = 0;
    for (int n = 0; n < 3; n++) begin
      @(posedge clk);
      verify_req <= 1'b1;
      @(posedge clk);
      verify_req <= 1'b0;
      repeat ($urandom_range(0, 200)) @(posedge clk);
    end
    traffic(6, 6, 300, 100);
    wait_quiet("respond");
    check_phase("respond");
    if (seen_respond != 3) fail($sformatf("%0d respond mPackets for 3 SMD-V", seen_respond));

    // Reset in the middle of a frame
    ctrl.verify_disable = 1'b1;
    tb_active = 1'b1;
    for (int n = 0; n < 4; n++) begin
      traffic(4, 6, 1000, 300);
      repeat ($urandom_range(100, 3000)) @(posedge clk);
      apply_reset(3);
      repeat (2) @(posedge clk);
      if (xgmii.ctrl != 4'hF) fail("not idle after reset in a frame");
    end
    traffic(10, 10, 600, 300);
    wait_quiet("after reset");
    check_phase("after reset");

    $display("gap average %0d.%02d bytes over %0d back-to-back gaps", back_gap_sum / back_gap_count,
             (100 * back_gap_sum / back_gap_count) % 100, back_gap_count);
    if (100 * back_gap_sum < 1150 * back_gap_count || 100 * back_gap_sum > 1250 * back_gap_count)
      fail("back-to-back gaps do not average 12 bytes");
    $display("express arriving at the last legal boundary %0d, just past it %0d",
             seen_last_legal_express, seen_wait_past_last);
    if (seen_last_legal_express == 0 || seen_wait_past_last == 0)
      fail("last legal boundary not covered");
    $display(
        "%0d abandoned frames discarded by a new SMD-S, %0d resumes with the remainder unknown",
        total_discards, remaining_unknown);
    $display("%0d cycles", cycle);
    if (total_discards == 0) fail("no abandoned frame discarded");
    if (remaining_unknown != 0) fail("remainder length unknown at a resume");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
