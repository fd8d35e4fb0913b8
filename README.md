# Omphacite-TSN

Omphacite-TSN holds two blocks in SystemVerilog for a single 533 MHz clock in
ASAP7. The first, `omp_tsn_port`, is one port of a TSN bridge for full-duplex
Ethernet at 1, 2.5 and 10 Gb/s. It sits between a switch fabric and a 32-bit
XGMII-style link. Frames from the fabric get IEEE 802.1CB R-tags where the
fabric asks for them, are queued per class, gated by an IEEE 802.1Qbv schedule
with a hierarchical gate list and sent through an IEEE 802.3br MAC merge
sublayer. Received mPackets are split into express frames and reassembled
preemptable frames, identified as streams, filtered by IEEE 802.1Qci stream
filters and stream gates, passed through IEEE 802.1CB vector recovery and
handed to the fabric.

The second, `omp_tsync`, is the IEEE 802.1AS time synchronization core that
serves the chip's ports. It is in development and has its own section below.

The port is release 1.0 with later changes to the stream gates, the guard
band ahead of the first gate list, the egress queues' line need and
`Q_MAX_SDU` 0, the gate schedule across time steps, the receive counts of a
faulty start word, the length of a tagged frame near 2047 bytes and the
start of a cut-through frame. The test, proof, synthesis, layout,
equivalence, gate-level and reset figures below were measured on the current
RTL. The known issues at the end list what the port does not do or has not
shown.

```
 fabric ─► frer_gen ─► eq_mgr ══ 32 KB SRAM ══► tx_sel ─► mm_tx ─► xgmii_enc ─► XGMII TX
                                                  ▲         ▲   ▲             tx_gate_state_o
                          cfg_change ◄─► gcl_engine ────────┘   │ verify
                              ▲                                 │
                              └─ stream_gate ◄┐                 │
 fabric ◄─ ing_buf ◄─ ing_cls (stream_cam, ing_filter, frer_rcv) ◄─ ing_parse ◄─ mm_rx ◄─ xgmii_dec ◄─ XGMII RX
 APB ─► regs ─► every unit
```

## Test command

```
make ci
```

`make ci` runs `lint` (Verilator `-Wall` and slang), `test` (unit testbenches
and the top-level suites of both blocks under the simulator), `elab`
(structural check of each whole design), `mutants-ci` (the deliberate
one-line faults of the mutant table), `formal` (the SymbiYosys proofs and
their planted bugs) and `coverage` (every unit seed and top-level test again
under Verilator, with line, branch and cover point coverage of each block).
`.ci/run` installs what it needs and calls it, with make's parallelism
following `nproc`. Outside CI, `make test-verilator` judges the Verilator
runs without the figures, `make model` checks the protocol models,
`make mutants-equiv` proves surviving mutants equal to the original,
`make synth` synthesizes the port, `make pnr` lays it out, and `make gls`,
`make reset-x` and `make equiv` run the gate-level test, the reset from an
unknown state and the equivalence check. The core has the same steps under
`make synth-tsync` (and `make synth-tsync-eight` at eight ports),
`make pnr-tsync`, `make gls-tsync`, `make reset-x-tsync` and
`make equiv-tsync`, and `make ts-long` runs its long Sync chains.
The tools behind each step are listed in `tools/README.rst`.

## Features that work

