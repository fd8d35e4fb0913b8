// Lookahead and cut rules of the preemptable MAC
//
// Words of the preemptable channel wait in a lookahead, which carries a
// fragment on the wire over the read slots that a waiting express frame takes.
// Preemptable frames are stored whole, so the length comes with the first word,
// and with the budget of the fragment it gives the legal and the budget cut at
// the boundary ahead of the next word and the one after it.
module omp_mm_frag
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    localparam int unsigned ByteCountWidth = LenWidth + 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  omp_speed_e                         speed_i,
    input  logic          [               1:0] add_frag_size_i,
    input  omp_chan_t                          chan_i,
    output omp_chan_ctl_t                      chan_ctl_o,
    input  logic                               start_i,
    input  logic                               resume_i,
    input  logic          [              15:0] budget_i,
    input  logic                               drop_i,
    input  logic                               pop_i,
    input  logic          [ByteCountWidth-1:0] sent_i,
    input  logic          [ByteCountWidth-1:0] frag_bytes_i,
    output logic                               word_valid_o,
    output logic          [              31:0] word_data_o,
    output logic          [               2:0] word_bytes_o,
    output logic                               word_last_o,
    output logic                               word_error_o,
    output logic                               start_ready_o,
    output logic                               legal_o,
    output logic                               budget_cut_o,
    output logic          [      LenWidth-1:0] remaining_o
);

  localparam int unsigned Lookahead = 16;
  localparam int unsigned StartWords = 4;
  localparam int unsigned LookCountWidth = $clog2(Lookahead + 1);
  localparam int unsigned LimitWidth = 18;
  localparam logic [ByteCountWidth-1:0] WordBytes = 4;
  localparam logic [LimitWidth-1:0] NextBoundaryWire = 16;
  localparam logic [LimitWidth-1:0] FragmentOverhead = 12;

  typedef struct packed {
    logic [31:0] data;
    logic [2:0]  bytes;
    logic        last;
    logic        error;
  } look_word_t;

  logic                            open_q;
  logic       [ByteCountWidth-1:0] pushed_q;
  logic                            last_in_q;
  logic                            len_known_q;
  logic       [ByteCountWidth-1:0] len_pad_q;
  logic       [ByteCountWidth-1:0] last_cut_q;
  logic       [ByteCountWidth-1:0] next_cut_q;
  logic                            next_cut_ok_q;
  logic       [    LimitWidth-1:0] whole_wire_q;
  logic                            budget_none_q;
  logic       [    LimitWidth-1:0] limit_q;
  logic       [    LimitWidth-1:0] next_limit_q;
  logic                            next_valid_q;
  logic                            whole_fits_q;
  logic       [      LenWidth-1:0] remaining_q;

  // Lookahead
  look_word_t                      look_in;
  look_word_t                      look_out;
  logic                            push;
  logic                            look_ready;
  logic       [LookCountWidth-1:0] count;
  logic                            flush;

  assign look_in = '{
          data: chan_i.data,
          bytes: chan_i.bytes,
          last: chan_i.last,
          error: chan_i.error
      };
  assign push = chan_i.valid && open_q && look_ready && !drop_i;
  assign flush = drop_i && open_q;

  omp_fifo #(
      .Width($bits(look_word_t)),
      .Depth(Lookahead),
      .RegisteredOut(1'b1)
  ) u_lookahead (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (drop_i),
      .in_valid_i (push),
      .in_ready_o (look_ready),
      .in_data_i  (look_in),
      .out_valid_o(word_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (look_out),
      .count_o    (count)
  );

  assign word_data_o  = look_out.data;
  assign word_bytes_o = look_out.bytes;
  assign word_last_o  = look_out.last;
  assign word_error_o = look_out.error;

  // Class comes with the start command instead
  logic unused_meta;
  assign unused_meta = ^chan_i.tc;

  always_comb begin
    chan_ctl_o       = '0;
    chan_ctl_o.take  = push;
    chan_ctl_o.flush = flush;
  end

  // Frame length from the first word, kept across suspension
  logic [ByteCountWidth-1:0] first_len;
  logic [ByteCountWidth-1:0] first_len_pad;

  assign first_len = ByteCountWidth'(chan_i.len);
  assign first_len_pad = (first_len < ByteCountWidth'(CFG.min_frame_bytes)) ?
      ByteCountWidth'(CFG.min_frame_bytes) : first_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      pushed_q      <= '0;
      last_in_q     <= 1'b0;
      len_known_q   <= 1'b0;
      len_pad_q     <= '0;
      last_cut_q    <= '0;
      next_cut_q    <= '0;
      next_cut_ok_q <= 1'b0;
      whole_wire_q  <= '0;
    end else if (start_i) begin
      open_q      <= 1'b1;
      pushed_q    <= '0;
      last_in_q   <= 1'b0;
      len_known_q <= 1'b0;
    end else if (drop_i) begin
      open_q      <= 1'b0;
      pushed_q    <= '0;
      last_in_q   <= 1'b0;
      len_known_q <= 1'b0;
    end else if (push) begin
      pushed_q <= pushed_q + WordBytes;
      if (chan_i.first) begin
        len_known_q   <= 1'b1;
        len_pad_q     <= first_len_pad;
        last_cut_q    <= first_len_pad - ByteCountWidth'(CFG.min_frame_bytes);
        next_cut_q    <= first_len_pad - ByteCountWidth'(CFG.min_frame_bytes) - WordBytes;
        next_cut_ok_q <= first_len_pad >= ByteCountWidth'(CFG.min_frame_bytes) + WordBytes;
        whole_wire_q  <= LimitWidth'(first_len_pad) + FragmentOverhead;
      end
      if (chan_i.last) begin
        open_q    <= 1'b0;
        last_in_q <= 1'b1;
      end
    end
  end

  // Budget of the fragment as a limit on the frame offset. The whole-frame test
  // is registered, to keep it off the path to the encoder. It is a cycle late
  // after a start or resume, long before the first legal boundary.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_none_q <= 1'b1;
      limit_q       <= '0;
      next_limit_q  <= '0;
      next_valid_q  <= 1'b0;
      whole_fits_q  <= 1'b0;
    end else begin
      whole_fits_q <= len_known_q && whole_wire_q <= limit_q;
      if (start_i) begin
        budget_none_q <= budget_i == BudgetNone;
        limit_q       <= LimitWidth'(budget_i);
        next_limit_q  <= LimitWidth'(budget_i) - NextBoundaryWire;
        next_valid_q  <= budget_i >= 16'(NextBoundaryWire);
      end else if (resume_i) begin
        budget_none_q <= budget_i == BudgetNone;
        limit_q       <= LimitWidth'(budget_i) + LimitWidth'(sent_i);
        next_limit_q  <= LimitWidth'(budget_i) + LimitWidth'(sent_i) - NextBoundaryWire;
        next_valid_q  <= LimitWidth'(budget_i) + LimitWidth'(sent_i) >= NextBoundaryWire;
      end
    end
  end

  // 60 bytes left behind the boundary ahead, and behind the one after it
  logic [ByteCountWidth-1:0] min_frag;
  logic [ByteCountWidth-1:0] min_frag_before;
  logic                      rem_ok_now;
  logic                      rem_ok_next;
  logic                      legal_next;
  logic                      next_fits;

  assign min_frag = ByteCountWidth'(CFG.frag_step_bytes * (32'(add_frag_size_i) + 1) - 4);
  assign min_frag_before = min_frag - WordBytes;
  assign rem_ok_now = len_known_q && sent_i <= last_cut_q;
  assign rem_ok_next = len_known_q && next_cut_ok_q && sent_i <= next_cut_q;
  assign legal_o = frag_bytes_i >= min_frag && rem_ok_now;
  assign legal_next = frag_bytes_i >= min_frag_before && rem_ok_next;
  assign next_fits = next_valid_q && LimitWidth'(sent_i) <= next_limit_q;
  assign budget_cut_o = !budget_none_q && !whole_fits_q && !(legal_next && next_fits);

  // At 10 Gb/s a new frame waits for four words, so that the lookahead has
  // some words in hand by the time the data phase starts
  logic [LookCountWidth-1:0] start_words;

  assign start_words   = (speed_i == Speed10G) ? LookCountWidth'(StartWords) : LookCountWidth'(1);
  assign start_ready_o = count >= start_words || (last_in_q && word_valid_o);

  // Bytes left, all ones until the length is known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '1;
    end else if (len_known_q && len_pad_q >= sent_i) begin
      remaining_q <= LenWidth'(len_pad_q - sent_i);
    end else begin
      remaining_q <= '1;
    end
  end

  assign remaining_o = remaining_q;

`ifndef SYNTHESIS
  take_on_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chan_ctl_o.take |-> chan_i.valid);
  flush_mid_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chan_ctl_o.flush |-> open_q);
  take_or_flush_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(chan_ctl_o.take && chan_ctl_o.flush));
  pop_on_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> word_valid_o);
  empty_at_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !word_valid_o && !open_q);
  first_word_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> chan_i.first == (pushed_q == '0));
  // Preemptable frames are stored whole, so the length on the first word is
  // exact
  logic [ByteCountWidth-1:0] chk_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_len_q <= '0;
    end else if (push && chan_i.first) begin
      chk_len_q <= first_len;
    end
  end

  length_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && chan_i.last |->
          pushed_q + ByteCountWidth'(chan_i.bytes) == (chan_i.first ? first_len : chk_len_q));
  legal_really_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      legal_o |-> frag_bytes_i >= min_frag && frag_bytes_i[1:0] == 2'b00 &&
          len_pad_q - sent_i >= ByteCountWidth'(CFG.min_frame_bytes));
  one_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_in_q |-> !open_q);
`endif

endmodule
