// Stream identification, stream filter, stream gate and FRER tests, included in tb_top

typedef omp_cls_ref_pkg::cls_frame cls_frame_t;
typedef omp_cls_ref_pkg::sg_entry_t cls_sg_entry_t;
typedef omp_cls_ref_pkg::sg_state_t cls_sg_state_t;
typedef omp_cls_ref_pkg::filter_t cls_filter_t;

// A frame's header or end, in wire order
typedef struct {
  bit is_end;
  cls_frame_t frame;
  rx_mpacket_t packet;
  int unsigned header_word;
} cls_event_t;

localparam int unsigned ClsRingSize = 65536;
localparam logic [47:0] ClsSourceMac = 48'h02_00_00_00_00_AA;
localparam int unsigned ClsDrainCycles = 40_000;

omp_cls_ref_pkg::cls_model cls_ref = new();
cls_event_t cls_events[$];
cls_frame_t cls_expect[2][$];
bit cls_scoring;
int unsigned cls_scored;
int unsigned cls_delivered[2];
int unsigned cls_decided;
int unsigned cls_checked;
int unsigned cls_reset_lost;
int unsigned cls_frame_number;
longint cls_ns_ring[ClsRingSize];
longint unsigned cls_express_keys[$];

// PTP time in each cycle, for arrival times
always @(posedge clk) cls_ns_ring[cycle%ClsRingSize] = time_ns_count;

// Cycle in which the latest CAM word write completes
longint unsigned cls_cam_done_cycle;
bit cls_cam_writing;

// Cycle at whose end the latest SG_CTRL write takes effect
longint cls_ctrl_done_cycle;
bit cls_ctrl_writing;

// Decisions and scoring wait while a test works out an order from the ports
bit cls_hold;

// Frames

function automatic void cls_frame_bytes(input logic [47:0] da, input int vlan, input int pcp,
                                        input int rtag_seq, input int unsigned len,
                                        ref byte unsigned data[$]);
  logic [15:0] tci;
  int unsigned id;
  data.delete();
  for (int i = 5; i >= 0; i--) data.push_back(da[8*i+:8]);
  for (int i = 5; i >= 0; i--) data.push_back(ClsSourceMac[8*i+:8]);
  if (vlan >= 0) begin
    tci = {3'(pcp), 1'b0, 12'(vlan)};
    data.push_back(8'h81);
    data.push_back(8'h00);
    data.push_back(tci[15:8]);
    data.push_back(tci[7:0]);
  end
  if (rtag_seq >= 0) begin
    data.push_back(8'hF1);
    data.push_back(8'hC1);
    data.push_back(8'h00);
    data.push_back(8'h00);
    data.push_back(8'((rtag_seq >> 8) & 8'hFF));
    data.push_back(8'(rtag_seq & 8'hFF));
  end
  id = next_frame_id++;
  data.push_back(TagEtherType[15:8]);
  data.push_back(TagEtherType[7:0]);
  for (int i = 3; i >= 0; i--) data.push_back(8'(id >> (8 * i)));
  data.push_back(8'h00);
  while (data.size() < len) data.push_back(byte'($urandom));
endfunction

// mPacket word that completes the header (two start words come first)
function automatic int unsigned cls_header_word(input byte unsigned data[$]);
  omp_cls_ref_pkg::cls_hdr_t header;
  header = omp_cls_ref_pkg::parse_header(data);
  return 2 + 3 + int'(header.vlan_valid) + int'(header.rtag_valid);
endfunction

function automatic cls_frame_t cls_new_frame(input byte unsigned data[$], input bit preemptable,
                                             input bit good, input string label);
  cls_frame_t frame;
  frame = new();
  frame.data = data;
  frame.preemptable = preemptable;
  frame.good = good;
  frame.label = label;
  return frame;
endfunction

function automatic void cls_push(input rx_mpacket_t packet, input cls_frame_t frame,
                                 input bit first, input bit last);
  if (first)
    cls_events.push_back('{is_end: 1'b0, frame: frame, packet: packet,
                         header_word: cls_header_word(frame.data)});
  u_rx_source.queue.push_back(packet);
  if (last) cls_events.push_back('{is_end: 1'b1, frame: frame, packet: packet, header_word: 0});
endfunction

function automatic cls_frame_t cls_express(input byte unsigned data[$], input bit good = 1'b1,
                                           input int unsigned gap = 12);
  rx_mpacket_t packet;
  cls_frame_t frame;
  string label;
  label  = $sformatf("express frame %0d", next_frame_id - 1);
  packet = omp_rx_ref_pkg::express_mpacket(data, label);
  if (!good) rx_flip_crc(packet);
  packet.gap_bytes = gap;
  frame = cls_new_frame(data, 1'b0, good, label);
  cls_push(packet, frame, 1'b1, 1'b1);
  return frame;
endfunction

// Preemptable frame as fragments, pushed by the caller
function automatic cls_frame_t cls_fragments(input byte unsigned data[$],
                                             input int unsigned sizes[$], input bit good,
                                             ref rx_mpacket_t packets[$]);
  string label;
  label = $sformatf("preemptable frame %0d", next_frame_id - 1);
  packets.delete();
  omp_rx_ref_pkg::fragment_frame(data, cls_frame_number, sizes, label, packets);
  cls_frame_number = (cls_frame_number + 1) % 4;
  if (!good) rx_flip_crc(packets[$]);
  return cls_new_frame(data, 1'b1, good, label);
endfunction

function automatic cls_frame_t cls_preemptable(input byte unsigned data[$], input bit good = 1'b1,
                                               input int unsigned gap = 12);
  rx_mpacket_t packets[$];
  int unsigned sizes  [$];
  cls_frame_t  frame;
  frame = cls_fragments(data, sizes, good, packets);
  packets[0].gap_bytes = gap;
  cls_push(packets[0], frame, 1'b1, 1'b1);
  return frame;
endfunction

// Preemptable frame cut in two with an express frame between the pieces
function automatic void cls_interleaved(input byte unsigned pdata[$], input bit pgood,
                                        input byte unsigned edata[$], input bit egood);
  rx_mpacket_t packets[$];
  int unsigned sizes  [$];
  cls_frame_t  frame;
  sizes = '{4 * ((pdata.size() / 2) / 4)};
  frame = cls_fragments(pdata, sizes, pgood, packets);
  cls_push(packets[0], frame, 1'b1, 1'b0);
  void'(cls_express(edata, egood));
  cls_push(packets[1], frame, 1'b0, 1'b1);
endfunction

// Model and scoreboard

// Cycle in which word i of an mPacket is on xgmii_rx_i with rx_ce_i high.
// The link partner records the edge at which it drives the word.
function automatic longint unsigned cls_taken_cycle(input rx_mpacket_t packet,
                                                    input int unsigned index);
  return longint'(packet.word_cycles[index]) + 1;
endfunction

// An express header in cycle h, resolved or still waiting
function automatic bit cls_express_key_at(input longint unsigned h);
  foreach (cls_express_keys[i]) if (cls_express_keys[i] == h) return 1'b1;
  foreach (cls_events[i]) begin
    if (cls_events[i].is_end || cls_events[i].frame.preemptable) continue;
    if (cls_events[i].packet.word_cycles.size() <= cls_events[i].header_word) continue;
    if (cls_taken_cycle(cls_events[i].packet, cls_events[i].header_word) + 3 == h) return 1'b1;
  end
  return 1'b0;
endfunction

// Decisions and ends in wire order. The arrival is the PTP time two cycles
// after the first data word is taken, and the header comes three cycles
// after its completing word. A preemptable key waits a cycle behind an
// express key of the same cycle.
function automatic void cls_resolve();
  while (cls_events.size() != 0) begin
    cls_event_t event_now;
    cls_frame_t frame;
    event_now = cls_events[0];
    frame = event_now.frame;
    if (!event_now.is_end) begin
      if (event_now.packet.word_cycles.size() <= event_now.header_word) break;
      if (cycle < cls_taken_cycle(event_now.packet, event_now.header_word) + 7) break;
      if (cls_cam_writing || cls_ctrl_writing || cls_hold) break;
      frame.arrival_cycle = cls_taken_cycle(event_now.packet, 2) + 2;
      frame.arrival_ns = cls_ns_ring[frame.arrival_cycle%ClsRingSize];
      frame.header_cycle = cls_taken_cycle(event_now.packet, event_now.header_word) + 3;
      frame.key_cycle = frame.header_cycle;
      if (frame.preemptable && cls_express_key_at(frame.header_cycle)) frame.key_cycle++;
      if (!frame.preemptable) begin
        cls_express_keys.push_back(frame.header_cycle);
        if (cls_express_keys.size() > 8) void'(cls_express_keys.pop_front());
      end
      cls_ref.decide(frame);
      cls_decided++;
    end else begin
      cls_ref.finish(frame);
      if (frame.delivered) cls_expect[frame.preemptable].push_back(frame);
      else if (frame.decided) cls_checked++;
    end
    void'(cls_events.pop_front());
  end
endfunction

function automatic bit cls_fields_match(input cls_frame_t expect_frame, input rx_frame_t frame);
  return frame.stream_valid == expect_frame.stream_valid &&
      (!expect_frame.stream_valid || frame.stream == expect_frame.stream) &&
      frame.prio == expect_frame.prio && frame.seq_valid == expect_frame.seq_valid &&
      (!expect_frame.seq_valid || frame.seq == expect_frame.seq);
endfunction

function automatic void cls_score(input rx_frame_t frame);
  int unsigned mac;
  int found;
  cls_frame_t head;
  string what;
  mac  = frame.preemptable ? 1 : 0;
  what = rx_describe(frame);
  cls_resolve();
  if (frame.error) begin
    tb_fail({"frame with the error flag at the fabric: ", what});
    return;
  end
  found = -1;
  for (int i = 0; i < cls_expect[mac].size(); i++) begin
    if (cls_expect[mac][i].data == frame.data) begin
      found = i;
      break;
    end
  end
  if (found < 0) begin
    tb_fail({"unexpected ", what});
    return;
  end
  repeat (found) begin
    head = cls_expect[mac].pop_front();
    tb_fail({head.label, " lost, ", what, " came in its place"});
  end
  head = cls_expect[mac].pop_front();
  cls_delivered[mac]++;
  cls_checked++;
  if (!cls_fields_match(head, frame)) begin
    tb_fail($sformatf(
            "%s: stream_valid %0b stream %0d prio %0d seq_valid %0b seq %0d, expected %0b %0d %0d %0b %0d",
            head.label,
            frame.stream_valid,
            frame.stream,
            frame.prio,
            frame.seq_valid,
            frame.seq,
            head.stream_valid,
            head.stream,
            head.prio,
            head.seq_valid,
            head.seq
            ));
  end
endfunction

always @(posedge clk) begin
  if (cls_scoring && !cls_hold) begin
    cls_resolve();
    while (cls_scored < u_rx_sink.frames.size()) begin
      cls_score(u_rx_sink.frames[cls_scored]);
      cls_scored++;
    end
  end
end

task automatic cls_setup(input omp_speed_e speed);
  tx_set_speed(speed);
  u_rx_source.speed = speed;
  rx_scoring = 1'b0;
  cls_scoring = 1'b1;
  cls_scored = u_rx_sink.frames.size();
  cls_frame_number = 0;
  // Store and forward, so that a frame found bad never reaches the fabric
  apb_write(RegIngCtrl, 32'h0000_0800);
endtask

// Everything sent is through the model and the fabric
task automatic cls_drain(input int unsigned timeout_cycles = ClsDrainCycles);
  int unsigned waited;
  rx_wait_source(timeout_cycles);
  waited = 0;
  while ((cls_events.size() != 0 || cls_expect[0].size() != 0 || cls_expect[1].size() != 0) &&
         waited < timeout_cycles) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(300);
  if (cls_events.size() != 0) tb_fail($sformatf("%0d frames never decided", cls_events.size()));
  foreach (cls_expect[m, i]) tb_fail({cls_expect[m][i].label, " never reached the fabric"});
  cls_expect[0].delete();
  cls_expect[1].delete();
endtask

// Configuration, written to the design and the model

// One CAM word. The word changes at the end of the cycle before PREADY of
// the write, and the frames behind it wait until that cycle is known.
task automatic cls_cam_word(input int unsigned index, input int unsigned word,
                            input logic [31:0] value);
  cls_cam_writing = 1'b1;
  apb_write(omp_cls_ref_pkg::cam_addr(index, word), value);
  cls_cam_done_cycle = longint'(cycle) - 1;
  cls_ref.cam_write(index, word, value, cls_cam_done_cycle);
  cls_cam_writing = 1'b0;
endtask

task automatic cls_cam(input int unsigned index, input logic [47:0] da, input bit vlan_valid,
                       input int unsigned vid, input bit valid = 1'b1);
  cls_cam_word(index, 2, 32'd0);
  cls_cam_word(index, 0, da[47:16]);
  cls_cam_word(index, 1, {16'd0, da[15:0]});
  cls_cam_word(index, 2, {valid, 18'd0, vlan_valid, 12'(vid)});
endtask

task automatic cls_filter(input int unsigned handle, input int unsigned max_sdu = 0,
                          input bit block = 0, input int gate = -1, input int recov = -1,
                          input bit cut_through = 0);
  cls_filter_t f;
  f = '{
      max_sdu: max_sdu,
      block_oversize: block,
      cut_through: cut_through,
      gate: gate < 0 ? 0 : gate,
      gate_enable: gate >= 0,
      recov: recov < 0 ? 0 : recov,
      recov_enable: recov >= 0
  };
  apb_write(omp_cls_ref_pkg::filter_addr(handle), omp_cls_ref_pkg::filter_word(f));
  cls_ref.filter[handle] = f;
endtask

task automatic cls_recovery(input int unsigned func, input int unsigned history_length,
                            input bit take_no_sequence = 0, input int unsigned reset_ms = 0);
  cls_ref.frer[func].history_length = history_length;
  cls_ref.frer[func].take_no_sequence = take_no_sequence;
  cls_ref.frer[func].reset_ms = reset_ms;
  apb_write(omp_cls_ref_pkg::rcv_addr(func, omp_cls_ref_pkg::RcvCtrl),
            cls_ref.frer[func].ctrl_word());
endtask

// SG_CTRL changes at the end of the first cycle of the write's access phase,
// two cycles before PREADY, and the frames behind it wait until that cycle is
// known
task automatic cls_gate_ctrl(input int unsigned gate, input bit enabled,
                             input cls_sg_state_t state, input bit cir_enable);
  omp_cls_ref_pkg::sg_ctrl_t ctrl;
  ctrl = '{cycle: 0, enabled: enabled, admin: state, cir_enable: cir_enable};
  cls_ctrl_writing = 1'b1;
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgCtrl),
            omp_cls_ref_pkg::sg_ctrl_word(ctrl));
  cls_ctrl_done_cycle = longint'(cycle) - 2;
  cls_ref.gates[gate].set_admin(enabled, state, cir_enable,
                                cls_ns_ring[cls_ctrl_done_cycle%ClsRingSize],
                                cls_ctrl_done_cycle);
  cls_ctrl_writing = 1'b0;
endtask

task automatic cls_gate_admin(input int unsigned gate, input bit enabled, input bit open,
                              input int ipv = -1, input bit cir_enable = 0);
  cls_sg_state_t state;
  state = '{open: open, ipv_valid: ipv >= 0, ipv: ipv < 0 ? 3'd0 : 3'(ipv)};
  cls_gate_ctrl(gate, enabled, state, cir_enable);
  wait_cycles(200);
endtask

function automatic cls_sg_entry_t cls_entry(input bit open, input longint interval,
                                            input int ipv = -1);
  return '{open: open, ipv_valid: ipv >= 0, ipv: ipv < 0 ? 3'd0 : 3'(ipv), interval: interval};
endfunction

// Admin list and ConfigChange. The CCT read back must be the calculator's
// answer for the request time plus ConfigChangeMarginNs, for a request time
// inside the write's access; the model then runs the list from it.
task automatic cls_gate_list(input int unsigned gate, input cls_sg_entry_t entries[$],
                             input longint cycle_ns, input longint ext_ns, input longint base_ns,
                             output longint cct);
  omp_time_t base;
  omp_time_t read_cct;
  logic [31:0] word;
  longint request_early;
  longint request_late;
  longint candidate;
  bit matched;
  base = ns_to_time(base_ns);
  foreach (entries[j]) begin
    apb_write(omp_cls_ref_pkg::sg_admin_entry_addr(gate, j, 0), {
              24'd0, entries[j].ipv_valid, entries[j].ipv, 3'd0, entries[j].open});
    apb_write(omp_cls_ref_pkg::sg_admin_entry_addr(gate, j, 1), 32'(entries[j].interval));
  end
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminListLen), entries.size());
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminCycleTime), 32'(cycle_ns));
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminCycleExt), 32'(ext_ns));
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminBaseNs), base.ns);
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminBaseSecLo), base.sec[31:0]);
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminBaseSecHi), {
            16'd0, base.sec[47:32]});
  request_early = now_ns();
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgConfigChange), 1);
  request_late = now_ns();
  wait_cycles(400);
  reg_read(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgCctNs), word);
  read_cct.ns = word;
  reg_read(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgCctSecLo), word);
  read_cct.sec[31:0] = word;
  reg_read(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgCctSecHi), word);
  read_cct.sec[47:32] = word[15:0];
  cct = longint'(read_cct.sec) * NsPerSecond + longint'(read_cct.ns);
  matched = 1'b0;
  for (longint r = request_early; r <= request_late; r++) begin
    candidate = omp_cls_ref_pkg::config_change_time(base_ns, cycle_ns, r + ConfigChangeMarginNs);
    if (candidate == cct) matched = 1'b1;
  end
  $display("stream gate %0d: config change requested at %0d to %0d ns, CCT %0d ns", gate,
           request_early, request_late, cct);
  if (!matched) begin
    tb_fail($sformatf(
            "stream gate %0d: CCT %0d is no cycle boundary at or after the request (base %0d, cycle %0d)",
            gate,
            cct,
            base_ns,
            cycle_ns
            ));
    cct = omp_cls_ref_pkg::config_change_time(base_ns, cycle_ns,
                                              request_late + ConfigChangeMarginNs);
  end
  cls_ref.gates[gate].add_list(cct, base_ns, cycle_ns, ext_ns, entries);
