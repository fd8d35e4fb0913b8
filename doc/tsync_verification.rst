Time synchronization core: verification
=======================================

The core is checked the way the port is. Protocol models look for pairing and
ordering faults of the exchanges, unit testbenches cover the two units whose
internals are hard to reach from the pins, and a top-level testbench puts
several cores in one simulation and checks every message, timestamp, register
and clock against models written from the specification without reading the
RTL.

Protocol models
---------------

Three Murphi models run under ``make model``: the peer delay exchange between
an initiator and one or two responders, the peer delay unit's job sequence
against its place at the arithmetic unit, and the Sync and Follow_Up exchange
at a Slave port. Each works at a 2-bit sequenceId with loss, time-outs and
role changes. What they check and what they leave out is in the
specification's Peer delay and Sync and Follow_Up sections, with the rules
they settled. Each case a model caught in a deliberate fault of its own has a
top-level test (``model_*`` in ``dv/tests/tsync/list_model.txt``).

Unit testbenches
----------------

``unit-ts_arith`` runs every job type of the arithmetic unit against a 128-bit
reference of its own, with every place busy at once, urgent and plain jobs
mixed, back-to-back jobs from one place, resets in the middle of a job and
operands at their range limits. It checks every answer, its error flag, the
exact cycle of each start of service and answer, and the service order.
``unit-ts_rx_tap`` drives one XGMII stream into both taps with random frames
of every gPTP type and of other kinds, clock enables high every cycle or
sparse, back-to-back frames, bad FCS, ``/E/``, short frames, SMD-S and SMD-C
mPackets, resets in mid-frame and slots that change between a frame's end and
its stamp's return, and checks every record, event and stamp.

Top-level testbench
-------------------

The testbench in ``dv/tsync`` builds up to three cores (eight ports each at
most), each with its own clock period in femtoseconds for its oscillator's
offset. Links join the cores' ports with a delay per direction and can drop,
corrupt or inject frames. A PCS model per port and direction moves words at
the speed's word rate in true time and gives each word's exact phase to the
core clock edge that takes it. A port model takes each core's message stream,
pads it, adds the FCS and sends it on the XGMII behind optional background
frames. Monitors decode every frame on every XGMII with its true medium
times. The testbench knows every core's local clock at every instant from the
specification's zero point and increments, and checks ``ptp_time_o`` against
it every cycle.

``omp_ts_ref_pkg`` predicts every field of every peer delay message and every
peer delay result and counter from the observed times. ``omp_ts_sync_ref_pkg``
does the same for Sync and Follow_Up and the servo's status. The register
tests take their expected values from the interface chapter.

A second testbench, ``tb_tsync_ports``, joins one core to two real
``omp_tsn_port`` instances: the core's ``ptp_time_o`` drives both ports, its
taps watch the ports' XGMII, and a merge that follows the interface chapter's
rule puts each message stream into its port's fabric stream. Peer cores sit
on the far side of the links, with express and preemptable traffic and a gate
schedule on the synchronized time in each port. It checks the time error, the
link delays, every frame's delivery and every word against its gate, and the
gate changes against the grandmaster's time. A capture of one link's gPTP
frames is dissected by tshark after the test, and every field is compared
with the model's.

The test lists are ``dv/tests/tsync/list_*.txt`` (``make ts-top``) and
``dv/tests/tsync_ports/list_ports.txt`` (``make ts-ports``), both under
``make test``. A test that fails and cannot be fixed at once keeps its place
with a ``KNOWN`` mark and a reason, and the README lists it.

Sync path
---------

The Sync tests (``dv/tests/tsync/list_sync.txt``) build a chain of a
grandmaster, a bridge and an end station, whose oscillators run at +60, -80
and +100 ppm, or at -100, +100 and -100 ppm in the ``_ppm`` chains. The
grandmaster's link takes a random delay from 50 ns to 1 us,
and in the chain tests the end station's link is at exactly 1 us. Each test
makes core 0 the grandmaster once peer delay is up on every port, and the
reference model then predicts every Sync and Follow_Up field, every servo
register and every Sync counter of the other two cores.

We measure the targets as follows. The time error is the distance of a
core's ``TIME_CAPTURE`` from the grandmaster's time at the same instant,
sampled after every Follow_Up from the 64th sync interval after the core's
first usable Sync on, and ``ptp_time_o`` is held to the same bound in every
cycle, at its resolution of whole nanoseconds. Lock is counted in Syncs, from
the first usable one (or the first one after a disturbance) to the start of
the run of offsets that stays within ``LOCK_THRESH``. A Master Sync is timed from its Slave Sync's record to its
offer on the message stream, and a Follow_Up from the later of its Sync's
egress stamp and the Slave Follow_Up's record to its offer. Each test prints
these as ``MEASURE`` lines against their targets and fails above them.

