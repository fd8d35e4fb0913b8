// Testbench models of the time synchronization core's top-level tests
//
// Harness calls. The test files are included in tb_tsync and call its tasks
// directly. Cores are 0 to NumCores - 1, ports 0 to NumPorts - 1, and times
// are true times in femtoseconds unless a name says otherwise.
//
//   At time 0, before harness_start(): num_cores, core_ppm[c],
//     port_speed[c][p], msg_backpressure_pct[c][p], msg_stall[c][p],
//     bg_load_pct[c][p], bg_max_bytes, queue_delay_max_ns, ptp_check_on[c]
//     (harness_defaults() reads them from plusargs before the test starts),
//     and the links: link_connect(core_a, port_a, core_b, port_b,
//     delay_ab_fs, delay_ba_fs) or harness_default_links()
//   harness_start(): clocks run and both resets of every core are released
//   APB: apb_write(c, addr, data), apb_read(c, addr, data, slverr),
//     reg_read(c, addr, data), reg_expect(c, addr, value, what), and
//     apb_access_from(c, write, addr, wdata, rdata, slverr, wait_states)
//     with its setup phase in the cycle just started (hold apb_busy[c])
//   Set-ups: configure_core(c), configure_port(c, p, role, log_interval),
//     configure_all(log_interval), port_addr(p, offset), counter_addr
//   Cycles and time: wait_edge(c), wait_cycles(c, n), wait_until_edge(c, n),
//     edge_count[c] (index of the last rising edge and of the cycle it
//     starts), now_fs(), wait_until_fs(t), wait_us(us)
//   Resets, at a falling edge: assert_reset(c, core, time),
//     release_reset(c, core, time, release_cycle). A reset that falls in
//     cycle m holds its part in reset from cycle m + 2, whatever the other
//     reset does. After a release in cycle m the core is out of reset from
//     cycle m + 2 and the clock's zero edge is m + 3.
//   Clocks: clock_model[c].local_at(t) in 2^-32 ns, .time_at_edge(n),
//     .set_increment(from_edge, increment), local_stamp(c, t) in 2^-16 ns,
//     local_ns(c, t). ptp_time_o is checked against the model every cycle
//     while ptp_check_on[c] is set.
//   Monitors (ts_frame): tx_frames[c][p] and rx_frames[c][p] hold every frame
//     on each XGMII with its medium time and spec_stamp, msg_log[c][p] every
//     frame taken from msg_req_o with its offer cycle, links[l].frames[dir]
//     the frames that arrived over link l (dir 0 runs from a to b)
//   Link faults: links[l].drop_next(dir, type), corrupt_next(dir, type),
//     inject(dir, bytes), set_down(dir, down), a type of -1 for any frame
//   Stamps: audit_responder_stamps(c, p, from, to, audit)
//   Results: tb_fail(message), tb_check(ok, message), measure(name, value,
//     unit, target), test_name_is(name, base)

