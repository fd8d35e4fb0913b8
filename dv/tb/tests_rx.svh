// Receive-path tests, included in tb_top

typedef omp_rx_ref_pkg::rx_mpacket rx_mpacket_t;
typedef omp_rx_ref_pkg::rx_frame rx_frame_t;
typedef omp_rx_ref_pkg::rx_expect rx_expect_t;

localparam logic [15:0] RegIngCtrl = 16'h0600;
localparam int unsigned RxSettleCycles = 3000;

omp_rx_ref_pkg::rx_model rx_ref = new();
bit rx_scoring;
int unsigned rx_scored;
int unsigned rx_missed_room[2];
int unsigned rx_delivered_good[2];
int unsigned rx_delivered_bad[2];
int unsigned rx_mismatches;
int unsigned rx_frame_number;
int unsigned rx_rtag_seq;
rx_frame_t rx_seen[$];

// Scoreboard

function automatic bit rx_frame_matches(input rx_expect_t expect_frame, input rx_frame_t frame);
  int unsigned compare_bytes;
  if (frame.error) begin
    // A bad cut-through frame is checked for its header only
    if (!expect_frame.bad || frame.data.size() > expect_frame.data.size() + 4) return 1'b0;
    compare_bytes = frame.data.size() < 16 ? frame.data.size() : 16;
    for (int unsigned i = 0; i < compare_bytes; i++)
    if (frame.data[i] != expect_frame.data[i]) return 1'b0;
    return 1'b1;
  end
  if (expect_frame.bad) return 1'b0;
  return frame.data == expect_frame.data;
endfunction

function automatic string rx_describe(input rx_frame_t frame);
  return $sformatf(
      "%s frame of %0d bytes%s taken at %0d to %0d",
      frame.preemptable ? "preemptable" : "express",
      frame.data.size(),
      frame.error ? " with error" : "",
      frame.first_cycle,
      frame.last_cycle
  );
endfunction

function automatic void rx_check_fields(input rx_frame_t frame);
  logic [2:0] prio;
  bit seq_valid;
  logic [15:0] seq;
  string what;
  what = rx_describe(frame);
  omp_rx_ref_pkg::header_fields(frame.data, prio, seq_valid, seq);
  if (frame.stream_valid) tb_fail({"stream_valid set on ", what});
  if (frame.prio != prio)
    tb_fail($sformatf("prio %0d, expected %0d on %s", frame.prio, prio, what));
  if (frame.seq_valid != seq_valid || (seq_valid && frame.seq != seq)) begin
    tb_fail($sformatf(
            "seq_valid %0b seq 0x%04h, expected %0b 0x%04h on %s",
            frame.seq_valid,
            frame.seq,
            seq_valid,
            seq,
            what
            ));
  end
endfunction

function automatic int unsigned rx_queue_size(input int unsigned stream);
  return stream == 0 ? rx_ref.express_queue.size() : rx_ref.preempt_queue.size();
endfunction

function automatic rx_expect_t rx_queue_head(input int unsigned stream);
  return stream == 0 ? rx_ref.express_queue[0] : rx_ref.preempt_queue[0];
endfunction

function automatic void rx_queue_pop(input int unsigned stream);
  if (stream == 0) void'(rx_ref.express_queue.pop_front());
  else void'(rx_ref.preempt_queue.pop_front());
endfunction

// Frames of one kind arrive in order. Optional frames passed over are
// taken as dropped, and a required one passed over is reported lost.
function automatic void rx_score(input rx_frame_t frame);
  int unsigned stream;
  int found;
  rx_expect_t head;
  string what;
  rx_seen.push_back(frame);
  stream = frame.preemptable ? 1 : 0;
  what   = rx_describe(frame);
  found  = -1;
  for (int unsigned i = 0; i < rx_queue_size(stream); i++) begin
    head = stream == 0 ? rx_ref.express_queue[i] : rx_ref.preempt_queue[i];
    if (rx_frame_matches(head, frame)) begin
      found = i;
      break;
    end
  end
  if (found < 0) begin
    rx_mismatches++;
    if (rx_queue_size(stream) == 0) begin
      tb_fail({"unexpected ", what});
    end else begin
      head = rx_queue_head(stream);
      tb_fail($sformatf(
              "%s matches no expected frame, next is %s (%0d bytes%s)",
              what,
              head.label,
              head.data.size(),
              head.bad ? ", bad" : ""
              ));
    end
    return;
  end
  repeat (found) begin
    head = rx_queue_head(stream);
    if (!head.optional) tb_fail({head.label, " lost, ", what, " came in its place"});
    else if (!head.bad) rx_missed_room[stream]++;
    rx_queue_pop(stream);
  end
  if (frame.error) rx_delivered_bad[stream]++;
  else rx_delivered_good[stream]++;
  if (!frame.error) rx_check_fields(frame);
  rx_queue_pop(stream);
endfunction

always @(posedge clk) begin
  while (rx_scored < u_rx_sink.frames.size()) begin
    if (rx_scoring) rx_score(u_rx_sink.frames[rx_scored]);
    rx_scored++;
  end
end

// Helpers

function automatic int unsigned rx_pending(input bit required_only);
  int unsigned count;
  count = 0;
  foreach (rx_ref.express_queue[i])
  if (!required_only || !rx_ref.express_queue[i].optional) count++;
  foreach (rx_ref.preempt_queue[i])
  if (!required_only || !rx_ref.preempt_queue[i].optional) count++;
  return count;
endfunction

function automatic void rx_clear_score();
  rx_ref.clear();
  rx_missed_room = '{0, 0};
  rx_delivered_good = '{0, 0};
  rx_delivered_bad = '{0, 0};
endfunction

