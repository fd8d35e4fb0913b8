// Message stream of a frame builder: whole frames, one at a time
//
// We follow the stream word by word from the fabric's side. A frame opens
// with its first word and closes with its last, in between valid must not
// drop, and a cycle without a word follows the last. A frame starts in the
// cycle after a request is taken for it and never otherwise, it carries the
// message taken, which we see in the messageType of word 3 and the
// sequenceId of word 11, and its words add up to its len field. A request
// that is held while ready stays high is taken within one frame of the
// builder's longest message, unless a source ahead of it is taken first.
module omp_ts_msg_check
  import omp_pkg::*;
  import omp_ts_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input omp_ts_msg_req_t [NumMsgSrc-1:0] req_i,
    input logic            [NumMsgSrc-1:0] ack_i,
    input omp_fab_tx_req_t                 msg_i,
    input omp_fab_tx_rsp_t                 rsp_i
);

  localparam int unsigned WordBytes = 4;
  localparam int unsigned MaxWords = (EthHeaderBytes + LenFollowUp + WordBytes - 1) / WordBytes;
  localparam int unsigned TakeBound = MaxWords + 1;
  localparam int unsigned CountWidth = $clog2(MaxWords + 2);
  localparam int unsigned WaitWidth = $clog2(TakeBound + 2);
  localparam int unsigned KindWord = 3;
  localparam int unsigned SeqWord = 11;

  function automatic logic [LenWidth-1:0] frame_length(input omp_ts_msg_e kind);
    case (kind)
      MsgSync:     return LenWidth'(EthHeaderBytes + LenSync);
      MsgFollowUp: return LenWidth'(EthHeaderBytes + LenFollowUp);
      default:     return LenWidth'(EthHeaderBytes + LenPdelay);
    endcase
  endfunction

  // Message taken for the next frame
  logic              taken;
  omp_ts_msg_e       kind;
  logic       [15:0] seq_id;

  always_comb begin
    taken  = |ack_i;
    kind   = MsgSync;
    seq_id = '0;
    for (int unsigned s = 0; s < NumMsgSrc; s++) begin
      if (ack_i[s]) begin
        kind   = req_i[s].kind;
        seq_id = req_i[s].seq_id;
      end
    end
  end

  // Frame state
  logic                  accept;
  logic                  open_q;
  logic                  ended_q;
  logic                  stalled_q;
  omp_fab_tx_req_t       held_q;
  logic                  taken_q;
  omp_ts_msg_e           kind_q;
  logic           [15:0] seq_id_q;
  logic [CountWidth-1:0] words_q;
  logic   [LenWidth-1:0] len_q;

  assign accept = msg_i.valid && rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      ended_q   <= 1'b0;
      stalled_q <= 1'b0;
      held_q    <= '0;
      taken_q   <= 1'b0;
      kind_q    <= MsgSync;
      seq_id_q  <= '0;
      words_q   <= '0;
      len_q     <= '0;
    end else begin
      ended_q   <= accept && msg_i.last;
      stalled_q <= msg_i.valid && !rsp_i.ready;
      held_q    <= msg_i;
      taken_q   <= taken;
      if (taken) begin
        kind_q   <= kind;
        seq_id_q <= seq_id;
      end
      if (accept) begin
        open_q  <= !msg_i.last;
        words_q <= msg_i.first ? CountWidth'(1) : words_q + 1'b1;
        if (msg_i.first) begin
          len_q <= msg_i.len;
        end
      end
    end
  end

  // Word checks
  logic [CountWidth-1:0] index;
  logic [LenWidth-1:0]   frame_len;
  logic [LenWidth-1:0]   frame_bytes;
  logic                  word_placed;
  logic                  valid_kept;
  logic                  gap_kept;
  logic                  word_held;
  logic                  first_after_take;
  logic                  first_from_take;
  logic                  content_matches;
  logic                  length_matches;

  assign index = msg_i.first ? '0 : words_q;
  assign frame_len = msg_i.first ? msg_i.len : len_q;
  assign frame_bytes = LenWidth'(index) * LenWidth'(WordBytes) + LenWidth'(msg_i.bytes);

  assign word_placed = !msg_i.valid || (msg_i.first ? !open_q && msg_i.len_valid
      && msg_i.len == frame_length(kind_q) : open_q);
  assign valid_kept = !open_q || msg_i.valid;
  assign gap_kept = !ended_q || !msg_i.valid;
  assign word_held = !stalled_q || msg_i == held_q;
  assign first_after_take = !taken_q || (msg_i.valid && msg_i.first);
  assign first_from_take = !(msg_i.valid && msg_i.first) || taken_q || stalled_q;
  assign content_matches = !msg_i.valid
      || (index == CountWidth'(KindWord) ? msg_i.data[23:16] == {MajorSdoId, kind_q} : 1'b1)
      && (index == CountWidth'(SeqWord) ? msg_i.data[15:0] == {seq_id_q[7:0], seq_id_q[15:8]} : 1'b1);
  assign length_matches = !msg_i.valid || (msg_i.last ? frame_bytes == frame_len
      && msg_i.bytes >= 3'd1 && msg_i.bytes <= 3'(WordBytes)
      : LenWidth'(index + 1'b1) * LenWidth'(WordBytes) < frame_len);

  // Requests taken only when valid, one at a time and between frames
  logic [NumMsgSrc-1:0] requested;
  logic                 took_valid;
  logic                 took_one;
  logic                 took_between;

  for (genvar s = 0; s < NumMsgSrc; s++) begin : g_requested
    assign requested[s] = req_i[s].valid;
  end

  assign took_valid = (ack_i & ~requested) == '0;
  assign took_one = (ack_i & (ack_i - 1'b1)) == '0;
  assign took_between = !taken || (!msg_i.valid && !open_q);

  // Wait of a held request while ready stays high, restarted when a source
  // ahead of it is taken
  logic [NumMsgSrc-1:0]                wait_over;
  logic [NumMsgSrc-1:0][WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumMsgSrc; s++) begin
        if (!req_i[s].valid || ack_i[s] || !rsp_i.ready || (ack_i & NumMsgSrc'((1 << s) - 1)) != '0) begin
          wait_q[s] <= '0;
        end else if (!(&wait_q[s])) begin
          wait_q[s] <= wait_q[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumMsgSrc; s++) begin
      wait_over[s] = req_i[s].valid && !ack_i[s] && (ack_i & NumMsgSrc'((1 << s) - 1)) == '0
          && wait_q[s] >= WaitWidth'(TakeBound);
    end
  end

`ifdef FORMAL
  word_placed_a :
  assert property (@(posedge clk_i) !rst_ni || word_placed);
  valid_kept_a :
  assert property (@(posedge clk_i) !rst_ni || valid_kept);
  gap_kept_a :
  assert property (@(posedge clk_i) !rst_ni || gap_kept);
  word_held_a :
  assert property (@(posedge clk_i) !rst_ni || word_held);
  first_after_take_a :
  assert property (@(posedge clk_i) !rst_ni || first_after_take);
  first_from_take_a :
  assert property (@(posedge clk_i) !rst_ni || first_from_take);
  content_matches_a :
  assert property (@(posedge clk_i) !rst_ni || content_matches);
  length_matches_a :
  assert property (@(posedge clk_i) !rst_ni || length_matches);
  took_valid_a :
  assert property (@(posedge clk_i) !rst_ni || (took_valid && took_one && took_between));
  taken_in_time_a :
  assert property (@(posedge clk_i) !rst_ni || wait_over == '0);
`else
  // verilog_format: off
  word_placed_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) word_placed)
  else $error("first word inside a frame, or a word outside one");
  valid_kept_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) valid_kept)
  else $error("valid dropped inside a frame");
  gap_kept_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) gap_kept)
  else $error("word offered in the cycle after the last word of a frame");
  word_held_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) word_held)
  else $error("word changed while ready was low");
  first_after_take_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) first_after_take)
  else $error("no first word in the cycle after a request was taken");
  first_from_take_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) first_from_take)
  else $error("frame started without a request taken for it");
  content_matches_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) content_matches)
  else $error("frame word %0d does not belong to the message taken", index);
  length_matches_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) length_matches)
  else $error("frame of %0d bytes for len %0d", frame_bytes, frame_len);
  took_valid_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) took_valid && took_one && took_between)
  else $error("request taken while absent, inside a frame, or two at once");
  taken_in_time_a :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) wait_over == '0)
  else $error("request held for %0d cycles", TakeBound);
  // verilog_format: on
`endif

endmodule
