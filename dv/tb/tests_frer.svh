// Recovery counter, stream gate change replacement and sequence wrap tests

localparam longint FrerClearNs = 500;
localparam int unsigned FrerCyclesPerMs = 533_333;

int unsigned frer_unchecked;

// Arrivals kept clear of gate changes

// No change of the gate's state or IPV within FrerClearNs of t
function automatic bit frer_clear_of_changes(input int unsigned gate, input longint t);
  cls_sg_state_t state;
  state = cls_ref.gates[gate].state_at(t - FrerClearNs);
  for (longint s = t - FrerClearNs + 50; s <= t + FrerClearNs; s += 50)
  if (cls_ref.gates[gate].state_at(s) != state) return 1'b0;
  return 1'b1;
endfunction

// Wait for an idle source and a time from which a frame sent arrives at or
// after at_ns, clear of the gate's changes, and so does an express frame
// span_ns later inside it when span_ns is nonzero
task automatic frer_wait_clear(input int unsigned gate, input longint at_ns,
                               input longint span_ns = 0);
  longint at;
  longint earliest;
  int unsigned tries;
  while (u_rx_source.busy()) @(posedge clk);
  earliest = now_ns() + cls_lead_ns(u_rx_source.speed) + 20;
  at = at_ns > earliest ? at_ns : earliest;
  tries = 0;
  while (!frer_clear_of_changes(gate, at) ||
         (span_ns != 0 && !frer_clear_of_changes(gate, at + span_ns))) begin
    at += 100;
    if (++tries > 2000) begin
      frer_unchecked++;
      tb_fail($sformatf("gate %0d: no arrival clear of its changes after %0d ns", gate, at_ns));
      break;
    end
  end
  cls_wait_until(at);
endtask

// Wire time of the first fragment of a preemptable frame cut in two, to the
// express frame's arrival between the pieces
function automatic longint frer_split_span_ns(input int unsigned len);
  return longint'((len / 2 + 48) * tx_byte_ps(u_rx_source.speed) / 1000);
endfunction

// Stream gate ConfigChange, also one that replaces a pending change. The CCT
// read back must be the calculator's answer for the request time plus
// ConfigChangeMarginNs. The model drops the pending list and runs the new
// one from that CCT. With base_only set only ADMIN_BASE_NS is written, so the
// request follows the previous one within a few cycles.
task automatic frer_gate_change(input int unsigned gate, input cls_sg_entry_t entries[$],
                                input longint cycle_ns, input longint ext_ns,
                                input longint base_ns, output longint cct,
                                input bit base_only = 1'b0);
  omp_time_t base;
  omp_time_t read_cct;
  logic [31:0] word;
  longint request_early;
  longint request_late;
  bit matched;
  base = epoch_time(base_ns);
  if (!base_only) begin
    foreach (entries[j]) begin
      apb_write(omp_cls_ref_pkg::sg_admin_entry_addr(gate, j, 0), {
                24'd0, entries[j].ipv_valid, entries[j].ipv, 3'd0, entries[j].open});
      apb_write(omp_cls_ref_pkg::sg_admin_entry_addr(gate, j, 1), 32'(entries[j].interval));
    end
    apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminListLen), entries.size());
    apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminCycleTime), 32'(cycle_ns));
    apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminCycleExt), 32'(ext_ns));
  end
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminBaseNs), base.ns);
  if (!base_only) begin
    apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminBaseSecLo),
              base.sec[31:0]);
    apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminBaseSecHi), {
              16'd0, base.sec[47:32]});
  end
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
  cct = (longint'(read_cct.sec) - time_epoch_sec) * NsPerSecond + longint'(read_cct.ns);
  matched = 1'b0;
  for (longint r = request_early; r <= request_late; r++)
  if (omp_cls_ref_pkg::config_change_time(base_ns, cycle_ns, r + ConfigChangeMarginNs) == cct)
    matched = 1'b1;
  $display("stream gate %0d: config change requested at %0d to %0d ns, base %0d, CCT %0d ns",
           gate, request_early, request_late, base_ns, cct);
  if (!matched) begin
    tb_fail($sformatf(
            "stream gate %0d: CCT %0d is not the calculator's answer for base %0d, cycle %0d, request %0d to %0d ns",
            gate,
            cct,
            base_ns,
            cycle_ns,
            request_early,
            request_late
            ));
    cct = omp_cls_ref_pkg::config_change_time(base_ns, cycle_ns, request_late + ConfigChangeMarginNs);
  end
  cls_ref.gates[gate].cancel_pending(request_early);
  cls_ref.gates[gate].add_list(cct, base_ns, cycle_ns, ext_ns, entries);
endtask

// Admin list and registers and a ConfigChange, without waiting for its CCT.
// A pending change that it replaces leaves the model.
task automatic frer_gate_request(input int unsigned gate, input cls_sg_entry_t entries[$],
                                 input longint cycle_ns, input longint base_ns);
  omp_time_t base;
  base = epoch_time(base_ns);
  foreach (entries[j]) begin
    apb_write(omp_cls_ref_pkg::sg_admin_entry_addr(gate, j, 0), {
              24'd0, entries[j].ipv_valid, entries[j].ipv, 3'd0, entries[j].open});
    apb_write(omp_cls_ref_pkg::sg_admin_entry_addr(gate, j, 1), 32'(entries[j].interval));
  end
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminListLen), entries.size());
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminCycleTime), 32'(cycle_ns));
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminCycleExt), 0);
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminBaseNs), base.ns);
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminBaseSecLo), base.sec[31:0]);
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgAdminBaseSecHi), {
            16'd0, base.sec[47:32]});
  cls_ref.gates[gate].cancel_pending(now_ns());
  apb_write(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgConfigChange), 1);
endtask