The worst figures of all the Sync tests, from ``make test``, are below.
Every target is met.

.. list-table::
   :header-rows: 1

   * - Target
     - Required
     - Worst measured
     - Test
   * - Time error, 10 Gb/s, 2^-16 s, idle
     - 0.1 ns
     - 0.0009 ns
     - ``sync_chain_10g``
   * - Time error, 2.5 Gb/s, 2^-16 s, idle
     - 0.1 ns
     - 0.0014 ns
     - ``sync_chain_2g5``
   * - Time error, 1 Gb/s, 2^-16 s, idle
     - 0.1 ns
     - 0.0020 ns
     - ``sync_chain_1g_ppm``
   * - Time error, 2^-13 s, full background traffic
     - 0.1 ns
     - 0.0020 ns (1 Gb/s), 0.0013 ns (2.5 Gb/s), 0.0009 ns (10 Gb/s)
     - ``sync_chain_loaded_1g_ppm``, ``sync_chain_loaded_2g5``,
       ``sync_chain_loaded_10g``
   * - Lock from the first usable Sync
     - 32 intervals
     - 8
     - ``sync_chain_loaded_1g_ppm``
   * - Lock from 1 ns below the step threshold
     - 32 intervals
     - 8
     - ``sync_lock_offsets_below``
   * - Lock from 1 ns above the step threshold
     - 32 intervals
     - 1
     - ``sync_lock_offsets_above``
   * - Lock from an offset of 1 s
     - 32 intervals
     - 1
     - ``sync_lock_offsets_second``
   * - Master Sync after its trigger
     - 64 cycles
     - 21
     - ``sync_eight_ports_fu``
   * - Follow_Up after its trigger, eight ports active
     - 256 cycles
     - 232
     - ``sync_eight_ports_fu``
   * - Messages and jobs lost, eight ports
     - none
     - none
     - ``sync_eight_ports_fu``

In ``sync_eight_ports_fu`` the bridge has all eight ports in use, Slave port
0 toward the grandmaster and seven Master ports toward an end station, and
every port runs peer delay and Sync at 2^-16 s. At the end the test counts
what the model finds missing: a peer delay exchange that never completed, a
peer delay message that differs from the model, a Master Sync without its
Follow_Up, a Slave Sync without a result, a stale result, or any count in the
Sync counters, in the model or as read from the core. Every peer delay
message of every Sync test is compared with the peer delay model as well.

The directed cases each relock within the lock target and keep the time
error target outside the intervals that they disturb on purpose.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - What is checked
   * - Grandmaster steps backward and forward
     - ``sync_gm_step``
     - the bridge and the end station step exactly once for each step, with
       no stale result, and relock within 1 interval
   * - Grandmaster trim up and down
     - ``sync_gm_trim``
     - the Follow_Ups carry the new rate, no core steps, relock within 1
       interval
   * - Lost Follow_Up
     - ``sync_lost_fu``
     - three losses, the last one with the next two Syncs and Follow_Ups,
       so that ``SYNC_FU_TIMEOUT`` counts at the bridge and the end station
   * - Follow_Up with a wrong sequenceId or port identity
     - ``sync_wrong_fu``
     - six injected, each counted in ``SYNC_FU_NO_MATCH`` and never paired
   * - Sync receipt time-out, link down
     - ``sync_receipt_timeout``
     - holdover and ``SYNC_TIMEOUT`` at both cores, no Master Syncs, relock
       after the link comes back
   * - Sync receipt time-out, Follow_Ups lost
     - ``sync_receipt_timeout_fu``
     - Syncs still reach the bridge (7 in the window) but no Master Sync is
       sent once the time-out has run out, and Master Syncs come back after
       the first result
   * - Step while a Sync is open
     - ``sync_step_open_sync``
     - the Sync captured before the end station's step is dropped as
       stale, exactly once, and the step is taken once

