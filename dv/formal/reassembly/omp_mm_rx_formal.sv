// Reassembly proof: free mPacket source, receiver and checker at words_o
module omp_mm_rx_formal
  import omp_pkg::*;
#(
    parameter int unsigned FragBytes = 8,
    parameter bit CleanLink = 1'b0
) (
    input logic       clk_i,
    // Free choices of the source, taken at the gap before an mPacket
    input logic       hold_gap_i,
    input logic       express_i,
    input logic       abandon_i,
    input logic       drop_i,
    input logic [1:0] frag_count_i,
    input logic [2:0] final_extra_i,
    // Free corruption, at most once per mPacket
    input logic       flip_i,
    input logic [5:0] flip_bit_i,
    input logic       code_i
);

  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [31:0] MCrcMask = 32'hFFFF_0000;
  localparam logic [7:0] PreambleByte = 8'h55;
  localparam logic [7:0] ExpressId = 8'hFF;

  typedef enum logic [1:0] {
    PhGap,
    PhStart,
    PhDelim,
    PhBody
  } phase_e;

  typedef enum logic [1:0] {
    PkExpress,
    PkFirst,
    PkCont
  } packet_e;

  // The receiver takes mPackets down to FragBytes and the CRC
  function automatic omp_cfg_t formal_cfg();
    omp_cfg_t cfg;
    cfg = OmpDefaultCfg;
    cfg.min_frame_bytes = FragBytes;
    return cfg;
  endfunction

  localparam omp_cfg_t FormalCfg = formal_cfg();

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Source state. Frames go out in increasing id, each as one to three
  // fragments. The link may drop an mPacket, flip one bit in it or put /E/ in
  // it, and the source may abandon a frame or send an express frame between
  // two fragments.
  phase_e         phase_q;
  packet_e        packet_q;
  logic           drop_q;
  logic           corrupt_q;
  logic    [ 7:0] pos_q;
  logic    [ 7:0] packet_len_q;
  logic           final_q;
  logic    [31:0] crc_q;
  logic    [31:0] crc_word_q;
  logic           open_q;
  logic    [ 7:0] id_q;
  logic    [ 7:0] next_id_q;
  logic    [ 7:0] frame_len_q;
  logic    [ 1:0] frags_q;
  logic    [ 1:0] frag_q;
  logic    [ 2:0] final_extra_q;
  logic    [ 1:0] num_q;
  logic    [ 1:0] count_q;
  logic    [ 7:0] offset_q;
  logic    [31:0] frame_crc_q;

  // Body word. Each data word carries the frame id, its word index and the
  // frame length, so the checker can tell whole frames from joined ones.
  logic    [ 7:0] body_id;
  logic    [ 7:0] body_len;
  logic    [ 7:0] word_index;
  logic    [31:0] data_word;
  logic    [ 2:0] data_bytes;
  logic    [31:0] crc_step;
  logic    [31:0] crc_value;
  logic    [31:0] body_data;
  logic    [ 3:0] body_ctrl;
  logic           body_done;

  assign body_id    = (packet_q == PkExpress) ? ExpressId : id_q;
  assign body_len   = (packet_q == PkExpress) ? 8'(FragBytes) : frame_len_q;
  assign word_index = ((packet_q == PkExpress) ? pos_q : offset_q + pos_q) >> 2;
  assign data_word  = {body_id ^ word_index ^ 8'h5A, body_len, word_index, body_id};
  assign data_bytes = (packet_len_q - pos_q >= 8'd4) ? 3'd4 : 3'(packet_len_q - pos_q);

  omp_crc32 u_crc (
      .crc_i  (crc_q),
      .data_i (data_word),
      .bytes_i(data_bytes),
      .crc_o  (crc_step)
  );

  assign crc_value = (pos_q < packet_len_q) ? (~crc_step ^ (final_q ? 32'h0 : MCrcMask)) :
      crc_word_q;

  always_comb begin
    body_done = 1'b0;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      logic [7:0] at;
      at                   = pos_q + 8'(lane);
      body_data[8*lane+:8] = XgmiiIdle;
      body_ctrl[lane]      = 1'b1;
      if (at < packet_len_q) begin
        body_data[8*lane+:8] = data_word[8*lane+:8];
        body_ctrl[lane]      = 1'b0;
      end else if (at < packet_len_q + 8'd4) begin
        body_data[8*lane+:8] = crc_value[{at[1:0]-packet_len_q[1:0], 3'b000}+:8];
        body_ctrl[lane]      = 1'b0;
      end else if (at == packet_len_q + 8'd4) begin
        body_data[8*lane+:8] = XgmiiTerminate;
        body_done            = 1'b1;
      end
    end
  end

  // Word on the wire. A flip inverts the one bit flip_bit_i of data and ctrl.
  logic       [35:0] flip_mask;
  omp_xgmii_t        word;
  omp_xgmii_t        line_word;
  logic              corrupt_now;

  assign flip_mask = 36'd1 << flip_bit_i;

  always_comb begin
    word = XgmiiIdleWord;
    case (phase_q)
      PhStart: word = '{data: {{3{PreambleByte}}, XgmiiStart}, ctrl: 4'b0001};
      PhDelim: begin
        case (packet_q)
          PkExpress: word = '{data: {Sfd, {3{PreambleByte}}}, ctrl: 4'b0000};
          PkFirst: word = '{data: {SmdS[num_q], {3{PreambleByte}}}, ctrl: 4'b0000};
          default:
          word = '{data: {FragCount[count_q], SmdC[num_q], {2{PreambleByte}}}, ctrl: 4'b0000};
        endcase
      end
      PhBody:  word = '{data: body_data, ctrl: body_ctrl};
      default: ;
    endcase
    corrupt_now = phase_q != PhGap && !corrupt_q && (flip_i || code_i);
    line_word   = word;
    if (corrupt_now) begin
      if (code_i) begin
        line_word.data[7:0] = XgmiiError;
        line_word.ctrl[0]   = 1'b1;
      end else begin
        line_word.data = word.data ^ flip_mask[31:0];
        line_word.ctrl = word.ctrl ^ flip_mask[35:32];
      end
    end
    if (phase_q == PhGap || drop_q) begin
      line_word = XgmiiIdleWord;
    end
  end

  // Next mPacket at the gap
  logic       new_frame;
  logic [7:0] new_len;
  logic [1:0] new_frags;

  assign new_frags = (frag_count_i == 2'd0) ? 2'd1 : frag_count_i;
  assign new_len   = 8'(FragBytes) * 8'(new_frags - 2'd1) + 8'(FragBytes) + 8'(final_extra_i);
  assign new_frame = !express_i && (!open_q || abandon_i);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_q       <= PhGap;
      packet_q      <= PkExpress;
      drop_q        <= 1'b0;
      corrupt_q     <= 1'b0;
      pos_q         <= '0;
      packet_len_q  <= '0;
      final_q       <= 1'b0;
      crc_q         <= CrcInit;
      crc_word_q    <= '0;
      open_q        <= 1'b0;
      id_q          <= '0;
      next_id_q     <= '0;
      frame_len_q   <= '0;
      frags_q       <= '0;
      frag_q        <= '0;
      final_extra_q <= '0;
      num_q         <= '0;
      count_q       <= '0;
      offset_q      <= '0;
      frame_crc_q   <= CrcInit;
    end else begin
      if (corrupt_now) begin
        corrupt_q <= 1'b1;
      end
      case (phase_q)
        PhGap: begin
          if (!hold_gap_i) begin
            phase_q   <= PhStart;
            drop_q    <= drop_i;
            corrupt_q <= 1'b0;
            pos_q     <= '0;
            if (express_i) begin
              packet_q     <= PkExpress;
              packet_len_q <= 8'(FragBytes);
              final_q      <= 1'b1;
              crc_q        <= CrcInit;
            end else if (new_frame) begin
              packet_q      <= PkFirst;
              open_q        <= 1'b1;
              id_q          <= next_id_q;
              next_id_q     <= next_id_q + 8'd1;
              frame_len_q   <= new_len;
              frags_q       <= new_frags;
              frag_q        <= 2'd1;
              final_extra_q <= final_extra_i;
              // The end of a frame has already moved the number on, an
              // abandoned frame has not
              num_q         <= open_q ? num_q + 2'd1 : num_q;
              count_q       <= '0;
              offset_q      <= '0;
              crc_q         <= CrcInit;
              final_q       <= new_frags == 2'd1;
              packet_len_q  <= 8'(FragBytes) + ((new_frags == 2'd1) ? 8'(final_extra_i) : 8'd0);
            end else begin
              packet_q <= PkCont;
              crc_q <= frame_crc_q;
              frag_q <= frag_q + 2'd1;
              final_q <= frag_q + 2'd1 == frags_q;
              packet_len_q <= 8'(FragBytes) + ((frag_q + 2'd1 == frags_q) ?
                  8'(final_extra_q) : 8'd0);
            end
          end
        end
        PhStart: phase_q <= PhDelim;
        PhDelim: phase_q <= PhBody;
        PhBody: begin
          pos_q <= pos_q + 8'd4;
          if (pos_q < packet_len_q) begin
            crc_q      <= crc_step;
            crc_word_q <= crc_value;
          end
          if (body_done) begin
            phase_q <= PhGap;
            if (packet_q != PkExpress) begin
              offset_q    <= offset_q + packet_len_q;
              frame_crc_q <= (pos_q < packet_len_q) ? crc_step : crc_q;
              if (packet_q == PkCont) begin
                count_q <= count_q + 2'd1;
              end
              if (final_q) begin
                open_q <= 1'b0;
                num_q  <= num_q + 2'd1;
              end
            end
          end
        end
        default: phase_q <= PhGap;
      endcase
    end
  end

  // Source limits
  assume_frags_a :
  assume property (@(posedge clk_i) final_extra_i <= 3'd4);
  assume_one_flip_a :
  assume property (@(posedge clk_i) flip_bit_i < 6'd36 && !(code_i && flip_i));

  // A cover search may run on a link that loses nothing, which only narrows it
  if (CleanLink) begin : g_clean
    assume_clean_a :
    assume property (@(posedge clk_i) !drop_i && !flip_i && !code_i && !abandon_i);
  end

  // Device under test
  omp_rx_word_t  [NumMacs-1:0] words;
  omp_rx_tap_t   [NumMacs-1:0] taps;
  logic                        verify_req;
  logic                        verify_rsp;
  omp_mmrx_evt_t               evt;

  omp_mm_rx #(
      .CFG(FormalCfg)
  ) u_mm_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .xgmii_rx_i  (line_word),
      .rx_ce_i     (1'b1),
      .words_o     (words),
      .taps_o      (taps),
      .verify_req_o(verify_req),
      .verify_rsp_o(verify_rsp),
      .evt_o       (evt)
  );

  // Checker at each word stream
  logic [NumMacs-1:0]      out_open_q;
  logic [NumMacs-1:0][7:0] out_id_q;
  logic [NumMacs-1:0][7:0] out_len_q;
  logic [NumMacs-1:0][7:0] out_index_q;
  logic [NumMacs-1:0]      out_intact_q;
  logic                    delivered_q;
  logic [        7:0]      last_id_q;
  logic [NumMacs-1:0]      word_ok;
  logic [NumMacs-1:0]      frame_ok;
  logic                    order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned m = 0; m < NumMacs; m++) begin
      logic [7:0] id;
      logic [7:0] len;
      logic [7:0] index;
      logic       intact;
      id          = words[m].first ? words[m].data[7:0] : out_id_q[m];
      len         = words[m].first ? words[m].data[23:16] : out_len_q[m];
      index       = words[m].first ? 8'd0 : out_index_q[m];
      intact      = words[m].first || out_intact_q[m];
      word_ok[m]  = 1'b1;
      frame_ok[m] = 1'b1;
      if (words[m].valid && !words[m].error) begin
        word_ok[m] = intact && words[m].data[7:0] == id;
        if (words[m].bytes >= 3'd2 || !words[m].last) begin
          word_ok[m] = word_ok[m] && words[m].data[15:8] == index;
        end
        if (words[m].bytes >= 3'd3 || !words[m].last) begin
          word_ok[m] = word_ok[m] && words[m].data[23:16] == len;
        end
        if (words[m].bytes == 3'd4 || !words[m].last) begin
          word_ok[m] = word_ok[m] && words[m].data[31:24] == (id ^ index ^ 8'h5A);
        end
        if (words[m].last) begin
          frame_ok[m] = word_ok[m] && {index, 2'b00} + 10'(words[m].bytes) == {2'b00, len};
          if (m == MacPreempt) begin
            order_ok = !delivered_q || id > last_id_q;
          end else begin
            frame_ok[m] = frame_ok[m] && id == ExpressId;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      out_open_q  <= '0;
      out_id_q    <= '0;
      out_len_q   <= '0;
      out_index_q <= '0;
      out_intact_q <= '0;
      delivered_q <= 1'b0;
      last_id_q   <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMacs; m++) begin
        if (words[m].valid) begin
          out_open_q[m]   <= !words[m].last;
          out_intact_q[m] <= word_ok[m];
          if (words[m].first) begin
            out_id_q[m] <= words[m].data[7:0];
            out_len_q[m] <= words[m].data[23:16];
            out_index_q[m] <= 8'd1;
          end else begin
            out_index_q[m] <= out_index_q[m] + 8'd1;
          end
        end
      end
      if (words[MacPreempt].valid && words[MacPreempt].last && !words[MacPreempt].error) begin
        delivered_q <= 1'b1;
        last_id_q   <= words[MacPreempt].first ? words[MacPreempt].data[7:0] : out_id_q[MacPreempt];
      end
    end
  end

  // Each frame delivered without error is one source frame whole, each at
  // most once and in increasing id
  preempt_frame_whole_a :
  assert property (@(posedge clk_i) !rst_n || frame_ok[MacPreempt]);
  preempt_once_in_order_a :
  assert property (@(posedge clk_i) !rst_n || order_ok);
  preempt_first_opens_a :
  assert property (@(posedge clk_i)
      !rst_n || !words[MacPreempt].valid || words[MacPreempt].first == !out_open_q[MacPreempt]);
  express_frame_whole_a :
  assert property (@(posedge clk_i) !rst_n || frame_ok[MacExpress]);

  // Reachability of the interesting cases
  logic [1:0] good_frames_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      good_frames_q <= '0;
    end else if (evt.assembly_ok && good_frames_q != 2'd3) begin
      good_frames_q <= good_frames_q + 2'd1;
    end
  end

  // Latest frame with an express frame sent between two of its fragments
  logic       split_seen_q;
  logic [7:0] split_id_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      split_seen_q <= 1'b0;
      split_id_q   <= '0;
    end else if (phase_q == PhGap && !hold_gap_i && express_i && open_q) begin
      split_seen_q <= 1'b1;
      split_id_q   <= id_q;
    end
  end

  // Multi-fragment frames delivered good
  logic       good_end;
  logic [7:0] good_id;
  logic [7:0] good_len;
  logic       good_multi;
  logic [1:0] multi_frames_q;

  assign good_end = words[MacPreempt].valid && words[MacPreempt].last && !words[MacPreempt].error;
  assign good_id = words[MacPreempt].first ? words[MacPreempt].data[7:0] : out_id_q[MacPreempt];
  assign good_len = words[MacPreempt].first ? words[MacPreempt].data[23:16] : out_len_q[MacPreempt];
  assign good_multi = good_end && good_len >= 8'(2 * FragBytes);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      multi_frames_q <= '0;
    end else if (good_multi && multi_frames_q != 2'd3) begin
      multi_frames_q <= multi_frames_q + 2'd1;
    end
  end

  reassembled_c :
  cover property (@(posedge clk_i) rst_n && evt.assembly_ok);
  two_reassembled_c :
  cover property (@(posedge clk_i) rst_n && evt.assembly_ok && good_frames_q == 2'd1);
  // The antecedent of a join of two frames: the second multi-fragment frame
  // comes out whole although an express frame split it
  second_split_frame_c :
  cover property (@(posedge clk_i) rst_n && good_multi && multi_frames_q == 2'd1 &&
      split_seen_q && good_id == split_id_q);
  if (!CleanLink) begin : g_lossy
    assembly_error_c :
    cover property (@(posedge clk_i) rst_n && evt.assembly_error && good_frames_q != 2'd0);
  end

  logic unused_outputs;

  assign unused_outputs = ^{taps, verify_req, verify_rsp, evt};

endmodule
