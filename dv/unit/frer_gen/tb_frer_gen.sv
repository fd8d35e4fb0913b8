// Unit testbench of the FRER sequence generator
module tb_frer_gen;
  import omp_pkg::*;

  localparam realtime HalfPeriod = 0.938ns;
  localparam realtime Settle = 0.2ns;
  localparam int unsigned NumFunctions = OmpDefaultCfg.num_seq_gen;
  localparam int unsigned WindowWords = 512;
  localparam int unsigned RandomFrames = 2500;
  localparam int unsigned PlainFrames = 300;
  localparam int unsigned BurstFrames = 200;
  localparam int unsigned BurstBytes = 60;
  localparam int unsigned WrapFrames = 65536 + 4;
  localparam int unsigned WrapFunction = 9;
  localparam int unsigned LongFrames = 120;
  localparam int unsigned LongMinBytes = 2036;
  localparam int unsigned LenMaxBytes = 2047;
  localparam int unsigned NumResets = 4;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned MaxFrameBytes = 1522;
  localparam int unsigned RtagBytes = 6;

  // Frames of up to 16 bytes never get a tag (the design's length rule)
  localparam int unsigned MinTaggedBytes = 17;

  typedef enum int {
    ModeRandom,
    ModePlain,
    ModeBurst,
    ModeWrap,
    ModeLong
  } mode_e;

  class frame_c;
    byte unsigned data[];
    logic gen;
    logic [SeqGenWidth-1:0] func;
    logic len_valid;
    logic [TcWidth-1:0] tc;
    logic ct_eligible;
    logic error;
    bit ctag;
    bit has_tag;
    int unsigned insert_word;
    logic [SeqWidth-1:0] seq;
  endclass

  typedef struct {
    logic        write;
    logic [13:0] addr;
    logic [31:0] wdata;
  } tbl_op_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  omp_fab_tx_req_t fab_req;
  omp_fab_tx_rsp_t fab_rsp;
  omp_fab_tx_req_t eq_req;
  logic eq_len_carry;
  omp_fab_tx_rsp_t eq_rsp;
  omp_tbl_req_t tbl_req;
  omp_tbl_rsp_t tbl_rsp;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  omp_frer_gen u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fab_req_i     (fab_req),
      .fab_rsp_o     (fab_rsp),
      .eq_req_o      (eq_req),
      .eq_len_carry_o(eq_len_carry),
      .eq_rsp_i      (eq_rsp),
      .tbl_req_i     (tbl_req),
      .tbl_rsp_o     (tbl_rsp)
  );

  int unsigned errors;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // Reference state
  logic [SeqWidth-1:0] model_seq[NumFunctions];
  frame_c expect_q[$];
  byte unsigned out_bytes[$];
  omp_fab_tx_req_t out_head;
  logic out_head_carry;

  // Stimulus state
  mode_e mode;
  int unsigned gap_pct;
  int unsigned ready_pct;
  int unsigned table_pct;
  int unsigned frames_left;
  frame_c cur;
  int unsigned cur_word;
  bit presenting;
  omp_fab_tx_req_t fab_word;
  bit tbl_busy;
  tbl_op_t tbl_directed_q[$];
  int unsigned resets_left;
  int unsigned released_cycles;
  int unsigned reset_gap;
  bit first_after_reset;

  // Handshakes at the coming edge, sampled once the inputs have settled
  bit fab_fire;
  bit eq_fire;
  omp_fab_tx_req_t eq_word;
  logic eq_word_carry;

  // Measurements
  int unsigned stalls;
  int unsigned tagged_frames;
  int unsigned burst_first_cycle;
  int unsigned burst_last_cycle;

  // Coverage
  int unsigned cov_tag_sa;
  int unsigned cov_tag_ctag;
  int unsigned cov_short_gen;
  int unsigned cov_near_ctag;
  int unsigned cov_flush;
  int unsigned cov_tag_last_word;
  int unsigned cov_error_tagged;
  int unsigned cov_wrap;
  int unsigned cov_sw_reset;
  int unsigned cov_same_cycle;
  int unsigned cov_reset_mid_frame;
  int unsigned cov_table_error;
  int unsigned cov_table_read;
  int unsigned cov_len_valid_tagged;
  int unsigned cov_max_frame;
  int unsigned cov_len_carry;

  function automatic int unsigned frame_words(frame_c f);
    return (f.data.size() + 3) / 4;
  endfunction

  function automatic frame_c make_frame();
    frame_c f = new();
    int unsigned len;
    int unsigned pick = $urandom_range(99);
    case (mode)
      ModePlain: len = $urandom_range(1, 200);
      ModeBurst: len = BurstBytes;
      ModeWrap:  len = MinTaggedBytes;
      ModeLong:  len = $urandom_range(LongMinBytes, LenMaxBytes);
      default: begin
        if (pick < 30) len = $urandom_range(1, 24);
        else if (pick < 45) len = 60;
        else if (pick < 52) len = $urandom_range(1500, MaxFrameBytes);
        else len = $urandom_range(25, 300);
      end
    endcase
    f.data = new[len];
    foreach (f.data[i]) f.data[i] = 8'($urandom);

    // Header: C-tag, a near miss on it, or another EtherType
    pick = $urandom_range(99);
    if (len >= 13 && pick < 40 && mode != ModeWrap) begin
      f.data[12] = 8'h81;
      if (len >= 14) f.data[13] = 8'h00;
    end else if (len >= 14 && pick < 50 && mode != ModeWrap) begin
      f.data[12] = 8'h81;
      f.data[13] = 8'($urandom_range(1, 255));
      cov_near_ctag++;
    end else if (len >= 14 && f.data[12] == 8'h81 && f.data[13] == 8'h00) begin
      f.data[13] = 8'h01;
    end
    f.ctag = len >= 14 && f.data[12] == 8'h81 && f.data[13] == 8'h00;

    // Metadata
    f.gen = (mode == ModeBurst || mode == ModeWrap || mode == ModeLong) ? 1'b1 :
        (mode == ModePlain) ? 1'b0 : ($urandom_range(99) < 60);
    f.func = (mode == ModeWrap) ? SeqGenWidth'(WrapFunction) : ($urandom_range(99) < 70) ?
        SeqGenWidth'($urandom_range(0, 3)) : SeqGenWidth'($urandom_range(0, NumFunctions - 1));
    f.len_valid = (mode == ModeLong) || $urandom_range(99) < 80;
    f.tc = TcWidth'($urandom);
    f.ct_eligible = 1'($urandom);
    f.error = (mode == ModeRandom) && ($urandom_range(99) < 10);

    f.has_tag = f.gen && len >= MinTaggedBytes;
    f.insert_word = f.ctag ? 4 : 3;
    if (f.gen && !f.has_tag) cov_short_gen++;
    if (len == MaxFrameBytes) cov_max_frame++;
    return f;
  endfunction

  // Expected frame on the queue side
  function automatic void expected_bytes(frame_c f, ref byte unsigned b[$]);
    int unsigned at = f.ctag ? 16 : 12;
    b.delete();
    foreach (f.data[i]) begin
      if (f.has_tag && i == at) begin
        b.push_back(8'hF1);
        b.push_back(8'hC1);
        b.push_back(8'h00);
        b.push_back(8'h00);
        b.push_back(f.seq[15:8]);
        b.push_back(f.seq[7:0]);
      end
      b.push_back(f.data[i]);
    end
  endfunction

  function automatic omp_fab_tx_req_t random_req();
    logic [63:0] bits = {$urandom, $urandom};
    return omp_fab_tx_req_t'(bits[$bits(omp_fab_tx_req_t)-1:0]);
  endfunction

  function automatic omp_fab_tx_req_t word_of(frame_c f, int unsigned w);
    omp_fab_tx_req_t r;
    int unsigned words = frame_words(f);
    r = random_req();
    r.valid = 1'b1;
    r.first = w == 0;
    r.last = w == words - 1;
    r.error = r.last && f.error;
    r.bytes = r.last ? 3'(f.data.size() - 4 * w) : 3'($urandom);
    for (int i = 0; i < 4; i++) begin
      if (4 * w + i < f.data.size()) r.data[8*i+:8] = f.data[4*w+i];
    end
    if (r.first) begin
      r.tc = f.tc;
      r.ct_eligible = f.ct_eligible;
      r.len_valid = f.len_valid;
      r.len = LenWidth'(f.data.size());
      r.seq_gen_valid = f.gen;
      r.seq_gen_idx = f.func;
    end
    return r;
  endfunction

  function automatic void clear_model();
    foreach (model_seq[i]) model_seq[i] = '0;
    expect_q.delete();
    out_bytes.delete();
  endfunction

  // A word of the current frame was taken by the generator
  task automatic input_word_taken(int clear_func);
    frame_c f = cur;
    bit passes = !f.has_tag || cur_word < f.insert_word;
    if (f.has_tag && cur_word == f.insert_word) begin
      f.seq = model_seq[f.func];
      if (clear_func == int'(f.func)) cov_same_cycle++;
      if (f.seq == 16'hFFFF) cov_wrap++;
      model_seq[f.func] = f.seq + 1'b1;
      tagged_frames++;
      if (f.ctag) cov_tag_ctag++;
      else cov_tag_sa++;
      if (cur_word == frame_words(f) - 1) cov_tag_last_word++;
      if (f.len_valid) cov_len_valid_tagged++;
    end

    // A word that needs no realignment appears one cycle later
    if (passes) begin
      if (!eq_req.valid || eq_req.data !== fab_word.data || eq_req.first !== fab_word.first
          || eq_req.last !== fab_word.last) begin
        fail($sformatf(
             "word %0d not passed through in one cycle: %h, expected %h",
             cur_word,
             eq_req.data,
             fab_word.data
             ));
      end
    end

    if (mode == ModeBurst) begin
      if (cur_word == 0 && burst_first_cycle == 0) burst_first_cycle = cycle;
      burst_last_cycle = cycle;
    end

    presenting = 1'b0;
    cur_word++;
    if (cur_word == frame_words(f)) begin
      if (f.has_tag && f.error) cov_error_tagged++;
      // The last word holds more than two bytes, so the tag costs a word at the end too
      if (f.has_tag && (f.data.size() % 4 == 0 || f.data.size() % 4 == 3)) cov_flush++;
      expect_q.push_back(f);
      cur = null;
    end
  endtask

  // A word left for the queue manager
  task automatic output_word_taken(omp_fab_tx_req_t word, logic carry);
    int unsigned n = word.last ? int'(word.bytes) : 4;
    if (out_bytes.size() == 0) begin
      if (!word.first) fail("frame starts without first");
      out_head = word;
      out_head_carry = carry;
    end else if (word.first) begin
      fail("first inside a frame");
    end
    if (word.last && (word.bytes < 1 || word.bytes > 4)) fail("bytes out of range");
    if (!word.last && word.error) fail("error before the last word");
    for (int i = 0; i < n && i < 4; i++) out_bytes.push_back(word.data[8*i+:8]);
    if (word.last) begin
      if (expect_q.size() == 0) begin
        fail("frame out with none expected");
      end else begin
        frame_c f = expect_q.pop_front();
        byte unsigned want[$];
        expected_bytes(f, want);
        if (out_bytes.size() != want.size()) begin
          fail($sformatf(
               "frame of %0d bytes, expected %0d (input %0d, tagged %0d)",
               out_bytes.size(),
               want.size(),
               f.data.size(),
               f.has_tag
               ));
        end else begin
          foreach (want[i]) begin
            if (out_bytes[i] != want[i]) begin
              fail($sformatf(
                   "byte %0d is %h, expected %h (input %0d bytes, tagged %0d)",
                   i,
                   out_bytes[i],
                   want[i],
                   f.data.size(),
                   f.has_tag
                   ));
              break;
            end
          end
        end
        if (word.error !== f.error) fail("error flag lost");
        if (out_head.tc !== f.tc || out_head.ct_eligible !== f.ct_eligible
            || out_head.len_valid !== f.len_valid || out_head.seq_gen_valid !== f.gen
            || out_head.seq_gen_idx !== f.func) begin
          fail("metadata changed");
        end
        // A tagged length past 2047 bytes shows in the carry beside len
        if (f.len_valid && {out_head_carry, out_head.len} !== (LenWidth + 1)'(want.size())) begin
          fail($sformatf(
               "len %0d with carry %0d, expected %0d", out_head.len, out_head_carry, want.size()));
        end
        if (f.len_valid && want.size() > LenMaxBytes) cov_len_carry++;
      end
      out_bytes.delete();
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    if (cur != null && cur_word > 0) cov_reset_mid_frame++;
    fab_fire = 1'b0;
    eq_fire = 1'b0;
    rst_n = 1'b0;
    cur = null;
    presenting = 1'b0;
    tbl_busy = 1'b0;
    tbl_req = '0;
    clear_model();
    repeat (cycles) begin
      // The fabric keeps offering a new frame, which must not be taken
      if (cur == null && frames_left > 0) begin
        cur = make_frame();
        frames_left--;
        cur_word   = 0;
        fab_word   = word_of(cur, 0);
        presenting = 1'b1;
      end
      fab_req = presenting ? fab_word : '0;
      eq_rsp.ready = 1'($urandom);
      @(negedge clk);
      cycle++;
      if (fab_rsp.ready) fail("ready in reset");
      if (eq_req.valid) fail("output valid in reset");
      if (tbl_rsp.ready) fail("table answer in reset");
    end
    rst_n = 1'b1;
    released_cycles = 0;
    fab_fire = 1'b0;
    eq_fire = 1'b0;
    first_after_reset = presenting;
  endtask

  // One clock: results of the edge just passed, then the next inputs
  task automatic step();
    int clear_func = -1;
    bit answered = 1'b0;
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog at cycle %0d", cycle);
    released_cycles++;

    // Table answer: reads see the numbers before this edge's frame, writes
    // clear after it
    if (tbl_rsp.ready) begin
      if (!tbl_busy) begin
        fail("table answer without request");
      end else begin
        bit undecoded = int'(tbl_req.addr) >= NumFunctions;
        if (tbl_rsp.error !== undecoded)
          fail($sformatf("error %0d at word %0d", tbl_rsp.error, tbl_req.addr));
        if (undecoded) cov_table_error++;
        if (!tbl_req.write && !undecoded) begin
          cov_table_read++;
          if (tbl_rsp.rdata !== {16'h0000, model_seq[tbl_req.addr]}) begin
            fail($sformatf(
                 "SEQ_GEN[%0d] read %h, expected %h",
                 tbl_req.addr,
                 tbl_rsp.rdata,
                 model_seq[tbl_req.addr]
                 ));
          end
        end
        if (tbl_req.write && !undecoded) clear_func = int'(tbl_req.addr);
        tbl_busy = 1'b0;
        answered = 1'b1;
      end
    end

    // The word offered through the reset goes in the first cycle after it
    if (released_cycles == 1 && first_after_reset) begin
      if (!fab_fire) fail("first word after reset not taken");
      first_after_reset = 1'b0;
    end

    if (fab_fire) input_word_taken(clear_func);
    if (clear_func >= 0) begin
      model_seq[clear_func] = '0;
      cov_sw_reset++;
    end
    if (eq_fire) output_word_taken(eq_word, eq_word_carry);

    // Reset in mid-traffic
    if (resets_left > 0 && mode == ModeRandom && frames_left < RandomFrames - 100) begin
      if (reset_gap > 0) begin
        reset_gap--;
      end else if (cur != null && cur_word > 0) begin
        resets_left--;
        reset_gap = $urandom_range(2000, 20000);
        apply_reset($urandom_range(1, 4));
      end
    end

    // Queue side
    if (released_cycles <= 4) eq_rsp.ready = 1'b1;
    else eq_rsp.ready = $urandom_range(99) < ready_pct;
    eq_rsp.room = NumClasses'($urandom);

    // Fabric side
    if (!presenting) begin
      if (cur == null && frames_left > 0) begin
        cur = make_frame();
        frames_left--;
        cur_word = 0;
      end
      if (cur != null && $urandom_range(99) >= gap_pct) begin
        presenting = 1'b1;
        fab_word   = word_of(cur, cur_word);
        // Now and then aim a clear at the frame about to take its number
        if (!tbl_busy && tbl_directed_q.size() == 0 && mode == ModeRandom && cur.has_tag
            && cur_word == cur.insert_word && $urandom_range(
                99
            ) < 20) begin
          tbl_directed_q.push_back('{write: 1'b1, addr: 14'(cur.func), wdata: $urandom});
        end
      end
    end
    fab_req = presenting ? fab_word : random_req();
    fab_req.valid = presenting;

    // Table side, the request stays up while it is answered
    if (!tbl_busy && !answered) begin
      tbl_req = '0;
      if (tbl_directed_q.size() > 0) begin
        tbl_op_t op = tbl_directed_q.pop_front();
        tbl_req  = '{valid: 1'b1, write: op.write, addr: op.addr, wdata: op.wdata};
        tbl_busy = 1'b1;
      end else if ($urandom_range(999) < table_pct) begin
        tbl_req.valid = 1'b1;
        tbl_req.write = $urandom_range(99) < 30;
        tbl_req.wdata = $urandom;
        if ($urandom_range(99) < 85) begin
          tbl_req.addr = ($urandom_range(99) < 70) ? 14'($urandom_range(0, 3)) :
              14'($urandom_range(0, NumFunctions - 1));
        end else if ($urandom_range(1) == 0) begin
          tbl_req.addr = 14'($urandom_range(NumFunctions, WindowWords - 1));
        end else begin
          tbl_req.addr = 14'($urandom);
          if (tbl_req.addr < NumFunctions) tbl_req.addr = 14'(NumFunctions);
        end
        tbl_busy = 1'b1;
      end
    end

    // Handshakes at the next edge
    #(Settle);
    fab_fire = fab_req.valid && fab_rsp.ready;
    eq_fire  = eq_req.valid && eq_rsp.ready;
    eq_word  = eq_req;
    eq_word_carry = eq_len_carry;
    if (fab_req.valid && !fab_rsp.ready && eq_rsp.ready && released_cycles > 0) stalls++;
    if (fab_rsp.room !== eq_rsp.room) fail("room not passed through");
    if (!eq_rsp.ready && fab_rsp.ready) fail("ready while the queue side is not ready");
  endtask

  function automatic bit idle();
    return frames_left == 0 && cur == null && expect_q.size() == 0 && out_bytes.size() == 0
        && !tbl_busy && tbl_directed_q.size() == 0;
  endfunction

  task automatic run_phase(mode_e phase_mode, int unsigned frames);
    mode = phase_mode;
    frames_left = frames;
    stalls = 0;
    tagged_frames = 0;
    do step(); while (!idle());
    repeat (3) step();
  endtask

  task automatic read_all();
    for (int f = 0; f < NumFunctions; f++) begin
      tbl_directed_q.push_back('{write: 1'b0, addr: 14'(f), wdata: '0});
    end
    do step(); while (!idle());
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    cur = null;
    presenting = 1'b0;
    tbl_busy = 1'b0;
    fab_fire = 1'b0;
    eq_fire = 1'b0;
    fab_req = '0;
    eq_rsp = '0;
    tbl_req = '0;
    resets_left = 0;
    reset_gap = 0;
    released_cycles = 0;
    first_after_reset = 1'b0;
    burst_first_cycle = 0;
    burst_last_cycle = 0;
    clear_model();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Mixed traffic with backpressure, gaps, table accesses and resets
    gap_pct = 20;
    ready_pct = 70;
    table_pct = 30;
    resets_left = NumResets;
    reset_gap = $urandom_range(1000, 5000);
    run_phase(ModeRandom, RandomFrames);
    if (stalls > 2 * tagged_frames)
      fail($sformatf("%0d stalls for %0d tagged frames", stalls, tagged_frames));
    read_all();

    // Untagged traffic at full rate must never be stalled
    gap_pct   = 0;
    ready_pct = 100;
    table_pct = 0;
    run_phase(ModePlain, PlainFrames);
    if (stalls != 0) fail($sformatf("%0d stalls on untagged frames", stalls));

    // Back-to-back tagged frames of 60 bytes
    burst_first_cycle = 0;
    run_phase(ModeBurst, BurstFrames);
    $display("burst: %0d frames, %0d stalls, %0d cycles", BurstFrames, stalls,
             burst_last_cycle - burst_first_cycle + 1);
    if (stalls > 2 * BurstFrames) fail("burst stalled more than twice a frame");
    if (burst_last_cycle - burst_first_cycle + 1 > BurstFrames * (BurstBytes / 4 + 2)) begin
      fail("burst slower than a word a cycle plus two per frame");
    end

    // Wrap of one function after a software reset
    tbl_directed_q.push_back('{write: 1'b1, addr: 14'(WrapFunction), wdata: 32'hFFFF_FFFF});
    do step(); while (!idle());
    gap_pct   = 0;
    ready_pct = 100;
    run_phase(ModeWrap, WrapFrames);
    read_all();

    // Stated lengths of 2036 to 2047 bytes, of which 2042 and up pass 2047 with the tag
    gap_pct   = 10;
    ready_pct = 80;
    run_phase(ModeLong, LongFrames);

    $display("tags after SA %0d after C-tag %0d, short %0d, near C-tag %0d, end word %0d",
             cov_tag_sa, cov_tag_ctag, cov_short_gen, cov_near_ctag, cov_flush);
    $display("tag in last word %0d, tagged with error %0d, with len %0d, longest %0d",
             cov_tag_last_word, cov_error_tagged, cov_len_valid_tagged, cov_max_frame);
    $display("wraps %0d, software resets %0d, same cycle %0d, resets in frame %0d", cov_wrap,
             cov_sw_reset, cov_same_cycle, cov_reset_mid_frame);
    $display("table reads %0d, undecoded %0d, tagged lengths past 2047 %0d", cov_table_read,
             cov_table_error, cov_len_carry);
    if (cov_tag_sa == 0 || cov_tag_ctag == 0 || cov_short_gen == 0 || cov_near_ctag == 0
        || cov_flush == 0 || cov_tag_last_word == 0 || cov_error_tagged == 0 || cov_wrap == 0
        || cov_sw_reset == 0 || cov_same_cycle == 0 || cov_reset_mid_frame == 0
        || cov_table_read == 0 || cov_table_error == 0 || cov_len_valid_tagged == 0
        || cov_max_frame == 0 || cov_len_carry == 0) begin
      fail("a case was not reached");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
