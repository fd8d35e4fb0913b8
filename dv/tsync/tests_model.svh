// Directed cases of the peer delay protocol models
task automatic run_model_test(input string name, output bit found);
  found = 1'b1;
  err_oscillators();
  if (test_name_is(name, "model_stamp_slot_change")) model_stamp_slot_change_test();
  else if (test_name_is(name, "model_two_resp_fu_first")) model_two_resp_fu_first_test();
  else if (test_name_is(name, "model_two_resp_both")) model_two_resp_both_test();
  else if (test_name_is(name, "model_stale_ratio")) model_stale_ratio_test();
  else if (test_name_is(name, "model_restart_after_complete")) model_restart_after_complete_test();
  else if (test_name_is(name, "model_both_timeouts")) model_both_timeouts_test();
  else found = 1'b0;
endtask

// Helpers

function automatic ts_frame model_arrival(input int c, input int p, input logic [3:0] kind,
                                          input logic [15:0] seq_id, input logic [63:0] source);
  for (int i = 0; i < rx_frames[c][p].size(); i++) begin
    ts_frame frame;
    frame = rx_frames[c][p][i];
    if (frame.is_type(omp_ts_msg_e'(kind)) && frame.fcs_ok && frame.ptp.seq_id == seq_id &&
        frame.ptp.source_clock == source) begin
      return frame;
    end
  end
  return null;
endfunction

// The exchange was the last to complete when the model was last advanced
function automatic bit model_last_done(input int c, input int p, input logic [15:0] seq_id);
  if (err_done_seq[c][p].size() == 0) return 1'b0;
  return err_done_seq[c][p][err_done_seq[c][p].size()-1] == seq_id;
endfunction

task automatic model_counter(input int c, input int p, input ts_counter_e counter,
                             output logic [31:0] value);
  reg_read(c, counter_addr(p, counter), value);
endtask

// The follow-up of a port's own exchange on its receive XGMII
task automatic model_wait_own_follow_up(input int c, input int p, output ts_frame follow_up);
  follow_up = null;
  while (follow_up == null) begin
    err_wait_arrival(c, p, MsgPdelayRespFollowUp, follow_up);
    if (follow_up.ptp.requesting_clock != core_clock_id(c) ||
        follow_up.ptp.requesting_port != 16'(p + 1)) begin
      follow_up = null;
    end
  end
endtask

// Word grid of the port models

function automatic ts_wire_frame model_queued(input int c, input int p, input logic [3:0] kind,
                                              input logic [15:0] seq_id);
  foreach (tx_stream[c][p].queue[i]) begin
    ts_wire_frame frame;
    frame = tx_stream[c][p].queue[i];
    if (frame.kind == FrameCore && frame_ptp_type(frame.bytes) == int'(kind) &&
        {frame.bytes[44], frame.bytes[45]} == seq_id) begin
      return frame;
    end
  end
  return null;
endfunction

function automatic longint model_slot_after(input ts_stream stream, input longint t_fs);
  return floor_div(t_fs - stream.slot0_fs, stream.word_period_fs) + 1;
endfunction

// Cycle in which a core shows a word that starts at a time, the one whose
// closing edge is the first at or after it
function automatic longint model_word_cycle(input int c, input longint t_fs);
  return -floor_div(clock_model[c].first_edge_fs - t_fs, clock_model[c].period_fs) - 1;
endfunction

// Words from a frame's start to the word with its /T/
function automatic longint model_words_to_end(input ts_wire_frame frame);
  return (8 + longint'(frame.bytes.size())) / 4;
endfunction

function automatic ts_frame model_sent(input int c, input int p, input logic [3:0] kind,
                                       input logic [15:0] seq_id, input logic [63:0] requesting);
  for (int i = tx_frames[c][p].size() - 1; i >= 0; i--) begin
    ts_frame frame;
    frame = tx_frames[c][p][i];
    if (frame.is_type(omp_ts_msg_e'(kind)) && frame.ptp.seq_id == seq_id &&
        (kind == MsgPdelayReq || frame.ptp.requesting_clock == requesting)) begin
      return frame;
    end
  end
  return null;
endfunction

// A stamp that returns after its slot moved on. The initiator's request is
// held in the port model until its /T/ lies 6 or 7 cycles before the offer
// of the next request, which is inside the 8 cycles before the tick that
// starts the next exchange as long as that tick leads its offer by less
// than 6 cycles. Its stamp comes back after the offer, where the model can
// place it.

task automatic model_slot_tick(input int round);
  logic [31:0] baseline[NumCounters];
  logic [15:0] seq_id;
  longint offer_cycle;
  longint k0;
  longint start_cycle;
  longint end_slot;
  longint end_cycle;
  ts_wire_frame held;
  ts_stream stream;
  ts_frame sent;
  ts_frame next_request;
  ts_frame follow_up;

  baseline = err_seen_count[0][0];
  err_egress_fault(0, 0, ErrFaultHold, MsgPdelayReq, err_interval_cycles(), seq_id, offer_cycle);
  k0 = floor_div(offer_cycle - err_tick_offer[0] + longint'(CoreCfg.tick_cycles) / 2, CoreCfg.tick_cycles);
  start_cycle = err_aligned(0, k0 + (longint'(1) << (16 + err_log_interval)));
  held = model_queued(0, 0, MsgPdelayReq, seq_id);
  stream = tx_stream[0][0];
  if (held == null) begin
    tb_fail($sformatf("round %0d: Pdelay_Req %0d is not in the port model's queue", round, seq_id));
    return;
  end
  end_slot = model_slot_after(stream, clock_model[0].edge_fs(start_cycle - 7));
  held.ready_fs = stream.slot_fs(end_slot - model_words_to_end(held));
  end_cycle = model_word_cycle(0, stream.slot_fs(end_slot));

  // The next request follows the held one
  err_wait_request(0, 0, next_request);
  sent = model_sent(0, 0, MsgPdelayReq, seq_id, '0);
  if (next_request.ptp.seq_id == seq_id) err_wait_request(0, 0, next_request);
  tb_check(sent != null && sent.end_cycle == end_cycle, $sformatf(
           "round %0d: Pdelay_Req %0d ended in cycle %0d, expected %0d", round, seq_id,
           (sent == null) ? -1 : sent.end_cycle, end_cycle));
  for (int i = msg_log[0][0].size() - 1; i >= 0; i--) begin
    if (msg_log[0][0][i].is_type(MsgPdelayReq) && msg_log[0][0][i].ptp.seq_id == seq_id + 16'd1) begin
      $display("round %0d: Pdelay_Req %0d ended in cycle %0d, its stamp returns in cycle %0d, and Pdelay_Req %0d was offered in cycle %0d (expected %0d)",
               round, seq_id, end_cycle, end_cycle + TxStampCycles, seq_id + 16'd1,
               msg_log[0][0][i].offer_cycle, start_cycle);
      tb_check(msg_log[0][0][i].offer_cycle < end_cycle + TxStampCycles &&
               msg_log[0][0][i].offer_cycle >= end_cycle + 1, $sformatf(
               "round %0d: the next Pdelay_Req was offered in cycle %0d, not within the 8 cycles after cycle %0d",
               round, msg_log[0][0][i].offer_cycle, end_cycle));
    end
  end

  // The next exchange completes with its own t1
  model_wait_own_follow_up(0, 0, follow_up);
  while (follow_up.ptp.seq_id != seq_id + 16'd1) model_wait_own_follow_up(0, 0, follow_up);
  err_wait_quiet(0, 0, 1.0);
  err_checkpoint(0, 0);
  err_expect_delta(baseline, 0, 0, CntTxUnmatched, 1, "after a stamp that met the next exchange");
  err_expect_delta(baseline, 0, 0, CntPdLost, 1, "after a stamp that met the next exchange");
  err_expect_delta(baseline, 0, 0, CntPdEgressTimeout, 1, "after a stamp that met the next exchange");
  tb_check(!err_done(0, 0, seq_id) && err_done(0, 0, seq_id + 16'd1) && model_last_done(0, 0, seq_id + 16'd1),
           $sformatf("round %0d: exchange %0d completed %0b, exchange %0d completed %0b and was last %0b",
                     round, seq_id, err_done(0, 0, seq_id), seq_id + 16'd1, err_done(0, 0, seq_id + 16'd1),
                     model_last_done(0, 0, seq_id + 16'd1)));
  if (next_request != null && next_request.ptp.seq_id == seq_id + 16'd1) begin
    tb_check(err_model[0][0].last_t1 == omp_ts_ref_pkg::stamp_units(err_frame_stamp(0, 0, next_request)),
             $sformatf("round %0d: the model's t1 is not that of Pdelay_Req %0d", round, seq_id + 16'd1));
  end
  tb_check(err_seen_status[0][0][0] == 1'b1 && err_seen_status[0][0][2] == 1'b1, $sformatf(
           "round %0d: PD_STATUS flags %03b after exchange %0d", round, err_seen_status[0][0][2:0],
           seq_id + 16'd1));
endtask

// The responder's Pdelay_Resp is held until its /T/ lies 3 or 4 cycles
// before the record of a newer Pdelay_Req from a scripted requester is
// released, so the old stamp returns after the new request took the slot

task automatic model_slot_responder(input int round);
  logic [31:0] baseline[NumCounters];
  logic [15:0] resp_seq;
  logic [15:0] scripted_seq;
  longint resp_offer;
  longint end_slot;
  longint arrival_cycle;
  longint end_cycle;
  longint first_slot;
  ts_wire_frame held;
  ts_stream source;
  ts_stream stream;
  ts_frame old_response;
  ts_frame arrival;
  ts_frame new_response;
  ts_frame follow_up;
  ts_ptp_msg message;
  omp_ts_stamp_t stamp;
  bit started;

  baseline = err_seen_count[1][0];
  scripted_seq = 16'(700 + round);
  err_egress_fault(1, 0, ErrFaultHold, MsgPdelayResp, 6000, resp_seq, resp_offer);
  held = model_queued(1, 0, MsgPdelayResp, resp_seq);
  if (held == null) begin
    tb_fail($sformatf("round %0d: Pdelay_Resp %0d is not in the port model's queue", round, resp_seq));
    return;
  end
  wait_us(1.0);

  // A request of another clock toward core 1, and where its /T/ lands
  message = err_message(MsgPdelayReq, scripted_seq);
  err_send_message(1, 0, message);
  source = tx_stream[0][0];
  started = 1'b0;
  repeat (4000) begin
    wait_negedge(0);
    if (source.faults.injected.size() == 0 && source.tx_words.size() != 0) begin
      started = 1'b1;
      break;
    end
  end
  if (!started) begin
    tb_fail($sformatf("round %0d: the scripted Pdelay_Req was not sent", round));
    return;
  end
  end_slot = source.next_slot - 1 + longint'(source.tx_words.size());
  arrival_cycle = model_word_cycle(1, rx_slot0_fs[1][0] + end_slot * rx_word_fs[1][0]);

  // The held response ends 3 or 4 cycles after that
  stream = tx_stream[1][0];
  end_slot = model_slot_after(stream, clock_model[1].edge_fs(arrival_cycle + 3));
  first_slot = end_slot - model_words_to_end(held);
  tb_check(first_slot > stream.next_slot && stream.queue.size() != 0 && stream.queue[0] == held &&
           stream.faults.injected.size() == 0, $sformatf(
           "round %0d: the held Pdelay_Resp cannot start in slot %0d (next %0d, %0d queued)", round,
           first_slot, stream.next_slot, stream.queue.size()));
  held.ready_fs = stream.slot_fs(first_slot);
  end_cycle = model_word_cycle(1, stream.slot_fs(end_slot));

  // The new request's response and follow-up
  wait_us(3.0);
  old_response = model_sent(1, 0, MsgPdelayResp, resp_seq, core_clock_id(0));
  arrival = model_arrival(1, 0, MsgPdelayReq, scripted_seq, ErrScriptedClock);
  new_response = model_sent(1, 0, MsgPdelayResp, scripted_seq, ErrScriptedClock);
  follow_up = null;
  for (int i = 0; i < msg_log[1][0].size(); i++) begin
    if (msg_log[1][0][i].is_type(MsgPdelayRespFollowUp) && msg_log[1][0][i].ptp.seq_id == scripted_seq &&
        msg_log[1][0][i].ptp.requesting_clock == ErrScriptedClock) begin
      follow_up = msg_log[1][0][i];
    end
  end
  if (old_response == null || arrival == null || new_response == null || follow_up == null) begin
    tb_fail($sformatf("round %0d: frames missing: Pdelay_Resp %0d %0b, scripted Pdelay_Req %0b, its Pdelay_Resp %0b and follow-up %0b",
                      round, resp_seq, old_response != null, arrival != null, new_response != null,
                      follow_up != null));
    return;
  end
  $display("round %0d: Pdelay_Resp %0d ended in cycle %0d, the scripted Pdelay_Req %0d was released in cycle %0d",
           round, resp_seq, old_response.end_cycle, scripted_seq, arrival.end_cycle + RxReleaseCycles);
  tb_check(old_response.end_cycle == end_cycle && arrival.end_cycle == arrival_cycle, $sformatf(
           "round %0d: Pdelay_Resp ended in cycle %0d and the request in %0d, expected %0d and %0d", round,
           old_response.end_cycle, arrival.end_cycle, end_cycle, arrival_cycle));
  tb_check(arrival.end_cycle + RxReleaseCycles > old_response.end_cycle &&
           arrival.end_cycle + RxReleaseCycles < old_response.end_cycle + TxStampCycles, $sformatf(
           "round %0d: the request's record in cycle %0d is not within the 8 cycles after /T/ in cycle %0d",
           round, arrival.end_cycle + RxReleaseCycles, old_response.end_cycle));

  // Its own t3
  stamp = err_frame_stamp(1, 0, new_response);
  tb_check(omp_ts_ref_pkg::message_units(follow_up.ptp) == omp_ts_ref_pkg::stamp_units(stamp), $sformatf(
           "round %0d: Pdelay_Resp_Follow_Up %0d carries t3 %s, expected %s", round, scripted_seq,
           omp_ts_ref_pkg::units_text(omp_ts_ref_pkg::message_units(follow_up.ptp)),
           omp_ts_ref_pkg::stamp_text(stamp)));
  tb_check(err_answers(1, 0, MsgPdelayRespFollowUp, core_clock_id(0), resp_offer, resp_seq, resp_seq) == 0,
           $sformatf("round %0d: a Pdelay_Resp_Follow_Up %0d was sent for the abandoned response", round,
                     resp_seq));
  err_wait_quiet(1, 0, 1.0);
  err_checkpoint(1, 0);
  err_expect_delta(baseline, 1, 0, CntTxUnmatched, 1, "after a request that met a Pdelay_Resp's stamp");
endtask

task automatic model_stamp_slot_change_test();
  logic [31:0] baseline[NumCounters];
  logic [15:0] seq_id;
  longint effect_cycle;
  omp_speed_e speed;

  err_pair_bring_up(-14);
  speed = port_speed[0][0];
  err_run_intervals(3);
  err_check_all();

  for (int round = 0; round < 2; round++) begin
    model_slot_tick(round);
    err_run_intervals(2);
    err_check_all();
  end

  // A change of role between the request's /T/ and its stamp
  baseline = err_seen_count[0][0];
  err_change_open(0, 0, RolePassive, speed, 1'b1, seq_id, effect_cycle);
  err_after_change(0, 0, 1'b1);
  err_expect_delta(baseline, 0, 0, CntTxUnmatched, 1, "after a change before the stamp");
  tb_check(!err_done(0, 0, seq_id), $sformatf("exchange %0d gave a result after the change", seq_id));

  for (int round = 0; round < 2; round++) begin
    model_slot_responder(round);
    err_run_intervals(2);
    err_check_all();
  end

  err_finish();
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
  if (err_truth_samples != 0) measure("model_slot_delay_error", err_delay_error_max, "ns", ErrDelayTarget);
endtask

// Second responder: its Pdelay_Resp is lost and its follow-up arrives
// between the real Pdelay_Resp and the real follow-up

task automatic model_two_resp_fu_first_test();
  logic [31:0] baseline[NumCounters];

  err_pair_bring_up(-14);
  err_run_intervals(3);
  err_check_all();
  baseline = err_seen_count[0][0];

  for (int round = 0; round < 3; round++) begin
    ts_frame request;
    ts_frame response;
    ts_frame scripted;
    ts_frame real_follow_up;
    logic [15:0] seq_id;
    err_wait_request(0, 0, request);
    seq_id = request.ptp.seq_id;
    err_wait_sent(1, 0, MsgPdelayResp, seq_id, response);
    tb_check(response != null, $sformatf("core 1 sent no Pdelay_Resp %0d", seq_id));
    err_send_message(0, 0, err_response(0, 0, MsgPdelayRespFollowUp, seq_id));
    wait_us(6.0);
    err_wait_quiet(0, 0, 1.0);
    err_checkpoint(0, 0);

    // Arrival order at core 0
    scripted = model_arrival(0, 0, MsgPdelayRespFollowUp, seq_id, ErrScriptedClock);
    real_follow_up = model_arrival(0, 0, MsgPdelayRespFollowUp, seq_id, core_clock_id(1));
    tb_check(scripted != null && real_follow_up != null && scripted.end_cycle < real_follow_up.end_cycle,
             $sformatf("exchange %0d: the second responder's follow-up did not arrive first", seq_id));

    // The result is the exchange's, taken with the first responder's t3
    tb_check(err_done(0, 0, seq_id) && model_last_done(0, 0, seq_id), $sformatf(
             "exchange %0d did not complete, or was not the last one at the check", seq_id));
    if (real_follow_up != null) begin
      tb_check(err_model[0][0].last_t3 == omp_ts_ref_pkg::message_units(real_follow_up.ptp), $sformatf(
               "exchange %0d: the model's t3 is not that of core 1", seq_id));
    end
    tb_check(err_seen_status[0][0][2:0] == 3'b111, $sformatf(
             "exchange %0d: PD_STATUS flags %03b, expected 111", seq_id, err_seen_status[0][0][2:0]));
    err_expect_delta(baseline, 0, 0, CntPdNoMatch, round + 1, "after the second responder's follow-up");
    err_expect_delta(baseline, 0, 0, CntPdMultiple, 0, "after the second responder's follow-up");
    err_expect_delta(baseline, 0, 0, CntPdLost, 0, "after the second responder's follow-up");
  end

  err_run_intervals(2);
  err_check_all();
  err_finish();
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
  if (err_truth_samples != 0) measure("model_fu_first_delay_error", err_delay_error_max, "ns", ErrDelayTarget);
endtask

// Second responder: both Pdelay_Resps arrive ahead of the follow-up

task automatic model_two_resp_both_test();
  logic [31:0] baseline[NumCounters];

  err_pair_bring_up(-14);
  err_run_intervals(3);
  err_check_all();

  for (int round = 0; round < 2; round++) begin
    ts_frame request;
    ts_frame response;
    ts_frame scripted;
    ts_frame real_response;
    ts_frame real_follow_up;
    logic [15:0] seq_id;
    baseline = err_seen_count[0][0];
    err_wait_request(0, 0, request);
    seq_id = request.ptp.seq_id;
    err_wait_sent(1, 0, MsgPdelayResp, seq_id, response);
    tb_check(response != null, $sformatf("core 1 sent no Pdelay_Resp %0d", seq_id));
    err_send_message(0, 0, err_response(0, 0, MsgPdelayResp, seq_id));
    wait_us(6.0);
    err_wait_quiet(0, 0, 1.0);
    err_checkpoint(0, 0);

    real_response = model_arrival(0, 0, MsgPdelayResp, seq_id, core_clock_id(1));
    scripted = model_arrival(0, 0, MsgPdelayResp, seq_id, ErrScriptedClock);
    real_follow_up = model_arrival(0, 0, MsgPdelayRespFollowUp, seq_id, core_clock_id(1));
    tb_check(real_response != null && scripted != null && real_follow_up != null &&
             real_response.end_cycle < scripted.end_cycle && scripted.end_cycle < real_follow_up.end_cycle,
             $sformatf("exchange %0d: the second Pdelay_Resp did not arrive between the real pair", seq_id));
    tb_check(!err_done(0, 0, seq_id), $sformatf("exchange %0d with two responses gave a result", seq_id));
    tb_check(err_seen_status[0][0][0] == 1'b0, $sformatf(
             "exchange %0d: still asCapable after two responses (PD_STATUS 0x%08h)", seq_id,
             err_seen_status[0][0]));
    err_expect_delta(baseline, 0, 0, CntPdMultiple, 1, "after two responses");
    err_expect_delta(baseline, 0, 0, CntPdLost, 0, "after two responses");

    // The next exchange starts without counting this one as lost
    err_wait_request(0, 0, request);
    tb_check(request.ptp.seq_id == seq_id + 16'd1, $sformatf("exchange %0d followed by %0d", seq_id,
                                                             request.ptp.seq_id));
    wait_us(6.0);
    err_wait_quiet(0, 0, 1.0);
    err_checkpoint(0, 0);
    err_expect_delta(baseline, 0, 0, CntPdLost, 0, "after the next start");
    err_expect_delta(baseline, 0, 0, CntPdMultiple, 1, "after the next start");
    tb_check(err_seen_status[0][0][31:16] == 16'd0, $sformatf(
             "lost count %0d after the exchange with two responses", err_seen_status[0][0][31:16]));
    tb_check(err_done(0, 0, seq_id + 16'd1) && err_seen_status[0][0][2:0] == 3'b111, $sformatf(
             "exchange %0d: completed %0b, PD_STATUS flags %03b, expected 111", seq_id + 16'd1,
             err_done(0, 0, seq_id + 16'd1), err_seen_status[0][0][2:0]));
  end

  err_run_intervals(2);
  err_check_all();
  err_finish();
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
endtask

// A change of role while the rate ratio job is out, and back before its
// answer. Neither result of the exchange may show.

task automatic model_stale_ratio_test();
  omp_ts_role_e away[2];
  omp_speed_e speed;

  err_pair_bring_up(-14);
  speed = port_speed[0][0];
  err_run_intervals(3);
  err_check_all();
  tb_check(err_seen_status[0][0][2:0] == 3'b111, "core 0 port 0 has no ratio before the changes");
  away = '{RoleSlave, RolePassive};

  foreach (away[i]) begin
    ts_frame follow_up;
    longint completion;
    longint leave_cycle;
    longint back_cycle;
    logic [31:0] baseline[NumCounters];
    baseline = err_seen_count[0][0];
    model_wait_own_follow_up(0, 0, follow_up);
    completion = follow_up.end_cycle + RxReleaseCycles;

    // The ratio job starts a few cycles after the completion and answers
    // 45 cycles into its service
    wait_until_edge(0, completion + 7);
    err_port_write(0, 0, away[i], speed, 1'b0, leave_cycle);
    err_port_write(0, 0, RoleMaster, speed, 1'b0, back_cycle);
    $display("core 0 port 0: exchange %0d complete in cycle %0d, role %0d from cycle %0d, Master again from %0d",
             follow_up.ptp.seq_id, completion, away[i], leave_cycle, back_cycle);
    tb_check(leave_cycle >= completion + 8 && back_cycle <= completion + 2 + 45, $sformatf(
             "changes in cycles %0d and %0d are not inside the ratio job of the completion in cycle %0d",
             leave_cycle, back_cycle, completion));

    // Flags clear until two new exchanges have completed
    err_after_change(0, 0, 1'b1);
    err_expect_delta(baseline, 0, 0, CntPdNrrRange, 0, "after the changes");
  end

  err_run_intervals(2);
  err_check_all();
  err_finish();
  tb_check(err_change_checks[0][0] >= 2, $sformatf("the state right after a change was compared %0d times",
                                                   err_change_checks[0][0]));
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
endtask

// Two ports of core 0 complete their exchanges about 30 cycles apart, so
// port 1 completes while port 0's ratio job holds the arithmetic unit.
// Port 1 then changes role before its own answer. Both ports send on every
// tick, so that port 1 is back in step with port 0 right after its change.

task automatic model_restart_after_complete_test();
  longint delay_fs;
  omp_speed_e speed;
  int unsigned rounds;
  int unsigned attempts;

  err_log_interval = -16;
  num_cores = 2;
  queue_delay_max_ns = 0;
  delay_fs = err_random_delay_fs();
  for (int p = 0; p < 2; p++) begin
    longint link_fs;
    link_fs = delay_fs + longint'(p) * 30_000_000;
    void'(err_join(0, p, 1, p, link_fs, link_fs));
    err_active[0][p] = 1'b1;
    err_active[1][p] = 1'b1;
    err_truth[0][p] = 1'b1;
    err_truth[1][p] = 1'b1;
  end
  err_bring_up();
  speed = port_speed[0][1];
  err_run_intervals(3);
  err_check_all();
  rounds = 0;
  attempts = 0;

  while (rounds < 2 && attempts < 6) begin
    ts_frame first;
    ts_frame second;
    longint first_done;
    longint second_done;
    longint effect_cycle;
    omp_ts_role_e role;
    attempts++;

    // Both ports start on the same tick
    model_wait_own_follow_up(0, 1, second);
    first = null;
    for (int i = rx_frames[0][0].size() - 1; i >= 0 && first == null; i--) begin
      ts_frame frame;
      frame = rx_frames[0][0][i];
      if (frame.end_cycle < second.end_cycle - 400) break;
      if (frame.is_type(MsgPdelayRespFollowUp) && frame.ptp.requesting_clock == core_clock_id(0)) first = frame;
    end
    first_done = (first == null) ? -NeverCycle : first.end_cycle + RxReleaseCycles;
    second_done = second.end_cycle + RxReleaseCycles;
    if (second_done - first_done < 6 || second_done - first_done > 40) begin
      $display("port 1's exchange %0d completes %0d cycles after port 0's, tried again", second.ptp.seq_id,
               (first == null) ? -1 : second_done - first_done);
      continue;
    end

    // The job of port 0 entered service within a few cycles of its
    // completion and takes 45, and port 1's waits behind it
    wait_until_edge(0, second_done + 4);
    role = (rounds == 0) ? RolePassive : RoleMaster;
    err_port_write(0, 1, role, speed, 1'b0, effect_cycle);
    $display("core 0: exchange %0d complete on port 0 in cycle %0d and on port 1 in cycle %0d, port 1 role %0d from cycle %0d",
             second.ptp.seq_id, first_done, second_done, role, effect_cycle);
    tb_check(effect_cycle > second_done && effect_cycle < first_done + 2 + 45, $sformatf(
             "the change in cycle %0d is not between port 1's completion in cycle %0d and port 0's answer",
             effect_cycle, second_done));
    err_after_change(0, 1, 1'b1);
    err_checkpoint(0, 0);
    tb_check(err_seen_status[0][0][2:0] == 3'b111, $sformatf(
             "core 0 port 0: PD_STATUS flags %03b beside port 1's change, expected 111",
             err_seen_status[0][0][2:0]));
    rounds++;
  end
  tb_check(rounds == 2, $sformatf("only %0d of 2 rounds could be placed in %0d tries", rounds, attempts));

  err_run_intervals(2);
  err_check_all();
  err_finish();
  tb_check(err_change_checks[0][1] >= 2, $sformatf("the state right after a change was compared %0d times",
                                                   err_change_checks[0][1]));
  for (int p = 0; p < 2; p++) begin
    tb_check(err_model[0][p].as_capable && err_model[1][p].as_capable, $sformatf(
             "port %0d of a core is not asCapable at the end", p));
  end
endtask

// Both time-outs of a port on one tick: the initiator's request and the
// responder's Pdelay_Resp get no egress stamp, and EGRESS_TIMEOUT puts the
// responder's time-out on the tick that starts the initiator's next exchange

task automatic model_both_timeouts_test();
  int unsigned rounds;
  int unsigned attempts;
  longint interval_ticks;
  longint used_ticks[$];
  bit shifted;

  err_pair_bring_up(-13);
  interval_ticks = longint'(1) << (16 + err_log_interval);
  err_run_intervals(2);
  err_check_all();
  rounds = 0;
  attempts = 0;

  while (rounds < 2 && attempts < 6) begin
    int fault;
    logic [15:0] req_seq;
    logic [15:0] resp_seq;
    longint req_offer;
    longint resp_offer;
    longint k0;
    longint k1;
    longint release_cycle;
    longint start_cycle;
    longint egress_ticks;
    logic [31:0] timeouts_before;
    logic [31:0] timeouts_after;
    logic [31:0] lost_before;
    logic [31:0] lost_after;
    ts_frame arrival;
    bit usable;
    attempts++;
    fault = (rounds == 0) ? ErrFaultDrop : ErrFaultPreempt;

    // Core 1 restarts its schedule a few ticks into core 0's interval, so
    // that the second round needs a shorter time-out than the first
    if (rounds == 1 && !shifted) begin
      longint effect_cycle;
      wait_cycles(1, 3 * CoreCfg.tick_cycles + 1000);
      err_wait_still(1, 0);
      err_port_write(1, 0, RolePassive, port_speed[1][0], 1'b0, effect_cycle);
      err_run_intervals(2);
      err_check_all();
      shifted = 1'b1;
    end

    // Core 0's request of this interval never gets its stamp
    err_egress_fault(0, 0, fault, MsgPdelayReq, 0, req_seq, req_offer);
    k0 = floor_div(req_offer - err_tick_offer[0] + longint'(CoreCfg.tick_cycles) / 2, CoreCfg.tick_cycles);
    start_cycle = err_aligned(0, k0 + interval_ticks);

    // Core 1's next request, far enough from a tick to place the take
    err_wait_arrival(0, 0, MsgPdelayReq, arrival);
    release_cycle = arrival.end_cycle + RxReleaseCycles;
    k1 = floor_div(release_cycle + 64 + ErrTickWindow - err_tick_offer[0], CoreCfg.tick_cycles) + 1;
    egress_ticks = k0 + interval_ticks - k1 + 1;
    usable = err_aligned(0, k1 - 1) - 1 < release_cycle && release_cycle > err_aligned(0, k0) + 100 &&
        egress_ticks >= 1 && egress_ticks <= 255 && release_cycle + 200 < start_cycle;
    $display("round %0d: request %0d offered in cycle %0d (tick %0d), core 1's request released in cycle %0d, first tick after its take %0d, time-out %0d ticks",
             rounds, req_seq, req_offer, k0, release_cycle, k1, egress_ticks);
    if (!usable) begin
      $display("round %0d: core 1's request too near a tick, tried again", rounds);
      err_run_intervals(2);
      err_check_all();
      continue;
    end

    // The time-out is set before the take, and the Pdelay_Resp gets no stamp
    fork
      err_timeout_write(0, int'(egress_ticks));
      err_egress_fault(0, 0, fault, MsgPdelayResp, 0, resp_seq, resp_offer);
    join
    tb_check(resp_offer >= release_cycle && resp_seq == arrival.ptp.seq_id, $sformatf(
             "round %0d: Pdelay_Resp %0d offered in cycle %0d, expected the answer to %0d", rounds,
             resp_seq, resp_offer, arrival.ptp.seq_id));

    // Both counts fall on the start tick
    wait_until_edge(0, start_cycle - 400);
    model_counter(0, 0, CntPdEgressTimeout, timeouts_before);
    model_counter(0, 0, CntPdLost, lost_before);
    wait_until_edge(0, start_cycle + 200);
    model_counter(0, 0, CntPdEgressTimeout, timeouts_after);
    model_counter(0, 0, CntPdLost, lost_after);
    $display("round %0d: PD_EGRESS_TIMEOUT %0d to %0d and PD_LOST %0d to %0d across the tick before cycle %0d",
             rounds, timeouts_before, timeouts_after, lost_before, lost_after, start_cycle);
    tb_check(timeouts_after - timeouts_before == 2, $sformatf(
             "round %0d: PD_EGRESS_TIMEOUT went up by %0d on the tick of both time-outs, expected 2",
             rounds, timeouts_after - timeouts_before));
    tb_check(lost_after - lost_before == 1, $sformatf(
             "round %0d: PD_LOST went up by %0d on that tick, expected 1", rounds, lost_after - lost_before));

    err_timeout_write(0, ErrEgressTimeout);
    err_run_intervals(2);
    err_check_all();
    used_ticks.push_back(egress_ticks);
    rounds++;
  end
  tb_check(rounds == 2, $sformatf("only %0d of 2 rounds could be placed in %0d tries", rounds, attempts));
  if (rounds == 2) begin
    tb_check(used_ticks[0] != used_ticks[1], $sformatf("both rounds used a time-out of %0d ticks", used_ticks[0]));
  end

  err_run_intervals(1);
  err_check_all();
  err_finish();
  tb_check(err_model[0][0].as_capable && err_model[1][0].as_capable, "a port is not asCapable at the end");
endtask
