// Whole-port tests: every feature on, frames in both directions

localparam logic [47:0] SysDaFrer = 48'h02_00_5E_60_00_01;
localparam logic [47:0] SysDaSdu = 48'h02_00_5E_60_00_02;
localparam logic [47:0] SysDaBlock = 48'h02_00_5E_60_00_03;
localparam logic [47:0] SysDaOther = 48'h02_00_5E_60_00_7F;
localparam int SysFrerVid = 40;
localparam int SysBlockVid = 5;
localparam int unsigned SysStreamGate = 2;
localparam int unsigned SysRecovery = 3;
localparam int unsigned SysHistory = 8;
localparam int unsigned SysSduLimit = 300;
localparam int unsigned SysBlockLimit = 400;
localparam logic [7:0] SysPreemptable = 8'h0F;
localparam int unsigned SysProbeClass = 7;
localparam int unsigned SysSeqGenFuncs = 4;

// Frames of the transmit side, in the order sent
tb_frame sys_tx_frames[$];

// CAM entry written long before any key is searched. The model takes each
// word from the cycle its write is answered, which needs no look into the
// design and is exact here because no frame arrives within thousands of
// cycles of the write.
task automatic sys_cam(input int unsigned index, input logic [47:0] da, input bit vlan_valid,
                       input int unsigned vid);
  logic [31:0] words[3];
  words = '{da[47:16], {16'd0, da[15:0]}, {1'b1, 18'd0, vlan_valid, 12'(vid)}};
  apb_write(omp_cls_ref_pkg::cam_addr(index, 2), 32'd0);
  cls_ref.cam_write(index, 2, 32'd0, cycle);
  for (int unsigned word = 0; word < 3; word++) begin
    apb_write(omp_cls_ref_pkg::cam_addr(index, word), words[word]);
    cls_ref.cam_write(index, word, words[word], cycle);
  end
endtask

// Gate list with a sub-list called four times, hold and release. Class 7 is
// open in every entry, so its frames show the express wait alone.
function automatic void sys_gate_list(input longint unsigned scale,
                                      output gcl_entry_t main_list[$],
                                      output gcl_entry_t subs[16][$],
                                      output longint unsigned cycle_ns);
  for (int k = 0; k < 16; k++) subs[k].delete();
  subs[2] = '{
      omp_ref_pkg::set_gates(8'hF3, 400 * scale),
      omp_ref_pkg::set_gates(8'h8C, 300 * scale)
  };
  main_list = '{
      omp_ref_pkg::set_gates(8'hFF, 3000 * scale),
      omp_ref_pkg::call_sub(2, 4),
      omp_ref_pkg::set_hold(8'hF5, 1200 * scale),
      omp_ref_pkg::set_release(8'hFF, 2500 * scale)
  };
  cycle_ns = 9500 * scale;
endfunction

// Verify handshake answered by the link partner
task automatic sys_verify(input int unsigned add_frag_size);
  rx_mpacket_t respond;
  logic [31:0] status;
  int unsigned waited;
  tx_preemption(SysPreemptable, 1'b1, 1'b0, add_frag_size, 1);
  waited = 0;
  while (verify_seen == 0 && waited < 40_000) begin
    @(posedge clk);
    waited++;
  end
  if (verify_seen == 0) begin
    tb_fail("no verify mPacket sent");
    return;
  end
  respond = omp_rx_ref_pkg::verify_mpacket(SmdR, "respond");
  rx_ref.receive(respond);
  u_rx_source.queue.push_back(respond);
  rx_wait_source(10_000);
  waited = 0;
  do begin
    wait_cycles(50);
    waited += 60;
    reg_read(RegMmStatus, status);
  end while ((status[2:0] != 3'd3 || !status[4]) && waited < 20_000);
  if (status[2:0] != 3'd3 || !status[4])
    tb_fail($sformatf("MM_STATUS 0x%08h after the SMD-R, expected succeeded and active", status));
  else $display("sys: verification succeeded at cycle %0d", cycle);
endtask

// Transmit traffic

function automatic bit sys_is_preemptable(input int unsigned tc);
  return SysPreemptable[tc];
endfunction

task automatic sys_tx_traffic(input int unsigned frames, input int unsigned max_len[8]);
  for (int unsigned n = 0; n < frames; n++) begin
    tb_frame frame;
    int unsigned tc;
    int unsigned len;
    int unsigned cap;
    int unsigned pick;
    bit with_tag;

    // Class and length, capped so that the frame with an R-tag fits its longest window
    pick = $urandom_range(99);
    if (pick < 45) tc = $urandom_range(3);
    else if (pick < 80) tc = $urandom_range(6, 4);
    else tc = SysProbeClass;
    cap = max_len[tc] > 1518 ? 1518 : max_len[tc];
    if (cap < 66) continue;
    cap -= 6;
    if (sys_is_preemptable(tc))
      len = $urandom_range(1) ? $urandom_range(cap, 600) : $urandom_range(300, 60);
    else len = $urandom_range(tc == SysProbeClass ? 200 : 300, 60);
    if (len > cap) len = cap;

    frame = make_frame(tc, len);
    frame.ct_eligible = !sys_is_preemptable(tc) && $urandom_range(1);
    frame.wire_data = frame.data;
    with_tag = $urandom_range(2) == 0;
    if (with_tag) begin
      frame.seq_gen_valid = 1'b1;
      frame.seq_gen_idx = $urandom_range(SysSeqGenFuncs - 1);
      cls_ref.generate_rtag(frame.wire_data, frame.seq_gen_idx);
    end
    tx_pace(tc, frame.wire_data.size(), 3000, 4);
    gcl_waiting.push_back(frame);
    send_frame(frame);
    sys_tx_frames.push_back(frame);
    if ($urandom_range(3) == 0) wait_cycles($urandom_range(300));
  end
endtask

// Start of a transmitted frame against the schedule, judged on its wire
// length because the guard band covers an inserted R-tag
task automatic sys_check_frame(input tb_frame frame);
  int index;
  longint ready_ns;
  longint start_ns;
  longint late_ns;
  string message;
  index = gcl_seen_index(frame.id);
  if (index < 0) begin
    tb_fail($sformatf("frame %0d (class %0d, %0d bytes) never left", frame.id, frame.tc,
                      frame.wire_data.size()));
    return;
  end
  ready_ns = gcl_ready_ns.exists(frame.id) ? gcl_ready_ns[frame.id] : 0;
  start_ns = seen[index].start_ns;
  message = gcl_ref.check_start(frame.tc, frame.wire_data.size(), gcl_speed,
                                ready_ns + gcl_latency, start_ns + gcl_latency,
                                GclStartToleranceNs, 1'b0, late_ns);
  if (message != "") begin
    tb_fail($sformatf("frame %0d ready %0d, on the wire %0d: %s", frame.id, ready_ns, start_ns,
                      message));
  end
endtask

// Class 7 frames that found no other express frame, verify or respond
// mPacket on the wire or queued ahead of them waited only for the
// preemptable MAC. An mPacket that ended up to 20 cycles before the frame
// was ready still counts, because its gap holds the wire. A cut-through
// frame that starts before its last word is taken counts as no wait.
task automatic sys_check_express_wait(input omp_speed_e speed, input int unsigned add_frag_size);
  int unsigned bound;
  int unsigned worst;
  int unsigned measured;
  bound = omp_ref_pkg::express_wait_bound_cycles(speed, add_frag_size);
  worst = 0;
  measured = 0;
  foreach (seen[i]) begin
    tb_frame frame;
    bit alone;
    int unsigned ready;
    if (seen[i].tc != SysProbeClass || seen[i].error_coded || !frame_by_id.exists(seen[i].id))
      continue;
    frame = frame_by_id[seen[i].id];
    ready = frame.last_accept_cycle;
    alone = 1'b1;
    foreach (mpackets[j]) begin
      if (mpackets[j].kind == KindStart || mpackets[j].kind == KindContinue) continue;
      if (mpackets[j].kind == KindExpress && mpackets[j].id == seen[i].id) continue;
      if (mpackets[j].end_cycle + 20 >= ready && mpackets[j].start_cycle <= seen[i].start_cycle)
        alone = 1'b0;
    end
    if (!alone) continue;
    measured++;
    if (seen[i].present_cycle > ready && seen[i].present_cycle - ready > worst)
      worst = seen[i].present_cycle - ready;
  end
  $display("sys: %0d class %0d frames waited only for the preemptable MAC, worst %0d cycles",
           measured, SysProbeClass, worst);
  if (measured == 0) tb_fail("no class 7 frame to measure the express wait on");
  measure($sformatf("sys_express_wait_%s_afs%0d", tx_speed_name(speed), add_frag_size),
          longint'(worst), longint'(bound));
endtask

task automatic sys_check_tx_counters();
  int unsigned express_frames;
  int unsigned preempt_frames;
  int unsigned cut_frames;
  int unsigned continuations;
  int unsigned with_rtag;
  express_frames = 0;
  preempt_frames = 0;
  cut_frames = 0;
  continuations = 0;
  foreach (seen[i]) begin
    if (seen[i].error_coded) continue;
    if (seen[i].preemptable) preempt_frames++;
    else express_frames++;
    if (seen[i].fragments > 1) cut_frames++;
  end
  foreach (mpackets[i]) if (mpackets[i].kind == KindContinue) continuations++;
  with_rtag = 0;
  foreach (sys_tx_frames[i]) if (sys_tx_frames[i].seq_gen_valid) with_rtag++;
  $display("sys: %0d express and %0d preemptable frames, %0d cut, %0d continuations, %0d R-tags",
           express_frames, preempt_frames, cut_frames, continuations, with_rtag);
  if (cut_frames == 0) tb_fail("no preemptable frame was cut");
  if (with_rtag == 0) tb_fail("no frame got an R-tag");
  if (verify_seen != 1) tb_fail($sformatf("%0d verify mPackets, expected one", verify_seen));

  tx_expect_counter(RegTxExpress, express_frames, "TX_EXPRESS");
  tx_expect_counter(RegTxPreempt, preempt_frames, "TX_PREEMPT");
  tx_expect_counter(RegFragCountTx, continuations, "FRAG_COUNT_TX");
  tx_expect_counter(RegVerifySent, verify_seen, "VERIFY_SENT");
  tx_expect_counter(RegAbandon, 0, "ABANDON");
  tx_expect_counter(RegUnderrun, 0, "UNDERRUN");
  tx_expect_counter(RegCtError, 0, "CT_ERROR");
  for (int unsigned c = 0; c < NumClasses; c++) begin
    tx_expect_counter(RegDropSdu + 16'(4 * c), 0, $sformatf("DROP_SDU[%0d]", c));
    tx_expect_counter(RegDropRoom + 16'(4 * c), 0, $sformatf("DROP_ROOM[%0d]", c));
    tx_expect_counter(RegDropError + 16'(4 * c), 0, $sformatf("DROP_ERROR[%0d]", c));
  end
  for (int unsigned f = 0; f < SysSeqGenFuncs; f++)
    reg_expect(omp_cls_ref_pkg::seq_gen_addr(f), 32'(cls_ref.gen_seq[f]),
               $sformatf("SEQ_GEN[%0d]", f));
  gcl_report_counters();
endtask

// Receive traffic

// Preemptable frame in legal fragments, express frames of no stream between them
function automatic cls_frame_t sys_rx_preemptable(input byte unsigned data[$], input bit good);
  rx_mpacket_t packets[$];
  int unsigned sizes[$];
  cls_frame_t frame;
  byte unsigned between[$];
  omp_rx_ref_pkg::random_cuts(data.size(), 0, 3, sizes);
  frame = cls_fragments(data, sizes, good, packets);
  foreach (packets[i]) begin
    cls_push(packets[i], frame, i == 0, i == packets.size() - 1);
    if (i + 1 < packets.size() && $urandom_range(1)) begin
      cls_frame_bytes(SysDaOther, -1, 0, -1, $urandom_range(120, 60), between);
      void'(cls_express(between));
    end
  end
  return frame;
endfunction

function automatic void sys_rx_send(input byte unsigned data[$], input bit preemptable,
                                   input bit good = 1'b1);
  if (preemptable) void'(sys_rx_preemptable(data, good));
  else void'(cls_express(data, good));
endfunction

// Two copies of one sequence number, one on each VLAN, on either MAC
function automatic void sys_rx_frer(input int unsigned seq);
  byte unsigned data[$];
  byte unsigned copy[$];
  int unsigned copies;
  bit first_preemptable;
  cls_frame_bytes(SysDaFrer, SysFrerVid, 2, seq, $urandom_range(1) ? $urandom_range(120, 60) :
                  $urandom_range(500, 200), data);
  copy = data;
  copy[15] = 8'(SysFrerVid + 1);
  copies = $urandom_range(4) == 0 ? 1 : 2;
  first_preemptable = $urandom_range(1);
  sys_rx_send(data, first_preemptable, $urandom_range(9) != 0);
  if (copies == 2)
    sys_rx_send(copy, $urandom_range(2) == 0 ? first_preemptable : !first_preemptable);
endfunction

task automatic sys_rx_traffic(input int unsigned frames);
  byte unsigned data[$];
  int unsigned seq;
  seq = $urandom_range(65535);
  for (int unsigned n = 0; n < frames; n++) begin
    int unsigned from;
    int unsigned kind;
    from = u_rx_source.queue.size();
    kind = n == 3 * frames / 4 ? 6 : $urandom_range(9);
    case (kind)
      0, 1, 2, 3: begin
        // Mostly the next number, now and then an old one or a gap
        case ($urandom_range(9))
          0: sys_rx_frer((seq + 65536 - $urandom_range(SysHistory, 1)) % 65536);
          1: begin
            seq = (seq + 2) % 65536;
            sys_rx_frer(seq);
          end
          default: begin
            seq = (seq + 1) % 65536;
            sys_rx_frer(seq);
          end
        endcase
      end
      4, 5: begin
        cls_frame_bytes(SysDaSdu, -1, 0, -1, $urandom_range(SysSduLimit + 30, SysSduLimit - 30),
                        data);
        sys_rx_send(data, $urandom_range(1));
      end
      6: begin
        // One oversize frame late in the run blocks the stream
        cls_frame_bytes(SysDaBlock, SysBlockVid, 5, -1,
                        n == 3 * frames / 4 ? SysBlockLimit + 1 : $urandom_range(SysBlockLimit, 60),
                        data);
        sys_rx_send(data, $urandom_range(1));
      end
      default: begin
        cls_frame_bytes(SysDaOther, $urandom_range(1) ? 7 : -1, $urandom_range(7), -1,
                        $urandom_range(800, 60), data);
        sys_rx_send(data, $urandom_range(1), $urandom_range(15) != 0);
      end
    endcase

    // The partner's own SMD-V in the middle of the traffic
    if (n == frames / 2) begin
      rx_mpacket_t verify;
      verify = omp_rx_ref_pkg::verify_mpacket(SmdV, "partner verify");
      u_rx_source.queue.push_back(verify);
    end
    for (int unsigned i = from; i < u_rx_source.queue.size(); i++)
      rx_ref.receive(u_rx_source.queue[i]);

    while (u_rx_source.queue.size() > 4) @(posedge clk);
    if ($urandom_range(3) == 0) wait_cycles($urandom_range(200));
  end
endtask

// Receive counters of the MAC merge and the ingress buffer. Frames the
// classifier discards never reach the fabric, so the fabric counts come
// from the classifier's scoreboard.
task automatic sys_check_rx_counters();
  rx_missed_room = '{0, 0};
  rx_delivered_bad = '{0, 0};
  rx_delivered_good = '{cls_delivered[0], cls_delivered[1]};
  rx_check_counters("at the end");
  if (rx_ref.respond_seen != 1 || rx_ref.verify_seen != 1)
    tb_fail($sformatf("model: %0d SMD-V and %0d SMD-R sent by the partner, expected one each",
                      rx_ref.verify_seen, rx_ref.respond_seen));
  if (respond_seen != 1)
    tb_fail($sformatf("%0d respond mPackets for the partner's one SMD-V", respond_seen));
endtask

// Every receive feature must have had work to do
task automatic sys_check_rx_coverage(input int unsigned handles[$]);
  longint unsigned not_passing;
  longint unsigned sdu_discards;
  not_passing = 0;
  sdu_discards = 0;
  foreach (handles[i]) begin
    not_passing += cls_ref.stream_count_min[handles[i]][omp_cls_ref_pkg::StreamNotPassing];
    sdu_discards += cls_ref.stream_count_min[handles[i]][omp_cls_ref_pkg::StreamSduDiscard];
  end
  if (not_passing == 0) tb_fail("model: no frame met a closed stream gate");
  if (sdu_discards == 0) tb_fail("model: no frame was over its maximum SDU");
  if (!cls_ref.blocked[21]) tb_fail("model: the blocking stream never blocked");
  if (cls_ref.frer[SysRecovery].count[omp_cls_ref_pkg::RcvDiscarded] == 0)
    tb_fail("model: recovery discarded no duplicate");
  if (cls_ref.frer[SysRecovery].count[omp_cls_ref_pkg::RcvPassed] == 0)
    tb_fail("model: recovery passed no frame");
  if (rx_ref.count_min[omp_rx_ref_pkg::CntAssemblyOk] == 0)
    tb_fail("model: no fragmented frame was received");
endtask

// The whole port at once
task automatic test_sys_all(input omp_speed_e speed);
  int unsigned handles[$];
  int unsigned funcs[$];
  gcl_entry_t main_list[$];
  gcl_entry_t subs[16][$];
  cls_sg_entry_t gate_entries[$];
  longint unsigned cycle_ns;
  longint unsigned scale;
  longint cct;
  longint gate_cct;
  longint from_ns;
  int unsigned max_len[8];
  int unsigned frames;
  int unsigned add_frag_size;
  longint unsigned started;
  logic [31:0] status;

  scale = speed == Speed1G ? 10 : speed == Speed2G5 ? 4 : 1;
  frames = tx_plusarg("FRAMES_N", 120);
  add_frag_size = tx_plusarg("AFS", 1);
  started = cycle;
  watchdog_cycles = cycle + 300_000 * int'(scale);

  // Both MACs, the gate list and preemption with the partner's answer
  cls_setup(speed);
  rx_clear_score();
  rx_ref.cut_through = 1'b0;
  rx_ref.room_unknown = 1'b0;
  gcl_setup(speed, tx_plusarg("LATENCY", 300), 8'hFF);
  sys_verify(add_frag_size);

  // Streams: two copies through a gate and recovery, a maximum SDU, a
  // maximum SDU that blocks, and frames of no stream
  sys_cam(10, SysDaFrer, 1'b1, SysFrerVid);
  sys_cam(11, SysDaFrer, 1'b1, SysFrerVid + 1);
  sys_cam(20, SysDaSdu, 1'b0, 0);
  sys_cam(21, SysDaBlock, 1'b1, SysBlockVid);
  cls_filter(10, 0, 1'b0, SysStreamGate, SysRecovery);
  cls_filter(11, 0, 1'b0, SysStreamGate, SysRecovery);
  cls_filter(20, SysSduLimit, 1'b0, SysStreamGate);
  cls_filter(21, SysBlockLimit, 1'b1);
  cls_recovery(SysRecovery, SysHistory);
  cls_gate_admin(SysStreamGate, 1'b1, 1'b1, 6);
  apb_write(RegIrqStatus, 32'hFFFF_FFFF);
  handles = '{10, 11, 20, 21};
  funcs = '{SysRecovery};

  // Gate list with a sub-list call, and the stream gate's list
  sys_gate_list(scale, main_list, subs, cycle_ns);
  for (int c = 0; c < 8; c++) max_len[c] = 1518;
  gcl_class_caps(main_list, subs, cycle_ns, max_len);
  gcl_load(main_list, subs, cycle_ns, 0);
  from_ns = now_ns();
  gcl_recording = 1'b1;
  gcl_change(gcl_align(now_ns() + ConfigChangeMarginNs + 1000, 1000), cct);
  gate_entries = '{
      cls_entry(1, 2000 * scale, 1),
      cls_entry(0, 1000 * scale),
      cls_entry(1, 2000 * scale, -1),
      cls_entry(0, 1000 * scale)
  };
  cls_gate_list(SysStreamGate, gate_entries, 6000 * scale, 0, cct, gate_cct);
  gcl_wait_until(cct);

  // Traffic both ways
  fork
    begin
      sys_tx_traffic(frames, max_len);
      wait_all_sent(int'(8 * cycle_ns * 1000 / ClockPeriodPs) + 100_000);
      $display("sys: transmit done at %0d ns", now_ns());
    end
    begin
      sys_rx_traffic(frames);
      rx_wait_source(ClsDrainCycles);
      $display("sys: receive done at %0d ns", now_ns());
    end
  join
  cls_finish(handles, funcs);
  gcl_recording = 1'b0;

  // Transmit: every start against the schedule, gate timing, express wait, counters
  foreach (sys_tx_frames[i]) sys_check_frame(sys_tx_frames[i]);
  gcl_check_timing($sformatf("sys_%s", tx_speed_name(speed)), from_ns, now_ns());
  sys_check_express_wait(speed, add_frag_size);
  sys_check_tx_counters();
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd3 || !status[4])
    tb_fail($sformatf("MM_STATUS 0x%08h at the end, expected succeeded and active", status));

  // Receive: counters of the MAC merge, the buffer and the classifier
  sys_check_rx_counters();
  sys_check_rx_coverage(handles);
  cls_expect_irq(omp_cls_ref_pkg::IrqStreamBlocked, 1'b1, "at the end");
  $display("sys: %0d us of simulated time, %0d cycles",
           (longint'(cycle) - started) * ClockPeriodPs / 1_000_000, longint'(cycle) - started);
endtask

task automatic run_sys_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "sys_all_10g": test_sys_all(Speed10G);
    "sys_all_1g": test_sys_all(Speed1G);
    default: found = 1'b0;
  endcase
endtask