- Egress queue manager: eight class queues in a 32 KB single-port buffer with
  even-cycle writes and odd-cycle reads, partitions set by registers,
  queueMaxSDU (0 for the MAC's largest SDU) and no-room drops, cut-through
  for express classes with store-and-forward fallback, underrun and error
  endings on the wire.
- Transmission selection: strict priority per MAC, frame preemption status
  table, exact guard band per speed, hold and release, byte budget for
  preemptable fragments, resume and abandonment of a suspended remainder.
- MAC merge transmit: preamble and SFD, SMD-S and SMD-C with frame number and
  fragment count, fragmentation at legal boundaries for addFragSize 0 to 3,
  mCRC and FCS, padding, deficit idle count, and the verify process.
- Gate list engine: two list banks of 1024 entries, main list and sixteen
  sub-lists with calls repeated up to 255 times, validation at config change,
  a walker at one event every two cycles, an event queue of 1024 events,
  per-class open runs, open times capped while a change is computed and,
  with no list running, at the first list's ConfigChangeTime, apply timing
  with the egress latency, bank swap and copy-back, a pending change that a
  new ConfigChange replaces or an admin bank write withdraws, a restart
  that the calculator refuses stopping the list at the admin gate states
  with a config error, and after every uneven time sample a catch-up that
  shows the state in force among the 33 prefetched entries at once and
  holds the open times at 0 until they are computed on the new time. The
  wire takes a state only on a time sample that has reached it, so no time
  step makes a gate change early.
- Config change calculator: ConfigChangeTime by a 64-by-32 restoring
  division, and the restart rule for a base later than the reference, shared
  by the gate list engine and the stream gates.
- MAC merge receive: start code classification, FCS and mCRC checks behind a
  4-byte hold-back, reassembly with frame number and fragment count checks,
  a counter for every kind of error, and the verify handshake closed with the
  transmitter.
- Header parser ahead of the hold-back and an 8 KB ingress buffer with an
  express and a preemptable FIFO, express cut-through after a pass decision
  and whole frames to the fabric.
- Stream identification: a 128-entry CAM on destination address and VID in
  flops, searched in four cycles, and a stream filter per handle with maximum
  SDU, blocking, cut-through enable and four counters in RAM.
- Stream gates: 16 instances with admin and operational lists of 16 entries,
  internal priority values, config change with truncation and extension, a
  ConfigChange while one is pending replacing it by the same rule as the gate
  list engine, time-step restarts, and exact lookups at the frame's arrival
  time.
- FRER: sequence generation with 64 counters on transmit, and 64 vector
  recovery functions with a history of up to 32, 16-bit wrap, TakeAny, a
  millisecond reset sweeper, the commit of a pass only on a good frame end,
  and the IEEE 802.1CB counters, which count only frames that the stream
  gate passed.
- APB4 register block with the map in `doc/interface.rst` and the C header
  `include/omp_tsn_regs.h`.
- Protocol models of preemption and of the FRER recovery pipeline
  (`make model`).

## Measured results

The test figures come from `make test` (the top-level suite prints `MEASURE`
lines and checks them against the requirements' targets). Each other figure
names the target that measured it.

| Target | Requirement | Measured |
| --- | --- | --- |
| Gate change at the egress interface | within 2 cycles of its time less the egress latency | exactly 2 cycles late in every gate-list, config-change, time-step and whole-port test and never early (one case after a forward step comes a cycle later, see the known issues), also after a backward step that lands in the cycle of the change (`gcl_step_back_lead0_*`), and the state in force after a forward step below the reset `STEP_THRESHOLD` in cycle 2, also past 28 entries of 32 ns (`gcl_step_pass_*`, `gcl_step_ladder_*`, `make test`). With a raised `STEP_THRESHOLD`, entries that the walker had not queued come at its pace (24 and 26 cycles in `gcl_step_ladder_far_10g` and `gcl_step_ladder_wide_10g`, see the known issues) |
| Back-to-back 64-byte frames at 10 Gb/s | no underrun in 100,000 frames | 0 underruns and line rate within 104 ppm (`tx_throughput_10g`, `make test`), and 0 underruns over 100,000 frames with R-tags, stream identification, gates and recovery on in both directions (`make top-cls_b2b_100k TOP_LISTS=dv/tests/long_cls.txt`, outside CI) |
| Express start under preemptable load | within the reference model's bound | 40 to 100 cycles at 10 Gb/s (bound 101 to 183), 138 to 442 at 2.5 Gb/s (bound 341 to 669), 325 to 1128 at 1 Gb/s (bound 822 to 1641) (`make test`) |
| Express start on an idle link | 20 cycles from the head of the queue | 7 cycles at 10 Gb/s and 4 at 2.5 and 1 Gb/s (`tx_single_*`, `make test`) |
| Stream gate and FRER decision | within 12 cycles of the R-tag's last byte | 11 cycles at 10, 2.5 and 1 Gb/s, for express and preemptable frames, with and without a C-tag (`cls_latency_*`, `make test`) |
| Clock | 533 MHz (1876 ps) in ASAP7 | worst setup slack +25.1 ps at the slow corner with no negative slack, 333,659 cells and 20 RAM macros (synthesis step of `make pnr`) |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at both corners | whole port at full size on a 567.2 um square die at 31.3% utilization: 0 unrouted nets of 371,076, 0 router violations, setup +18.6 ps (slow) and +284.7 ps (fast), hold +23.5 ps (slow) and +16.1 ps (fast), a minimum and a maximum delay on every port (`make pnr`) |
| Equivalence | routed netlist proved equal to its RTL | proved in two links, each with exit 0: the synthesized netlist that layout read against the RTL (152 s, 7.0 GB) and the routed netlist against it, register by register (12 s, 1.6 GB) (`make equiv`) |
| Gate-level test | the synthesized port passes a top-level test with frames both ways, the gate list, preemption and the classifier | `sys_all_10g` passes on the netlist that was laid out, 80 us simulated in 37 s (`make gls`) |
| Reset from an unknown state | every control output known from the first cycle after reset | every listed control output known in each of the 2,000 cycles after reset, 39,288 of 81,007 flops still unknown then, 455 of them among the 39,779 flops with a reset (`make reset-x`) |
| Proofs | the four properties proved, or bounded past their covers | recovery unbounded (k-induction), reassembly, gate and express wait bounded at depths 33, 33 and 38, past their covers' steps 32, 32 and 37; four planted bugs each caught (`make formal`) |
| Coverage | 90% of lines and branches, every cover point hit | 98.7% of lines (5,353 of 5,424) and 97.5% of branches (2,132 of 2,186) of the port's files in `rtl/`, with 143 points whose statement is a `return` left out because Verilator counts none of them, and 135 of 135 cover point bins hit, over every top-level test and unit seed of the port under Verilator (`make coverage` in `.ci/run`) |
| CI | within about 180 core-minutes | not met. A `.ci/run` on a fresh clone took 39.5 minutes on 8 cores and 277 core-minutes of user and system time, most of it the Verilator runs of `make coverage` (2,153 s of that run's wall time). Its formal step took 9.5 minutes beside the other steps, with each proof's limit counted in CPU seconds. Earlier runs of `.ci/run` took 202 to 373 core-minutes, and the same work has been seen to take up to twice as long on a slower machine. On a machine with 2 cores 277 core-minutes is about 2.3 hours, past the 120-minute limit |

## Known issues

- The reassembly, gate and express wait proofs are bounded, not unbounded.
  They run at small sizes (8-byte transmit and 4-byte receive minimum frames,
  10 Gb/s only), so a fault that needs a longer trace is checked only within
  the bound.
- A frame that recovery discards at its decision and that then ends with a
  bad FCS or over its maximum SDU stays counted in `RCV_DISCARDED`,
  `RCV_ROGUE` or `RCV_TAGLESS`, because the ingress buffer's frame end does
  not tell an intact frame that its decision discarded from a corrupt one.
  An oversize frame that its gate or recovery discarded is also counted in
  `STREAM_SDU_DISCARD` at its end.
- After a time step every running stream gate keeps its state until its own
  restart, and the instances restart one after another. The specification
  bounds each release, and with all 16 instances on lists of 16 entries the
  last is held for up to 3,396 cycles (6.4 us) plus any list RAM waits.
  Frames looked up in that time are judged on the time before the step.
- `cls_latency_*` still measures the 12-cycle decision through a probe into
  the classifier, because a passed frame's decision cycle is not visible at
  any port. Every other top-level test reads only the ports.
- The specification gives the phase of the recovery reset sweeper only to
  within a cycle. `frer_wrap_sweep_*` therefore puts a decision both at the
  computed visit and one cycle before it, and accepts either order, which it
  reads from `RCV_DISCARDED`.
- The refused-restart tests (`gcl_restart_refused_*`, `sg_restart_refused_*`)
  step the time by 2x10^10 s to another epoch and back. No top-level test
  steps to just under the calculator's 2^64 ns limit, or answers an error
  after a further step (the unit testbench of the gate list engine does the
  latter).
- Under Verilator with flops started at random values, assertions fire at
  the first clock edge in some seeds, because the testbenches hold `rst_n`
  low from time zero, so when it starts low there is no falling edge and the
  asynchronous resets act only at the first rising clock edge. The Verilator
  runs therefore start from zero.
- After reset from an unknown state, 455 of the 39,779 flops with a reset
  take an unknown value again within 2,000 cycles, because they load from
  storage that no reset clears: the gate list scheduler's head index (352),
  the wire times of its lead and wire stages (76) and its queue's reach (3),
  a stream filter's oversize handle (14), the egress open line (9) and the
  pass bit of the ingress verdict (1). Each is read only under a valid flag
  that needs a write first, the stage times only while a stage holds a state
  that came from a written entry. That comes from reading the RTL and is not
  proved, and no control output at the ports turns unknown.
- With a gate list running, an admin bank write answers PSLVERR from the
  walker's switch to the new list, which comes one horizon before the last
  old event ahead of ConfigChangeTime and so can be well before it. A
  withdrawn change leaves no sticky flag, only `CONFIG_PENDING` clearing.
- The equivalence link from the RTL to the synthesized netlist runs with the
  checker's control rule off, because the synchronized reset comes from a
  flop that has no partner of its own in the reference, and with that rule
  on the check ran out of budget. In its place the checker shows that clocks
  pass through buffers alone and every clear comes from `rst_n` or the
  reset synchronizer (`tools/README.rst`). A fault planted in the
  synthesized netlist made that link end without an answer (exit 2, which
  fails) rather than with a counterexample, after 88 minutes.
- Mutant M31 (a stream gate instance leaving reset as running) is waived: the
  disable rule clears it at the first clock edge, before anything reads it.
  The other survivors (M04, M06, M10, M12) pass only through a proof record
  of `make mutants-equiv` that matches the current files.
- The layout meets the clock at the slow corner by +18.6 ps, on the path
  from the encoder's output register to `xgmii_tx_o`, whose budget leaves
  the port 35% of the period for the route to the pin and a load of two
  branches. The hold repair stops at a hold slack just under 0, because
  padding `ptp_time_i` for hold once took it past its setup share. Small
  changes elsewhere move these figures.
- After a forward time step with `STEP_THRESHOLD` raised above its reset
  value, the state in force comes late when the step passes more entries
  than the scheduler holds in flops (33) or entries that the walker had not
  queued. A state in force *n* entries past those held comes by cycle
  *n* + 10, and none is read while a config change cuts the queue. Entries
  that the walker had not queued are not in the scheduler, so no design can
  show the state in force among them by cycle 2. They are each shown as they
  arrive, the first in cycle 14 and then one every two cycles
  (`gcl_step_ladder_far_10g` and `gcl_step_ladder_wide_10g`, known failures
  of the suite).
- Every gate change reaches `tx_gate_state_o` exactly two cycles after the
  first cycle whose `ptp_time_i` reaches its time less the egress latency,
  the latest that the requirement allows, because it waits for a sample of
  its own. The view that selection uses changes one or two cycles earlier.
- An entry that falls due a few cycles after a forward step, while the
  entry after it is still being read from the queue into the prefetch,
  waits for that successor on the catch-up's short path, because the step
  may have passed both. The apply compare still works on samples from
  before the step then, so the entry reaches `tx_gate_state_o` one cycle
  past the two-cycle limit. Seed 4 of `unit-gcl_sched` finds it under
  Verilator and is listed in `dv/coverage/known_verilator.tsv`. A mend that
  marks the slots the step passed and lets later ones go at once passed the
  unit seeds, but missed the clock in synthesis by 119 to 197 ps on the
  short path's select, so it is not in the RTL.
- After a backward step the states that the scheduler had already applied
  wait for the new time, and the open times read 0 meanwhile, so after a
  step of 900 ns back no frame starts for about 480 cycles.
- After a restart the entry in force waits at most eight cycles for its
  successor. When the walker takes longer and the successor is due as well,
  the entry in force is shown briefly.
- The wire times of the prefetched entries are worked out with the egress
  latency in force when an entry is prefetched, so a change of
  `EGRESS_LATENCY` reaches entries already in the slots only in even time,
  through the apply compare. From reading the RTL.
- When the first entry of a new list is applied without being shown after a
  forward step, `CONFIG_CHANGED` rises when that entry is applied, up to
  several cycles after the gates changed. From reading the RTL.
- A backward step that follows a forward step within a few cycles leaves the
  entries marked as superseded by the first applied without being shown.
  From reading the RTL.
- A frame that states a `len` of 17 or more but is 16 bytes or shorter gets
  6 added to its length by sequence generation but no tag. From reading the
  RTL.
- A `SEL_CTRL` write that moves a class to the preemptable MAC leaves the
  cut-through flag of frames already queued in that class. From reading the
  RTL. No test builds the case.
- The receiver finds an oversize frame only when the word after its first
  byte past the limit arrives, because the last bytes are held back as a
  possible CRC. A code error in either word therefore wins (the
  specification's Counters).
- `gcl_step_random_10g` fails with seed 79, on the old RTL as well: a frame
  that started legitimately on the old time base is blamed, because the
  testbench excuses only frames whose gate it saw open in the four cycles
  before the step. The listed seed passes. `gcl_step_wire_*` still lets a
  change in flight land on the old time base after a backward step, which is
  looser than the Apply timing rule that `gcl_step_back_*` checks.
- A cut-through express frame decided before a `GCL_CTRL` write that closes
  its gate could start later than the interface chapter's bound when its
  data channel stays silent, because the MAC merge lets such a start wait.
  This comes from reading the RTL and no test builds the case.
- The three CCT registers of the gate list and of each stream gate change
  together, but a host that reads them one by one across that cycle can get
  new seconds with old nanoseconds. No status bit tells when the value is
  settled.

## Time synchronization core (in development)

`omp_tsync` is the IEEE 802.1AS time base that serves the chip's ports. One
instance timestamps gPTP event messages on each port's XGMII to a fraction
of a nanosecond, runs the peer delay exchange and the two-step Sync and
Follow_Up exchanges on every port, steers a synchronized clock with a PI
servo, and drives `ptp_time_i` of every `omp_tsn_port` from it. Its messages
leave through each port's fabric transmit stream. It is a second top level
with its own file list (`rtl/omp_tsync.f`), specification
(`doc/tsync_spec.rst`), interface chapter (`doc/tsync_interface.rst`),
register header (`include/omp_tsync_regs.h`) and verification page
(`doc/tsync_verification.rst`). It has four ports by default and one to
eight by its `CFG` parameter. The core is not released: every unit is built,
wired in and tested at the core's top level, and the figures below are what
has been shown so far.

```
 XGMII RX ─► rx_tap ─┐                              ┌─► msg_tx ─► message stream ─► port fabric TX
 XGMII TX ─► tx_tap ─┤  records and egress stamps   │
                     ├──► pdelay (per port) ────────┤
                     └──► sync (Slave, Masters) ────┘
                            │  jobs        ▲ results
                            ▼              │
                          arith (queue, divider, multiplier) ──► servo ──► clock ──► ptp_time_o
 APB ─► regs ─► every unit                                                   (local and synchronized)
```

### Features that work

- Clocks: a local and a synchronized clock of 48-bit seconds, 30-bit
  nanoseconds and 32-bit fraction with registered carries, the synchronized
  increment the local one times (1 + y) with a clamp of up to 1000 ppm,
  steps with a step count, a host read of both clocks in one cycle, and the
  grandmaster's set, step and trim. Each reset is taken in on the clock
  whatever the other reset does, so neither a request to the clock unit nor
  `ptp_time_o` nor any output changes between edges. A reset on `rst_n` alone keeps the clocks, their increments
  and rate, and `ptp_time_o` running, and after it the servo brings the
  synchronized increment back in line with the local one.
- Timestamp taps on each port's receive and transmit XGMII at 1, 2.5 and
  10 Gb/s, from the lane, a 16-fraction-bit phase and latency registers,
  with parsing, FCS and length checks at word rate, SMD-S and SMD-C
  mPackets skipped, and egress slots matched by message type and
  sequenceId.
- Peer delay per port as initiator and responder: sequence numbers,
  response matching, time-outs, lost and multiple responses,
  neighborRateRatio over a window of up to 8 exchanges, meanLinkDelay,
  asCapable and its interrupt.
- Sync and Follow_Up: Slave pairing by sequenceId and port identity, the
  Follow_Up and Sync receipt time-outs, rateRatio, upstreamTxTime and the
  grandmaster time at the Sync's ingress; Master Syncs on each Slave Sync
  (bridge) or each interval (grandmaster), Follow_Ups with the updated
  correctionField and Follow_Up information TLV; grandmaster, bridge and
  end station modes, Passive and Disabled ports, and changes of role and
  speed in operation.
- Servo: PI loop with rateRatio feed-forward, clamp with anti-windup, step
  threshold, lock and unlock thresholds, holdover on a receipt time-out or
  a change of the Slave port, and results from before a step dropped.
- Arithmetic unit: a two-class job queue with the Sync path's jobs first,
  a radix-4 divider and a multi-cycle multiplier, with every job type's
  cycle bound and the worst wait in the specification.
- Frame builder for all five message types in the port's fabric transmit
  format, and every error case dropped and counted per port.
- APB4 registers with the map of the interface chapter and the C header.
- Protocol models of the peer delay and Sync exchanges and of the peer
  delay unit's jobs (`make model`).

### Measured results

From `make test` unless another target is named. The verification page
gives every test's figure.

| Target | Requirement | Measured |
| --- | --- | --- |
| Timestamps | within 0.01 ns | 0.0012 ns receive and 0.0009 ns transmit at worst, at 10, 2.5 and 1 Gb/s (`ts_stamp_*`) |
| Link delay, +100 and -100 ppm oscillators | within 0.05 ns | 0.00016 ns at worst at 10, 2.5 and 1 Gb/s, links up to 1 us with asymmetry (`pd_link_*`) |
| neighborRateRatio at 2^-13 s with a window of 8 | within 2x10^-9 | 0.34x10^-9 at worst (`pd_link_*`). The window of 8 spans 7 intervals, 854 us, where the architecture page asks for 1 ms; the figure is measured at the interval and window it names |
| Pdelay_Resp and its Follow_Up | within 64 cycles of their trigger | 30 cycles at worst, 2 when nothing else is being sent (`pd_response_time_*`) |
| Time error, grandmaster, bridge and end station | within 0.1 ns from 64 intervals on | 0.0020 ns at worst at 2^-16 s idle at 10, 2.5 and 1 Gb/s and 0.0015 ns at 2^-13 s under full background traffic at 1 Gb/s, with links up to 1 us (`sync_chain_*`); the loaded chains at 2.5 and 10 Gb/s and with the oscillators at the 100 ppm edges gave 0.0020 ns at worst (`make ts-long`) |
| Lock | within 32 intervals | 8 intervals at worst from the first usable Sync and from 1 ns below the step threshold, 1 from above it and from 1 s (`sync_chain_*`, `sync_lock_offsets_*`), and within 3.1 intervals of each directed disturbance (`sync_*`, `err_*`, `ts_reset_*`) |
| Master Sync | within 64 cycles of its trigger | 21 cycles (`sync_eight_ports_fu`) |
| Follow_Up, eight ports active | within 256 cycles | 232 cycles, no message or job lost (`sync_eight_ports_fu`) |
| With two real ports | time error and gate changes on the synchronized time | 0.013 ns time error, gate changes at most 1.88 ns late against the grandmaster (`ts_ports_*`) |
| Clock | 533 MHz (1876 ps) in ASAP7 | +19.3 ps worst setup slack, 174,444 cells and 45,762 flops at four ports (synthesis step of `make pnr-tsync`); not met at eight ports, -79.0 ps at a transmit tap's stamp adder, 316,483 cells and 81,839 flops (`make synth-tsync-eight`, see the known issues) |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at both corners | not met. Whole core at four ports on a 251.4 um square die at 48.7% utilization: 0 unrouted nets of 201,689, 0 router violations, setup -9.6 ps (slow, `rx_ce_i` to the receive tap's input register) and +223.4 ps (fast), hold +51.0 ps (slow) and +23.5 ps (fast) (`make pnr-tsync`, best of two attempts, see the known issues) |
| Equivalence | routed netlist proved equal to its RTL | proved in two links, each with exit 0: the synthesized netlist that layout read against the RTL (41 s, 5.2 GB, with the control rule off and every clear shown to come from an input or a plain synchronizer) and the routed netlist against it, register by register (7 s, 1.0 GB) (`make equiv-tsync`) |
| Gate-level test | the synthesized core passes a top-level test | `sync_lock_offsets_below` passes with netlist cores: peer delay, Sync and Follow_Up, and the end station's servo locking from 1 ns below its step threshold in 8 intervals (`make gls-tsync`, 247 s) |
| Reset from an unknown state | every control output known from the first cycle after reset | every listed control output known in each of the 17,268 cycles after reset, 27,310 of 45,762 flops still unknown then, 64 of them among the 16,494 flops with a reset (`make reset-x-tsync`) |
| Proofs | ordering, nothing lost or duplicated, progress within a bound | job queue, clock unit and frame builder proved unbounded (k-induction at depths 6, 5 and 10); the arithmetic unit's answer times bounded at 45 cycles past its covers' step 40, the clock and the servo's refresh through a reset on `rst_n` alone bounded at 36 past its covers' step 33, and either reset falling between clock edges bounded at 32 half-cycle steps past its covers' step 29 (`tsync/reset_edge.sby`); eight planted bugs each caught (`make formal`) |
| Coverage | 90% of lines and branches | 98.4% of lines (2,317 of 2,355) and 97.5% of branches (1,009 of 1,035) of `rtl/tsync/`, tallied from the core's own runs with 478 points whose statement is a `return` left out; every core test, two-port test and unit seed of the core passes under Verilator but `ts_reset_core_sync` (below). A figure below 90% fails `make coverage` (`make coverage` in `.ci/run`) |

### Known issues of the core

- Coverage under Verilator leaves out every point whose statement is a
  `return` (most of them arms of the arithmetic unit's job programs and of
  small lookup functions), because Verilator 5.052 counts no hit on such a
  point however often it runs. In the core that is 478 points, in the port 131. The same rule applies to the port.
- Three loaded Sync chains (2.5 and 10 Gb/s, and 1 Gb/s with the
  oscillators at the 100 ppm edges) run only under `make ts-long`, outside
  CI and not under Verilator, to keep CI within its time budget.
- The architecture page asks for the neighborRateRatio target once the
  window spans at least 1 ms, measured at 2^-13 s with a window of 8. Eight
  exchanges at 2^-13 s span 854 us, so the figure is measured at the
  interval and window named, not at 1 ms.
- The arithmetic unit's worst waits (420 cycles for a job that is not
  urgent, 190 for a Follow_Up burst at eight ports) are measured by
  `unit-ts_arith` and `sync_eight_ports_fu`, not proved. The service proof
  holds one job at a time, and no proof covers the answers' values.
- The eight-port configuration has been synthesized but not laid out.
- The equivalence check of the core treats unknown values of the RTL as
  don't-cares, because synthesis reports an unknown default input on
  multiplexers built from if and case chains (51 of them in a run on the
  RTL before the last changes). One of them was traced and no select
  reaches it. The others were not traced. The direct one-step
  proof of the routed netlist against the RTL has not been run, and the
  gate-level test (`sync_lock_offsets_below`) runs without timing.
- The core's first equivalence link runs with the checker's control rule
  off, as the port's does, because each reset reaches its registers through
  a synchronizer flop that has no partner in the reference. In its place the
  checker shows that every clear comes from one input or a plain
  synchronizer (`tools/README.rst`).
- After reset from an unknown state, 64 of the 16,494 flops with a reset
  stay unknown: each transmit tap's copy of the Pdelay_Resp sequenceId,
  which it copies from the responder's unreset field and reads only while
  the slot's valid bit is set (`make reset-x-tsync`).
- CI is over its budget of about 180 core-minutes, at 277 measured in the
  last `.ci/run` on 8 cores (202 to 373 in earlier runs), most of it the
  suites under Verilator. On a machine with 2 cores that would pass the
  120-minute limit. Three loaded chains have been moved out of CI; the next
  steps are shorter chain tests and cheaper Verilator builds of the core's
  testbench.
- No test drives a counter to its stop at 0xFFFFFFFF.
- No test looks for a verify mPacket that starts in the cycle after the
  write that clears `PREEMPT_ENABLE` or sets `VERIFY_DISABLE` takes effect.
  A one-line fault that lets the request stand for that one cycle passes
  every test, and showing it needs a frame end swept across the write's
  cycle.
- `ts_reset_core_sync` fails under Verilator alone and is listed in
  `dv/coverage/known_verilator.tsv`. The test expects every counter of the
  reset core at 0 after `rst_n`, but the grandmaster keeps sending
  Pdelay_Req through the reset and the receive tap counts them on every
  port, so a request that ends before the counter sweep reads 1. The test
  is at fault, not the design.
- The random tests do not start from a random initial state, and
  `rand_sync` has no reset, role or speed change, because the Sync path's
  reference model does not follow them. Those are covered with peer delay
  alone (`rand_roles`, `rand_resets`) and by the directed tests.
- The refusal of `TIME_CMD` while `SET_NS` holds 10^9 or more stays in the
  registers, but since `time_rst_n` is taken in on the clock no access or
  reset can leave `SET_NS` there, so no test reaches it. No test checks the
  egress time-out of a Sync that a new trigger reuses while it waits at the
  frame builder.
- The proof of either reset falling between clock edges
  (`tsync/reset_edge.sby`) treats a clear between edges as the failure but
  does not model metastability, and a rate load cut by the reset is not
  reached within its depth of 32 steps. The proof of the servo's refresh
  after a core reset (`tsync/reset.sby`) is bounded at 36 steps and leaves
  the arithmetic answers free, so the value of `LOCAL_INC` times (1 + y) is
  checked only in simulation.
- Under Verilator with flops started at random values, the core's reset
  synchronizers can start high, so its assertions and bound checkers, which
  are off only while the reset is low or unknown, fire at the first two
  edges. The Verilator runs of the core start from zero, as the port's do.
- Some core reset tests hold a reset low across a single rising edge,
  shorter than the two edges that the interface chapter asks for. They pass
  because the simulator models no metastability.
- The reset synchronizers have no clear of their own, so at power-up the
  core and the clock unit enter reset only at the second rising edge with
  both resets low, and every output is unknown until then. An asynchronous
  clear at power-up would also clear `ptp_time_o` between edges when
  `time_rst_n` falls during a reset on `rst_n`, and no logic can tell the
  two cases apart.
- The servo's refresh of the synchronized increment also runs after
  power-up and after every core reset, so a `LOCAL_INC_NS` or `TRIM` write in
  the first cycles after the release waits about 20 cycles for its job.
  `SYNC_INC` reads a new value three cycles before the clock unit uses it,
  after a refresh as after any write.
- The eight-port configuration is synthesized with the four-port load on
  `ptp_time_o`.
- The core's layout misses the clock at the slow corner by 9.6 ps, on the
  path from `rx_ce_i` to a receive tap's input register. The tap inputs from
  each port's PCS arrive 80% into the cycle and their clock enables load the
  taps' input registers directly, and the hold repair put about 15 buffers
  on that path against their earliest change. A second attempt with the
  hold repair stopping at a slack just under 0, as on the port, missed by
  37.6 ps. The previous layout met the clock by +15.2 ps on the same kind of
  path, so small changes elsewhere move this figure.
- The eight-port synthesis misses the clock by 79.0 ps at a transmit tap's
  stamp adder (`make synth-tsync-eight`), where it met it by +2.3 ps before
  the reset synchronizers lost their clear. Synthesis rebuilds the wide
  adders differently after small changes, and no second attempt was made.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file lists `omp_tsn_port.f` (the port), `omp_tsync.f` (the core, RTL in `rtl/tsync/`) and `macros.f` (behavioural macro models for simulation) |
| `include/` | C register headers of the port and the core |
| `dv/` | unit testbenches, top-level testbench and tests, reference models, protocol models, proofs, coverage, mutants, gate-level checks |
| `doc/` | specification, interface and registers, verification, design review |
| `syn/` | constraints and layout settings |
| `tools/` | everything that names the flow's tools |
