// Transmit-path tests, included in tb_top

typedef struct {
  omp_gcl_op_e op;
  logic [7:0]  gates;
  int unsigned interval;
} tx_entry_t;

// Helpers

function automatic int unsigned tx_plusarg(input string name, input int unsigned default_value);
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return default_value;
endfunction

function automatic omp_speed_e tx_speed_arg();
  int unsigned code;
  code = tx_plusarg("SPEED", 2);
  case (code)
    0: return Speed1G;
    1: return Speed2G5;
    default: return Speed10G;
  endcase
endfunction

function automatic string tx_speed_name(input omp_speed_e speed);
  case (speed)
    Speed1G:  return "1g";
    Speed2G5: return "2g5";
    default:  return "10g";
  endcase
endfunction

// Byte time in picoseconds
function automatic int unsigned tx_byte_ps(input omp_speed_e speed);
  case (speed)
    Speed1G:  return 8000;
    Speed2G5: return 3200;
    default:  return 800;
  endcase
endfunction

function automatic int unsigned tx_bytes_to_cycles(input omp_speed_e speed,
                                                   input int unsigned bytes);
  return (bytes * tx_byte_ps(speed) + ClockPeriodPs - 1) / ClockPeriodPs;
endfunction

task automatic tx_set_speed(input omp_speed_e speed);
  apb_write(RegPortCtrl, 32'(speed));
  set_pcs_speed(speed);
endtask

task automatic tx_expect_counter(input logic [15:0] addr, input logic [31:0] expected_value,
                                 input string name);
  reg_expect(addr, expected_value, name);
endtask

// MM_CTRL with preemption on or off
task automatic tx_preemption(input logic [7:0] preemptable, input bit enable,
                             input bit verify_disable, input int unsigned add_frag_size,
                             input int unsigned verify_time_ms);
  logic [31:0] value;
  apb_write(RegSelCtrl, 32'(preemptable));
  value = '0;
  value[0] = enable;
  value[1] = verify_disable;
  value[9:8] = 2'(add_frag_size);
  value[23:16] = 8'(verify_time_ms);
  apb_write(RegMmCtrl, value);
  mon_add_frag_size = add_frag_size;
endtask

task automatic tx_wait_preempt_active(input bit active, input int unsigned timeout_cycles);
  logic [31:0] status;
  int unsigned waited;
  waited = 0;
  forever begin
    reg_read(RegMmStatus, status);
    if (status[4] == active) return;
    wait_cycles(50);
    waited += 60;
    if (waited > timeout_cycles) begin
      tb_fail($sformatf("PREEMPT_ACTIVE did not become %0b (MM_STATUS 0x%08h)", active, status));
      return;
    end
  end
endtask

// Wait until the wire has shown count verify mPackets, or timeout_cycles
task automatic tx_wait_verify_seen(input int unsigned count, input int unsigned timeout_cycles);
  int unsigned waited;
  waited = 0;
  while (verify_seen < count && waited < timeout_cycles) begin
    @(posedge clk);
    waited++;
  end
endtask

// Wait until a class holds few enough buffer lines and frames to take one
// more. need is the length the queue judges room on (Q_MAX_SDU when the
// length is not given).
function automatic int unsigned tx_line_bytes(input int unsigned len);
  return 8 * ((len + 7) / 8);
endfunction

task automatic tx_pace(input int unsigned tc, input int unsigned need, input int unsigned max_bytes,
                       input int unsigned max_frames);
  int unsigned bytes;
  int unsigned frames;
  forever begin
    bytes  = 0;
    frames = 0;
    foreach (expected[id]) begin
      if (expected[id].tc == tc) begin
        bytes += tx_line_bytes(expected[id].len());
        frames++;
      end
    end
    if (bytes + tx_line_bytes(need) <= max_bytes && frames < max_frames) return;
    @(posedge clk);
  end
endtask

// Program the admin list and request a config change
task automatic tx_program_list(input tx_entry_t entries[$], input int unsigned cycle_ns,
                               input longint base_ns);
  omp_time_t base;
  base = ns_to_time(base_ns);
  foreach (entries[i]) begin
    apb_write(RegAdminList + 16'(8 * i), {16'd0, entries[i].gates, 6'd0, entries[i].op});
    apb_write(RegAdminList + 16'(8 * i + 4), entries[i].interval);
  end
  apb_write(RegAdminListLen, 32'(entries.size()));
  apb_write(RegAdminCycleTime, cycle_ns);
  apb_write(RegAdminCycleExt, 0);
  apb_write(RegAdminBaseNs, base.ns);
  apb_write(RegAdminBaseSecLo, base.sec[31:0]);
  apb_write(RegAdminBaseSecHi, {16'd0, base.sec[47:32]});
  apb_write(RegGclCtrl, 32'h0000_FF01);
  apb_write(RegGclConfigChange, 1);
endtask

// Wait for CONFIG_PENDING to clear and the list to be operational
task automatic tx_wait_config(input int unsigned list_len, input int unsigned timeout_cycles);
  logic [31:0] status;
  logic [31:0] oper_len;
  int unsigned waited;
  waited = 0;
  forever begin
    reg_read(RegGclStatus, status);
    reg_read(RegOperListLen, oper_len);
    if (!status[0] && oper_len == list_len) return;
    wait_cycles(200);
    waited += 210;
    if (waited > timeout_cycles) begin
      tb_fail($sformatf(
              "config change not done (GCL_STATUS 0x%08h, OPER_LIST_LEN %0d)", status, oper_len));
      return;
    end
  end
endtask

// Strict priority: no frame starts while a higher class has waited longer
// than the window since its last word was taken.
function automatic void tx_check_priority(input int unsigned window);
  int unsigned violations;
  violations = 0;
  foreach (seen[a]) begin
    foreach (seen[b]) begin
      tb_frame higher;
      if (seen[b].tc <= seen[a].tc || seen[b].start_cycle <= seen[a].start_cycle) continue;
      if (!frame_by_id.exists(seen[b].id)) continue;
      higher = frame_by_id[seen[b].id];
      if (higher.last_accept_cycle + window < seen[a].start_cycle) begin
        if (violations++ < 5) begin
          tb_fail($sformatf(
                  "priority: frame %0d of class %0d started at %0d while frame %0d of class %0d was ready from %0d",
                  seen[a].id,
                  seen[a].tc,
                  seen[a].start_cycle,
                  seen[b].id,
                  seen[b].tc,
                  higher.last_accept_cycle
                  ));
        end
      end
    end
  end
  $display("priority check: %0d frames, window %0d cycles, %0d violations", seen.size(), window,
           violations);
endfunction

function automatic int unsigned tx_priority_window(input omp_speed_e speed);
  return 24 + 6 * ce_period_cycles(speed);
endfunction

// Tests

// One frame at a time in each class, on an idle link
localparam int unsigned IdleStartCycles = 20;
localparam int unsigned LineQueueEdges = 3;
localparam int unsigned WriteSlotEdges = 2;

// Index of the first clock edge with rst_n high, edge 1 of the write slot count
int unsigned tx_reset_edge;
always @(posedge clk) if (!rst_n) tx_reset_edge = cycle + 1;

// The edge at which a store-and-forward frame reaches the head of an empty
// queue, from the edges its words were accepted. Every line is queued three
// edges after the word that completes it and takes the next even-numbered
// edge, at least one slot after the line before it.
function automatic int unsigned tx_head_edge(input tb_frame f);
  int unsigned words;
  int unsigned done;
  int unsigned slot;
  int unsigned edge_at;
  words = f.words();
  done  = 0;
  slot  = 0;
  while (done < words) begin
    done = (done + 2 < words) ? done + 2 : words;
    edge_at = f.first_accept_cycle + done - 1 + LineQueueEdges;
    if (slot != 0 && edge_at < slot + WriteSlotEdges) edge_at = slot + WriteSlotEdges;
    if ((edge_at - tx_reset_edge + 1) % 2 != 0) edge_at++;
    slot = edge_at;
  end
  return slot;
endfunction

task automatic test_tx_single();
  omp_speed_e  speed;
  int unsigned lengths  [$];
  int unsigned worst;
  int unsigned worst_ce;
  int unsigned count;
  speed = tx_speed_arg();
  tx_set_speed(speed);
  lengths = '{20, 59, 60, 61, 64, 127, 1500, 1524};
  worst = 0;
  worst_ce = 0;
  count = 0;
  for (int unsigned tc = 0; tc < NumClasses; tc++) begin
    foreach (lengths[i]) begin
      tb_frame frame;
      frame = make_frame(tc, lengths[i]);
      frame.len_valid = (i % 2 == 0);
      send_frame(frame);
      wait_all_sent(200_000);
      count++;
      if (frame.last_accept_cycle - frame.first_accept_cycle != frame.words() - 1) begin
        tb_fail($sformatf("frame %0d: words not back to back, no head edge", frame.id));
      end else if (seen.size() != 0 && seen[$].id == frame.id) begin
        int unsigned head;
        int unsigned start;
        int unsigned ce_wait;
        head = tx_head_edge(frame);
        start = seen[$].present_cycle - head;
        ce_wait = seen[$].start_cycle - seen[$].present_cycle;
        if (start > IdleStartCycles) begin
          $display("express start: frame %0d of %0d bytes on xgmii_tx_o %0d cycles after its head",
                   frame.id, frame.len(), start);
        end
        if (start > worst) worst = start;
        if (ce_wait > worst_ce) worst_ce = ce_wait;
      end
      wait_cycles(60);
    end
  end
  tx_expect_counter(RegTxExpress, count, "TX_EXPRESS");

  // From the head to the start word on xgmii_tx_o, then the wait for tx_ce_i
  measure($sformatf("express_idle_start_%s", tx_speed_name(speed)), longint'(worst),
          IdleStartCycles);
  measure($sformatf("express_idle_ce_wait_%s", tx_speed_name(speed)), longint'(worst_ce),
          ce_period_cycles(speed));
endtask

// Random traffic in every class with random fabric gaps
task automatic test_tx_priority_random();
  omp_speed_e  speed;
  int unsigned frames;
  speed = tx_speed_arg();
  tx_set_speed(speed);
  frames = tx_plusarg("FRAMES_N", 400);
  fabric_gap_percent = tx_plusarg("GAP_PERCENT", 20);
  fabric_frame_gap_max = tx_plusarg("FRAME_GAP", 8);
  for (int unsigned n = 0; n < frames; n++) begin
    tb_frame frame;
    int unsigned tc;
    int unsigned len;
    bit len_valid;
    tc = $urandom_range(NumClasses - 1);
    len = ($urandom_range(3) == 0) ? $urandom_range(1524, 20) : $urandom_range(200, 20);
    len_valid = 1'($urandom_range(1));
    tx_pace(tc, len_valid ? len : 1524, 4000, 40);
    frame = make_frame(tc, len);
    frame.len_valid = len_valid;
    send_frame(frame);
  end
  wait_all_sent(2_000_000);
  tx_check_priority(tx_priority_window(speed));
endtask

// Cut-through for an enabled express class, store-and-forward otherwise
task automatic test_tx_ct_saf();
  omp_speed_e speed;
  tb_frame frames[$];
  bit expect_ct[$];
  speed = tx_speed_arg();
  tx_set_speed(speed);
  apb_write(RegEqCtrl, 32'h0080_0801);
  for (int unsigned n = 0; n < 12; n++) begin
    tb_frame frame;
    int unsigned tc;
    tc = (n % 3 == 2) ? 6 : 7;
    frame = make_frame(tc, (n % 4 == 3) ? 300 : 1500);
    frame.ct_eligible = (n % 3 != 1);
    frame.len_valid = (n % 2 == 0);
    frames.push_back(frame);
    expect_ct.push_back(tc == 7 && frame.ct_eligible);
    send_frame(frame);
    wait_all_sent(200_000);
    wait_cycles(50);
  end
  foreach (frames[i]) begin
    foreach (seen[j]) begin
      if (seen[j].id != frames[i].id) continue;
      if (expect_ct[i] && seen[j].start_cycle >= frames[i].last_accept_cycle) begin
        tb_fail($sformatf(
                "cut-through frame %0d started at %0d, after its last word at %0d",
                frames[i].id,
                seen[j].start_cycle,
                frames[i].last_accept_cycle
                ));
      end
      if (!expect_ct[i] && seen[j].start_cycle <= frames[i].last_accept_cycle) begin
        tb_fail($sformatf(
                "store-and-forward frame %0d started at %0d, before its last word at %0d",
                frames[i].id,
                seen[j].start_cycle,
                frames[i].last_accept_cycle
                ));
      end
    end
  end
endtask

// Frames over Q_MAX_SDU, with the length given and discovered
task automatic test_tx_drop_sdu();
  int unsigned lengths[$];
  bit len_known[$];
  bit dropped[$];
  lengths   = '{100, 300, 300, 200, 201, 201, 60};
  len_known = '{1, 1, 0, 1, 1, 0, 0};
  dropped   = '{0, 1, 1, 0, 1, 1, 0};
  apb_write(RegQMaxSdu + 16'(4 * 3), 200);
  foreach (lengths[i]) begin
    tb_frame frame;
    frame = make_frame(3, lengths[i]);
    frame.len_valid = len_known[i];
    frame.expect_drop = dropped[i];
    send_frame(frame);
  end
  wait_all_sent(200_000);
  wait_cycles(100);
  tx_expect_counter(RegDropSdu + 16'(4 * 3), 4, "DROP_SDU[3]");
  tx_expect_counter(RegDropRoom + 16'(4 * 3), 0, "DROP_ROOM[3]");
endtask

// A cut-through frame of unknown length that grows past Q_MAX_SDU on the wire
task automatic test_tx_drop_sdu_ct();
  tb_frame frame;
  apb_write(RegEqCtrl, 32'h0080_0801);
  apb_write(RegQMaxSdu + 16'(4 * 7), 200);
  frame = make_frame(7, 1000);
  frame.ct_eligible = 1'b1;
  frame.len_valid = 1'b0;
  frame.expect_error_coded = 1'b1;
  send_frame(frame);
  wait_all_sent(200_000);
  frame = make_frame(7, 100);
  frame.ct_eligible = 1'b1;
  send_frame(frame);
  wait_all_sent(200_000);
  tx_expect_counter(RegDropSdu + 16'(4 * 7), 1, "DROP_SDU[7]");
endtask

// Queues filled behind closed gates, lines and descriptors
task automatic test_tx_drop_room();
  tb_frame held[$];
  // Class 2 and 1 closed before any list runs
  apb_write(RegGclCtrl, 32'h0000_F901);
  wait_cycles(20);

  // Lines: two 1500-byte frames fit in 512 lines, a third does not
  for (int unsigned n = 0; n < 5; n++) begin
    tb_frame frame;
    frame = make_frame(2, 1500);
    frame.expect_drop = (n >= 2);
    send_frame(frame);
  end
  begin
    tb_frame frame;
    frame = make_frame(2, 100);
    frame.len_valid = 1'b0;
    frame.expect_drop = 1'b1;
    send_frame(frame);
  end

  // Descriptors: 64 for 512 lines
  for (int unsigned n = 0; n < 70; n++) begin
    tb_frame frame;
    frame = make_frame(1, 20);
    frame.expect_drop = (n >= 64);
    send_frame(frame);
  end
  while (!fabric_idle()) @(posedge clk);
  wait_cycles(20);
  if (fab_room[2]) tb_fail("room[2] high with two 1500-byte frames queued");
  if (!fab_room[3]) tb_fail("room[3] low with its queue empty");
  tx_expect_counter(RegDropRoom + 16'(4 * 2), 4, "DROP_ROOM[2]");
  tx_expect_counter(RegDropRoom + 16'(4 * 1), 6, "DROP_ROOM[1]");
  if (seen.size() != 0) tb_fail("frames left through closed gates");

  // Open the gates and drain
  apb_write(RegGclCtrl, 32'h0000_FF01);
  wait_all_sent(400_000);
  wait_cycles(20);
  if (!fab_room[2]) tb_fail("room[2] low after its queue drained");
endtask

// Store-and-forward frames with the error flag
task automatic test_tx_drop_error();
  for (int unsigned n = 0; n < 8; n++) begin
    tb_frame frame;
    frame = make_frame(n, (n % 2 == 0) ? 64 : 700);
    frame.error = (n % 4 == 1);
    frame.expect_drop = frame.error;
    send_frame(frame);
  end
  wait_all_sent(200_000);
  wait_cycles(100);
  for (int unsigned c = 0; c < NumClasses; c++) begin
    tx_expect_counter(RegDropError + 16'(4 * c), (c % 4 == 1) ? 1 : 0, $sformatf(
                      "DROP_ERROR[%0d]", c));
  end
  tx_expect_counter(RegCtError, 0, "CT_ERROR");
endtask

// Cut-through frame whose last word carries the error flag
task automatic test_tx_ct_error();
  tb_frame frame;
  apb_write(RegEqCtrl, 32'h0080_0801);
  frame = make_frame(7, 1500);
  frame.ct_eligible = 1'b1;
  frame.error = 1'b1;
  frame.expect_error_coded = 1'b1;
  send_frame(frame);
  wait_all_sent(200_000);
  frame = make_frame(7, 200);
  frame.ct_eligible = 1'b1;
  send_frame(frame);
  wait_all_sent(200_000);
  wait_cycles(50);
  tx_expect_counter(RegCtError, 1, "CT_ERROR");
  tx_expect_counter(RegDropError + 16'(4 * 7), 0, "DROP_ERROR[7]");
endtask

// Cut-through frames whose error arrives before they start
task automatic test_tx_ct_error_early();
  tb_frame frame;
  apb_write(RegEqCtrl, 32'h0080_0801);

  // Shorter than CT_THRESHOLD, so the error is known at its end
  frame = make_frame(7, 20);
  frame.ct_eligible = 1'b1;
  frame.error = 1'b1;
  frame.expect_drop = 1'b1;
  send_frame(frame);
  wait_all_sent(100_000);
  wait_cycles(100);

  // Held behind its closed gate until the error arrives
  apb_write(RegGclCtrl, 32'h0000_7F01);
  wait_cycles(20);
  frame = make_frame(7, 400);
  frame.ct_eligible = 1'b1;
  frame.error = 1'b1;
  frame.expect_drop = 1'b1;
  send_frame(frame);
  wait_all_sent(100_000);
  wait_cycles(100);
  apb_write(RegGclCtrl, 32'h0000_FF01);
  wait_cycles(2000);

  frame = make_frame(7, 100);
  frame.ct_eligible = 1'b1;
  send_frame(frame);
  wait_all_sent(100_000);
  tx_expect_counter(RegDropError + 16'(4 * 7), 2, "DROP_ERROR[7]");
  tx_expect_counter(RegCtError, 0, "CT_ERROR");
endtask

// Cut-through frame whose fabric source stalls
task automatic test_tx_underrun();
  tb_frame frame;
  apb_write(RegEqCtrl, 32'h0080_0801);
  frame = make_frame(7, 1500);
  frame.ct_eligible = 1'b1;
  frame.stall_after_words = 50;
  frame.stall_cycles = 3000;
  frame.expect_error_coded = 1'b1;
  send_frame(frame);
  wait_all_sent(200_000);
  frame = make_frame(7, 200);
  frame.ct_eligible = 1'b1;
  send_frame(frame);
  wait_all_sent(200_000);
  wait_cycles(50);
  tx_expect_counter(RegUnderrun, 1, "UNDERRUN");
endtask

// A full queue never holds up another class
task automatic test_tx_full_queue();
  int unsigned dropped;
  logic [31:0] drop_count;
  apb_write(RegGclCtrl, 32'h0000_FD01);
  wait_cycles(20);
  fab_stall_max = 0;
  dropped = 0;
  for (int unsigned n = 0; n < 120; n++) begin
    tb_frame frame;
    if (n % 2 == 0) begin
      frame = make_frame(1, 700);
      // 512 lines take five frames of 88 lines
      frame.expect_drop = (n / 2 >= 5);
      if (frame.expect_drop) dropped++;
    end else begin
      frame = make_frame(5, $urandom_range(300, 20));
      tx_pace(5, frame.len(), 3000, 40);
    end
    send_frame(frame);
  end
  while (!fabric_idle()) @(posedge clk);
  for (int unsigned waited = 0; waited < 200_000; waited++) begin
    bit pending;
    pending = 1'b0;
    foreach (expected[id]) if (expected[id].tc != 1) pending = 1'b1;
    if (!pending) break;
    @(posedge clk);
  end
  reg_read(RegDropRoom + 16'(4 * 1), drop_count);
  if (drop_count != dropped)
    tb_fail($sformatf("DROP_ROOM[1] is %0d, expected %0d", drop_count, dropped));
  if (fab_stall_max > 4) tb_fail($sformatf("fabric ready low for %0d cycles", fab_stall_max));
  foreach (expected[id]) begin
    if (expected[id].tc != 1) tb_fail($sformatf("class 5 frame %0d held up", id));
  end
  apb_write(RegGclCtrl, 32'h0000_FF01);
  wait_all_sent(400_000);
endtask

// Express frames arriving at every point of a long preemptable frame
task automatic test_tx_preempt_cut();
  omp_speed_e speed;
  int unsigned add_frag_size;
  int unsigned points;
  int unsigned frame_cycles;
  int unsigned last_cut_cycles;
  int unsigned offsets[$];
  int unsigned worst;
  int unsigned bound;
  int unsigned cut_frames;
  bit last_legal_seen;
  int unsigned continuations;
  localparam int unsigned PreemptLen = 1000;

  speed = tx_speed_arg();
  add_frag_size = tx_plusarg("AFS", 0);
  points = tx_plusarg("POINTS", 48);
  tx_set_speed(speed);
  tx_preemption(8'h0F, 1'b1, 1'b1, add_frag_size, 10);
  tx_wait_preempt_active(1'b1, 50_000);
  bound = omp_ref_pkg::express_wait_bound_cycles(speed, add_frag_size);

  // Offsets from the preemptable /S/ to the express frame's first word
  frame_cycles = tx_bytes_to_cycles(speed, PreemptLen + 12);
  for (int unsigned i = 0; i < points; i++) offsets.push_back(i * frame_cycles / points);
  last_cut_cycles = tx_bytes_to_cycles(speed, 8 + PreemptLen - 60);
  for (int k = -40; k <= 8; k++) begin
    int value;
    value = int'(last_cut_cycles) - 24 + k * int'(ce_period_cycles(speed)) / 2;
    if (value > 0) offsets.push_back(value);
  end

  worst = 0;
  cut_frames = 0;
  foreach (offsets[i]) begin
    tb_frame preemptable;
    tb_frame express;
    preemptable = make_frame($urandom_range(3), PreemptLen);
    send_frame(preemptable);
    do @(wire_start_ev); while (wire_start_kind != KindStart && wire_start_kind != KindExpress);
    repeat (offsets[i]) @(posedge clk);
    express = make_frame($urandom_range(7, 4), 60);
    send_frame(express);
    wait_all_sent(400_000);
    foreach (seen[j]) begin
      if (seen[j].id == express.id) begin
        int unsigned wait_cycles_taken;
        wait_cycles_taken = seen[j].present_cycle - express.last_accept_cycle;
        if (wait_cycles_taken > worst) worst = wait_cycles_taken;
      end
      if (seen[j].id == preemptable.id && seen[j].fragments > 1) cut_frames++;
    end
    wait_cycles(4 * ce_period_cycles(speed) + 20);
  end

  // Counters against the wire
  continuations = 0;
  foreach (mpackets[i]) if (mpackets[i].kind == KindContinue) continuations++;
  tx_expect_counter(RegTxPreempt, offsets.size(), "TX_PREEMPT");
  tx_expect_counter(RegTxExpress, offsets.size(), "TX_EXPRESS");
  tx_expect_counter(RegFragCountTx, continuations, "FRAG_COUNT_TX");

  // The last legal cut leaves exactly 60 bytes
  last_legal_seen = 1'b0;
  foreach (mpackets[i]) begin
    if (mpackets[i].kind == KindContinue && mpackets[i].ends_with_fcs &&
          mpackets[i].data_bytes == 60)
      last_legal_seen = 1'b1;
  end
  $display("preemption sweep: %0d points, %0d frames cut", offsets.size(), cut_frames);
  if (cut_frames == 0) tb_fail("no preemptable frame was cut");
  if (!last_legal_seen) tb_fail("no frame was cut at its last legal boundary");
  measure($sformatf("express_preempt_wait_%s_afs%0d", tx_speed_name(speed), add_frag_size),
          longint'(worst), longint'(bound));
endtask

// Preemptable classes go whole with an SFD while preemption is off
task automatic test_tx_preempt_inactive();
  omp_speed_e speed;
  speed = tx_speed_arg();
  tx_set_speed(speed);
  tx_preemption(8'h0F, 1'b0, 1'b1, 0, 10);
  wait_cycles(20);
  tx_wait_preempt_active(1'b0, 10_000);
  for (int unsigned n = 0; n < 200; n++) begin
    tb_frame frame;
    int unsigned tc;
    int unsigned len;
    tc  = $urandom_range(NumClasses - 1);
    len = $urandom_range(1524, 20);
    tx_pace(tc, len, 3000, 40);
    frame = make_frame(tc, len);
    send_frame(frame);
  end
  wait_all_sent(2_000_000);
  foreach (mpackets[i]) begin
    if (mpackets[i].kind != KindExpress) begin
      tb_fail($sformatf(
              "mPacket of kind %s at cycle %0d with preemption off",
              mpackets[i].kind.name(),
              mpackets[i].start_cycle
              ));
      break;
    end
  end
  tx_check_priority(tx_priority_window(speed));
  tx_expect_counter(RegFragCountTx, 0, "FRAG_COUNT_TX");
endtask

// Random express and preemptable traffic with preemption active
task automatic test_tx_preempt_random();
  omp_speed_e  speed;
  int unsigned add_frag_size;
  int unsigned frames;
  int unsigned worst;
  int unsigned bound;
  speed = tx_speed_arg();
  add_frag_size = tx_plusarg("AFS", 1);
  frames = tx_plusarg("FRAMES_N", 300);
  tx_set_speed(speed);
  tx_preemption(8'h0F, 1'b1, 1'b1, add_frag_size, 10);
  tx_wait_preempt_active(1'b1, 50_000);
  fabric_gap_percent   = tx_plusarg("GAP_PERCENT", 10);
  fabric_frame_gap_max = tx_plusarg("FRAME_GAP", 16);
  for (int unsigned n = 0; n < frames; n++) begin
    tb_frame frame;
    int unsigned tc;
    int unsigned len;
    tc  = $urandom_range(NumClasses - 1);
    len = (tc < 4) ? $urandom_range(1524, 60) : $urandom_range(300, 20);
    tx_pace(tc, len, 4000, 40);
    frame = make_frame(tc, len);
    send_frame(frame);
  end
  wait_all_sent(2_000_000);

  // Express frames that waited behind a preemptable piece
  bound = omp_ref_pkg::express_wait_bound_cycles(speed, add_frag_size);
  worst = 0;
  foreach (seen[i]) begin
    if (!seen[i].preemptable && frame_by_id.exists(seen[i].id)) begin
      int unsigned delay;
      delay = seen[i].start_cycle - frame_by_id[seen[i].id].last_accept_cycle;
      if (delay > worst) worst = delay;
    end
  end
  $display("preempt random: worst express start %0d cycles after its last word (bound %0d)", worst,
           bound);
endtask

// Hold and release from a Set-And-Hold-MAC entry
task automatic test_tx_hold();
  tx_entry_t list[$];
  longint base_ns;
  longint end_ns;
  int unsigned margin_ns;
  int unsigned held_starts;
  int unsigned express_in_hold;
  int unsigned released_starts;
  logic [31:0] holds;
  localparam int unsigned HoldNs = 20_000;
  localparam int unsigned CycleNs = 40_000;

  tx_set_speed(Speed10G);
  tx_preemption(8'h0F, 1'b1, 1'b1, 0, 10);
  tx_wait_preempt_active(1'b1, 50_000);
  list = '{
      '{op: OpSetHold, gates: 8'hFF, interval: HoldNs},
      '{op: OpSetRelease, gates: 8'hFF, interval: CycleNs - HoldNs}
  };
  base_ns = now_ns() + 40_000;
  tx_program_list(list, CycleNs, base_ns);
  tx_wait_config(2, 100_000);
  end_ns = base_ns + 3 * CycleNs;

  // Preemptable and express streams side by side
  fork
    while (now_ns() < end_ns) begin
      tb_frame frame;
      frame = make_frame($urandom_range(3), $urandom_range(1500, 200));
      tx_pace(frame.tc, frame.len(), 3000, 20);
      send_frame(frame);
    end
    while (now_ns() < end_ns) begin
      tb_frame frame;
      frame = make_frame($urandom_range(7, 4), $urandom_range(200, 60));
      tx_pace(frame.tc, frame.len(), 3000, 20);
      send_frame(frame);
      wait_cycles($urandom_range(400, 50));
    end
  join
  wait_all_sent(400_000);

  margin_ns = 40 + 4 * ce_period_cycles(Speed10G) * 2;
  held_starts = 0;
  released_starts = 0;
  express_in_hold = 0;
  foreach (mpackets[i]) begin
    longint offset;
    if (mpackets[i].start_ns < base_ns) continue;
    offset = (mpackets[i].start_ns - base_ns) % longint'(CycleNs);
    if (offset >= longint'(HoldNs) && (mpackets[i].kind == KindStart || mpackets[i].kind == KindContinue))
      released_starts++;
    if (offset < longint'(margin_ns) || offset >= longint'(HoldNs)) continue;
    if (mpackets[i].kind == KindStart || mpackets[i].kind == KindContinue) held_starts++;
    if (mpackets[i].kind == KindExpress) express_in_hold++;
  end
  $display(
      "hold: %0d express and %0d preemptable mPackets started inside hold, %0d preemptable outside",
      express_in_hold, held_starts, released_starts);
  if (held_starts != 0)
    tb_fail($sformatf("%0d preemptable mPackets started during hold", held_starts));
  if (released_starts == 0) tb_fail("no preemptable mPacket outside hold");
  if (express_in_hold == 0) tb_fail("no express frame during hold");
  reg_read(RegHoldCount, holds);
  if (holds < 3) tb_fail($sformatf("HOLD_COUNT is %0d, expected at least 3", holds));
endtask

// A preemptable frame suspended by hold and then abandoned
task automatic test_tx_abandon();
  tx_entry_t list[$];
  longint base_ns;
  string cause;
  int unsigned abandoned_id;
  int unsigned discards_before;
  bit suspended;
  localparam int unsigned HoldNs = 60_000;
  localparam int unsigned CycleNs = 80_000;

  if (!$value$plusargs("CAUSE=%s", cause)) cause = "config";
  tx_set_speed(Speed10G);
  tx_preemption(8'h0F, 1'b1, 1'b1, 0, 10);
  tx_wait_preempt_active(1'b1, 50_000);
  list = '{
      '{op: OpSetRelease, gates: 8'hFF, interval: CycleNs - HoldNs},
      '{op: OpSetHold, gates: 8'hFF, interval: HoldNs}
  };
  base_ns = now_ns() + 30_000;
  tx_program_list(list, CycleNs, base_ns);
  tx_wait_config(2, 100_000);

  // Keep long preemptable frames coming until one is cut by the hold
  suspended = 1'b0;
  abandoned_id = 0;
  for (int attempt = 0; attempt < 4 && !suspended; attempt++) begin
    longint hold_ns;
    hold_ns = base_ns + (longint'(attempt) + 1) * longint'(CycleNs) - longint'(HoldNs);
    while (now_ns() < hold_ns + 2_000) begin
      tb_frame frame;
      if (now_ns() < hold_ns - 3_000) begin
        frame = make_frame($urandom_range(3), 1500);
        tx_pace(frame.tc, frame.len(), 3100, 4);
        send_frame(frame);
      end else begin
        @(posedge clk);
      end
    end
    if (pmac_open) begin
      suspended = 1'b1;
      abandoned_id = pmac_id;
    end
  end
  if (!suspended) begin
    tb_fail("no preemptable frame was suspended by hold");
    return;
  end
  $display("frame %0d suspended by hold, abandoning it by %s", abandoned_id, cause);
  expected.delete(abandoned_id);
  discards_before = partner_discards;

  case (cause)
    "disable": begin
      tx_preemption(8'h0F, 1'b0, 1'b1, 0, 10);
      wait_cycles(200);
      tx_preemption(8'h0F, 1'b1, 1'b1, 0, 10);
    end
    "speed": begin
      tx_set_speed(Speed2G5);
    end
    default: begin
      list = '{'{op: OpSetRelease, gates: 8'hFF, interval: 10_000}};
      tx_program_list(list, 10_000, 0);
      tx_wait_config(1, 200_000);
    end
  endcase
  wait_cycles(100);
  tx_expect_counter(RegAbandon, 1, "ABANDON");

  // The next preemptable frame makes the partner drop the remainder
  for (int unsigned n = 0; n < 4; n++) begin
    tb_frame frame;
    frame = make_frame($urandom_range(3), 300);
    send_frame(frame);
  end
  wait_all_sent(3_000_000);
  if (partner_discards != discards_before + 1) begin
    tb_fail($sformatf("partner discarded %0d frames, expected 1", partner_discards - discards_before
            ));
  end
  foreach (seen[i]) begin
    if (seen[i].id == abandoned_id) tb_fail("abandoned frame was delivered");
  end
endtask

// Verification without a partner fails after verifyLimit attempts
task automatic test_tx_verify_fail();
  logic [31:0] status;
  int unsigned verify_cycles[$];
  int unsigned started;
  int unsigned ms_cycles;
  int unsigned verify_ms;
  int unsigned period;
  int unsigned bound;
  int unsigned expiry;
  int unsigned early;
  int unsigned late;
  int unsigned failed_cycle;
  string starts;
  localparam int unsigned PollCycles = 2000;

  verify_ms = tx_plusarg("VERIFY_MS", 1);
  ms_cycles = 533_333;
  period = verify_ms * ms_cycles;
  bound = 5 * period;
  watchdog_cycles = cycle + verify_ms * 4_000_000;
  tx_preemption(8'h0F, 1'b1, 1'b0, 0, verify_ms);
  started = cycle;
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd2)
    tb_fail($sformatf("VERIFY_STATUS %0d after enable, expected 2", status[2:0]));

  // Up to the third verify mPacket
  while (status[2:0] == 3'd2 && verify_seen < 3 && cycle - started <= bound) begin
    wait_cycles(PollCycles);
    reg_read(RegMmStatus, status);
  end
  foreach (mpackets[i]) begin
    if (mpackets[i].kind == KindVerify) verify_cycles.push_back(mpackets[i].start_cycle);
  end

  // Timer after the third verify mPacket
  // Failure is due one period after its start word. We expect verifying 1%
  // early, as the spacing allows, and failed within two polling steps late,
  // one for the step itself and one for the read.
  early = period / 100;
  late  = 2 * PollCycles;
  if (verify_cycles.size() >= 3) begin
    expiry = verify_cycles[2] + period;
    if (cycle < expiry - early) wait_cycles(expiry - early - cycle);
    reg_read(RegMmStatus, status);
    if (status[2:0] != 3'd2) begin
      tb_fail($sformatf("VERIFY_STATUS %0d %0d cycles after the third verify mPacket, expected 2",
                        status[2:0], cycle - verify_cycles[2]));
    end
  end
  while (status[2:0] == 3'd2 && cycle - started <= bound) begin
    wait_cycles(PollCycles);
    reg_read(RegMmStatus, status);
  end
  failed_cycle = cycle;
  if (status[2:0] != 3'd4) begin
    tb_fail($sformatf("VERIFY_STATUS %0d, expected 4 (failed)", status[2:0]));
  end else if (verify_cycles.size() >= 3 && failed_cycle > expiry + late) begin
    tb_fail($sformatf(
            "verification failed %0d cycles after the third verify mPacket, expected %0d ms",
            failed_cycle - verify_cycles[2], verify_ms));
  end
  foreach (verify_cycles[i]) starts = {starts, $sformatf(" %0d", verify_cycles[i])};
  $display("verify fail: %0d ms, verify mPackets at cycles%s, failed by cycle %0d", verify_ms,
           starts, failed_cycle);
  if (status[4]) tb_fail("PREEMPT_ACTIVE with verification failed");
  if (verify_seen != 3) tb_fail($sformatf("%0d verify mPackets, expected 3", verify_seen));
  for (int i = 1; i < verify_cycles.size(); i++) begin
    int unsigned spacing;
    spacing = verify_cycles[i] - verify_cycles[i-1];
    if (spacing < period - period / 100 || spacing > period + period / 100) begin
      tb_fail($sformatf("verify mPackets %0d cycles apart, expected %0d ms (%0d cycles)", spacing,
                        verify_ms, period));
    end
  end
  tx_expect_counter(RegVerifySent, 3, "VERIFY_SENT");

  // Preemptable frames now go whole with an SFD
  for (int unsigned n = 0; n < 4; n++) send_frame(make_frame(n, 400));
  wait_all_sent(100_000);
  foreach (mpackets[i]) begin
    if (mpackets[i].kind == KindStart || mpackets[i].kind == KindContinue)
      tb_fail("SMD-S or SMD-C sent after verification failed");
  end

  // Clearing PREEMPT_ENABLE returns the status to initial
  tx_preemption(8'h0F, 1'b0, 1'b0, 0, verify_ms);
  wait_cycles(20);
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd1)
    tb_fail($sformatf("VERIFY_STATUS %0d after disable, expected 1", status[2:0]));
endtask

// VERIFY_TIME lowered from 3 to 1 ms halfway through the second millisecond
// of the first wait: that wait ends at 2 ms and the next one takes 1 ms
task automatic test_tx_verify_time_write();
  logic [31:0] status;
  int unsigned verify_cycles[$];
  int unsigned ms_cycles;
  int unsigned expected[2];

  ms_cycles = 533_333;
  watchdog_cycles = cycle + 4_000_000;
  tx_preemption(8'h0F, 1'b1, 1'b0, 0, 3);
  tx_wait_verify_seen(1, 20_000);
  if (verify_seen == 0) begin
    tb_fail("no verify mPacket sent");
    return;
  end
  verify_cycles.push_back(mpackets[$].start_cycle);

  // Same enables, new time
  wait_cycles(verify_cycles[0] + 3 * ms_cycles / 2 - cycle);
  tx_preemption(8'h0F, 1'b1, 1'b0, 0, 1);
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd2)
    tb_fail($sformatf("VERIFY_STATUS %0d after the VERIFY_TIME write, expected 2", status[2:0]));

  // Two more verify mPackets, 2 ms and 1 ms apart
  tx_wait_verify_seen(3, 3 * ms_cycles);
  foreach (mpackets[i]) begin
    if (mpackets[i].kind == KindVerify && mpackets[i].start_cycle > verify_cycles[0])
      verify_cycles.push_back(mpackets[i].start_cycle);
  end
  $display("verify time write: verify mPackets at cycles %0d %0d %0d", verify_cycles[0],
           verify_cycles.size() > 1 ? verify_cycles[1] : 0,
           verify_cycles.size() > 2 ? verify_cycles[2] : 0);
  if (verify_cycles.size() != 3) begin
    tb_fail($sformatf("%0d verify mPackets, expected 3", verify_cycles.size()));
  end else begin
    expected = '{2 * ms_cycles, ms_cycles};
    for (int i = 0; i < 2; i++) begin
      int unsigned spacing;
      spacing = verify_cycles[i+1] - verify_cycles[i];
      if (spacing < expected[i] - expected[i] / 100 || spacing > expected[i] + expected[i] / 100)
        tb_fail($sformatf("verify mPackets %0d and %0d are %0d cycles apart, expected %0d", i + 1,
                          i + 2, spacing, expected[i]));
    end
  end

  tx_preemption(8'h0F, 1'b0, 1'b0, 0, 1);
  wait_cycles(20);
  reg_read(RegMmStatus, status);
  if (status[2:0] != 3'd1)
    tb_fail($sformatf("VERIFY_STATUS %0d after disable, expected 1", status[2:0]));
endtask

function automatic void check_reset_outputs();
  if (fab_rsp.ready || fab_rsp.room != 0) tb_fail("fabric ready or room high in reset");
  if (fab_rx_req.valid) tb_fail("receive fabric valid high in reset");
  if (xgmii_tx !== XgmiiIdleWord) tb_fail("XGMII not idle in reset");
  if (tx_gate_state !== 8'hFF) tb_fail("gate states not all open in reset");
  if (irq) tb_fail("irq high in reset");
  if (apb_rsp.pready) tb_fail("PREADY high in reset");
endfunction

// Wait until an mPacket of the given kind that started at or after
// since_cycle has put word_index words on the wire
task automatic tx_wait_wire_word(input mpacket_kind_e kind, input int unsigned word_index,
                                 input int unsigned since_cycle, input string label);
  int unsigned waited;
  waited = 0;
  forever begin
    @(negedge clk);
    if (mon_in_packet && mon_start_cycle >= since_cycle && wire_start_kind == kind &&
        mon_raw.size() + 1 >= 4 * word_index)
      return;
    if (waited++ > 200_000) begin
      tb_fail($sformatf("%s: word %0d of the frame never reached the wire", label, word_index));
      return;
    end
  end
endtask

// Preemption as the reset tests use it, and Q_MAX_SDU[2] off its reset value
task automatic tx_reset_setup(input bit with_preemption);
  tx_preemption(8'h0F, with_preemption, 1'b1, 1, 10);
  apb_write(RegQMaxSdu + 16'(4 * 2), 1000);
  tx_wait_preempt_active(with_preemption, 50_000);
endtask

// Reset where the wire stands now, in the middle of a frame. An APB access
// and the next fabric frame are offered while it is low, and no port may
// take them. Afterwards the frame's first word must be taken in the third
// cycle, an APB read right after the reset must work and the registers and
// queues must be back at their reset state.
task automatic tx_reset_now(input string label);
  int unsigned rise_cycle;
  int unsigned truncated_before;
  int unsigned apb_cycle;
  logic [31:0] value;
  logic slverr;
  tb_frame after;

  if (!mon_in_packet) tb_fail($sformatf("%s: reset placed outside a frame", label));
  truncated_before = truncated_packets;
  after = make_frame(6, 64);
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  fork
    apply_reset(8);
    begin
      // Outputs follow the reset without waiting for a clock
      #0.1;
      check_reset_outputs();
      apb_req <= '{
          psel: 1'b1,
          penable: 1'b0,
          pwrite: 1'b1,
          paddr: RegSelCtrl,
          pwdata: 32'hFF,
          pstrb: 4'hF,
          pprot: 3'd0
      };
      send_frame(after);
      @(posedge clk);
      apb_req.penable <= 1'b1;
      repeat (6) begin
        @(posedge clk);
        check_reset_outputs();
        if (fab_req.valid !== 1'b1)
          tb_fail($sformatf("%s: no fabric word on offer in reset", label));
      end
      apb_req <= '0;
    end
  join
  apb_busy   = 1'b0;
  rise_cycle = cycle;
  if (truncated_packets != truncated_before + 1)
    tb_fail($sformatf("%s: the frame on the wire was not cut short by the reset", label));

  // Taken in the third cycle
  fork
    begin
      @(posedge clk);
      if (fab_rsp.ready)
        tb_fail($sformatf("%s: fabric ready in the first cycle after reset", label));
      @(posedge clk);
      if (fab_rsp.ready)
        tb_fail($sformatf("%s: fabric ready in the second cycle after reset", label));
      @(posedge clk);
      if (!fab_rsp.ready)
        tb_fail($sformatf("%s: fabric ready low in the third cycle after reset", label));
    end
    begin
      @(posedge clk);
      apb_read(RegId, value, slverr);
      apb_cycle = cycle;
    end
  join
  if (after.first_accept_cycle != rise_cycle + 2) begin
    tb_fail($sformatf(
            "%s: first fabric word taken %0d cycles after reset, expected in the third",
            label,
            after.first_accept_cycle - rise_cycle + 1
            ));
  end
  if (slverr) tb_fail($sformatf("%s: APB access right after reset answered PSLVERR", label));
  if (value != 32'h4F4D5054)
    tb_fail($sformatf("%s: ID reads 0x%08h right after reset", label, value));
  if (apb_cycle > rise_cycle + 5) begin
    tb_fail($sformatf(
            "%s: APB access right after reset took until cycle %0d (reset rose at %0d)",
            label,
            apb_cycle,
            rise_cycle
            ));
  end

  // Registers are back at reset values, the write offered in reset among
  // them, and the queues are empty
  reg_expect(RegSelCtrl, 0, "SEL_CTRL");
  reg_expect(RegMmCtrl, 32'h000A_0000, "MM_CTRL");
  reg_expect(RegQMaxSdu + 16'(4 * 2), 1524, "Q_MAX_SDU[2]");
  mon_add_frag_size = 0;
  wait_all_sent(100_000);
  reg_expect(RegTxExpress, 1, "TX_EXPRESS");
  for (int unsigned n = 0; n < 8; n++) send_frame(make_frame(n, $urandom_range(300, 20)));
  wait_all_sent(200_000);
endtask

// Reset on a chosen word of a long frame of each MAC, and while a
// preemptable frame is suspended behind an express one, each time with more
// frames queued behind it
task automatic test_tx_reset();
  localparam int unsigned LongLen = 1500;
  localparam int unsigned LongWords = (LongLen + 8) / 4;
  bit with_preemption;
  int unsigned since;
  int unsigned word_index;
  tb_frame long_frame;

  with_preemption = tx_plusarg("PREEMPT", 1) != 0;

  // Express MAC
  tx_reset_setup(with_preemption);
  since = cycle;
  long_frame = make_frame(with_preemption ? $urandom_range(7, 4) : $urandom_range(7), LongLen);
  send_frame(long_frame);
  for (int unsigned n = 0; n < 12; n++)
    send_frame(make_frame($urandom_range(7), $urandom_range(900, 60)));
  word_index = $urandom_range(LongWords - 8, 8);
  tx_wait_wire_word(KindExpress, word_index, since, "express");
  $display("reset on word %0d of an express frame", word_index);
  tx_reset_now("express");
  if (!with_preemption) return;

  // Preemptable MAC, with only preemptable frames behind it
  tx_reset_setup(1'b1);
  since = cycle;
  send_frame(make_frame($urandom_range(1, 0), LongLen));
  for (int unsigned n = 0; n < 12; n++)
    send_frame(make_frame($urandom_range(3), $urandom_range(900, 60)));
  word_index = $urandom_range(LongWords - 8, 8);
  tx_wait_wire_word(KindStart, word_index, since, "preemptable");
  $display("reset on word %0d of a preemptable frame", word_index);
  tx_reset_now("preemptable");

  // Suspended preemptable frame: an express frame cuts it, and the reset
  // comes while the express frame is on the wire
  tx_reset_setup(1'b1);
  since = cycle;
  send_frame(make_frame($urandom_range(1, 0), LongLen));
  tx_wait_wire_word(KindStart, 40, since, "suspended");
  since = cycle;
  send_frame(make_frame($urandom_range(7, 4), LongLen));
  for (int unsigned n = 0; n < 12; n++)
    send_frame(make_frame($urandom_range(7), $urandom_range(900, 60)));
  word_index = $urandom_range(LongWords - 8, 8);
  tx_wait_wire_word(KindExpress, word_index, since, "suspended");
  if (!pmac_open) tb_fail("suspended: no preemptable frame suspended at the reset");
  $display("reset on word %0d of an express frame, frame %0d suspended", word_index, pmac_id);
  tx_reset_now("suspended");
endtask

// Reset values of the register map and PSLVERR on undecoded addresses
task automatic test_tx_regs();
  logic [31:0] value;
  logic slverr;
  logic [15:0] holes[$];

  reg_expect(RegId, 32'h4F4D5054, "ID");
  reg_expect(RegVersion, 32'h0001_0000, "VERSION");
  reg_expect(RegPortCtrl, 32'h0000_0002, "PORT_CTRL");
  reg_expect(RegIrqStatus, 0, "IRQ_STATUS");
  reg_expect(RegIrqEnable, 0, "IRQ_ENABLE");
  reg_expect(RegEqCtrl, 32'h0000_0801, "EQ_CTRL");
  for (int unsigned c = 0; c < NumClasses; c++) begin
    reg_expect(RegQPart + 16'(4 * c), (32'd512 << 16) | (512 * c), $sformatf("Q_PART[%0d]", c));
    reg_expect(RegQMaxSdu + 16'(4 * c), 1524, $sformatf("Q_MAX_SDU[%0d]", c));
    reg_expect(RegDropSdu + 16'(4 * c), 0, $sformatf("DROP_SDU[%0d]", c));
    reg_expect(RegDropRoom + 16'(4 * c), 0, $sformatf("DROP_ROOM[%0d]", c));
    reg_expect(RegDropError + 16'(4 * c), 0, $sformatf("DROP_ERROR[%0d]", c));
    reg_expect(RegTxOverrun + 16'(4 * c), 0, $sformatf("TX_OVERRUN[%0d]", c));
  end
  reg_expect(RegCtError, 0, "CT_ERROR");
  reg_expect(RegSelCtrl, 0, "SEL_CTRL");
  reg_expect(RegAbandon, 0, "ABANDON");
  reg_expect(RegMmCtrl, 32'h000A_0000, "MM_CTRL");
  reg_expect(RegMmStatus, 32'h0000_0001, "MM_STATUS");
  reg_read(RegHoldAdvance, value);
  reg_read(RegReleaseAdvance, value);
  reg_expect(RegTxExpress, 0, "TX_EXPRESS");
  reg_expect(RegTxPreempt, 0, "TX_PREEMPT");
  reg_expect(RegFragCountTx, 0, "FRAG_COUNT_TX");
  reg_expect(RegHoldCount, 0, "HOLD_COUNT");
  reg_expect(RegUnderrun, 0, "UNDERRUN");
  reg_expect(RegVerifySent, 0, "VERIFY_SENT");
  reg_expect(RegGclCtrl, 32'h0000_FF00, "GCL_CTRL");
  reg_expect(RegAdminListLen, 0, "ADMIN_LIST_LEN");
  reg_expect(RegAdminCycleTime, 0, "ADMIN_CYCLE_TIME");
  reg_expect(RegAdminCycleExt, 0, "ADMIN_CYCLE_EXT");
  reg_expect(RegAdminBaseNs, 0, "ADMIN_BASE_NS");
  reg_expect(RegAdminBaseSecLo, 0, "ADMIN_BASE_SEC_LO");
  reg_expect(RegAdminBaseSecHi, 0, "ADMIN_BASE_SEC_HI");
  reg_expect(RegEgressLatency, 0, "EGRESS_LATENCY");
  reg_expect(RegStepThreshold, 1000, "STEP_THRESHOLD");
  for (int unsigned k = 0; k < 16; k++) begin
    reg_expect(RegAdminSubLen + 16'(4 * k), 0, $sformatf("ADMIN_SUB_LEN[%0d]", k));
    reg_expect(RegOperSubLen + 16'(4 * k), 0, $sformatf("OPER_SUB_LEN[%0d]", k));
  end
  reg_expect(RegGclStatus, 32'h0000_FF00, "GCL_STATUS");
  reg_expect(RegOperListLen, 0, "OPER_LIST_LEN");
  reg_expect(RegOperCycleTime, 0, "OPER_CYCLE_TIME");
  reg_expect(RegOperCycleExt, 0, "OPER_CYCLE_EXT");
  reg_expect(RegOperBaseNs, 0, "OPER_BASE_NS");
  reg_expect(RegOperBaseSecLo, 0, "OPER_BASE_SEC_LO");
  reg_expect(RegOperBaseSecHi, 0, "OPER_BASE_SEC_HI");
  reg_expect(RegCctNs, 0, "CCT_NS");
  reg_expect(RegCctSecLo, 0, "CCT_SEC_LO");
  reg_expect(RegCctSecHi, 0, "CCT_SEC_HI");
  reg_expect(RegTickGranularity, 10, "TICK_GRANULARITY");
  reg_expect(RegConfigChangeError, 0, "CONFIG_CHANGE_ERROR");
  if (irq) tb_fail("irq high after reset");

  // Read-only registers ignore writes without error
  apb_write(RegId, 32'h1234_5678);
  reg_expect(RegId, 32'h4F4D5054, "ID after a write");
  apb_write(RegMmStatus, 32'hFFFF_FFFF);
  reg_expect(RegMmStatus, 32'h0000_0001, "MM_STATUS after a write");

  // Unused bits read as zero
  apb_write(RegPortCtrl, 32'hFFFF_FFFD);
  reg_expect(RegPortCtrl, 32'h0000_0001, "PORT_CTRL unused bits");
  apb_write(RegPortCtrl, 32'h0000_0002);
  apb_write(RegSelCtrl, 32'hFFFF_FF5A);
  reg_expect(RegSelCtrl, 32'h0000_005A, "SEL_CTRL unused bits");
  apb_write(RegSelCtrl, 0);

  // Undecoded addresses
  holes = '{
      16'h000C,
      16'h0018,
      16'h00FC,
      16'h0104,
      16'h0160,
      16'h017C,
      16'h01E4,
      16'h01FC,
      16'h0204,
      16'h020C,
      16'h0214,
      16'h0310,
      16'h031C,
      16'h0338,
      16'h0360,
      16'h0428,
      16'h043C,
      16'h04AC,
      16'h04B4,
      16'h04BC,
      16'h0530,
      16'h0620,
      16'h0700,
      16'h1000,
      16'h4800,
      16'h7FFC,
      16'hC000,
      16'hFFFC
  };
  foreach (holes[i]) begin
    apb_read(holes[i], value, slverr);
    if (!slverr) tb_fail($sformatf("read of undecoded 0x%04h answered without PSLVERR", holes[i]));
    apb_access(1'b1, holes[i], 32'hFFFF_FFFF, value, slverr);
    if (!slverr) tb_fail($sformatf("write to undecoded 0x%04h answered without PSLVERR", holes[i]));
  end
endtask

// Back-to-back 64-byte frames at 10 Gb/s
task automatic test_tx_throughput();
  int unsigned frames;
  logic [31:0] underruns;
  longint first_ns;
  longint last_ns;
  longint expected_ps;
  longint measured_ps;
  longint error_ppm;
  int unsigned error_coded;
  frames = tx_plusarg("FRAMES_N", 100_000);
  watchdog_cycles = cycle + frames * 40 + 200_000;
  keep_mpackets = 1'b0;
  tx_set_speed(Speed10G);
  apb_write(RegEqCtrl, 32'h0001_0801);
  for (int unsigned n = 0; n < frames; n++) begin
    tb_frame frame;
    frame = make_frame(0, 60);
    frame.ct_eligible = 1'b1;
    tx_pace(0, 60, 3000, 40);
    send_frame(frame);
    if (n % 1000 == 999) frame_by_id.delete();
  end
  wait_all_sent(200_000);
  reg_read(RegUnderrun, underruns);
  error_coded = 0;
  foreach (seen[i]) if (seen[i].error_coded) error_coded++;
  measure("b2b_64_10g_underruns", longint'(underruns) + longint'(error_coded), 0);
  if (seen.size() == frames) begin
    // 64 bytes, preamble and a 12-byte mean gap at 0.8 ns a byte
    first_ns = seen[0].start_ns;
    last_ns = seen[$].start_ns;
    expected_ps = 84 * 800;
    measured_ps = (last_ns - first_ns) * 1000 / (longint'(frames) - 1);
    error_ppm = (measured_ps - expected_ps) * 1_000_000 / expected_ps;
    if (error_ppm < 0) error_ppm = -error_ppm;
    $display("b2b: %0d frames, %0d ps a frame, line rate %0d ps", frames, measured_ps, expected_ps);
    measure("b2b_64_10g_rate_error_ppm", error_ppm, 10_000);
  end else begin
    tb_fail($sformatf("%0d of %0d frames delivered", seen.size(), frames));
  end
endtask

// Queue need near the top of the 11-bit length range

localparam int unsigned PartitionLines = 512;

function automatic int unsigned tx_lines(input int unsigned len);
  return (len + 7) / 8;
endfunction

// A frame past the library's longest template, padded with random bytes
function automatic tb_frame tx_long_frame(input int unsigned tc, input int unsigned len);
  tb_frame frame;
  frame = make_frame(tc, len > 1524 ? 1524 : len);
  while (frame.data.size() < len) frame.data.push_back(byte'($urandom));
  return frame;
endfunction

// Wait until the fabric is idle and the wire has been quiet for a while
task automatic tx_wait_quiet(input omp_speed_e speed, input int unsigned timeout_cycles);
  int unsigned quiet;
  int unsigned count;
  int unsigned waited;
  int unsigned window;
  window = 2 * tx_bytes_to_cycles(speed, 2100) + 500;
  quiet = 0;
  count = seen.size();
  waited = 0;
  while (!fabric_idle() || quiet < window) begin
    @(posedge clk);
    if (seen.size() != count || mon_in_packet) begin
      count = seen.size();
      quiet = 0;
    end else begin
      quiet++;
    end
    if (++waited > timeout_cycles) begin
      tb_fail("wire still busy at the end of a phase");
      return;
    end
  end
endtask

// Frames that may be dropped for room are sent as expected. At the end of a
// phase the ones that never left are taken out of the scoreboard and
// checked against DROP_ROOM. A dropped frame also fails when even a
// generous count of the lines then in use left room for it: every frame
// that left holds its lines until 32 cycles after its end on the wire, and
// the frame just before it holds its whole need for 12 cycles after its
// last word.
task automatic tx_check_room_phase(input string label, input tb_frame frames[$],
                                   input int unsigned sdu[NumClasses],
                                   input int unsigned sdu_drops[NumClasses],
                                   inout int unsigned drop_room_total[NumClasses],
                                   inout int unsigned drop_sdu_total[NumClasses]);
  int unsigned left_cycle[int unsigned];
  int unsigned missing[NumClasses];
  int unsigned delivered;
  int unsigned too_eager;
  logic [31:0] value;

  foreach (seen[i]) left_cycle[seen[i].id] = seen[i].end_cycle;
  missing = '{default: 0};
  delivered = 0;
  too_eager = 0;
  foreach (frames[i]) begin
    tb_frame frame;
    int unsigned need;
    int unsigned used;
    frame = frames[i];
    if (frame.expect_drop) continue;
    if (left_cycle.exists(frame.id)) begin
      delivered++;
      continue;
    end
    if (expected.exists(frame.id)) expected.delete(frame.id);
    missing[frame.tc]++;

    need = tx_lines(frame.len_valid && frame.len() < sdu[frame.tc] ? frame.len() : sdu[frame.tc]);
    used = 0;
    for (int j = 0; j < i; j++) begin
      tb_frame other;
      int unsigned lines;
      other = frames[j];
      if (other.tc != frame.tc || !left_cycle.exists(other.id)) continue;
      if (left_cycle[other.id] + 32 <= frame.first_accept_cycle) continue;
      lines = tx_lines(other.len());
      if (frame.first_accept_cycle <= other.last_accept_cycle + 12 && !other.len_valid &&
          tx_lines(sdu[other.tc]) > lines)
        lines = tx_lines(sdu[other.tc]);
      used += lines;
    end
    if (used + need <= PartitionLines && too_eager++ < 5) begin
      tb_fail($sformatf(
              "%s: frame %0d of class %0d (%0d bytes, len_valid %0b) dropped with at most %0d of %0d lines in use and a need of %0d",
              label,
              frame.id,
              frame.tc,
              frame.len(),
              frame.len_valid,
              used,
              PartitionLines,
              need
              ));
    end
  end

  for (int unsigned c = 0; c < NumClasses; c++) begin
    drop_room_total[c] += missing[c];
    drop_sdu_total[c] += sdu_drops[c];
    reg_read(RegDropRoom + 16'(4 * c), value);
    if (value != drop_room_total[c])
      tb_fail($sformatf(
              "%s: DROP_ROOM[%0d] is %0d, %0d frames never left", label, c, value, drop_room_total[c]
              ));
    reg_read(RegDropSdu + 16'(4 * c), value);
    if (value != drop_sdu_total[c])
      tb_fail($sformatf("%s: DROP_SDU[%0d] is %0d, expected %0d", label, c, value, drop_sdu_total[c]));
  end
  too_eager = 0;
  foreach (missing[c]) too_eager += missing[c];
  $display("%s: %0d frames left, %0d dropped for room", label, delivered, too_eager);
endtask

// Q_MAX_SDU of 2041 to 2047 needs 256 lines, the largest need a default
// partition can meet twice. Frames go back to back, without a length
// (+LONG=0) or with stated lengths of 2041 to 2047 bytes mixed in
// (+LONG=percent). +SDU sets Q_MAX_SDU, +CLASSES a mask of the classes used,
// +EDGE=1 runs a first phase at 2040 and then one at 2041.
task automatic test_tx_sdu_need();
  omp_speed_e speed;
  int unsigned long_percent;
  int unsigned frames_n;
  int unsigned class_mask;
  int unsigned classes[$];
  int unsigned phase_sdu[$];
  int unsigned drop_room_total[NumClasses];
  int unsigned drop_sdu_total[NumClasses];
  int unsigned sent_total;
  int unsigned left_total;

  speed = tx_speed_arg();
  tx_set_speed(speed);
  long_percent = tx_plusarg("LONG", 0);
  frames_n = tx_plusarg("FRAMES_N", 60);
  class_mask = tx_plusarg("CLASSES", 8'h20);
  for (int unsigned c = 0; c < NumClasses; c++) if (class_mask[c]) classes.push_back(c);
  if (tx_plusarg("EDGE", 0) != 0) phase_sdu.push_back(2040);
  phase_sdu.push_back(tx_plusarg("SDU", 2047));
  drop_room_total = '{default: 0};
  drop_sdu_total = '{default: 0};
  sent_total = 0;

  foreach (phase_sdu[p]) begin
    int unsigned sdu[NumClasses];
    int unsigned sdu_drops[NumClasses];
    tb_frame frames[$];
    string label;

    // Q_MAX_SDU per class, 2041 to 2047 when more than one class is used
    for (int unsigned c = 0; c < NumClasses; c++) sdu[c] = 1524;
    foreach (classes[i]) begin
      sdu[classes[i]] = classes.size() > 1 ? $urandom_range(2047, 2041) : phase_sdu[p];
      if (phase_sdu[p] == 2040) sdu[classes[i]] = 2040;
      apb_write(RegQMaxSdu + 16'(4 * classes[i]), sdu[classes[i]]);
    end
    label = $sformatf("Q_MAX_SDU %0d", phase_sdu[p]);
    sdu_drops = '{default: 0};
    frames.delete();

    for (int unsigned n = 0; n < frames_n; n++) begin
      tb_frame frame;
      int unsigned tc;
      tc = classes[$urandom_range(classes.size() - 1)];
      if ($urandom_range(99) < long_percent) begin
        int unsigned len;
        if (classes.size() > 1) len = $urandom_range(2047, 2041);
        else len = $urandom_range(sdu[tc], sdu[tc] < 2041 ? sdu[tc] : 2041);
        frame = tx_long_frame(tc, len);
        frame.len_valid = 1'b1;
        if (len > sdu[tc]) begin
          frame.expect_drop = 1'b1;
          sdu_drops[tc]++;
        end
      end else begin
        frame = make_frame(tc, $urandom_range(400, 60));
        frame.len_valid = 1'b0;
      end
      frames.push_back(frame);
      send_frame(frame);
    end
    sent_total += frames.size();
    tx_wait_quiet(speed, 4_000_000);
    tx_check_room_phase(label, frames, sdu, sdu_drops, drop_room_total, drop_sdu_total);
  end

  // Every frame that was not dropped left once
  left_total = sent_total;
  for (int unsigned c = 0; c < NumClasses; c++)
    left_total -= drop_room_total[c] + drop_sdu_total[c];
  tx_expect_counter(RegTxExpress, left_total, "TX_EXPRESS");
  if (left_total == 0) tb_fail("no frame left");
endtask

// Like tx_pace for a whole partition, but gives up when the queue never drains
function automatic int unsigned tx_queued_bytes(input int unsigned tc);
  int unsigned bytes;
  bytes = 0;
  foreach (expected[id]) if (expected[id].tc == tc) bytes += tx_line_bytes(expected[id].len());
  return bytes;
endfunction

task automatic tx_pace_bounded(input int unsigned tc, input int unsigned need,
                               input int unsigned timeout_cycles, output bit ok);
  int unsigned waited;
  waited = 0;
  while (tx_queued_bytes(tc) + tx_line_bytes(need) > 8 * PartitionLines) begin
    @(posedge clk);
    if (++waited > timeout_cycles) begin
      tb_fail($sformatf("class %0d: queued frames never left", tc));
      ok = 1'b0;
      return;
    end
  end
  ok = 1'b1;
endtask

// Q_MAX_SDU of 0 sets no limit of the queue's own. The frames are paced so
// that each has room for the largest need.
task automatic test_tx_sdu_zero();
  omp_speed_e speed;
  int unsigned tc;
  int unsigned frames_n;
  bit paced;
  int unsigned sdu[NumClasses];
  int unsigned no_drops[NumClasses];
  int unsigned drop_room_total[NumClasses];
  int unsigned drop_sdu_total[NumClasses];
  tb_frame frames[$];
  speed = tx_speed_arg();
  tx_set_speed(speed);
  tc = tx_plusarg("CLASS", 3);
  frames_n = tx_plusarg("FRAMES_N", 20);
  apb_write(RegQMaxSdu + 16'(4 * tc), 0);
  wait_cycles(10);
  if (!fab_room[tc]) tb_fail($sformatf("room[%0d] low with Q_MAX_SDU 0 and the queue empty", tc));
  for (int unsigned n = 0; n < frames_n; n++) begin
    tb_frame frame;
    int unsigned len;
    len = (n % 4 == 3) ? 1524 : $urandom_range(1524, 60);
    frame = make_frame(tc, len);
    frame.len_valid = (n % 2 == 0);
    tx_pace_bounded(tc, 2047, 100_000, paced);
    if (!paced) break;
    send_frame(frame);
  end
  wait_all_sent(200_000);
  wait_cycles(100);
  if (!fab_room[tc]) tb_fail($sformatf("room[%0d] low after its queue drained", tc));
  tx_expect_counter(RegDropSdu + 16'(4 * tc), 0, $sformatf("DROP_SDU[%0d]", tc));
  tx_expect_counter(RegDropRoom + 16'(4 * tc), 0, $sformatf("DROP_ROOM[%0d]", tc));
  tx_expect_counter(RegTxExpress, seen.size(), "TX_EXPRESS");

  // Back to back without a length, room judged on the largest SDU of 1524
  for (int unsigned c = 0; c < NumClasses; c++) begin
    sdu[c] = 1524;
    no_drops[c] = 0;
    drop_room_total[c] = 0;
    drop_sdu_total[c] = 0;
  end
  frames.delete();
  for (int unsigned n = 0; n < 2 * frames_n; n++) begin
    tb_frame frame;
    frame = make_frame(tc, $urandom_range(400, 60));
    frame.len_valid = 1'b0;
    frames.push_back(frame);
    send_frame(frame);
  end
  tx_wait_quiet(speed, 2_000_000);
  tx_check_room_phase("Q_MAX_SDU 0", frames, sdu, no_drops, drop_room_total, drop_sdu_total);
  tx_expect_counter(RegTxExpress, seen.size(), "TX_EXPRESS");
endtask

// EQ_CTRL.ENABLE cleared while a few frames are queued in random classes,
// with preemption active, at a random moment after the fabric goes idle.
// The frames that leave must be whole and the queued ones are dropped
// without a count. After ENABLE rises again every frame passes.
task automatic test_tx_disable_queued();
  int unsigned trials;
  int unsigned left_before;
  int unsigned dropped;
  int unsigned express_left;
  int unsigned preempt_left;
  int unsigned discards_before;
  logic [31:0] value;

  trials = tx_plusarg("TRIALS", 160);
  tx_set_speed(Speed10G);
  tx_preemption(8'h0F, 1'b1, 1'b1, 0, 10);
  tx_wait_preempt_active(1'b1, 50_000);
  express_left = 0;
  preempt_left = 0;
  dropped = 0;

  for (int unsigned trial = 0; trial < trials; trial++) begin
    tb_frame frames[$];
    int unsigned delay;
    int unsigned left_now;

    // Frames queued, then ENABLE cleared
    frames.delete();
    discards_before = partner_discards;
    left_before = seen.size();
    for (int unsigned n = 0; n < 6; n++) begin
      tb_frame frame;
      frame = make_frame($urandom_range(7), $urandom_range(120, 60));
      frame.len_valid = 1'($urandom_range(1));
      frames.push_back(frame);
      send_frame(frame);
    end
    while (!fabric_idle()) @(posedge clk);
    delay = $urandom_range(150);
    wait_cycles(delay);
    apb_write(RegEqCtrl, 32'h0000_0800);
    wait_cycles(800);

    // What left is scored already, the rest was dropped
    left_now = seen.size() - left_before;
    foreach (frames[i]) begin
      if (expected.exists(frames[i].id)) begin
        expected.delete(frames[i].id);
        dropped++;
      end
    end
    for (int unsigned i = left_before; i < seen.size(); i++) begin
      if (seen[i].preemptable) preempt_left++;
      else express_left++;
    end
    $display("trial %0d: ENABLE cleared %0d cycles after the fabric went idle, %0d of 6 frames left",
             trial, delay, left_now);
    if (partner_discards != discards_before || pmac_open)
      tb_fail($sformatf("trial %0d: a preemptable frame was left unfinished", trial));

    // Enabled again, and everything passes
    apb_write(RegEqCtrl, 32'h0000_0801);
    wait_cycles(10);
    for (int unsigned n = 0; n < 6; n++) begin
      tb_frame frame;
      frame = make_frame($urandom_range(7), $urandom_range(200, 60));
      send_frame(frame);
    end
    left_before = seen.size();
    wait_all_sent(200_000);
    for (int unsigned i = left_before; i < seen.size(); i++) begin
      if (seen[i].preemptable) preempt_left++;
      else express_left++;
    end
    wait_cycles($urandom_range(200, 20));
  end

  $display("disable: %0d frames dropped from the queues in %0d trials", dropped, trials);
  tx_expect_counter(RegTxExpress, express_left, "TX_EXPRESS");
  tx_expect_counter(RegTxPreempt, preempt_left, "TX_PREEMPT");
  tx_expect_counter(RegAbandon, 0, "ABANDON");
  for (int unsigned c = 0; c < NumClasses; c++) begin
    tx_expect_counter(RegDropRoom + 16'(4 * c), 0, $sformatf("DROP_ROOM[%0d]", c));
    tx_expect_counter(RegDropSdu + 16'(4 * c), 0, $sformatf("DROP_SDU[%0d]", c));
    tx_expect_counter(RegDropError + 16'(4 * c), 0, $sformatf("DROP_ERROR[%0d]", c));
  end
endtask

// Tagged frames near Q_MAX_SDU 2047

localparam int unsigned TxTagClass = 7;
localparam int unsigned TxTagFunction = 5;
localparam int unsigned TxTagMaxSdu = 2047;

// A frame with a stated length that gets an R-tag, six bytes longer on the wire
function automatic tb_frame tx_tagged_frame(input int unsigned len, inout int unsigned seq);
  tb_frame frame;
  frame = tx_long_frame(TxTagClass, len);
  frame.len_valid = 1'b1;
  frame.ct_eligible = 1'b1;
  frame.seq_gen_valid = 1'b1;
  frame.seq_gen_idx = TxTagFunction;
  frame.wire_data = frame.data;
  omp_cls_ref_pkg::insert_rtag(frame.wire_data, 16'(seq));
  frame.expect_drop = len + 6 > TxTagMaxSdu;
  seq++;
  return frame;
endfunction

// DROP_SDU and DROP_ROOM of the tagged class against the drops of one phase,
// both cleared for the next
task automatic tx_tag_counts(input string label, input int unsigned sdu_drops,
                             input int unsigned room_drops);
  logic [31:0] value;
  reg_read(RegDropSdu + 16'(4 * TxTagClass), value);
  if (value != sdu_drops)
    tb_fail($sformatf("%s: DROP_SDU[%0d] is %0d, expected %0d", label, TxTagClass, value,
                      sdu_drops));
  apb_write(RegDropSdu + 16'(4 * TxTagClass), 32'd0);
  reg_read(RegDropRoom + 16'(4 * TxTagClass), value);
  if (value != room_drops)
    tb_fail($sformatf("%s: DROP_ROOM[%0d] is %0d, expected %0d", label, TxTagClass, value,
                      room_drops));
  apb_write(RegDropRoom + 16'(4 * TxTagClass), 32'd0);
  $display("tag_sdu: %s: %0d frames over the limit, %0d that fit dropped for room", label,
           sdu_drops, room_drops);
endtask

// Stated lengths of 2042 to 2047 pass Q_MAX_SDU once the tag is counted, so
// every such frame counts in DROP_SDU, also when its queue is full. The
// first phase fills the queue behind a closed gate, the second sends them
// back to back between frames of 2030 to 2041 bytes that fit.
task automatic test_tx_tag_sdu();
  omp_speed_e speed;
  int unsigned threshold;
  int unsigned seq;
  int unsigned sdu_drops;
  int unsigned room_drops;
  int unsigned missing;
  tb_frame fitting[$];
  int unsigned left_cycle[int unsigned];

  speed = tx_speed_arg();
  threshold = tx_plusarg("CT_THR", 0);
  tx_set_speed(speed);
  apb_write(RegEqCtrl, {8'd0, 8'(1 << TxTagClass), 8'(threshold), 8'h01});
  apb_write(RegQMaxSdu + 16'(4 * TxTagClass), TxTagMaxSdu);
  seq = 0;
  sdu_drops = 0;
  room_drops = 0;

  // Full queue: two frames of 256 lines take the whole partition
  apb_write(RegGclCtrl, {16'd0, 8'hFF & ~8'(1 << TxTagClass), 8'h01});
  wait_cycles(20);
  for (int unsigned n = 0; n < 2; n++) send_frame(tx_tagged_frame(2036 + 5 * n, seq));
  for (int unsigned n = 0; n < 12; n++) begin
    tb_frame frame;
    frame = tx_tagged_frame(2042 + n % 6, seq);
    sdu_drops++;
    send_frame(frame);
    if (n % 4 == 3) begin
      frame = tx_tagged_frame(2036 + n % 6, seq);
      frame.expect_drop = 1'b1;
      room_drops++;
      send_frame(frame);
    end
  end
  while (!fabric_idle()) @(posedge clk);
  wait_cycles(20);
  tx_tag_counts("full queue", sdu_drops, room_drops);
  apb_write(RegGclCtrl, 32'h0000_FF01);
  wait_all_sent(400_000);

  // Back to back, the queue often full. A frame that fits may be dropped
  // for room, and then counts in DROP_ROOM.
  sdu_drops = 0;
  for (int unsigned n = 0; n < 24; n++) begin
    tb_frame frame;
    frame = tx_tagged_frame(2030 + n % 12, seq);
    fitting.push_back(frame);
    send_frame(frame);
    frame = tx_tagged_frame(2042 + n % 6, seq);
    sdu_drops++;
    send_frame(frame);
  end
  tx_wait_quiet(speed, 4_000_000);
  foreach (seen[i]) left_cycle[seen[i].id] = seen[i].end_cycle;
  missing = 0;
  foreach (fitting[i]) begin
    if (left_cycle.exists(fitting[i].id)) continue;
    if (expected.exists(fitting[i].id)) expected.delete(fitting[i].id);
    missing++;
  end
  tx_tag_counts("back to back", sdu_drops, missing);
  if (missing == fitting.size()) tb_fail("back to back: no frame left");
  tx_expect_counter(RegUnderrun, 0, "UNDERRUN");
  tx_expect_counter(RegCtError, 0, "CT_ERROR");
  $display("tag_sdu: %0d of %0d frames that fit left", fitting.size() - missing, fitting.size());
endtask

// Cut-through express frames whose first words come with gaps. The first
// pattern is that of a trace at 2.5 Gb/s, with words 0 to 3 handed over two,
// five and seven cycles apart. Every frame must leave whole, without
// UNDERRUN, and the MAC merge's assertions must hold.
task automatic test_tx_ct_first();
  omp_speed_e speed;
  int unsigned threshold;
  int unsigned patterns[3][$];

  speed = tx_speed_arg();
  threshold = tx_plusarg("CT_THR", 2);
  tx_set_speed(speed);
  apb_write(RegEqCtrl, {8'd0, 8'h01, 8'(threshold), 8'h01});
  patterns[0] = '{0, 1, 4, 6};
  patterns[1] = '{0, 0, 5, 6, 2};
  patterns[2] = '{0, 3, 1, 8};

  // Each frame alone on an idle link, one cycle later than the one before,
  // so that the gaps meet every write slot and clock enable phase. At
  // 1 Gb/s the gaps grow with the longer preamble.
  for (int unsigned n = 0; n < 16; n++) begin
    tb_frame frame;
    frame = make_frame(0, 1312);
    frame.ct_eligible = 1'b1;
    frame.len_valid = (n % 4 != 3);
    for (int i = 0; i < patterns[n%3].size(); i++)
      frame.word_gaps.push_back(speed == Speed1G ? patterns[n%3][i] * 5 / 2 : patterns[n%3][i]);
    fabric_gap_percent = (n >= 8) ? 20 : 0;
    wait_cycles(n);
    send_frame(frame);
    wait_all_sent(20_000);
    if (expected.exists(frame.id)) expected.delete(frame.id);
    tx_wait_quiet(speed, 20_000);
  end
  fabric_gap_percent = 0;
  tx_expect_counter(RegUnderrun, 0, "UNDERRUN");
  tx_expect_counter(RegCtError, 0, "CT_ERROR");
  tx_expect_counter(RegTxExpress, 16, "TX_EXPRESS");
endtask

task automatic run_tx_test(input string name, output bit found);
  found = 1'b1;
  if (name.substr(0, 8) == "tx_single") test_tx_single();
  else if (name.substr(0, 17) == "tx_priority_random") test_tx_priority_random();
  else if (name.substr(0, 8) == "tx_ct_saf") test_tx_ct_saf();
  else if (name == "tx_drop_sdu") test_tx_drop_sdu();
  else if (name == "tx_drop_sdu_ct") test_tx_drop_sdu_ct();
  else if (name == "tx_drop_room") test_tx_drop_room();
  else if (name == "tx_drop_error") test_tx_drop_error();
  else if (name == "tx_ct_error") test_tx_ct_error();
  else if (name == "tx_ct_error_early") test_tx_ct_error_early();
  else if (name == "tx_underrun") test_tx_underrun();
  else if (name == "tx_full_queue") test_tx_full_queue();
  else if (name.substr(0, 13) == "tx_preempt_cut") test_tx_preempt_cut();
  else if (name.substr(0, 18) == "tx_preempt_inactive") test_tx_preempt_inactive();
  else if (name.substr(0, 16) == "tx_preempt_random") test_tx_preempt_random();
  else if (name == "tx_hold") test_tx_hold();
  else if (name.substr(0, 9) == "tx_abandon") test_tx_abandon();
  else if (name.substr(0, 13) == "tx_verify_fail") test_tx_verify_fail();
  else if (name == "tx_verify_time_write") test_tx_verify_time_write();
  else if (name.substr(0, 7) == "tx_reset") test_tx_reset();
  else if (name == "tx_regs") test_tx_regs();
  else if (name.substr(0, 12) == "tx_throughput") test_tx_throughput();
  else if (name.substr(0, 10) == "tx_sdu_need") test_tx_sdu_need();
  else if (name.substr(0, 10) == "tx_sdu_zero") test_tx_sdu_zero();
  else if (name.substr(0, 16) == "tx_disable_queued") test_tx_disable_queued();
  else if (name.substr(0, 9) == "tx_tag_sdu") test_tx_tag_sdu();
  else if (name.substr(0, 10) == "tx_ct_first") test_tx_ct_first();
  else found = 1'b0;
endtask