// Instance status against what the model expects
task automatic frer_expect_gate(input int unsigned gate, input bit pending, input longint cct,
                                input cls_sg_entry_t oper[$], input string when);
  logic [31:0] value;
  omp_time_t expected_cct;
  reg_read(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgStatus), value);
  if (value[0] != pending)
    tb_fail($sformatf("%s: CONFIG_PENDING of stream gate %0d is %0b", when, gate, value[0]));
  reg_read(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgOperListLen), value);
  if (value != oper.size())
    tb_fail($sformatf(
            "%s: SG_OPER_LIST_LEN of stream gate %0d is %0d, expected %0d",
            when,
            gate,
            value,
            oper.size()
            ));
  foreach (oper[j]) begin
    reg_read(omp_cls_ref_pkg::sg_oper_entry_addr(gate, j, 0), value);
    if (value[0] != oper[j].open || value[7] != oper[j].ipv_valid ||
        (oper[j].ipv_valid && value[6:4] != oper[j].ipv))
      tb_fail($sformatf(
              "%s: SG_OPER_LIST[%0d] entry %0d word 0 is 0x%08h", when, gate, j, value));
    reg_read(omp_cls_ref_pkg::sg_oper_entry_addr(gate, j, 1), value);
    if (value != 32'(oper[j].interval))
      tb_fail($sformatf("%s: SG_OPER_LIST[%0d] entry %0d interval is %0d", when, gate, j, value));
  end
  if (cct >= 0) begin
    expected_cct = epoch_time(cct);
    reg_expect(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgCctNs), expected_cct.ns,
               $sformatf("%s: SG_CCT_NS[%0d]", when, gate));
    reg_expect(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgCctSecLo),
               expected_cct.sec[31:0], $sformatf("%s: SG_CCT_SEC_LO[%0d]", when, gate));
  end
endtask

// Frames sent too close to a gate change and frames the model did not
// follow to the fabric or a discard
task automatic frer_report(input string name);
  int unsigned unchecked;
  unchecked = frer_unchecked + cls_decided - cls_checked - cls_reset_lost;
  $display("%s: %0d express and %0d preemptable frames delivered, %0d unchecked", name,
           cls_delivered[0], cls_delivered[1], unchecked);
  if (unchecked != 0) tb_fail($sformatf("%s: %0d frames unchecked", name, unchecked));
endtask

// Recovery counters behind a stream gate

localparam logic [47:0] FrerDaA = 48'h02_00_5E_40_00_01;
localparam logic [47:0] FrerDaB = 48'h02_00_5E_40_00_02;
localparam logic [47:0] FrerDaC = 48'h02_00_5E_40_00_03;