The tests of the core with two real ports (``make ts-ports``, also under
``make test``) run Sync at 2^-16 s with express and preemptable traffic and
a gate schedule on the synchronized time in each port. A gate change may be
late by at most three clock periods plus the time error target, since the
port acts on ``ptp_time_o`` in whole nanoseconds. The worst figures over
``ts_ports_gate``, ``ts_ports_gate_1g`` and ``ts_ports_gate_gm`` are below.
In the capture of each test, tshark's reading of every gPTP field, the
preciseOriginTimestamp of each settled Follow_Up included, matches the model.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Worst measured
     - Test
   * - Time error of a core
     - 0.1 ns
     - 0.013 ns
     - ``ts_ports_gate_1g``
   * - Follow_Up's time against the grandmaster's
     - 0.1 ns
     - 0.0069 ns
     - ``ts_ports_gate_1g``
   * - Gate change early
     - 0.1 ns
     - 0 ns
     - all three
   * - Gate change late
     - 5.731 ns
     - 1.878 ns
     - ``ts_ports_gate_gm``

``ts_ports_first_list`` fails, and keeps its ``KNOWN`` mark: an express
frame of 1504 bytes starts before the port's first gate list and is still on
the wire when that list closes its gate.

The servo model holds the integral sum while y is clamped, as the
specification's Servo section gives, and has no other mode.
``sync_lock_offsets_below`` starts with y in the clamp, so the held sum is
compared with ``RATE`` at every result there.

The chains were run at one seed each. The Sync tests have not been run
under Verilator, which does not yet build the time synchronization core's
testbench.

Error, role and reset cases
---------------------------

Every error case of the architecture, every change of role and speed and
each reset has a directed top-level test, listed below. Besides what the
table names, the peer delay tests compare every message, result, counter and
asCapable interrupt bit with ``omp_ts_ref_pkg``. Seven tests run with the
Sync path and the servo locked (``err_role_sync``, ``err_lost_slave``,
``err_capable_slave``, ``err_egress_sync``, ``err_speed_sync``,
``ts_reset_core_sync`` and ``ts_reset_time_sync``). In them core 0 is the
grandmaster on two links and core 1 a bridge, with Syncs every 2^-16 s
(2^-14 s in ``err_egress_sync``). They read ``SERVO_STATUS``, the servo's
interrupt bits and the counters from the registers. Each one whose servo
loses its lock prints the relock time as a MEASURE line against the target
of 32 intervals.

