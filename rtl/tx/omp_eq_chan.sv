// Egress queue read channel for one MAC
//
// A start loads the head descriptor of a class, and from then on we ask for
// the frame's lines on the buffer's odd-cycle read slot and keep up to
// PrefetchLines of them. Words leave one per take. A cut-through frame that is
// still being written is read only as far as its full lines, and its end is
// learnt from the close of the writer.
module omp_eq_chan
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter type desc_t = logic,
    parameter type rel_t = logic,
    parameter int unsigned PrefetchLines = 3,
    parameter int unsigned StartLines = 2,
    localparam int unsigned LineWidth = $clog2(CFG.egress_lines),
    localparam int unsigned FrameLinesWidth = LenWidth - 2
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic          [        TcWidth-1:0] start_cls_i,
    input  desc_t                               start_desc_i,
    input  logic          [      LineWidth-1:0] start_first_i,
    input  logic          [      LineWidth-1:0] start_last_i,
    input  logic                                close_i,
    input  logic          [        TcWidth-1:0] close_cls_i,
    input  desc_t                               close_desc_i,
    input  logic          [FrameLinesWidth-1:0] open_lines_i,
    output logic                                want_o,
    output logic          [      LineWidth-1:0] addr_o,
    input  logic                                grant_i,
    input  logic          [               63:0] rdata_i,
    output omp_chan_t                           chan_o,
    input  omp_chan_ctl_t                       ctl_i,
    output logic                                active_o,
    output logic          [        TcWidth-1:0] cls_o,
    output logic                                finish_o,
    output logic                                free_o,
    output rel_t                                release_o,
    output logic                                flush_open_o,
    output logic                                ct_error_o
);

  localparam int unsigned WordIdxWidth = LenWidth - 2;
  localparam int unsigned CountWidth = $clog2(PrefetchLines + 1);

  logic active_q;
  logic [TcWidth-1:0] cls_q;
  desc_t desc_q, desc_d;
  logic [LineWidth-1:0] first_q, last_q;
  logic [LineWidth-1:0] rd_line_q;
  logic [FrameLinesWidth-1:0] rd_count_q;
  logic [WordIdxWidth-1:0] word_q;
  logic half_q;
  logic inflight_q;
  logic [LenWidth-1:0] start_len_q;

  // Prefetch FIFO
  logic [63:0] line_out;
  logic line_valid, line_pop, fifo_clear, fifo_ready;
  logic [CountWidth-1:0] fill;

  omp_fifo #(
      .Width(64),
      .Depth(PrefetchLines),
      .RegisteredOut(1'b1)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (fifo_clear),
      .in_valid_i (inflight_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (rdata_i),
      .out_valid_o(line_valid),
      .out_ready_i(line_pop),
      .out_data_o (line_out),
      .count_o    (fill)
  );

  // Word on offer
  logic is_last, take, flush, close_hit, complete_now;
  logic [WordIdxWidth-1:0] final_last_word;

  assign is_last = desc_q.complete && (word_q == desc_q.last_word);

  always_comb begin
    chan_o       = '0;
    chan_o.valid = active_q && line_valid;
    chan_o.data  = half_q ? line_out[63:32] : line_out[31:0];
    chan_o.first = word_q == '0;
    chan_o.last  = is_last;
    chan_o.bytes = 3'd4;
    if (is_last && desc_q.len[1:0] != 2'd0) begin
      chan_o.bytes = {1'b0, desc_q.len[1:0]};
    end
    chan_o.error = is_last && desc_q.error;
    chan_o.tc    = cls_q;
    chan_o.len   = start_len_q;
  end

  assign take = ctl_i.take && chan_o.valid;
  assign flush = ctl_i.flush && active_q;
  assign finish_o = (take && is_last) || flush;
  assign free_o = !active_q || finish_o;
  assign active_o = active_q;
  assign cls_o = cls_q;
  assign line_pop = take && (half_q || is_last);
  assign fifo_clear = flush || start_i;

  // The writer's close completes our frame if it is still open
  assign close_hit = close_i && active_q && !desc_q.complete;
  assign complete_now = desc_q.complete || close_hit;
  assign final_last_word = close_hit ? close_desc_i.last_word : desc_q.last_word;

  // Line requests. While the frame is open we stay one full line behind the
  // writer, because a frame cut for its length may end in the newest line and
  // the word on offer must not turn into a last word under the MAC merge.
  logic more_lines;

  assign more_lines = desc_q.complete ? (rd_count_q <= (desc_q.last_word >> 1))
                                      : (rd_count_q + 1'b1 < open_lines_i);
  // Until its MAC takes the first word a channel holds only StartLines, so
  // that an express frame that waits for a preemptable piece takes few read
  // slots from the piece on the wire
  logic [CountWidth-1:0] fill_limit;

  assign fill_limit = (word_q == '0) ? CountWidth'(StartLines) : CountWidth'(PrefetchLines);
  assign want_o = active_q && more_lines && (fill < fill_limit);
  assign addr_o = rd_line_q;

  always_comb begin
    desc_d = desc_q;
    if (start_i) begin
      desc_d = start_desc_i;
      if (close_i && close_cls_i == start_cls_i && !start_desc_i.complete) begin
        desc_d = close_desc_i;
      end
    end else if (close_hit) begin
      desc_d = close_desc_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      cls_q       <= '0;
      desc_q      <= '0;
      first_q     <= '0;
      last_q      <= '0;
      rd_line_q   <= '0;
      rd_count_q  <= '0;
      word_q      <= '0;
      half_q      <= 1'b0;
      inflight_q  <= 1'b0;
      start_len_q <= '0;
    end else begin
      desc_q     <= desc_d;
      inflight_q <= grant_i && !flush && !start_i;
      if (start_i) begin
        active_q    <= 1'b1;
        cls_q       <= start_cls_i;
        first_q     <= start_first_i;
        last_q      <= start_last_i;
        rd_line_q   <= start_desc_i.start;
        rd_count_q  <= '0;
        word_q      <= '0;
        half_q      <= 1'b0;
        start_len_q <= desc_d.len;
      end else begin
        if (finish_o) begin
          active_q <= 1'b0;
        end
        if (grant_i) begin
          rd_line_q  <= (rd_line_q == last_q) ? first_q : rd_line_q + 1'b1;
          rd_count_q <= rd_count_q + 1'b1;
        end
        if (take) begin
          word_q <= word_q + 1'b1;
          half_q <= !half_q;
        end
      end
    end
  end

  // Space goes back once the frame is read out, or flushed and fully written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_o    <= '0;
      flush_open_o <= 1'b0;
      ct_error_o   <= 1'b0;
    end else begin
      release_o.valid <= (take && is_last) || (flush && complete_now);
      release_o.cls   <= cls_q;
      release_o.lines <= (final_last_word >> 1) + 1'b1;
      flush_open_o    <= flush && !complete_now;
      ct_error_o      <= take && is_last && desc_q.error && !desc_q.sdu_cut;
    end
  end

`ifndef SYNTHESIS
  take_only_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.take |-> chan_o.valid);
  start_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> free_o);
  word_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_o.valid && !ctl_i.take && !ctl_i.flush && !start_i |=> chan_o.valid && $stable(
      chan_o
  ));
  grant_only_wanted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> want_o);
  prefetch_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> fifo_ready || fifo_clear);
  read_within_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_o.valid && desc_q.complete |-> word_q <= desc_q.last_word);
  read_in_partition_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && first_q <= last_q |-> rd_line_q >= first_q && rd_line_q <= last_q);
`endif

endmodule
