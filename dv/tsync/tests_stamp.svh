// Timestamp precision tests
task automatic run_stamp_test(input string name, output bit found);
  found = 1'b1;
  if (test_name_is(name, "ts_stamp_10g")) stamp_test(Speed10G);
  else if (test_name_is(name, "ts_stamp_2g5")) stamp_test(Speed2G5);
  else if (test_name_is(name, "ts_stamp_1g")) stamp_test(Speed1G);
  else found = 1'b0;
endtask

// Two cores at +100 and -100 ppm run peer delay on both links under random
// backpressure and background traffic. Every t2 and t3 that a responder
// sends must be within 0.01 ns of its true local time at the medium.
task automatic stamp_test(input omp_speed_e speed);
  int value;
  int log_interval;
  int unsigned exchanges;
  longint start_fs;
  longint limit_fs;
  ts_stamp_audit_t total;
  int unsigned least;

  total = '{default: 0};
  log_interval = -16;
  exchanges = 12;
  if ($value$plusargs("PD_LOG=%d", value)) log_interval = value;
  if ($value$plusargs("EXCHANGES=%d", value)) exchanges = value;
  set_all_speeds(speed);
  if (!$test$plusargs("BACKPRESSURE=")) set_all_backpressure(30);
  if (!$test$plusargs("BG_LOAD=")) set_all_background(20);

  // Background frames of up to a full interval's worth at 1 Gb/s would
  // leave few exchanges, so they are kept shorter there
  if (!$test$plusargs("BG_MAX=") && speed == Speed1G) bg_max_bytes = 600;

  harness_default_links();
  harness_start();
  configure_all(log_interval);
  start_fs = now_fs();

  // Run until every responder has sent its follow-ups
  limit_fs = start_fs + pdelay_interval_fs(log_interval) * (2 * exchanges + 4);
  forever begin
    wait_us(10.0);
    least = exchanges;
    for (int c = 0; c < num_cores; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        int unsigned sent;
        sent = count_frames(tx_frames[c][p], MsgPdelayRespFollowUp, start_fs);
        if (sent < least) least = sent;
      end
    end
    if (least >= exchanges || now_fs() > limit_fs) break;
  end
  $display("stamp test ran %0.1f us, fewest follow-ups on a port %0d", real'(now_fs() - start_fs) / 1.0e9,
           least);

  // Audit
  for (int c = 0; c < num_cores; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      ts_stamp_audit_t audit;
      audit = '{default: 0};
      audit_responder_stamps(c, p, start_fs, now_fs(), audit);
      $display("core %0d port %0d: %0d t2 (worst %0.6f ns, %0d as the formula gives), %0d t3 (worst %0.6f ns, %0d as the formula gives)",
               c, p, audit.rx_count, audit.rx_worst_ns, audit.rx_exact, audit.tx_count,
               audit.tx_worst_ns, audit.tx_exact);
      tb_check(audit.rx_count >= exchanges / 2, $sformatf(
               "core %0d port %0d: %0d t2 checked, expected at least %0d", c, p, audit.rx_count,
               exchanges / 2));
      tb_check(audit.tx_count >= exchanges / 2, $sformatf(
               "core %0d port %0d: %0d t3 checked, expected at least %0d", c, p, audit.tx_count,
               exchanges / 2));
      audit_add(total, audit);
    end
  end

  if (total.rx_count != 0) measure({"stamp_rx_error_", speed_name(speed)}, total.rx_worst_ns, "ns", 0.01);
  if (total.tx_count != 0) measure({"stamp_tx_error_", speed_name(speed)}, total.tx_worst_ns, "ns", 0.01);
  tb_check(total.rx_count != 0 && total.tx_count != 0, "no responder stamp was checked");
endtask