.. list-table::
   :header-rows: 1

   * - Case
     - Tests
     - What is checked
   * - Bad FCS or ``/E/``
     - ``pd_bad_fcs``, ``err_short_frame``, ``err_unknown_type``
     - ``RX_FCS_ERR`` at both ends and the lost exchanges it causes. A bad
       FCS is counted ahead of a short length, and a frame of another domain
       counts nothing.
   * - Frame shorter than 14 + messageLength, or a messageLength below its
       type's
     - ``err_short_frame``
     - ``RX_SHORT`` for each of 14 such frames, with no record and no answer.
       Frames of the full length give records.
   * - Unknown messageType
     - ``err_unknown_type``
     - ``RX_UNKNOWN`` for eight types. Announce, Signaling, Management and
       frames of another domain, majorSdoId, version, destination or
       EtherType count nothing.
   * - Follow_Up without its Sync
     - ``sync_wrong_fu``, ``ts_regs_servo``
     - ``SYNC_FU_NO_MATCH`` for a wrong sequenceId and a wrong source port in
       a locked chain, and for a stray Follow_Up.
   * - Follow_Up receipt time-out
     - ``sync_lost_fu``, ``ts_regs_servo``
     - Syncs whose Follow_Up is lost give no result, and ``SYNC_FU_TIMEOUT``
       counts a Sync that no Follow_Up follows.
   * - Sync receipt time-out
     - ``sync_receipt_timeout``, ``ts_regs_servo``
     - ``SYNC_RECEIPT_TIMEOUT``, holdover and interrupt bit ``SYNC_TIMEOUT``.
       No Master port sends while it lasts, and the chain relocks.
   * - Response matching no open request
     - ``err_no_match``
     - ``PD_NO_MATCH`` for 24 records of another sequenceId, port, clock or
       responder, or of the core's own identity, while every exchange
       completes.
   * - correctionField out of range
     - ``err_bad_correction``
     - ``PD_BAD_CORRECTION`` for 12 records, while every exchange completes.
   * - Lost responses beyond ``ALLOWED_LOST``
     - ``pd_lost_resp``, ``pd_lost_resp_fu``, ``err_lost_slave``
     - ``PD_LOST``, and asCapable falls and comes back with its interrupt
       bit. At a Slave port two losses leave the servo locked, while four put
       it in holdover with ``HOLDOVER_CHANGE`` and it relocks without a step.
   * - Multiple responses
     - ``pd_two_responders``, ``err_capable_slave``
     - ``PD_MULTIPLE`` and the fall of asCapable. At a Slave port the servo
       holds over and relocks.
   * - meanLinkDelay above ``PD_DELAY_THRESH``
     - ``pd_delay_high``, ``err_capable_slave``
     - ``PD_DELAY_HIGH``, and asCapable falls and comes back with its
       interrupt bit. At a Slave port the servo holds over until the
       threshold is raised.
   * - Egress timestamp missing
     - ``err_egress_missing``, ``err_egress_sync``,
       ``ts_regs_sync_egress_queued``
     - A Pdelay_Req or Pdelay_Resp that the port drops, sends preemptable or
       holds past its time-out counts ``PD_EGRESS_TIMEOUT``, ``PD_LOST`` and
       ``TX_UNMATCHED`` as the specification gives. A grandmaster Sync that
       is dropped or sent preemptable counts ``SYNC_EGRESS_TIMEOUT`` once and
       gets no Follow_Up, the next Sync is followed up and the end station
       stays locked. A Sync held at the frame builder counts once.
   * - neighborRateRatio beyond 2^-12
     - ``err_nrr_range``, ``err_nrr_range_core``
     - ``PD_NRR_RANGE``, with the ratio in force kept until the window is back
       in range. Between cores 300 ppm apart the ratio never becomes valid.
   * - Role changes of peer delay alone
     - ``role_changes``
     - Master to Slave and back, Passive and Disabled with an exchange open,
       a response waiting for its stamp or a job running. The abandoned
       exchange gives no result, its records count ``PD_NO_MATCH`` and its
       stamps ``TX_UNMATCHED``, and a second Slave port is refused.
   * - Master to Passive and back
     - ``err_role_sync``
     - A Sync waiting for its egress stamp gets no Follow_Up and its stamp
       counts ``TX_UNMATCHED``. The Passive port sends no Sync but runs peer
       delay, and the servo is not touched.
   * - Slave to Master
     - ``err_role_sync``
     - The change falls between a Sync's record and its Follow_Up, so the
       Master Sync that it set off gets no Follow_Up. Holdover starts at
       once with ``LOCK_CHANGE`` and ``HOLDOVER_CHANGE``, no Master port
       sends and ``RATE`` stays.
   * - Slave moved to another port
     - ``err_role_sync``
     - ``SLAVE_PORT`` shows the new port once it is asCapable, holdover ends
       at its first result, the servo relocks, and the old port sends as a
       Master port.
   * - Slave to Passive
     - ``err_role_sync``
     - The change falls in the Sync receipt job, whose answer is dropped, so
       ``OFFSET`` keeps the last result and the Master Sync of that pair gets
       no Follow_Up. Holdover follows with ``RATE`` kept.
   * - Disabled and back
     - ``role_changes``, ``err_role_sync``
     - Nothing is sent while Disabled and ``PD_STATUS`` reads 0. A Disabled
       Master port leaves the servo untouched, a Disabled Slave port puts it
       in holdover with no Master port sending. Peer delay, the Syncs and the
       lock come back afterwards.
   * - Speed change
     - ``speed_change``, ``err_speed_sync``
     - Both ends of a link at 1, 2.5 and 10 Gb/s with an exchange open, which
       gives no result. Stamps are within 0.01 ns at the new speed. At the
       Slave's link the servo holds over and relocks.
   * - ``rst_n`` in mid-traffic
     - ``ts_reset_core``, ``ts_reset_core_b``, ``ts_reset_core_ring``,
       ``ts_reset_core_sync``
     - Outputs held in reset, the registers at their reset values, a cut frame
       sent with ``/E/`` and every stream restarting with a first word and
       sequenceId 65528. With the servo locked, the increments, ``RATE`` and
       ``STEP_COUNT`` are kept, ``SYNC_INC`` equals ``LOCAL_INC`` times
       1 + y, ``ptp_time_o`` moves on by one or two nanoseconds every cycle
       through the reset, and the servo relocks without a step.
   * - ``time_rst_n`` in mid-traffic
     - ``ts_reset_time``, ``ts_reset_time_b``, ``ts_reset_time_sync``
     - Clock registers answer PSLVERR in reset, both clocks restart from zero
       with the reset increment, and the rest runs on. With the servo locked,
       ``ptp_time_o`` follows the local clock from zero, ``RATE`` reads 0,
       and the servo steps exactly once to the grandmaster and relocks.
   * - APB access in the first cycle out of reset
     - ``ts_reset_first_access``, ``ts_reset_first_access_b``, and the reset
       tests above
     - The access is taken with two wait states after ``rst_n``, and refused
       or taken after ``time_rst_n`` as its first access cycle falls.

