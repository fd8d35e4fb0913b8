// Egress queue write side: staging, admission and line assembly
//
// Fabric words pass through a small staging FIFO, so ready depends only on its
// fill level. A first word waits one cycle at the FIFO head while we compare
// the frame's line need with its class's free lines, then the frame is packed
// two words to a line or discarded word by word. Finished lines, and the
// descriptor writes that go with a frame's first and last line, queue for the
// buffer's even-cycle write slot.
module omp_eq_write
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter type fab_req_t = omp_fab_tx_req_t,
    parameter type op_t = logic,
    localparam int unsigned LineWidth = $clog2(CFG.egress_lines),
    localparam int unsigned FillWidth = LineWidth + 1,
    localparam int unsigned FrameLinesWidth = LenWidth - 2
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic        [     NumClasses-1:0][ LenWidth-1:0] max_sdu_i,
    input  logic        [     NumClasses-1:0]                ct_enable_i,
    input  logic                                             run_i,
    input  fab_req_t                                         fab_req_i,
    input  logic                                             len_carry_i,
    output logic                                             ready_o,
    input  logic        [     NumClasses-1:0][FillWidth-1:0] free_lines_i,
    input  logic        [     NumClasses-1:0]                desc_avail_i,
    input  logic        [     NumClasses-1:0][LineWidth-1:0] tail_i,
    input  logic        [     NumClasses-1:0][LineWidth-1:0] line_first_i,
    input  logic        [     NumClasses-1:0][LineWidth-1:0] line_last_i,
    output logic                                             admit_o,
    output logic                                             alloc_line_o,
    output logic        [      LineWidth-1:0]                alloc_addr_o,
    output logic                                             rewind_o,
    output logic        [FrameLinesWidth-1:0]                rewind_lines_o,
    output logic                                             tail_we_o,
    output logic        [      LineWidth-1:0]                tail_o,
    output logic        [        TcWidth-1:0]                frame_cls_o,
    output logic                                             error_drop_o,
    output op_t                                              op_o,
    output logic                                             op_valid_o,
    input  logic                                             op_pop_i,
    output omp_eq_evt_t                                      evt_o
);

  localparam int unsigned StageDepth = 4;
  localparam int unsigned OpDepth = 4;
  localparam int unsigned WordIdxWidth = LenWidth - 2;
  localparam int unsigned ByteCountWidth = LenWidth + 1;
  localparam logic [LenWidth-1:0] MacSduBytes = LenWidth'(CFG.max_frame_bytes - FcsBytes);

  // Staging entry, with the admission numbers worked out on the way in
  typedef struct packed {
    logic [31:0]          data;
    logic [2:0]           word_bytes;
    logic                 first;
    logic                 last;
    logic                 error;
    logic [TcWidth-1:0]   tc;
    logic                 cut_through;
    logic                 len_over;
    logic [LenWidth-1:0]  limit;
    logic [FillWidth-1:0] need;
  } stage_t;

  typedef enum logic [1:0] {
    StIdle,
    StStore,
    StSkip
  } state_e;

  // Staging FIFO input
  stage_t stage_in, head;
  logic stage_push, stage_ready, head_valid, head_pop;
  logic [$clog2(StageDepth+1)-1:0] stage_count;
  logic [FrameLinesWidth-1:0] limit_lines;
  logic [LenWidth-1:0] frame_limit;
  logic [LenWidth-1:0] class_sdu;

  // The line need is worked out here from the register values, because the
  // registered per-class copies are not valid yet in the first cycle after
  // reset, when the fabric may already offer a word. A Q_MAX_SDU of 0 takes
  // the MAC's largest SDU.
  assign class_sdu = (max_sdu_i[fab_req_i.tc] == '0) ? MacSduBytes : max_sdu_i[fab_req_i.tc];
  assign frame_limit = fab_req_i.len_valid ? fab_req_i.len : class_sdu;
  assign limit_lines = FrameLinesWidth'(frame_limit[LenWidth-1:3])
      + FrameLinesWidth'(frame_limit[2:0] != '0);

  always_comb begin
    stage_in             = '0;
    stage_in.data        = fab_req_i.data;
    stage_in.word_bytes  = fab_req_i.last ? fab_req_i.bytes : 3'd4;
    stage_in.first       = fab_req_i.first;
    stage_in.last        = fab_req_i.last;
    stage_in.error       = fab_req_i.error;
    stage_in.tc          = fab_req_i.tc;
    stage_in.cut_through = fab_req_i.ct_eligible && ct_enable_i[fab_req_i.tc];
    stage_in.len_over    = fab_req_i.len_valid && (len_carry_i || fab_req_i.len > class_sdu);
    stage_in.limit       = frame_limit;
    stage_in.need        = FillWidth'(limit_lines);
  end

  // Ready is low in reset, and otherwise follows the staging fill level only
  assign ready_o = rst_ni && stage_ready;
  assign stage_push = fab_req_i.valid && ready_o;

  // Sequence generation is done upstream
  logic unused_seq_gen;
  assign unused_seq_gen = ^{fab_req_i.seq_gen_valid, fab_req_i.seq_gen_idx};

  omp_fifo #(
      .Width($bits(stage_t)),
      .Depth(StageDepth),
      .RegisteredOut(1'b1)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (stage_push),
      .in_ready_o (stage_ready),
      .in_data_i  (stage_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (stage_count)
  );

  // Frame state
  state_e state_q, state_d;
  logic fresh_q, fresh_d;
  logic admit_q, admit_d;
  logic over_q, over_d;
  logic [TcWidth-1:0] cls_q, cls_d;
  logic ct_q, ct_d;
  logic [LenWidth-1:0] limit_q, limit_d;
  logic [ByteCountWidth-1:0] rem_q, rem_d;
  logic [LenWidth-1:0] bytes_q, bytes_d;
  logic [WordIdxWidth-1:0] words_q, words_d;
  logic [FrameLinesWidth-1:0] lines_q, lines_d;
  logic half_q, half_d;
  logic [31:0] line_lo_q, line_lo_d;
  logic [LineWidth-1:0] line_q, line_d, line_next;
  logic [LineWidth-1:0] start_q, start_d;
  logic [LineWidth-1:0] frame_first_q, frame_first_d;
  logic [LineWidth-1:0] frame_last_q, frame_last_d;

  // Line queue
  op_t op_in;
  logic op_push, op_ready;
  logic [$clog2(OpDepth+1)-1:0] op_count;

  omp_fifo #(
      .Width($bits(op_t)),
      .Depth(OpDepth)
  ) u_ops (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (!run_i),
      .in_valid_i (op_push),
      .in_ready_o (op_ready),
      .in_data_i  (op_in),
      .out_valid_o(op_valid_o),
      .out_ready_i(op_pop_i),
      .out_data_o (op_o),
      .count_o    (op_count)
  );

  // Word processing
  logic fits;
  logic admit_now;
  logic first_over;
  logic word_over;
  logic word_new_line;
  logic [LenWidth-1:0] word_len;
  logic [TcWidth-1:0] evt_cls;
  logic evt_sdu, evt_room, evt_error;

  assign fits = (head.need <= free_lines_i[head.tc]) && desc_avail_i[head.tc];
  assign admit_now = run_i && !head.len_over && fits;
  assign first_over = ByteCountWidth'(head.word_bytes) > ByteCountWidth'(head.limit);
  assign word_over = ByteCountWidth'(head.word_bytes) > rem_q;
  assign word_len = bytes_q + LenWidth'(head.word_bytes);
  assign line_next = (line_q == frame_last_q) ? frame_first_q : line_q + 1'b1;
  assign frame_cls_o = (state_q == StIdle) ? head.tc : cls_q;
  assign error_drop_o = evt_error;
  assign alloc_addr_o = (state_q == StIdle) ? tail_i[head.tc] : line_q;

  always_comb begin
    state_d                = state_q;
    fresh_d                = fresh_q;
    admit_d                = admit_q;
    over_d                 = over_q;
    cls_d                  = cls_q;
    ct_d                   = ct_q;
    limit_d                = limit_q;
    rem_d                  = rem_q;
    bytes_d                = bytes_q;
    words_d                = words_q;
    lines_d                = lines_q;
    half_d                 = half_q;
    line_lo_d              = line_lo_q;
    line_d                 = line_q;
    start_d                = start_q;
    frame_first_d          = frame_first_q;
    frame_last_d           = frame_last_q;
    head_pop               = 1'b0;
    op_push                = 1'b0;
    op_in                  = '0;
    admit_o                = 1'b0;
    alloc_line_o           = 1'b0;
    rewind_o               = 1'b0;
    rewind_lines_o         = lines_q;
    tail_we_o              = 1'b0;
    tail_o                 = line_next;
    evt_cls                = cls_q;
    evt_sdu                = 1'b0;
    evt_room               = 1'b0;
    evt_error              = 1'b0;
    word_new_line          = 1'b0;

    op_in.cls              = cls_q;
    op_in.line             = line_q;
    op_in.desc.start       = start_q;
    op_in.desc.len         = limit_q;
    op_in.desc.last_word   = '1;
    op_in.desc.cut_through = ct_q;

    case (state_q)
      StIdle: begin
        if (head_valid && !head.first) begin
          // Stray word outside a frame
          head_pop = 1'b1;
        end else if (head_valid) begin
          fresh_d       = 1'b1;
          admit_d       = admit_now;
          over_d        = head.len_over;
          cls_d         = head.tc;
          ct_d          = head.cut_through;
          limit_d       = head.limit;
          rem_d         = ByteCountWidth'(head.limit);
          bytes_d       = '0;
          words_d       = '0;
          lines_d       = '0;
          half_d        = 1'b0;
          line_d        = tail_i[head.tc];
          start_d       = tail_i[head.tc];
          frame_first_d = line_first_i[head.tc];
          frame_last_d  = line_last_i[head.tc];
          state_d       = StStore;
          // The first word of an admitted frame goes into its line at once, so
          // that the admission check costs no cycle. Drops and frames of one
          // word take the path through StStore.
          if (admit_now && !head.last && !first_over) begin
            head_pop     = 1'b1;
            fresh_d      = 1'b0;
            admit_o      = 1'b1;
            alloc_line_o = 1'b1;
            words_d      = WordIdxWidth'(1);
            bytes_d      = LenWidth'(head.word_bytes);
            rem_d        = ByteCountWidth'(head.limit) - ByteCountWidth'(head.word_bytes);
            lines_d      = FrameLinesWidth'(1);
            half_d       = 1'b1;
            line_lo_d    = head.data;
          end
        end
      end

      StStore: begin
        if (fresh_q && (!admit_q || !run_i)) begin
          head_pop = 1'b1;
          fresh_d  = 1'b0;
          evt_sdu  = run_i && over_q;
          evt_room = !(run_i && over_q);
          state_d  = head.last ? StIdle : StSkip;
        end else if (!run_i) begin
          // Queues were stopped under the frame
          evt_room = 1'b1;
          state_d  = StSkip;
        end else if (!head_valid) begin
          state_d = StStore;
        end else if (fresh_q && word_over) begin
          // Longer than its limit already at the first word
          head_pop = 1'b1;
          fresh_d  = 1'b0;
          evt_sdu  = 1'b1;
          state_d  = head.last ? StIdle : StSkip;
        end else if (word_over) begin
          head_pop = op_ready;
          if (op_ready) begin
            evt_sdu = 1'b1;
            state_d = head.last ? StIdle : StSkip;
            if (ct_q) begin
              // Cut-through: close the frame on the words so far, flagged
              op_push              = 1'b1;
              op_in.line_we        = half_q;
              op_in.data           = {32'd0, line_lo_q};
              op_in.first          = half_q && (lines_q == FrameLinesWidth'(1'b1));
              op_in.last           = 1'b1;
              op_in.desc.len       = bytes_q;
              op_in.desc.last_word = words_q - 1'b1;
              op_in.desc.complete  = 1'b1;
              op_in.desc.error     = 1'b1;
              op_in.desc.sdu_cut   = 1'b1;
              tail_we_o            = 1'b1;
              tail_o               = half_q ? line_next : line_q;
            end else begin
              rewind_o = 1'b1;
            end
          end
        end else if (head.last && head.error && !ct_q) begin
          // Store-and-forward frame with an error: give its space back
          head_pop  = 1'b1;
          fresh_d   = 1'b0;
          evt_error = 1'b1;
          rewind_o  = !fresh_q;
          state_d   = StIdle;
        end else begin
          word_new_line = !half_q;
          head_pop = (half_q || head.last) ? op_ready : 1'b1;
          if (head_pop) begin
            fresh_d      = 1'b0;
            admit_o      = fresh_q;
            alloc_line_o = word_new_line;
            words_d      = words_q + 1'b1;
            bytes_d      = word_len;
            rem_d        = rem_q - ByteCountWidth'(3'd4);
            lines_d      = lines_q + FrameLinesWidth'(word_new_line);
            half_d       = !half_q;
            line_lo_d    = head.data;
            if (half_q || head.last) begin
              op_push       = 1'b1;
              op_in.line_we = 1'b1;
              op_in.data    = half_q ? {head.data, line_lo_q} : {32'd0, head.data};
              op_in.first   = half_q ? (lines_q == FrameLinesWidth'(1'b1)) : (lines_q == '0);
              op_in.last    = head.last;
              line_d        = line_next;
              half_d        = 1'b0;
            end
            if (head.last) begin
              op_in.desc.len       = word_len;
              op_in.desc.last_word = words_q;
              op_in.desc.complete  = 1'b1;
              op_in.desc.error     = head.error;
              tail_we_o            = 1'b1;
              state_d              = StIdle;
            end
          end
        end
      end

      StSkip: begin
        if (head_valid) begin
          head_pop = 1'b1;
          if (head.last) begin
            state_d = StIdle;
          end
        end
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      fresh_q <= 1'b0;
      admit_q <= 1'b0;
      over_q  <= 1'b0;
      cls_q   <= '0;
      ct_q    <= 1'b0;
      limit_q <= '0;
      rem_q   <= '0;
      bytes_q <= '0;
      words_q <= '0;
      lines_q <= '0;
      half_q  <= 1'b0;
      line_q  <= '0;
      start_q <= '0;
      frame_first_q <= '0;
      frame_last_q  <= '0;
    end else begin
      state_q <= state_d;
      fresh_q <= fresh_d;
      admit_q <= admit_d;
      over_q  <= over_d;
      cls_q   <= cls_d;
      ct_q    <= ct_d;
      limit_q <= limit_d;
      rem_q   <= rem_d;
      bytes_q <= bytes_d;
      words_q <= words_d;
      lines_q <= lines_d;
      half_q  <= half_d;
      line_q  <= line_d;
      start_q <= start_d;
      frame_first_q <= frame_first_d;
      frame_last_q  <= frame_last_d;
    end
  end

  always_ff @(posedge clk_i) begin
    line_lo_q <= line_lo_d;
  end

  // Drop events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o                     <= '0;
      evt_o.drop_sdu[evt_cls]   <= evt_sdu;
      evt_o.drop_room[evt_cls]  <= evt_room;
      evt_o.drop_error[evt_cls] <= evt_error;
    end
  end

`ifndef SYNTHESIS
  fab_ready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !ready_o);
  stage_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_push |-> stage_ready);
  stage_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_ready == (stage_count != $bits(
      stage_count
  )'(StageDepth)));
  op_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_ready == (op_count != $bits(
      op_count
  )'(OpDepth)));
  op_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_push |-> op_ready);
  pop_only_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop |-> head_valid);
  lines_within_need_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StStore |-> (lines_q <= FrameLinesWidth'(limit_q[LenWidth-1:3]) + FrameLinesWidth'(limit_q[2:0] != '0)));
  frame_within_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StStore |-> (ByteCountWidth'(bytes_q) + rem_q == ByteCountWidth'(limit_q)));
  line_in_partition_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StStore && frame_first_q <= frame_last_q
      |-> line_q >= frame_first_q && line_q <= frame_last_q);
`endif

endmodule