endtask

// Counters against the model

task automatic cls_check_stream(input int unsigned handle, input string when);
  logic [31:0] value;
  longint unsigned low;
  longint unsigned high;
  string line;
  line = "";
  for (int unsigned c = 0; c < omp_cls_ref_pkg::NumStreamCounters; c++) begin
    reg_read(omp_cls_ref_pkg::stream_counter_addr(handle, c), value);
    line = {line, $sformatf(" %s %0d", omp_cls_ref_pkg::stream_counter_name(c), value)};
    low  = cls_ref.stream_count_min[handle][c];
    high = cls_ref.stream_count_max[handle][c];
    if (value < low || value > high) begin
      tb_fail($sformatf(
              "%s: %s[%0d] is %0d, expected %0d to %0d",
              when,
              omp_cls_ref_pkg::stream_counter_name(
                  c
              ),
              handle,
              value,
              low,
              high
              ));
    end
  end
  $display("stream %0d %s:%s", handle, when, line);
  reg_read(omp_cls_ref_pkg::stream_status_addr(handle), value);
  if (value[0] != cls_ref.blocked[handle])
    tb_fail($sformatf(
            "%s: BLOCKED[%0d] is %0b, expected %0b", when, handle, value[0], cls_ref.blocked[handle]
            ));
endtask