// One frame of a shared stream on either MAC, its arrival clear of the
// gate's changes
task automatic frer_send(input int unsigned gate, input logic [47:0] da, input int vlan,
                         input int seq, input int unsigned len, input bit preemptable,
                         input bit good = 1'b1, input longint delay_ns = 0);
  byte unsigned data[$];
  frer_wait_clear(gate, now_ns() + delay_ns);
  cls_frame_bytes(da, vlan, 2, seq, len, data);
  if (preemptable) void'(cls_preemptable(data, good));
  else void'(cls_express(data, good));
endtask

// A preemptable copy cut in two with the express copy between its pieces:
// the preemptable one passes its early decision and then fails its
// repeated check when the express copy has committed the number
task automatic frer_send_split(input int unsigned gate, input logic [47:0] da, input int vlan,
                               input int express_vlan, input int seq, input int unsigned len,
                               input longint delay_ns = 0);
  byte unsigned pdata[$];
  byte unsigned edata[$];
  frer_wait_clear(gate, now_ns() + delay_ns, frer_split_span_ns(len));
  cls_frame_bytes(da, vlan, 2, seq, len, pdata);
  cls_frame_bytes(da, express_vlan, 2, seq, 80, edata);
  cls_interleaved(pdata, 1'b1, edata, 1'b1);
endtask

task automatic test_frer_gate_counters();
  localparam int unsigned Gate = 7;
  localparam int unsigned Shared = 21;
  localparam int unsigned Single = 22;
  localparam int unsigned History = 8;
  int unsigned handles[$];
  int unsigned funcs[$];
  cls_sg_entry_t entries[$];
  longint cct;
  int unsigned frames;
  int unsigned seq;
  int unsigned other_seq;
  cls_setup(tx_speed_arg());
  watchdog_cycles = cycle + 8_000_000;
  frer_unchecked = 0;
  frames = tx_plusarg("FRAMES_N", 200);

  // Handles 70 and 71 share a function and 72 has its own, all behind one gate
  cls_cam(70, FrerDaA, 1'b1, 40);
  cls_cam(71, FrerDaA, 1'b1, 41);
  cls_cam(72, FrerDaC, 1'b0, 0);
  cls_filter(70, 0, 1'b0, Gate, Shared);
  cls_filter(71, 0, 1'b0, Gate, Shared);
  cls_filter(72, 0, 1'b0, Gate, Single);
  cls_recovery(Shared, History);
  cls_recovery(Single, 4, 1'b1);
  handles = '{70, 71, 72};
  funcs = '{Shared, Single};

  // Gate closed: duplicates, rogue and tagless frames never reach recovery
  cls_gate_admin(Gate, 1'b1, 1'b0, 2);
  for (int unsigned n = 0; n < 8; n++) begin
    frer_send(Gate, FrerDaA, n % 2 ? 41 : 40, 500 + n / 4 * 2000, 90, n % 3 == 0);
    frer_send(Gate, FrerDaC, -1, n % 2 ? -1 : 900, 70, n % 2 == 1);
  end
  frer_send_split(Gate, FrerDaA, 41, 40, 600, 400);
  cls_drain();
  foreach (handles[i]) cls_check_stream(handles[i], "gate closed");
  foreach (funcs[i]) cls_check_recovery(funcs[i], "gate closed");

  // Gate open: TakeAny, a duplicate, a rogue number, a tagless frame and a
  // preemptable copy refused at its commit
  cls_gate_admin(Gate, 1'b1, 1'b1, -1);
  frer_send(Gate, FrerDaA, 40, 7000, 100, 1'b0);
  frer_send(Gate, FrerDaA, 41, 7000, 100, 1'b1);
  frer_send(Gate, FrerDaA, 41, 6000, 100, 1'b1);
  frer_send(Gate, FrerDaC, -1, -1, 70, 1'b0);
  frer_send(Gate, FrerDaC, -1, 900, 70, 1'b0);
  frer_send_split(Gate, FrerDaA, 41, 40, 7001, 400);
  frer_send(Gate, FrerDaA, 40, 7001, 100, 1'b0);
  cls_drain();
  foreach (handles[i]) cls_check_stream(handles[i], "gate open");
  foreach (funcs[i]) cls_check_recovery(funcs[i], "gate open");
  if (cls_ref.frer[Shared].count[omp_cls_ref_pkg::RcvDiscarded] != 3 ||
      cls_ref.frer[Shared].count[omp_cls_ref_pkg::RcvRogue] != 1 ||
      cls_ref.frer[Single].count[omp_cls_ref_pkg::RcvTagless] != 1)
    tb_fail("model: gate open phase gives other than 3 DISCARDED, 1 ROGUE and 1 TAGLESS");

  // Over the maximum SDU and blocked: an oversize pass counts nothing, an
  // oversize duplicate stays counted, and a blocked stream never reaches
  // recovery
  cls_filter(72, 100, 1'b1, Gate, Single);
  frer_send(Gate, FrerDaC, -1, 901, 150, 1'b0);
  frer_send(Gate, FrerDaC, -1, 901, 70, 1'b1);
  frer_send(Gate, FrerDaC, -1, 900, 70, 1'b0);
  frer_send(Gate, FrerDaC, -1, -1, 70, 1'b0);
  cls_drain();
  apb_write(omp_cls_ref_pkg::stream_status_addr(72), 1);
  cls_ref.blocked[72] = 1'b0;
  frer_send(Gate, FrerDaC, -1, 901, 70, 1'b0);
  frer_send(Gate, FrerDaC, -1, 900, 150, 1'b1);
  cls_drain();
  apb_write(omp_cls_ref_pkg::stream_status_addr(72), 1);
  cls_ref.blocked[72] = 1'b0;
  cls_filter(72, 0, 1'b0, Gate, Single);
  cls_check_stream(72, "maximum SDU");
  cls_check_recovery(Single, "maximum SDU");

  // A list that closes the gate for part of every cycle, and copies with
  // duplicates, rogue numbers and tagless frames on both MACs
  entries = '{
      cls_entry(1, 9000, 3),
      cls_entry(0, 5000),
      cls_entry(1, 6000, -1),
      cls_entry(0, 4000, 6)
  };
  cls_gate_list(Gate, entries, 24_000, 0, now_ns() + 40_000, cct);
  seq = 7002;
  other_seq = 901;
  for (int unsigned n = 0; n < frames; n++) begin
    int unsigned kind;
    int s;
    int unsigned len;
    longint delay;
    kind = $urandom_range(19);
    s = seq;
    if (kind == 0) s = (seq + 1000) % 65536;
    else if (kind == 1) s = (seq + 65536 - 3000) % 65536;
    else if (kind <= 4) s = (seq + 65536 - $urandom_range(History)) % 65536;
    len = $urandom_range(3) == 0 ? $urandom_range(500, 200) : $urandom_range(140, 64);
    delay = $urandom_range(4000);
    case ($urandom_range(5))
      0: frer_send(Gate, FrerDaA, 40, s, len, 1'b0, $urandom_range(15) != 0, delay);
      1: frer_send(Gate, FrerDaA, 41, s, len, 1'b1, $urandom_range(15) != 0, delay);
      2: begin
        frer_send(Gate, FrerDaA, 40, s, len, 1'b0, 1'b1, delay);
        frer_send(Gate, FrerDaA, 41, s, len, 1'b1, $urandom_range(7) != 0, $urandom_range(2000));
      end
      3: begin
        frer_send(Gate, FrerDaA, 41, s, len, 1'b1, $urandom_range(7) != 0, delay);
        frer_send(Gate, FrerDaA, 40, s, len, 1'b0, 1'b1, $urandom_range(2000));
      end
      4: frer_send_split(Gate, FrerDaA, 41, 40, s, $urandom_range(600, 240), delay);
      default: begin
        frer_send(Gate, FrerDaA, 40, s, len, 1'b0, 1'b1, delay);
        frer_send(Gate, FrerDaA, 40, s, len, 1'b0, 1'b1, $urandom_range(2000));
      end
    endcase
    if (kind > 4) seq = (seq + ($urandom_range(7) == 0 ? 2 : 1)) % 65536;
    if ($urandom_range(2) == 0) begin
      int t;
      case ($urandom_range(5))
        0: t = -1;
        1: t = (other_seq + 65536 - 500) % 65536;
        2: t = (other_seq + 65535) % 65536;
        default: begin
          t = other_seq;
          other_seq = (other_seq + 1) % 65536;
        end
      endcase
      frer_send(Gate, FrerDaC, -1, t, 70, $urandom_range(1), $urandom_range(7) != 0,
                $urandom_range(3000));
    end
  end
  cls_finish(handles, funcs);
  frer_report("gate counters");
endtask

// Stream gate ConfigChange replacing a pending one

// Frames to two gates in turn, each arrival clear of its own gate's changes
task automatic frer_two_gate_traffic(input int unsigned gate_a, input logic [47:0] da_a,
                                     input int unsigned gate_b, input logic [47:0] da_b,
                                     input longint until_ns);
  byte unsigned data[$];
  int unsigned pick;
  while (now_ns() < until_ns - 3000) begin
    pick = $urandom_range(1);
    frer_wait_clear(pick ? gate_b : gate_a, now_ns() + $urandom_range(2500, 200));
    if (now_ns() >= until_ns - 2000) break;
    cls_frame_bytes(pick ? da_b : da_a, $urandom_range(1) ? 300 : -1, $urandom_range(7), -1,
                    $urandom_range(180, 60), data);
    if ($urandom_range(1)) void'(cls_express(data));
    else void'(cls_preemptable(data));
  end
  cls_wait_until(until_ns);
endtask

// One express frame to a gate, arriving at about at_ns
task automatic frer_gate_frame(input int unsigned gate, input logic [47:0] da,
                               input longint at_ns);
  byte unsigned data[$];
  frer_wait_clear(gate, at_ns);
  cls_frame_bytes(da, -1, 1, -1, 64, data);
  void'(cls_express(data));
endtask

task automatic test_frer_sg_replace();
  localparam int unsigned GateA = 12;
  localparam int unsigned GateB = 13;
  int unsigned handles[$];
  int unsigned funcs[$];
  cls_sg_entry_t list_a1[$];
  cls_sg_entry_t list_a2[$];
  cls_sg_entry_t list_a3[$];
  cls_sg_entry_t list_a4[$];
  cls_sg_entry_t list_a5[$];
  cls_sg_entry_t list_a6[$];
  cls_sg_entry_t list_a7[$];
  cls_sg_entry_t list_bad[$];
  cls_sg_entry_t list_b[$];
  cls_sg_entry_t list_b2[$];
  cls_sg_entry_t none[$];
  longint t0;
  longint cct_a1;
  longint cct_a2;
  longint cct_a3;
  longint cct_a4;
  longint cct_a5;
  longint cct_a6;
  longint cct_a7;
  longint cct_b;
  longint cct_b2;
  longint start;
  longint base_first;
  longint base_second;
  logic [31:0] errors;
  cls_setup(tx_speed_arg());
  watchdog_cycles = cycle + 4_000_000;
  frer_unchecked = 0;
  apb_write(RegIrqStatus, 32'hFFFF_FFFF);
  cls_cam(80, FrerDaA, 1'b0, 0);
  cls_cam(81, FrerDaA, 1'b1, 300);
  cls_cam(82, FrerDaB, 1'b0, 0);
  cls_cam(83, FrerDaB, 1'b1, 300);
  cls_filter(80, 0, 1'b0, GateA);
  cls_filter(81, 0, 1'b0, GateA);
  cls_filter(82, 0, 1'b0, GateB);
  cls_filter(83, 0, 1'b0, GateB);
  handles = '{80, 81, 82, 83};
  cls_gate_admin(GateA, 1'b1, 1'b1, 1);
  cls_gate_admin(GateB, 1'b1, 1'b0, 2);

  // Both instances pending, B until well after A's changes
  list_b  = '{cls_entry(1, 4000, 4), cls_entry(0, 3000)};
  list_a1 = '{cls_entry(0, 2000), cls_entry(1, 3000, 5), cls_entry(0, 1000)};
  list_a2 = '{cls_entry(1, 2500, 6), cls_entry(0, 1500)};
  t0 = now_ns();
  frer_gate_change(GateB, list_b, 7000, 0, t0 + 250_000, cct_b);
  frer_gate_change(GateA, list_a1, 6000, 0, t0 + 140_000, cct_a1);
  frer_expect_gate(GateA, 1'b1, cct_a1, none, "first change pending");
  frer_expect_gate(GateB, 1'b1, cct_b, none, "first change pending");
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, t0 + 60_000);

  // A second change on A replaces its pending one while B's stays pending
  frer_gate_change(GateA, list_a2, 4000, 0, t0 + 190_000, cct_a2);
  frer_expect_gate(GateA, 1'b1, cct_a2, none, "change replaced");
  frer_expect_gate(GateB, 1'b1, cct_b, none, "change replaced");
  apb_write(RegIrqStatus, 32'(1) << omp_cls_ref_pkg::IrqSgChanged);

  // The replaced list never runs: A keeps its admin state past its CCT
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, cct_a1 + 30_000);
  cls_drain();
  cls_expect_irq(omp_cls_ref_pkg::IrqSgChanged, 1'b0, "past the replaced change's CCT");
  frer_expect_gate(GateA, 1'b1, cct_a2, none, "past the replaced change's CCT");
  foreach (handles[i]) cls_check_stream(handles[i], "past the replaced change's CCT");

  // The new list from its own CCT, B still pending
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, cct_a2 + 30_000);
  cls_drain();
  cls_expect_irq(omp_cls_ref_pkg::IrqSgChanged, 1'b1, "past the new CCT");
  frer_expect_gate(GateA, 1'b0, cct_a2, list_a2, "past the new CCT");
  frer_expect_gate(GateB, 1'b1, cct_b, none, "past the new CCT");
  foreach (handles[i]) cls_check_stream(handles[i], "past the new CCT");

  // B's change on its own time
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, cct_b + 30_000);
  cls_drain();
  frer_expect_gate(GateB, 1'b0, cct_b, list_b, "past B's CCT");
  foreach (handles[i]) cls_check_stream(handles[i], "past B's CCT");

  // A running list, a pending change and its replacement with a base in the
  // past, which takes effect ahead of the replaced change's CCT
  list_a3 = '{cls_entry(0, 1500), cls_entry(1, 1500, 7), cls_entry(0, 2000)};
  list_a4 = '{cls_entry(1, 6000), cls_entry(0, 4000, 0)};
  frer_gate_change(GateA, list_a3, 5000, 1000, now_ns() + 120_000, cct_a3);
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, now_ns() + 10_000);
  frer_gate_change(GateA, list_a4, 10_000, 14_000, 0, cct_a4);
  if (cct_a4 >= cct_a3)
    tb_fail($sformatf("replacement CCT %0d not ahead of the replaced %0d", cct_a4, cct_a3));
  frer_expect_gate(GateA, 1'b1, cct_a4, list_a2, "second replacement");
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, cct_a3 + 30_000);
  frer_expect_gate(GateA, 1'b0, cct_a4, list_a4, "past both CCTs");

  // A replacement inside the extension window of the pending change. With
  // cycle starts S, S + 10 us and S + 20 us and CCT S + 22 us, the two later
  // starts are skipped and the closed state holds from S + 6 us. The
  // replacement at S + 13 us brings back the start at S + 10 us, so the
  // gate is open again until S + 16 us.
  list_a5 = '{cls_entry(0, 1000), cls_entry(1, 1000, 3), cls_entry(0, 1000), cls_entry(1, 2000)};
  list_a6 = '{cls_entry(1, 2000, 2), cls_entry(0, 1500), cls_entry(1, 1500, 5)};
  start = cls_ref.gates[GateA].epochs[$].floor_start(now_ns() + 60_000);
  frer_gate_change(GateA, list_a5, 5000, 0, start + 22_000, cct_a5);
  if (cct_a5 != start + 22_000)
    tb_fail($sformatf("CCT %0d for a base %0d in the future", cct_a5, start + 22_000));
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, start + 10_000);
  for (longint t = start + 10_800; t <= start + 11_800; t += 500) frer_gate_frame(GateA, FrerDaA, t);
  cls_wait_until(start + 12_600);
  frer_gate_change(GateA, list_a6, 5000, 0, start + 80_000, cct_a6);
  for (longint t = start + 13_600; t <= start + 15_200; t += 400) frer_gate_frame(GateA, FrerDaA, t);
  if (cls_ref.gates[GateA].state_at(start + 11_000).open ||
      !cls_ref.gates[GateA].state_at(start + 14_000).open)
    tb_fail("model: the gate is not closed at S + 11 us and open again at S + 14 us");
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, start + 70_000);
  cls_drain();
  frer_expect_gate(GateA, 1'b1, cct_a6, list_a4, "replaced inside the extension window");
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, cct_a6 + 30_000);
  frer_expect_gate(GateA, 1'b0, cct_a6, list_a6, "past the last CCT");

  // A refused replacement drops the pending change as well
  list_a7 = '{cls_entry(0, 2000), cls_entry(1, 3000, 4)};
  list_bad = '{cls_entry(1, 500), cls_entry(0, 4500)};
  frer_gate_change(GateA, list_a7, 5000, 0, now_ns() + 60_000, cct_a7);
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, now_ns() + 8000);
  apb_write(RegIrqStatus, 32'(1) << omp_cls_ref_pkg::IrqSgError);
  reg_read(omp_cls_ref_pkg::sg_addr(GateA, omp_cls_ref_pkg::SgConfigChangeError), errors);
  frer_gate_request(GateA, list_bad, 5000, now_ns() + 60_000);
  wait_cycles(400);
  reg_expect(omp_cls_ref_pkg::sg_addr(GateA, omp_cls_ref_pkg::SgConfigChangeError), errors + 1,
             "SG_CONFIG_CHANGE_ERROR after a refused replacement");
  cls_expect_irq(omp_cls_ref_pkg::IrqSgError, 1'b1, "refused replacement");
  frer_expect_gate(GateA, 1'b0, -1, list_a6, "refused replacement");
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, cct_a7 + 20_000);
  frer_expect_gate(GateA, 1'b0, -1, list_a6, "past the withdrawn CCT");

  // A second request while the first is still in the calculator replaces
  // it as soon as it is pending
  list_b2 = '{cls_entry(0, 1500, 1), cls_entry(1, 2500, 3)};
  base_first = now_ns() + 50_000;
  base_second = now_ns() + 90_000;
  frer_gate_request(GateB, list_b2, 4000, base_first);
  frer_gate_change(GateB, list_b2, 4000, 0, base_second, cct_b2, 1'b1);
  frer_expect_gate(GateB, 1'b1, base_second, list_b, "request behind the calculator");
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, base_first + 20_000);
  frer_expect_gate(GateB, 1'b1, base_second, list_b, "past the first base");
  frer_two_gate_traffic(GateA, FrerDaA, GateB, FrerDaB, base_second + 20_000);
  frer_expect_gate(GateB, 1'b0, base_second, list_b2, "past the second base");
  cls_finish(handles, funcs);
  frer_report("stream gate replacement");
endtask

// Sequence wrap at a reset timeout, one frame meeting the sweeper

// Cycle that ends at the first edge with rst_n high
longint frer_rise_cycle;
logic frer_rst_previous;

always @(posedge clk) begin
  if (rst_n && !frer_rst_previous) frer_rise_cycle = cycle;
  frer_rst_previous <= rst_n;
end

// Read stage cycle of the sweeper's visit of a function on an idle port.
// The internal reset ends two edges after rst_n rises, the millisecond count
// starts in the next cycle, a round starts in the cycle after each
// 533,333rd cycle of the count and function f follows f + 1 cycles later.
function automatic longint frer_visit_at(input int unsigned func, input longint round);
  return frer_rise_cycle + 2 + round * FrerCyclesPerMs + longint'(func) + 1;
endfunction

// A decision reaches the read stage nine cycles after the edge at which the
// link partner drives the header's completing word. The word is taken a
// cycle later, the header follows in three and the recovery request in five.
localparam longint FrerDecideAfterEdge = 9;

// Receive clock enable at the source's edge that reads cycle value at, as
// seen from a falling edge whose cycle value is now
function automatic bit frer_ce_at(input longint at);
  longint ahead;
  longint step;
  ahead = at - longint'(cycle) + 1;
  step = longint'(ce_step(u_rx_source.speed));
  return (longint'(u_rx_source.accumulator) + ahead * step) % longint'(CeDenominator) < step;
endfunction

// Edge at which word index of an mPacket pushed now goes out
function automatic longint frer_word_edge(input int unsigned index);
  longint edge_now;
  int unsigned seen;
  edge_now = cycle;
  while (!frer_ce_at(edge_now)) edge_now++;
  seen = 0;
  while (seen < index) begin
    edge_now++;
    if (frer_ce_at(edge_now)) seen++;
  end
  return edge_now;
endfunction

// A preemptable frame in one mPacket, with the mPacket for its word edges
function automatic rx_mpacket_t frer_preemptable(input byte unsigned data[$]);
  rx_mpacket_t packets[$];
  int unsigned sizes[$];
  cls_frame_t frame;
  frame = cls_fragments(data, sizes, 1'b1, packets);
  packets[0].gap_bytes = 12;
  cls_push(packets[0], frame, 1'b1, 1'b1);
  return packets[0];
endfunction

// Push a preemptable frame so that its header word goes out at edge target
task automatic frer_place(input byte unsigned data[$], input longint target,
                          output rx_mpacket_t packet);
  int unsigned index;
  index = cls_header_word(data);
  forever begin
    @(negedge clk);
    if (u_rx_source.queue.size() != 0 || u_rx_source.words.size() != 0) continue;
    if (frer_word_edge(index) >= target) break;
  end
  if (frer_word_edge(index) != target)
    tb_fail($sformatf("header word edge %0d missed, the source was free too late", target));
  packet = frer_preemptable(data);
endtask

// A function whose visit in the given round meets a receive word edge with
// the decision placed offset cycles from the visit, or -1
function automatic int frer_meeting_func(input longint round, input int offset,
                                         input int skip);
  for (int f = 0; f < omp_cls_ref_pkg::NumRecovery; f++) begin
    if (f != skip && frer_ce_at(frer_visit_at(f, round) + offset - FrerDecideAfterEdge)) return f;
  end
  return -1;
endfunction

// Copies seq and seq + 1 on both MACs, the preemptable copy of seq + 1
// decided offset cycles from the visit of func that resets it. The wording
// of the visit's phase leaves a cycle open, so the decision can come first
// and discard the copy, or the visit first and reset the function, which
// then takes the copy. The discard count at the port tells which.
task automatic frer_meet(input int unsigned func, input int unsigned seq, input longint visit,
                         input int offset);
  byte unsigned data[$];
  rx_mpacket_t packet;
  logic [31:0] discarded;
  logic [31:0] counted;
  while (longint'(cycle) < visit - 8000) @(posedge clk);
  cls_frame_bytes(FrerDaB, -1, 0, seq, 80, data);
  void'(cls_express(data));
  cls_frame_bytes(FrerDaB, -1, 0, seq, 80, data);
  void'(cls_preemptable(data));
  cls_frame_bytes(FrerDaB, -1, 0, seq + 1, 80, data);
  void'(cls_express(data));
  cls_frame_bytes(FrerDaB, -1, 0, seq + 1, 80, data);
  frer_place(data, visit + offset - FrerDecideAfterEdge, packet);
  cls_hold = 1'b1;
  reg_read(omp_cls_ref_pkg::rcv_counter_addr(func, omp_cls_ref_pkg::RcvDiscarded), discarded);
  while (longint'(cycle) < visit + 40) @(posedge clk);
  reg_read(omp_cls_ref_pkg::rcv_counter_addr(func, omp_cls_ref_pkg::RcvDiscarded), counted);
  if (counted == discarded + 1) begin
    $display("sweep: function %0d, decision %0d cycle(s) from the visit due at %0d: %s", func,
             offset, visit, "the decision went first and discarded the copy");
    cls_hold = 1'b0;
    while (cls_events.size() != 0) @(posedge clk);
    cls_ref.frer[func].sweep_visit();
  end else begin
    if (counted != discarded)
      tb_fail($sformatf("RCV_DISCARDED[%0d] went from %0d to %0d at the visit", func, discarded,
                        counted));
    $display("sweep: function %0d, decision %0d cycle(s) from the visit due at %0d: %s", func,
             offset, visit, "the visit went first and the copy passed");
    cls_ref.frer[func].sweep_visit();
    cls_hold = 1'b0;
  end
endtask

task automatic test_frer_wrap_sweep();
  localparam int unsigned History = 4;
  int unsigned handles[$];
  int unsigned funcs[$];
  byte unsigned data[$];
  int first;
  int second;
  longint round;
  longint reset_visit;
  logic [31:0] value;
  cls_setup(tx_speed_arg());
  watchdog_cycles = cycle + 2_700_000;
  frer_unchecked = 0;

  // The first function is reset by the sweeper in round r, meets a frame in
  // round r + 1 and is reset again in round r + 2. The second meets a frame
  // in round r + 3, with the decision a cycle earlier.
  @(negedge clk);
  round = (longint'(cycle) + 40_000 - frer_rise_cycle) / FrerCyclesPerMs + 1;
  first = frer_meeting_func(round + 1, 0, -1);
  second = frer_meeting_func(round + 3, -1, first);
  if (first < 0 || second < 0) begin
    tb_fail("no function's visit meets a receive word edge");
    return;
  end
  reset_visit = frer_visit_at(first, round);
  $display("sweep: function %0d reset at %0d, meeting frames at %0d and %0d", first, reset_visit,
           frer_visit_at(first, round + 1), frer_visit_at(second, round + 3));

  // 65533 to 65535 pass on both MACs
  cls_cam(90, FrerDaB, 1'b0, 0);
  cls_filter(90, 0, 1'b0, -1, first);
  cls_recovery(first, History, 1'b0, 1);
  cls_recovery(second, History, 1'b0, 1);
  handles = '{90};
  funcs = '{first, second};
  for (int unsigned n = 65533; n <= 65535; n++) begin
    cls_frame_bytes(FrerDaB, -1, 0, n, 80, data);
    void'(cls_express(data));
    cls_frame_bytes(FrerDaB, -1, 0, n, 80, data);
    void'(cls_preemptable(data));
  end
  cls_drain();
  cls_check_recovery(first, "before the timeout");

  // Idle past RESET_MS, so the visit resets the function, and not earlier
  while (longint'(cycle) < reset_visit - 40) @(posedge clk);
  reg_read(omp_cls_ref_pkg::rcv_addr(first, omp_cls_ref_pkg::RcvState), value);
  if (value[31])
    tb_fail($sformatf("function %0d reset before its visit due at %0d", first, reset_visit));
  while (longint'(cycle) < reset_visit + 100) @(posedge clk);
  cls_ref.frer[first].sweep_visit();
  cls_check_recovery(first, "after the timeout");

  // 0 and 1 at the next visit, then 65535 and 2 on both MACs
  frer_meet(first, 0, frer_visit_at(first, round + 1), 0);
  for (int unsigned k = 0; k < 2; k++) begin
    cls_frame_bytes(FrerDaB, -1, 0, k == 0 ? 65535 : 2, 80, data);
    void'(cls_express(data));
    cls_frame_bytes(FrerDaB, -1, 0, k == 0 ? 65535 : 2, 80, data);
    void'(cls_preemptable(data));
  end
  cls_drain();
  cls_check_recovery(first, "after the wrap");
  while (longint'(cycle) < frer_visit_at(first, round + 2) + 100) @(posedge clk);
  cls_ref.frer[first].sweep_visit();
  cls_check_recovery(first, "after the second timeout");

  // The stream moves to the second function, 3 and 4 meet its visit
  cls_filter(90, 0, 1'b0, -1, second);
  frer_meet(second, 3, frer_visit_at(second, round + 3), -1);
  cls_frame_bytes(FrerDaB, -1, 0, 5, 80, data);
  void'(cls_express(data));
  cls_frame_bytes(FrerDaB, -1, 0, 5, 80, data);
  void'(cls_preemptable(data));
  cls_finish(handles, funcs);
  frer_report("wrap at the timeout");
endtask

// Stream gate restarts that the calculator refuses, from steps of
// 2 x 10^10 s, which put the reference more than 2^64 ns from the base

localparam longint SgEpochStepSec = 64'sd20_000_000_000;
localparam longint SgEpochShortSec = 64'sd1_000_000_000;
localparam logic [47:0] SgDaStop = 48'h02_00_5E_40_00_07;

// SG_CCT_NS to SG_CCT_SEC_HI
task automatic sg_read_cct(input int unsigned gate, output logic [31:0] values[3]);
  for (int i = 0; i < 3; i++)
    reg_read(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgCctNs + 4 * i), values[i]);
endtask

// An epoch step whose restart the calculator refuses. The instance then
// answers its admin state with one error counted, first to a frame looked up
// as soon as the specification's bound lets it follow the step.
task automatic sg_refused_step(input int unsigned gate, input longint delta_sec, input bit changed,
                               input bit pending, input string label);
  logic [31:0] errors;
  logic [31:0] value;
  cls_sg_state_t admin;
  int lengths[omp_cls_ref_pkg::NumGates];
  longint step_from;
  cls_drain();
  apb_write(RegIrqStatus, (32'(1) << omp_cls_ref_pkg::IrqSgChanged) |
            (32'(1) << omp_cls_ref_pkg::IrqSgError));
  reg_read(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgConfigChangeError), errors);
  foreach (lengths[h]) lengths[h] = -1;
  lengths[gate] = 0;
  foreach (cls_ref.gates[gate].epochs[i])
    if (cls_ref.gates[gate].epochs[i].entries.size() > lengths[gate])
      lengths[gate] = cls_ref.gates[gate].epochs[i].entries.size();
  admin = cls_ref.gates[gate].admin;
  @(negedge clk);
  step_from = cycle;
  epoch_step(delta_sec);
  cls_ref.gates[gate].stop(now_ns());
  cls_after_step(step_from + 1, lengths, '{gate}, '{SgDaStop}, '{-1}, '{admin.open}, label);
  wait_cycles(3000);
  reg_expect(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgConfigChangeError), errors + 1,
             {label, ": SG_CONFIG_CHANGE_ERROR"});
  cls_expect_irq(omp_cls_ref_pkg::IrqSgError, 1'b1, label);
  cls_expect_irq(omp_cls_ref_pkg::IrqSgChanged, changed, label);
  reg_read(omp_cls_ref_pkg::sg_addr(gate, omp_cls_ref_pkg::SgStatus), value);
  if (value[0] != pending || value[1] != admin.open || value[7] != admin.ipv_valid ||
      (admin.ipv_valid && value[6:4] != admin.ipv))
    tb_fail($sformatf("%s: SG_STATUS[%0d] is 0x%08h after the refused restart", label, gate,
                      value));
  $display("stream gate %0d: %s: step of %0d s refused", gate, label, delta_sec);
endtask

task automatic test_sg_restart_refused();
  localparam int unsigned Gate = 14;
  int unsigned handles[$];
  int unsigned funcs[$];
  cls_sg_entry_t first[$];
  cls_sg_entry_t second[$];
  cls_sg_entry_t third[$];
  longint cct;
  logic [31:0] before_step[3];
  logic [31:0] after_step[3];
  logic [31:0] value;
  omp_time_t expected_cct;
  set_time(64'd1_700_000_000_000_000_000);
  cls_setup(tx_speed_arg());
  watchdog_cycles = cycle + 3_000_000;
  frer_unchecked = 0;
  apb_write(RegIrqStatus, 32'hFFFF_FFFF);
  cls_cam(84, SgDaStop, 1'b0, 0);
  cls_cam(85, SgDaStop, 1'b1, 300);
  cls_filter(84, 0, 1'b0, Gate);
  cls_filter(85, 0, 1'b0, Gate);
  handles = '{84, 85};
  cls_gate_admin(Gate, 1'b1, 1'b1, 6);
  first = '{cls_entry(1, 3000, 2), cls_entry(0, 2000)};
  second = '{cls_entry(0, 1500), cls_entry(1, 2500, 3)};
  third = '{cls_entry(1, 4000, 5), cls_entry(0, 2000)};

  // A running list
  frer_gate_change(Gate, first, 5000, 0, now_ns() + 30_000, cct);
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, cct + 30_000);

  // A step the calculator takes. It is a whole number of cycles, so the
  // list carries on on its grid.
  cls_drain();
  reg_read(omp_cls_ref_pkg::sg_addr(Gate, omp_cls_ref_pkg::SgConfigChangeError), value);
  epoch_step(SgEpochShortSec);
  wait_cycles(3000);
  reg_expect(omp_cls_ref_pkg::sg_addr(Gate, omp_cls_ref_pkg::SgConfigChangeError), value,
             "SG_CONFIG_CHANGE_ERROR after a step of 10^9 s");
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, now_ns() + 20_000);
  cls_drain();
  foreach (handles[i]) cls_check_stream(handles[i], "step of 10^9 s");

  // A step with nothing pending
  sg_read_cct(Gate, before_step);
  sg_refused_step(Gate, SgEpochStepSec, 1'b0, 1'b0, "running list");
  frer_expect_gate(Gate, 1'b0, -1, first, "running list stopped");
  sg_read_cct(Gate, after_step);
  if (after_step != before_step) tb_fail("SG_CCT changed by the refused restart");
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, now_ns() + 20_000);
  cls_drain();
  foreach (handles[i]) cls_check_stream(handles[i], "running list stopped");

  // Software starts a list again in the new epoch, then a change pending
  // well ahead and a step back
  frer_gate_change(Gate, second, 4000, 0, now_ns() + 30_000, cct);
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, cct + 20_000);
  frer_gate_change(Gate, third, 6000, 0, now_ns() + 150_000, cct);
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, now_ns() + 8000);
  sg_refused_step(Gate, -SgEpochStepSec, 1'b0, 1'b1, "pending change ahead");
  frer_expect_gate(Gate, 1'b1, -1, second, "pending change ahead");
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, now_ns() + 15_000);
  cls_drain();
  foreach (handles[i]) cls_check_stream(handles[i], "pending change ahead");

  // Forward again before the CCT, which leaves the change waiting, and the
  // pending list then starts at its CCT
  reg_read(omp_cls_ref_pkg::sg_addr(Gate, omp_cls_ref_pkg::SgConfigChangeError), value);
  epoch_step(SgEpochStepSec);
  wait_cycles(3000);
  reg_expect(omp_cls_ref_pkg::sg_addr(Gate, omp_cls_ref_pkg::SgConfigChangeError), value,
             "SG_CONFIG_CHANGE_ERROR after a step while a list waits");
  frer_expect_gate(Gate, 1'b1, cct, second, "step while a list waits");
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, cct + 30_000);
  cls_drain();
  foreach (handles[i]) cls_check_stream(handles[i], "pending list started");
  cls_expect_irq(omp_cls_ref_pkg::IrqSgChanged, 1'b1, "pending list started");
  frer_expect_gate(Gate, 1'b0, cct, third, "pending list started");

  // A step forward past the CCT of a pending change: the change takes
  // effect and then stops
  frer_gate_change(Gate, second, 4000, 0, now_ns() + 100_000, cct);
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, now_ns() + 8000);
  expected_cct = epoch_time(cct);
  cls_drain();
  cls_ref.gates[Gate].cancel_pending(now_ns());
  sg_refused_step(Gate, SgEpochStepSec, 1'b1, 1'b0, "pending change passed");
  frer_expect_gate(Gate, 1'b0, -1, second, "pending change passed");
  sg_read_cct(Gate, after_step);
  if (after_step != '{expected_cct.ns, expected_cct.sec[31:0], {16'd0, expected_cct.sec[47:32]}})
    tb_fail($sformatf("SG_CCT reads %0d s %0d ns after the change took effect and stopped",
                      {after_step[2][15:0], after_step[1]}, after_step[0]));
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, now_ns() + 15_000);

  // And once more a list from a ConfigChange
  frer_gate_change(Gate, first, 5000, 0, now_ns() + 30_000, cct);
  frer_two_gate_traffic(Gate, SgDaStop, Gate, SgDaStop, cct + 20_000);
  reg_expect(omp_cls_ref_pkg::sg_addr(Gate, omp_cls_ref_pkg::SgConfigChangeError), 3,
             "SG_CONFIG_CHANGE_ERROR at the end");
  cls_finish(handles, funcs);
  frer_report("stream gate restart refused");
endtask

task automatic run_frer_test(input string name, output bit found);
  found = 1'b1;
  if (name.substr(0, 17) == "frer_gate_counters") test_frer_gate_counters();
  else if (name.substr(0, 14) == "frer_sg_replace") test_frer_sg_replace();
  else if (name.substr(0, 14) == "frer_wrap_sweep") test_frer_wrap_sweep();
  else if (name.substr(0, 17) == "sg_restart_refused") test_sg_restart_refused();
  else found = 1'b0;
endtask
