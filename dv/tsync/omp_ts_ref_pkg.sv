// Reference model of the peer delay exchange, at transaction level
package omp_ts_ref_pkg;
  import omp_pkg::*;
  import omp_ts_pkg::*;
  import omp_ts_tb_pkg::*;

  // Times as signed counts of 2^-16 ns (stamps, intervals) or 2^-32 ns (clocks)
  typedef logic signed [127:0] ts_wide_t;

  localparam ts_wide_t UnitsPerNs = 128'sd65536;
  localparam ts_wide_t UnitsPerSec = 128'sd1_000_000_000 * UnitsPerNs;
  localparam ts_wide_t IntervalLimit = 128'sd1 <<< 47;
  localparam ts_wide_t SecondsLimit = 128'sd127 * UnitsPerSec;
  localparam logic signed [7:0] LogIntervalResponse = 8'sh7F;

  // Time formats

  function automatic ts_wide_t stamp_units(input omp_ts_stamp_t stamp);
    return ts_wide_t'(stamp.sec) * UnitsPerSec + ts_wide_t'(stamp.ns) * UnitsPerNs +
        ts_wide_t'(stamp.frac);
  endfunction

  function automatic omp_ts_stamp_t units_stamp(input ts_wide_t units);
    omp_ts_stamp_t stamp;
    ts_wide_t rest;
    stamp.sec = SecWidth'(units / UnitsPerSec);
    rest = units % UnitsPerSec;
    stamp.ns = NsWidth'(rest / UnitsPerNs);
    stamp.frac = StampFracWidth'(rest % UnitsPerNs);
    return stamp;
  endfunction

  function automatic real units_ns(input ts_wide_t units);
    return real'(units) / 65536.0;
  endfunction

  function automatic string units_text(input ts_wide_t units);
    return stamp_text(units_stamp(units));
  endfunction

  function automatic string stamp_text(input omp_ts_stamp_t stamp);
    return $sformatf("%0d.%09d+%0d/65536 s", stamp.sec, stamp.ns, stamp.frac);
  endfunction

  // Tap stamp from the clock of the edge that transfers the word, the phase
  // and the latency. The first data byte is always in lane 0, so no byte
  // time enters. Truncating after the subtraction gives the same as before,
  // because the phase and the latency are whole units.
  function automatic omp_ts_stamp_t tap_stamp(input ts_wide_t fine, input omp_ts_phase_t phase,
                                              input omp_ts_latency_t latency, input bit receive);
    ts_wide_t value;
    value = fine - (ts_wide_t'(phase) <<< 16);
    if (receive) value -= ts_wide_t'(latency) <<< 16;
    else value += ts_wide_t'(latency) <<< 16;
    return units_stamp(value >>> 16);
  endfunction

  // Stamp of a frame seen on a core's XGMII, from the cycle and reference
  // time of its first data byte
  function automatic omp_ts_stamp_t frame_stamp(input ts_clock_model clock, input ts_frame frame,
                                                input omp_ts_latency_t latency);
    longint transfer_edge;
    omp_ts_phase_t phase;
    transfer_edge = frame.data_cycle + 1;
    phase = phase_value(clock.edge_fs(transfer_edge) - frame.ref_fs);
    return tap_stamp(ts_wide_t'(clock.time_at_edge(transfer_edge)), phase, latency,
                     frame.dir == DirRx);
  endfunction

  function automatic int unsigned bit_length(input ts_wide_t value);
    for (int i = 127; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  // Rate ratio job. The divisor keeps the top 32 significant bits of dt4 and
  // the numerator, already scaled by 2^41, is shifted by as many places.
  function automatic longint rate_ratio_offset(input ts_wide_t t3_new, input ts_wide_t t3_old,
                                               input ts_wide_t t4_new, input ts_wide_t t4_old,
                                               output bit error);
    ts_wide_t dt3;
    ts_wide_t dt4;
    ts_wide_t quotient;
    int unsigned shift;
    dt3 = t3_new - t3_old;
    dt4 = t4_new - t4_old;
    error = 1'b0;
    if (dt4 <= 0 || dt4 >= SecondsLimit || dt3 >= SecondsLimit || dt3 <= -SecondsLimit) begin
      error = 1'b1;
      return 0;
    end
    shift = bit_length(dt4) > 32 ? bit_length(dt4) - 32 : 0;
    quotient = ((dt3 - dt4) <<< (41 - shift)) / (dt4 >>> shift);
    if (quotient >= (128'sd1 <<< 31) || quotient <= -(128'sd1 <<< 31)) error = 1'b1;
    return longint'(quotient);
  endfunction

  // The same with the whole divisor, to size the effect of shortening it
  function automatic longint rate_ratio_exact(input ts_wide_t t3_new, input ts_wide_t t3_old,
                                              input ts_wide_t t4_new, input ts_wide_t t4_old);
    ts_wide_t dt3;
    ts_wide_t dt4;
    dt3 = t3_new - t3_old;
    dt4 = t4_new - t4_old;
    if (dt4 <= 0) return 0;
    return longint'(((dt3 - dt4) <<< 41) / dt4);
  endfunction

  // Link delay job in 2^-16 ns: both the scaled term and the half floor
  function automatic ts_wide_t link_delay_units(input ts_wide_t t4, input ts_wide_t t1,
                                                input ts_wide_t t3, input ts_wide_t t2,
                                                input longint rate_offset, output bit error);
    ts_wide_t turnaround;
    ts_wide_t residence;
    ts_wide_t scaled;
    turnaround = t4 - t1;
    residence = t3 - t2;
    error = turnaround < 0 || residence < 0 || turnaround >= IntervalLimit ||
        residence >= IntervalLimit;
    scaled = (turnaround * ts_wide_t'(rate_offset)) >>> 41;
    return (turnaround + scaled - residence) >>> 1;
  endfunction

  // Messages

  function automatic ts_wide_t message_units(input ts_ptp_msg message);
    return ts_wide_t'(message.body_sec) * UnitsPerSec + ts_wide_t'(message.body_ns) * UnitsPerNs +
        ts_wide_t'(message.correction);
  endfunction

  function automatic omp_ts_port_id_t source_identity(input ts_ptp_msg message);
    return '{clock_id: message.source_clock, port_num: message.source_port};
  endfunction

  function automatic omp_ts_port_id_t requesting_identity(input ts_ptp_msg message);
    return '{clock_id: message.requesting_clock, port_num: message.requesting_port};
  endfunction

  // Field by field difference, empty if none, then the bytes
  function automatic string compare_messages(input ts_ptp_msg expected, input ts_ptp_msg seen,
                                             input byte unsigned seen_bytes[$]);
    string text;
    byte unsigned expected_bytes[$];
    text = "";
    if (seen.dst_mac != expected.dst_mac)
      text = {text, $sformatf(" destination %h/%h", seen.dst_mac, expected.dst_mac)};
    if (seen.src_mac != expected.src_mac)
      text = {text, $sformatf(" source MAC %h/%h", seen.src_mac, expected.src_mac)};
    if (seen.ether_type != expected.ether_type)
      text = {text, $sformatf(" EtherType %h/%h", seen.ether_type, expected.ether_type)};
    if (seen.major_sdo_id != expected.major_sdo_id || seen.msg_type != expected.msg_type)
      text = {text, $sformatf(" byte 14 %h%h/%h%h", seen.major_sdo_id, seen.msg_type,
                              expected.major_sdo_id, expected.msg_type)};
    if (seen.minor_version != expected.minor_version || seen.version != expected.version)
      text = {text, $sformatf(" byte 15 %h%h/%h%h", seen.minor_version, seen.version,
                              expected.minor_version, expected.version)};
    if (seen.length != expected.length)
      text = {text, $sformatf(" messageLength %0d/%0d", seen.length, expected.length)};
    if (seen.domain != expected.domain)
      text = {text, $sformatf(" domainNumber %0d/%0d", seen.domain, expected.domain)};
    if (seen.minor_sdo_id != expected.minor_sdo_id)
      text = {text, $sformatf(" minorSdoId %0d/%0d", seen.minor_sdo_id, expected.minor_sdo_id)};
    if (seen.flags != expected.flags)
      text = {text, $sformatf(" flags %h/%h", seen.flags, expected.flags)};
    if (seen.correction != expected.correction)
      text = {text, $sformatf(" correctionField %0d/%0d", seen.correction, expected.correction)};
    if (seen.type_specific != expected.type_specific)
      text = {text, $sformatf(" bytes 30 to 33 %h/%h", seen.type_specific, expected.type_specific)};
    if (seen.source_clock != expected.source_clock || seen.source_port != expected.source_port)
      text = {text, $sformatf(" sourcePortIdentity %h:%0d/%h:%0d", seen.source_clock,
                              seen.source_port, expected.source_clock, expected.source_port)};
    if (seen.seq_id != expected.seq_id)
      text = {text, $sformatf(" sequenceId %0d/%0d", seen.seq_id, expected.seq_id)};
    if (seen.control != expected.control)
      text = {text, $sformatf(" controlField %0d/%0d", seen.control, expected.control)};
    if (seen.log_interval != expected.log_interval)
      text = {text, $sformatf(" logMessageInterval %0d/%0d", seen.log_interval,
                              expected.log_interval)};
    if (expected.msg_type != MsgPdelayReq) begin
      if (seen.body_sec != expected.body_sec || seen.body_ns != expected.body_ns)
        text = {text, $sformatf(" body time %0d.%09d/%0d.%09d", seen.body_sec, seen.body_ns,
                                expected.body_sec, expected.body_ns)};
      if (seen.requesting_clock != expected.requesting_clock ||
          seen.requesting_port != expected.requesting_port)
        text = {text, $sformatf(" requestingPortIdentity %h:%0d/%h:%0d", seen.requesting_clock,
                                seen.requesting_port, expected.requesting_clock,
                                expected.requesting_port)};
    end

    // Whatever the fields missed, the reserved bytes of Pdelay_Req included
    expected.encode(expected_bytes);
    if (text == "" && seen_bytes != expected_bytes) begin
      text = $sformatf(" bytes %s, expected %s", bytes_hex(seen_bytes), bytes_hex(expected_bytes));
    end
    return text;
  endfunction

  // Receive tap: what a frame seen on the receive XGMII gives
  typedef enum int {
    RxIgnored,
    RxFcsError,
    RxShort,
    RxHost,
    RxUnknown,
    RxRecord
  } rx_verdict_e;

  function automatic int unsigned type_length(input logic [3:0] kind);
    case (kind)
      MsgSync:     return LenSync;
      MsgFollowUp: return LenFollowUp;
      MsgPdelayReq, MsgPdelayResp, MsgPdelayRespFollowUp: return LenPdelay;
      default:     return 0;
    endcase
  endfunction

  function automatic rx_verdict_e judge_frame(input ts_frame frame, input logic [7:0] domain);
    byte unsigned bytes[$];
    int unsigned length;
    logic [3:0] kind;
    bytes = frame.bytes;
    if (!frame.sfd_ok || bytes.size() < 19) return RxIgnored;
    if ({bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]} != PtpDestMac) return RxIgnored;
    if ({bytes[12], bytes[13]} != PtpEtherType) return RxIgnored;
    if (bytes[14][7:4] != MajorSdoId || bytes[15][3:0] != VersionPtp || bytes[18] != domain) begin
      return RxIgnored;
    end
    if (frame.error_end || !frame.fcs_ok) return RxFcsError;
    kind = bytes[14][3:0];
    length = {bytes[16], bytes[17]};
    if (bytes.size() - 4 < EthHeaderBytes + length || length < type_length(kind)) return RxShort;
    if (kind == MsgAnnounce || kind == MsgSignaling || kind == MsgManagement) return RxHost;
    if (type_length(kind) == 0) return RxUnknown;
    return RxRecord;
  endfunction

  function automatic ts_counter_e record_counter(input logic [3:0] kind);
    case (kind)
      MsgSync:       return CntRxSync;
      MsgFollowUp:   return CntRxFollowUp;
      MsgPdelayReq:  return CntRxPdelayReq;
      MsgPdelayResp: return CntRxPdelayResp;
      default:       return CntRxPdelayRespFu;
    endcase
  endfunction

  function automatic ts_counter_e sent_counter(input logic [3:0] kind);
    case (kind)
      MsgSync:       return CntTxSync;
      MsgFollowUp:   return CntTxFollowUp;
      MsgPdelayReq:  return CntTxPdelayReq;
      MsgPdelayResp: return CntTxPdelayResp;
      default:       return CntTxPdelayRespFu;
    endcase
  endfunction

  function automatic string counter_name(input ts_counter_e counter);
    case (counter)
      CntRxSync:          return "RX_SYNC";
      CntRxFollowUp:      return "RX_FOLLOW_UP";
      CntRxPdelayReq:     return "RX_PDELAY_REQ";
      CntRxPdelayResp:    return "RX_PDELAY_RESP";
      CntRxPdelayRespFu:  return "RX_PDELAY_RESP_FU";
      CntRxFcsErr:        return "RX_FCS_ERR";
      CntRxShort:         return "RX_SHORT";
      CntRxUnknown:       return "RX_UNKNOWN";
      CntTxSync:          return "TX_SYNC";
      CntTxFollowUp:      return "TX_FOLLOW_UP";
      CntTxPdelayReq:     return "TX_PDELAY_REQ";
      CntTxPdelayResp:    return "TX_PDELAY_RESP";
      CntTxPdelayRespFu:  return "TX_PDELAY_RESP_FU";
      CntTxStamped:       return "TX_STAMPED";
      CntTxUnmatched:     return "TX_UNMATCHED";
      CntPdNoMatch:       return "PD_NO_MATCH";
      CntPdLost:          return "PD_LOST";
      CntPdMultiple:      return "PD_MULTIPLE";
      CntPdDelayHigh:     return "PD_DELAY_HIGH";
      CntPdNrrRange:      return "PD_NRR_RANGE";
      CntPdEgressTimeout: return "PD_EGRESS_TIMEOUT";
      default:            return "PD_BAD_CORRECTION";
    endcase
  endfunction

  // Settings of one port of a core, as written to its registers
  class port_setup;
    logic [63:0] clock_id;
    int unsigned port;
    logic [47:0] mac;
    logic [7:0] domain;
    int log_pdelay_interval;
    int unsigned window;
    int unsigned allowed_lost;
    longint unsigned delay_thresh_ns;

    function new(input logic [63:0] clock_identity, input int unsigned port_index,
                 input logic [47:0] port_mac, input int log_interval);
      clock_id = clock_identity;
      port = port_index;
      mac = port_mac;
      log_pdelay_interval = log_interval;
      domain = 8'd0;
      window = 8;
      allowed_lost = 3;
      delay_thresh_ns = 10000;
    endfunction

    function omp_ts_port_id_t identity();
      return '{clock_id: clock_id, port_num: 16'(port + 1)};
    endfunction
  endclass

  // Header of a message that the port's builder sends
  function automatic ts_ptp_msg new_message(input port_setup setup, input omp_ts_msg_e kind,
                                            input logic [15:0] seq_id);
    ts_ptp_msg message;
    message = new();
    message.set_type(kind);
    message.src_mac = setup.mac;
    message.domain = setup.domain;
    message.source_clock = setup.clock_id;
    message.source_port = 16'(setup.port + 1);
    message.seq_id = seq_id;
    message.log_interval = (kind == MsgPdelayReq) ? 8'(setup.log_pdelay_interval) :
        LogIntervalResponse;
    return message;
  endfunction

  // Pdelay_Resp or Pdelay_Resp_Follow_Up carrying a stamp: seconds and
  // nanoseconds in the body, the fraction in correctionField
  function automatic ts_ptp_msg response_message(input port_setup setup, input omp_ts_msg_e kind,
                                                 input logic [15:0] seq_id,
                                                 input omp_ts_port_id_t requesting,
                                                 input omp_ts_stamp_t stamp);
    ts_ptp_msg message;
    message = new_message(setup, kind, seq_id);
    message.requesting_clock = requesting.clock_id;
    message.requesting_port = requesting.port_num;
    message.body_sec = stamp.sec;
    message.body_ns = 32'(stamp.ns);
    message.correction = longint'(stamp.frac);
    return message;
  endfunction

  // Peer delay state of one port: initiator, responder, slots, results and
  // counters. Events go in the order in which the core sees them: a record
  // at its release, an egress stamp at its return, an exchange at its start.
  //
  // Counters and the lost count are kept as a range. Where the rules leave a
  // choice, only the upper end moves: whether an exchange with two responses
  // also counts as lost, whether the follow-up of such an exchange counts
  // PD_NO_MATCH, and how a response after the result counts. In the first
  // two asCapable is false either way. The third is not modelled further,
  // so a test keeps second responses ahead of the follow-up.
  class pdelay_model;
    port_setup setup;

    // Initiator
    logic [15:0] next_seq;
    bit open;
    bit complete;
    bit multiple;
    logic [15:0] open_seq;
    bit have_t1;
    bit have_resp;
    ts_wide_t t1;
    ts_wide_t t2;
    ts_wide_t t4;
    omp_ts_port_id_t resp_source;
    ts_wide_t window_t3[$];
    ts_wide_t window_t4[$];

    // Responder
    bit response_open;
    logic [15:0] response_seq;
    omp_ts_port_id_t response_requesting;

    // Egress slots of Pdelay_Req and Pdelay_Resp
    bit request_slot_open;
    logic [15:0] request_slot_seq;
    bit response_slot_open;
    logic [15:0] response_slot_seq;

    // Results
    bit as_capable;
    bit nrr_valid;
    longint nrr;
    bit delay_valid;
    ts_wide_t mean_link_delay;
    int unsigned lost_low;
    int unsigned lost_high;
    int unsigned counters_low[NumCounters];
    int unsigned counters_high[NumCounters];
    int unsigned as_capable_changes;
    int unsigned exchanges_started;
    int unsigned exchanges_done;
    int unsigned unclear_events;

    // Last complete exchange
    ts_wide_t last_t1;
    ts_wide_t last_t2;
    ts_wide_t last_t3;
    ts_wide_t last_t4;
    longint last_nrr_exact;
    int unsigned last_window_depth;
    ts_wide_t last_window_span;

    function new(input port_setup settings);
      setup = settings;
      next_seq = PdelaySeqStart;
      open = 1'b0;
      complete = 1'b0;
      multiple = 1'b0;
      have_t1 = 1'b0;
      have_resp = 1'b0;
      response_open = 1'b0;
      request_slot_open = 1'b0;
      response_slot_open = 1'b0;
      as_capable = 1'b0;
      nrr_valid = 1'b0;
      nrr = 0;
      delay_valid = 1'b0;
      mean_link_delay = 0;
      lost_low = 0;
      lost_high = 0;
      foreach (counters_low[i]) counters_low[i] = 0;
      foreach (counters_high[i]) counters_high[i] = 0;
      as_capable_changes = 0;
      exchanges_started = 0;
      exchanges_done = 0;
      unclear_events = 0;
      last_window_depth = 0;
      last_window_span = 0;
    endfunction

    function void count(input ts_counter_e counter);
      counters_low[counter]++;
      counters_high[counter]++;
    endfunction

    function void maybe_count(input ts_counter_e counter);
      counters_high[counter]++;
    endfunction

    function void set_as_capable(input bit value);
      if (value != as_capable) as_capable_changes++;
      as_capable = value;
    endfunction

    // Receive tap counters of one frame
    function void tap_verdict(input rx_verdict_e verdict, input logic [3:0] kind);
      case (verdict)
        RxFcsError: count(CntRxFcsErr);
        RxShort:    count(CntRxShort);
        RxUnknown:  count(CntRxUnknown);
        RxRecord:   count(record_counter(kind));
        default:    ;
      endcase
    endfunction

    // A frame taken from the message stream
    function void sent(input logic [3:0] kind);
      count(sent_counter(kind));
    endfunction

    // Initiator: a new exchange gives the Pdelay_Req expected on the stream
    function ts_ptp_msg start_exchange();
      if (open && !complete) begin
        if (multiple) begin
          maybe_count(CntPdLost);
          lost_high++;
        end else begin
          count(CntPdLost);
          lost_low++;
          lost_high++;
          if (!have_t1) count(CntPdEgressTimeout);
          if (lost_low > setup.allowed_lost) set_as_capable(1'b0);
        end
      end
      open = 1'b1;
      complete = 1'b0;
      multiple = 1'b0;
      have_t1 = 1'b0;
      have_resp = 1'b0;
      open_seq = next_seq;
      next_seq++;
      exchanges_started++;
      request_slot_open = 1'b1;
      request_slot_seq = open_seq;
      return new_message(setup, MsgPdelayReq, open_seq);
    endfunction

    function bit correction_bad(input ts_ptp_msg message);
      return message.correction < 0 || message.correction > 65535 ||
          message.body_ns >= 32'd1_000_000_000;
    endfunction

    function void receive_response(input ts_ptp_msg message, input omp_ts_stamp_t ingress);
      if (message.source_clock == setup.clock_id) begin
        count(CntPdNoMatch);
        return;
      end
      if (correction_bad(message)) begin
        count(CntPdBadCorrection);
        return;
      end
      if (!open || message.seq_id != open_seq || requesting_identity(message) != setup.identity()) begin
        count(CntPdNoMatch);
        return;
      end
      if (have_resp) begin
        if (complete) begin
          // After the result the exchange may count it either way
          maybe_count(CntPdMultiple);
          maybe_count(CntPdNoMatch);
          return;
        end
        if (!multiple) count(CntPdMultiple);
        multiple = 1'b1;
        set_as_capable(1'b0);
        return;
      end
      have_resp = 1'b1;
      resp_source = source_identity(message);
      t2 = message_units(message);
      t4 = stamp_units(ingress);
    endfunction

    function void receive_follow_up(input ts_ptp_msg message);
      if (message.source_clock == setup.clock_id) begin
        count(CntPdNoMatch);
        return;
      end
      if (correction_bad(message)) begin
        count(CntPdBadCorrection);
        return;
      end
      if (!open || complete || !have_resp || message.seq_id != open_seq ||
          requesting_identity(message) != setup.identity() ||
          source_identity(message) != resp_source) begin
        count(CntPdNoMatch);
        return;
      end
      if (multiple) begin
        maybe_count(CntPdNoMatch);
        return;
      end
      if (!have_t1) begin
        unclear_events++;
        return;
      end
      finish(message_units(message));
    endfunction

    function void finish(input ts_wide_t t3);
      bit error;
      bit delay_error;
      longint offset;
      int unsigned depth;
      int unsigned oldest;
      complete = 1'b1;
      exchanges_done++;
      lost_low = 0;
      lost_high = 0;
      last_t1 = t1;
      last_t2 = t2;
      last_t3 = t3;
      last_t4 = t4;

      // Window and ratio
      window_t3.push_back(t3);
      window_t4.push_back(t4);
      while (window_t3.size() > MaxWindow) begin
        void'(window_t3.pop_front());
        void'(window_t4.pop_front());
      end
      depth = (window_t3.size() < setup.window) ? window_t3.size() : setup.window;
      oldest = window_t3.size() - depth;
      last_window_depth = depth;
      if (depth >= 2) begin
        offset = rate_ratio_offset(t3, window_t3[oldest], t4, window_t4[oldest], error);
        last_nrr_exact = rate_ratio_exact(t3, window_t3[oldest], t4, window_t4[oldest]);
        last_window_span = t4 - window_t4[oldest];
        if (error || offset > longint'(NrrBound) || offset < -longint'(NrrBound)) begin
          count(CntPdNrrRange);
        end else begin
          nrr = offset;
          nrr_valid = 1'b1;
        end
      end

      // Delay and asCapable
      mean_link_delay = link_delay_units(t4, t1, t3, t2, nrr_valid ? nrr : 0, delay_error);
      if (delay_error) unclear_events++;
      delay_valid = 1'b1;
      if (mean_link_delay > ts_wide_t'(setup.delay_thresh_ns) * UnitsPerNs) begin
        count(CntPdDelayHigh);
        set_as_capable(1'b0);
      end else begin
        set_as_capable(1'b1);
      end
    endfunction

    // Responder: a request gives the Pdelay_Resp expected on the stream
    function ts_ptp_msg receive_request(input ts_ptp_msg request, input omp_ts_stamp_t ingress);
      response_open = 1'b1;
      response_seq = request.seq_id;
      response_requesting = source_identity(request);
      response_slot_open = 1'b1;
      response_slot_seq = request.seq_id;
      return response_message(setup, MsgPdelayResp, request.seq_id, response_requesting, ingress);
    endfunction

    // An event message on the transmit XGMII. Its stamp goes to an open slot
    // of its type and sequenceId. Returns the follow-up that a Pdelay_Resp's
    // stamp asks for, or null.
    function ts_ptp_msg transmitted(input logic [3:0] kind, input logic [15:0] seq_id,
                                    input omp_ts_stamp_t stamp);
      if (kind == MsgPdelayReq) begin
        if (!request_slot_open || request_slot_seq != seq_id) begin
          count(CntTxUnmatched);
          return null;
        end
        count(CntTxStamped);
        request_slot_open = 1'b0;
        if (open && seq_id == open_seq && !have_t1) begin
          have_t1 = 1'b1;
          t1 = stamp_units(stamp);
        end
        return null;
      end
      if (kind == MsgPdelayResp) begin
        if (!response_slot_open || response_slot_seq != seq_id) begin
          count(CntTxUnmatched);
          return null;
        end
        count(CntTxStamped);
        response_slot_open = 1'b0;
        if (!response_open || response_seq != seq_id) return null;
        response_open = 1'b0;
        return response_message(setup, MsgPdelayRespFollowUp, seq_id, response_requesting, stamp);
      end
      if (kind == MsgSync) count(CntTxUnmatched);
      return null;
    endfunction

    // Register views
    function logic [31:0] status_low();
      return {16'(lost_low), 13'd0, delay_valid, nrr_valid, as_capable};
    endfunction

    function logic [39:0] delay_word();
      return 40'(mean_link_delay);
    endfunction
  endclass

  // Local clock rate against true time, from the increment and the period
  function automatic real clock_rate(input logic [35:0] inc, input longint period_fs);
    return (real'(inc) / 4294967296.0) / (real'(period_fs) / 1.0e6);
  endfunction

endpackage