task automatic rx_setup(input omp_speed_e speed);
  tx_set_speed(speed);
  u_rx_source.speed = speed;
  rx_clear_score();
  rx_ref.cut_through = 1'b1;
  rx_ref.room_unknown = 1'b0;
  rx_scoring = 1'b1;
  rx_frame_number = $urandom_range(3);
  rx_rtag_seq = $urandom_range(16'hFFFF);
endtask

// Frame bytes from the library, a third of them with an R-tag
function automatic void rx_frame_data(input int unsigned len, ref byte unsigned data[$],
                                      input int rtag = -1);
  tb_frame frame;
  bit with_rtag;
  int unsigned base;
  with_rtag = rtag < 0 ? $urandom_range(2) == 0 : rtag != 0;
  base = with_rtag ? len - 6 : len;
  frame = make_frame($urandom_range(7), base > 1500 ? 1500 : base);
  data = frame.data;
  while (data.size() < base) data.push_back(byte'($urandom));
  if (with_rtag) begin
    omp_rx_ref_pkg::insert_rtag(data, 16'(rx_rtag_seq));
    rx_rtag_seq++;
  end
endfunction

function automatic void rx_send(input rx_mpacket_t packet);
  rx_ref.receive(packet);
  u_rx_source.queue.push_back(packet);
endfunction

function automatic rx_mpacket_t rx_express(input int unsigned len);
  byte unsigned data[$];
  rx_frame_data(len, data);
  return omp_rx_ref_pkg::express_mpacket(data, $sformatf("express %0d", next_frame_id - 1));
endfunction

function automatic void rx_preemptable(input int unsigned len, input int unsigned sizes[$],
                                       ref rx_mpacket_t packets[$]);
  byte unsigned data[$];
  string label;
  packets.delete();
  rx_frame_data(len, data);
  label = $sformatf("preemptable %0d", next_frame_id - 1);
  omp_rx_ref_pkg::fragment_frame(data, rx_frame_number, sizes, label, packets);
  rx_frame_number = (rx_frame_number + 1) % 4;
endfunction

function automatic int unsigned rx_random_gap();
  return $urandom_range(3) == 0 ? $urandom_range(16, 9) : 12;
endfunction

// Fragments of a preemptable frame with express frames between them
function automatic void rx_interleave(input rx_mpacket_t fragments[$],
                                      input int unsigned max_express,
                                      input int unsigned max_express_len);
  foreach (fragments[i]) begin
    fragments[i].gap_bytes = rx_random_gap();
    rx_send(fragments[i]);
    if (i + 1 < fragments.size()) begin
      int unsigned count;
      count = $urandom_range(max_express);
      for (int unsigned n = 0; n < count; n++) begin
        rx_mpacket_t express;
        express = rx_express($urandom_range(max_express_len, 60));
        express.gap_bytes = rx_random_gap();
        rx_send(express);
      end
    end
  end
endfunction

// The limit is the wire time of what is queued plus timeout_cycles
task automatic rx_wait_source(input int unsigned timeout_cycles);
  int unsigned waited;
  int unsigned bytes;
  int unsigned limit;
  bytes = 0;
  foreach (u_rx_source.queue[i])
    bytes += u_rx_source.queue[i].wire_bytes() + u_rx_source.queue[i].gap_bytes + 4;
  if (u_rx_source.current != null) bytes += u_rx_source.current.wire_bytes();
  limit  = tx_bytes_to_cycles(u_rx_source.speed, bytes) + timeout_cycles;
  waited = 0;
  while (u_rx_source.busy()) begin
    @(posedge clk);
    if (++waited > limit) begin
      tb_fail($sformatf("link partner still has %0d mPackets queued", u_rx_source.queue.size()));
      return;
    end
  end
endtask

// Wait until every required frame has arrived, then give the optional
// ones time before they count as missing
task automatic rx_drain(input int unsigned timeout_cycles);
  int unsigned waited;
  rx_wait_source(timeout_cycles);
  waited = 0;
  while (waited < timeout_cycles) begin
    if (rx_pending(1'b1) == 0) break;
    @(posedge clk);
    waited++;
  end
  wait_cycles(RxSettleCycles);
  foreach (rx_ref.express_queue[i]) begin
    if (!rx_ref.express_queue[i].optional)
      tb_fail({rx_ref.express_queue[i].label, " never reached the fabric"});
    else if (!rx_ref.express_queue[i].bad) rx_missed_room[0]++;
  end
  foreach (rx_ref.preempt_queue[i]) begin
    if (!rx_ref.preempt_queue[i].optional)
      tb_fail({rx_ref.preempt_queue[i].label, " never reached the fabric"});
    else if (!rx_ref.preempt_queue[i].bad) rx_missed_room[1]++;
  end
  rx_ref.express_queue.delete();
  rx_ref.preempt_queue.delete();
endtask

// Receive counters against the model
task automatic rx_check_counters(input string when);
  logic [31:0] value[omp_rx_ref_pkg::NumRxCounters];
  longint unsigned low;
  longint unsigned high;
  longint unsigned crc_sum;
  string name;
  string line;
  line = "";
  for (int c = 0; c < omp_rx_ref_pkg::NumRxCounters; c++) begin
    name = omp_rx_ref_pkg::counter_name(omp_rx_ref_pkg::rx_counter_e'(c));
    reg_read(omp_rx_ref_pkg::counter_addr(omp_rx_ref_pkg::rx_counter_e'(c)), value[c]);
    if (value[c] != 0) line = {line, " ", name, $sformatf(" %0d", value[c])};
  end
  $display("counters %s:%s", when, line);

  for (int c = 0; c < omp_rx_ref_pkg::NumRxCounters; c++) begin
    name = omp_rx_ref_pkg::counter_name(omp_rx_ref_pkg::rx_counter_e'(c));
    low  = rx_ref.count_min[c];
    high = rx_ref.count_max[c];
    case (omp_rx_ref_pkg::rx_counter_e'(c))
      omp_rx_ref_pkg::CntDropExpress: begin
        low  = rx_missed_room[0];
        high = low + (rx_ref.room_unknown ? rx_ref.bad_started[0] : 0);
      end
      omp_rx_ref_pkg::CntDropPreempt: begin
        low  = rx_missed_room[1];
        high = low + (rx_ref.room_unknown ? rx_ref.bad_started[1] : 0);
      end
      omp_rx_ref_pkg::CntToFabricExpress: begin
        low  = rx_delivered_good[0];
        high = low + rx_delivered_bad[0];
      end
      omp_rx_ref_pkg::CntToFabricPreempt: begin
        low  = rx_delivered_good[1];
        high = low + rx_delivered_bad[1];
      end
      default: ;
    endcase
    if (value[c] < low || value[c] > high) begin
      if (high == low) tb_fail($sformatf("%s: %s is %0d, expected %0d", when, name, value[c], low));
      else
        tb_fail($sformatf("%s: %s is %0d, expected %0d to %0d", when, name, value[c], low, high));
    end
  end

  // A CRC that is neither FCS nor mCRC may go to either counter
  crc_sum = rx_ref.count_min[omp_rx_ref_pkg::CntFcsError] + rx_ref.crc_errors +
      rx_ref.count_min[omp_rx_ref_pkg::CntMcrcError];
  if (value[omp_rx_ref_pkg::CntFcsError] + value[omp_rx_ref_pkg::CntMcrcError] != crc_sum) begin
    tb_fail($sformatf(
            "%s: FCS_ERROR and MCRC_ERROR add up to %0d, expected %0d",
            when,
            value[omp_rx_ref_pkg::CntFcsError] + value[omp_rx_ref_pkg::CntMcrcError],
            crc_sum
            ));
  end
endtask

// Common end of a receive test
task automatic rx_finish(input int unsigned timeout_cycles);
  rx_drain(timeout_cycles);
  rx_check_counters("at the end");
  if (u_rx_sink.current != null) tb_fail("the fabric sink holds a frame without its last word");
  if (u_rx_sink.error_count != 0)
    tb_fail($sformatf("%0d fabric protocol errors", u_rx_sink.error_count));
  $display(
      "receive: %0d mPackets sent, %0d frames taken (%0d express, %0d preemptable), %0d with error, %0d dropped for room",
      u_rx_source.finished_count, rx_seen.size(), rx_delivered_good[0], rx_delivered_good[1],
      rx_delivered_bad[0] + rx_delivered_bad[1], rx_missed_room[0] + rx_missed_room[1]);
endtask

// Tests

// Express and preemptable traffic, preemptable frames cut at every legal
// boundary for addFragSize
task automatic test_rx_interleave();
  omp_speed_e speed;
  int unsigned add_frag_size;
  int unsigned minimum;
  int unsigned len;
  int unsigned points;
  int unsigned stride;
  rx_mpacket_t packets[$];
  int unsigned sizes[$];

  speed = tx_speed_arg();
  add_frag_size = tx_plusarg("AFS", 0);
  points = tx_plusarg("POINTS", 64);
  rx_setup(speed);
  minimum = 64 * (1 + add_frag_size) - 4;

  // The receiver takes any legal fragment, whatever its own addFragSize
  apb_write(RegMmCtrl, (32'd10 << 16) | (32'(3 - add_frag_size) << 8));

  // First cut at every legal boundary of one length, the rest random
  len = minimum + 60 + 4 * (points - 1);
  for (int unsigned cut = minimum; cut + 60 <= len; cut += 4) begin
    int unsigned rest[$];
    omp_rx_ref_pkg::random_cuts(len - cut, add_frag_size, $urandom_range(2), rest);
    sizes = '{cut};
    foreach (rest[i]) sizes.push_back(rest[i]);
    rx_preemptable(len, sizes, packets);
    rx_interleave(packets, 2, 300);
  end

  // Long frames in many pieces, so that the fragment count wraps
  for (int unsigned n = 0; n < 6; n++) begin
    len = $urandom_range(1524, 1000);
    omp_rx_ref_pkg::random_cuts(len, add_frag_size, 24, sizes);
    rx_preemptable(len, sizes, packets);
    rx_interleave(packets, 1, 128);
  end

  // Whole frames of both kinds, every length near the minimum
  for (len = 60; len <= 72; len++) begin
    sizes.delete();
    rx_preemptable(len, sizes, packets);
    rx_interleave(packets, 0, 0);
    rx_send(rx_express(len));
  end
  rx_send(rx_express(1524));
  rx_preemptable(1524, sizes, packets);
  rx_interleave(packets, 0, 0);

  rx_finish(20_000);
  if (rx_ref.count_min[omp_rx_ref_pkg::CntAssemblyOk] == 0) tb_fail("no frame was reassembled");
endtask

// One preemptable frame of three fragments
function automatic void rx_three_fragments(input int unsigned len, ref rx_mpacket_t packets[$]);
  int unsigned sizes[$];
  sizes = '{4 * ((len / 3) / 4), 4 * ((len / 3) / 4)};
  rx_preemptable(len, sizes, packets);
endfunction

function automatic void rx_two_fragments(input int unsigned len, ref rx_mpacket_t packets[$]);
  int unsigned sizes[$];
  sizes = '{4 * ((len / 2) / 4)};
  rx_preemptable(len, sizes, packets);
endfunction

function automatic void rx_flip_crc(input rx_mpacket_t packet);
  int unsigned last;
  last = packet.body.size() - 1;
  packet.body[last] = packet.body[last] ^ 8'h01;
endfunction

// Good traffic that must get through around an error
function automatic void rx_good_traffic();
  rx_mpacket_t packets[$];
  int unsigned sizes  [$];
  rx_send(rx_express($urandom_range(300, 60)));
  rx_preemptable($urandom_range(400, 60), sizes, packets);
  rx_interleave(packets, 0, 0);
  rx_three_fragments($urandom_range(900, 400), packets);
  rx_interleave(packets, 1, 200);
endfunction

// One error in the middle of a reassembly
function automatic void rx_error_case(input string kind);
  rx_mpacket_t a[$];
  rx_mpacket_t express;
  rx_mpacket_t packet;
  case (kind)
    "lost_fragment": begin
      rx_three_fragments(700, a);
      rx_send(a[0]);
      rx_send(rx_express(100));
      rx_send(a[2]);
    end
    "mcrc": begin
      rx_three_fragments(700, a);
      rx_flip_crc(a[1]);
      rx_send(a[0]);
      rx_send(rx_express(100));
      rx_send(a[1]);
      rx_send(a[2]);
      // A first fragment with a bad mCRC, and the new frame after it
      rx_two_fragments(400, a);
      rx_flip_crc(a[0]);
      rx_send(a[0]);
    end
    "fcs": begin
      rx_three_fragments(700, a);
      rx_flip_crc(a[2]);
      rx_send(a[0]);
      rx_send(a[1]);
      rx_send(a[2]);
      // Express frame with a bad FCS inside a good reassembly
      rx_three_fragments(700, a);
      express = rx_express(500);
      rx_flip_crc(express);
      rx_send(a[0]);
      rx_send(express);
      rx_send(a[1]);
      rx_send(a[2]);
    end
    "frag_count": begin
      rx_two_fragments(400, a);
      a[1].pre[6] = FragCount[2];
      rx_send(a[0]);
      rx_send(rx_express(100));
      rx_send(a[1]);
    end
    "frag_count_code": begin
      rx_two_fragments(400, a);
      a[1].pre[6] = 8'hD5;
      rx_send(a[0]);
      rx_send(rx_express(100));
      rx_send(a[1]);
    end
    "frame_number": begin
      rx_two_fragments(400, a);
      a[1].pre[5] = SmdC[(omp_rx_ref_pkg::code_index(a[0].pre[6], SmdS)+1)%4];
      rx_send(a[0]);
      rx_send(rx_express(100));
      rx_send(a[1]);
    end
    "repeated_start": begin
      rx_three_fragments(700, a);
      rx_send(a[0]);
      rx_send(a[0].copy());
      rx_send(a[1]);
      rx_send(rx_express(100));
      rx_send(a[2]);
    end
    "orphan": begin
      rx_three_fragments(700, a);
      rx_send(a[0]);
      rx_send(a[1]);
      rx_send(a[2]);
      rx_send(a[2].copy());
      // A continuation of a frame that never started
      rx_three_fragments(700, a);
      rx_send(a[1]);
    end
    "code": begin
      rx_three_fragments(700, a);
      a[1].error_at = 37;
      rx_send(a[0]);
      rx_send(a[1]);
      // /E/ inside an express frame between two good fragments
      rx_two_fragments(400, a);
      express = rx_express(300);
      express.error_at = 150;
      rx_send(a[0]);
      rx_send(express);
      rx_send(a[1]);
    end
    "preamble": begin
      rx_two_fragments(400, a);
      express = rx_express(200);
      express.pre[2] = 8'h57;
      rx_send(a[0]);
      rx_send(express);
      rx_send(a[1]);
      // The continuation itself, so the next one is out of sequence
      rx_three_fragments(700, a);
      a[1].pre[1] = 8'h5D;
      rx_send(a[0]);
      rx_send(a[1]);
      rx_send(a[2]);
    end
    "smd": begin
      rx_two_fragments(400, a);
      packet = rx_express(100);
      packet.pre[6] = 8'h5A;
      rx_send(a[0]);
      rx_send(packet);
      rx_send(a[1]);
    end
    "short": begin
      int unsigned sizes[$];
      // A middle fragment of 40 bytes with its mCRC
      sizes = '{200, 40};
      rx_preemptable(400, sizes, a);
      rx_send(a[0]);
      rx_send(rx_express(100));
      rx_send(a[1]);
      // An express frame of 40 bytes with its FCS between fragments
      rx_two_fragments(400, a);
      rx_send(a[0]);
      rx_send(rx_express(40));
      rx_send(a[1]);
    end
    "oversize": begin
      int unsigned sizes[$];
      // Both kinds at the largest frame, then over it
      rx_send(rx_express(1524));
      sizes = '{600, 600};
      rx_preemptable(1524, sizes, a);
      rx_interleave(a, 1, 100);
      rx_preemptable(1540, sizes, a);
      rx_send(a[0]);
      rx_send(a[1]);
      rx_send(rx_express(1540));
      rx_send(a[2]);
    end
    default: tb_fail({"no error case ", kind});
  endcase
endfunction

task automatic test_rx_error(input string kind);
  omp_speed_e speed;
  string kinds[$];
  speed = tx_speed_arg();
  rx_setup(speed);
  if (kind == "all")
    kinds = '{
        "lost_fragment",
        "mcrc",
        "fcs",
        "frag_count",
        "frame_number",
        "repeated_start",
        "orphan",
        "code",
        "preamble",
        "smd",
        "short",
        "oversize"
    };
  else kinds = '{kind};
  rx_good_traffic();
  foreach (kinds[i]) begin
    rx_error_case(kinds[i]);
    rx_good_traffic();
    rx_drain(20_000);
    rx_check_counters({"after ", kinds[i]});
  end
  rx_finish(20_000);
endtask

// Fabric backpressure until both halves of the ingress buffer fill
task automatic test_rx_backpressure();
  rx_mpacket_t packets[$];
  int unsigned sizes[$];
  int unsigned express_bytes;
  int unsigned preempt_bytes;
  int unsigned express_taken;
  int unsigned last_express_cycle;
  int unsigned preempt_before;
  int unsigned released_at;
  int unsigned first_new;
  localparam int unsigned HalfBytes = 4096;

  rx_setup(Speed10G);
  apb_write(RegIngCtrl, 32'h0000_0800);
  rx_ref.cut_through = 1'b0;
  rx_ref.room_unknown = 1'b1;

  // Phase 1: the fabric holds ready low while three times a half arrives
  u_rx_sink.hold = 1'b1;
  express_bytes = 0;
  preempt_bytes = 0;
  while (express_bytes < 3 * HalfBytes || preempt_bytes < 3 * HalfBytes) begin
    int unsigned len;
    len = $urandom_range(600, 60);
    rx_send(rx_express(len));
    express_bytes += len;
    len = $urandom_range(900, 60);
    omp_rx_ref_pkg::random_cuts(len, 0, 2, sizes);
    rx_preemptable(len, sizes, packets);
    rx_interleave(packets, 1, 200);
    preempt_bytes += len;
  end
  rx_wait_source(20_000);
  wait_cycles(500);
  if (u_rx_sink.frame_count != 0) tb_fail("frames taken while ready was low");

  // Release, and see the express half come out first
  first_new = u_rx_sink.frames.size();
  released_at = cycle;
  u_rx_sink.hold = 1'b0;
  wait_cycles(8000);
  express_taken = 0;
  last_express_cycle = 0;
  express_bytes = 0;
  preempt_bytes = 0;
  for (int unsigned i = first_new; i < u_rx_sink.frames.size(); i++) begin
    if (!u_rx_sink.frames[i].preemptable) begin
      express_taken++;
      last_express_cycle = u_rx_sink.frames[i].first_cycle;
      express_bytes += u_rx_sink.frames[i].data.size();
    end else begin
      preempt_bytes += u_rx_sink.frames[i].data.size();
    end
  end
  preempt_before = 0;
  for (int unsigned i = first_new; i < u_rx_sink.frames.size(); i++) begin
    if (u_rx_sink.frames[i].preemptable && u_rx_sink.frames[i].first_cycle < last_express_cycle)
      preempt_before++;
  end
  $display(
      "backpressure: %0d express frames (%0d bytes), %0d preemptable bytes after release at %0d",
      express_taken, express_bytes, preempt_bytes, released_at);
  if (preempt_before > 1)
    tb_fail($sformatf("%0d preemptable frames ahead of buffered express", preempt_before));
  if (express_bytes > HalfBytes || preempt_bytes > HalfBytes)
    tb_fail("more than a half of the ingress buffer was held");
  if (express_bytes < HalfBytes / 2 || preempt_bytes < HalfBytes / 2)
    tb_fail("less than half of each half of the ingress buffer was used");
  rx_drain(20_000);
  rx_check_counters("after the full buffer");
  if (rx_missed_room[0] == 0 || rx_missed_room[1] == 0) tb_fail("no frame was dropped for room");

  // Phase 2: line-rate traffic into a fabric that takes a word in three cycles
  u_rx_sink.ready_percent = 33;
  express_bytes = 0;
  for (int unsigned n = 0; n < 120; n++) begin
    int unsigned len;
    len = $urandom_range(1524, 60);
    if ($urandom_range(1)) begin
      rx_send(rx_express(len));
    end else begin
      omp_rx_ref_pkg::random_cuts(len, 0, 3, sizes);
      rx_preemptable(len, sizes, packets);
      rx_interleave(packets, 1, 300);
    end
    express_bytes += len;
  end
  rx_wait_source(20_000);
  u_rx_sink.ready_percent = 100;
  rx_finish(40_000);
endtask

// Cut-through of express frames and store-and-forward of preemptable ones
task automatic test_rx_cut_through();
  rx_mpacket_t express;
  rx_mpacket_t bad;
  rx_mpacket_t packets[$];
  int unsigned sizes[$];
  int unsigned index;

  rx_setup(Speed10G);
  apb_write(RegIngCtrl, 32'h0000_1001);

  // Express frames leave before their end, a bad one with error
  express = rx_express(1200);
  bad = rx_express(1200);
  rx_flip_crc(bad);
  sizes = '{400, 400};
  rx_preemptable(1200, sizes, packets);
  index = rx_seen.size();
  rx_send(express);
  rx_send(bad);
  rx_interleave(packets, 0, 0);
  rx_drain(20_000);
  if (rx_seen.size() != index + 3) begin
    tb_fail($sformatf("%0d frames taken, expected 3 with the bad one", rx_seen.size() - index));
  end else begin
    if (rx_seen[index].first_cycle >= express.end_cycle)
      tb_fail("express frame did not cut through to the fabric");
    if (rx_seen[index].first_cycle <= express.word_cycles[2+15])
      tb_fail("express frame left before CUT_THRESHOLD words had arrived");
    if (!rx_seen[index+1].error) tb_fail("bad cut-through frame ended without error");
    if (rx_seen[index+2].first_cycle <= packets[2].end_cycle)
      tb_fail("preemptable frame left before its last fragment ended");
  end
  rx_check_counters("with cut-through");

  // Store-and-forward: no bad frame leaves
  apb_write(RegIngCtrl, 32'h0000_0800);
  rx_ref.cut_through = 1'b0;
  express = rx_express(1200);
  bad = rx_express(1200);
  bad.error_at = 900;
  index = rx_seen.size();
  rx_send(express);
  rx_send(bad);
  bad = rx_express(1000);
  rx_flip_crc(bad);
  rx_send(bad);
  rx_drain(20_000);
  if (rx_seen.size() != index + 1) begin
    tb_fail($sformatf("%0d frames taken, expected 1", rx_seen.size() - index));
  end else if (rx_seen[index].first_cycle <= express.end_cycle) begin
    tb_fail("express frame left before its end without cut-through");
  end
  rx_finish(20_000);
endtask

// Reset in mid-traffic, then an mPacket whose /S/ is taken in the first
// cycle after the internal reset ends
task automatic test_rx_reset();
  rx_mpacket_t packets[$];
  rx_mpacket_t first;
  int unsigned sizes[$];
  int unsigned after_reset;
  int unsigned rise_cycle;

  rx_setup(Speed10G);
  apb_write(RegIngCtrl, 32'h0000_1001);
  for (int unsigned n = 0; n < 30; n++) begin
    rx_send(rx_express($urandom_range(600, 60)));
    omp_rx_ref_pkg::random_cuts(800, 0, 3, sizes);
    rx_preemptable(800, sizes, packets);
    rx_interleave(packets, 1, 200);
  end
  u_rx_sink.ready_percent = 50;
  while (u_rx_sink.frame_count < 6) @(posedge clk);
  while (u_rx_source.current == null ||
         u_rx_source.current.pre[6] == Sfd || u_rx_source.current.pre[5] == 8'h55)
    @(posedge clk);
  wait_cycles(10);

  // Reset, and what was in flight is gone
  @(negedge clk);
  rst_n = 1'b0;
  u_rx_source.queue.delete();
  rx_scoring = 1'b0;
  rx_clear_score();
  u_rx_source.start_edge = 1;
  first = rx_express(200);
  rx_send(first);
  repeat (8) @(posedge clk);
  do @(negedge clk); while (!u_rx_source.ce_ahead(2));
  rx_scored = u_rx_sink.frames.size();
  after_reset = rx_seen.size();
  rx_scoring = 1'b1;
  rise_cycle = u_rx_source.cycle;
  rst_n = 1'b1;
  repeat (3) @(posedge clk);
  u_rx_source.start_edge = 0;

  // Driven at the second edge after the rise, so taken at the third
  if (first.start_cycle != rise_cycle + 1)
    tb_fail(
        $sformatf(
        "first /S/ after reset driven at cycle %0d, expected %0d", first.start_cycle, rise_cycle + 1
        ));
  u_rx_sink.ready_percent = 100;

  reg_expect(RegIngCtrl, 32'h0000_0801, "ING_CTRL after reset");
  for (int unsigned n = 0; n < 4; n++) begin
    rx_send(rx_express($urandom_range(300, 60)));
    omp_rx_ref_pkg::random_cuts(500, 0, 2, sizes);
    rx_preemptable(500, sizes, packets);
    rx_interleave(packets, 1, 100);
  end
  rx_finish(40_000);
  if (rx_seen.size() <= after_reset ||
      rx_seen[after_reset].data != first.body[0:first.body.size()-5])
    tb_fail("the mPacket started in the first cycle after reset was not received first");
endtask

// The port's own transmitter on the loop, with the verify handshake or
// with verification disabled (+VERIFY=0)
task automatic test_rx_loopback();
  omp_speed_e speed;
  int unsigned add_frag_size;
  logic [31:0] status;
  int unsigned waited;
  int unsigned starts;
  int unsigned fragmented;
  int unsigned first_taken;
  logic [31:0] fragments_sent;

  speed = tx_speed_arg();
  add_frag_size = tx_plusarg("AFS", 0);
  rx_setup(speed);
  u_rx_source.loopback = 1'b1;
  if (tx_plusarg("VERIFY", 1) == 0) begin
    tx_preemption(8'h0F, 1'b1, 1'b1, add_frag_size, 1);
    tx_wait_preempt_active(1'b1, 50_000);
  end else begin
    tx_preemption(8'h0F, 1'b1, 1'b0, add_frag_size, 1);
    waited = 0;
    do begin
      wait_cycles(200);
      waited += 210;
      reg_read(RegMmStatus, status);
    end while (status[2:0] == 3'd2 && waited < 50_000);
    if (status[2:0] != 3'd3) tb_fail($sformatf("VERIFY_STATUS %0d, expected 3", status[2:0]));
    if (!status[4]) tb_fail("PREEMPT_ACTIVE low after verification succeeded");
    if (verify_seen != 1 || respond_seen != 1) begin
      tb_fail($sformatf(
              "%0d verify and %0d respond mPackets on the loop, expected one each",
              verify_seen,
              respond_seen
              ));
    end
  end

  // Preemptable frames now go with SMD-S and come back reassembled. The
  // wire order decides the order at the fabric, so the sink is scored
  // against the monitor's frames at the end.
  rx_scoring  = 1'b0;
  first_taken = u_rx_sink.frames.size();
  for (int unsigned n = 0; n < 40; n++) begin
    tb_frame frame;
    if (n % 2 == 0) frame = make_frame($urandom_range(3), $urandom_range(1500, 300));
    else frame = make_frame($urandom_range(7, 4), $urandom_range(200, 20));
    tx_pace(frame.tc, frame.len(), 3000, 20);
    send_frame(frame);
  end
  wait_all_sent(400_000);
  wait_cycles(RxSettleCycles);

  starts = 0;
  foreach (mpackets[i]) if (mpackets[i].kind == KindStart) starts++;
  fragmented = 0;
  foreach (mpackets[i]) if (mpackets[i].error_coded) rx_ref.count(omp_rx_ref_pkg::CntCodeError);
  foreach (seen[i]) begin
    if (seen[i].error_coded) begin
      if (!seen[i].preemptable && rx_ref.cut_through)
        rx_ref.expect_frame(seen[i].data, 1'b0, 1'b1, $sformatf("looped frame %0d", seen[i].id));
      continue;
    end
    rx_ref.expect_frame(seen[i].data, seen[i].preemptable, 1'b0, $sformatf(
                        "looped frame %0d", seen[i].id));
    if (seen[i].preemptable) begin
      rx_ref.count(omp_rx_ref_pkg::CntRxPreempt);
      if (seen[i].fragments > 1) begin
        rx_ref.count(omp_rx_ref_pkg::CntAssemblyOk);
        fragmented++;
      end
    end else begin
      rx_ref.count(omp_rx_ref_pkg::CntRxExpress);
    end
  end
  if (starts != 20) tb_fail($sformatf("%0d SMD-S mPackets, expected 20", starts));
  reg_read(RegFragCountTx, fragments_sent);
  repeat (fragments_sent) rx_ref.count(omp_rx_ref_pkg::CntFragCountRx);
  for (int unsigned i = first_taken; i < u_rx_sink.frames.size(); i++)
    rx_score(u_rx_sink.frames[i]);
  rx_scored  = u_rx_sink.frames.size();
  rx_scoring = 1'b1;
  $display("loop: %0d frames on the wire, %0d of them fragmented, %0d continuations", seen.size(),
           fragmented, fragments_sent);
  rx_finish(40_000);
endtask

// A partner that never answers, and an SMD-R after the failure
task automatic test_rx_verify_no_response();
  logic [31:0] status;
  int unsigned started;
  int unsigned ms_cycles;

  watchdog_cycles = cycle + 4_000_000;
  ms_cycles = 533_333;
  rx_setup(Speed10G);
  tx_preemption(8'h0F, 1'b1, 1'b0, 0, 1);
  started = cycle;

  // The partner sends frames but no SMD-R
  fork
    while (cycle - started < 3 * ms_cycles + 20_000) begin
      rx_send(rx_express($urandom_range(600, 60)));
      wait_cycles($urandom_range(20_000, 5_000));
    end
    begin
      forever begin
        wait_cycles(5000);
        reg_read(RegMmStatus, status);
        if (status[2:0] != 3'd2 || cycle - started > 5 * ms_cycles) break;
      end
    end
  join
  if (status[2:0] != 3'd4) tb_fail($sformatf("VERIFY_STATUS %0d, expected 4", status[2:0]));
  if (verify_seen != 3) tb_fail($sformatf("%0d verify mPackets, expected 3", verify_seen));

  // An SMD-R after the failure changes nothing
  rx_send(omp_rx_ref_pkg::verify_mpacket(SmdR, "late respond"));
  rx_wait_source(10_000);
  wait_cycles(2000);
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd4 || status[4])
    tb_fail($sformatf("MM_STATUS 0x%08h after a late SMD-R, expected failed and inactive", status));
  rx_finish(20_000);
endtask

// VERIFY_DISABLE set with preemption on, an SMD-V answered meanwhile, and
// verification from the start each time the bit is cleared
task automatic test_rx_verify_disable();
  logic [31:0] status;
  int unsigned waited;

  rx_setup(Speed10G);
  tx_preemption(8'h0F, 1'b1, 1'b1, 0, 1);
  wait_cycles(20);
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd5 || !status[4])
    tb_fail($sformatf("MM_STATUS 0x%08h at enable, expected disabled and active", status));

  // No verify mPackets while disabled
  wait_cycles(25_000);
  if (verify_seen != 0)
    tb_fail($sformatf("%0d verify mPackets with VERIFY_DISABLE set", verify_seen));

  // The partner verifies us
  rx_send(omp_rx_ref_pkg::verify_mpacket(SmdV, "verify"));
  rx_wait_source(10_000);
  waited = 0;
  while (respond_seen == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(2000);
  if (respond_seen != 1)
    tb_fail($sformatf("%0d SMD-R sent for one SMD-V with VERIFY_DISABLE set", respond_seen));
  if (verify_seen != 0)
    tb_fail($sformatf("%0d verify mPackets with VERIFY_DISABLE set", verify_seen));

  // Cleared twice, with VERIFY_DISABLE set again in between. Each clear
  // must start a new verification, not restore the earlier success.
  for (int unsigned round = 1; round <= 2; round++) begin
    if (round == 2) begin
      tx_preemption(8'h0F, 1'b1, 1'b1, 0, 1);
      wait_cycles(20);
      reg_read(RegMmStatus, status);
      if (status[2:0] != 3'd5 || !status[4])
        tb_fail($sformatf(
                "MM_STATUS 0x%08h on VERIFY_DISABLE again, expected disabled and active", status));
    end

    tx_preemption(8'h0F, 1'b1, 1'b0, 0, 1);
    reg_read(RegMmStatus, status);
    if (status[2:0] != 3'd2 || status[4])
      tb_fail($sformatf(
              "MM_STATUS 0x%08h after clear %0d, expected verifying and inactive", status, round));
    tx_wait_verify_seen(round, 20_000);
    if (verify_seen != round)
      tb_fail($sformatf(
              "%0d verify mPackets after clear %0d, expected %0d", verify_seen, round, round));

    rx_send(omp_rx_ref_pkg::verify_mpacket(SmdR, $sformatf("respond %0d", round)));
    rx_wait_source(10_000);
    wait_cycles(200);
    reg_read(RegMmStatus, status);
    if (status[2:0] != 3'd3 || !status[4])
      tb_fail($sformatf(
              "MM_STATUS 0x%08h after SMD-R %0d, expected succeeded and active", status, round));
    wait_cycles(2000);
    if (verify_seen != round || respond_seen != 1)
      tb_fail($sformatf(
              "%0d verify and %0d respond mPackets after SMD-R %0d, expected %0d and 1",
              verify_seen,
              respond_seen,
              round,
              round
              ));
  end
  rx_finish(20_000);
endtask

// A reassembly left open by an abandoned frame is discarded at the next
// SMD-S, and the frame after it is delivered
task automatic test_rx_model_abandoned_open();
  rx_mpacket_t a[$];
  rx_mpacket_t b[$];
  int unsigned sizes[$];

  rx_setup(tx_speed_arg());
  rx_good_traffic();
  rx_three_fragments(900, a);
  rx_send(a[0]);
  rx_send(a[1]);
  rx_send(rx_express(200));
  rx_send(rx_express(64));

  // The partner abandoned the frame, and a whole one follows
  sizes.delete();
  rx_preemptable(300, sizes, b);
  rx_send(b[0]);
  rx_three_fragments(900, b);
  rx_interleave(b, 1, 100);

  // Abandoned again, then a fragmented frame follows
  rx_three_fragments(900, a);
  rx_send(a[0]);
  rx_three_fragments(900, b);
  rx_interleave(b, 1, 100);

  // The counters are checked against the model, which must see both discards
  if (rx_ref.count_min[omp_rx_ref_pkg::CntAssemblyError] != 2)
    tb_fail("the model did not discard both open frames");
  rx_finish(40_000);
endtask

// Owed SMD-R mPackets are kept up to three and go out back to back at the
// next gap, and one owed when PREEMPT_ENABLE is cleared is never sent
task automatic test_rx_respond_owed();
  localparam int unsigned LongLen = 1500;
  // From the /T/ of an SMD-V to its request, with room to spare
  localparam int unsigned RxVerifyCycles = 20;
  logic [31:0] status;
  rx_mpacket_t verify;
  rx_mpacket_t verifies[$];
  tb_frame frames[$];
  tb_frame frame;
  int unsigned started;
  int unsigned clearing;
  int unsigned cleared;
  int unsigned responds;
  int unsigned respond_start;
  int first;
  string order;

  rx_setup(Speed10G);
  tx_preemption(8'h0F, 1'b1, 1'b1, 0, 1);
  tx_wait_preempt_active(1'b1, 10_000);
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd5) tb_fail($sformatf("VERIFY_STATUS %0d, expected 5", status[2:0]));

  // Four SMD-V while two long express frames go out
  started = cycle;
  repeat (2) begin
    frames.push_back(make_frame(5, LongLen));
    send_frame(frames[$]);
  end
  tx_wait_wire_word(KindExpress, 2, started, "first long frame");
  for (int unsigned i = 0; i < 4; i++) begin
    verifies.push_back(omp_rx_ref_pkg::verify_mpacket(SmdV, $sformatf("verify %0d", i)));
    rx_send(verifies[i]);
  end
  rx_wait_source(2_000);
  wait_all_sent(20_000);
  wait_cycles(500);

  // The first frame, three SMD-R, then the second frame
  first = -1;
  respond_start = 0;
  responds = 0;
  foreach (mpackets[i]) begin
    if (mpackets[i].kind == KindExpress && mpackets[i].id == frames[0].id) first = i;
    if (mpackets[i].kind == KindRespond) begin
      if (responds == 0) respond_start = mpackets[i].start_cycle;
      responds++;
    end
  end
  if (responds != 3) tb_fail($sformatf("%0d SMD-R for four SMD-V while busy, expected 3", responds));
  if (first < 0) begin
    tb_fail("the first long frame is missing from the wire");
  end else begin
    order = "";
    for (int i = first; i < mpackets.size() && i <= first + 4; i++)
      order = {order, " ", mpackets[i].kind.name()};
    $display(
        "respond owed: frame %0d on the wire at cycles %0d to %0d, SMD-V taken at %0d to %0d, first SMD-R at %0d, wire order%s",
        frames[0].id, mpackets[first].start_cycle, mpackets[first].end_cycle,
        verifies[0].end_cycle + 1, verifies[3].end_cycle + 1, respond_start, order);
    if (verifies[0].end_cycle <= mpackets[first].start_cycle)
      tb_fail("the first SMD-V arrived before the long frame started");
    if (responds != 0 && verifies[3].end_cycle + RxVerifyCycles >= respond_start)
      tb_fail("the last SMD-V arrived too close to the first SMD-R");
    if (order != " KindExpress KindRespond KindRespond KindRespond KindExpress" ||
        mpackets[first+4].id != frames[1].id)
      tb_fail({"from the first long frame on the wire shows", order});
  end

  // One SMD-V on an idle link
  responds = respond_seen;
  rx_send(omp_rx_ref_pkg::verify_mpacket(SmdV, "verify idle"));
  rx_wait_source(2_000);
  wait_cycles(1000);
  if (respond_seen != responds + 1)
    tb_fail($sformatf("%0d SMD-R for one SMD-V on an idle link", respond_seen - responds));

  // PREEMPT_ENABLE cleared with an SMD-R owed
  // The write goes RxVerifyCycles after the SMD-V ends, and the long frame
  // must still be on the wire when it lands.
  responds = respond_seen;
  started = cycle;
  frame = make_frame(5, LongLen);
  send_frame(frame);
  tx_wait_wire_word(KindExpress, 2, started, "long frame before the disable");
  verify = omp_rx_ref_pkg::verify_mpacket(SmdV, "verify before the disable");
  rx_send(verify);
  rx_wait_source(2_000);
  wait_cycles(RxVerifyCycles);
  clearing = cycle;
  tx_preemption(8'h0F, 1'b0, 1'b1, 0, 1);
  cleared = cycle;
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd5 || status[4])
    tb_fail($sformatf("MM_STATUS 0x%08h after the disable, expected disabled and inactive", status));
  if (verify.end_cycle + RxVerifyCycles > clearing)
    tb_fail("the SMD-V was not taken before the disable");

  // No SMD-R while disabled, and frames still go
  send_frame(make_frame(5, 200));
  wait_all_sent(5_000);
  foreach (seen[i]) begin
    if (seen[i].id != frame.id) continue;
    $display(
        "respond owed: SMD-V taken at %0d, PREEMPT_ENABLE clear by %0d (MM_STATUS 0x%08h), frame %0d on the wire at %0d to %0d",
        verify.end_cycle + 1, cleared, status, frame.id, seen[i].start_cycle, seen[i].end_cycle);
    if (seen[i].end_cycle <= cleared)
      tb_fail($sformatf("the long frame ended at cycle %0d, before the disable at %0d",
                        seen[i].end_cycle, cleared));
  end
  wait_cycles(10_000);
  if (respond_seen != responds)
    tb_fail($sformatf("%0d SMD-R sent with PREEMPT_ENABLE clear", respond_seen - responds));

  // Enabled again, the cleared response stays gone
  tx_preemption(8'h0F, 1'b1, 1'b1, 0, 1);
  tx_wait_preempt_active(1'b1, 10_000);
  wait_cycles(2000);
  if (respond_seen != responds)
    tb_fail($sformatf("%0d SMD-R sent after PREEMPT_ENABLE was set again", respond_seen - responds));
  rx_send(omp_rx_ref_pkg::verify_mpacket(SmdV, "verify after the enable"));
  rx_wait_source(2_000);
  wait_cycles(1000);
  if (respond_seen != responds + 1)
    tb_fail($sformatf("%0d SMD-R for one SMD-V after the enable", respond_seen - responds));
  rx_finish(20_000);
endtask

// The partner answers our SMD-V, a later SMD-R is ignored, and the
// partner's SMD-V gets exactly one SMD-R
task automatic test_rx_model_late_respond();
  logic [31:0] status;
  int unsigned responds;

  rx_setup(Speed10G);
  tx_preemption(8'h0F, 1'b1, 1'b0, 0, 1);
  tx_wait_verify_seen(1, 20_000);
  if (verify_seen == 0) tb_fail("no verify mPacket sent");
  rx_send(omp_rx_ref_pkg::verify_mpacket(SmdR, "respond"));
  rx_wait_source(10_000);
  wait_cycles(200);
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd3 || !status[4])
    tb_fail($sformatf("MM_STATUS 0x%08h after the SMD-R, expected succeeded and active", status));

  // Late SMD-R mPackets, and express traffic beside them
  repeat (3) begin
    rx_send(omp_rx_ref_pkg::verify_mpacket(SmdR, "late respond"));
    rx_send(rx_express($urandom_range(300, 60)));
  end
  rx_wait_source(20_000);
  wait_cycles(1000);
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd3 || !status[4])
    tb_fail($sformatf("MM_STATUS 0x%08h after late SMD-R mPackets, expected succeeded", status));
  if (verify_seen != 1) tb_fail($sformatf("%0d verify mPackets, expected 1", verify_seen));

  // The partner verifies us
  responds = respond_seen;
  rx_send(omp_rx_ref_pkg::verify_mpacket(SmdV, "verify"));
  rx_wait_source(10_000);
  wait_cycles(2000);
  if (respond_seen != responds + 1)
    tb_fail($sformatf("%0d SMD-R sent for one SMD-V", respond_seen - responds));
  rx_finish(20_000);
endtask

// The partner answers our first verify mPacket after its timer has run out,
// while the second one waits behind a long express frame. Verification
// succeeds and the owed verify mPacket is not sent.
task automatic test_rx_verify_answer_owed();
  localparam int unsigned MsCycles = 533_333;
  localparam int unsigned LeadCycles = 64;
  localparam int unsigned AnswerCycles = 40;
  logic [31:0] status;
  rx_mpacket_t respond;
  wire_frame busy;
  tb_frame probe;
  int unsigned first_verify;
  int unsigned second_verify;
  int unsigned expiry;
  int unsigned latency;
  int unsigned sent;
  int unsigned answered;

  watchdog_cycles = cycle + 1_000_000;
  rx_setup(Speed10G);

  // First verify mPacket, left unanswered
  tx_preemption(8'h0F, 1'b1, 1'b0, 0, 1);
  tx_wait_verify_seen(1, 20_000);
  if (verify_seen == 0) begin
    tb_fail("no verify mPacket sent");
    return;
  end
  first_verify = mpackets[$].start_cycle;
  expiry = first_verify + MsCycles;

  // Fabric to wire time of a long frame on an idle link
  probe = make_frame(7, 1500);
  sent  = cycle;
  send_frame(probe);
  wait_all_sent(20_000);
  latency = seen[$].start_cycle - sent;

  // Long express frames, the first one starting just before the expiry.
  // The second verify mPacket is owed from the expiry and waits for it.
  if (cycle + latency + LeadCycles < expiry) wait_cycles(expiry - latency - LeadCycles - cycle);
  repeat (3) send_frame(make_frame($urandom_range(7, 4), 1500));

  // The answer while that mPacket is owed
  if (cycle < expiry + AnswerCycles) wait_cycles(expiry + AnswerCycles - cycle);
  respond = omp_rx_ref_pkg::verify_mpacket(SmdR, "late respond");
  sent = cycle;
  rx_send(respond);
  do reg_read(RegMmStatus, status); while (status[2:0] == 3'd2 && cycle - sent < 2000);
  answered = cycle;
  if (status[2:0] != 3'd3 || !status[4])
    tb_fail($sformatf("MM_STATUS 0x%08h after the late SMD-R, expected succeeded and active",
                      status));
  wait_all_sent(20_000);

  // Order on the wire, with no second verify mPacket
  second_verify = 0;
  foreach (mpackets[i])
  if (mpackets[i].kind == KindVerify && mpackets[i].start_cycle > first_verify) begin
    second_verify = mpackets[i].start_cycle;
    break;
  end
  busy = null;
  foreach (seen[i]) if (seen[i].start_cycle < expiry && seen[i].end_cycle > expiry) busy = seen[i];
  if (busy == null) tb_fail("no frame on the wire when the verify timer ran out");
  else if (busy.end_cycle <= answered) tb_fail("the express frame ended before the SMD-R was taken");
  if (respond.start_cycle <= expiry)
    tb_fail($sformatf("SMD-R started %0d cycles before the verify timer ran out",
                      expiry - respond.start_cycle));
  if (second_verify != 0)
    tb_fail($sformatf("a second verify mPacket at cycle %0d after the SMD-R was taken at %0d",
                      second_verify, answered));
  $display(
      "answer owed: verify at %0d, expiry %0d, fabric to wire %0d, frame %0d to %0d, SMD-R sent at %0d, %0d to %0d, succeeded by %0d, second verify %0d",
      first_verify, expiry, latency, busy == null ? 0 : busy.start_cycle,
      busy == null ? 0 : busy.end_cycle, sent, respond.start_cycle, respond.end_cycle, answered,
      second_verify);
  rx_finish(20_000);
endtask

// One error in an mPacket, or none. Returns 0 when the mPacket is to be lost.
function automatic bit rx_corrupt(input rx_mpacket_t packet, input int unsigned error_percent);
  if ($urandom_range(99) >= error_percent) return 1'b1;
  case ($urandom_range(
      4
  ))
    0: rx_flip_crc(packet);
    1: packet.error_at = $urandom_range(packet.body.size() - 1);
    2: packet.pre[$urandom_range(4)] = 8'h5D;
    3: begin
      if (packet.pre[5] == 8'h55) packet.pre[6] = 8'h5A;
      else rx_flip_crc(packet);
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// Random traffic with random errors, optionally into a slow fabric
task automatic test_rx_random();
  omp_speed_e speed;
  int unsigned frames;
  int unsigned error_percent;
  int unsigned ready_percent;
  rx_mpacket_t packets[$];
  int unsigned sizes[$];

  speed = tx_speed_arg();
  frames = tx_plusarg("FRAMES_N", 400);
  error_percent = tx_plusarg("ERROR_PERCENT", 8);
  ready_percent = tx_plusarg("READY_PERCENT", 100);
  rx_setup(speed);
  u_rx_sink.ready_percent = ready_percent;
  rx_ref.room_unknown = ready_percent < 100;

  for (int unsigned n = 0; n < frames; n++) begin
    int unsigned len;
    len = $urandom_range(3) == 0 ? $urandom_range(1524, 60) : $urandom_range(300, 60);
    if ($urandom_range(2) == 0) begin
      rx_mpacket_t express;
      express = rx_express(len);
      express.gap_bytes = rx_random_gap();
      if ($urandom_range(99) < error_percent / 4) rx_send(rx_express($urandom_range(1600, 1530)));
      else if (rx_corrupt(express, error_percent)) rx_send(express);
    end else begin
      omp_rx_ref_pkg::random_cuts(len, $urandom_range(3), 6, sizes);
      if (sizes.size() != 0 && $urandom_range(99) < error_percent / 4) sizes[0] = 40;
      rx_preemptable(len, sizes, packets);
      foreach (packets[i]) begin
        packets[i].gap_bytes = rx_random_gap();
        // A short fragment carries no second error
        if (packets[i].body.size() < 64) rx_send(packets[i]);
        else if (rx_corrupt(packets[i], error_percent)) rx_send(packets[i]);
        if ($urandom_range(99) < error_percent / 4) rx_send(packets[i].copy());
        if (i + 1 < packets.size() && $urandom_range(1) == 0)
          rx_send(rx_express($urandom_range(200, 60)));
      end
    end
  end
  rx_wait_source(20_000);
  u_rx_sink.ready_percent = 100;
  rx_finish(40_000);
endtask

// Start words that cut an mPacket or carry a control character

function automatic omp_xgmii_t rx_lanes(input logic [7:0] l0, input logic [7:0] l1,
                                        input logic [7:0] l2, input logic [7:0] l3,
                                        input logic [3:0] ctrl);
  omp_xgmii_t word;
  word.data = {l3, l2, l1, l0};
  word.ctrl = ctrl;
  return word;
endfunction

// Words of an mPacket as the link partner sends it. With cut_bytes set only
// that many bytes go out, /S/ included, and the next start word follows at
// once. A control character in lane fault_lane (1 to 3) of the start word
// replaces a preamble byte, and /T/ there ends the mPacket.
function automatic void rx_raw_words(input rx_mpacket_t packet, input int cut_bytes,
                                     input int unsigned fault_lane, input logic [7:0] fault,
                                     ref omp_xgmii_t words[$]);
  omp_xgmii_t raw[$];
  logic [7:0] lanes[4];
  logic [3:0] ctrl;
  int unsigned lane;

  lanes = '{XgmiiStart, packet.pre[0], packet.pre[1], packet.pre[2]};
  ctrl  = 4'b0001;
  if (fault_lane != 0) begin
    lanes[fault_lane] = fault;
    ctrl[fault_lane]  = 1'b1;
    if (fault == XgmiiTerminate) begin
      for (int unsigned i = fault_lane + 1; i < 4; i++) begin
        lanes[i] = XgmiiIdle;
        ctrl[i]  = 1'b1;
      end
      words.push_back(rx_lanes(lanes[0], lanes[1], lanes[2], lanes[3], ctrl));
      repeat (3) words.push_back(XgmiiIdleWord);
      return;
    end
  end
  raw.push_back(rx_lanes(lanes[0], lanes[1], lanes[2], lanes[3], ctrl));
  raw.push_back(rx_lanes(packet.pre[3], packet.pre[4], packet.pre[5], packet.pre[6], 4'b0000));

  lane = 0;
  ctrl = '0;
  foreach (packet.body[i]) begin
    lanes[lane] = packet.body[i];
    lane++;
    if (lane == 4) begin
      raw.push_back(rx_lanes(lanes[0], lanes[1], lanes[2], lanes[3], 4'b0000));
      lane = 0;
    end
  end
  lanes[lane] = XgmiiTerminate;
  ctrl[lane]  = 1'b1;
  for (int unsigned i = lane + 1; i < 4; i++) begin
    lanes[i] = XgmiiIdle;
    ctrl[i]  = 1'b1;
  end
  raw.push_back(rx_lanes(lanes[0], lanes[1], lanes[2], lanes[3], ctrl));
  repeat (3) raw.push_back(XgmiiIdleWord);

  if (cut_bytes >= 0) raw = raw[0:cut_bytes/4-1];
  foreach (raw[i]) words.push_back(raw[i]);
endfunction

// Hand words to the link partner once it is idle, so they follow its last
// mPacket in order
task automatic rx_send_words(input omp_xgmii_t words[$]);
  rx_wait_source(20_000);
  foreach (words[i]) u_rx_source.words.push_back(words[i]);
endtask

function automatic string rx_control_name(input logic [7:0] control);
  if (control == XgmiiTerminate) return "/T/";
  if (control == XgmiiError) return "/E/";
  return $sformatf("0x%02h", control);
endfunction

// A good mPacket refused at a start word that carries a control character
function automatic void rx_refused(input int unsigned fault_lane, input logic [7:0] fault,
                                   ref omp_xgmii_t words[$]);
  rx_mpacket_t packet;
  packet = rx_express($urandom_range(200, 60));
  rx_raw_words(packet, -1, fault_lane, fault, words);
  rx_ref.refused_start(fault);
endfunction

// Express frames (+MAC=0) or preemptable fragments (+MAC=1) cut after 8, 12
// or 40 bytes by a start word with /T/, /E/ or 0x9C in lane 1, 2 or 3, after
// the same start words on an idle line
task automatic test_rx_start_fault();
  logic [7:0] controls[3];
  int unsigned cuts[3];
  bit preemptable;
  int unsigned case_index;

  controls = '{XgmiiTerminate, XgmiiError, 8'h9C};
  cuts = '{8, 12, 40};
  preemptable = tx_plusarg("MAC", 0) != 0;
  rx_setup(tx_speed_arg());
  rx_good_traffic();

  // Outside an mPacket
  foreach (controls[k]) begin
    for (int unsigned lane = 1; lane < 4; lane++) begin
      omp_xgmii_t words[$];
      words.delete();
      rx_refused(lane, controls[k], words);
      rx_send_words(words);
      rx_send(rx_express($urandom_range(200, 60)));
      rx_drain(20_000);
      rx_check_counters($sformatf("after %s in lane %0d on an idle line", rx_control_name(
                        controls[k]), lane));
    end
  end

  // Inside an mPacket
  case_index = 0;
  foreach (cuts[j]) begin
    foreach (controls[k]) begin
      for (int unsigned lane = 1; lane < 4; lane++) begin
        omp_xgmii_t words[$];
        rx_mpacket_t packets[$];
        rx_mpacket_t victim;
        rx_mpacket_t cut_copy;
        string what;
        bit continuation;

        words.delete();
        continuation = 1'b0;
        if (preemptable) begin
          rx_three_fragments(700, packets);
          continuation = case_index % 2 == 1;
          if (continuation) rx_send(packets[0]);
          victim = continuation ? packets[1] : packets[0];
        end else begin
          victim = rx_express($urandom_range(300, 100));
        end
        what = $sformatf(
            "%s cut after %0d bytes by %s in lane %0d",
            preemptable ? (continuation ? "continuation" : "first fragment") : "express frame",
            cuts[j],
            rx_control_name(controls[k]),
            lane
        );

        // The cut mPacket ends with a code error, then the refused one
        rx_raw_words(victim, cuts[j], 0, 8'h00, words);
        cut_copy = victim.copy();
        cut_copy.error_at = cuts[j] > 8 ? cuts[j] - 8 - 1 : 0;
        rx_ref.receive(cut_copy);
        rx_refused(lane, controls[k], words);
        rx_send_words(words);

        // The rest of the frame is orphaned, and good traffic follows
        if (preemptable) begin
          for (int unsigned i = continuation ? 2 : 1; i < packets.size(); i++) rx_send(packets[i]);
        end
        rx_send(rx_express($urandom_range(200, 60)));
        begin
          rx_mpacket_t whole[$];
          int unsigned sizes[$];
          sizes.delete();
          rx_preemptable($urandom_range(200, 60), sizes, whole);
          rx_send(whole[0]);
        end
        rx_drain(20_000);
        rx_check_counters({"after the ", what});
        case_index++;
      end
    end
  end
  rx_finish(20_000);
endtask

task automatic run_rx_test(input string name, output bit found);
  found = 1'b1;
  if (name.substr(0, 12) == "rx_interleave") test_rx_interleave();
  else if (name.substr(0, 9) == "rx_err_all") test_rx_error("all");
  else if (name.substr(0, 6) == "rx_err_") test_rx_error(name.substr(7, name.len() - 1));
  else if (name == "rx_backpressure") test_rx_backpressure();
  else if (name == "rx_cut_through") test_rx_cut_through();
  else if (name.substr(0, 7) == "rx_reset") test_rx_reset();
  else if (name.substr(0, 10) == "rx_loopback") test_rx_loopback();
  else if (name == "rx_verify_no_response") test_rx_verify_no_response();
  else if (name == "rx_verify_disable") test_rx_verify_disable();
  else if (name.substr(0, 22) == "rx_model_abandoned_open") test_rx_model_abandoned_open();
  else if (name == "rx_respond_owed") test_rx_respond_owed();
  else if (name == "rx_model_late_respond") test_rx_model_late_respond();
  else if (name == "rx_verify_answer_owed") test_rx_verify_answer_owed();
  else if (name.substr(0, 8) == "rx_random") test_rx_random();
  else if (name.substr(0, 13) == "rx_start_fault") test_rx_start_fault();
  else found = 1'b0;
endtask
