# A reset on rst_n alone, on the whole core (omp_tsync) with one port, an idle
# link, free Sync results and a host that writes CTRL, LOCAL_INC_FRAC,
# LOCAL_INC_NS, TRIM, SET_NS and TIME_CMD at will. From the fall of rst_n
# until the host's first write or the first Sync result after the release,
# the clock unit gets no new local increment or step and keeps its rate and
# step count. Its one load is the servo's refresh of the synchronized
# increment after the release, and ptp_time_o advances by the whole
# nanoseconds of the synchronized increment or one more (omp_ts_reset_check).
# Whenever the servo is idle with both resets released, the rate in force was
# computed for the local increment in force (omp_ts_reset_formal). The
# arithmetic unit's answers are free, which widens what the servo can do.
# bmc is bounded at depth 36. cover reaches the release of the core after a
# cut increment job at step 9 and after a cut host step at step 10, spell
# still quiet, a checked ptp_time_o after a cut host step at step 13, and the
# servo idle again after a reset that came while the clock unit ran a local
# increment without its rate at step 33, so the bmc runs through all four.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 36
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL omp_pkg.sv omp_ts_pkg.sv omp_sync.sv omp_crc32.sv omp_ts_stamp_add.sv omp_ts_stamp_cap.sv omp_ts_frame_track.sv omp_ts_clock_acc.sv omp_ts_clock.sv omp_ts_tdiff.sv omp_ts_mul.sv omp_ts_div.sv omp_ts_stamp_sum.sv omp_ts_arith_pkg.sv omp_ts_arith_queue.sv omp_ts_arith_seq.sv omp_ts_arith.sv omp_ts_servo_step.sv omp_ts_servo.sv omp_ts_sync_slave.sv omp_ts_sync_master.sv omp_ts_sync.sv omp_ts_rx_tap.sv omp_ts_tx_tap.sv omp_ts_msg_tx.sv omp_ts_pdelay_resp.sv omp_ts_pdelay.sv omp_regs_counters.sv omp_ts_regs_global.sv omp_ts_regs_clock.sv omp_ts_regs_port.sv omp_ts_regs.sv omp_tsync.sv omp_ts_reset_check.sv omp_ts_reset_check_bind.sv omp_ts_host_formal.sv omp_ts_reset_formal.sv --top omp_ts_reset_formal
prep -flatten -top omp_ts_reset_formal
# The sequencer's program becomes logic rather than a ROM
memory_map
opt -fast
# The answer values and error flag become free inputs, so the multiplier and
# divider drop out. Sync results and the Sync unit's state become free too,
# which leaves the taps out.
cutpoint w:u_dut.u_arith.rsp_error_q w:u_dut.u_arith.rsp_value_q w:u_dut.u_arith.rsp_stamp_q
cutpoint w:u_dut.sync_result w:u_dut.sync_info
opt_clean

[files]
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
dv/formal/tsync/omp_ts_reset_check.sv
dv/formal/tsync/omp_ts_reset_check_bind.sv
dv/formal/tsync/omp_ts_host_formal.sv
dv/formal/tsync/omp_ts_reset_formal.sv
