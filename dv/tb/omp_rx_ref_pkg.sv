// Reference model of the receive side: mPackets in, fabric frames and counters out
package omp_rx_ref_pkg;
  import omp_pkg::*;
  import omp_tb_pkg::crc32_bytes;

  // Smallest fragment or frame, and largest frame, with the CRC
  localparam int unsigned MinWireBytes = 64;
  localparam int unsigned MaxWireBytes = 1528;
  localparam logic [15:0] CTagType = 16'h8100;
  localparam logic [15:0] RTagType = 16'hF1C1;
  localparam logic [31:0] McrcMask = 32'hFFFF0000;

  // Receive counters in register order
  typedef enum int unsigned {
    CntRxExpress,
    CntRxPreempt,
    CntFragCountRx,
    CntAssemblyOk,
    CntAssemblyError,
    CntSmdError,
    CntFcsError,
    CntMcrcError,
    CntShortFragment,
    CntOversize,
    CntCodeError,
    CntBadPreamble,
    CntDropExpress,
    CntDropPreempt,
    CntToFabricExpress,
    CntToFabricPreempt
  } rx_counter_e;

  localparam int unsigned NumRxCounters = 16;

  function automatic logic [15:0] counter_addr(input rx_counter_e counter);
    if (counter < CntDropExpress) return 16'h0500 + 16'(4 * int'(counter));
    return 16'h0610 + 16'(4 * (int'(counter) - int'(CntDropExpress)));
  endfunction

  function automatic string counter_name(input rx_counter_e counter);
    case (counter)
      CntRxExpress:       return "RX_EXPRESS";
      CntRxPreempt:       return "RX_PREEMPT";
      CntFragCountRx:     return "FRAG_COUNT_RX";
      CntAssemblyOk:      return "ASSEMBLY_OK";
      CntAssemblyError:   return "ASSEMBLY_ERROR";
      CntSmdError:        return "SMD_ERROR";
      CntFcsError:        return "FCS_ERROR";
      CntMcrcError:       return "MCRC_ERROR";
      CntShortFragment:   return "SHORT_FRAGMENT";
      CntOversize:        return "OVERSIZE";
      CntCodeError:       return "CODE_ERROR";
      CntBadPreamble:     return "BAD_PREAMBLE";
      CntDropExpress:     return "ING_DROP_EXPRESS";
      CntDropPreempt:     return "ING_DROP_PREEMPT";
      CntToFabricExpress: return "ING_TO_FABRIC_EXPRESS";
      default:            return "ING_TO_FABRIC_PREEMPT";
    endcase
  endfunction

  function automatic int code_index(input byte unsigned value, input logic [7:0] codes[4]);
    for (int i = 0; i < 4; i++) if (value == codes[i]) return i;
    return -1;
  endfunction

  // CRC bytes, lowest first
  function automatic void push_crc(ref byte unsigned bytes[$], input logic [31:0] crc);
    for (int i = 0; i < 4; i++) bytes.push_back(crc[8*i+:8]);
  endfunction

  // One mPacket as the link partner sends it. pre holds the seven bytes
  // after /S/, body the data and its CRC. error_at is the body byte sent as
  // /E/. gap_bytes counts the idle bytes before the next /S/, /T/ included.
  class rx_mpacket;
    byte unsigned pre[7];
    byte unsigned body[$];
    int error_at;
    int unsigned gap_bytes;
    string label;
    int unsigned start_cycle;
    int unsigned end_cycle;
    int unsigned word_cycles[$];

    function new();
      error_at  = -1;
      gap_bytes = 12;
      label     = "";
      for (int i = 0; i < 7; i++) pre[i] = 8'h55;
    endfunction

    function rx_mpacket copy();
      rx_mpacket other;
      other = new();
      other.pre = pre;
      other.body = body;
      other.error_at = error_at;
      other.gap_bytes = gap_bytes;
      other.label = label;
      return other;
    endfunction

    function int unsigned wire_bytes();
      return 8 + body.size();
    endfunction
  endclass

  // mPacket builders

  function automatic rx_mpacket express_mpacket(input byte unsigned data[$], input string label);
    rx_mpacket packet;
    packet = new();
    packet.pre[6] = Sfd;
    packet.body = data;
    push_crc(packet.body, crc32_bytes(data, 0, data.size()));
    packet.label = label;
    return packet;
  endfunction

  function automatic rx_mpacket verify_mpacket(input logic [7:0] smd, input string label);
    rx_mpacket packet;
    byte unsigned zeros[$];
    packet = new();
    packet.pre[6] = smd;
    repeat (60) zeros.push_back(8'h00);
    packet.body = zeros;
    push_crc(packet.body, crc32_bytes(zeros, 0, zeros.size()) ^ McrcMask);
    packet.label = label;
    return packet;
  endfunction

  // A preemptable frame as mPackets. sizes gives the data bytes of every
  // fragment but the last, so an empty list sends the frame whole with SMD-S.
  function automatic void fragment_frame(input byte unsigned data[$], input int unsigned number,
                                         input int unsigned sizes[$], input string label,
                                         ref rx_mpacket packets[$]);
    int unsigned offset;
    int unsigned piece;
    logic [31:0] crc;
    offset = 0;
    for (int unsigned index = 0; index <= sizes.size(); index++) begin
      rx_mpacket packet;
      bit final_piece;
      packet = new();
      final_piece = index == sizes.size();
      piece = final_piece ? data.size() - offset : sizes[index];
      if (index == 0) begin
        packet.pre[6] = SmdS[number%4];
      end else begin
        packet.pre[5] = SmdC[number%4];
        packet.pre[6] = FragCount[(index-1)%4];
      end
      for (int unsigned i = offset; i < offset + piece; i++) packet.body.push_back(data[i]);
      crc = crc32_bytes(data, 0, offset + piece);
      push_crc(packet.body, final_piece ? crc : crc ^ McrcMask);
      packet.label = $sformatf("%s.%0d", label, index);
      packets.push_back(packet);
      offset += piece;
    end
  endfunction

  // Legal cut points of a frame: multiples of 4, at least the minimum
  // fragment for addFragSize, and at least 60 bytes left after the cut
  function automatic bit legal_cut(input int unsigned fragment_bytes, input int unsigned left_bytes,
                                   input int unsigned add_frag_size);
    return fragment_bytes % 4 == 0 && fragment_bytes >= 64 * (1 + add_frag_size) - 4 &&
        left_bytes >= 60;
  endfunction

  // Random legal fragment sizes for a frame of len bytes
  function automatic void random_cuts(input int unsigned len, input int unsigned add_frag_size,
                                      input int unsigned max_cuts, ref int unsigned sizes[$]);
    int unsigned offset;
    int unsigned minimum;
    sizes.delete();
    offset  = 0;
    minimum = 64 * (1 + add_frag_size) - 4;
    while (sizes.size() < max_cuts && len - offset >= minimum + 60) begin
      int unsigned steps;
      int unsigned piece;
      steps = (len - offset - 60 - minimum) / 4;
      piece = minimum + 4 * $urandom_range(steps > 40 ? 40 : steps);
      sizes.push_back(piece);
      offset += piece;
    end
  endfunction

  // Frame as the fabric receives it
  class rx_frame;
    byte unsigned data[$];
    bit error;
    bit stream_valid;
    logic [6:0] stream;
    logic [2:0] prio;
    bit seq_valid;
    logic [15:0] seq;
    bit preemptable;
    int unsigned first_cycle;
    int unsigned last_cycle;
  endclass

  // Frame the fabric should receive. An optional frame may be missing
  // (dropped for room). A cut-through frame found bad may arrive with
  // error on its last word, so only its error flag and a prefix are checked.
  class rx_expect;
    byte unsigned data[$];
    bit preemptable;
    bit optional;
    bit bad;
    string label;
    int unsigned order;
  endclass

  // Header fields the fabric sees on the first word
  function automatic void header_fields(input byte unsigned data[$], output logic [2:0] prio,
                                        output bit seq_valid, output logic [15:0] seq);
    int unsigned offset;
    prio = 3'd0;
    seq_valid = 1'b0;
    seq = '0;
    offset = 12;
    if (data.size() >= 16 && {data[12], data[13]} == CTagType) begin
      prio   = data[14][7:5];
      offset = 16;
    end
    if (data.size() >= offset + 6 && {data[offset], data[offset+1]} == RTagType) begin
      seq_valid = 1'b1;
      seq = {data[offset+4], data[offset+5]};
    end
  endfunction

  // R-tag inserted after the source address and any C-tag
  function automatic void insert_rtag(ref byte unsigned data[$], input logic [15:0] seq);
    int unsigned offset;
    byte unsigned tag[6];
    offset = (data.size() >= 16 && {data[12], data[13]} == CTagType) ? 16 : 12;
    tag = '{RTagType[15:8], RTagType[7:0], 8'h00, 8'h00, seq[15:8], seq[7:0]};
    for (int i = 5; i >= 0; i--) data.insert(offset, tag[i]);
  endfunction

  // Receive process of IEEE 802.3 clause 99 as the specification states it
  class rx_model;
    longint unsigned count_min[NumRxCounters];
    longint unsigned count_max[NumRxCounters];

    // A CRC that is neither FCS nor mCRC goes to one of the two counters
    longint unsigned crc_errors;

    rx_expect express_queue[$];
    rx_expect preempt_queue[$];
    int unsigned next_order;

    bit cut_through;
    bit room_unknown;

    bit open;
    int unsigned open_number;
    int unsigned open_next;
    byte unsigned open_data[$];
    int unsigned open_fragments;
    string open_label;

    int unsigned good_express;
    int unsigned good_preempt;

    // Frames that reached the buffer and were then found bad. One that
    // also found no room may count as a drop as well as for its error.
    int unsigned bad_started[2];
    int unsigned verify_seen;
    int unsigned respond_seen;

    function new();
      cut_through = 1'b1;
      clear();
    endfunction

    // State after a reset of the port
    function void clear();
      foreach (count_min[i]) begin
        count_min[i] = 0;
        count_max[i] = 0;
      end
      crc_errors = 0;
      express_queue.delete();
      preempt_queue.delete();
      open = 1'b0;
      open_data.delete();
      good_express = 0;
      good_preempt = 0;
      bad_started  = '{0, 0};
      verify_seen  = 0;
      respond_seen = 0;
    endfunction

    function void count(input rx_counter_e counter);
      count_min[counter]++;
      count_max[counter]++;
    endfunction

    function void count_maybe(input rx_counter_e counter);
      count_max[counter]++;
    endfunction

    function void count_crc_error();
      count_max[CntFcsError]++;
      count_max[CntMcrcError]++;
      crc_errors++;
    endfunction

    function void close_open();
      open = 1'b0;
      open_data.delete();
    endfunction

    // Preemptable frame thrown away after it reached the buffer
    function void discard(input bit started_here);
      if (open || started_here) bad_started[1]++;
      close_open();
    endfunction

    function void expect_frame(input byte unsigned data[$], input bit preemptable, input bit bad,
                               input string label);
      rx_expect frame;
      frame = new();
      frame.data = data;
      frame.preemptable = preemptable;
      frame.bad = bad;
      frame.optional = bad || room_unknown;
      frame.label = label;
      frame.order = next_order++;
      if (preemptable) preempt_queue.push_back(frame);
      else express_queue.push_back(frame);
      if (bad) begin
        count_maybe(CntToFabricExpress);
      end else if (room_unknown) begin
        count_maybe(preemptable ? CntToFabricPreempt : CntToFabricExpress);
        count_maybe(preemptable ? CntDropPreempt : CntDropExpress);
      end else begin
        count(preemptable ? CntToFabricPreempt : CntToFabricExpress);
      end
    endfunction

    // Express frame found bad after it may have started to the fabric
    function void bad_express(input byte unsigned body[$], input string label);
      bad_started[0]++;
      if (cut_through) expect_frame(body, 1'b0, 1'b1, label);
    endfunction

    function void receive(input rx_mpacket packet);
      int smd_start;
      int smd_continue;
      int frag_count;
      bit pre_ok;
      byte unsigned piece[$];
      byte unsigned whole[$];
      logic [31:0] trailer;
      logic [31:0] crc;
      int unsigned n;

      // Preamble and delimiter
      pre_ok = 1'b1;
      for (int i = 0; i < 5; i++) if (packet.pre[i] != 8'h55) pre_ok = 1'b0;
      if (!pre_ok) begin
        count(CntBadPreamble);
        return;
      end
      smd_start = packet.pre[5] == 8'h55 ? code_index(packet.pre[6], SmdS) : -1;
      smd_continue = code_index(packet.pre[5], SmdC);
      frag_count = smd_continue >= 0 ? code_index(packet.pre[6], FragCount) : -1;

      if (packet.pre[5] == 8'h55 && (packet.pre[6] == SmdV || packet.pre[6] == SmdR)) begin
        if (packet.pre[6] == SmdV) verify_seen++;
        else respond_seen++;
        return;
      end

      if (packet.pre[5] == 8'h55 && packet.pre[6] == Sfd) begin
        receive_express(packet);
        return;
      end

      // An unknown frag count byte after an SMD-C is left to the assembly checks
      if (smd_start < 0 && smd_continue < 0) begin
        count(CntSmdError);
        return;
      end

      // Assembly checks, known at the delimiter
      if (smd_start >= 0) begin
        if (open) begin
          count(CntAssemblyError);
          discard(1'b0);
        end
      end else if (!open || smd_continue != open_number || frag_count != open_next) begin
        count(CntAssemblyError);
        discard(1'b0);
        return;
      end

      // Data of this fragment and the frame so far
      n = packet.body.size();
      if (packet.error_at >= 0) begin
        if (smd_continue >= 0) count_maybe(CntFragCountRx);
        count(CntCodeError);
        discard(smd_start >= 0);
        return;
      end
      if (n < 4) begin
        count(CntShortFragment);
        discard(smd_start >= 0);
        return;
      end
      for (int unsigned i = 0; i < n - 4; i++) piece.push_back(packet.body[i]);
      whole = (smd_start >= 0) ? piece : open_data;
      if (smd_start < 0) foreach (piece[i]) whole.push_back(piece[i]);
      trailer = {packet.body[n-1], packet.body[n-2], packet.body[n-3], packet.body[n-4]};
      crc = crc32_bytes(whole, 0, whole.size());

      if (trailer != crc && trailer != (crc ^ McrcMask)) begin
        if (smd_continue >= 0) count_maybe(CntFragCountRx);
        count_crc_error();
        discard(smd_start >= 0);
        return;
      end
      if (n < MinWireBytes) begin
        if (smd_continue >= 0) count_maybe(CntFragCountRx);
        count(CntShortFragment);
        discard(smd_start >= 0);
        return;
      end
      if (whole.size() + 4 > MaxWireBytes) begin
        if (smd_continue >= 0) count_maybe(CntFragCountRx);
        count(CntOversize);
        discard(smd_start >= 0);
        return;
      end

      if (smd_continue >= 0) count(CntFragCountRx);
      if (trailer == crc) begin
        count(CntRxPreempt);
        if (smd_continue >= 0) count(CntAssemblyOk);
        good_preempt++;
        expect_frame(whole, 1'b1, 1'b0, smd_start >= 0 ? packet.label : open_label);
        close_open();
      end else begin
        if (smd_start >= 0) begin
          open = 1'b1;
          open_number = smd_start;
          open_next = 0;
          open_fragments = 1;
          open_label = packet.label;
        end else begin
          open_next = (open_next + 1) % 4;
          open_fragments++;
        end
        open_data = whole;
      end
    endfunction

    // Start word with a control character in lane 1, 2 or 3. The mPacket is
    // refused and never touches the open frame.
    function void refused_start(input logic [7:0] control);
      if (control == XgmiiTerminate) count(CntBadPreamble);
      else count(CntCodeError);
    endfunction

    function void receive_express(input rx_mpacket packet);
      byte unsigned data[$];
      logic [31:0] trailer;
      int unsigned n;
      n = packet.body.size();
      if (packet.error_at >= 0) begin
        count(CntCodeError);
        bad_express(packet.body, packet.label);
        return;
      end
      if (n < 4) begin
        count(CntShortFragment);
        return;
      end
      for (int unsigned i = 0; i < n - 4; i++) data.push_back(packet.body[i]);
      trailer = {packet.body[n-1], packet.body[n-2], packet.body[n-3], packet.body[n-4]};
      if (trailer != crc32_bytes(data, 0, data.size())) begin
        count(CntFcsError);
        bad_express(packet.body, packet.label);
        return;
      end
      if (n < MinWireBytes) begin
        count(CntShortFragment);
        bad_express(packet.body, packet.label);
        return;
      end
      if (n > MaxWireBytes) begin
        count(CntOversize);
        bad_express(packet.body, packet.label);
        return;
      end
      count(CntRxExpress);
      good_express++;
      expect_frame(data, 1'b0, 1'b0, packet.label);
    endfunction
  endclass

endpackage
