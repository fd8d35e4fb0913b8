// MAC merge transmit: express and preemptable MACs, fragmenter and verify
//
// Starts and resumes from selection are served at the next gap, express first,
// then the preemptable MAC, then respond and verify mPackets. A preemptable
// fragment is cut at the first legal boundary while an express frame waits or
// hold is requested, and at the last one inside its byte budget. Each MAC keeps
// its own CRC, and the encoder adds FCS or mCRC, /T/ and the gap.
module omp_mm_tx
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter type xgmii_t = omp_xgmii_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  omp_mm_ctrl_t                   ctrl_i,
    input  omp_sel_cmd_t                   cmd_i,
    output omp_mm_stat_t                   stat_o,
    input  logic                           hold_i,
    input  logic          [NumClasses-1:0] wire_gates_i,
    input  omp_chan_t     [   NumMacs-1:0] chan_i,
    output omp_chan_ctl_t [   NumMacs-1:0] chan_ctl_o,
    input  logic                           verify_req_i,
    input  logic                           verify_rsp_i,
    input  logic                           tx_ce_i,
    output xgmii_t                         xgmii_tx_o,
    output omp_mm_info_t                   info_o,
    output omp_mm_evt_t                    evt_o
);

  localparam int unsigned ByteCountWidth = LenWidth + 1;
  localparam int unsigned ZeroWords = CFG.min_frame_bytes / 4;
  localparam int unsigned PadLastOffset = CFG.min_frame_bytes - 4;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [31:0] MCrcMask = 32'hFFFF_0000;
  localparam logic [7:0] PreambleByte = 8'h55;
  localparam logic [ByteCountWidth-1:0] WordBytes = 4;

  // mCRC of the 60 zero bytes of a verify or respond mPacket
  function automatic logic [31:0] zeros_mcrc(int unsigned count);
    logic [31:0] crc;
    crc = CrcInit;
    for (int unsigned n = 0; n < 8 * count; n++) begin
      crc = (crc >> 1) ^ (crc[0] ? 32'hEDB8_8320 : 32'h0);
    end
    return ~crc ^ MCrcMask;
  endfunction

  localparam logic [31:0] ZerosMCrc = zeros_mcrc(CFG.min_frame_bytes);

  function automatic logic [15:0] hold_advance(int unsigned picoseconds, int unsigned frag_size);
    int unsigned bytes;
    bytes = express_wait_bytes(CFG.min_frame_bytes, CFG.frag_step_bytes, frag_size);
    return 16'((bytes * picoseconds + 999) / 1000);
  endfunction

  function automatic int unsigned byte_ps(omp_speed_e speed);
    case (speed)
      Speed10G: return 800;
      Speed2G5: return 3200;
      Speed1G:  return 8000;
      default:  return 8000;
    endcase
  endfunction

  // holdAdvance by speed and addFragSize, with the unused speed code as 1 Gb/s
  typedef logic [3:0][3:0][15:0] hold_table_t;

  function automatic hold_table_t hold_table();
    hold_table_t table_value;
    for (int unsigned speed = 0; speed < 4; speed++) begin
      for (int unsigned frag_size = 0; frag_size < 4; frag_size++) begin
        table_value[speed][frag_size] = hold_advance(byte_ps(omp_speed_e'(speed)), frag_size);
      end
    end
    return table_value;
  endfunction

  localparam hold_table_t HoldAdvance = hold_table();

  typedef enum logic [1:0] {
    SrcExpress,
    SrcPreempt,
    SrcVerify,
    SrcRespond
  } src_e;

  typedef enum logic [2:0] {
    PhIdle,
    PhPreamble,
    PhData,
    PhPad,
    PhZeros
  } phase_e;

  // Verify process
  omp_verify_e verify_status;
  logic        preempt_active;
  logic        send_verify;
  logic        send_respond;
  logic        verify_sent;
  logic        respond_sent;

  omp_mm_verify #(
      .CFG(CFG)
  ) u_verify (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .preempt_enable_i(ctrl_i.preempt_enable),
      .verify_disable_i(ctrl_i.verify_disable),
      .verify_time_ms_i(ctrl_i.verify_time_ms),
      .verify_req_i    (verify_req_i),
      .verify_rsp_i    (verify_rsp_i),
      .verify_sent_i   (verify_sent),
      .respond_sent_i  (respond_sent),
      .send_verify_o   (send_verify),
      .send_respond_o  (send_respond),
      .status_o        (verify_status),
      .preempt_active_o(preempt_active)
  );

  // Engine state
  src_e                               src_q;
  phase_e                             phase_q;
  logic          [               3:0] zero_count_q;

  // Express MAC
  logic                               e_pend_q;
  logic                               e_active_q;
  logic                               e_open_q;
  logic          [       TcWidth-1:0] e_tc_q;
  logic          [ByteCountWidth-1:0] e_sent_q;
  logic          [              31:0] e_crc_q;

  // Preemptable MAC
  logic                               p_pend_q;
  logic                               p_active_q;
  logic                               p_susp_q;
  logic                               p_smd_q;
  logic                               p_cont_q;
  logic          [       TcWidth-1:0] p_tc_q;
  logic          [               1:0] p_frame_num_q;
  logic          [               1:0] p_next_num_q;
  logic          [               1:0] p_frag_num_q;
  logic          [ByteCountWidth-1:0] p_sent_q;
  logic          [ByteCountWidth-1:0] p_frag_bytes_q;
  logic          [              31:0] p_crc_q;
  logic                               hold_q;

  // Lookahead and cut rules of the preemptable MAC
  omp_chan_ctl_t                      p_chan_ctl;
  logic                               look_valid;
  logic          [              31:0] look_data;
  logic          [               2:0] look_bytes;
  logic                               look_last;
  logic                               look_error;
  logic                               look_pop;
  logic                               look_start_ready;
  logic          [      LenWidth-1:0] look_remaining;
  logic                               frag_legal;
  logic                               frag_budget_cut;

  // Encoder request
  logic                               word_valid;
  logic                               word_ready;
  logic                               word_start;
  logic          [              31:0] word_data;
  logic          [               2:0] word_bytes;
  logic                               word_end;
  logic                               word_error;
  logic          [              31:0] word_crc;
  logic                               word_frame;
  logic          [       TcWidth-1:0] word_tc;
  logic          [    NumClasses-1:0] overrun;
  logic                               step;

  assign step = word_valid && word_ready;

  // Word, padding and CRC of each MAC. Each MAC has its own CRC step, so that
  // the source mux sits after the CRC rather than before it.
  logic [NumMacs-1:0][              31:0] mac_crc;
  logic [NumMacs-1:0][              31:0] mac_data;
  logic [NumMacs-1:0][              31:0] mac_masked;
  logic [NumMacs-1:0][               2:0] mac_bytes;
  logic [NumMacs-1:0]                     mac_valid;
  logic [NumMacs-1:0]                     mac_last;
  logic [NumMacs-1:0]                     mac_error;
  logic [NumMacs-1:0][ByteCountWidth-1:0] mac_sent;
  logic [NumMacs-1:0]                     mac_short;
  logic [NumMacs-1:0]                     mac_pad_done;
  logic [NumMacs-1:0][               2:0] mac_crc_bytes;
  logic [NumMacs-1:0][              31:0] mac_crc_data_next;
  logic [NumMacs-1:0][              31:0] mac_crc_pad_next;
  logic [NumMacs-1:0][              31:0] mac_crc_next;

  always_comb begin
    mac_crc[MacExpress]   = e_crc_q;
    mac_valid[MacExpress] = chan_i[MacExpress].valid;
    mac_data[MacExpress]  = chan_i[MacExpress].data;
    mac_bytes[MacExpress] = chan_i[MacExpress].bytes;
    mac_last[MacExpress]  = chan_i[MacExpress].last;
    mac_error[MacExpress] = chan_i[MacExpress].error;
    mac_sent[MacExpress]  = e_sent_q;
    mac_crc[MacPreempt]   = p_crc_q;
    mac_valid[MacPreempt] = look_valid;
    mac_data[MacPreempt]  = look_data;
    mac_bytes[MacPreempt] = look_bytes;
    mac_last[MacPreempt]  = look_last;
    mac_error[MacPreempt] = look_error;
    mac_sent[MacPreempt]  = p_sent_q;
  end

  // Frames under 60 bytes are padded with zero words up to offset 60
  for (genvar mac = 0; mac < NumMacs; mac++) begin : g_mac_crc
    logic [2:0] last_bytes;

    assign last_bytes = mac_last[mac] ? mac_bytes[mac] : 3'd4;
    for (genvar lane = 0; lane < 4; lane++) begin : g_lane
      assign mac_masked[mac][8*lane+:8] = (lane < last_bytes) ? mac_data[mac][8*lane+:8] : 8'h00;
    end

    assign mac_pad_done[mac] = mac_sent[mac] == ByteCountWidth'(PadLastOffset);
    assign mac_short[mac] = mac_sent[mac] < ByteCountWidth'(PadLastOffset) ||
        (mac_pad_done[mac] && last_bytes != 3'd4);
    assign mac_crc_bytes[mac] = (mac_last[mac] && !mac_short[mac]) ? last_bytes : 3'd4;

    // Data and pad steps are both computed and the phase picks one after the
    // XOR tree, to keep the phase register out of the tree's path
    omp_crc32 u_crc (
        .crc_i  (mac_crc[mac]),
        .data_i (mac_masked[mac]),
        .bytes_i(mac_crc_bytes[mac]),
        .crc_o  (mac_crc_data_next[mac])
    );

    omp_crc32 u_crc_pad (
        .crc_i  (mac_crc[mac]),
        .data_i ('0),
        .bytes_i(3'd4),
        .crc_o  (mac_crc_pad_next[mac])
    );

    assign mac_crc_next[mac] = (phase_q == PhPad) ? mac_crc_pad_next[mac] : mac_crc_data_next[mac];
  end

  // Source in the data phase
  logic [31:0] src_masked;
  logic [ 2:0] src_bytes;
  logic        src_valid;
  logic        src_last;
  logic        src_error;
  logic        short_frame;
  logic        pad_done;
  logic [31:0] crc_next;

  always_comb begin
    if (src_q == SrcPreempt) begin
      src_masked  = mac_masked[MacPreempt];
      src_bytes   = mac_bytes[MacPreempt];
      src_valid   = mac_valid[MacPreempt];
      src_last    = mac_last[MacPreempt];
      src_error   = mac_error[MacPreempt];
      short_frame = mac_short[MacPreempt];
      pad_done    = mac_pad_done[MacPreempt];
      crc_next    = mac_crc_next[MacPreempt];
    end else begin
      src_masked  = mac_masked[MacExpress];
      src_bytes   = mac_bytes[MacExpress];
      src_valid   = mac_valid[MacExpress];
      src_last    = mac_last[MacExpress];
      src_error   = mac_error[MacExpress];
      short_frame = mac_short[MacExpress];
      pad_done    = mac_pad_done[MacExpress];
      crc_next    = mac_crc_next[MacExpress];
    end
  end

  // Cut at the boundary ahead of the next data word
  logic express_wait;
  logic cut;

  assign express_wait = e_pend_q || chan_i[MacExpress].valid;
  assign cut = preempt_active && p_smd_q && frag_legal &&
      (express_wait || hold_i || frag_budget_cut);

  // Start selection at the gap. At 1 and 2.5 Gb/s an express start word goes
  // out in the cycle its command arrives, because the two preamble words take
  // longer than the channel needs for the first data word. At 10 Gb/s they
  // do not, so we wait for that word.
  logic slow_link;
  logic express_now;
  logic preempt_now;
  logic [TcWidth-1:0] express_tc;
  logic go_express;
  logic go_preempt;
  logic go_respond;
  logic go_verify;

  assign slow_link   = ctrl_i.speed == Speed1G || ctrl_i.speed == Speed2G5;
  assign express_now = e_pend_q || cmd_i.emac_start;
  assign express_tc  = e_pend_q ? e_tc_q : cmd_i.emac_tc;
  assign go_express  = express_now && (slow_link || chan_i[MacExpress].valid);
  assign go_preempt  = !express_now && p_pend_q && look_start_ready;
  // A verify or respond mPacket owed in the cycle a start arrives goes after
  // that frame, or the frame would start later than its guard band allows
  assign preempt_now = p_pend_q || cmd_i.pmac_start || cmd_i.pmac_resume;
  assign go_respond  = !express_now && !preempt_now && send_respond;
  assign go_verify   = !express_now && !preempt_now && !send_respond && send_verify;

  // Word to the encoder
  logic [7:0] start_code;
  logic [7:0] smd_code;

  always_comb begin
    start_code = Sfd;
    smd_code   = 8'h00;
    case (src_q)
      SrcPreempt: begin
        if (p_smd_q && p_cont_q) begin
          start_code = FragCount[p_frag_num_q];
          smd_code   = SmdC[p_frame_num_q];
        end else if (p_smd_q) begin
          start_code = SmdS[p_next_num_q];
        end
      end
      SrcVerify: start_code = SmdV;
      SrcRespond: start_code = SmdR;
      SrcExpress: ;
      default: ;
    endcase
  end

  always_comb begin
    word_valid = 1'b0;
    word_start = 1'b0;
    word_data  = src_masked;
    word_bytes = 3'd4;
    word_end   = 1'b0;
    word_error = 1'b0;
    word_crc   = ~crc_next;
    word_frame = src_q == SrcExpress || src_q == SrcPreempt;
    word_tc    = (src_q == SrcPreempt) ? p_tc_q : e_tc_q;
    case (phase_q)
      PhIdle: begin
        word_valid = go_express || go_preempt || go_respond || go_verify;
        word_start = 1'b1;
        word_data  = {{3{PreambleByte}}, XgmiiStart};
        word_frame = go_express || go_preempt;
        word_tc    = go_express ? express_tc : p_tc_q;
      end
      PhPreamble: begin
        word_valid = 1'b1;
        word_data  = (src_q == SrcPreempt && p_smd_q && p_cont_q) ?
            {start_code, smd_code, {2{PreambleByte}}} : {start_code, {3{PreambleByte}}};
      end
      PhData: begin
        word_valid = 1'b1;
        if (src_q == SrcPreempt && cut) begin
          word_bytes = '0;
          word_end   = 1'b1;
          word_crc   = ~p_crc_q ^ MCrcMask;
        end else if (!src_valid) begin
          word_bytes = '0;
          word_end   = 1'b1;
          word_error = 1'b1;
        end else if (src_last) begin
          word_bytes = (src_error || !short_frame) ? src_bytes : 3'd4;
          word_end   = src_error || !short_frame || pad_done;
          word_error = src_error;
        end
      end
      PhPad: begin
        word_valid = 1'b1;
        word_data  = '0;
        word_end   = pad_done;
      end
      PhZeros: begin
        word_valid = 1'b1;
        word_data  = '0;
        word_end   = zero_count_q == 4'(ZeroWords - 1);
        word_crc   = ZerosMCrc;
      end
      default: ;
    endcase
  end

  // Data step outcomes
  logic data_step;
  logic e_data_step;
  logic p_data_step;
  logic p_cut_step;
  logic underrun_step;
  logic frame_done;
  logic frame_good;

  assign data_step = step && phase_q == PhData;
  assign p_cut_step = data_step && src_q == SrcPreempt && cut;
  assign underrun_step = data_step && !p_cut_step && !src_valid;
  assign e_data_step = data_step && src_q == SrcExpress && src_valid;
  assign p_data_step = data_step && src_q == SrcPreempt && !cut && src_valid;
  assign frame_done = (step && phase_q == PhPad && pad_done) ||
      ((e_data_step || p_data_step) && src_last && (src_error || !short_frame || pad_done)) ||
      underrun_step;
  assign frame_good = frame_done && !underrun_step && !(phase_q == PhData && src_error);

  assign look_pop = p_data_step;

  // Channel control
  logic e_flush;
  logic p_drop;
  logic p_abandon;

  assign p_abandon = cmd_i.pmac_abandon && p_susp_q;
  assign e_flush = underrun_step && src_q == SrcExpress;
  assign p_drop = (underrun_step && src_q == SrcPreempt) || p_abandon;

  always_comb begin
    chan_ctl_o = '0;
    chan_ctl_o[MacExpress].take = e_data_step;
    chan_ctl_o[MacExpress].flush = e_flush;
    chan_ctl_o[MacPreempt] = p_chan_ctl;
  end

  omp_mm_frag #(
      .CFG(CFG)
  ) u_frag (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .speed_i        (ctrl_i.speed),
      .add_frag_size_i(ctrl_i.add_frag_size),
      .chan_i         (chan_i[MacPreempt]),
      .chan_ctl_o     (p_chan_ctl),
      .start_i        (cmd_i.pmac_start),
      .resume_i       (cmd_i.pmac_resume && p_susp_q),
      .budget_i       (cmd_i.pmac_budget),
      .drop_i         (p_drop),
      .pop_i          (look_pop),
      .sent_i         (p_sent_q),
      .frag_bytes_i   (p_frag_bytes_q),
      .word_valid_o   (look_valid),
      .word_data_o    (look_data),
      .word_bytes_o   (look_bytes),
      .word_last_o    (look_last),
      .word_error_o   (look_error),
      .start_ready_o  (look_start_ready),
      .legal_o        (frag_legal),
      .budget_cut_o   (frag_budget_cut),
      .remaining_o    (look_remaining)
  );

  // Engine sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_q        <= SrcExpress;
      phase_q      <= PhIdle;
      zero_count_q <= '0;
    end else if (step) begin
      case (phase_q)
        PhIdle: begin
          phase_q <= PhPreamble;
          if (go_express) begin
            src_q <= SrcExpress;
          end else if (go_preempt) begin
            src_q <= SrcPreempt;
          end else if (go_respond) begin
            src_q <= SrcRespond;
          end else begin
            src_q <= SrcVerify;
          end
        end
        PhPreamble: begin
          phase_q      <= (src_q == SrcVerify || src_q == SrcRespond) ? PhZeros : PhData;
          zero_count_q <= '0;
        end
        PhData: begin
          if (p_cut_step || frame_done) begin
            phase_q <= PhIdle;
          end else if (src_last) begin
            phase_q <= PhPad;
          end
        end
        PhPad: begin
          if (pad_done) begin
            phase_q <= PhIdle;
          end
        end
        PhZeros: begin
          zero_count_q <= zero_count_q + 4'd1;
          if (word_end) begin
            phase_q <= PhIdle;
          end
        end
        default: phase_q <= PhIdle;
      endcase
    end
  end

  // Express MAC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_pend_q   <= 1'b0;
      e_active_q <= 1'b0;
      e_open_q   <= 1'b0;
      e_tc_q     <= '0;
      e_sent_q   <= '0;
      e_crc_q    <= CrcInit;
    end else begin
      if (cmd_i.emac_start) begin
        e_pend_q <= 1'b1;
        e_tc_q   <= cmd_i.emac_tc;
      end
      if (step && phase_q == PhIdle && go_express) begin
        e_pend_q   <= 1'b0;
        e_active_q <= 1'b1;
        e_sent_q   <= '0;
        e_crc_q    <= CrcInit;
      end
      if (e_data_step) begin
        e_open_q <= !src_last;
      end
      if (e_flush) begin
        e_open_q <= 1'b0;
      end
      if ((e_data_step || (step && phase_q == PhPad)) && src_q == SrcExpress) begin
        e_sent_q <= e_sent_q + WordBytes;
        e_crc_q  <= crc_next;
      end
      if (frame_done && src_q == SrcExpress) begin
        e_active_q <= 1'b0;
      end
    end
  end

  // Preemptable MAC
  logic p_start_step;

  assign p_start_step = step && phase_q == PhIdle && go_preempt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_pend_q       <= 1'b0;
      p_active_q     <= 1'b0;
      p_susp_q       <= 1'b0;
      p_smd_q        <= 1'b0;
      p_cont_q       <= 1'b0;
      p_tc_q         <= '0;
      p_frame_num_q  <= '0;
      p_next_num_q   <= '0;
      p_frag_num_q   <= '0;
      p_sent_q       <= '0;
      p_frag_bytes_q <= '0;
      p_crc_q        <= CrcInit;
    end else begin
      if (cmd_i.pmac_start) begin
        p_pend_q   <= 1'b1;
        p_active_q <= 1'b1;
        p_cont_q   <= 1'b0;
        p_smd_q    <= preempt_active;
        p_tc_q     <= cmd_i.pmac_tc;
        p_sent_q   <= '0;
        p_crc_q    <= CrcInit;
      end
      if (cmd_i.pmac_resume && p_susp_q) begin
        p_pend_q <= 1'b1;
        p_susp_q <= 1'b0;
      end
      if (p_abandon) begin
        p_susp_q   <= 1'b0;
        p_active_q <= 1'b0;
      end
      if (p_start_step) begin
        p_pend_q       <= 1'b0;
        p_frag_bytes_q <= '0;
      end
      if (step && phase_q == PhPreamble && src_q == SrcPreempt) begin
        if (p_smd_q && p_cont_q) begin
          p_frag_num_q <= p_frag_num_q + 2'd1;
        end else if (p_smd_q) begin
          p_frame_num_q <= p_next_num_q;
          p_next_num_q  <= p_next_num_q + 2'd1;
          p_frag_num_q  <= '0;
        end
      end
      if (p_data_step || (step && phase_q == PhPad && src_q == SrcPreempt)) begin
        p_sent_q       <= p_sent_q + WordBytes;
        p_frag_bytes_q <= p_frag_bytes_q + WordBytes;
        p_crc_q        <= crc_next;
      end
      if (p_cut_step) begin
        p_susp_q <= 1'b1;
        p_cont_q <= 1'b1;
      end
      if (frame_done && src_q == SrcPreempt) begin
        p_active_q <= 1'b0;
      end
    end
  end

  // Verify and respond mPackets
  assign verify_sent  = step && phase_q == PhIdle && go_verify;
  assign respond_sent = step && phase_q == PhIdle && go_respond;

  logic verify_busy;

  assign verify_busy = send_verify || send_respond ||
      ((src_q == SrcVerify || src_q == SrcRespond) && phase_q != PhIdle);

  // Status to selection. A preemptable start behind an express frame would
  // miss its guard slack, so pmac_free stays low while an express frame waits
  // or is on the wire, and emac_free while a preemptable start or resume waits
  // for the gap. An express frame may still be chosen while a fragment is on
  // the wire, which it waits to be cut.
  always_comb begin
    stat_o.emac_free      = !e_pend_q && !e_active_q && !p_pend_q && !verify_busy;
    stat_o.pmac_free      = !p_pend_q && !p_active_q && !e_pend_q && !e_active_q && !verify_busy;
    stat_o.pmac_suspended = p_susp_q;
    stat_o.pmac_tc        = p_tc_q;
    stat_o.pmac_remaining = look_remaining;
    stat_o.preempt_active = preempt_active;
  end

  // Read-only properties
  always_comb begin
    info_o.verify_status = verify_status;
    info_o.preempt_active = preempt_active;
    info_o.release_advance_ns = 16'(((TxDecisionToWire + 1) * CFG.clock_period_ps + 999) / 1000);
    info_o.hold_advance_ns = HoldAdvance[ctrl_i.speed][ctrl_i.add_frag_size];
  end

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      evt_o  <= '0;
    end else begin
      hold_q <= hold_i;
      evt_o.tx_express <= frame_good && src_q == SrcExpress;
      evt_o.tx_preempt <= frame_good && src_q == SrcPreempt;
      evt_o.tx_fragment <= step && phase_q == PhPreamble && src_q == SrcPreempt &&
          p_smd_q && p_cont_q;
      evt_o.hold <= hold_i && !hold_q && preempt_active;
      evt_o.underrun <= underrun_step;
      evt_o.verify_sent <= verify_sent;
      evt_o.overrun <= overrun;
    end
  end

  omp_xgmii_enc #(
      .xgmii_t(xgmii_t)
  ) u_enc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tx_ce_i     (tx_ce_i),
      .word_valid_i(word_valid),
      .word_ready_o(word_ready),
      .word_start_i(word_start),
      .word_data_i (word_data),
      .word_bytes_i(word_bytes),
      .word_end_i  (word_end),
      .word_error_i(word_error),
      .word_crc_i  (word_crc),
      .word_frame_i(word_frame),
      .word_tc_i   (word_tc),
      .wire_gates_i(wire_gates_i),
      .xgmii_o     (xgmii_tx_o),
      .overrun_o   (overrun)
  );

`ifndef SYNTHESIS
  // Preemptable channel frame open, as seen on the handshake
  logic chk_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_open_q <= 1'b0;
    end else if (cmd_i.pmac_start) begin
      chk_open_q <= 1'b1;
    end else if (chan_ctl_o[MacPreempt].flush ||
                 (chan_ctl_o[MacPreempt].take && chan_i[MacPreempt].last)) begin
      chk_open_q <= 1'b0;
    end
  end

  // Channel handshakes
  express_take_on_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_ctl_o[MacExpress].take |-> chan_i[MacExpress].valid);
  preempt_take_on_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_ctl_o[MacPreempt].take |-> chan_i[MacPreempt].valid);
  express_take_or_flush_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(chan_ctl_o[MacExpress].take && chan_ctl_o[MacExpress].flush));
  preempt_take_or_flush_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(chan_ctl_o[MacPreempt].take && chan_ctl_o[MacPreempt].flush));

  express_flush_in_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_ctl_o[MacExpress].flush |-> e_active_q);
  express_first_word_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step && phase_q == PhData && src_q == SrcExpress && !e_open_q |-> chan_i[MacExpress].valid);
  express_first_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_data_step && !e_open_q |-> chan_i[MacExpress].first);

  // Commands only to a MAC that can take them
  express_start_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.emac_start |-> !e_pend_q && !e_active_q);
  preempt_start_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.pmac_start |-> !p_pend_q && !p_active_q);
  resume_suspended_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_i.pmac_resume |-> p_susp_q);
  preempt_not_behind_express_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.pmac_start || cmd_i.pmac_resume |-> !e_pend_q && !e_active_q && !cmd_i.emac_start);
  one_start_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(e_pend_q && p_pend_q));
  abandon_suspended_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_i.pmac_abandon |-> p_susp_q);
  lookahead_empty_at_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.pmac_start |-> !look_valid && !chk_open_q);

  // Cuts only at legal boundaries, never on express frames
  cut_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p_cut_step |-> preempt_active && p_smd_q && frag_legal &&
          p_frag_bytes_q >= ByteCountWidth'(CFG.min_frame_bytes) &&
          p_frag_bytes_q[1:0] == 2'b00 && !(src_valid && src_last));
  preempt_never_dry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) underrun_step |-> src_q != SrcPreempt);
  express_never_cut_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step && src_q == SrcExpress && word_end && !word_error |->
          phase_q == PhPad || (phase_q == PhData && src_last));
  suspended_not_on_wire_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p_susp_q |-> !(src_q == SrcPreempt && phase_q != PhIdle));

  // Start latency and guard slack, in byte times of the link
  logic [NumMacs-1:0]       start_on_wire_q;
  logic [NumMacs-1:0]       chk_pend_q;
  logic [NumMacs-1:0]       chk_excused_q;
  logic [NumMacs-1:0][31:0] chk_cycles_q;
  logic [NumMacs-1:0][31:0] chk_age_ps_q;
  logic [NumMacs-1:0][31:0] chk_limit_ps_q;
  logic [NumMacs-1:0]       chk_cmd;
  logic [NumMacs-1:0]       chk_blocked;
  logic [NumMacs-1:0]       chk_loaded;
  logic                     preempt_mid_frame;

  assign preempt_mid_frame   = p_active_q && !p_susp_q;
  assign chk_cmd[MacExpress] = cmd_i.emac_start;
  assign chk_cmd[MacPreempt] = cmd_i.pmac_start || (cmd_i.pmac_resume && p_susp_q);
  localparam int unsigned ChannelLatency = 4;

  // A start is excused only when its channel stays silent past its latency,
  // as a cut-through frame can. A preemptable start never waits behind an
  // express frame.
  assign chk_blocked[MacExpress] = e_pend_q && !chan_i[MacExpress].valid &&
      chk_cycles_q[MacExpress] > ChannelLatency;
  assign chk_blocked[MacPreempt] = chk_open_q && !chan_i[MacPreempt].valid &&
      chk_cycles_q[MacPreempt] > ChannelLatency;
  assign chk_loaded[MacExpress] = step && phase_q == PhIdle && go_express;
  assign chk_loaded[MacPreempt] = p_start_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_on_wire_q <= '0;
      chk_pend_q      <= '0;
      chk_excused_q   <= '0;
      chk_cycles_q    <= '0;
      chk_age_ps_q    <= '0;
      chk_limit_ps_q  <= '0;
    end else begin
      for (int unsigned mac = 0; mac < NumMacs; mac++) begin
        if (tx_ce_i) begin
          start_on_wire_q[mac] <= 1'b0;
        end
        if (chk_loaded[mac]) begin
          start_on_wire_q[mac] <= 1'b1;
        end
        if (chk_pend_q[mac]) begin
          chk_cycles_q[mac] <= chk_cycles_q[mac] + 32'd1;
          if (chk_cycles_q[mac] >= TxDecisionToWire) begin
            chk_age_ps_q[mac] <= chk_age_ps_q[mac] + CFG.clock_period_ps;
          end
          if (chk_blocked[mac]) begin
            chk_excused_q[mac] <= 1'b1;
          end
          if (tx_ce_i && start_on_wire_q[mac]) begin
            chk_pend_q[mac] <= 1'b0;
          end
        end
        if (chk_cmd[mac]) begin
          chk_pend_q[mac]    <= 1'b1;
          chk_excused_q[mac] <= 1'b0;
          chk_cycles_q[mac]  <= 32'd1;
          chk_age_ps_q[mac]  <= '0;
          chk_limit_ps_q[mac] <= GuardSlackBytes * byte_ps(ctrl_i.speed);
          if (mac == MacExpress && preempt_mid_frame) begin
            chk_limit_ps_q[mac] <= (express_wait_bytes(CFG.min_frame_bytes, CFG.frag_step_bytes,
                                                       32'(ctrl_i.add_frag_size)) +
                                    GuardSlackBytes) * byte_ps(ctrl_i.speed);
          end
        end
      end
    end
  end

  express_decision_to_wire_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_loaded[MacExpress] |-> chk_cmd[MacExpress] || chk_pend_q[MacExpress]);
  preempt_decision_to_wire_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_loaded[MacPreempt] |->
          chk_pend_q[MacPreempt] && chk_cycles_q[MacPreempt] + 1 >= TxDecisionToWire);
  express_start_slack_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_pend_q[MacExpress] && tx_ce_i && start_on_wire_q[MacExpress] |->
          chk_excused_q[MacExpress] || chk_age_ps_q[MacExpress] <= chk_limit_ps_q[MacExpress]);
  preempt_start_slack_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_pend_q[MacPreempt] && tx_ce_i && start_on_wire_q[MacPreempt] |->
          chk_excused_q[MacPreempt] || chk_age_ps_q[MacPreempt] <= chk_limit_ps_q[MacPreempt]);
`endif

endmodule