task automatic cls_check_recovery(input int unsigned func, input string when);
  logic [31:0] value;
  longint unsigned expected_value;
  string line;
  omp_cls_ref_pkg::frer_func model;
  model = cls_ref.frer[func];
  line  = "";
  for (int unsigned c = 0; c < omp_cls_ref_pkg::NumRcvCounters; c++) begin
    reg_read(omp_cls_ref_pkg::rcv_counter_addr(func, c), value);
    expected_value = model.count[c];
    line = {line, $sformatf(" %s %0d", omp_cls_ref_pkg::rcv_counter_name(c), value)};
    if (value != expected_value) begin
      tb_fail($sformatf(
              "%s: %s[%0d] is %0d, expected %0d",
              when,
              omp_cls_ref_pkg::rcv_counter_name(
                  c
              ),
              func,
              value,
              expected_value
              ));
    end
  end
  $display("recovery %0d %s:%s", func, when, line);
  reg_read(omp_cls_ref_pkg::rcv_addr(func, omp_cls_ref_pkg::RcvState), value);
  if (value[31] != model.take_any || (!model.take_any && value[15:0] != model.recov_seq)) begin
    tb_fail($sformatf(
            "%s: RCV_STATE[%0d] is 0x%08h, expected TakeAny %0b RecovSeqNum %0d",
            when,
            func,
            value,
            model.take_any,
            model.recov_seq
            ));
  end
  if (!model.take_any) begin
    // Bits past the history length are not compared
    reg_read(omp_cls_ref_pkg::rcv_addr(func, omp_cls_ref_pkg::RcvHistory), value);
    if (model.length() < 32) value &= (32'd1 << model.length()) - 1;
    if (value != model.history)
      tb_fail($sformatf(
              "%s: RCV_HISTORY[%0d] is 0x%08h, expected 0x%08h", when, func, value, model.history));
  end
endtask

task automatic cls_expect_irq(input int unsigned bit_index, input bit expected_value,
                              input string when);
  logic [31:0] value;
  reg_read(RegIrqStatus, value);
  if (value[bit_index] != expected_value)
    tb_fail($sformatf(
            "%s: IRQ_STATUS[%0d] is %0b, expected %0b",
            when,
            bit_index,
            value[bit_index],
            expected_value
            ));
endtask

// Common end of a classifier test
task automatic cls_finish(input int unsigned handles[$], input int unsigned funcs[$]);
  cls_drain();
  foreach (handles[i]) cls_check_stream(handles[i], "at the end");
  foreach (funcs[i]) cls_check_recovery(funcs[i], "at the end");
  if (u_rx_sink.error_count != 0)
    tb_fail($sformatf("%0d fabric protocol errors", u_rx_sink.error_count));
  if (cls_checked + cls_reset_lost != cls_decided)
    tb_fail($sformatf("%0d frames decided, %0d checked and %0d lost with a reset", cls_decided,
                      cls_checked, cls_reset_lost));
  $display("classifier: %0d express and %0d preemptable frames delivered, %0d unchecked",
           cls_delivered[0], cls_delivered[1], cls_decided - cls_checked - cls_reset_lost);
  if (cls_reset_lost != 0)
    $display("classifier: %0d frames lost with a reset, none of them at the fabric after it",
             cls_reset_lost);
endtask

// Arrival lead from pushing an mPacket to an idle source to its arrival time
function automatic longint cls_lead_ns(input omp_speed_e speed);
  return longint'((3 * ce_period_cycles(speed) + 4) * ClockPeriodPs / 1000);
endfunction

// Send once the source is idle and the arrival will fall at about at_ns
task automatic cls_wait_until(input longint at_ns);
  while (u_rx_source.busy()) @(posedge clk);
  while (now_ns() < at_ns - cls_lead_ns(u_rx_source.speed)) @(posedge clk);
endtask

// Tests

localparam logic [47:0] ClsDaA = 48'h01_1B_19_00_00_01;
localparam logic [47:0] ClsDaB = 48'h02_00_5E_10_20_30;
localparam logic [47:0] ClsDaC = 48'h02_00_5E_10_20_31;

// Hits, misses, lowest index, tagged and untagged entries
task automatic test_cls_ident();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  cls_setup(tx_speed_arg());
  cls_cam(5, ClsDaA, 1'b0, 0);
  cls_cam(9, ClsDaA, 1'b1, 100);
  cls_cam(3, ClsDaA, 1'b1, 100);
  cls_cam(7, ClsDaB, 1'b1, 200);
  cls_cam(127, ClsDaC, 1'b0, 0);
  cls_cam(0, ClsDaC, 1'b1, 5, 1'b0);
  handles = '{0, 3, 5, 7, 9, 127};
  foreach (handles[i]) cls_filter(handles[i]);

  for (int unsigned n = 0; n < 120; n++) begin
    logic [47:0] da;
    int vlan;
    int rtag;
    int unsigned pick;
    pick = $urandom_range(5);
    if (pick < 2) da = ClsDaA;
    else if (pick < 3) da = ClsDaB;
    else if (pick < 4) da = ClsDaC;
    else if (pick < 5) da = {ClsDaA[47:8], 8'h77};
    else da = {8'h02, 32'($urandom), 8'h77};
    case ($urandom_range(
        4
    ))
      0: vlan = -1;
      1: vlan = 100;
      2: vlan = 200;
      3: vlan = 5;
      default: vlan = $urandom_range(4094, 1);
    endcase
    rtag = $urandom_range(1) ? $urandom_range(65535) : -1;
    cls_frame_bytes(da, vlan, $urandom_range(7), rtag, $urandom_range(300, 60), data);
    if ($urandom_range(1)) void'(cls_express(data));
    else void'(cls_preemptable(data));
  end
  cls_finish(handles, funcs);
  if (cls_ref.stream_count_min[9][omp_cls_ref_pkg::StreamMatching] != 0)
    tb_fail("model: entry 9 matched behind entry 3");
endtask

// A CAM entry rewritten while frames of its stream arrive
task automatic test_cls_cam_rewrite();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  cls_setup(tx_speed_arg());
  cls_cam(20, ClsDaA, 1'b1, 10);
  cls_cam(21, ClsDaB, 1'b1, 10);
  handles = '{20, 21};
  foreach (handles[i]) cls_filter(handles[i]);
  for (int unsigned round = 0; round < 6; round++) begin
    // A steady stream to both addresses while entry 20 moves between them
    fork
      for (int unsigned n = 0; n < 60; n++) begin
        cls_frame_bytes(n % 2 ? ClsDaA : ClsDaB, 10, 3, n, $urandom_range(120, 60), data);
        void'(cls_express(data));
        while (u_rx_source.queue.size() > 2) @(posedge clk);
      end
      begin
        wait_cycles($urandom_range(600, 100));
        cls_cam(20, round % 2 ? ClsDaA : ClsDaB, 1'b1, 10);
      end
    join
  end
  cls_finish(handles, funcs);
endtask

// Oversize frames, with and without BLOCK_OVERSIZE
task automatic test_cls_max_sdu();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  cls_setup(tx_speed_arg());
  apb_write(RegIrqStatus, 32'hFFFF_FFFF);
  cls_cam(1, ClsDaA, 1'b0, 0);
  cls_cam(2, ClsDaB, 1'b0, 0);
  cls_filter(1, 200, 1'b0);
  cls_filter(2, 300, 1'b1);
  handles = '{1, 2};

  // Lengths around the limit on both MACs, no blocking
  for (int i = 0; i < 6; i++) begin
    int unsigned len;
    len = i == 0 ? 150 : i == 1 ? 199 : i == 2 ? 200 : i == 3 ? 201 : i == 4 ? 400 : 200;
    cls_frame_bytes(ClsDaA, -1, 0, -1, len, data);
    void'(cls_express(data));
    cls_frame_bytes(ClsDaA, -1, 0, -1, len, data);
    void'(cls_preemptable(data));
  end
  cls_drain();
  cls_check_stream(1, "without blocking");
  cls_expect_irq(omp_cls_ref_pkg::IrqStreamBlocked, 1'b0, "without blocking");

  // The stream blocks on its first oversize frame
  cls_frame_bytes(ClsDaB, -1, 0, -1, 300, data);
  void'(cls_express(data));
  cls_frame_bytes(ClsDaB, -1, 0, -1, 301, data);
  void'(cls_preemptable(data, 1'b1, 200));
  for (int unsigned n = 0; n < 6; n++) begin
    cls_frame_bytes(ClsDaB, -1, 0, -1, $urandom_range(290, 60), data);
    if (n % 2) void'(cls_express(data));
    else void'(cls_preemptable(data));
  end
  cls_drain();
  cls_check_stream(2, "blocked");
  cls_expect_irq(omp_cls_ref_pkg::IrqStreamBlocked, 1'b1, "blocked");

  // W1C on the status and the interrupt opens the stream again
  apb_write(omp_cls_ref_pkg::stream_status_addr(2), 1);
  cls_ref.blocked[2] = 1'b0;
  apb_write(RegIrqStatus, 32'(1) << omp_cls_ref_pkg::IrqStreamBlocked);
  cls_expect_irq(omp_cls_ref_pkg::IrqStreamBlocked, 1'b0, "after W1C");
  for (int unsigned n = 0; n < 4; n++) begin
    cls_frame_bytes(ClsDaB, -1, 0, -1, $urandom_range(290, 60), data);
    void'(cls_express(data));
  end
  cls_finish(handles, funcs);
endtask

// Frames sent at random points of a gate schedule
task automatic cls_gate_traffic(input int unsigned gate, input logic [47:0] da,
                                input longint from_ns, input longint to_ns,
                                input int unsigned frames);
  byte unsigned data[$];
  longint at;
  for (int unsigned n = 0; n < frames; n++) begin
    at = from_ns + longint'(n) * (to_ns - from_ns) / frames + $urandom_range(400);
    cls_wait_until(at);
    cls_frame_bytes(da, $urandom_range(1) ? 300 : -1, $urandom_range(7), -1, $urandom_range(200, 60
                    ), data);
    if ($urandom_range(1)) void'(cls_express(data));
    else void'(cls_preemptable(data));
  end
endtask

// Gates opening and closing, IPV, a config change with its base in the
// past, a change inside the extension window, a backward time step
task automatic test_cls_gates();
  int unsigned handles[$];
  int unsigned funcs[$];
  cls_sg_entry_t list_a[$];
  cls_sg_entry_t list_b[$];
  cls_sg_entry_t list_c[$];
  longint cct;
  longint start;
  longint base;
  longint cycle_a;
  logic [31:0] value;
  cls_setup(tx_speed_arg());
  apb_write(RegIrqStatus, 32'hFFFF_FFFF);
  cls_cam(4, ClsDaA, 1'b0, 0);
  cls_cam(6, ClsDaA, 1'b1, 300);
  cls_filter(4, 0, 1'b0, 2);
  cls_filter(6, 0, 1'b0, 2);
  handles = '{4, 6};

  // Admin state before any list: closed with an IPV, then open
  cls_gate_admin(2, 1'b1, 1'b0, 5);
  cls_gate_traffic(2, ClsDaA, now_ns() + 2000, now_ns() + 20_000, 8);
  cls_drain();
  cls_gate_admin(2, 1'b1, 1'b1, 6);
  cls_gate_traffic(2, ClsDaA, now_ns() + 2000, now_ns() + 20_000, 8);
  cls_drain();
  cls_check_stream(4, "admin state");

  // First list with its base in the future, so CCT is the base
  cycle_a = 20_000;
  list_a = '{
      cls_entry(1, 5000, 1),
      cls_entry(0, 4000),
      cls_entry(1, 6000, -1),
      cls_entry(0, 5000, 7)
  };
  base = now_ns() + 60_000;
  cls_gate_list(2, list_a, cycle_a, 3000, base, cct);
  if (cct != base) tb_fail($sformatf("CCT %0d for a base %0d in the future", cct, base));
  cls_gate_traffic(2, ClsDaA, now_ns() + 1000, cct + 5 * cycle_a, 60);
  cls_drain();
  cls_check_stream(4, "first list");
  cls_expect_irq(omp_cls_ref_pkg::IrqSgChanged, 1'b1, "first list");
  reg_read(omp_cls_ref_pkg::sg_addr(2, omp_cls_ref_pkg::SgOperListLen), value);
  if (value != list_a.size()) tb_fail($sformatf("SG_OPER_LIST_LEN %0d", value));

  // Change with the base in the past
  list_b = '{cls_entry(0, 3000), cls_entry(1, 9000, 2), cls_entry(0, 2000, 4), cls_entry(1, 1000)};
  start  = now_ns();
  cls_gate_list(2, list_b, 15_000, 4000, 0, cct);
  cls_gate_traffic(2, ClsDaA, start, cct + 4 * 15_000, 60);
  cls_drain();
  cls_check_stream(4, "base in the past");

  // A change whose CCT lies inside the extension window after an old cycle
  // start: the old cycle before that start runs on to the CCT in the state
  // of its end, which is open, where the skipped start would close it
  list_c = '{cls_entry(0, 3000), cls_entry(1, 12_000, 1)};
  start  = cls_ref.gates[2].epochs[$].floor_start(now_ns() + 40_000) + 2 * 15_000;
  cls_gate_list(2, list_c, 15_000, 0, start + 2500, cct);
  if (cct != start + 2500)
    tb_fail($sformatf("CCT %0d for a base %0d in the future", cct, start + 2500));
  cls_gate_traffic(2, ClsDaA, now_ns() + 1000, start - 2000, 10);
  for (longint t = start + 500; t < start + 2300; t += 600) begin
    byte unsigned data[$];
    cls_wait_until(t);
    cls_frame_bytes(ClsDaA, -1, 0, -1, 64, data);
    void'(cls_express(data));
  end
  cls_gate_traffic(2, ClsDaA, now_ns() + 1000, now_ns() + 3 * 15_000, 20);
  cls_drain();
  cls_check_stream(4, "change in the extension window");

  // Backward time step with every instance on a list. The step takes gates 2
  // and 15 from 7,400 ns into their common cycle, which is open, back to
  // 100 ns, which is closed, and each gets a frame as soon as its bound lets
  // it follow the new time. The other lists are in their last entry of 100 us
  // on both sides of the step, so each restart walks all 16 entries.
  begin
    cls_sg_entry_t list_d[$];
    cls_sg_entry_t list_long[$];
    int lengths[omp_cls_ref_pkg::NumGates];
    longint step_time_ns;
    longint step_from;
    longint step_at;
    cls_cam(10, ClsDaB, 1'b1, 301);
    cls_filter(10, 0, 1'b0, 15);
    handles.push_back(10);
    list_d = '{cls_entry(0, 7200), cls_entry(1, 7800, 2)};
    cls_gate_admin(15, 1'b1, 1'b1, -1);
    cls_gate_list(15, list_d, 15_000, 0, cls_ref.gates[2].epochs[$].base_ns, cct);
    list_long.delete();
    for (int j = 0; j < omp_cls_ref_pkg::GateDepth - 1; j++)
      list_long.push_back(cls_entry(j % 2, 1000, j % 8));
    list_long.push_back(cls_entry(1, 100_000, 7));
    base = now_ns() + 60_000;
    for (int unsigned g = 0; g < omp_cls_ref_pkg::NumGates; g++) begin
      lengths[g] = g == 2 ? list_c.size() : g == 15 ? list_d.size() : list_long.size();
      if (g == 2 || g == 15) continue;
      cls_gate_admin(g, 1'b1, 1'b1, -1);
      cls_gate_list(g, list_long, 115_000, 0, base, cct);
    end
    while (now_ns() < base + 24_000) @(posedge clk);
    step_time_ns = cls_ref.gates[2].epochs[$].floor_start(now_ns() + 2000) + 7400;
    if (step_time_ns < now_ns() + 2000) step_time_ns += 15_000;
    while (now_ns() < step_time_ns) @(negedge clk);
    step_from = cycle;
    time_step(-7_300);
    step_at = step_from + 1;
    wait_cycles(2);
    if (cls_step_cycle(step_from) != step_at)
      tb_fail($sformatf("step seen in cycle %0d, expected %0d", cls_step_cycle(step_from),
                        step_at));
    cls_after_step(step_at, lengths, '{2, 15}, '{ClsDaA, ClsDaB}, '{-1, 301}, '{1'b0, 1'b0},
                   "backward step");
  end
  cls_gate_traffic(2, ClsDaA, now_ns() + 1000, now_ns() + 4 * 15_000, 40);
  cls_drain();
  cls_check_stream(4, "after a backward step");
  cls_check_stream(6, "after a backward step");
  cls_check_stream(10, "after a backward step");

  // An interval below the shortest is refused
  list_b = '{cls_entry(1, 500), cls_entry(0, 14_500)};
  apb_write(RegIrqStatus, 32'hFFFF_FFFF);
  foreach (list_b[j]) begin
    apb_write(omp_cls_ref_pkg::sg_admin_entry_addr(2, j, 0), {31'd0, list_b[j].open});
    apb_write(omp_cls_ref_pkg::sg_admin_entry_addr(2, j, 1), 32'(list_b[j].interval));
  end
  apb_write(omp_cls_ref_pkg::sg_addr(2, omp_cls_ref_pkg::SgAdminListLen), 2);
  apb_write(omp_cls_ref_pkg::sg_addr(2, omp_cls_ref_pkg::SgConfigChange), 1);
  wait_cycles(400);
  reg_expect(omp_cls_ref_pkg::sg_addr(2, omp_cls_ref_pkg::SgConfigChangeError), 1,
             "SG_CONFIG_CHANGE_ERROR");
  cls_expect_irq(omp_cls_ref_pkg::IrqSgError, 1'b1, "refused change");
  cls_gate_traffic(2, ClsDaA, now_ns() + 1000, now_ns() + 2 * 15_000, 16);
  cls_finish(handles, funcs);
endtask

// One ConfigChange and nothing else, base +BASE_AHEAD ns ahead of now
// (0 puts it at time 0), admin gate enabled with +ENABLED
task automatic test_cls_gate_change_only();
  int unsigned handles[$];
  int unsigned funcs[$];
  cls_sg_entry_t entries[$];
  longint cct;
  longint ahead;
  cls_setup(tx_speed_arg());
  ahead = tx_plusarg("BASE_AHEAD", 60_000);
  if (tx_plusarg("ENABLED", 1)) cls_gate_admin(2, 1'b1, 1'b1);
  entries = '{cls_entry(1, 5000), cls_entry(0, 5000)};
  cls_gate_list(2, entries, 10_000, tx_plusarg("EXT", 0), ahead == 0 ? 0 : now_ns() + ahead, cct);
  wait_cycles(100_000);
  cls_finish(handles, funcs);
endtask

// CLOSED_INVALID_RX keeps the gate closed until it is cleared
task automatic test_cls_closed_invalid();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  logic [31:0] value;
  cls_setup(tx_speed_arg());
  cls_cam(8, ClsDaB, 1'b0, 0);
  cls_filter(8, 0, 1'b0, 11);
  handles = '{8};
  cls_gate_admin(11, 1'b1, 1'b0, -1, 1'b1);
  repeat (3) begin
    cls_frame_bytes(ClsDaB, -1, 0, -1, 100, data);
    void'(cls_express(data));
  end
  cls_drain();
  reg_read(omp_cls_ref_pkg::sg_addr(11, omp_cls_ref_pkg::SgStatus), value);
  if (!value[8]) tb_fail("CLOSED_INVALID_RX not set by a frame at a closed gate");

  // Open, but still closed by CLOSED_INVALID_RX
  cls_gate_admin(11, 1'b1, 1'b1, -1, 1'b1);
  repeat (3) begin
    cls_frame_bytes(ClsDaB, -1, 0, -1, 100, data);
    void'(cls_preemptable(data));
  end
  cls_drain();
  cls_check_stream(8, "closed by invalid rx");

  // W1C clears it and frames pass
  apb_write(omp_cls_ref_pkg::sg_addr(11, omp_cls_ref_pkg::SgStatus), 32'h100);
  cls_ref.gates[11].cir = 1'b0;
  reg_read(omp_cls_ref_pkg::sg_addr(11, omp_cls_ref_pkg::SgStatus), value);
  if (value[8]) tb_fail("CLOSED_INVALID_RX still set after W1C");
  repeat (4) begin
    cls_frame_bytes(ClsDaB, -1, 0, -1, 100, data);
    void'(cls_express(data));
  end
  cls_finish(handles, funcs);
endtask

// Two copies of a sequence, express and preemptable or both on one MAC,
// with losses, corruption, reordering, rogue numbers and tagless frames
task automatic test_cls_frer_recovery();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  byte unsigned copy[$];
  int unsigned seq;
  int unsigned frames;
  int unsigned history;
  int unsigned other_seq;
  cls_setup(tx_speed_arg());
  other_seq = $urandom_range(65535);
  frames = tx_plusarg("FRAMES_N", 300);
  history = tx_plusarg("HISTORY", 8);
  // Handles 10 and 11 share function 3; handle 12 has function 4 to itself
  cls_cam(10, ClsDaA, 1'b1, 40);
  cls_cam(11, ClsDaA, 1'b1, 41);
  cls_cam(12, ClsDaC, 1'b0, 0);
  cls_filter(10, 0, 1'b0, -1, 3);
  cls_filter(11, 0, 1'b0, -1, 3);
  cls_filter(12, 0, 1'b0, -1, 4);
  cls_recovery(3, history);
  cls_recovery(4, 4, 1'b1);
  cls_frer_directed();
  handles = '{10, 11, 12, 13};
  funcs = '{3, 4, 5};
  seq = $urandom_range(65535);
  for (int unsigned n = 0; n < frames; n++) begin
    int unsigned kind;
    int unsigned s;
    int unsigned len;
    bit first_good;
    // The first frame sets RecovSeqNum through TakeAny, so it is a plain one
    kind = n == 0 ? 19 : $urandom_range(19);
    s = seq;
    if (kind == 0) s = (seq + 1000) % 65536;  // rogue
    else if (kind == 1) s = (seq + 65536 - $urandom_range(history)) % 65536;  // old
    len = $urandom_range(1) ? $urandom_range(120, 60) : $urandom_range(600, 200);
    first_good = $urandom_range(9) != 0;
    cls_frame_bytes(ClsDaA, 40, 2, s, len, data);
    copy = data;
    copy[15] = 8'd41;
    case ($urandom_range(
        5
    ))
      0: void'(cls_express(data, first_good));
      1: void'(cls_preemptable(data, first_good));
      2: begin
        void'(cls_express(data, first_good));
        void'(cls_preemptable(copy));
      end
      3: begin
        void'(cls_preemptable(data, first_good));
        void'(cls_express(copy));
      end
      4: begin
        if (len >= 200) cls_interleaved(data, first_good, copy, 1'b1);
        else begin
          void'(cls_express(data, first_good));
          void'(cls_express(copy));
        end
      end
      default: begin
        void'(cls_preemptable(data, first_good));
        void'(cls_preemptable(copy));
      end
    endcase
    // Out of order: the next number now and this one again after it
    if (kind == 2) begin
      cls_frame_bytes(ClsDaA, 40, 2, (seq + 1) % 65536, 80, data);
      void'(cls_express(data));
      seq = (seq + 1) % 65536;
    end
    if (kind != 0 && kind != 1) seq = (seq + ($urandom_range(7) == 0 ? 2 : 1)) % 65536;

    // The second function, with tagless frames
    if ($urandom_range(3) == 0) begin
      cls_frame_bytes(ClsDaC, -1, 0, $urandom_range(3) == 0 ? -1 : int'(other_seq), 70, data);
      void'(cls_express(data));
      other_seq = (other_seq + 1) % 65536;
    end
  end
  cls_finish(handles, funcs);
endtask

// Hand-worked copies on function 5: a bad first copy and a good second,
// out of order, duplicates, a preemptable copy overtaken by an express one
// while it is on the wire, and a rogue number
task automatic cls_frer_directed();
  byte unsigned data[$];
  cls_frame_t frames[$];
  bit expected[$];
  string what;
  rx_mpacket_t packets[$];
  int unsigned sizes[$];
  cls_frame_t split;
  cls_cam(13, ClsDaB, 1'b1, 42);
  cls_filter(13, 0, 1'b0, -1, 5);
  cls_recovery(5, 8);
  cls_frame_bytes(ClsDaB, 42, 1, 100, 100, data);
  frames.push_back(cls_express(data, 1'b0));
  expected.push_back(1'b0);
  cls_frame_bytes(ClsDaB, 42, 1, 100, 100, data);
  frames.push_back(cls_preemptable(data));
  expected.push_back(1'b1);
  cls_frame_bytes(ClsDaB, 42, 1, 101, 100, data);
  frames.push_back(cls_preemptable(data, 1'b0));
  expected.push_back(1'b0);
  cls_frame_bytes(ClsDaB, 42, 1, 101, 100, data);
  frames.push_back(cls_express(data));
  expected.push_back(1'b1);
  cls_frame_bytes(ClsDaB, 42, 1, 103, 100, data);
  frames.push_back(cls_express(data));
  expected.push_back(1'b1);
  cls_frame_bytes(ClsDaB, 42, 1, 102, 100, data);
  frames.push_back(cls_preemptable(data));
  expected.push_back(1'b1);
  cls_frame_bytes(ClsDaB, 42, 1, 102, 100, data);
  frames.push_back(cls_express(data));
  expected.push_back(1'b0);

  // 104 passes its early decision, then its express copy ends first
  cls_frame_bytes(ClsDaB, 42, 1, 104, 400, data);
  sizes = '{200};
  split = cls_fragments(data, sizes, 1'b1, packets);
  cls_push(packets[0], split, 1'b1, 1'b0);
  cls_frame_bytes(ClsDaB, 42, 1, 104, 100, data);
  frames.push_back(cls_express(data));
  expected.push_back(1'b1);
  cls_push(packets[1], split, 1'b0, 1'b1);
  frames.push_back(split);
  expected.push_back(1'b0);
  cls_frame_bytes(ClsDaB, 42, 1, 2104, 100, data);
  frames.push_back(cls_express(data));
  expected.push_back(1'b0);
  cls_frame_bytes(ClsDaB, 42, 1, 105, 100, data);
  frames.push_back(cls_preemptable(data));
  expected.push_back(1'b1);
  cls_drain();
  foreach (frames[i]) begin
    if (frames[i].delivered != expected[i])
      tb_fail($sformatf(
              "model: directed copy %0d (%s) delivered %0b, worked by hand %0b",
              i,
              frames[i].label,
              frames[i].delivered,
              expected[i]
              ));
  end
  cls_check_recovery(5, "directed copies");
  if (cls_ref.frer[5].count[omp_cls_ref_pkg::RcvDiscarded] != 2 ||
      cls_ref.frer[5].count[omp_cls_ref_pkg::RcvRogue] != 1)
    tb_fail("model: directed copies give other than 2 DISCARDED and 1 ROGUE");
endtask

// Sequence wrap with a reset timeout armed, the timeout, TakeAny after it,
// and the software reset
task automatic test_cls_frer_timeout();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  cls_setup(tx_speed_arg());
  watchdog_cycles = cycle + 6_000_000;
  cls_cam(30, ClsDaB, 1'b0, 0);
  cls_filter(30, 0, 1'b0, -1, 9);
  cls_recovery(9, 16, 1'b0, 1);
  handles = '{30};
  funcs   = '{9};
  for (int unsigned n = 0; n < 16; n++) begin
    cls_frame_bytes(ClsDaB, -1, 0, (65528 + n) % 65536, 80, data);
    void'(cls_express(data));
    cls_frame_bytes(ClsDaB, -1, 0, (65528 + n) % 65536, 80, data);
    void'(cls_preemptable(data));
    wait_cycles(20_000);
  end
  cls_drain();
  cls_check_recovery(9, "across the wrap");

  // Idle for more than RESET_MS: the function resets and takes any number
  wait_cycles(2 * 533_333 + 20_000);
  cls_ref.frer[9].sequence_reset();
  cls_check_recovery(9, "after the timeout");
  for (int unsigned n = 0; n < 4; n++) begin
    cls_frame_bytes(ClsDaB, -1, 0, 30_000 + n / 2, 80, data);
    void'(cls_express(data));
  end
  cls_drain();
  cls_check_recovery(9, "TakeAny after the timeout");

  // Software reset
  apb_write(omp_cls_ref_pkg::rcv_addr(9, omp_cls_ref_pkg::RcvReset), 1);
  cls_ref.frer[9].sequence_reset();
  cls_check_recovery(9, "after RCV_RESET");
  cls_frame_bytes(ClsDaB, -1, 0, 5, 80, data);
  void'(cls_express(data));
  cls_drain();
  cls_check_recovery(9, "after RCV_RESET and a frame");

  // A counter write clears it
  apb_write(omp_cls_ref_pkg::rcv_counter_addr(9, omp_cls_ref_pkg::RcvResets), 0);
  cls_ref.frer[9].count[omp_cls_ref_pkg::RcvResets] = 0;
  apb_write(omp_cls_ref_pkg::stream_counter_addr(30, omp_cls_ref_pkg::StreamMatching), 0);
  cls_ref.stream_count_min[30][omp_cls_ref_pkg::StreamMatching] = 0;
  cls_ref.stream_count_max[30][omp_cls_ref_pkg::StreamMatching] = 0;
  cls_finish(handles, funcs);
endtask

// R-tags on fabric frames with seq_gen_valid, the wrap and the software reset
task automatic cls_send_generated(input int unsigned func, input int unsigned len,
                                  input bit with_tag);
  tb_frame frame;
  frame = make_frame($urandom_range(7), len);
  tx_pace(frame.tc, len + 6, 3000, 8);
  frame.wire_data = frame.data;
  if (with_tag) begin
    frame.seq_gen_valid = 1'b1;
    frame.seq_gen_idx   = func;
    cls_ref.generate_rtag(frame.wire_data, func);
  end
  send_frame(frame);
endtask

task automatic test_cls_frer_gen();
  tx_set_speed(tx_speed_arg());
  for (int unsigned n = 0; n < 60; n++) begin
    cls_send_generated($urandom_range(3), $urandom_range(1500, 20), $urandom_range(3) != 0);
  end
  wait_all_sent(200_000);
  for (int unsigned f = 0; f < 4; f++)
    reg_expect(omp_cls_ref_pkg::seq_gen_addr(f), 32'(cls_ref.gen_seq[f]), "SEQ_GEN");

  // Software reset in the middle of a sequence
  apb_write(omp_cls_ref_pkg::seq_gen_addr(1), 0);
  cls_ref.gen_seq[1] = 0;
  for (int unsigned n = 0; n < 5; n++) cls_send_generated(1, $urandom_range(300, 20), 1'b1);
  wait_all_sent(200_000);
  reg_expect(omp_cls_ref_pkg::seq_gen_addr(1), 5, "SEQ_GEN[1]");
endtask

// Function 63 from 0 round past 65535
task automatic test_cls_frer_gen_wrap();
  tx_set_speed(Speed10G);
  watchdog_cycles = cycle + 65_600 * 45 + 400_000;
  keep_mpackets   = 1'b0;
  apb_write(omp_cls_ref_pkg::seq_gen_addr(63), 32'h1234);
  cls_ref.gen_seq[63] = 0;
  reg_expect(omp_cls_ref_pkg::seq_gen_addr(63), 0, "SEQ_GEN[63] after a write");
  for (int unsigned n = 0; n < 65540; n++) begin
    if (n == 65530) wait_all_sent(400_000);
    if (n < 65530) begin
      // Advance the counter with short frames, checked in bulk
      cls_send_generated(63, 20, 1'b1);
      if (n % 1000 == 999) begin
        wait_all_sent(200_000);
        frame_by_id.delete();
      end
    end else begin
      cls_send_generated(63, $urandom_range(200, 20), 1'b1);
    end
  end
  wait_all_sent(200_000);
  reg_expect(omp_cls_ref_pkg::seq_gen_addr(63), 32'(cls_ref.gen_seq[63]),
             "SEQ_GEN[63] after the wrap");
endtask

// Decision latency at xgmii_rx_i to dec_o

// Per MAC: mPacket word holding each frame's last R-tag byte, and the
// cycles it was taken and the decision was registered
int unsigned cls_lat_target[2][$];
int unsigned cls_lat_take[2][$];
int unsigned cls_lat_dec[2][$];
int unsigned cls_lat_word;
int cls_lat_mac = -1;
int unsigned cls_lat_want;

always @(posedge clk) begin
  if (rst_n && rx_ce) begin
    if (xgmii_rx.ctrl[0] && xgmii_rx.data[7:0] == XgmiiStart) begin
      cls_lat_word = 0;
      cls_lat_mac  = -1;
    end else begin
      cls_lat_word++;
    end
    if (cls_lat_word == 1) begin
      if (xgmii_rx.data[31:24] == Sfd && xgmii_rx.data[23:16] == 8'h55) cls_lat_mac = 0;
      else if (omp_tb_pkg::code_index(
              xgmii_rx.data[31:24], SmdS
          ) >= 0 && xgmii_rx.data[23:16] == 8'h55)
        cls_lat_mac = 1;
      if (cls_lat_mac >= 0 && cls_lat_target[cls_lat_mac].size() != 0)
        cls_lat_want = cls_lat_target[cls_lat_mac].pop_front();
      else cls_lat_mac = -1;
    end
    if (cls_lat_mac >= 0 && cls_lat_word == cls_lat_want)
      cls_lat_take[cls_lat_mac].push_back(cycle);
  end
`ifdef OMP_CLS_PROBE
  for (int m = 0; m < NumMacs; m++)
  if (u_dut.u_ing_cls.dec_o[m].valid) cls_lat_dec[m].push_back(cycle);
`endif
end

task automatic test_cls_latency();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  omp_speed_e speed;
  int unsigned worst[2][2];
  int unsigned kinds[2][$];
  speed = tx_speed_arg();
  cls_setup(speed);
`ifndef OMP_CLS_PROBE
  tb_fail("the decision probe u_dut.u_ing_cls.dec_o is not compiled in (OMP_CLS_PROBE)");
`endif
  // Every stage in use: identification, gate, recovery
  cls_cam(40, ClsDaA, 1'b1, 77);
  cls_cam(41, ClsDaA, 1'b0, 0);
  cls_filter(40, 0, 1'b0, 3, 12);
  cls_filter(41, 0, 1'b0, 3, 13);
  cls_gate_admin(3, 1'b1, 1'b1, 4);
  cls_recovery(12, 32);
  cls_recovery(13, 32);
  handles = '{40, 41};
  funcs   = '{12, 13};
  foreach (cls_lat_take[m]) begin
    cls_lat_take[m].delete();
    cls_lat_dec[m].delete();
    cls_lat_target[m].delete();
  end
  for (int unsigned n = 0; n < 40; n++) begin
    bit ctag;
    bit preemptable;
    ctag = n % 2;
    preemptable = (n / 2) % 2;
    cls_frame_bytes(ClsDaA, ctag ? 77 : -1, 1, 100 + n, $urandom_range(200, 64), data);
    // Last R-tag byte: data byte 21 with a C-tag, 17 without
    cls_lat_target[preemptable].push_back(2 + (ctag ? 21 : 17) / 4);
    kinds[preemptable].push_back(ctag);
    if (preemptable) void'(cls_preemptable(data, 1'b1, $urandom_range(40, 12)));
    else void'(cls_express(data, 1'b1, $urandom_range(40, 12)));
  end
  cls_finish(handles, funcs);
  worst = '{'{0, 0}, '{0, 0}};
  for (int m = 0; m < 2; m++) begin
    if (cls_lat_dec[m].size() != cls_lat_take[m].size() || cls_lat_take[m].size() != kinds[m].size()) begin
      tb_fail($sformatf(
              "MAC %0d: %0d frames, %0d R-tag words seen, %0d decisions",
              m,
              kinds[m].size(),
              cls_lat_take[m].size(),
              cls_lat_dec[m].size()
              ));
      continue;
    end
    for (int i = 0; i < cls_lat_take[m].size(); i++) begin
      int unsigned latency;
      latency = cls_lat_dec[m][i] - cls_lat_take[m][i];
      if (cls_lat_dec[m][i] < cls_lat_take[m][i]) latency = 0;
      if (latency > worst[m][kinds[m][i]]) worst[m][kinds[m][i]] = latency;
    end
  end
  for (int m = 0; m < 2; m++) begin
    for (int k = 0; k < 2; k++) begin
      measure($sformatf(
              "cls_decision_%s_%s_%s",
              tx_speed_name(
                  speed
              ),
              m ? "preempt" : "express",
              k ? "ctag_rtag" : "rtag"
              ), worst[m][k], DecisionBudget);
    end
  end
endtask

// Back-to-back 64-byte frames both ways with every feature on
task automatic test_cls_b2b();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  int unsigned frames;
  logic [31:0] underruns;
  int unsigned rx_first;
  frames = tx_plusarg("FRAMES_N", 2000);
  watchdog_cycles = cycle + frames * 60 + 400_000;
  keep_mpackets = 1'b0;
  cls_setup(Speed10G);
  apb_write(RegEqCtrl, 32'h0001_0801);
  cls_cam(50, ClsDaB, 1'b0, 0);
  cls_filter(50, 0, 1'b0, 5, 20);
  cls_gate_admin(5, 1'b1, 1'b1, 3);
  cls_recovery(20, 32);
  handles = '{50};
  funcs = '{20};
  rx_first = u_rx_sink.frames.size();
  fork
    for (int unsigned n = 0; n < frames; n++) begin
      // 60 bytes with the R-tag, so 64 on the wire
      cls_frame_bytes(ClsDaB, -1, 0, n % 65536, 60, data);
      void'(cls_express(data));
      while (u_rx_source.queue.size() > 4) @(posedge clk);
    end
    for (int unsigned n = 0; n < frames; n++) begin
      tb_frame frame;
      frame = make_frame(0, 54);
      frame.ct_eligible = 1'b1;
      frame.wire_data = frame.data;
      frame.seq_gen_valid = 1'b1;
      frame.seq_gen_idx = 7;
      cls_ref.generate_rtag(frame.wire_data, 7);
      tx_pace(0, 54, 3000, 40);
      send_frame(frame);
      if (n % 1000 == 999) frame_by_id.delete();
    end
  join
  wait_all_sent(200_000);
  cls_finish(handles, funcs);
  reg_read(RegUnderrun, underruns);
  measure("cls_b2b_64_10g_underruns", longint'(underruns), 0);
  if (seen.size() != frames) tb_fail($sformatf("%0d of %0d frames sent", seen.size(), frames));
  if (u_rx_sink.frames.size() - rx_first != frames)
    tb_fail($sformatf("%0d of %0d frames received", u_rx_sink.frames.size() - rx_first, frames));
  else begin
    longint span;
    span = u_rx_sink.frames[$].first_cycle - u_rx_sink.frames[rx_first].first_cycle;
    $display("b2b receive: %0d frames in %0d cycles, %0.2f cycles a frame (line rate %0.2f)",
             frames, span, real'(span) / (frames - 1), 84.0 * 0.8 / ClockPeriodNs);
  end
endtask

// Reset in mid-traffic, then the first access after reset to each window
task automatic cls_after_reset(input int unsigned window);
  logic [31:0] value;
  logic slverr;
  logic [15:0] addr;
  logic [31:0] reset_value;
  case (window)
    0: begin
      addr = omp_cls_ref_pkg::cam_addr(0, 2);
      reset_value = 0;
    end
    1: begin
      addr = omp_cls_ref_pkg::filter_addr(0);
      reset_value = 0;
    end
    2: begin
      addr = omp_cls_ref_pkg::sg_addr(0, omp_cls_ref_pkg::SgCtrl);
      reset_value = 2;
    end
    3: begin
      addr = omp_cls_ref_pkg::rcv_addr(0, omp_cls_ref_pkg::RcvCtrl);
      reset_value = 32'h20;
    end
    default: begin
      addr = omp_cls_ref_pkg::seq_gen_addr(0);
      reset_value = 0;
    end
  endcase
  @(negedge clk);
  rst_n = 1'b0;
  u_rx_source.queue.delete();
  fab_queue.delete();
  expected.delete();
  fab_abort_requests++;
  repeat (6) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  apb_read(addr, value, slverr);
  if (slverr || value != reset_value)
    tb_fail($sformatf(
            "first access after reset to 0x%04h: 0x%08h%s, expected 0x%08h",
            addr,
            value,
            slverr ? " with PSLVERR" : "",
            reset_value
            ));
endtask

task automatic test_cls_reset();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  logic [31:0] value;
  logic slverr;
  cls_setup(Speed10G);
  cls_cam(60, ClsDaA, 1'b0, 0);
  cls_filter(60, 0, 1'b0, 1, 30);
  cls_gate_admin(1, 1'b1, 1'b1, 2);
  cls_recovery(30, 8);
  for (int unsigned n = 0; n < 60; n++) begin
    cls_frame_bytes(ClsDaA, -1, 0, n, $urandom_range(400, 60), data);
    if (n % 2) void'(cls_express(data));
    else void'(cls_preemptable(data));
  end
  u_rx_sink.ready_percent = 50;
  while (u_rx_sink.frame_count < 10) @(posedge clk);
  wait_cycles($urandom_range(40, 5));

  // Frames that ended at the fabric before the reset are scored, and every
  // other frame is gone with it
  cls_scoring = 1'b0;
  for (int unsigned w = 0; w < 5; w++) begin
    cls_after_reset(w);
    if (w == 0) begin
      while (cls_scored < u_rx_sink.frames.size()) begin
        cls_score(u_rx_sink.frames[cls_scored]);
        cls_scored++;
      end
      foreach (cls_events[i]) begin
        if (cls_events[i].is_end && cls_events[i].frame.decided) cls_reset_lost++;
      end
      cls_reset_lost += cls_expect[0].size() + cls_expect[1].size();
    end
  end
  u_rx_sink.ready_percent = 100;
  if (cls_scored != u_rx_sink.frames.size())
    tb_fail($sformatf("%0d frames reached the fabric after a reset",
                      u_rx_sink.frames.size() - cls_scored));
  cls_events.delete();
  cls_expect[0].delete();
  cls_expect[1].delete();
  cls_express_keys.delete();
  cls_ref.clear();

  // Reset values and undecoded words
  reg_expect(omp_cls_ref_pkg::cam_addr(60, 2), 0, "CAM_VLAN[60]");
  reg_expect(omp_cls_ref_pkg::filter_addr(60), 0, "STREAM_FILTER[60]");
  reg_expect(omp_cls_ref_pkg::stream_counter_addr(60, 0), 0, "STREAM_MATCHING[60]");
  reg_expect(omp_cls_ref_pkg::sg_addr(1, omp_cls_ref_pkg::SgStatus), 2, "SG_STATUS[1]");
  reg_expect(omp_cls_ref_pkg::sg_addr(1, omp_cls_ref_pkg::SgAdminListLen), 0,
             "SG_ADMIN_LIST_LEN[1]");
  reg_expect(omp_cls_ref_pkg::rcv_addr(30, omp_cls_ref_pkg::RcvCtrl), 32'h20, "RCV_CTRL[30]");
  reg_expect(omp_cls_ref_pkg::rcv_addr(30, omp_cls_ref_pkg::RcvHistory), 0, "RCV_HISTORY[30]");
  reg_read(omp_cls_ref_pkg::rcv_addr(30, omp_cls_ref_pkg::RcvState), value);
  if (!value[31]) tb_fail($sformatf("RCV_STATE[30] is 0x%08h after reset, TakeAny clear", value));
  reg_expect(omp_cls_ref_pkg::rcv_counter_addr(30, 0), 0, "PASSED[30]");
  reg_expect(omp_cls_ref_pkg::seq_gen_addr(0), 0, "SEQ_GEN[0]");
  for (int i = 0; i < 5; i++) begin
    logic [15:0] addr;
    case (i)
      0: addr = omp_cls_ref_pkg::cam_addr(3, 3);
      1: addr = omp_cls_ref_pkg::rcv_counter_addr(5, 7);
      2: addr = omp_cls_ref_pkg::BaseFilter;
      3: addr = omp_cls_ref_pkg::BaseFilter + 16'h0600;
      default: addr = omp_cls_ref_pkg::BaseStreamGate + 16'h004C;
    endcase
    apb_read(addr, value, slverr);
    if (!slverr) tb_fail($sformatf("undecoded word 0x%04h answered without PSLVERR", addr));
  end

  // Traffic from the clean state
  cls_setup(Speed10G);
  cls_cam(60, ClsDaA, 1'b0, 0);
  cls_filter(60, 0, 1'b0, 1, 30);
  cls_gate_admin(1, 1'b1, 1'b1, 2);
  cls_recovery(30, 8);
  handles = '{60};
  funcs   = '{30};
  for (int unsigned n = 0; n < 30; n++) begin
    cls_frame_bytes(ClsDaA, -1, 0, 1000 + n / 2, $urandom_range(400, 60), data);
    if (n % 3) void'(cls_express(data));
    else void'(cls_preemptable(data));
  end
  cls_finish(handles, funcs);
endtask

// Random streams, copies and losses against the model
task automatic test_cls_random();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  logic [47:0] addresses[4];
  int unsigned frames;
  int unsigned seqs[4];
  cls_setup(tx_speed_arg());
  frames = tx_plusarg("FRAMES_N", 500);
  foreach (addresses[i]) addresses[i] = {8'h02, 40'($urandom)};
  for (int unsigned h = 0; h < 8; h++) begin
    int unsigned index;
    // Distinct entries
    index = $urandom_range(127);
    foreach (handles[i]) if (handles[i] == index) index = (index + 1 + h) % 128;
    foreach (handles[i]) if (handles[i] == index) index = (index + 64) % 128;
    handles.push_back(index);
    cls_cam(index, addresses[h%4], h >= 4, 10 + h % 4);
    cls_filter(index, $urandom_range(3) == 0 ? $urandom_range(600, 100) : 0, 1'b0, $urandom_range(2
               ) == 0 ? -1 : h % 4, $urandom_range(2) == 0 ? -1 : h % 4);
  end
  for (int unsigned g = 0; g < 4; g++) begin
    cls_gate_admin(g, 1'b1, 1'b1, $urandom_range(1) ? -1 : $urandom_range(7));
    cls_recovery(g, $urandom_range(32, 4), $urandom_range(1));
    funcs.push_back(g);
    seqs[g] = $urandom_range(65535);
  end
  for (int unsigned n = 0; n < frames; n++) begin
    int unsigned stream;
    int unsigned copies;
    int vlan;
    stream = $urandom_range(3);
    vlan   = $urandom_range(1) ? 10 + stream : -1;
    copies = $urandom_range(2);
    // Mostly the next number, sometimes a gap or an old one, rarely a rogue jump
    case ($urandom_range(
        19
    ))
      0: seqs[stream] += $urandom_range(3, 2);
      1: seqs[stream] -= $urandom_range(2);
      2: if (n > frames / 2) seqs[stream] += 5000;
      default: seqs[stream] += 1;
    endcase
    for (int unsigned c = 0; c < copies; c++) begin
      bit good;
      good = $urandom_range(19) != 0;
      cls_frame_bytes(addresses[stream], vlan, $urandom_range(7), $urandom_range(15
                      ) == 0 ? -1 : seqs[stream] % 65536, $urandom_range(3) == 0 ? $urandom_range(
                      900, 60) : $urandom_range(200, 60), data);
      if ($urandom_range(1)) void'(cls_express(data, good));
      else void'(cls_preemptable(data, good));
    end
    // A frame nobody listens for
    if ($urandom_range(4) == 0) begin
      cls_frame_bytes({8'h02, 40'($urandom)}, -1, $urandom_range(7), -1, 64, data);
      void'(cls_express(data));
    end
  end
  cls_finish(handles, funcs);
endtask

// Arrivals and keys placed to the cycle

// An mPacket pushed to the idle link partner at the negative edge of cycle
// push has its word n taken in cycle taken[n]
typedef struct {
  longint push;
  longint taken[8];
} cls_slot_t;

// A gate edge frame with the outcome worked out from its list by hand
typedef struct {
  cls_frame_t frame;
  longint arrival;
  int offset;
  string change;
  bit pass;
  logic [2:0] prio;
} cls_edge_t;

cls_edge_t cls_edges[$];

// PTP time in a cycle from now on, while the time base runs without steps.
// Called at a negative edge, where cycle and the time belong to one cycle.
function automatic longint cls_ptp_in(input longint at_cycle);
  return time_ns_count + (longint'(time_ps_frac) + (at_cycle - longint'(cycle)) *
                          longint'(ClockPeriodPs)) / 1000;
endfunction

function automatic longint cls_cycles_in(input longint ns);
  return longint'(cycle) + ns * 1000 / longint'(ClockPeriodPs);
endfunction

// The first slot whose first data word is taken in cycle first_data or later,
// from the link partner's clock enable. Called at a negative edge.
function automatic cls_slot_t cls_plan_slot(input longint first_data);
  cls_slot_t slot;
  longint edges[$];
  longint c;
  int unsigned sum;
  int unsigned base;
  sum = u_rx_source.accumulator;
  c = cycle;
  forever begin
    sum += ce_step(u_rx_source.speed);
    if (sum >= CeDenominator) begin
      sum -= CeDenominator;
      edges.push_back(c);
      if (edges.size() >= 8 && edges[edges.size()-6] + 1 >= first_data) break;
    end
    c++;
  end
  base = edges.size() - 8;
  slot.push = edges[base];
  for (int n = 0; n < 8; n++) slot.taken[n] = edges[base+n] + 1;
  return slot;
endfunction

task automatic cls_wait_negedge(input longint at_cycle);
  @(negedge clk);
  while (longint'(cycle) < at_cycle) @(negedge clk);
  if (longint'(cycle) != at_cycle) tb_fail($sformatf("planned cycle %0d already passed", at_cycle));
endtask

// A frame pushed in its slot, one mPacket or two fragments
task automatic cls_slot_send(input cls_slot_t slot, input byte unsigned data[$],
                             input bit preemptable, input bit two_fragments,
                             output cls_frame_t frame);
  rx_mpacket_t packets[$];
  int unsigned sizes[$];
  cls_wait_negedge(slot.push);
  if (u_rx_source.queue.size() != 0 || u_rx_source.words.size() != 0)
    tb_fail($sformatf("link partner busy at the slot of cycle %0d", slot.push));
  if (!preemptable) begin
    frame = cls_express(data);
  end else if (!two_fragments) begin
    frame = cls_preemptable(data);
  end else begin
    sizes = '{64};
    frame = cls_fragments(data, sizes, 1'b1, packets);
    cls_push(packets[0], frame, 1'b1, 1'b0);
    cls_push(packets[1], frame, 1'b0, 1'b1);
  end
endtask

// Release of the stream gate instances after a time step, from the
// specification: 12 cycles, then one restart after another in order of
// instance number, each of 110 cycles and 6 for each entry of its list. A
// frame that arrives after the step and is looked up 35 cycles or more after
// its instance's release is judged on the new time base. The gate list
// engine runs no list in these tests, so the calculator is free. Each
// instance released earlier can read the list RAM in a cycle of a later
// restart's walk twice at most, for its first entry and for one event of its
// own, because these lists change state far less often than a restart takes.
localparam longint ClsHoldStartCycles = 12;
localparam longint ClsHoldRestartCycles = 110;
localparam longint ClsHoldEntryCycles = 6;
localparam longint ClsHoldSettleCycles = 35;
localparam longint ClsHoldReadsPerRelease = 2;

// Cycles from the step to the first lookup of a gate that must follow the new
// time base. lengths[h] is the list length of instance h, negative when the
// step does not hold it.
function automatic longint cls_hold_lookup(input int unsigned gate,
                                           input int lengths[omp_cls_ref_pkg::NumGates]);
  longint cycles;
  cycles = ClsHoldStartCycles + ClsHoldSettleCycles;
  for (int unsigned h = 0; h <= gate; h++) begin
    if (lengths[h] < 0) continue;
    cycles += ClsHoldRestartCycles + ClsHoldEntryCycles * longint'(lengths[h]);
    if (h < gate) cycles += ClsHoldReadsPerRelease;
  end
  return cycles;
endfunction

// Cycle in which ptp_time_i first shows a step, from the time of each cycle
function automatic longint cls_step_cycle(input longint from_cycle);
  for (longint c = from_cycle; c <= longint'(cycle); c++) begin
    longint diff;
    diff = cls_ns_ring[c%ClsRingSize] - cls_ns_ring[(c-1)%ClsRingSize];
    if (diff < 1 || diff > 2) return c;
  end
  return -1;
endfunction

// A 64-byte frame whose gate lookup comes in cycle lookup_at, or in the first
// slot after it
task automatic cls_frame_at_lookup(input logic [47:0] da, input int vid, input bit preemptable,
                                   input longint lookup_at, output cls_frame_t frame);
  byte unsigned data[$];
  cls_slot_t slot;
  longint first_data;
  longint lookup;
  cls_frame_bytes(da, vid, 0, -1, 64, data);
  while (u_rx_source.busy()) @(posedge clk);
  @(negedge clk);
  first_data = longint'(cycle) + 4;
  forever begin
    slot = cls_plan_slot(first_data);
    lookup = slot.taken[cls_header_word(data)] + 3 + omp_cls_ref_pkg::KeyToLookupCycles;
    if (lookup >= lookup_at) break;
    first_data += lookup_at - lookup;
  end
  cls_slot_send(slot, data, preemptable, 1'b0, frame);
endtask

// A frame of each listed gate looked up from the cycle in which the
// specification lets it see the new time base after the step of cycle
// step_at, which must pass or be discarded as given
task automatic cls_after_step(input longint step_at, input int lengths[omp_cls_ref_pkg::NumGates],
                              input int unsigned gates[$], input logic [47:0] addresses[$],
                              input int vids[$], input bit pass[$], input string label);
  cls_frame_t frames[$];
  foreach (gates[i]) begin
    cls_frame_t frame;
    cls_frame_at_lookup(addresses[i], vids[i], i % 2 == 1,
                        step_at + cls_hold_lookup(gates[i], lengths), frame);
    frames.push_back(frame);
  end
  foreach (frames[i]) begin
    longint lookup;
    longint bound;
    cls_wait_decided(frames[i]);
    lookup = frames[i].key_cycle + omp_cls_ref_pkg::KeyToLookupCycles;
    bound = cls_hold_lookup(gates[i], lengths);
    if (longint'(frames[i].arrival_cycle) <= step_at || lookup < step_at + bound)
      tb_fail($sformatf("%s: gate %0d frame arrives in cycle %0d, looked up in %0d, step in %0d",
                        label, gates[i], frames[i].arrival_cycle, lookup, step_at));
    if (frames[i].pass != pass[i])
      tb_fail($sformatf("model: %s: gate %0d frame gives pass %0b, worked by hand %0b", label,
                        gates[i], frames[i].pass, pass[i]));
    $display("%s: gate %0d looked up %0d cycles after the step, bound %0d, pass %0b", label,
             gates[i], lookup - step_at, bound, pass[i]);
  end
endtask

localparam logic [47:0] ClsDaEdge = 48'h02_00_5E_44_55_66;
localparam int ClsEdgeVid = 77;
localparam int ClsEdgePcp = 6;

function automatic cls_sg_state_t cls_state(input bit open, input int ipv);
  return '{open: open, ipv_valid: ipv >= 0, ipv: ipv < 0 ? 3'd0 : 3'(ipv)};
endfunction

// Frame of a gate edge, with the outcome of the state it must see
task automatic cls_edge_frame(input cls_slot_t slot, input bit preemptable,
                              input bit two_fragments, input int offset, input string change,
                              input cls_sg_state_t state);
  byte unsigned data[$];
  cls_edge_t edge_case;
  cls_frame_bytes(ClsDaEdge, ClsEdgeVid, ClsEdgePcp, -1, two_fragments ? 128 : 64, data);
  cls_slot_send(slot, data, preemptable, two_fragments, edge_case.frame);
  edge_case.arrival = slot.taken[2] + 2;
  edge_case.offset = offset;
  edge_case.change = {preemptable ? "preemptable " : "express ", change};
  edge_case.pass = state.open;
  edge_case.prio = state.ipv_valid ? state.ipv : 3'(ClsEdgePcp);
  cls_edges.push_back(edge_case);
endtask

// One list whose every change has a frame arriving one cycle before, in the
// cycle of, or one cycle after it: closed, open and a new IPV for each
// offset, after the change at CCT
localparam longint ClsEdgeSpacingNs = 2500;

task automatic cls_edge_list(input int unsigned gate, input bit preemptable,
                             input longint ext_ns);
  cls_sg_state_t states[$];
  string names[$];
  int offsets[$];
  cls_slot_t slots[$];
  longint times[$];
  cls_sg_entry_t entries[$];
  longint cct;
  int ipv;

  @(negedge clk);
  ipv = 2;
  states.push_back(cls_state(1'b1, ipv));
  names.push_back("change at CCT");
  offsets.push_back(0);
  for (int offset = -1; offset <= 1; offset++) begin
    states.push_back(cls_state(1'b0, -1));
    names.push_back("open to closed");
    offsets.push_back(offset);
    states.push_back(cls_state(1'b1, ipv));
    names.push_back("closed to open");
    offsets.push_back(offset);
    ipv = ipv == 2 ? 5 : ipv == 5 ? -1 : 2;
    states.push_back(cls_state(1'b1, ipv));
    names.push_back("IPV change");
    offsets.push_back(offset);
  end

  // Slots first, then each change time from its frame's arrival
  foreach (states[j]) begin
    longint arrival;
    longint first_data;
    first_data = j == 0 ? cls_cycles_in(32_000) :
        slots[j-1].taken[2] + ClsEdgeSpacingNs * 1000 / longint'(ClockPeriodPs);
    slots.push_back(cls_plan_slot(first_data));
    arrival = slots[j].taken[2] + 2;
    times.push_back(cls_ptp_in(arrival - offsets[j]));
  end
  foreach (states[j]) begin
    longint interval;
    interval = j + 1 < states.size() ? times[j+1] - times[j] : 3000;
    entries.push_back(cls_entry(states[j].open, interval,
                                states[j].ipv_valid ? int'(states[j].ipv) : -1));
  end
  cls_gate_list(gate, entries, times[$] + 3000 - times[0], ext_ns, times[0], cct);
  if (cct != times[0]) tb_fail($sformatf("CCT %0d for a base %0d in the future", cct, times[0]));

  foreach (states[j]) begin
    cls_edge_frame(slots[j], preemptable, preemptable && j % 2, offsets[j], names[j],
                   offsets[j] < 0 ? states[j-1] : states[j]);
  end
  wait_cycles(2000);
endtask

// A chain of lists, each ConfigChange landing inside the extension window
// after an old cycle start. The start is skipped, so the gate stays closed
// from it to CCT, and opens at CCT with the new list's IPV. Every start and
// every CCT has a frame one cycle before, in the cycle of, or after it.
localparam longint ClsEdgeCycleNs = 26_000;
localparam longint ClsEdgeClosedNs = 2000;

task automatic cls_edge_chain(input int unsigned gate, input longint ext_ns);
  cls_slot_t cct_slot;
  cls_slot_t start_slot;
  cls_slot_t next_slot;
  longint cct_time;
  longint start_time;
  longint next_time;
  longint cct;
  int offset;
  int link_offset;
  bit preemptable;
  cls_sg_state_t open_state;
  cls_sg_state_t closed_state;
  cls_sg_entry_t entries[$];
  int unsigned occupancy;
  occupancy = 26 * ce_period_cycles(u_rx_source.speed);
  closed_state = cls_state(1'b0, -1);

  // The first CCT follows the lists before, so its frame comes in its cycle
  @(negedge clk);
  cct_slot = cls_plan_slot(cls_cycles_in(32_000));
  offset = 0;
  cct_time = cls_ptp_in(cct_slot.taken[2] + 2);
  for (int k = 0; k <= 6; k++) begin
    preemptable = k % 2;
    link_offset = k / 2 - 1;
    open_state = cls_state(1'b1, 3 + k % 2);

    // The start that the next change skips, and that change's CCT
    @(negedge clk);
    start_slot =
        cls_plan_slot(cct_slot.taken[2] + ClsEdgeCycleNs * 1000 / longint'(ClockPeriodPs));
    start_time = cls_ptp_in(start_slot.taken[2] + 2 - link_offset);
    next_slot = cls_plan_slot(start_slot.taken[2] + longint'(occupancy));
    next_time = cls_ptp_in(next_slot.taken[2] + 2 - link_offset);
    if (k < 6 && (next_time <= start_time || next_time - start_time > ext_ns))
      tb_fail($sformatf("CCT %0d outside the extension window after %0d", next_time, start_time));

    entries = '{
        cls_entry(1'b1, start_time - cct_time - ClsEdgeClosedNs, 3 + k % 2),
        cls_entry(1'b0, ClsEdgeClosedNs)
    };
    cls_gate_list(gate, entries, start_time - cct_time, ext_ns, cct_time, cct);
    if (cct != cct_time) tb_fail($sformatf("CCT %0d for a base %0d in the future", cct, cct_time));
    cls_edge_frame(cct_slot, preemptable, 1'b0, offset, "change at CCT after an extension",
                   offset < 0 ? closed_state : open_state);
    if (k == 6) break;

    // The next list must be requested while this one runs
    while (now_ns() < cct_time + 200) @(posedge clk);
    cct_slot = next_slot;
    cct_time = next_time;
    offset = link_offset;
    fork
      automatic cls_slot_t slot = start_slot;
      automatic bit on_preempt = preemptable;
      automatic int slot_offset = link_offset;
      cls_edge_frame(slot, on_preempt, 1'b0, slot_offset, "cycle start skipped", closed_state);
    join_none
    wait_cycles(1);
  end
  wait fork;
  wait_cycles(2000);
endtask

// Frames at gate changes, to the cycle
task automatic test_cls_gate_edge();
  int unsigned handles[$];
  int unsigned funcs[$];
  int unsigned gate;
  int unsigned counts[string];
  cls_setup(tx_speed_arg());
  gate = 9;
  cls_cam(70, ClsDaEdge, 1'b1, ClsEdgeVid);
  cls_filter(70, 0, 1'b0, gate);
  handles = '{70};
  cls_edges.delete();
  cls_gate_admin(gate, 1'b1, 1'b0, 1);
  cls_edge_list(gate, 1'b0, 3000);
  cls_edge_list(gate, 1'b1, 3000);
  cls_edge_chain(gate, 3000);
  cls_finish(handles, funcs);

  foreach (cls_edges[i]) begin
    cls_edge_t edge_case;
    string what;
    edge_case = cls_edges[i];
    what = $sformatf("%s, arrival %0d cycle from the change", edge_case.change, edge_case.offset);
    if (edge_case.frame.arrival_cycle != edge_case.arrival)
      tb_fail($sformatf("%s: arrival in cycle %0d, planned %0d", what,
                        edge_case.frame.arrival_cycle, edge_case.arrival));
    if (edge_case.frame.pass != edge_case.pass ||
        (edge_case.pass && edge_case.frame.prio != edge_case.prio))
      tb_fail($sformatf("model: %s gives pass %0b prio %0d, worked by hand %0b %0d", what,
                        edge_case.frame.pass, edge_case.frame.prio, edge_case.pass,
                        edge_case.prio));
    $display("gate edge: %s, arrival %0d ns: pass %0b prio %0d", what, edge_case.frame.arrival_ns,
             edge_case.pass, edge_case.prio);
    counts[edge_case.change]++;
  end
  foreach (counts[change]) $display("gate edge: %0d frames at %s", counts[change], change);
endtask

// Keys one cycle before, in the cycle of, and one cycle after a CAM word
// write. The write turns entry 20 on or off, or moves its address, and entry
// 30 catches the frames that miss it.
task automatic test_cls_cam_edge();
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  longint start;
  longint latency;
  logic [31:0] vlan_word;
  logic [15:0] da_low;
  int unsigned seq;
  cls_setup(tx_speed_arg());
  cls_cam(20, ClsDaA, 1'b1, 10);
  cls_cam(30, ClsDaA, 1'b1, 10);
  cls_filter(20);
  cls_filter(30);
  handles = '{20, 30};
  vlan_word = {1'b1, 18'd0, 1'b1, 12'd10};
  da_low = ClsDaA[15:0];
  seq = 0;

  // Cycles from a write started at a negative edge to the cycle it completes
  @(negedge clk);
  start = cycle;
  cls_cam_word(100, 0, 32'h0);
  latency = longint'(cls_cam_done_cycle) - start;

  for (int unsigned mac = 0; mac < 2; mac++) begin
    for (int unsigned word = 1; word <= 2; word++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        bit done;
        done = 1'b0;
        for (int tries = 0; tries < 8 && !done; tries++) begin
          cls_slot_t slot;
          longint key;
          longint write_at;
          logic [31:0] value;
          cls_frame_t frame;
          int expected_stream;
          int seen_offset;
          bit hit_after;
          int unsigned waited;
          // The other word of entry 20 matches
          if (word == 1 && !vlan_word[31]) begin
            vlan_word[31] = 1'b1;
            cls_cam_word(20, 2, vlan_word);
          end
          if (word == 2 && da_low != ClsDaA[15:0]) begin
            da_low = ClsDaA[15:0];
            cls_cam_word(20, 1, {16'd0, da_low});
          end
          if (word == 2) vlan_word[31] = !vlan_word[31];
          else da_low = da_low == ClsDaA[15:0] ? ClsDaA[15:0] ^ 16'h0F0F : ClsDaA[15:0];
          value = word == 2 ? vlan_word : {16'd0, da_low};
          hit_after = word == 2 ? vlan_word[31] : da_low == ClsDaA[15:0];

          cls_frame_bytes(ClsDaA, 10, 3, seq++, 64, data);
          while (u_rx_source.busy()) @(posedge clk);
          @(negedge clk);
          slot = cls_plan_slot(longint'(cycle) + 40 + latency);
          key = slot.taken[cls_header_word(data)] + 3;
          write_at = key - offset - latency;
          fork
            cls_slot_send(slot, data, mac == 1, 1'b0, frame);
            begin
              cls_wait_negedge(write_at);
              cls_cam_word(20, word, value);
            end
          join
          waited = 0;
          while (!frame.decided && waited < 5000) begin
            @(posedge clk);
            waited++;
          end
          if (!frame.decided) begin
            tb_fail($sformatf("%s never decided", frame.label));
            break;
          end
          seen_offset = int'(frame.key_cycle - longint'(cls_cam_done_cycle));
          expected_stream = seen_offset >= 0 ? (hit_after ? 20 : 30) : (hit_after ? 30 : 20);
          if (frame.stream != 7'(expected_stream))
            tb_fail($sformatf(
                    "model: key %0d cycle from the write gives stream %0d, worked by hand %0d",
                    seen_offset, frame.stream, expected_stream));
          $display("cam edge: %s key in cycle %0d, CAM word %0d written in cycle %0d (%0d): %s",
                   mac ? "preemptable" : "express", frame.key_cycle, word, cls_cam_done_cycle,
                   seen_offset, $sformatf("%s word, stream %0d", seen_offset >= 0 ? "new" : "old",
                                          expected_stream));
          done = seen_offset == offset;
        end
        if (!done)
          tb_fail($sformatf("no key placed %0d cycle from a write of CAM word %0d on MAC %0d",
                            offset, word, mac));
      end
    end
  end
  cls_finish(handles, funcs);
endtask

// Lookups one cycle before, in the cycle of, and one cycle after an SG_CTRL
// write, on both MACs. Each case restores its SG_CTRL value before the
// write, and a frame sent well after the write shows whether a lookup set
// CLOSED_INVALID_RX.
localparam logic [47:0] ClsDaCtrl = 48'h02_00_5E_44_55_77;
localparam int ClsCtrlVid = 78;
localparam int ClsCtrlPcp = 1;
localparam int unsigned ClsCtrlGate = 12;

typedef struct {
  string name;
  bit list;
  bit enabled_old;
  cls_sg_state_t old_state;
  bit cir_old;
  bit enabled_new;
  cls_sg_state_t new_state;
  bit cir_new;
} cls_ctrl_case_t;

// The list of the GATE_ENABLED case, open with IPV 6 for every arrival
task automatic cls_ctrl_start_list();
  cls_sg_entry_t entries[$];
  longint cct;
  entries = '{cls_entry(1'b1, 50_000, 6)};
  cls_gate_list(ClsCtrlGate, entries, 50_000, 0, 0, cct);
  while (now_ns() < cct + 1000) @(posedge clk);
endtask

task automatic cls_ctrl_frame(input bit preemptable, output cls_frame_t frame);
  byte unsigned data[$];
  cls_frame_bytes(ClsDaCtrl, ClsCtrlVid, ClsCtrlPcp, -1, 64, data);
  while (u_rx_source.busy()) @(posedge clk);
  frame = preemptable ? cls_preemptable(data) : cls_express(data);
endtask

task automatic cls_wait_decided(input cls_frame_t frame);
  int unsigned waited;
  waited = 0;
  while (!frame.decided && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (!frame.decided) tb_fail($sformatf("%s never decided", frame.label));
endtask

task automatic test_cls_sg_ctrl_edge();
  int unsigned handles[$];
  int unsigned funcs[$];
  cls_ctrl_case_t cases[$];
  cls_sg_state_t closed;
  longint latency;
  logic [31:0] status;
  int unsigned rounds;
  cls_setup(tx_speed_arg());
  cls_cam(40, ClsDaCtrl, 1'b1, ClsCtrlVid);
  cls_filter(40, 0, 1'b0, ClsCtrlGate);
  handles = '{40};
  closed = cls_state(1'b0, -1);
  cases = '{
      '{"closed to open", 0, 1, closed, 0, 1, cls_state(1'b1, 3), 0},
      '{"open to closed", 0, 1, cls_state(1'b1, 3), 0, 1, closed, 0},
      '{"IPV change", 0, 1, cls_state(1'b1, 2), 0, 1, cls_state(1'b1, 5), 0},
      '{"IPV to none", 0, 1, cls_state(1'b1, 5), 0, 1, cls_state(1'b1, -1), 0},
      '{"enabled, closed to open", 0, 0, closed, 0, 1, cls_state(1'b1, 1), 0},
      '{"closed to open, flag enabled", 0, 1, closed, 0, 1, cls_state(1'b1, 4), 1},
      '{"open to closed, flag enabled", 0, 1, cls_state(1'b1, -1), 0, 1, closed, 1},
      '{"closed with the flag to open without", 0, 1, closed, 1, 1, cls_state(1'b1, 4), 0},
      '{"GATE_ENABLED cleared with a list running", 1, 1, closed, 0, 0, closed, 0}
  };
  rounds = 0;

  foreach (cases[i]) begin
    cls_ctrl_case_t c;
    c = cases[i];
    for (int unsigned mac = 0; mac < 2; mac++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        bit done;
        done = 1'b0;
        for (int tries = 0; tries < 8 && !done; tries++) begin
          longint start;
          longint lookup;
          longint write_at;
          int seen_offset;
          bit new_view;
          bit flag;
          cls_sg_state_t seen;
          cls_slot_t slot;
          cls_frame_t frame;
          cls_frame_t later;
          byte unsigned data[$];

          // The value before the write, with the flag cleared
          @(negedge clk);
          start = cycle;
          cls_gate_ctrl(ClsCtrlGate, c.enabled_old, c.old_state, c.cir_old);
          latency = cls_ctrl_done_cycle - start;
          apb_write(omp_cls_ref_pkg::sg_addr(ClsCtrlGate, omp_cls_ref_pkg::SgStatus), 32'h100);
          cls_ref.gates[ClsCtrlGate].cir = 1'b0;
          if (c.list) cls_ctrl_start_list();
          wait_cycles(50);

          // A frame whose lookup lands offset cycles from the write's cycle
          cls_frame_bytes(ClsDaCtrl, ClsCtrlVid, ClsCtrlPcp, -1, 64, data);
          while (u_rx_source.busy()) @(posedge clk);
          @(negedge clk);
          slot = cls_plan_slot(longint'(cycle) + 40 + latency);
          lookup = slot.taken[cls_header_word(data)] + 3 + omp_cls_ref_pkg::KeyToLookupCycles;
          write_at = lookup - offset - latency;
          fork
            cls_slot_send(slot, data, mac == 1, 1'b0, frame);
            begin
              cls_wait_negedge(write_at);
              cls_gate_ctrl(ClsCtrlGate, c.enabled_new, c.new_state, c.cir_new);
            end
          join
          cls_wait_decided(frame);
          seen_offset = int'(frame.key_cycle + omp_cls_ref_pkg::KeyToLookupCycles -
                             cls_ctrl_done_cycle);

          // Worked by hand: the lookup sees every field of one value
          new_view = seen_offset >= 1;
          if (new_view) seen = (c.list && c.enabled_new) ? cls_state(1'b1, 6) : c.new_state;
          else seen = (c.list && c.enabled_old) ? cls_state(1'b1, 6) : c.old_state;
          flag = !seen.open && (new_view ? c.cir_new : c.cir_old);
          if (frame.pass != seen.open ||
              (seen.open && frame.prio != (seen.ipv_valid ? seen.ipv : 3'(ClsCtrlPcp))))
            tb_fail($sformatf("model: %s, lookup %0d cycle from the write, gives pass %0b prio %0d",
                              c.name, seen_offset, frame.pass, frame.prio));
          $display("sg_ctrl edge: %s, %s lookup in cycle %0d, written in cycle %0d (%0d): %s",
                   c.name, mac ? "preemptable" : "express",
                   frame.key_cycle + omp_cls_ref_pkg::KeyToLookupCycles, cls_ctrl_done_cycle,
                   seen_offset, $sformatf("%s value, pass %0b", new_view ? "new" : "old",
                                          seen.open));

          // The flag, from a frame long after the write and from SG_STATUS
          wait_cycles(100);
          cls_ctrl_frame(mac == 1, later);
          cls_wait_decided(later);
          seen = (c.list && c.enabled_new) ? cls_state(1'b1, 6) : c.new_state;
          if (later.pass != (seen.open && !flag))
            tb_fail($sformatf("model: %s, frame after the write gives pass %0b, flag %0b", c.name,
                              later.pass, flag));
          flag = flag || (!seen.open && c.cir_new);
          reg_read(omp_cls_ref_pkg::sg_addr(ClsCtrlGate, omp_cls_ref_pkg::SgStatus), status);
          if (status[8] != flag)
            tb_fail($sformatf("%s, lookup %0d cycle from the write: CLOSED_INVALID_RX %0b",
                              c.name, seen_offset, status[8]));
          if (cls_ref.gates[ClsCtrlGate].cir != flag)
            tb_fail($sformatf("model: %s keeps CLOSED_INVALID_RX %0b, worked by hand %0b", c.name,
                              cls_ref.gates[ClsCtrlGate].cir, flag));
          done = seen_offset == offset;
          rounds++;
        end
        if (!done)
          tb_fail($sformatf("%s: no lookup placed %0d cycle from the write on MAC %0d", c.name,
                            offset, mac));
      end
    end
  end
  $display("sg_ctrl edge: %0d rounds, write %0d cycles after its start", rounds, latency);
  cls_finish(handles, funcs);
endtask

task automatic run_cls_test(input string name, output bit found);
  found = 1'b1;
  if (name.substr(0, 8) == "cls_ident") test_cls_ident();
  else if (name.substr(0, 14) == "cls_cam_rewrite") test_cls_cam_rewrite();
  else if (name.substr(0, 10) == "cls_max_sdu") test_cls_max_sdu();
  else if (name.substr(0, 12) == "cls_gate_edge") test_cls_gate_edge();
  else if (name.substr(0, 11) == "cls_cam_edge") test_cls_cam_edge();
  else if (name.substr(0, 15) == "cls_sg_ctrl_edge") test_cls_sg_ctrl_edge();
  else if (name.substr(0, 19) == "cls_gate_change_only") test_cls_gate_change_only();
  else if (name.substr(0, 8) == "cls_gates") test_cls_gates();
  else if (name.substr(0, 17) == "cls_closed_invalid") test_cls_closed_invalid();
  else if (name.substr(0, 16) == "cls_frer_recovery") test_cls_frer_recovery();
  else if (name.substr(0, 15) == "cls_frer_timeout") test_cls_frer_timeout();
  else if (name.substr(0, 16) == "cls_frer_gen_wrap") test_cls_frer_gen_wrap();
  else if (name.substr(0, 11) == "cls_frer_gen") test_cls_frer_gen();
  else if (name.substr(0, 10) == "cls_latency") test_cls_latency();
  else if (name.substr(0, 6) == "cls_b2b") test_cls_b2b();
  else if (name == "cls_reset") test_cls_reset();
  else if (name.substr(0, 9) == "cls_random") test_cls_random();
  else found = 1'b0;
endtask