package omp_ts_tb_pkg;
  import omp_pkg::*;
  import omp_ts_pkg::*;

  // Register map, byte addresses
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegVersion = 16'h004;
  localparam logic [15:0] RegCtrl = 16'h008;
  localparam logic [15:0] RegClockIdHi = 16'h00C;
  localparam logic [15:0] RegClockIdLo = 16'h010;
  localparam logic [15:0] RegSyncCtrl = 16'h014;
  localparam logic [15:0] RegPdCtrl = 16'h018;
  localparam logic [15:0] RegPdDelayThresh = 16'h01C;
  localparam logic [15:0] RegRateBound = 16'h020;
  localparam logic [15:0] RegIrqStatus = 16'h024;
  localparam logic [15:0] RegIrqEnable = 16'h028;
  localparam logic [15:0] RegLocalIncFrac = 16'h040;
  localparam logic [15:0] RegLocalIncNs = 16'h044;
  localparam logic [15:0] RegSyncIncFrac = 16'h048;
  localparam logic [15:0] RegSyncIncNs = 16'h04C;
  localparam logic [15:0] RegRateLo = 16'h050;
  localparam logic [15:0] RegRateHi = 16'h054;
  localparam logic [15:0] RegTrim = 16'h058;
  localparam logic [15:0] RegStepCount = 16'h05C;
  localparam logic [15:0] RegTimeCapture = 16'h060;
  localparam logic [15:0] RegCapLocalSecHi = 16'h064;
  localparam logic [15:0] RegCapLocalSecLo = 16'h068;
  localparam logic [15:0] RegCapLocalNs = 16'h06C;
  localparam logic [15:0] RegCapLocalFrac = 16'h070;
  localparam logic [15:0] RegCapSyncSecHi = 16'h074;
  localparam logic [15:0] RegCapSyncSecLo = 16'h078;
  localparam logic [15:0] RegCapSyncNs = 16'h07C;
  localparam logic [15:0] RegCapSyncFrac = 16'h080;
  localparam logic [15:0] RegCapSteps = 16'h084;
  localparam logic [15:0] RegSetSecHi = 16'h088;
  localparam logic [15:0] RegSetSecLo = 16'h08C;
  localparam logic [15:0] RegSetNs = 16'h090;
  localparam logic [15:0] RegSetFrac = 16'h094;
  localparam logic [15:0] RegTimeCmd = 16'h098;

  localparam logic [15:0] ClockRegFirst = 16'h040;
  localparam logic [15:0] ClockRegLast = 16'h098;

  // Port page offsets
  localparam logic [15:0] PortCtrl = 16'h00;
  localparam logic [15:0] PortMacHi = 16'h04;
  localparam logic [15:0] PortMacLo = 16'h08;
  localparam logic [15:0] PortRxLatency = 16'h0C;
  localparam logic [15:0] PortTxLatency = 16'h10;
  localparam logic [15:0] PortPdStatus = 16'h14;
  localparam logic [15:0] PortNrr = 16'h18;
  localparam logic [15:0] PortLinkDelayLo = 16'h1C;
  localparam logic [15:0] PortLinkDelayHi = 16'h20;
  localparam logic [15:0] PortCounters = 16'h80;

  typedef enum int unsigned {
    CntRxSync = 0,
    CntRxFollowUp = 1,
    CntRxPdelayReq = 2,
    CntRxPdelayResp = 3,
    CntRxPdelayRespFu = 4,
    CntRxFcsErr = 5,
    CntRxShort = 6,
    CntRxUnknown = 7,
    CntTxSync = 8,
    CntTxFollowUp = 9,
    CntTxPdelayReq = 10,
    CntTxPdelayResp = 11,
    CntTxPdelayRespFu = 12,
    CntTxStamped = 13,
    CntTxUnmatched = 14,
    CntPdNoMatch = 15,
    CntPdLost = 16,
    CntPdMultiple = 17,
    CntPdDelayHigh = 18,
    CntPdNrrRange = 19,
    CntPdEgressTimeout = 20,
    CntPdBadCorrection = 21
  } ts_counter_e;

  localparam int unsigned NumCounters = 22;

  // Reset values
  localparam logic [31:0] IdValue = 32'h4F4D5453;
  localparam logic [31:0] CtrlReset = 32'h0007_0000;
  localparam logic [31:0] SyncCtrlReset = 32'h0000_00FD;
  localparam logic [31:0] PdDelayThreshReset = 32'd10000;
  localparam logic [31:0] RateBoundReset = 32'd1099511628;
  localparam logic [31:0] PortCtrlReset = 32'h0000_0008;
  localparam logic [35:0] LocalIncReset = 36'h1_E041_8937;

  function automatic logic [15:0] port_addr(input int unsigned port, input logic [15:0] offset);
    return 16'(16'h100 * (port + 1)) + offset;
  endfunction

  function automatic logic [15:0] counter_addr(input int unsigned port, input ts_counter_e counter);
    return port_addr(port, PortCounters + 16'(4 * int'(counter)));
  endfunction

  function automatic logic [31:0] port_ctrl_value(input omp_ts_role_e role, input omp_speed_e speed,
                                                  input int log_interval);
    return {16'd0, 8'(log_interval), 4'd0, 2'(speed), 2'(role)};
  endfunction

  // Both resets are low from time 0 and are first sampled at edge 0, so the
  // core and the clock unit are in reset from cycle 1 and every output is
  // unknown in cycle 0.
  localparam longint PowerUpResetCycle = 1;

  // Time units
  localparam longint FsPerNs = 1_000_000;
  localparam longint NominalPeriodFs = 1_876_000;
  localparam real TwoPow16 = 65536.0;
  localparam real TwoPow32 = 4294967296.0;

  // Time in 2^-32 ns, wide enough for any local time
  typedef bit [95:0] ts_fine_t;

  function automatic longint floor_div(input longint value, input longint divisor);
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic string speed_name(input omp_speed_e speed);
    case (speed)
      Speed10G: return "10g";
      Speed2G5: return "2g5";
      default:  return "1g";
    endcase
  endfunction

  function automatic longint byte_fs(input omp_speed_e speed);
    case (speed)
      Speed10G: return 800_000;
      Speed2G5: return 3_200_000;
      default:  return 8_000_000;
    endcase
  endfunction

  function automatic longint word_fs(input omp_speed_e speed);
    return 4 * byte_fs(speed);
  endfunction

  // PCS latencies of the model, reference plane to medium. They are whole
  // eighths of a nanosecond, so exact both in femtoseconds and in 2^-16 ns.
  // They stay below 10 ns because the core takes them in local units: at
  // 100 ppm that costs 1 ps.
  function automatic longint tx_pcs_latency_fs(input omp_speed_e speed);
    case (speed)
      Speed10G: return 4_125_000;
      Speed2G5: return 7_250_000;
      default:  return 8_500_000;
    endcase
  endfunction

  function automatic longint rx_pcs_latency_fs(input omp_speed_e speed);
    case (speed)
      Speed10G: return 6_375_000;
      Speed2G5: return 9_625_000;
      default:  return 9_875_000;
    endcase
  endfunction

  function automatic logic [31:0] latency_register(input longint latency_fs);
    return 32'((latency_fs * 65536) / FsPerNs);
  endfunction

  // Phase of a word in 2^-16 ns, rounded to nearest
  function automatic omp_ts_phase_t phase_value(input longint phase_fs);
    return omp_ts_phase_t'((phase_fs * 65536 + FsPerNs / 2) / FsPerNs);
  endfunction

  // Stamps and PTP times
  function automatic longint ptp_to_stamp(input logic [47:0] sec, input logic [31:0] ns);
    return ((longint'(sec) * 1_000_000_000) + longint'(ns)) * 65536;
  endfunction

  function automatic longint fine_to_stamp(input ts_fine_t value);
    return longint'(value >> 16);
  endfunction

  function automatic real fine_to_ns(input ts_fine_t value);
    return real'(value) / TwoPow32;
  endfunction

  function automatic omp_time_t fine_to_time(input ts_fine_t value);
    ts_fine_t whole_ns;
    omp_time_t result;
    whole_ns = value >> 32;
    result.sec = 48'(whole_ns / 1_000_000_000);
    result.ns = 32'(whole_ns % 1_000_000_000);
    return result;
  endfunction

  // CRC-32 of IEEE 802.3, the value zlib's crc32 returns
  function automatic logic [31:0] crc32_bytes(input byte unsigned bytes[$], input int unsigned count);
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    for (int unsigned i = 0; i < count; i++) begin
      crc = crc ^ {24'd0, bytes[i]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // FCS, least significant byte first on the wire
  function automatic void append_fcs(ref byte unsigned bytes[$]);
    logic [31:0] fcs;
    fcs = crc32_bytes(bytes, bytes.size());
    for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
  endfunction

  function automatic bit fcs_good(input byte unsigned bytes[$]);
    logic [31:0] fcs;
    int unsigned n;
    n = bytes.size();
    if (n < 5) return 1'b0;
    fcs = crc32_bytes(bytes, n - 4);
    return {bytes[n-1], bytes[n-2], bytes[n-3], bytes[n-4]} == fcs;
  endfunction

  function automatic string bytes_hex(input byte unsigned bytes[$]);
    string text;
    text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02x", bytes[i])};
    return text;
  endfunction

  // gPTP message with its Ethernet header
  class ts_ptp_msg;
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [15:0] ether_type;
    logic [3:0] major_sdo_id;
    logic [3:0] msg_type;
    logic [3:0] minor_version;
    logic [3:0] version;
    int unsigned length;
    logic [7:0] domain;
    logic [7:0] minor_sdo_id;
    logic [15:0] flags;
    longint correction;
    logic [31:0] type_specific;
    logic [63:0] source_clock;
    logic [15:0] source_port;
    logic [15:0] seq_id;
    logic [7:0] control;
    logic signed [7:0] log_interval;
    logic [47:0] body_sec;
    logic [31:0] body_ns;
    logic [63:0] requesting_clock;
    logic [15:0] requesting_port;

    // Follow_Up information TLV
    logic [15:0] tlv_type;
    logic [15:0] tlv_length;
    logic [23:0] org_id;
    logic [23:0] org_subtype;
    logic signed [31:0] rate_offset;
    logic [15:0] gm_time_base;
    logic [95:0] last_gm_phase_change;
    logic [31:0] last_gm_freq_change;

    function new();
      dst_mac = PtpDestMac;
      src_mac = 48'h02_00_00_00_00_01;
      ether_type = PtpEtherType;
      major_sdo_id = MajorSdoId;
      version = VersionPtp;
      minor_version = MinorVersionPtp;
      domain = 8'd0;
      minor_sdo_id = 8'd0;
      flags = 16'h0008;
      correction = 0;
      type_specific = 32'd0;
      source_clock = 64'd0;
      source_port = 16'd1;
      seq_id = 16'd0;
      log_interval = 8'sh7F;
      body_sec = 48'd0;
      body_ns = 32'd0;
      requesting_clock = 64'd0;
      requesting_port = 16'd0;
      tlv_type = 16'd3;
      tlv_length = 16'd28;
      org_id = 24'h0080C2;
      org_subtype = 24'd1;
      rate_offset = 32'sd0;
      gm_time_base = 16'd0;
      last_gm_phase_change = 96'd0;
      last_gm_freq_change = 32'd0;
    endfunction

    // Header fields that follow from the type, as the core's builder sets them
    function void set_type(input omp_ts_msg_e kind);
      msg_type = kind;
      case (kind)
        MsgSync: begin
          length = LenSync;
          control = 8'd0;
          flags = 16'h0208;
        end
        MsgFollowUp: begin
          length = LenFollowUp;
          control = 8'd2;
          flags = 16'h0008;
        end
        MsgPdelayResp: begin
          length = LenPdelay;
          control = 8'd5;
          flags = 16'h0208;
        end
        default: begin
          length = LenPdelay;
          control = 8'd5;
          flags = 16'h0008;
        end
      endcase
    endfunction

    function longint body_stamp();
      return ptp_to_stamp(body_sec, body_ns) + correction;
    endfunction

    function string describe();
      return $sformatf("type %0h seq %0d source %016h:%0d", msg_type, seq_id, source_clock,
                       source_port);
    endfunction

    // Frame without padding and FCS
    function void encode(ref byte unsigned bytes[$]);
      bytes.delete();
      for (int i = 5; i >= 0; i--) bytes.push_back(dst_mac[8*i+:8]);
      for (int i = 5; i >= 0; i--) bytes.push_back(src_mac[8*i+:8]);
      bytes.push_back(ether_type[15:8]);
      bytes.push_back(ether_type[7:0]);
      bytes.push_back({major_sdo_id, msg_type});
      bytes.push_back({minor_version, version});
      bytes.push_back(8'(length >> 8));
      bytes.push_back(8'(length));
      bytes.push_back(domain);
      bytes.push_back(minor_sdo_id);
      bytes.push_back(flags[15:8]);
      bytes.push_back(flags[7:0]);
      for (int i = 7; i >= 0; i--) bytes.push_back(8'(correction >> (8 * i)));
      for (int i = 3; i >= 0; i--) bytes.push_back(type_specific[8*i+:8]);
      for (int i = 7; i >= 0; i--) bytes.push_back(source_clock[8*i+:8]);
      bytes.push_back(source_port[15:8]);
      bytes.push_back(source_port[7:0]);
      bytes.push_back(seq_id[15:8]);
      bytes.push_back(seq_id[7:0]);
      bytes.push_back(control);
      bytes.push_back(log_interval);

      // Body
      case (msg_type)
        MsgSync, MsgPdelayReq: begin
          for (int i = 0; i < ((msg_type == MsgSync) ? 10 : 20); i++) bytes.push_back(8'd0);
        end
        MsgFollowUp: begin
          push_time(bytes);
          bytes.push_back(tlv_type[15:8]);
          bytes.push_back(tlv_type[7:0]);
          bytes.push_back(tlv_length[15:8]);
          bytes.push_back(tlv_length[7:0]);
          for (int i = 2; i >= 0; i--) bytes.push_back(org_id[8*i+:8]);
          for (int i = 2; i >= 0; i--) bytes.push_back(org_subtype[8*i+:8]);
          for (int i = 3; i >= 0; i--) bytes.push_back(rate_offset[8*i+:8]);
          bytes.push_back(gm_time_base[15:8]);
          bytes.push_back(gm_time_base[7:0]);
          for (int i = 11; i >= 0; i--) bytes.push_back(last_gm_phase_change[8*i+:8]);
          for (int i = 3; i >= 0; i--) bytes.push_back(last_gm_freq_change[8*i+:8]);
        end
        default: begin
          push_time(bytes);
          for (int i = 7; i >= 0; i--) bytes.push_back(requesting_clock[8*i+:8]);
          bytes.push_back(requesting_port[15:8]);
          bytes.push_back(requesting_port[7:0]);
        end
      endcase
    endfunction

    function void push_time(ref byte unsigned bytes[$]);
      for (int i = 5; i >= 0; i--) bytes.push_back(body_sec[8*i+:8]);
      for (int i = 3; i >= 0; i--) bytes.push_back(body_ns[8*i+:8]);
    endfunction

    // Fields of a frame without FCS. Returns 0 unless the frame is long
    // enough for the header and the body of its type.
    function bit decode(input byte unsigned bytes[$]);
      int unsigned n;
      n = bytes.size();
      if (n < EthHeaderBytes + PtpHeaderBytes) return 1'b0;
      dst_mac = {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]};
      src_mac = {bytes[6], bytes[7], bytes[8], bytes[9], bytes[10], bytes[11]};
      ether_type = {bytes[12], bytes[13]};
      major_sdo_id = bytes[14][7:4];
      msg_type = bytes[14][3:0];
      minor_version = bytes[15][7:4];
      version = bytes[15][3:0];
      length = {bytes[16], bytes[17]};
      domain = bytes[18];
      minor_sdo_id = bytes[19];
      flags = {bytes[20], bytes[21]};
      correction = 0;
      for (int i = 0; i < 8; i++) correction = (correction << 8) | longint'(bytes[22+i]);
      type_specific = {bytes[30], bytes[31], bytes[32], bytes[33]};
      source_clock = 0;
      for (int i = 0; i < 8; i++) source_clock = (source_clock << 8) | 64'(bytes[34+i]);
      source_port = {bytes[42], bytes[43]};
      seq_id = {bytes[44], bytes[45]};
      control = bytes[46];
      log_interval = bytes[47];

      if (msg_type == MsgSync || msg_type == MsgPdelayReq) return 1'b1;
      if (n < 58) return 1'b0;
      body_sec = {bytes[48], bytes[49], bytes[50], bytes[51], bytes[52], bytes[53]};
      body_ns = {bytes[54], bytes[55], bytes[56], bytes[57]};
      if (msg_type == MsgFollowUp) begin
        if (n < 90) return 1'b0;
        tlv_type = {bytes[58], bytes[59]};
        tlv_length = {bytes[60], bytes[61]};
        org_id = {bytes[62], bytes[63], bytes[64]};
        org_subtype = {bytes[65], bytes[66], bytes[67]};
        rate_offset = {bytes[68], bytes[69], bytes[70], bytes[71]};
        gm_time_base = {bytes[72], bytes[73]};
        last_gm_phase_change = 0;
        for (int i = 0; i < 12; i++) begin
          last_gm_phase_change = (last_gm_phase_change << 8) | 96'(bytes[74+i]);
        end
        last_gm_freq_change = {bytes[86], bytes[87], bytes[88], bytes[89]};
        return 1'b1;
      end
      if (n < 68) return 1'b0;
      requesting_clock = 0;
      for (int i = 0; i < 8; i++) requesting_clock = (requesting_clock << 8) | 64'(bytes[58+i]);
      requesting_port = {bytes[66], bytes[67]};
      return 1'b1;
    endfunction
  endclass

  // Frame with a good FCS built from a message
  function automatic void ptp_frame_bytes(input ts_ptp_msg msg, ref byte unsigned bytes[$]);
    msg.encode(bytes);
    while (bytes.size() < MinFrameBytes) bytes.push_back(8'd0);
    append_fcs(bytes);
  endfunction

  // One frame seen on an XGMII or taken from a message stream
  localparam int DirTx = 0;
  localparam int DirRx = 1;

  class ts_frame;
    int core;
    int port;
    int dir;
    byte unsigned bytes[$];
    bit sfd_ok;
    bit error_end;
    bit fcs_ok;
    longint ref_fs;
    longint medium_fs;
    longint send_fs;
    longint start_cycle;
    longint data_cycle;
    longint end_cycle;
    int data_lane;
    ts_ptp_msg ptp;

    // The specification's stamp of this frame from the phase, the clock and
    // the latency register, in 2^-16 ns, and whether it could be formed
    longint spec_stamp;
    bit spec_valid;

    // Set for a frame taken from a message stream
    longint offer_cycle;
    longint take_cycle;
    bit cut;

    // gPTP frame of any domain, decoded from the bytes without FCS
    function void parse(input bit has_fcs);
      byte unsigned body[$];
      ts_ptp_msg msg;
      body = bytes;
      if (has_fcs) begin
        fcs_ok = fcs_good(bytes);
        repeat (4) if (body.size() != 0) void'(body.pop_back());
      end
      ptp = null;
      if (body.size() < EthHeaderBytes + PtpHeaderBytes) return;
      if ({body[0], body[1], body[2], body[3], body[4], body[5]} != PtpDestMac) return;
      if ({body[12], body[13]} != PtpEtherType) return;
      msg = new();
      void'(msg.decode(body));
      ptp = msg;
    endfunction

    function bit is_type(input omp_ts_msg_e kind);
      return ptp != null && ptp.msg_type == kind;
    endfunction

    function string describe();
      string text;
      text = $sformatf("core %0d port %0d %s, %0d bytes, /T/ in cycle %0d", core, port,
                       (dir == DirTx) ? "tx" : "rx", bytes.size(), end_cycle);
      if (ptp != null) text = {text, ", ", ptp.describe()};
      return text;
    endfunction
  endclass

  // Word by word decoder of one XGMII
  class ts_xgmii_decoder;
    int core;
    int port;
    int dir;
    longint medium_offset_fs;
    bit in_frame;
    int preamble_count;
    ts_frame current;
    int unsigned frames;
    int unsigned bad_frames;

    function new(input int core_index, input int port_index, input int direction);
      core = core_index;
      port = port_index;
      dir = direction;
      in_frame = 1'b0;
    endfunction

    // Returns the frame that this word ends, or null
    function ts_frame feed(input omp_xgmii_t word, input longint slot_fs, input longint cycle,
                           input longint lane_fs);
      ts_frame done;
      done = null;
      for (int lane = 0; lane < 4; lane++) begin
        byte unsigned value;
        bit control;
        value = word.data[8*lane+:8];
        control = word.ctrl[lane];
        if (!in_frame) begin
          if (control && value == XgmiiStart && lane == 0) begin
            in_frame = 1'b1;
            preamble_count = 0;
            current = new();
            current.core = core;
            current.port = port;
            current.dir = dir;
            current.start_cycle = cycle;
            current.sfd_ok = 1'b0;
            current.error_end = 1'b0;
          end
          continue;
        end
        if (preamble_count < 7) begin
          if (control) begin
            current.error_end = 1'b1;
          end else if (preamble_count == 6) begin
            current.sfd_ok = (value == Sfd);
          end else if (value != 8'h55) begin
            current.error_end = 1'b1;
          end
          preamble_count++;
          if (control) begin
            done = finish(cycle);
            break;
          end
          continue;
        end
        if (control) begin
          if (value != XgmiiTerminate) current.error_end = 1'b1;
          if (value == XgmiiError) continue;
          done = finish(cycle);
          break;
        end
        if (current.bytes.size() == 0) begin
          current.data_cycle = cycle;
          current.data_lane = lane;
          current.ref_fs = slot_fs + lane * lane_fs;
          current.medium_fs = current.ref_fs + medium_offset_fs;
        end
        current.bytes.push_back(value);
      end
      return done;
    endfunction

    function ts_frame finish(input longint cycle);
      ts_frame frame;
      frame = current;
      frame.end_cycle = cycle;
      frame.parse(1'b1);
      if (frame.error_end || !frame.fcs_ok) bad_frames++;
      frames++;
      in_frame = 1'b0;
      current = null;
      return frame;
    endfunction
  endclass

  // XGMII words of one frame: /S/, six preamble bytes, SFD, the bytes, an
  // optional /E/, /T/ and idles to the end of the word. trailing gives the
  // lanes from /T/ to the end of the last word.
  function automatic void encode_words(input byte unsigned bytes[$], input bit error_end,
                                       ref omp_xgmii_t words[$], output int trailing);
    byte unsigned lane_value[$];
    bit lane_control[$];
    int terminate_index;
    words.delete();
    lane_value.push_back(XgmiiStart);
    lane_control.push_back(1'b1);
    repeat (6) begin
      lane_value.push_back(8'h55);
      lane_control.push_back(1'b0);
    end
    lane_value.push_back(Sfd);
    lane_control.push_back(1'b0);
    foreach (bytes[i]) begin
      lane_value.push_back(bytes[i]);
      lane_control.push_back(1'b0);
    end
    if (error_end) begin
      lane_value.push_back(XgmiiError);
      lane_control.push_back(1'b1);
    end
    terminate_index = lane_value.size();
    lane_value.push_back(XgmiiTerminate);
    lane_control.push_back(1'b1);
    while (lane_value.size() % 4 != 0) begin
      lane_value.push_back(XgmiiIdle);
      lane_control.push_back(1'b1);
    end
    trailing = lane_value.size() - terminate_index;
    for (int w = 0; w < lane_value.size() / 4; w++) begin
      omp_xgmii_t word;
      for (int lane = 0; lane < 4; lane++) begin
        word.data[8*lane+:8] = lane_value[4*w+lane];
        word.ctrl[lane] = lane_control[4*w+lane];
      end
      words.push_back(word);
    end
  endfunction

  // Frame waiting in a port model's transmit queue
  localparam int FrameCore = 0;
  localparam int FrameBackground = 1;
  localparam int FrameInjected = 2;

  class ts_wire_frame;
    byte unsigned bytes[$];
    bit error_end;
    int kind;
    longint ready_fs;
  endclass

  // Type of a gPTP frame given as bytes, or -1
  function automatic int frame_ptp_type(input byte unsigned bytes[$]);
    if (bytes.size() < 15) return -1;
    if ({bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]} != PtpDestMac) return -1;
    if ({bytes[12], bytes[13]} != PtpEtherType) return -1;
    return int'(bytes[14][3:0]);
  endfunction

  // Link faults of one direction. A type of -1 matches every frame.
  class ts_link_faults;
    int drop_types[$];
    int corrupt_types[$];
    ts_wire_frame injected[$];
    bit down;
    int unsigned dropped;
    int unsigned corrupted;
    int unsigned injected_sent;

    function bit take(ref int types[$], input int kind);
      foreach (types[i]) begin
        if (types[i] == -1 || types[i] == kind) begin
          types.delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

  // Transmit side of one port: the port model's queue, the PCS word grid at
  // the reference plane and the copy of each word that the link delivers.
  // Words are made in slot order when first asked for, so the transmit tap
  // and the far end's receive side see the same stream.
  class ts_stream;
    int core;
    int port;
    omp_speed_e speed;
    longint word_period_fs;
    longint slot0_fs;
    bit linked;
    ts_link_faults faults;
    ts_wire_frame queue[$];

    // Background traffic
    int unsigned bg_load_pct;
    int unsigned bg_max_bytes;
    longint next_bg_fs;

    // Frame in progress
    omp_xgmii_t tx_words[$];
    omp_xgmii_t rx_words[$];
    int trailing;
    int gap_lanes;

    longint next_slot;
    omp_xgmii_t tx_store[longint];
    omp_xgmii_t rx_store[longint];

    int unsigned core_frames;
    int unsigned bg_frames;

    function new(input int core_index, input int port_index, input omp_speed_e port_speed,
                 input longint slot0);
      core = core_index;
      port = port_index;
      speed = port_speed;
      word_period_fs = word_fs(port_speed);
      slot0_fs = slot0;
      linked = 1'b0;
      faults = new();
      gap_lanes = 12;
      next_slot = 0;
      next_bg_fs = 0;
    endfunction

    function longint slot_fs(input longint slot);
      return slot0_fs + slot * word_period_fs;
    endfunction

    function omp_xgmii_t tx_word(input longint slot);
      omp_xgmii_t word;
      make_through(slot);
      if (!tx_store.exists(slot)) return XgmiiIdleWord;
      word = tx_store[slot];
      tx_store.delete(slot);
      return word;
    endfunction

    function omp_xgmii_t rx_word(input longint slot);
      omp_xgmii_t word;
      make_through(slot);
      if (!rx_store.exists(slot)) return XgmiiIdleWord;
      word = rx_store[slot];
      rx_store.delete(slot);
      return word;
    endfunction

    function void make_through(input longint slot);
      while (next_slot <= slot) begin
        make_slot(next_slot);
        next_slot++;
      end
    endfunction

    function void make_slot(input longint slot);
      omp_xgmii_t tx;
      omp_xgmii_t rx;
      if (tx_words.size() == 0 && gap_lanes >= 12) start_frame(slot_fs(slot));
      if (tx_words.size() != 0) begin
        tx = tx_words.pop_front();
        rx = rx_words.pop_front();
        if (tx_words.size() == 0) gap_lanes = trailing;
      end else begin
        tx = XgmiiIdleWord;
        rx = XgmiiIdleWord;
        gap_lanes += 4;
      end
      tx_store[slot] = tx;
      if (linked) rx_store[slot] = rx;
    endfunction

    function void start_frame(input longint start_fs);
      ts_wire_frame frame;
      omp_xgmii_t words[$];
      int kind;
      frame = null;
      if (faults.injected.size() != 0) begin
        frame = faults.injected.pop_front();
      end else if (queue.size() != 0 && queue[0].ready_fs <= start_fs) begin
        frame = queue.pop_front();
      end else if (bg_load_pct != 0 && start_fs >= next_bg_fs) begin
        frame = background_frame(start_fs);
      end
      if (frame == null) return;

      encode_words(frame.bytes, frame.error_end, words, trailing);
      if (frame.kind == FrameInjected) begin
        faults.injected_sent++;
        tx_words.delete();
        foreach (words[i]) tx_words.push_back(XgmiiIdleWord);
        rx_words = words;
        return;
      end
      if (frame.kind == FrameCore) core_frames++;
      tx_words = words;
      kind = frame_ptp_type(frame.bytes);
      if (faults.down || faults.take(faults.drop_types, kind)) begin
        faults.dropped++;
        rx_words.delete();
        foreach (words[i]) rx_words.push_back(XgmiiIdleWord);
      end else if (faults.take(faults.corrupt_types, kind)) begin
        byte unsigned corrupt[$];
        int unused_trailing;
        faults.corrupted++;
        corrupt = frame.bytes;
        corrupt[corrupt.size()-1] ^= 8'hFF;
        encode_words(corrupt, frame.error_end, rx_words, unused_trailing);
      end else begin
        rx_words = words;
      end
    endfunction

    // Frame of random length that no tap parses, then the start of the next
    // one after a gap that gives the load asked for
    function ts_wire_frame background_frame(input longint start_fs);
      ts_wire_frame frame;
      int unsigned length;
      longint busy_fs;
      frame = new();
      frame.kind = FrameBackground;
      frame.ready_fs = start_fs;
      length = ($urandom_range(0, 1) == 0) ? $urandom_range(60, 128) :
          $urandom_range(60, (bg_max_bytes < 60) ? 60 : bg_max_bytes);
      frame.bytes.push_back(8'h02);
      repeat (5) frame.bytes.push_back(8'($urandom));
      frame.bytes.push_back(8'h02);
      frame.bytes.push_back(8'(core));
      frame.bytes.push_back(8'(port));
      repeat (3) frame.bytes.push_back(8'($urandom));
      frame.bytes.push_back(8'h08);
      frame.bytes.push_back(8'h00);
      while (frame.bytes.size() < length) frame.bytes.push_back(8'($urandom));
      append_fcs(frame.bytes);
      bg_frames++;
      busy_fs = (length + 24) * byte_fs(speed);
      next_bg_fs = start_fs + busy_fs +
          (busy_fs * (100 - bg_load_pct) / bg_load_pct) * $urandom_range(0, 200) / 100;
      return frame;
    endfunction

    // Frame taken from the core. A finished frame is padded and gets its
    // FCS, a cut one goes out as it stands and ends with /E/.
    function void push_core_frame(input byte unsigned bytes[$], input bit cut,
                                  input longint ready);
      ts_wire_frame frame;
      frame = new();
      frame.kind = FrameCore;
      frame.bytes = bytes;
      frame.error_end = cut;
      frame.ready_fs = ready;
      if (!cut) begin
        while (frame.bytes.size() < MinFrameBytes) frame.bytes.push_back(8'd0);
        append_fcs(frame.bytes);
      end
      queue.push_back(frame);
    endfunction
  endclass

  // Link between port a of one core and port b of another. Direction 0 runs
  // from a to b.
  class ts_link;
    int core[2];
    int port[2];
    longint delay_fs[2];
    ts_link_faults faults[2];
    ts_frame frames[2][$];

    function new(input int core_a, input int port_a, input int core_b, input int port_b,
                 input longint delay_ab_fs, input longint delay_ba_fs);
      core[0] = core_a;
      port[0] = port_a;
      core[1] = core_b;
      port[1] = port_b;
      delay_fs[0] = delay_ab_fs;
      delay_fs[1] = delay_ba_fs;
      faults[0] = new();
      faults[1] = new();
    endfunction

    function void drop_next(input int dir, input int kind);
      faults[dir].drop_types.push_back(kind);
    endfunction

    function void corrupt_next(input int dir, input int kind);
      faults[dir].corrupt_types.push_back(kind);
    endfunction

    // A frame given as bytes without preamble, sent on the next idle gap.
    // The FCS is added unless add_fcs is 0.
    function void inject(input int dir, input byte unsigned bytes[$], input bit add_fcs = 1'b1);
      ts_wire_frame frame;
      frame = new();
      frame.kind = FrameInjected;
      frame.bytes = bytes;
      if (add_fcs) append_fcs(frame.bytes);
      faults[dir].injected.push_back(frame);
    endfunction

    function void set_down(input int dir, input bit down);
      faults[dir].down = down;
    endfunction
  endclass

  // Local clock of one core as the specification defines it. An epoch starts
  // at the first cycle of the clock unit's reset. Its clock reads 0 up to its
  // zero edge R, the time of edge R + k is k increments, and a new increment
  // applies from a given edge on.
  class ts_clock_epoch;
    longint from_cycle;
    longint zero_edge;
    longint seg_from[$];
    ts_fine_t seg_base[$];
    ts_fine_t seg_inc[$];
  endclass

  class ts_clock_model;
    longint period_fs;
    longint first_edge_fs;
    ts_clock_epoch epochs[$];

    function new(input longint period, input longint first_edge);
      ts_clock_epoch epoch;
      period_fs = period;
      first_edge_fs = first_edge;
      epoch = new();
      epoch.from_cycle = -(longint'(1) << 62);
      epoch.zero_edge = -1;
      epochs.push_back(epoch);
    endfunction

    function longint edge_fs(input longint edge_index);
      return first_edge_fs + edge_index * period_fs;
    endfunction

    // Last edge at or before a true time
    function longint edge_at(input longint t_fs);
      return floor_div(t_fs - first_edge_fs, period_fs);
    endfunction

    // The clock unit is in reset from this cycle on
    function void reset_assert(input longint cycle);
      ts_clock_epoch epoch;
      epoch = new();
      epoch.from_cycle = cycle;
      epoch.zero_edge = -1;
      epochs.push_back(epoch);
    endfunction

    // The clock unit's first edge out of reset
    function void reset_release(input longint zero_edge);
      ts_clock_epoch epoch;
      epoch = epochs[$];
      epoch.zero_edge = zero_edge;
      epoch.seg_from.delete();
      epoch.seg_base.delete();
      epoch.seg_inc.delete();
      epoch.seg_from.push_back(zero_edge);
      epoch.seg_base.push_back(0);
      epoch.seg_inc.push_back(ts_fine_t'(LocalIncReset));
    endfunction

    // A new increment: time(from) = time(from - 1) + increment
    function void set_increment(input longint from_edge, input logic [35:0] increment);
      ts_clock_epoch epoch;
      epoch = epochs[$];
      epoch.seg_base.push_back(time_at_edge(from_edge - 1) + ts_fine_t'(increment));
      epoch.seg_from.push_back(from_edge);
      epoch.seg_inc.push_back(ts_fine_t'(increment));
    endfunction

    function bit running();
      return epochs[$].zero_edge >= 0;
    endfunction

    function longint zero_edge();
      return epochs[$].zero_edge;
    endfunction

    // Local time of an edge, the value the clock holds in the cycle it starts
    function ts_fine_t time_at_edge(input longint edge_index);
      ts_clock_epoch epoch;
      int segment;
      epoch = epochs[0];
      foreach (epochs[i]) if (epochs[i].from_cycle <= edge_index) epoch = epochs[i];
      if (epoch.zero_edge < 0 || edge_index <= epoch.zero_edge) return 0;
      segment = 0;
      foreach (epoch.seg_from[i]) if (epoch.seg_from[i] <= edge_index) segment = i;
      return epoch.seg_base[segment] +
          ts_fine_t'(edge_index - epoch.seg_from[segment]) * epoch.seg_inc[segment];
    endfunction

    // Local time at a true time, interpolated between edges
    function ts_fine_t local_at(input longint t_fs);
      longint edge_index;
      longint into_fs;
      ts_fine_t time_before;
      ts_fine_t time_after;
      edge_index = edge_at(t_fs);
      into_fs = t_fs - edge_fs(edge_index);
      time_before = time_at_edge(edge_index);
      time_after = time_at_edge(edge_index + 1);
      if (time_after < time_before) return time_before;
      return time_before + ((time_after - time_before) * ts_fine_t'(into_fs)) / ts_fine_t'(period_fs);
    endfunction
  endclass

  // Responder stamps found on one port
  typedef struct {
    int unsigned rx_count;
    int unsigned tx_count;
    real rx_worst_ns;
    real tx_worst_ns;
    int unsigned rx_bad;
    int unsigned tx_bad;
    int unsigned rx_exact;
    int unsigned tx_exact;
  } ts_stamp_audit_t;

endpackage
