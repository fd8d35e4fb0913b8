// Unit testbench of the receive and transmit taps on one XGMII stream
module tb_ts_rx_tap;
  import omp_pkg::*;
  import omp_ts_pkg::*;

  localparam realtime HalfPeriod = 0.938ns;
  localparam int unsigned NumFrames = 8000;
  localparam int unsigned WatchdogCycles = 1_000_000;
  localparam int unsigned ResetEvery = 400;
  localparam longint UnitsPerNs = 65536;
  localparam longint UnitsPerSec = 64'd1_000_000_000 * UnitsPerNs;
  localparam logic [79:0] TlvHeader = 80'h0003_001C_0080C2_000001;

  typedef enum int {
    GenGood,
    GenBadFcs,
    GenErrorByte,
    GenErrorEnd,
    GenIdleEnd,
    GenCut,
    GenTruncated,
    GenShortLength,
    GenOtherDest,
    GenOtherEtherType,
    GenOtherSdo,
    GenOtherVersion,
    GenOtherDomain,
    GenHostType,
    GenUnknownType,
    GenMpacket,
    GenBadPreamble,
    GenRunt,
    GenCount
  } gen_e;

  class frame_c;
    int unsigned           id;
    gen_e                  gen;
    byte unsigned          data       [$];
    logic            [7:0] domain;
    int unsigned           delivered;
    bit                    clean;
    bit                    express;
    bit                    killed;
    bit                    first_seen;
    omp_ts_now_t           now;
    omp_ts_phase_t         phase;
    omp_ts_latency_t       rx_latency;
    omp_ts_latency_t       tx_latency;
  endclass

  typedef struct {
    omp_xgmii_t word;
    int         start_id;
    int         first_id;
    int         last_id;
    int         domain;
  } wire_t;

  typedef struct {
    omp_ts_rx_msg_t                msg;
    omp_ts_rx_evt_t                rx_evt;
    omp_ts_egress_t [NumSlots-1:0] egress;
    omp_ts_tx_evt_t                tx_evt;
    int                            frame_id;
  } expect_t;

  logic                             clk;
  logic                             rst_n;
  int unsigned                      cycle;
  omp_ts_ctrl_t                     ctrl;
  omp_ts_port_ctrl_t                port_ctrl;
  omp_ts_now_t                      now;
  omp_xgmii_t                       xgmii;
  logic                             ce;
  omp_ts_phase_t                    phase;
  omp_ts_slot_t      [NumSlots-1:0] slot;
  omp_ts_rx_msg_t                   msg;
  omp_ts_rx_evt_t                   rx_evt;
  omp_ts_egress_t    [NumSlots-1:0] egress;
  omp_ts_tx_evt_t                   tx_evt;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  omp_ts_rx_tap u_rx_tap (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ctrl_i     (ctrl),
      .port_ctrl_i(port_ctrl),
      .now_i      (now),
      .xgmii_i    (xgmii),
      .ce_i       (ce),
      .phase_i    (phase),
      .msg_o      (msg),
      .evt_o      (rx_evt)
  );

  omp_ts_tx_tap u_tx_tap (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ctrl_i     (ctrl),
      .port_ctrl_i(port_ctrl),
      .now_i      (now),
      .xgmii_i    (xgmii),
      .ce_i       (ce),
      .phase_i    (phase),
      .slot_i     (slot),
      .egress_o   (egress),
      .evt_o      (tx_evt)
  );

  frame_c             frames           [int];
  wire_t              stream           [       $];
  expect_t            expects          [int unsigned];
  int unsigned        errors;
  int unsigned        frames_made;
  int                 cut_id;
  int                 open_ids         [       $];
  logic        [15:0] recent_seq;
  logic        [ 7:0] gen_domain;
  int unsigned        ce_mode;
  int unsigned        reset_left;
  int unsigned        reset_hold;

  int unsigned        cov_gen          [GenCount];
  int unsigned        cov_record       [      16];
  int unsigned        cov_fcs;
  int unsigned        cov_short;
  int unsigned        cov_unknown;
  int unsigned        cov_stamped      [NumSlots];
  int unsigned        cov_unmatched;
  int unsigned        cov_reopened;
  int unsigned        cov_borrow;
  int unsigned        cov_carry;
  int unsigned        cov_tlv_bad;
  int unsigned        cov_back_to_back;
  int unsigned        cov_end_lane     [       4];
  int unsigned        cov_reset;
  int unsigned        cov_killed;

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // Frame contents

  function automatic logic [31:0] crc32(byte unsigned bytes[$], int unsigned count);
    logic [31:0] crc;
    crc = '1;
    for (int unsigned i = 0; i < count; i++) begin
      crc = crc ^ 32'(bytes[i]);
      for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (crc[0] ? 32'hEDB8_8320 : 32'h0);
    end
    return ~crc;
  endfunction

  function automatic void push_value(ref byte unsigned bytes[$], input logic [127:0] value,
                                     input int unsigned count);
    for (int i = int'(count) - 1; i >= 0; i--) bytes.push_back(value[8*i+:8]);
  endfunction

  function automatic logic [159:0] take(byte unsigned bytes[$], int unsigned first,
                                        int unsigned count);
    logic [159:0] value;
    value = '0;
    for (int unsigned i = first; i < first + count; i++) value = {value[151:0], bytes[i]};
    return value;
  endfunction

  function automatic void append_fcs(ref byte unsigned bytes[$]);
    logic [31:0] fcs;
    fcs = crc32(bytes, bytes.size());
    for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
  endfunction

  function automatic void flip(ref byte unsigned bytes[$], input int unsigned index);
    int unsigned bit_index = $urandom_range(7);
    bytes[index] = bytes[index] ^ 8'(1 << bit_index);
  endfunction

  function automatic int unsigned type_length(logic [3:0] kind);
    case (kind)
      4'h0: return LenSync;
      4'h8: return LenFollowUp;
      4'h2, 4'h3, 4'hA: return LenPdelay;
      default: return 0;
    endcase
  endfunction

  function automatic bit handled(logic [3:0] kind);
    return kind inside {4'h0, 4'h2, 4'h3, 4'h8, 4'hA};
  endfunction

  function automatic logic [3:0] pick_handled();
    logic [3:0] kinds[5] = '{4'h0, 4'h2, 4'h3, 4'h8, 4'hA};
    return kinds[$urandom_range(4)];
  endfunction

  function automatic frame_c make_frame(gen_e gen, logic [7:0] domain);
    frame_c f = new();
    logic [3:0] kind;
    int unsigned length;
    int unsigned content;
    logic [3:0] unknown[8] = '{4'h1, 4'h4, 4'h5, 4'h6, 4'h7, 4'h9, 4'hE, 4'hF};
    logic [3:0] host[3] = '{4'hB, 4'hC, 4'hD};

    f.gen = gen;
    f.domain = domain;
    kind = pick_handled();
    if (gen == GenHostType) kind = host[$urandom_range(2)];
    if (gen == GenUnknownType) kind = unknown[$urandom_range(7)];
    length = type_length(kind);
    if (!handled(kind)) length = $urandom_range(34, 80);
    else if ($urandom_range(3) == 0) length += $urandom_range(1, 12);
    content = length;
    if (gen == GenShortLength && handled(kind)) length = $urandom_range(0, type_length(kind) - 1);

    push_value(f.data, 128'(PtpDestMac), 6);
    push_value(f.data, 128'({$urandom, $urandom}), 6);
    push_value(f.data, 128'(PtpEtherType), 2);
    push_value(f.data, 128'({MajorSdoId, kind}), 1);
    push_value(f.data, 128'({4'($urandom), VersionPtp}), 1);
    push_value(f.data, 128'(length), 2);
    push_value(f.data, 128'(domain), 1);
    push_value(f.data, 128'($urandom), 1);
    push_value(f.data, 128'($urandom), 2);
    push_value(f.data, 128'({$urandom, $urandom}), 8);
    push_value(f.data, 128'($urandom), 4);
    push_value(f.data, 128'({$urandom, $urandom, $urandom}), 10);
    push_value(f.data, 128'($urandom), 2);
    push_value(f.data, 128'($urandom), 2);
    push_value(f.data, 128'({$urandom, $urandom, $urandom}), 10);
    if (kind == 4'h8) begin
      push_value(f.data, 128'(TlvHeader), 10);
      if ($urandom_range(4) == 0) begin
        flip(f.data, 58 + $urandom_range(9));
        cov_tlv_bad++;
      end
    end
    while (f.data.size() < EthHeaderBytes + content) f.data.push_back(8'($urandom));

    // Padding, zero or not, and sometimes longer than the minimum
    while (f.data.size() < 60) f.data.push_back($urandom_range(1) == 1 ? 8'h00 : 8'($urandom));
    if ($urandom_range(3) == 0) repeat ($urandom_range(1, 9)) f.data.push_back(8'($urandom));

    case (gen)
      GenOtherDest: flip(f.data, $urandom_range(5));
      GenOtherEtherType: flip(f.data, 12 + $urandom_range(1));
      GenOtherSdo: f.data[14][7:4] = 4'(MajorSdoId + $urandom_range(1, 15));
      GenOtherVersion: f.data[15][3:0] = 4'(VersionPtp + $urandom_range(1, 15));
      GenOtherDomain: f.data[18] = 8'(domain + $urandom_range(1, 255));
      GenTruncated: begin
        int unsigned keep = $urandom_range(19, EthHeaderBytes + length - 1);
        // Around the sequenceId now and then, which the transmit tap needs whole
        if ($urandom_range(2) == 0) keep = $urandom_range(40, 44);
        if (length + EthHeaderBytes - 1 < keep) keep = 19;
        while (f.data.size() > keep) void'(f.data.pop_back());
      end
      GenRunt: begin
        int unsigned keep = $urandom_range(0, 22);
        while (f.data.size() > keep) void'(f.data.pop_back());
      end
      default: ;
    endcase

    if (gen == GenRunt) begin
      if (f.data.size() >= 4 && $urandom_range(1) == 1) begin
        repeat (4) void'(f.data.pop_back());
        append_fcs(f.data);
      end
    end else begin
      append_fcs(f.data);
    end
    if (gen == GenBadFcs) flip(f.data, $urandom_range(f.data.size() - 1));
    return f;
  endfunction

  // Words on the wire

  function automatic wire_t new_wire();
    wire_t w;
    w.word = XgmiiIdleWord;
    w.start_id = -1;
    w.first_id = -1;
    w.last_id = -1;
    w.domain = -1;
    return w;
  endfunction

  function automatic void push_frame(frame_c f, bit domain_change);
    wire_t w;
    byte unsigned lanes[$];
    int unsigned error_at;
    int unsigned cut_words;
    bit express;

    // Start word, which also ends a frame cut short before it
    w = new_wire();
    w.word.data = {8'h55, 8'h55, 8'h55, XgmiiStart};
    w.word.ctrl = 4'b0001;
    w.start_id = int'(f.id);
    w.last_id = cut_id;
    if (domain_change) w.domain = int'(f.domain);
    cut_id = -1;
    express = f.gen != GenMpacket && f.gen != GenBadPreamble;
    f.express = express;
    if (f.gen == GenBadPreamble && $urandom_range(1) == 1) begin
      w.word.data[8*$urandom_range(1, 3)+:8] = 8'h54;
    end
    stream.push_back(w);

    // Delimiter word
    w = new_wire();
    w.word.data = {Sfd, 8'h55, 8'h55, 8'h55};
    w.word.ctrl = 4'b0000;
    if (f.gen == GenMpacket) begin
      case ($urandom_range(
          3
      ))
        0: w.word.data[31:24] = SmdS[$urandom_range(3)];
        1: w.word.data[31:16] = {FragCount[$urandom_range(3)], SmdC[$urandom_range(3)]};
        2: w.word.data[31:24] = SmdV;
        default: w.word.data[31:24] = SmdR;
      endcase
    end else if (f.gen == GenBadPreamble && stream[$].word.data[31:8] == 24'h555555) begin
      w.word.data[8*$urandom_range(3)+:8] = 8'h57;
    end
    stream.push_back(w);

    // Data words, with the end in the lane after the last byte
    error_at = f.data.size();
    if (f.gen == GenErrorByte) error_at = $urandom_range(20, f.data.size() - 1);
    cut_words = 0;
    if (f.gen == GenCut) cut_words = $urandom_range(1, (f.data.size() - 1) / 4);

    f.delivered = f.data.size();
    f.clean = 1'b1;
    for (int unsigned i = 0; i < f.data.size(); i += 4) begin
      w = new_wire();
      if (i == 0 && express) w.first_id = int'(f.id);
      if (f.gen == GenCut && i == 4 * cut_words) begin
        f.delivered = i;
        f.clean = 1'b0;
        if (express) cut_id = int'(f.id);
        return;
      end
      for (int unsigned n = 0; n < 4; n++) begin
        if (i + n < f.data.size()) begin
          w.word.data[8*n+:8] = f.data[i+n];
          w.word.ctrl[n] = 1'b0;
          if (i + n == error_at) begin
            w.word.data[8*n+:8] = XgmiiError;
            w.word.ctrl[n] = 1'b1;
            f.clean = 1'b0;
          end
        end
      end
      if (i + 4 <= f.data.size()) stream.push_back(w);
    end
    if (f.data.size() % 4 == 0) begin
      w = new_wire();
      if (f.data.size() == 0 && express) w.first_id = int'(f.id);
    end

    // The end lane holds /T/, or /E/ or an idle that ends the frame unclean
    cov_end_lane[f.data.size()%4]++;
    if (f.gen == GenErrorEnd) begin
      w.word.data[8*(f.data.size()%4)+:8] = XgmiiError;
      f.clean = 1'b0;
      f.delivered = f.data.size() + 1;
      if (f.data.size() % 4 == 3) begin
        stream.push_back(w);
        w = new_wire();
      end
    end else if (f.gen == GenIdleEnd) begin
      w.word.data[8*(f.data.size()%4)+:8] = XgmiiIdle;
      f.clean = 1'b0;
    end else begin
      w.word.data[8*(f.data.size()%4)+:8] = XgmiiTerminate;
    end
    if (express) w.last_id = int'(f.id);
    stream.push_back(w);
  endfunction

  function automatic void push_gap();
    int unsigned pick = $urandom_range(99);
    int unsigned words;
    if (cut_id >= 0 || pick < 30) begin
      if (cut_id < 0) cov_back_to_back++;
      return;
    end
    words = pick < 95 ? $urandom_range(1, 4) : $urandom_range(10, 40);
    repeat (words) stream.push_back(new_wire());
  endfunction

  function automatic void generate_frame();
    frame_c f;
    gen_e gen;
    int unsigned pick = $urandom_range(99);
    bit domain_change = 1'b0;
    if (pick < 35) gen = GenGood;
    else gen = gen_e'($urandom_range(1, GenCount - 1));
    // The tap reads the domain the cycle after word 4, so it never changes
    // with a start word that cuts a frame
    if ($urandom_range(19) == 0 && cut_id < 0) begin
      gen_domain = 8'($urandom);
      domain_change = 1'b1;
    end
    f = make_frame(gen, gen_domain);
    f.id = frames_made;
    frames[int'(f.id)] = f;
    frames_made++;
    cov_gen[gen]++;
    push_frame(f, domain_change || f.id == 0);
    push_gap();
  endfunction

  // Expected outcome

  function automatic omp_ts_stamp_t adjust_stamp(omp_ts_stamp_t t, longint adjust);
    omp_ts_stamp_t r;
    longint value = longint'(t.ns) * UnitsPerNs + longint'(t.frac) + adjust;
    r.sec = t.sec;
    if (value < 0) begin
      value += UnitsPerSec;
      r.sec = t.sec - 1;
    end else if (value >= UnitsPerSec) begin
      value -= UnitsPerSec;
      r.sec = t.sec + 1;
    end
    r.ns   = NsWidth'(value / UnitsPerNs);
    r.frac = StampFracWidth'(value % UnitsPerNs);
    return r;
  endfunction

  function automatic bit is_gptp(frame_c f);
    if (f.delivered < 19) return 1'b0;
    if (48'(take(f.data, 0, 6)) != PtpDestMac) return 1'b0;
    if (16'(take(f.data, 12, 2)) != PtpEtherType) return 1'b0;
    if (f.data[14][7:4] != MajorSdoId || f.data[15][3:0] != VersionPtp) return 1'b0;
    return f.data[18] == f.domain;
  endfunction

  function automatic expect_t judge(frame_c f, omp_ts_slot_t [NumSlots-1:0] slots);
    expect_t e;
    logic [3:0] kind;
    int unsigned length;
    bit fcs_ok;
    omp_ts_now_t rx_stamp;
    omp_ts_now_t tx_stamp;
    int slot_index;

    e.msg = '0;
    e.rx_evt = '0;
    e.egress = '0;
    e.tx_evt = '0;
    e.frame_id = int'(f.id);
    if (!is_gptp(f)) return e;

    kind = f.data[14][3:0];
    length = 32'(take(f.data, 16, 2));
    rx_stamp.local_time =
        adjust_stamp(f.now.local_time, -longint'(f.phase) - longint'(f.rx_latency));
    rx_stamp.sync_time = adjust_stamp(f.now.sync_time, -longint'(f.phase) - longint'(f.rx_latency));
    rx_stamp.steps = f.now.steps;
    tx_stamp.local_time =
        adjust_stamp(f.now.local_time, longint'(f.tx_latency) - longint'(f.phase));
    tx_stamp.sync_time = adjust_stamp(f.now.sync_time, longint'(f.tx_latency) - longint'(f.phase));
    tx_stamp.steps = f.now.steps;
    if (rx_stamp.local_time.sec != f.now.local_time.sec) begin
      if (rx_stamp.local_time.ns > f.now.local_time.ns) cov_borrow++;
      else cov_carry++;
    end
    if (tx_stamp.local_time.sec != f.now.local_time.sec) cov_carry++;

    // Receive
    fcs_ok = f.clean && f.data.size() >= 4;
    if (fcs_ok) begin
      logic [31:0] fcs = '0;
      for (int i = 0; i < 4; i++) fcs[8*i+:8] = f.data[f.data.size()-4+i];
      fcs_ok = crc32(f.data, f.data.size() - 4) == fcs;
    end
    if (!fcs_ok) begin
      e.rx_evt.fcs_error = 1'b1;
    end else if (f.data.size() - 4 < EthHeaderBytes + length || (handled(
            kind
        ) && length < type_length(
            kind
        ))) begin
      e.rx_evt.short_frame = 1'b1;
    end else
    if (kind inside {4'hB, 4'hC, 4'hD}) begin
    end else if (!handled(kind)) begin
      e.rx_evt.unknown_type = 1'b1;
    end else begin
      e.msg.valid = 1'b1;
      e.msg.kind = omp_ts_msg_e'(kind);
      e.msg.two_step = f.data[20][1];
      e.msg.seq_id = 16'(take(f.data, 44, 2));
      e.msg.source = 80'(take(f.data, 34, 10));
      e.msg.correction = 64'(take(f.data, 22, 8));
      e.msg.log_interval = f.data[47];
      e.msg.body_time = 80'(take(f.data, 48, 10));
      if (kind == 4'h3 || kind == 4'hA) e.msg.requesting = 80'(take(f.data, 58, 10));
      if (kind == 4'h8) begin
        e.msg.tlv_valid = 80'(take(f.data, 58, 10)) == TlvHeader;
        e.msg.rate_offset = 32'(take(f.data, 68, 4));
        e.msg.tlv_rest = 144'(take(f.data, 72, 18));
      end
      e.msg.ingress_local = rx_stamp.local_time;
      e.msg.ingress_sync = rx_stamp.sync_time;
      e.msg.ingress_steps = rx_stamp.steps;
      e.rx_evt.rx_sync = kind == 4'h0;
      e.rx_evt.rx_follow_up = kind == 4'h8;
      e.rx_evt.rx_pdelay_req = kind == 4'h2;
      e.rx_evt.rx_pdelay_resp = kind == 4'h3;
      e.rx_evt.rx_pdelay_resp_fu = kind == 4'hA;
    end

    // Transmit
    slot_index = kind == 4'h0 ? SlotSync : kind == 4'h2 ? SlotPdelayReq :
        kind == 4'h3 ? SlotPdelayResp : -1;
    if (f.clean && f.delivered >= 46 && slot_index >= 0) begin
      if (slots[slot_index].valid && slots[slot_index].seq_id == 16'(take(f.data, 44, 2))) begin
        e.tx_evt.stamped = 1'b1;
        e.egress[slot_index].valid = 1'b1;
        e.egress[slot_index].local_time = tx_stamp.local_time;
        e.egress[slot_index].sync_time = tx_stamp.sync_time;
        e.egress[slot_index].steps = tx_stamp.steps;
      end else begin
        e.tx_evt.unmatched = 1'b1;
      end
    end
    return e;
  endfunction

  // Inputs of one cycle

  function automatic omp_ts_stamp_t random_time();
    omp_ts_stamp_t t;
    int unsigned   pick = $urandom_range(3);
    t.sec = {16'($urandom), $urandom};
    if ($urandom_range(15) == 0) t.sec = '0;
    if (pick == 0) t.ns = NsWidth'($urandom_range(0, 200_000));
    else if (pick == 1) t.ns = NsWidth'(NsPerSecond - 1 - $urandom_range(0, 200_000));
    else t.ns = NsWidth'($urandom_range(0, NsPerSecond - 1));
    t.frac = 16'($urandom);
    return t;
  endfunction

  function automatic omp_ts_latency_t random_latency();
    case ($urandom_range(
        3
    ))
      0: return '0;
      1: return omp_ts_latency_t'($urandom_range(0, 1000 * 65536));
      2: return omp_ts_latency_t'($urandom);
      default: return omp_ts_latency_t'($urandom_range(0, 65535));
    endcase
  endfunction

  function automatic void check_outputs();
    expect_t e;
    if ($isunknown({msg, rx_evt, egress, tx_evt})) fail("unknown value on an output");
    if (expects.exists(cycle)) begin
      e = expects[cycle];
      expects.delete(cycle);
    end else begin
      e.msg = '0;
      e.rx_evt = '0;
      e.egress = '0;
      e.tx_evt = '0;
      e.frame_id = -1;
    end

    // A slot closed or reopened for another sequenceId since the frame's end
    // takes no stamp
    for (int k = 0; k < NumSlots; k++) begin
      if (e.egress[k].valid && !(slot[k].valid &&
          slot[k].seq_id == 16'(take(frames[e.frame_id].data, 44, 2)))) begin
        e.egress[k] = '0;
        e.tx_evt.stamped = 1'b0;
        e.tx_evt.unmatched = 1'b1;
        cov_reopened++;
      end
    end

    if (e.frame_id >= 0 && (msg !== e.msg || rx_evt !== e.rx_evt || egress !== e.egress ||
                            tx_evt !== e.tx_evt)) begin
      frame_c f = frames[e.frame_id];
      $display("frame %0d of kind %s, %0d bytes, %0d delivered, clean %0d", f.id, f.gen.name(),
               f.data.size(), f.delivered, f.clean);
    end
    if (msg !== e.msg) fail($sformatf("record %p, expected %p", msg, e.msg));
    if (rx_evt !== e.rx_evt) fail($sformatf("receive events %p, expected %p", rx_evt, e.rx_evt));
    if (egress !== e.egress) fail($sformatf("egress %p, expected %p", egress, e.egress));
    if (tx_evt !== e.tx_evt) fail($sformatf("transmit events %p, expected %p", tx_evt, e.tx_evt));
    if (msg.valid) cov_record[msg.kind]++;
    if (rx_evt.fcs_error) cov_fcs++;
    if (rx_evt.short_frame) cov_short++;
    if (rx_evt.unknown_type) cov_unknown++;
    if (tx_evt.unmatched) cov_unmatched++;
    for (int k = 0; k < NumSlots; k++) if (egress[k].valid) cov_stamped[k]++;
  endfunction

  function automatic void kill_open();
    foreach (open_ids[i]) begin
      frames[open_ids[i]].killed = 1'b1;
      cov_killed++;
    end
    open_ids.delete();
    expects.delete();
  endfunction

  function automatic void drive_word(wire_t w);
    xgmii = w.word;
    if (w.domain >= 0) ctrl.domain = 8'(w.domain);
    if (w.first_id >= 0) begin
      frame_c f = frames[w.first_id];
      f.first_seen = 1'b1;
      f.now = now;
      f.phase = phase;
      f.rx_latency = port_ctrl.rx_latency;
      f.tx_latency = port_ctrl.tx_latency;
    end
    if (w.last_id >= 0) begin
      frame_c f = frames[w.last_id];
      foreach (open_ids[i]) if (open_ids[i] == w.last_id) open_ids.delete(i);
      if (!f.killed && rst_n) begin
        if (!f.first_seen) fail($sformatf("frame %0d ends before its first word", f.id));
        expects[cycle+RxReleaseCycles] = judge(f, slot);
      end
    end
    if (w.start_id >= 0) begin
      if (frames[w.start_id].express) open_ids.push_back(w.start_id);
      if (!rst_n) frames[w.start_id].killed = 1'b1;
      recent_seq = frames[w.start_id].data.size() >= 46 ?
          16'(take(frames[w.start_id].data, 44, 2)) : 16'($urandom);
    end
  endfunction

  function automatic void drive_cycle();
    // Time, phase and latencies change freely, the taps take them with the word
    now.local_time = random_time();
    now.sync_time = random_time();
    now.steps = 8'($urandom);
    phase = omp_ts_phase_t'($urandom);
    if ($urandom_range(63) == 0) port_ctrl.rx_latency = random_latency();
    if ($urandom_range(63) == 0) port_ctrl.tx_latency = random_latency();
    if ($urandom_range(7) == 0) begin
      for (int k = 0; k < NumSlots; k++) begin
        slot[k].valid  = $urandom_range(3) != 0;
        slot[k].seq_id = $urandom_range(1) == 1 ? recent_seq : 16'($urandom);
      end
    end
    port_ctrl.speed = omp_speed_e'($urandom_range(2));

    case (ce_mode)
      0: ce = 1'b1;
      1: ce = $urandom_range(1) == 1;
      default: ce = $urandom_range(7) == 0;
    endcase
    if (!ce) begin
      xgmii.data = $urandom;
      xgmii.ctrl = 4'($urandom);
      return;
    end
    while (stream.size() < 4 && frames_made < NumFrames) generate_frame();
    // Idles after the last frame end one that was cut short
    if (stream.size() == 0) begin
      wire_t w = new_wire();
      w.last_id = cut_id;
      cut_id = -1;
      drive_word(w);
      return;
    end
    drive_word(stream.pop_front());
  endfunction

  initial begin
    int unsigned watchdog;
    errors = 0;
    frames_made = 0;
    cut_id = -1;
    recent_seq = '0;
    ce_mode = 0;
    reset_left = ResetEvery / 2;
    reset_hold = 0;
    cycle = 0;
    ctrl = '0;
    ctrl.domain = 8'($urandom);
    gen_domain = ctrl.domain;
    port_ctrl = '0;
    port_ctrl.rx_latency = random_latency();
    port_ctrl.tx_latency = random_latency();
    now = '0;
    phase = '0;
    slot = '0;
    ce = 1'b0;
    xgmii = XgmiiIdleWord;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    watchdog = 0;
    while ((frames_made < NumFrames || stream.size() != 0 || expects.size() != 0) &&
           watchdog < WatchdogCycles) begin
      @(negedge clk);
      watchdog++;
      if (rst_n) check_outputs();
      if (cycle % 1500 == 0) ce_mode = $urandom_range(2);

      // Reset in the middle of a frame now and then
      if (reset_hold > 0) begin
        reset_hold--;
        if (reset_hold == 0) rst_n = 1'b1;
      end else if (open_ids.size() != 0 && frames_made >= reset_left) begin
        rst_n = 1'b0;
        reset_hold = $urandom_range(1, 3);
        reset_left = frames_made + ResetEvery;
        cov_reset++;
        kill_open();
      end
      drive_cycle();
      if (!rst_n) kill_open();
    end
    repeat (20) begin
      @(negedge clk);
      check_outputs();
      drive_cycle();
    end

    if (watchdog >= WatchdogCycles) fail("watchdog expired");
    $display("frames %0d, resets %0d, frames cut by a reset %0d, back to back %0d", frames_made,
             cov_reset, cov_killed, cov_back_to_back);
    $write("generated");
    for (int g = 0; g < GenCount; g++) begin
      automatic gen_e gen = gen_e'(g);
      $write(" %s %0d", gen.name(), cov_gen[g]);
    end
    $display("");
    $display("end lanes %0d %0d %0d %0d", cov_end_lane[0], cov_end_lane[1], cov_end_lane[2],
             cov_end_lane[3]);
    $display(
        "records Sync %0d, Follow_Up %0d, Pdelay_Req %0d, Pdelay_Resp %0d, Pdelay_Resp_Follow_Up %0d",
        cov_record[MsgSync], cov_record[MsgFollowUp], cov_record[MsgPdelayReq],
        cov_record[MsgPdelayResp], cov_record[MsgPdelayRespFollowUp]);
    $display("fcs_error %0d, short_frame %0d, unknown_type %0d, bad TLV %0d", cov_fcs, cov_short,
             cov_unknown, cov_tlv_bad);
    $display(
        "stamped Sync %0d, Pdelay_Req %0d, Pdelay_Resp %0d, unmatched %0d, borrow %0d, carry %0d",
        cov_stamped[SlotSync], cov_stamped[SlotPdelayReq], cov_stamped[SlotPdelayResp],
        cov_unmatched, cov_borrow, cov_carry);
    $display("slots changed between a frame's end and its return %0d", cov_reopened);
    if (cov_record[MsgSync] == 0 || cov_record[MsgFollowUp] == 0 || cov_record[MsgPdelayReq] == 0 ||
        cov_record[MsgPdelayResp] == 0 || cov_record[MsgPdelayRespFollowUp] == 0)
      fail("a record type was never released");
    if (cov_fcs == 0 || cov_short == 0 || cov_unknown == 0 || cov_unmatched == 0)
      fail("an event never came");
    if (cov_stamped[0] == 0 || cov_stamped[1] == 0 || cov_stamped[2] == 0)
      fail("a slot was never stamped");
    if (cov_borrow == 0 || cov_carry == 0 || cov_reset == 0 || cov_reopened == 0)
      fail("a case was never seen");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
