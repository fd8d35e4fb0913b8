// Unit testbench of the MAC merge receive
module tb_mm_rx;
  import omp_pkg::*;

  localparam omp_cfg_t Cfg = OmpDefaultCfg;
  localparam int MaxData = Cfg.max_frame_bytes - 4;
  localparam int WatchdogCycles = 4_000_000;
  localparam int CeDenominator = 533_333;
  localparam int TapBytes = 16;

  typedef enum int {
    EvExpress,
    EvPreempt,
    EvFragment,
    EvAssemblyOk,
    EvAssemblyError,
    EvSmdError,
    EvFcsError,
    EvMcrcError,
    EvShort,
    EvOversize,
    EvCodeError,
    EvBadPreamble,
    EvVerifyReq,
    EvVerifyRsp,
    EvCount
  } ev_e;

  // Clock, reset and clock enable
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rx_ce = 1'b0;
  int   ce_step = 312_500;
  int   ce_acc = 0;
  int   cycle = 0;
  bit   ce_force = 1'b0;

  always #0.938 clk = ~clk;

  // Wire symbols, every mPacket starting on a word boundary
  typedef struct {
    byte unsigned data;
    bit ctrl;
  } sym_t;

  sym_t       wire_q                [$];
  omp_xgmii_t xgmii = XgmiiIdleWord;

  function automatic omp_xgmii_t pop_word();
    omp_xgmii_t word;
    word = XgmiiIdleWord;
    for (int n = 0; n < 4; n++) begin
      if (wire_q.size() != 0) begin
        sym_t s;
        s = wire_q.pop_front();
        word.data[8*n+:8] = s.data;
        word.ctrl[n] = s.ctrl;
      end
    end
    return word;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ce_force) begin
      rx_ce <= 1'b1;
      xgmii <= pop_word();
    end else if (ce_acc + ce_step >= CeDenominator) begin
      ce_acc <= ce_acc + ce_step - CeDenominator;
      rx_ce  <= 1'b1;
      xgmii  <= pop_word();
    end else begin
      ce_acc <= ce_acc + ce_step;
      rx_ce  <= 1'b0;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: test hung at cycle %0d", cycle);
    end
  end

  // Device under test
  omp_rx_word_t  [NumMacs-1:0] words;
  omp_rx_tap_t   [NumMacs-1:0] taps;
  logic                        verify_req;
  logic                        verify_rsp;
  omp_mmrx_evt_t               evt;

  omp_mm_rx #(
      .CFG(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .xgmii_rx_i  (xgmii),
      .rx_ce_i     (rx_ce),
      .words_o     (words),
      .taps_o      (taps),
      .verify_req_o(verify_req),
      .verify_rsp_o(verify_rsp),
      .evt_o       (evt)
  );

  // Reference CRC-32, bit by bit over bytes
  function automatic logic [31:0] crc_byte(logic [31:0] crc, byte unsigned value);
    logic [31:0] next;
    next = crc;
    for (int b = 0; b < 8; b++) begin
      if ((next[0] ^ value[b]) == 1'b1) next = (next >> 1) ^ 32'hEDB88320;
      else next = next >> 1;
    end
    return next;
  endfunction

  function automatic logic [31:0] zlib_crc(input byte unsigned data[$]);
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    foreach (data[n]) crc = crc_byte(crc, data[n]);
    return ~crc;
  endfunction

  function automatic void push_word32(inout byte unsigned data[$], input logic [31:0] value);
    for (int n = 0; n < 4; n++) data.push_back(value[8*n+:8]);
  endfunction

  // Expected results
  int errors = 0;
  int expected_events[EvCount];
  int seen_events[EvCount];

  typedef struct {
    byte unsigned data[$];
    bit discarded;
    int id;
  } expect_t;

  expect_t expect_q[NumMacs][$];

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $time, text);
  endfunction

  function automatic void expect_event(ev_e ev);
    expected_events[ev]++;
  endfunction

  // Reference receiver, written from the receive rules: one mPacket at a time
  bit           model_open = 1'b0;
  int           model_num = 0;
  int           model_expect = 0;
  byte unsigned model_frame        [$];
  int           model_frame_id = 0;

  function automatic int smd_s_index(byte unsigned code);
    for (int n = 0; n < 4; n++) if (code == SmdS[n]) return n;
    return -1;
  endfunction

  function automatic int smd_c_index(byte unsigned code);
    for (int n = 0; n < 4; n++) if (code == SmdC[n]) return n;
    return -1;
  endfunction

  function automatic int count_index(byte unsigned code);
    for (int n = 0; n < 4; n++) if (code == FragCount[n]) return n;
    return -1;
  endfunction

  function automatic void push_expect(int mac, byte unsigned data[$], bit discarded, int id);
    expect_t entry;
    entry.data = data;
    entry.discarded = discarded;
    entry.id = id;
    expect_q[mac].push_back(entry);
  endfunction

  function automatic void discard_open(byte unsigned sofar[$]);
    push_expect(MacPreempt, sofar, 1'b1, model_frame_id);
    model_open = 1'b0;
    model_frame.delete();
  endfunction

  // s holds one mPacket from /S/ up to and including its first control
  // character after the delimiter
  function automatic void model_mpacket(input sym_t s[$], input int id);
    byte unsigned d[$];
    bit term;
    int kind;  // 0 express, 1 first, 2 continuation, 3 verify, 4 respond
    int num;
    int count;
    int restart;

    for (int n = 1; n < 8; n++) begin
      if (s[n].ctrl && s[n].data == XgmiiStart && n % 4 == 0) begin
        sym_t rest[$];
        rest = s[n:$];
        expect_event(EvCodeError);
        model_mpacket(rest, id);
        return;
      end
      if (s[n].ctrl) begin
        if (s[n].data == XgmiiTerminate) expect_event(EvBadPreamble);
        else expect_event(EvCodeError);
        return;
      end
    end
    for (int n = 1; n < 6; n++) begin
      if (s[n].data != 8'h55) begin
        expect_event(EvBadPreamble);
        return;
      end
    end
    if (s[6].data == 8'h55) begin
      if (s[7].data == Sfd) kind = 0;
      else if (smd_s_index(s[7].data) >= 0) begin
        kind = 1;
        num  = smd_s_index(s[7].data);
      end else if (s[7].data == SmdV) kind = 3;
      else if (s[7].data == SmdR) kind = 4;
      else begin
        expect_event(EvSmdError);
        return;
      end
    end else if (smd_c_index(s[6].data) >= 0) begin
      kind  = 2;
      num   = smd_c_index(s[6].data);
      count = count_index(s[7].data);
    end else begin
      expect_event(EvSmdError);
      return;
    end

    // A start word in lane 0 ends this mPacket and begins another
    term = 1'b0;
    restart = -1;
    for (int n = 8; n < s.size(); n++) begin
      if (s[n].ctrl) begin
        term = s[n].data == XgmiiTerminate;
        if (s[n].data == XgmiiStart && n % 4 == 0) restart = n;
        break;
      end
      d.push_back(s[n].data);
    end
    if (restart >= 0) begin
      sym_t rest[$];
      rest = s[restart:$];
      model_body(d, term, kind, num, count, id);
      model_mpacket(rest, id);
      return;
    end
    model_body(d, term, kind, num, count, id);
  endfunction

  // Data of an mPacket whose delimiter was good, up to its first control
  // character
  function automatic void model_body(byte unsigned d[$], bit term, int kind, int num, int count,
                                     int id);
    byte unsigned joined[$];
    byte unsigned body[$];
    int total;
    logic [31:0] received;
    logic [31:0] fcs;

    // Reassembly decision at the delimiter
    if (kind == 1) begin
      if (model_open) begin
        expect_event(EvAssemblyError);
        discard_open(model_frame);
      end
      model_open = 1'b1;
      model_num = num;
      model_expect = 0;
      model_frame.delete();
      model_frame_id = id;
    end else if (kind == 2) begin
      if (!model_open) begin
        expect_event(EvAssemblyError);
        return;
      end
      if (count < 0 || num != model_num || count != model_expect) begin
        expect_event(EvAssemblyError);
        discard_open(model_frame);
        return;
      end
    end

    total = d.size();
    if (kind == 3 || kind == 4) begin
      bit zero;
      if (!term) begin
        expect_event(EvCodeError);
        return;
      end
      if (total != 64) return;
      zero = 1'b1;
      for (int n = 0; n < 60; n++) if (d[n] != 0) zero = 1'b0;
      body = d[0:59];
      received = {d[63], d[62], d[61], d[60]};
      if (zero && received == (zlib_crc(body) ^ 32'hFFFF0000)) begin
        expect_event(kind == 3 ? EvVerifyReq : EvVerifyRsp);
      end
      return;
    end

    joined = (kind == 0) ? d : {model_frame, d};
    if (!term) begin
      expect_event(EvCodeError);
      if (kind == 0) push_expect(MacExpress, joined, 1'b1, id);
      else discard_open(joined);
      return;
    end
    if (total < 64) begin
      expect_event(EvShort);
      if (kind == 0) push_expect(MacExpress, joined, 1'b1, id);
      else discard_open(joined);
      return;
    end
    body = (kind == 0) ? d[0:total-5] : {model_frame, d[0:total-5]};
    if (body.size() > MaxData) begin
      expect_event(EvOversize);
      if (kind == 0) push_expect(MacExpress, joined, 1'b1, id);
      else discard_open(joined);
      return;
    end
    received = {d[total-1], d[total-2], d[total-3], d[total-4]};
    fcs = zlib_crc(body);
    if (received == fcs) begin
      if (kind == 0) begin
        expect_event(EvExpress);
        push_expect(MacExpress, body, 1'b0, id);
      end else begin
        expect_event(EvPreempt);
        if (kind == 2) begin
          expect_event(EvFragment);
          expect_event(EvAssemblyOk);
        end
        push_expect(MacPreempt, body, 1'b0, model_frame_id);
        model_open = 1'b0;
        model_frame.delete();
      end
    end else if (kind != 0 && received == (fcs ^ 32'hFFFF0000) && total % 4 == 0) begin
      if (kind == 2) begin
        expect_event(EvFragment);
        model_expect = (model_expect + 1) % 4;
      end
      model_frame = body;
    end else begin
      if (kind == 0 || total % 4 != 0) expect_event(EvFcsError);
      else expect_event(EvMcrcError);
      if (kind == 0) push_expect(MacExpress, joined, 1'b1, id);
      else discard_open(joined);
    end
  endfunction

  // mPackets on the wire
  typedef enum int {
    InjNone,
    InjCrc,
    InjCode,
    InjPreamble,
    InjSmd,
    InjCount,
    InjNumber,
    InjDelimiter,
    InjPreambleCtrl,
    InjRestart,
    InjRestartFault
  } inject_e;

  int gap_words = 1;

  // Symbols of one mPacket: kind as in the model, payload with its CRC. A
  // start word placed at byte where carries code in lane.
  function automatic void send_mpacket(int kind, int num, int count, input byte unsigned payload[$],
                                       input inject_e inject, input int where, input int id,
                                       input int lane = 1,
                                       input byte unsigned code = XgmiiTerminate);
    sym_t s[$];
    sym_t sym;
    int pad;

    sym = '{data: XgmiiStart, ctrl: 1'b1};
    s.push_back(sym);
    for (int n = 0; n < 5; n++) s.push_back('{data: 8'h55, ctrl: 1'b0});
    case (kind)
      0: begin
        s.push_back('{data: 8'h55, ctrl: 1'b0});
        s.push_back('{data: Sfd, ctrl: 1'b0});
      end
      1: begin
        s.push_back('{data: 8'h55, ctrl: 1'b0});
        s.push_back('{data: SmdS[num], ctrl: 1'b0});
      end
      2: begin
        s.push_back('{data: SmdC[num], ctrl: 1'b0});
        s.push_back('{data: FragCount[count], ctrl: 1'b0});
      end
      3: begin
        s.push_back('{data: 8'h55, ctrl: 1'b0});
        s.push_back('{data: SmdV, ctrl: 1'b0});
      end
      default: begin
        s.push_back('{data: 8'h55, ctrl: 1'b0});
        s.push_back('{data: SmdR, ctrl: 1'b0});
      end
    endcase
    foreach (payload[n]) s.push_back('{data: payload[n], ctrl: 1'b0});
    s.push_back('{data: XgmiiTerminate, ctrl: 1'b1});

    case (inject)
      InjCrc: s[8+where].data ^= 8'h10;
      InjCode: s[8+where] = '{data: XgmiiError, ctrl: 1'b1};
      InjPreamble: s[1+where%5].data = 8'h57;
      InjSmd: s[7].data = 8'h33;
      InjCount: s[7].data = FragCount[(count+1)%4];
      InjNumber: s[6].data = SmdC[(num+1)%4];
      InjDelimiter: s[6].data = 8'h5D;
      InjRestart: s[8+4*where] = '{data: XgmiiStart, ctrl: 1'b1};
      InjRestartFault: begin
        s[where] = '{data: XgmiiStart, ctrl: 1'b1};
        s[where+lane] = '{data: code, ctrl: 1'b1};
      end
      InjPreambleCtrl: begin
        s[1+where%7] = '{data: (where % 2 == 1) ? XgmiiTerminate : XgmiiError, ctrl: 1'b1};
      end
      default: ;
    endcase

    model_mpacket(s, id);

    pad = (4 - s.size() % 4) % 4;
    for (int n = 0; n < pad + 4 * gap_words; n++) s.push_back('{data: XgmiiIdle, ctrl: 1'b1});
    foreach (s[n]) wire_q.push_back(s[n]);
  endfunction

  // Frame contents carry their id in the first bytes
  function automatic void make_frame(inout byte unsigned data[$], input int id, input int length);
    data.delete();
    for (int n = 0; n < length; n++) begin
      if (n < 4) data.push_back(8'((id >> (8 * n)) & 32'hFF));
      else data.push_back(8'($urandom));
    end
  endfunction

  int next_id = 1;
  int tx_num = 0;

  task automatic send_express(int length, inject_e inject = InjNone, int where = 0, int lane = 1,
                              byte unsigned code = XgmiiTerminate);
    byte unsigned data[$];
    byte unsigned payload[$];
    make_frame(data, next_id, length);
    payload = data;
    push_word32(payload, zlib_crc(data));
    send_mpacket(0, 0, 0, payload, inject, where, next_id, lane, code);
    next_id++;
  endtask

  task automatic send_verify(int kind, bit corrupt = 1'b0, inject_e inject = InjNone,
                             int where = 20, int lane = 1, byte unsigned code = XgmiiTerminate);
    byte unsigned data[$];
    byte unsigned payload[$];
    for (int n = 0; n < 60; n++) data.push_back(0);
    payload = data;
    push_word32(payload, zlib_crc(data) ^ 32'hFFFF0000);
    if (corrupt) payload[10] = 8'h01;
    send_mpacket(kind, 0, 0, payload, inject, where, 0, lane, code);
  endtask

  // A preemptable frame cut at the given fragment sizes (data bytes of each
  // non-final fragment). between runs before every continuation.
  typedef struct {
    int kind;
    int num;
    int count;
    byte unsigned payload[$];
    int id;
  } piece_t;

  function automatic void cut_frame(inout piece_t pieces[$], input int length, input int cuts[$],
                                    input int id);
    byte unsigned data[$];
    byte unsigned sofar[$];
    int offset;
    piece_t piece;
    make_frame(data, id, length);
    pieces.delete();
    offset = 0;
    for (int n = 0; n <= cuts.size(); n++) begin
      int size;
      size = (n < cuts.size()) ? cuts[n] : data.size() - offset;
      piece.kind = (n == 0) ? 1 : 2;
      piece.num = tx_num;
      piece.count = (n == 0) ? 0 : (n - 1) % 4;
      piece.id = id;
      piece.payload.delete();
      for (int k = 0; k < size; k++) begin
        piece.payload.push_back(data[offset+k]);
        sofar.push_back(data[offset+k]);
      end
      offset += size;
      if (n < cuts.size()) push_word32(piece.payload, zlib_crc(sofar) ^ 32'hFFFF0000);
      else push_word32(piece.payload, zlib_crc(sofar));
      pieces.push_back(piece);
    end
    tx_num = (tx_num + 1) % 4;
  endfunction

  task automatic send_piece(input piece_t piece, input inject_e inject = InjNone,
                            input int where = 0, input int lane = 1,
                            input byte unsigned code = XgmiiTerminate);
    send_mpacket(piece.kind, piece.num, piece.count, piece.payload, inject, where, piece.id, lane,
                 code);
  endtask

  // Legal cut sizes for a frame, addFragSize 0: multiples of 4, at least 60,
  // with at least 60 bytes left
  function automatic void random_cuts(inout int cuts[$], input int length);
    int left;
    cuts.delete();
    left = length;
    while (left >= 120 && $urandom_range(
        0, 3
    ) != 0) begin
      int size;
      size = 60 + 4 * $urandom_range(0, (left - 120) / 4);
      if ($urandom_range(0, 1) == 0) size = 60 + 4 * $urandom_range(0, 3);
      if (left - size < 60) size = 60;
      cuts.push_back(size);
      left -= size;
    end
  endfunction

  task automatic send_preempt(int length, int cuts[$], int between = 0);
    piece_t pieces[$];
    cut_frame(pieces, length, cuts, next_id);
    next_id++;
    foreach (pieces[n]) begin
      if (n > 0 && between == 1) send_express(60 + $urandom_range(0, 40));
      if (n > 0 && between == 2) send_verify(3 + $urandom_range(0, 1));
      send_piece(pieces[n]);
    end
  endtask

  // Latency from the word with /T/ to the last word of a good frame
  localparam int MaxEndLatency = 7;
  int term_cycle = 0;
  int latency_min = 1000;
  int latency_max = 0;

  always @(posedge clk) begin
    if (rst_n && rx_ce) begin
      for (int n = 0; n < 4; n++) begin
        if (xgmii.ctrl[n] && xgmii.data[8*n+:8] == XgmiiTerminate) term_cycle = cycle;
      end
    end
  end

  function automatic void check_latency();
    int latency;
    latency = cycle - term_cycle;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (latency > MaxEndLatency) fail($sformatf("last word %0d cycles after /T/", latency));
  endfunction

  // Output monitor and scoreboard
  byte unsigned out_frame  [NumMacs] [$];
  bit           out_open   [NumMacs];
  int           frames_good[NumMacs];
  int           frames_bad [NumMacs];

  typedef struct {
    byte unsigned data[$];
    bit aborted;
  } capture_t;

  capture_t captures[NumMacs][$];

  function automatic bit is_prefix(input byte unsigned part[$], input byte unsigned whole[$]);
    if (part.size() > whole.size()) return 1'b0;
    foreach (part[n]) if (part[n] != whole[n]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void check_tap(int mac, input byte unsigned data[$]);
    int count;
    count = (data.size() < TapBytes) ? data.size() : TapBytes;
    for (int k = 0; k < captures[mac].size(); k++) begin
      bit same;
      same = captures[mac][k].data.size() >= count;
      for (int n = 0; n < count && same; n++) same = captures[mac][k].data[n] == data[n];
      if (same) begin
        if (captures[mac][k].aborted) fail($sformatf("mac %0d: tap aborted a good frame", mac));
        for (int n = 0; n <= k; n++) void'(captures[mac].pop_front());
        return;
      end
    end
    fail($sformatf("mac %0d: good frame of %0d bytes never seen on the tap", mac, data.size()));
  endfunction

  // The tap of a discarded frame is aborted unless a newer frame has started
  // on the tap since
  function automatic void check_abort(int mac, byte unsigned data[$]);
    int count;
    count = (data.size() < TapBytes) ? data.size() : TapBytes;
    for (int k = 0; k < captures[mac].size(); k++) begin
      bit same;
      same = captures[mac][k].data.size() >= count;
      for (int n = 0; n < count && same; n++) same = captures[mac][k].data[n] == data[n];
      if (same) begin
        if (k == captures[mac].size() - 1 && !captures[mac][k].aborted) begin
          fail($sformatf("mac %0d: discarded frame not aborted on the tap", mac));
        end
        return;
      end
    end
    fail($sformatf("mac %0d: discarded frame never seen on the tap", mac));
  endfunction

  function automatic void frame_out(int mac, bit error);
    byte unsigned data[$];
    data = out_frame[mac];
    if (!error) begin
      frames_good[mac]++;
      while (expect_q[mac].size() != 0 && expect_q[mac][0].discarded)
      void'(expect_q[mac].pop_front());
      if (expect_q[mac].size() == 0) begin
        fail($sformatf("mac %0d: unexpected good frame of %0d bytes", mac, data.size()));
        return;
      end
      if (data != expect_q[mac][0].data) begin
        fail($sformatf(
             "mac %0d: frame %0d delivered with wrong bytes (%0d, expected %0d)",
             mac,
             expect_q[mac][0].id,
             data.size(),
             expect_q[mac][0].data.size()
             ));
      end
      check_tap(mac, data);
      check_latency();
      void'(expect_q[mac].pop_front());
    end else begin
      frames_bad[mac]++;
      check_abort(mac, data);
      while (expect_q[mac].size() != 0) begin
        expect_t entry;
        entry = expect_q[mac].pop_front();
        if (!entry.discarded) begin
          fail($sformatf("mac %0d: frame %0d delivered with error", mac, entry.id));
          return;
        end
        if (is_prefix(data, entry.data)) return;
      end
      fail($sformatf("mac %0d: error frame matches no discarded frame", mac));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (words != '0 || taps != '0 || evt != '0 || verify_req || verify_rsp) begin
        fail("output during reset");
      end
    end else begin
      for (int m = 0; m < NumMacs; m++) begin
        if (taps[m].abort && captures[m].size() != 0) captures[m][$].aborted = 1'b1;
        if (taps[m].valid) begin
          if (taps[m].first) begin
            capture_t capture;
            capture.aborted = 1'b0;
            captures[m].push_back(capture);
            if (captures[m].size() > 64) void'(captures[m].pop_front());
          end
          if (captures[m].size() != 0 && captures[m][$].data.size() < TapBytes) begin
            for (int n = 0; n < 4; n++) captures[m][$].data.push_back(taps[m].data[8*n+:8]);
          end
        end
        if (words[m].valid) begin
          if (words[m].first != !out_open[m]) fail($sformatf("mac %0d: first out of place", m));
          if (words[m].first) out_frame[m].delete();
          if (!(words[m].last && words[m].error)) begin
            for (int n = 0; n < (words[m].last ? words[m].bytes : 4); n++) begin
              out_frame[m].push_back(words[m].data[8*n+:8]);
            end
          end
          out_open[m] = !words[m].last;
          if (words[m].last) frame_out(m, words[m].error);
        end
      end
      if (evt.rx_express) seen_events[EvExpress]++;
      if (evt.rx_preempt) seen_events[EvPreempt]++;
      if (evt.rx_fragment) seen_events[EvFragment]++;
      if (evt.assembly_ok) seen_events[EvAssemblyOk]++;
      if (evt.assembly_error) seen_events[EvAssemblyError]++;
      if (evt.smd_error) seen_events[EvSmdError]++;
      if (evt.fcs_error) seen_events[EvFcsError]++;
      if (evt.mcrc_error) seen_events[EvMcrcError]++;
      if (evt.short_fragment) seen_events[EvShort]++;
      if (evt.oversize) seen_events[EvOversize]++;
      if (evt.code_error) seen_events[EvCodeError]++;
      if (evt.bad_preamble) seen_events[EvBadPreamble]++;
      if (verify_req) seen_events[EvVerifyReq]++;
      if (verify_rsp) seen_events[EvVerifyRsp]++;
    end
  end

  // Wait until the wire is drained and the pipeline is quiet, then compare
  function automatic string event_name(int n);
    ev_e ev;
    ev = ev_e'(n);
    return ev.name();
  endfunction

  task automatic settle(string phase);
    wait (wire_q.size() == 0);
    repeat (40) @(posedge clk);
    for (int n = 0; n < EvCount; n++) begin
      if (seen_events[n] != expected_events[n]) begin
        fail($sformatf(
             "%s: event %s counted %0d, expected %0d",
             phase,
             event_name(
                 n
             ),
             seen_events[n],
             expected_events[n]
             ));
        seen_events[n] = expected_events[n];
      end
    end
    for (int m = 0; m < NumMacs; m++) begin
      // A frame whose last fragment was lost stays open until the next SMD-S
      if (out_open[m] && !(m == MacPreempt && model_open)) begin
        fail($sformatf("%s: mac %0d frame left open", phase, m));
      end
      for (int n = 0; n < expect_q[m].size(); n++) begin
        if (!expect_q[m][n].discarded) begin
          fail($sformatf("%s: mac %0d frame %0d never delivered", phase, m, expect_q[m][n].id));
        end
      end
      expect_q[m].delete();
    end
  endtask

  // Scenarios
  task automatic every_cut(int length);
    int limit;
    limit = length - 60;
    for (int size = 60; size <= limit; size += 4) begin
      int cuts[$];
      cuts.push_back(size);
      send_preempt(length, cuts, 1);
    end
  endtask

  task automatic errors_mid_reassembly();
    piece_t pieces[$];
    int cuts[$];

    // Lost continuation
    cuts = '{64, 64};
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_express(80);
    send_piece(pieces[2]);
    send_express(70);

    // Corrupted mCRC, then the rest arrives as an orphan
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0], InjCrc, 66);
    send_piece(pieces[1]);
    send_piece(pieces[2]);

    // Corrupted data in a continuation that ends with an mCRC
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1], InjCrc, 5);
    send_piece(pieces[2]);

    // Corrupted FCS, aligned and unaligned final fragments
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1]);
    send_piece(pieces[2], InjCrc, 73);
    cut_frame(pieces, 203, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1]);
    send_piece(pieces[2], InjCrc, 10);
    send_express(100, InjCrc, 102);

    // Wrong fragment count and wrong frame number
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1], InjCount);
    send_piece(pieces[2]);
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1]);
    send_piece(pieces[2], InjNumber);

    // Repeated SMD-S: the open frame is dropped, the new one is whole
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1]);
    send_preempt(150, '{64});

    // Orphan continuation
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[1]);
    send_express(64);

    // /E/ inside: first fragment, continuation, express
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0], InjCode, 30);
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1], InjCode, 40);
    send_piece(pieces[2]);
    send_express(90, InjCode, 50);
    send_express(90, InjCode, 2);

    // Bad preamble on a continuation, then the rest is out of sequence
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1], InjPreamble, 2);
    send_piece(pieces[2]);
    send_express(61, InjPreamble, 4);

    // Unknown start code in mid-reassembly leaves the frame open
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_express(70, InjSmd);
    send_piece(pieces[1]);
    send_piece(pieces[2]);

    // Start word inside a frame and inside a continuation
    send_express(90, InjRestart, 5);
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1], InjRestart, 3);
    send_piece(pieces[2]);

    // Control characters in the preamble
    for (int n = 0; n < 14; n++) send_express(64, InjPreambleCtrl, n);
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1], InjPreambleCtrl, 6);
    send_piece(pieces[2]);

    // Unknown frag count byte, and an unknown code in place of byte 6
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1], InjSmd);
    send_piece(pieces[2]);
    cut_frame(pieces, 200, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1], InjDelimiter);
    send_piece(pieces[2]);
    send_express(66, InjDelimiter);

    // mPackets that end before any word could leave the hold-back
    for (int n = 0; n < 12; n++) send_express(n);
    cuts = '{60};
    cut_frame(pieces, 120, cuts, next_id++);
    pieces[0].payload = pieces[0].payload[0:4];
    send_piece(pieces[0]);
    send_piece(pieces[1]);

    // Short fragment and short frame
    cuts = '{40};
    cut_frame(pieces, 140, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1]);
    send_express(40);
    cuts = '{64};
    cut_frame(pieces, 104, cuts, next_id++);
    send_piece(pieces[0]);
    send_piece(pieces[1]);

    // Oversize, express and reassembled
    send_express(MaxData + 1);
    send_express(MaxData);
    send_express(MaxData + 61);
    send_preempt(MaxData + 150, '{600, 600}, 1);
    cuts = '{600, 600};
    send_preempt(MaxData + 3, cuts);
    send_preempt(MaxData, cuts, 1);

    // Verify and respond between fragments, one of them corrupt
    cuts = '{64, 64};
    cut_frame(pieces, 220, cuts, next_id++);
    send_piece(pieces[0]);
    send_verify(3);
    send_piece(pieces[1]);
    send_verify(4);
    send_verify(3, 1'b1);
    send_verify(4, 1'b0, InjCode);
    send_piece(pieces[2]);
  endtask

  // Start words whose lanes 1 to 3 carry /T/, /E/ or a sequence code, cutting
  // an mPacket in its preamble or after 8, 12 or 40 bytes. Each cut mPacket
  // counts for its own fault and the refused one for its control character.
  task automatic restart_with_fault();
    byte unsigned codes[3] = '{XgmiiTerminate, XgmiiError, 8'h9C};
    int positions[4] = '{4, 8, 12, 40};
    piece_t pieces[$];
    int cuts[$];

    // Express frames
    foreach (codes[c]) begin
      for (int lane = 1; lane < 4; lane++) begin
        foreach (positions[p]) send_express(80, InjRestartFault, positions[p], lane, codes[c]);
      end
    end

    // First fragment, continuation, orphan continuation, verify
    cuts = '{64, 64};
    foreach (codes[c]) begin
      for (int lane = 1; lane < 4; lane++) begin
        cut_frame(pieces, 200, cuts, next_id++);
        send_piece(pieces[0], InjRestartFault, positions[lane], lane, codes[c]);
        send_piece(pieces[1]);
        cut_frame(pieces, 200, cuts, next_id++);
        send_piece(pieces[0]);
        send_piece(pieces[1], InjRestartFault, positions[(lane+c)%4], lane, codes[c]);
        send_piece(pieces[2], InjRestartFault, 40, lane, codes[c]);
        send_verify(3 + lane % 2, 1'b0, InjRestartFault, positions[(lane+c+1)%4], lane, codes[c]);
      end
    end

    // The refused start word right after an end with /T/ in each lane, first
    // on the clock enable pattern of the speed, then on an enable held high
    gap_words = 0;
    for (int forced = 0; forced < 2; forced++) begin
      settle("restart with fault");
      ce_force <= forced == 1;
      for (int length = 61; length < 65; length++) begin
        foreach (codes[c]) begin
          send_express(length);
          send_express(64, InjRestartFault, 0, 1 + (length + c) % 3, codes[c]);
        end
        send_express(length);
        send_express(64, InjRestartFault, 4, 1 + length % 3, XgmiiError);
        send_express(length);
      end
    end
    gap_words = 1;
    settle("restart with fault");
    ce_force <= 1'b0;
  endtask

  task automatic random_traffic(int count, int max_length);
    for (int n = 0; n < count; n++) begin
      int choice;
      gap_words = $urandom_range(0, 3);
      choice = $urandom_range(0, 19);
      if (choice < 6) begin
        send_express(60 + $urandom_range(0, max_length - 60));
      end else if (choice < 16) begin
        piece_t pieces[$];
        int cuts[$];
        int length;
        length = 60 + $urandom_range(0, max_length - 60);
        random_cuts(cuts, length);
        cut_frame(pieces, length, cuts, next_id++);
        foreach (pieces[k]) begin
          int roll;
          roll = $urandom_range(0, 39);
          if (k > 0 && roll < 8) send_express(60 + $urandom_range(0, 100));
          if (roll == 8) send_verify(3);
          if (roll == 9) continue;
          if (roll == 10) send_piece(pieces[k], InjCrc, $urandom_range(0, 59));
          else if (roll == 11) send_piece(pieces[k], InjCode, $urandom_range(0, 59));
          else if (roll == 12) send_piece(pieces[k], InjPreamble, $urandom_range(0, 4));
          else if (roll == 13 && k > 0) send_piece(pieces[k], InjCount);
          else send_piece(pieces[k]);
        end
      end else if (choice < 18) begin
        send_verify(3 + $urandom_range(0, 1), $urandom_range(0, 3) == 0);
      end else begin
        send_express(60 + $urandom_range(0, 200), InjCrc, $urandom_range(0, 63));
      end
      if (wire_q.size() > 4000) wait (wire_q.size() < 1000);
    end
    gap_words = 1;
  endtask

  // Reset in mid-frame, with a start word in the first cycle after it
  task automatic reset_mid_frame();
    byte unsigned data[$];
    int cuts[$];
    cuts = '{64};
    send_preempt(300, cuts);
    wait (wire_q.size() < 150);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    wire_q.delete();
    for (int m = 0; m < NumMacs; m++) begin
      expect_q[m].delete();
      out_frame[m].delete();
      out_open[m] = 1'b0;
      captures[m].delete();
    end
    seen_events = expected_events;
    model_open  = 1'b0;
    model_frame.delete();

    // The driver takes the start word with a forced enable at the edge that
    // releases reset, so the block sees it in its first cycle out of reset
    @(posedge clk);
    #0.1;
    send_express(72);
    send_preempt(140, '{64});
    ce_force = 1'b1;
    @(posedge clk);
    rst_n    <= 1'b1;
    ce_force <= 1'b0;
  endtask

  int no_cuts[$];

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int speed = 0; speed < 3; speed++) begin
      int max_length;
      case (speed)
        0: begin
          ce_step = 312_500;
          max_length = 1000;
        end
        1: begin
          ce_step = 78_125;
          max_length = 400;
        end
        default: begin
          ce_step = 31_250;
          max_length = 200;
        end
      endcase
      $display("speed step %0d", ce_step);

      send_express(60);
      send_express(61);
      send_express(62);
      send_express(63);
      send_express(MaxData);
      send_preempt(130, no_cuts);
      settle("plain");

      every_cut(speed == 0 ? 200 : 140);
      send_preempt(64 * 6 + 10, '{64, 64, 64, 64, 64}, 1);
      send_preempt(64 * 7 + 3, '{60, 60, 60, 60, 60, 60}, 2);
      settle("cuts");

      errors_mid_reassembly();
      settle("errors");

      restart_with_fault();

      gap_words = 0;
      send_preempt(200, '{64, 64}, 1);
      send_express(61);
      send_express(62);
      gap_words = 1;
      settle("minimum gap");

      random_traffic(speed == 0 ? 2000 : (speed == 1 ? 600 : 300), max_length);
      settle("random");

      reset_mid_frame();
      settle("reset");
    end

    for (int n = 0; n < EvCount; n++) $display("event %s %0d", event_name(n), seen_events[n]);
    $display("frames good %0d/%0d, with error %0d/%0d", frames_good[0], frames_good[1],
             frames_bad[0], frames_bad[1]);
    $display("cycles from /T/ to the last word: %0d to %0d", latency_min, latency_max);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