Every role change in ``err_role_sync`` is also checked right after the write.
The port's ``PD_STATUS`` reads no result and no lost count, its interrupt bit
is set if it was asCapable, and unless it is Disabled its next Pdelay_Req
comes at the next tick with the next sequenceId.

The register tests read every register of the interface chapter at reset,
write and read back every writable field, check every refusal and the
decode, and clear every counter and interrupt bit. ``ts_clock_host`` reads
back ``LOCAL_INC``, ``SYNC_INC`` and ``RATE`` after each load and trim and
checks the latched high words of ``SYNC_INC`` and ``RATE``.
``ts_regs_servo`` checks those of ``OFFSET`` and ``RATE_RATIO``, and
``err_delay_negative`` that of ``LINK_DELAY``. No test reaches a counter's
stop at 0xFFFFFFFF.

Proofs
------

The proofs of the core are in ``dv/formal/tsync`` and run under ``make
formal`` with the port's, and ``make formal-tsync`` runs them alone. Each
setup puts one unit at a small size into a harness with free inputs and has a
proof task and a cover task. A bounded proof runs past the last step its
own cover reaches. The properties sit in checker modules that bind
files place in the unit. The same checkers are bound into the top-level
testbench through ``dv/tsync/tb_files.f``, so every top-level test of the
core runs them as concurrent assertions. Yosys, which reads the checkers for
the proofs, takes no implication, so each checker states its properties
twice, as plain expressions for the proofs and as implications with a
message for the simulator. All 73 tests of ``make ts-top`` pass with the
checkers bound. The second testbench, ``tb_tsync_ports``, does not bind
them.

.. list-table::
   :header-rows: 1

   * - Setup
     - Unit and size
     - What it proves
     - Depth
   * - ``arith``
     - ``omp_ts_arith_queue``, six places, free requesters and a free
       sequencer
     - At most one job is granted a cycle, only a waiting job and only once.
       Every Sync receipt and Follow_Up job goes before every other job, and
       jobs of one class go in arrival order with ties to the lower place.
       A cycle in which the sequencer asks for a job while one waits grants
       one, and a place is held from its arrival to its answer, so no job is
       lost or served twice
     - unbounded (k-induction at depth 6)
   * - ``service``
     - ``omp_ts_arith`` with its sequencer and datapath, one place
     - Every answer comes exactly the service time of the Arithmetic
       section's table after the job's load, and never without a job in
       service
     - bounded at 45 cycles. The cover reaches an answer of every job type,
       the Sync receipt job's last at step 40
   * - ``clock``
     - ``omp_ts_clock``, free increments, rates, sets and steps
     - Both clocks advance by their increments at every edge, with the
       carries into nanoseconds and seconds. A set or step lands at the
       fourth edge after its request, a set with exactly its value and a
       step on the time that edge would otherwise have had, and the step
       count counts that edge. ``ptp_time_o`` is the synchronized time of
       the edge before, and the nanoseconds stay below 10^9
     - unbounded (k-induction at depth 5)
   * - ``msg``
     - ``omp_ts_msg_tx``, free requests of the three sources, free
       ``ready`` and resets
     - A request is taken only while valid, one at a time and between
       frames, and a request held while ``ready`` stays high is taken within
       24 cycles unless a source ahead of it is taken. A frame starts only in
       the cycle after its request is taken, carries that message, keeps
       ``valid`` and its word while ``ready`` is low, adds up to its
       ``len`` and is followed by a cycle without a word
     - unbounded (k-induction at depth 10)
   * - ``reset``
     - ``omp_tsync``, one port, idle links, a host that writes the clock
       registers at will, free Sync results and free answers of the
       arithmetic unit
     - From the fall of ``rst_n`` alone until the host's first write or the
       first Sync result after the release, the clock unit gets no new
       increment, rate or step, keeps its increments and step count, and
       ``ptp_time_o`` advances by the whole nanoseconds of its increment or
       one more
     - bounded at 24 cycles. The covers reach a cut increment job at step
       11 and the release after a cut host step at step 17

Each setup has one planted bug in ``dv/formal/planted_bugs.tsv``, and its
proof must fail on it.

