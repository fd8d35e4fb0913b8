// MAC merge receive: express and preemptable receive processes and reassembly
//
// Decoded records run through four stages: a hold-back of two words that keeps
// the CRC bytes off the data path, one CRC step, the FCS and mCRC compares,
// and the reassembly decision that drives the word streams and the events.
// Express frames and preemptable fragments share the stages, since only one
// mPacket is on the wire at a time, and only the reassembly state is kept
// per process.
module omp_mm_rx
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter type xgmii_t = omp_xgmii_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  xgmii_t                      xgmii_rx_i,
    input  logic                        rx_ce_i,
    output omp_rx_word_t  [NumMacs-1:0] words_o,
    output omp_rx_tap_t   [NumMacs-1:0] taps_o,
    output logic                        verify_req_o,
    output logic                        verify_rsp_o,
    output omp_mmrx_evt_t               evt_o
);

  localparam int unsigned ByteCountWidth = LenWidth + 1;
  localparam int unsigned PacketCountWidth = 7;
  localparam int unsigned MinPacketBytes = CFG.min_frame_bytes + FcsBytes;
  localparam int unsigned MaxDataBytes = CFG.max_frame_bytes - FcsBytes;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [31:0] MCrcMask = 32'hFFFF_0000;

  typedef enum logic [2:0] {
    KindExpress,
    KindFirst,
    KindCont,
    KindVerify,
    KindRespond
  } kind_e;

  // Record passed between the stages
  typedef struct packed {
    logic        start;
    logic        word;
    logic        last;
    logic        error;
    kind_e       kind;
    logic [1:0]  frame_num;
    logic [1:0]  frag_count;
    logic        count_valid;
    logic [1:0]  tap_id;
    logic [31:0] data;
    logic [2:0]  bytes;
    logic [31:0] crc_field;
    logic        short_packet;
    logic        aligned;
    logic        exact_min;
    logic        bad_preamble;
    logic        smd_error;
    logic        code_error;
    logic        started;
    logic        refused;
    logic        refused_term;
    logic [31:0] crc;
    logic        fcs_ok;
    logic        mcrc_ok;
  } record_t;

  // Decoder
  logic                           dec_start;
  logic                           dec_data;
  logic                           dec_end;
  logic                           dec_error;
  logic                           dec_express;
  logic                           dec_first;
  logic                           dec_cont;
  logic                           dec_verify;
  logic                           dec_respond;
  logic        [        1:0]      dec_frame_num;
  logic        [        1:0]      dec_frag_count;
  logic                           dec_count_valid;
  logic        [        1:0]      dec_tap_id;
  logic        [       31:0]      dec_word;
  logic        [        1:0]      dec_end_bytes;
  logic                           dec_bad_preamble;
  logic                           dec_smd_error;
  logic                           dec_code_error;
  logic                           dec_started;
  logic                           dec_refused;
  logic                           dec_refused_term;
  omp_rx_tap_t [NumMacs-1:0]      dec_taps;
  logic        [NumMacs-1:0][1:0] tap_current;

  omp_xgmii_dec #(
      .xgmii_t(xgmii_t)
  ) u_dec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .xgmii_i       (xgmii_rx_i),
      .ce_i          (rx_ce_i),
      .start_o       (dec_start),
      .data_o        (dec_data),
      .end_o         (dec_end),
      .error_o       (dec_error),
      .express_o     (dec_express),
      .first_o       (dec_first),
      .cont_o        (dec_cont),
      .verify_o      (dec_verify),
      .respond_o     (dec_respond),
      .frame_num_o   (dec_frame_num),
      .frag_count_o  (dec_frag_count),
      .count_valid_o (dec_count_valid),
      .tap_id_o      (dec_tap_id),
      .word_o        (dec_word),
      .end_bytes_o   (dec_end_bytes),
      .bad_preamble_o(dec_bad_preamble),
      .smd_error_o   (dec_smd_error),
      .code_error_o  (dec_code_error),
      .started_o     (dec_started),
      .refused_o     (dec_refused),
      .refused_term_o(dec_refused_term),
      .tap_o         (dec_taps),
      .tap_current_o (tap_current)
  );

  // Hold-back of two words
  //
  // A full word can still be the last data word, so the word before it can
  // still be the frame's last. We keep two words and let a word go once two
  // more have arrived. An end with /T/ past lane 0 leaves two frame words. The
  // second goes out as the end record in the next cycle, which the decoder
  // always leaves empty after an end.
  record_t                              hold_rec;
  record_t                              tail_q;
  logic                                 tail_valid_q;
  logic    [                 1:0]       occupancy_q;
  logic    [                 1:0][31:0] held_q;
  logic    [PacketCountWidth-1:0]       packet_bytes_q;

  kind_e                                dec_kind;
  logic    [PacketCountWidth-1:0]       packet_bytes_next;
  logic    [PacketCountWidth-1:0]       end_total;
  logic    [                31:0]       end_field;
  record_t                              end_rec;

  always_comb begin
    dec_kind = KindExpress;
    if (dec_express) begin
      dec_kind = KindExpress;
    end else if (dec_first) begin
      dec_kind = KindFirst;
    end else if (dec_cont) begin
      dec_kind = KindCont;
    end else if (dec_verify) begin
      dec_kind = KindVerify;
    end else if (dec_respond) begin
      dec_kind = KindRespond;
    end
  end

  // Saturating byte count of the mPacket, CRC included
  always_comb begin
    packet_bytes_next = packet_bytes_q;
    if (packet_bytes_q < PacketCountWidth'(MinPacketBytes + 4)) begin
      packet_bytes_next = packet_bytes_q + PacketCountWidth'(4);
    end
    end_total = packet_bytes_q + PacketCountWidth'(dec_end_bytes);
  end

  // CRC field of an end past lane 0: the rest of the newer held word, then
  // the bytes ahead of /T/
  always_comb begin
    case (dec_end_bytes)
      2'd1: end_field = {dec_word[7:0], held_q[1][31:8]};
      2'd2: end_field = {dec_word[15:0], held_q[1][31:16]};
      2'd3: end_field = {dec_word[23:0], held_q[1][31:24]};
      default: end_field = held_q[1];
    endcase
  end

  always_comb begin
    end_rec              = '0;
    end_rec.last         = 1'b1;
    end_rec.crc_field    = end_field;
    end_rec.short_packet = occupancy_q != 2'd2 || end_total < PacketCountWidth'(MinPacketBytes);
    end_rec.aligned      = dec_end_bytes == 2'd0;
    end_rec.exact_min    = end_total == PacketCountWidth'(MinPacketBytes);
    if (dec_end_bytes == 2'd0) begin
      end_rec.data  = held_q[0];
      end_rec.bytes = 3'd4;
    end else begin
      end_rec.data  = held_q[1];
      end_rec.bytes = 3'(dec_end_bytes);
    end
  end

  always_comb begin
    hold_rec = '0;
    if (tail_valid_q) begin
      hold_rec = tail_q;
    end else if (dec_start) begin
      hold_rec.start       = 1'b1;
      hold_rec.kind        = dec_kind;
      hold_rec.frame_num   = dec_frame_num;
      hold_rec.frag_count  = dec_frag_count;
      hold_rec.count_valid = dec_count_valid;
      hold_rec.tap_id      = dec_tap_id;
    end else if (dec_data && occupancy_q == 2'd2) begin
      hold_rec.word  = 1'b1;
      hold_rec.data  = held_q[0];
      hold_rec.bytes = 3'd4;
    end else if (dec_end) begin
      if (dec_end_bytes != 2'd0 && occupancy_q == 2'd2) begin
        hold_rec.word  = 1'b1;
        hold_rec.data  = held_q[0];
        hold_rec.bytes = 3'd4;
      end else begin
        hold_rec = end_rec;
      end
    end else if (dec_error) begin
      hold_rec.error        = 1'b1;
      hold_rec.bad_preamble = dec_bad_preamble;
      hold_rec.smd_error    = dec_smd_error;
      hold_rec.code_error   = dec_code_error;
      hold_rec.started      = dec_started;
    end

    // A refused start word right after an end rides on the tail
    hold_rec.refused      = dec_refused;
    hold_rec.refused_term = dec_refused_term;
  end

  record_t hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q         <= '0;
      tail_q         <= '0;
      tail_valid_q   <= 1'b0;
      occupancy_q    <= '0;
      held_q         <= '0;
      packet_bytes_q <= '0;
    end else begin
      hold_q       <= hold_rec;
      tail_valid_q <= 1'b0;
      if (dec_start || dec_error) begin
        occupancy_q    <= '0;
        packet_bytes_q <= '0;
      end
      if (dec_data) begin
        packet_bytes_q <= packet_bytes_next;
        if (occupancy_q == 2'd2) begin
          held_q <= {dec_word, held_q[1]};
        end else begin
          held_q[occupancy_q[0]] <= dec_word;
          occupancy_q            <= occupancy_q + 2'd1;
        end
      end
      if (dec_end) begin
        occupancy_q <= '0;
        if (dec_end_bytes != 2'd0 && occupancy_q == 2'd2) begin
          tail_q       <= end_rec;
          tail_valid_q <= 1'b1;
        end
      end
    end
  end

  // CRC of the frame so far. A continuation picks up the CRC that the
  // preemptable frame had at the end of its previous fragment.
  kind_e          crc_kind_q;
  logic    [31:0] crc_q;
  logic    [31:0] frame_crc_q;
  logic    [31:0] crc_next;
  record_t        crc_rec;
  record_t        check_q;

  omp_crc32 u_crc (
      .crc_i  (crc_q),
      .data_i (hold_q.data),
      .bytes_i(hold_q.bytes),
      .crc_o  (crc_next)
  );

  always_comb begin
    crc_rec     = hold_q;
    crc_rec.crc = crc_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_kind_q  <= KindExpress;
      crc_q       <= CrcInit;
      frame_crc_q <= CrcInit;
      check_q     <= '0;
    end else begin
      check_q <= crc_rec;
      if (hold_q.start) begin
        crc_kind_q <= hold_q.kind;
        crc_q      <= (hold_q.kind == KindCont) ? frame_crc_q : CrcInit;
      end
      if (hold_q.word) begin
        crc_q <= crc_next;
      end
      if (hold_q.last && (crc_kind_q == KindFirst || crc_kind_q == KindCont)) begin
        frame_crc_q <= crc_next;
      end
    end
  end

  // FCS and mCRC compares
  record_t verdict_rec;
  record_t verdict_q;

  always_comb begin
    verdict_rec         = check_q;
    verdict_rec.fcs_ok  = check_q.crc_field == ~check_q.crc;
    verdict_rec.mcrc_ok = check_q.crc_field == (~check_q.crc ^ MCrcMask);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= '0;
    end else begin
      verdict_q <= verdict_rec;
    end
  end

  // Reassembly state
  logic                                                   open_q;
  logic          [               1:0]                     open_num_q;
  logic          [               1:0]                     expect_q;
  logic          [               1:0]                     open_tap_id_q;
  logic                                                   keep_q;
  logic                                                   mac_q;
  kind_e                                                  kind_q;
  logic          [               1:0]                     tap_id_q;
  logic                                                   zeros_q;
  logic                                                   code_error_owed_q;
  logic          [       NumMacs-1:0]                     delivered_q;
  logic          [       NumMacs-1:0][ByteCountWidth-1:0] frame_bytes_q;

  // Decision of this record
  logic                                                   open_d;
  logic          [               1:0]                     open_num_d;
  logic          [               1:0]                     expect_d;
  logic          [               1:0]                     open_tap_id_d;
  logic                                                   keep_d;
  logic                                                   mac_d;
  kind_e                                                  kind_d;
  logic          [               1:0]                     tap_id_d;
  logic                                                   zeros_d;
  logic                                                   code_error_owed_d;
  logic                                                   code_error_double;
  logic          [       NumMacs-1:0]                     delivered_d;
  logic          [       NumMacs-1:0][ByteCountWidth-1:0] frame_bytes_d;
  omp_rx_word_t  [       NumMacs-1:0]                     word_d;
  omp_mmrx_evt_t                                          evt_d;
  logic          [       NumMacs-1:0]                     abort_d;
  logic                                                   verify_req_d;
  logic                                                   verify_rsp_d;

  record_t                                                rec;
  logic                                                   over_word;
  logic                                                   over_end;
  logic          [ByteCountWidth-1:0]                     end_limit;

  assign rec = verdict_q;

  // The CRC itself is spent once the compares are made
  logic unused_crc;

  assign unused_crc = ^rec.crc;
  assign over_word  = frame_bytes_q[mac_q] > ByteCountWidth'(MaxDataBytes - 4);
  assign end_limit  = ByteCountWidth'(MaxDataBytes) - ByteCountWidth'(rec.bytes);
  assign over_end   = frame_bytes_q[mac_q] > end_limit;

  always_comb begin
    open_d            = open_q;
    open_num_d        = open_num_q;
    expect_d          = expect_q;
    open_tap_id_d     = open_tap_id_q;
    keep_d            = keep_q;
    mac_d             = mac_q;
    kind_d            = kind_q;
    tap_id_d          = tap_id_q;
    zeros_d           = zeros_q;
    code_error_owed_d = code_error_owed_q;
    code_error_double = 1'b0;
    delivered_d       = delivered_q;
    frame_bytes_d     = frame_bytes_q;
    word_d            = '0;
    evt_d             = '0;
    abort_d           = '0;
    verify_req_d      = 1'b0;
    verify_rsp_d      = 1'b0;

    // Start: open, continue or refuse
    if (rec.start) begin
      kind_d  = rec.kind;
      keep_d  = 1'b0;
      zeros_d = 1'b1;
      case (rec.kind)
        KindExpress: begin
          keep_d                    = 1'b1;
          mac_d                     = 1'(MacExpress);
          tap_id_d                  = rec.tap_id;
          delivered_d[MacExpress]   = 1'b0;
          frame_bytes_d[MacExpress] = '0;
        end
        KindFirst: begin
          if (open_q) begin
            evt_d.assembly_error = 1'b1;
            abort_d[MacPreempt]  = open_tap_id_q == tap_current[MacPreempt];
            if (delivered_q[MacPreempt]) begin
              word_d[MacPreempt] = '{
                  valid: 1'b1,
                  bytes: 3'd4,
                  last: 1'b1,
                  error: 1'b1,
                  default: '0
              };
            end
          end
          open_d                    = 1'b1;
          open_num_d                = rec.frame_num;
          expect_d                  = '0;
          open_tap_id_d             = rec.tap_id;
          keep_d                    = 1'b1;
          mac_d                     = 1'(MacPreempt);
          tap_id_d                  = rec.tap_id;
          delivered_d[MacPreempt]   = 1'b0;
          frame_bytes_d[MacPreempt] = '0;
        end
        KindCont: begin
          mac_d    = 1'(MacPreempt);
          tap_id_d = open_tap_id_q;
          if (!open_q) begin
            evt_d.assembly_error = 1'b1;
          end else if (!rec.count_valid || rec.frame_num != open_num_q ||
                       rec.frag_count != expect_q) begin
            evt_d.assembly_error    = 1'b1;
            abort_d[MacPreempt]     = open_tap_id_q == tap_current[MacPreempt];
            open_d                  = 1'b0;
            delivered_d[MacPreempt] = 1'b0;
            if (delivered_q[MacPreempt]) begin
              word_d[MacPreempt] = '{
                  valid: 1'b1,
                  bytes: 3'd4,
                  last: 1'b1,
                  error: 1'b1,
                  default: '0
              };
            end
          end else begin
            keep_d = 1'b1;
          end
        end
        default: ;
      endcase
    end

    // Data word of the frame
    if (rec.word) begin
      if (rec.data != '0) begin
        zeros_d = 1'b0;
      end
      if (keep_q) begin
        word_d[mac_q].valid  = 1'b1;
        word_d[mac_q].data   = rec.data;
        word_d[mac_q].bytes  = 3'd4;
        word_d[mac_q].first  = !delivered_q[mac_q];
        delivered_d[mac_q]   = 1'b1;
        frame_bytes_d[mac_q] = frame_bytes_q[mac_q] + ByteCountWidth'(4);
        if (over_word) begin
          evt_d.oversize      = 1'b1;
          abort_d[mac_q]      = tap_id_q == tap_current[mac_q];
          keep_d              = 1'b0;
          delivered_d[mac_q]  = 1'b0;
          word_d[mac_q].last  = 1'b1;
          word_d[mac_q].error = 1'b1;
          if (mac_q == 1'(MacPreempt)) begin
            open_d = 1'b0;
          end
        end
      end
    end

    // End of the mPacket: good frame, next fragment, or discard
    if (rec.last) begin
      keep_d = 1'b0;
      if (kind_q == KindVerify || kind_q == KindRespond) begin
        if (!rec.short_packet && rec.exact_min && rec.mcrc_ok && zeros_q && rec.data == '0) begin
          verify_req_d = kind_q == KindVerify;
          verify_rsp_d = kind_q == KindRespond;
        end
      end else if (keep_q) begin
        word_d[mac_q].valid = 1'b1;
        word_d[mac_q].data  = rec.data;
        word_d[mac_q].bytes = rec.bytes;
        word_d[mac_q].first = !delivered_q[mac_q];
        word_d[mac_q].last  = 1'b1;
        delivered_d[mac_q]  = 1'b0;
        if (mac_q == 1'(MacPreempt)) begin
          open_d = 1'b0;
        end
        if (rec.short_packet || over_end || !(rec.fcs_ok || (rec.mcrc_ok && rec.aligned &&
            mac_q == 1'(MacPreempt)))) begin
          word_d[mac_q].error = 1'b1;
          abort_d[mac_q]      = tap_id_q == tap_current[mac_q];
          if (!delivered_q[mac_q]) begin
            word_d[mac_q] = '0;
          end
          if (rec.short_packet) begin
            evt_d.short_fragment = 1'b1;
          end else if (over_end) begin
            evt_d.oversize = 1'b1;
          end else if (mac_q == 1'(MacExpress) || !rec.aligned) begin
            evt_d.fcs_error = 1'b1;
          end else begin
            evt_d.mcrc_error = 1'b1;
          end
        end else if (rec.fcs_ok) begin
          evt_d.rx_express  = mac_q == 1'(MacExpress);
          evt_d.rx_preempt  = mac_q == 1'(MacPreempt);
          evt_d.rx_fragment = kind_q == KindCont;
          evt_d.assembly_ok = kind_q == KindCont;
        end else begin
          word_d[mac_q].last   = 1'b0;
          delivered_d[mac_q]   = 1'b1;
          open_d               = 1'b1;
          frame_bytes_d[mac_q] = frame_bytes_q[mac_q] + ByteCountWidth'(4);
          evt_d.rx_fragment    = kind_q == KindCont;
          if (kind_q == KindCont) begin
            expect_d = expect_q + 2'd1;
          end
        end
      end
    end

    // Errors before the delimiter, and control characters inside
    if (rec.error) begin
      keep_d = 1'b0;
      if (!rec.started) begin
        evt_d.bad_preamble = rec.bad_preamble;
        evt_d.smd_error    = rec.smd_error;
        evt_d.code_error   = rec.code_error;
      end else if (keep_q) begin
        evt_d.code_error   = 1'b1;
        abort_d[mac_q]     = tap_id_q == tap_current[mac_q];
        delivered_d[mac_q] = 1'b0;
        if (delivered_q[mac_q]) begin
          word_d[mac_q] = '{valid: 1'b1, bytes: 3'd4, last: 1'b1, error: 1'b1, default: '0};
        end
        if (mac_q == 1'(MacPreempt)) begin
          open_d = 1'b0;
        end
      end else if (kind_q == KindVerify || kind_q == KindRespond) begin
        evt_d.code_error = 1'b1;
      end
    end

    // Start word refused at once, counted apart from the mPacket it cut
    if (rec.refused) begin
      if (rec.refused_term) begin
        evt_d.bad_preamble = 1'b1;
      end else if (evt_d.code_error) begin
        code_error_double = 1'b1;
      end else begin
        evt_d.code_error = 1'b1;
      end
    end

    // Each counter steps by one, so the second of two code errors in a cycle
    // is owed to the next cycle that has none. A clean start word must come
    // between two such cycles, which drains the debt.
    if (code_error_double) begin
      code_error_owed_d = 1'b1;
    end else if (code_error_owed_q && !evt_d.code_error) begin
      evt_d.code_error  = 1'b1;
      code_error_owed_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q            <= 1'b0;
      open_num_q        <= '0;
      expect_q          <= '0;
      open_tap_id_q     <= '0;
      keep_q            <= 1'b0;
      mac_q             <= 1'b0;
      kind_q            <= KindExpress;
      tap_id_q          <= '0;
      zeros_q           <= 1'b0;
      code_error_owed_q <= 1'b0;
      delivered_q       <= '0;
      frame_bytes_q     <= '0;
      words_o           <= '0;
      evt_o             <= '0;
      verify_req_o      <= 1'b0;
      verify_rsp_o      <= 1'b0;
    end else begin
      open_q            <= open_d;
      open_num_q        <= open_num_d;
      expect_q          <= expect_d;
      open_tap_id_q     <= open_tap_id_d;
      keep_q            <= keep_d;
      mac_q             <= mac_d;
      kind_q            <= kind_d;
      tap_id_q          <= tap_id_d;
      zeros_q           <= zeros_d;
      code_error_owed_q <= code_error_owed_d;
      delivered_q       <= delivered_d;
      frame_bytes_q     <= frame_bytes_d;
      words_o           <= word_d;
      evt_o             <= evt_d;
      verify_req_o      <= verify_req_d;
      verify_rsp_o      <= verify_rsp_d;
    end
  end

  // Taps come from the decoder. An abort for a frame whose tap has been
  // followed by a newer first is dropped, so that it never ends the newer one.
  logic [NumMacs-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_d;
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NumMacs; m++) begin
      taps_o[m]       = dec_taps[m];
      taps_o[m].abort = abort_q[m];
    end
  end

`ifndef SYNTHESIS
  // Output stream framing per MAC, as a receiver of words_o sees it
  logic [NumMacs-1:0] out_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMacs; m++) begin
        if (words_o[m].valid) begin
          out_open_q[m] <= !words_o[m].last;
        end
      end
    end
  end

  // CRC of the preemptable words delivered, checked at every good last
  // against the FCS that the receiver accepted
  logic [31:0] out_crc_q;
  logic [31:0] out_crc_next;
  logic [31:0] out_crc_base;
  logic [31:0] accepted_fcs_q;

  assign out_crc_base = words_o[MacPreempt].first ? CrcInit : out_crc_q;

  omp_crc32 u_out_crc (
      .crc_i  (out_crc_base),
      .data_i (words_o[MacPreempt].data),
      .bytes_i(words_o[MacPreempt].bytes),
      .crc_o  (out_crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_crc_q      <= CrcInit;
      accepted_fcs_q <= '0;
    end else begin
      if (words_o[MacPreempt].valid) begin
        out_crc_q <= out_crc_next;
      end
      accepted_fcs_q <= rec.crc_field;
    end
  end

  // Reassembly: each frame once, in order, never two frames joined
  preempt_first_opens_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      words_o[MacPreempt].valid |-> words_o[MacPreempt].first == !out_open_q[MacPreempt]);
  express_first_opens_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      words_o[MacExpress].valid |-> words_o[MacExpress].first == !out_open_q[MacExpress]);
  preempt_good_is_whole_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      words_o[MacPreempt].valid && words_o[MacPreempt].last && !words_o[MacPreempt].error
      |-> ~out_crc_next == accepted_fcs_q);
  join_matches_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec.start && rec.kind == KindCont && open_q && keep_d
      |-> rec.frame_num == open_num_q && rec.frag_count == expect_q && rec.count_valid);
  preempt_good_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_o.rx_preempt == (words_o[MacPreempt].valid && words_o[MacPreempt].last &&
                           !words_o[MacPreempt].error));
  express_good_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_o.rx_express == (words_o[MacExpress].valid && words_o[MacExpress].last &&
                           !words_o[MacExpress].error));

  // Word stream rules
  one_word_per_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(words_o[MacExpress].valid && words_o[MacPreempt].valid));
  for (genvar m = 0; m < NumMacs; m++) begin : g_word_rules
    error_with_last_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        words_o[m].error |-> words_o[m].valid && words_o[m].last);
    bytes_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        words_o[m].valid |-> words_o[m].bytes inside {[3'd1 : 3'd4]});
    full_words_inside_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        words_o[m].valid && !words_o[m].last |-> words_o[m].bytes == 3'd4);
    first_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (words_o[m].first || words_o[m].last) |-> words_o[m].valid);
  end

  // Pipeline invariants
  tail_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_valid_q |-> !(dec_start || dec_data || dec_end || dec_error));
  one_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rec.start, rec.word, rec.last, rec.error}
  ));
  delivered_tracks_output_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      delivered_q[MacPreempt] == (words_o[MacPreempt].valid ? !words_o[MacPreempt].last :
                                  out_open_q[MacPreempt]) &&
      delivered_q[MacExpress] == (words_o[MacExpress].valid ? !words_o[MacExpress].last :
                                  out_open_q[MacExpress]));
  // An oversize word always ends a frame that has words out, so it needs no
  // check of its own before it goes out with the error
  counted_bytes_delivered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep_q && frame_bytes_q[mac_q] != '0 |-> delivered_q[mac_q]);
  delivered_needs_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) delivered_q[MacPreempt] |-> open_q);
  code_error_debt_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) code_error_double |-> !code_error_owed_q);
`endif

endmodule
