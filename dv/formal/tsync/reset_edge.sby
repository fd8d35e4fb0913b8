# Resets on rst_n and time_rst_n that may fall between two clock edges, on
# the whole core (omp_tsync) with one port, an idle link, free Sync results
# and arithmetic answers, and a host that writes CTRL, LOCAL_INC_FRAC,
# LOCAL_INC_NS, TRIM, SET_NS and TIME_CMD at will. Each solver step is half a
# core cycle, the harness toggles the clock, and both resets may change at
# any step. Whatever the resets do, also when one falls while the other is
# low, the clock unit's requests (inc_load, rate_load, step), its request
# registers, both clocks, its step count, ptp_time_o, the servo's
# inc_after_clock_reset_q and the APB response change only at a rising edge
# (omp_ts_reset_edge_formal), and the reset checker of reset.sby holds too.
# bmc is bounded at depth 32 steps, 16 core cycles. cover reaches a fall of
# rst_n between edges while a host step or a local increment is on its way
# to the clock unit, and the core in reset after such a fall; a fall of
# time_rst_n alone between edges with ptp_time_o running, and the clock unit
# in reset after it; and a fall of each reset between edges while the other
# is low and its part is in reset. The steps of each cover are in the run's
# log. A rate load cut by rst_n needs a servo answer to a host write and is
# not reached within the depth. Its strobe sits on the same core reset as the
# other two. A real capture can go metastable, which is not modelled. A
# clear between edges counts as the failure.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32
multiclock on
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL omp_pkg.sv omp_ts_pkg.sv omp_sync.sv omp_crc32.sv omp_ts_stamp_add.sv omp_ts_stamp_cap.sv omp_ts_frame_track.sv omp_ts_clock_acc.sv omp_ts_clock.sv omp_ts_tdiff.sv omp_ts_mul.sv omp_ts_div.sv omp_ts_stamp_sum.sv omp_ts_arith_pkg.sv omp_ts_arith_queue.sv omp_ts_arith_seq.sv omp_ts_arith.sv omp_ts_servo_step.sv omp_ts_servo.sv omp_ts_sync_slave.sv omp_ts_sync_master.sv omp_ts_sync.sv omp_ts_rx_tap.sv omp_ts_tx_tap.sv omp_ts_msg_tx.sv omp_ts_pdelay_resp.sv omp_ts_pdelay.sv omp_regs_counters.sv omp_ts_regs_global.sv omp_ts_regs_clock.sv omp_ts_regs_port.sv omp_ts_regs.sv omp_tsync.sv omp_ts_reset_check.sv omp_ts_reset_check_bind.sv omp_ts_host_formal.sv omp_ts_reset_edge_formal.sv --top omp_ts_reset_edge_formal
prep -flatten -top omp_ts_reset_edge_formal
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
dv/formal/tsync/omp_ts_reset_edge_formal.sv