.. list-table::
   :header-rows: 1

   * - Bug
     - Proof
     - Change
     - Result
   * - P5
     - ``arith:prove``
     - A granted job stays waiting in the queue
     - fails at step 4 (``places_shown_a``)
   * - P6
     - ``clock:prove``
     - The synchronized accumulator takes a step straight from the request,
       one edge early
     - fails at step 4 (``sync_advance_a``)
   * - P7
     - ``msg:prove``
     - The builder drops ``valid`` for the sixth word of a frame
     - fails at step 8 (``valid_kept_a``)
   * - P8
     - ``reset:bmc``
     - The clock unit is also reset by ``rst_n``
     - fails at step 10 (``time_continues_a``)
   * - P9
     - ``service:bmc``
     - The Sync receipt job starts at the second step of its program
     - fails at step 37 (``answer_on_time_a``)

Under ``make -j2 formal-tsync`` the ten tasks and five planted bugs took 1.9
minutes on the shared machine and 3.3 core-minutes. The longest task was the
service cover at 68 s, then the reset bmc at 36 s and the clock proof at
26 s. The rest took 3 s or less each. Under ``make -j2 formal`` the same
tasks took within 5 s of these times, and the whole run with the port's
setups passed in 13.7 minutes.

The proofs leave out some of the Arithmetic section. The wait bounds (420
cycles for a plain job and 190 for the urgent ones at eight ports) are not
proved. A k-induction of the whole unit with its wait counters did not close
at depth 24, and a bmc of it reached 46 cycles in 90 s, short of the 85
cycles that a plain job can wait at one port. The service proof has one
place, because two or more made its bmc several times slower, so the next
job's load in the cycle before an answer is outside it. The answers' values
are in no proof. All three are measured by ``unit-ts_arith``, and the
service checker also runs with every place of the core in each top-level
test.

Synthesis
---------

The core is synthesized alone at the slow corner of ASAP7 against the
constraints in ``syn/omp_tsync.sdc`` (533 MHz). ``make synth-tsync`` takes the
default configuration of four ports. ``make synth-tsync-eight`` takes the same
core at eight ports through a wrapper in ``syn/`` that sets ``num_ports`` and
nothing else, and which is not part of the core's file list. The run time is
the wall time of one run of each on the shared machine, and it varies with
the load.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Cells
     - Flops
     - Worst setup slack
     - Run time
   * - Four ports (``make synth-tsync``)
     - 177,423
     - 45,760
     - +130.4 ps
     - 29 s
   * - Eight ports (``make synth-tsync-eight``)
     - 318,784
     - 81,837
     - +107.7 ps
     - 62 s

At four ports the worst endpoints are in the divider, its magnitude register
(``u_arith.u_div.magnitude_q``, +130.4 ps) and its remainder
(``u_arith.u_div.rem_q``, +140.5 ps). At eight ports they are the seconds of
the timestamp adders in the taps (``u_stamp.u_add.stamp_o``, +107.7 ps at port
3's receive tap, and ``u_stamp.u_add.sec3_q``, +114.7 ps), ahead of the
synchronized clock's step candidate (``u_clock.u_sync.cand_sec_q``,
+120.8 ps) and the multiplier's partial products (``u_arith.u_mul.partial2_q``,
+120.9 ps). These are figures of synthesis alone, with an ideal clock, wire
loads estimated from fan-out and the reset trees not yet buffered, so layout
will take part of the margin. The estimate of the layout that synthesis
prints (wires, clock tree and port buffers) meets the clock by 57 ps at four
ports and by 56 ps at eight.

Small changes elsewhere in the core move these figures by up to about 100 ps,
because synthesis rebuilds the wide adders differently. Before the stamp
adder took the borrow out of the seconds one stage earlier, ``make
synth-tsync`` gave +26.6 ps after a one-line change in the Master port's
time-out, and ``make synth-tsync-eight`` missed the clock by 117.0 ps, both
at a tap's stamp adder.

The rate ratio windows are 1,504 flops a port, 6,016 of the flops at four
ports and 12,032 at eight. They are counted by their register names
(``window_t3_q``, ``window_t4_q``) in the netlist.

Before the port counters took their events a cycle late, the eight-port run
missed the clock by 4.5 ps from ``msg_rsp_i`` through a sent-frame event into
its 32-bit count.

Not yet measured
----------------

Line and branch coverage of the core under Verilator is not yet part of
``make coverage``, so no coverage figure is given for it. The core has not
been laid out, and no equivalence check of its netlist has been run.
