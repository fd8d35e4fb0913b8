rtl/common/omp_pkg.sv
rtl/tsync/omp_ts_pkg.sv
rtl/common/omp_sync.sv
rtl/common/omp_crc32.sv
rtl/tsync/omp_ts_stamp_add.sv
rtl/tsync/omp_ts_stamp_cap.sv
rtl/tsync/omp_ts_frame_track.sv
rtl/tsync/omp_ts_clock_acc.sv
rtl/tsync/omp_ts_clock.sv
rtl/tsync/omp_ts_tdiff.sv
rtl/tsync/omp_ts_mul.sv
rtl/tsync/omp_ts_div.sv
rtl/tsync/omp_ts_stamp_sum.sv
rtl/tsync/omp_ts_arith_pkg.sv
rtl/tsync/omp_ts_arith_queue.sv
rtl/tsync/omp_ts_arith_seq.sv
rtl/tsync/omp_ts_arith.sv
rtl/tsync/omp_ts_servo_step.sv
rtl/tsync/omp_ts_servo.sv
rtl/tsync/omp_ts_sync_slave.sv
rtl/tsync/omp_ts_sync_master.sv
rtl/tsync/omp_ts_sync.sv
rtl/tsync/omp_ts_rx_tap.sv
rtl/tsync/omp_ts_tx_tap.sv
rtl/tsync/omp_ts_msg_tx.sv
rtl/tsync/omp_ts_pdelay_resp.sv
rtl/tsync/omp_ts_pdelay.sv
rtl/regs/omp_regs_counters.sv
rtl/tsync/omp_ts_regs_global.sv
rtl/tsync/omp_ts_regs_clock.sv
rtl/tsync/omp_ts_regs_port.sv
rtl/tsync/omp_ts_regs.sv
rtl/tsync/omp_tsync.sv
