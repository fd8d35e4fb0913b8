// IEEE 802.1CB sequence generation on the transmit path
//
// A fabric frame that names a sequence generation function gets an R-tag
// after its source address, or after its C-tag. Both insertion points fall on
// a word boundary, so we send the tag's first four bytes as an extra word and
// then run the rest of the frame two bytes late through a realignment
// register. That costs the tag word and, when the last word holds more than
// two bytes, one more word at the end. Other frames go through the output
// register word for word.
module omp_frer_gen
  import omp_pkg::*;
#(
    parameter omp_cfg_t CFG = OmpDefaultCfg,
    parameter type fab_req_t = omp_fab_tx_req_t,
    parameter type fab_rsp_t = omp_fab_tx_rsp_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  fab_req_t     fab_req_i,
    output fab_rsp_t     fab_rsp_o,
    output fab_req_t     eq_req_o,
    output logic         eq_len_carry_o,
    input  fab_rsp_t     eq_rsp_i,
    input  omp_tbl_req_t tbl_req_i,
    output omp_tbl_rsp_t tbl_rsp_o
);

  localparam int unsigned NumFunctions = CFG.num_seq_gen;
  localparam int unsigned FuncWidth = (NumFunctions > 1) ? $clog2(NumFunctions) : 1;
  localparam int unsigned WordIdxWidth = 3;
  localparam int unsigned RtagBytes = 6;

  // Input word positions, bytes 4n to 4n+3 of the frame
  localparam logic [WordIdxWidth-1:0] WordType = 3'd3;
  localparam logic [WordIdxWidth-1:0] WordInner = 3'd4;
  localparam logic [WordIdxWidth-1:0] WordIdxMax = 3'd5;

  // Bytes 12 and 13 of a C-tagged frame (0x81, 0x00) as they sit in data[15:0]
  localparam logic [15:0] CtagWire = 16'h0081;

  // EtherType 0xF1C1 and the two reserved bytes, wire order
  localparam logic [31:0] RtagHead = 32'h0000_C1F1;

  // Frames of up to 16 bytes never get a tag, whatever their header says,
  // because the C-tag is only known after len has gone out with the first word
  localparam logic [LenWidth-1:0] MinTaggedLen = LenWidth'(17);
  localparam logic [2:0] HalfWordBytes = 3'd2;
  localparam logic [2:0] WordBytes = 3'd4;

  if (NumFunctions == 0 || NumFunctions > 2 ** SeqGenWidth) begin : g_bad_cfg
    $error("num_seq_gen must be 1 to %0d", 2 ** SeqGenWidth);
  end

  fab_req_t                    out_q;
  logic                        len_carry_q;
  logic     [WordIdxWidth-1:0] word_q;
  logic                        gen_q;
  logic     [   FuncWidth-1:0] func_q;
  logic                        ctag_q;
  logic                        shift_q;
  logic                        tag_tail_q;
  logic                        flush_q;
  logic     [            15:0] hold_q;
  logic     [            31:0] stash_data_q;
  logic     [             2:0] stash_bytes_q;
  logic                        stash_last_q;
  logic                        stash_error_q;
  logic     [             2:0] flush_bytes_q;
  logic                        flush_error_q;
  logic     [    SeqWidth-1:0] seq_q         [NumFunctions];

  logic                        advance;
  logic                        func_ok;
  logic     [WordIdxWidth-1:0] word;
  logic                        at_ctag;
  logic                        take;
  logic                        insert;
  logic                        tagged_len;
  logic     [      LenWidth:0] len_with_tag;
  logic     [    SeqWidth-1:0] seq_now;
  logic                        src_valid;
  logic     [            31:0] src_data;
  logic     [             2:0] src_bytes;
  logic                        src_last;
  logic                        src_error;
  fab_req_t                    out_d;
  logic                        len_carry_d;

  // Function index in range
  if (NumFunctions == 2 ** SeqGenWidth) begin : g_func_all
    assign func_ok = 1'b1;
  end else begin : g_func_some
    assign func_ok = fab_req_i.seq_gen_idx < SeqGenWidth'(NumFunctions);
  end

  // Handshake. The fabric's ready depends on the queue side's ready and on
  // registered state, never on the fabric word. So the word at the insertion
  // point is taken with the tag head and stashed, and the fabric waits in the
  // next cycle while the stash goes out behind the sequence number. Reset
  // gates ready directly, so that a word offered in the first cycle after
  // reset is taken.
  assign advance = rst_ni && eq_rsp_i.ready;
  assign fab_rsp_o.ready = advance && !tag_tail_q && !flush_q;
  assign fab_rsp_o.room = eq_rsp_i.room;
  assign take = fab_req_i.valid && fab_rsp_o.ready;

  // Insertion point
  assign word = fab_req_i.first ? '0 : word_q;
  assign at_ctag = fab_req_i.data[15:0] == CtagWire;
  assign insert = take && !fab_req_i.first && gen_q && !shift_q &&
      ((word_q == WordType && !fab_req_i.last && !at_ctag) || (word_q == WordInner && ctag_q));

  assign tagged_len = fab_req_i.seq_gen_valid && func_ok && fab_req_i.len_valid &&
      fab_req_i.len >= MinTaggedLen;
  assign seq_now = seq_q[func_q];

  // A stated len of 2042 or more no longer fits in len once the tag is
  // counted. The carry goes out beside len, so that the queues see the whole
  // length and drop the frame for its size rather than judge room on 0 to 5.
  assign len_with_tag = {1'b0, fab_req_i.len} + (LenWidth + 1)'(RtagBytes);

  // Word entering the realignment register
  assign src_valid = tag_tail_q || take;
  assign src_data = tag_tail_q ? stash_data_q : fab_req_i.data;
  assign src_bytes = tag_tail_q ? stash_bytes_q : fab_req_i.bytes;
  assign src_last = tag_tail_q ? stash_last_q : fab_req_i.last;
  assign src_error = tag_tail_q ? stash_error_q : fab_req_i.error;

  // Next output word
  always_comb begin
    out_d = fab_req_i;
    out_d.valid = take;
    len_carry_d = 1'b0;
    if (flush_q) begin
      out_d.valid = 1'b1;
      out_d.data  = {16'h0000, hold_q};
      out_d.bytes = flush_bytes_q;
      out_d.first = 1'b0;
      out_d.last  = 1'b1;
      out_d.error = flush_error_q;
    end else if (insert) begin
      out_d.data  = RtagHead;
      out_d.bytes = WordBytes;
      out_d.last  = 1'b0;
      out_d.error = 1'b0;
    end else if (shift_q) begin
      out_d.valid = src_valid;
      out_d.data  = {src_data[15:0], hold_q};
      out_d.first = 1'b0;
      out_d.last  = src_last;
      out_d.error = src_error;
      if (src_last && src_bytes <= HalfWordBytes) begin
        out_d.bytes = src_bytes + HalfWordBytes;
      end else begin
        out_d.bytes = WordBytes;
        out_d.last  = 1'b0;
        out_d.error = 1'b0;
      end
    end else if (fab_req_i.first && tagged_len) begin
      out_d.len   = len_with_tag[LenWidth-1:0];
      len_carry_d = len_with_tag[LenWidth];
    end
  end

  // Frame state and output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q         <= '0;
      len_carry_q   <= 1'b0;
      word_q        <= '0;
      gen_q         <= 1'b0;
      func_q        <= '0;
      ctag_q        <= 1'b0;
      shift_q       <= 1'b0;
      tag_tail_q    <= 1'b0;
      flush_q       <= 1'b0;
      hold_q        <= '0;
      stash_data_q  <= '0;
      stash_bytes_q <= '0;
      stash_last_q  <= 1'b0;
      stash_error_q <= 1'b0;
      flush_bytes_q <= '0;
      flush_error_q <= 1'b0;
    end else begin
      if (advance) begin
        out_q       <= out_d;
        len_carry_q <= len_carry_d;
        tag_tail_q  <= 1'b0;
        flush_q     <= 1'b0;

        // Realignment
        if (shift_q && src_valid) begin
          hold_q <= src_data[31:16];
          if (src_last) begin
            shift_q       <= 1'b0;
            flush_q       <= src_bytes > HalfWordBytes;
            flush_bytes_q <= src_bytes - HalfWordBytes;
            flush_error_q <= src_error;
          end
        end

        // Input word position and header
        if (take) begin
          word_q <= (word == WordIdxMax) ? word : word + 1'b1;
          if (fab_req_i.first) begin
            gen_q  <= fab_req_i.seq_gen_valid && func_ok;
            func_q <= FuncWidth'(fab_req_i.seq_gen_idx);
            ctag_q <= 1'b0;
          end
          if (word == WordType && at_ctag) begin
            ctag_q <= 1'b1;
          end
        end

        // Tag head out, insertion word stashed behind the sequence number
        if (insert) begin
          shift_q       <= 1'b1;
          tag_tail_q    <= 1'b1;
          hold_q        <= {seq_now[7:0], seq_now[15:8]};
          stash_data_q  <= fab_req_i.data;
          stash_bytes_q <= fab_req_i.bytes;
          stash_last_q  <= fab_req_i.last;
          stash_error_q <= fab_req_i.error;
        end
      end
    end
  end

  assign eq_req_o = out_q;
  assign eq_len_carry_o = len_carry_q;

  // Table port. The request is decoded into flops first and acts in the next
  // cycle, at the edge that raises ready. A frame takes its number when its
  // word at the insertion point is taken, and if a write to the same function
  // acts at that edge, the frame gets the old number and the function is left
  // at 0.
  logic                 tbl_busy_q;
  logic                 tbl_ready_q;
  logic                 tbl_error_q;
  logic                 tbl_read_q;
  logic                 tbl_write_q;
  logic [FuncWidth-1:0] tbl_func_q;
  logic [         31:0] tbl_rdata_q;
  logic                 tbl_accept;
  logic                 tbl_hit;
  logic                 tbl_clear;
  logic                 take_number;

  assign tbl_accept = tbl_req_i.valid && !tbl_busy_q && !tbl_ready_q;
  assign tbl_hit = 32'(tbl_req_i.addr) < NumFunctions;
  assign tbl_clear = tbl_busy_q && tbl_write_q;
  assign take_number = insert;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_busy_q  <= 1'b0;
      tbl_ready_q <= 1'b0;
      tbl_error_q <= 1'b0;
      tbl_read_q  <= 1'b0;
      tbl_write_q <= 1'b0;
      tbl_func_q  <= '0;
      tbl_rdata_q <= '0;
    end else begin
      tbl_busy_q  <= tbl_accept;
      tbl_ready_q <= tbl_busy_q;
      if (tbl_accept) begin
        tbl_error_q <= !tbl_hit;
        tbl_read_q  <= tbl_hit && !tbl_req_i.write;
        tbl_write_q <= tbl_hit && tbl_req_i.write;
        tbl_func_q  <= tbl_req_i.addr[FuncWidth-1:0];
      end
      if (tbl_busy_q) begin
        tbl_rdata_q <= tbl_read_q ? 32'(seq_q[tbl_func_q]) : '0;
      end
    end
  end

  assign tbl_rsp_o.ready = tbl_ready_q;
  assign tbl_rsp_o.error = tbl_ready_q && tbl_error_q;
  assign tbl_rsp_o.rdata = tbl_ready_q ? tbl_rdata_q : '0;

  // GenSeqNum per function
  for (genvar f = 0; f < NumFunctions; f++) begin : g_seq
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seq_q[f] <= '0;
      end else if (tbl_clear && tbl_func_q == FuncWidth'(f)) begin
        seq_q[f] <= '0;
      end else if (take_number && func_q == FuncWidth'(f)) begin
        seq_q[f] <= seq_now + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Word and byte bookkeeping for the invariants
  logic [31:0] in_words_q, extra_words_q, out_words_q;
  logic in_frame_q, out_frame_q;
  logic [15:0] in_bytes_q, out_bytes_q, expect_bytes_q;
  logic [LenWidth-1:0] in_len_q;
  logic [LenWidth:0] out_len_q, expect_len_q;
  logic in_len_valid_q, expect_len_valid_q;
  logic [15:0] in_bytes_now, out_bytes_now;

  assign in_bytes_now = (fab_req_i.first ? 16'd0 : in_bytes_q) +
      (fab_req_i.last ? 16'(fab_req_i.bytes) : 16'd4);
  assign out_bytes_now = (eq_req_o.first ? 16'd0 : out_bytes_q) +
      (eq_req_o.last ? 16'(eq_req_o.bytes) : 16'd4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_words_q         <= '0;
      extra_words_q      <= '0;
      out_words_q        <= '0;
      in_frame_q         <= 1'b0;
      out_frame_q        <= 1'b0;
      in_bytes_q         <= '0;
      out_bytes_q        <= '0;
      expect_bytes_q     <= '0;
      in_len_q           <= '0;
      out_len_q          <= '0;
      expect_len_q       <= '0;
      in_len_valid_q     <= 1'b0;
      expect_len_valid_q <= 1'b0;
    end else begin
      if (take) begin
        in_words_q <= in_words_q + 1;
        in_frame_q <= !fab_req_i.last;
        in_bytes_q <= in_bytes_now;
        if (fab_req_i.first) begin
          in_len_q       <= fab_req_i.len;
          in_len_valid_q <= fab_req_i.len_valid;
        end
        if (fab_req_i.last) begin
          expect_bytes_q <= in_bytes_now + (shift_q || insert ? 16'(RtagBytes) : 16'd0);
          expect_len_q       <= {1'b0, fab_req_i.first ? fab_req_i.len : in_len_q} +
              (shift_q || insert ? (LenWidth + 1)'(RtagBytes) : '0);
          expect_len_valid_q <= fab_req_i.first ?
              fab_req_i.len_valid && 16'(fab_req_i.len) == in_bytes_now :
              in_len_valid_q && 16'(in_len_q) == in_bytes_now;
        end
      end
      if (advance && (tag_tail_q || flush_q)) begin
        extra_words_q <= extra_words_q + 1;
      end
      if (eq_req_o.valid && eq_rsp_i.ready) begin
        out_words_q <= out_words_q + 1;
        out_frame_q <= !eq_req_o.last;
        out_bytes_q <= out_bytes_now;
        if (eq_req_o.first) begin
          out_len_q <= {eq_len_carry_o, eq_req_o.len};
        end
      end
    end
  end

  // verilog_format: off
  fab_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_i.valid && !fab_rsp_o.ready |=> fab_req_i.valid && $stable(fab_req_i));
  eq_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_req_o.valid && !eq_rsp_i.ready |=> eq_req_o.valid && $stable(eq_req_o));
  stall_only_for_extra_words_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_rsp_i.ready && !fab_rsp_o.ready |-> tag_tail_q || flush_q);
  words_balance_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_words_q + extra_words_q == out_words_q + 32'(eq_req_o.valid));
  fab_framing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_i.valid |-> fab_req_i.first == !in_frame_q);
  eq_framing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_req_o.valid |-> eq_req_o.first == !out_frame_q);
  eq_last_bytes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_req_o.valid && eq_req_o.last |-> eq_req_o.bytes >= 3'd1 && eq_req_o.bytes <= 3'd4);
  eq_error_on_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_req_o.valid && eq_req_o.error |-> eq_req_o.last);
  frame_bytes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_req_o.valid && eq_req_o.last |-> out_bytes_now == expect_bytes_q);
  frame_len_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_req_o.valid && eq_req_o.last && expect_len_valid_q |->
      (eq_req_o.first ? {eq_len_carry_o, eq_req_o.len} : out_len_q) == expect_len_q);
  tag_only_mid_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      insert |-> in_frame_q && (word_q == WordType || word_q == WordInner));
  tag_tail_after_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_tail_q |-> shift_q && eq_req_o.valid && eq_req_o.data == RtagHead);
  flush_after_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_q |-> !shift_q && !in_frame_q && flush_bytes_q >= 3'd1 && flush_bytes_q <= 3'd2);
  tbl_ready_with_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_rsp_o.ready |-> tbl_req_i.valid);
  tbl_ready_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_rsp_o.ready |=> !tbl_rsp_o.ready);
  tbl_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tbl_req_i.valid && !tbl_rsp_o.ready |=> tbl_req_i.valid && $stable(tbl_req_i));
  // verilog_format: on
`endif

endmodule
