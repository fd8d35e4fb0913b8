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
``make test``. Three loaded Sync chains, at 2.5 and 10 Gb/s and at 1 Gb/s
with the oscillators at the edges of their 100 ppm, are listed in
``dv/tests/tsync/long_sync.txt`` and run outside CI by ``make ts-long``,
because together they take longer than the rest of the core's suite, and
they are not run under Verilator. A test that fails and cannot be fixed at
once keeps its place with a ``KNOWN`` mark and a reason, and the README lists
it.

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

The worst figures of all the Sync tests are below, from ``make test`` and,
for the three loaded chains of the long list, from ``make ts-long``. Every
target is met.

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
       ``sync_chain_loaded_10g`` (``make ts-long``), and 0.0015 ns in
       ``sync_chain_loaded_1g`` (``make test``)
   * - Lock from the first usable Sync
     - 32 intervals
     - 8
     - ``sync_chain_loaded_1g_ppm`` (``make ts-long``), 7 in
       ``sync_chain_loaded_1g``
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
   * - A host write racing ``rst_n``
     - ``ts_reset_inc_race``, ``ts_reset_trim_race``, ``ts_reset_step_race``
       and the runs at eight ports
     - ``LOCAL_INC_NS``, ``TRIM`` or ``TIME_CMD`` is written with its setup
       in cycle *S*, and ``rst_n`` falls in cycle *S* + *j* for every *j*
       from 0 to 24. A new increment or step reaches the clock unit from
       *j* = 1 and a trim is kept from *j* = 22. After the release the
       synchronized increment equals ``LOCAL_INC`` times 1 + y from edge
       *R* + 27, which two captures pin to the edge, or follows a load that
       the host makes right after the release. ``ptp_time_o`` then advances
       by 4000 times ``SYNC_INC`` in 4000 cycles, to within 1 ns.
   * - ``time_rst_n`` alone between edges
     - ``ts_reset_time_edge``, ``ts_reset_time_edge_eight``
     - ``time_rst_n`` falls at 1% to 99% of cycle *m*. ``ptp_time_o``, sampled
       1 ps after every edge and 5 ps before the next, never moves between
       the two. It counts on in cycles *m* and *m* + 1, reads 0 from
       *m* + 2 and restarts from zero. A ``LOCAL_INC_NS`` write whose first
       access cycle is *m* or *m* + 1 is taken and lost in the reset, and
       one in *m* + 2 answers PSLVERR.
   * - ``time_rst_n`` between edges while ``rst_n`` is low
     - ``ts_reset_time_in_core_reset``, ``ts_reset_time_in_core_reset_eight``
     - ``rst_n`` is held low for 2 to 30 cycles, then ``time_rst_n`` falls at
       80% to 95% of cycle *m*, in 11 rounds. Every change of ``ptp_time_o``,
       ``apb_rsp_o``, ``msg_req_o`` and ``irq_o`` must come at a rising edge.
       ``ptp_time_o`` counts on in *m* and *m* + 1, reads 0 from *m* + 2,
       and counts from zero again after both resets rise
   * - ``rst_n`` between edges while ``time_rst_n`` is low
     - ``ts_reset_core_in_time_reset``
     - Two cores with peer delay and traffic. ``time_rst_n`` is held low for
       2 to 30 cycles while ``irq_o`` and one port's ``msg_req_o.valid`` are
       kept high, then ``rst_n`` falls at 80% to 95% of cycle *m*, in five
       rounds. Both stay high through *m* + 1, both and PREADY are low at
       *m* + 2, and no output changes between edges
   * - APB access in the first cycle out of reset
     - ``ts_reset_first_access``, ``ts_reset_first_access_b``, and the reset
       tests above
     - The access is taken with two wait states after ``rst_n``, and refused
       or taken after ``time_rst_n`` as its first access cycle falls.

The testbench follows the interface chapter's reset timing. After ``rst_n``
falls in cycle *m*, the core still works in cycles *m* and *m* + 1, so the
testbench puts its model of the core in reset from cycle *m* + 2 and only
then cuts the open message frames and returns its copy of ``CTRL`` to the
reset values. A fall of ``time_rst_n`` alone in cycle *m* starts a new epoch
of its clock model at cycle *m* + 2 in the same way, also when the other
reset is already low. At power-up the testbench checks no output before the
second rising edge with both resets low.
The reset checker bound into every core starts its quiet spell at the same
point, when the core enters reset. In simulation it also checks that the
servo's refresh after the release loads ``LOCAL_INC`` times (1 + y), and that
``SYNC_INC`` holds that product from 48 cycles after the release until the
spell ends. ``ts_ports_core_reset`` does the same with
two real ports. It lets ``rst_n`` fall only inside a frame that still has at
least 16 bytes to send, and counts that frame as cut once the core has
entered reset.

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

Host writes during traffic
--------------------------

Three tests in ``dv/tests/tsync/list_host.txt`` write registers while peer
delay and Sync run between two cores, with core 0 as the grandmaster. Each
passes under ``make ts-top`` at its list seed, and each was also run by the
simulator at four more seeds (11 to 14, 21 to 24 and 31 to 34), which pass as
well. With them ``make -j2 ts-top`` passed all 89 tests in 21 minutes on the
shared machine. They have not been run under Verilator, which does not yet
build this testbench.

``ts_host_frame_identity`` checks that the frame builder takes the identity
of a message with its request. The testbench holds ``ready`` low on one of
core 0's streams, so that a frame waits at its first word or up to ten words
into it. While it waits, the host writes new values to ``MAC_HI``,
``MAC_LO``, ``CLOCK_ID_HI``, ``CLOCK_ID_LO`` and ``CTRL`` (domain and PTP
class) in random order, and core 1 follows the new domain. The test keeps a
history of these registers with the cycle from which the interface chapter
puts each write in force. Every frame of both cores must carry, in every
header field and in the class of its first word, the values in force in the
cycle before its first offer, the cycle in which the builder took its
request. The expected header is built by ``omp_ts_ref_pkg``. So a held frame
keeps the old values throughout, and the frame after it carries the new
ones. In a third of the trials a Pdelay_Req from a foreign clock reaches the
held port, so that its answer is asked for before the writes and taken after
them, and it must carry the new values. The test runs until each of Sync,
Follow_Up, Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up has been held
four times and five such answers have been seen. The frames are checked as
the port model takes them from the stream, and the port adds only padding
and the FCS on the wire. A run of the list seed with the check moved to 3000
cycles after the offer failed with wrong MACs, domains, clock identities and
classes, so the check does see a wrong identity.

``ts_host_egress_lowered`` checks the rule for a time-out that is lowered
below the ticks already counted. ``EGRESS_TIMEOUT`` starts at 14 ticks. A
grandmaster Sync or a Pdelay_Resp is dropped by the port model or held on its
stalled stream, and after 3 to 10 ticks the host lowers ``EGRESS_TIMEOUT``
below that count or to the count itself. ``SYNC_EGRESS_TIMEOUT`` or
``PD_EGRESS_TIMEOUT`` must read unchanged 200 cycles before the next tick and
one higher 100 cycles after it. The abandoned message gets no Follow_Up or
Pdelay_Resp_Follow_Up, a held one counts ``TX_UNMATCHED`` once when it
reaches the wire, and the next Sync or response is followed up. The tick is
found from the grandmaster's Sync offers, which come three cycles after it.
Each of the four cases (Sync or response, dropped or held) runs twice, once
with each kind of lowered value. During the response cases the ports are
Passive, so that no Sync waits behind a held response.

``ts_host_reg_sweep`` runs a sweep on both cores at once, in four rounds of
random order with random gaps, while core 1 is locked to core 0 at 2^-14 s.
Every writable register takes a legal value and is read back, then takes
each value that its rule refuses and must answer PSLVERR and read back
unchanged, and then gets its old value back. Addresses that decode to
nothing are tried between registers. Some legal values are kept within
limits so that the traffic goes on: intervals no longer than the present
ones, the port's role and speed kept, latencies within 1 ns of the PCS's,
``PD_DELAY_THRESH`` of 5 us or more, and ``RATE_BOUND`` and ``SYNC_TIMEOUT``
no lower than at reset. ``LOCAL_INC`` is loaded again with the increment in
force, after a staged fraction has been read back as not yet in force. On
core 0 ``TIME_CMD`` steps by a staged time of zero, which must move
``STEP_COUNT`` by exactly one, and every refused command must move it by
none (host steps are counted as ``STEP_COUNT`` less ``SERVO_STEPS``).
``TRIM`` takes a value within ``RATE_BOUND`` on core 0 and refuses every
value on core 1, which is no grandmaster. Core 1's Master port refuses the
Slave role beside its Slave port. After
the sweep every port must be asCapable, core 1 must lock again, and no port
may have counted ``RX_FCS_ERR``, ``RX_SHORT`` or ``RX_UNKNOWN``. Counters
and ``IRQ_STATUS`` are left to the register tests, because traffic moves
them.

Random tests
------------

The random tests (``dv/tests/tsync/list_random.txt``) run on fixed seeds. The
seed chooses the set-up and a schedule of disturbances, and the test prints
every choice as a ``random:`` line before the clocks start, so a failing seed
can be read back and written as a directed case. Each test checks with the
same models and monitors as the directed tests, and a seed that was not in the
list runs with ``+TEST=rand_sync`` (or ``rand_roles``, ``rand_resets``) and
the simulator's seed.

``rand_sync`` runs the Sync path. The seed picks one of three set-ups: the
chain of the Sync tests, the same chain closed into a ring by a link from the
grandmaster to a Passive port of the end station, or a grandmaster and an end
station joined on two links, the second one Passive. Each link runs at 1, 2.5
or 10 Gb/s with a delay of 50 ns to 1 us. The grandmaster's link and the
Passive link get up to 200 ns of asymmetry in either direction. The other
cores then run half the grandmaster link's asymmetry behind the grandmaster,
and the time error is measured against that. Every oscillator lies within
100 ppm of nominal. The seed also picks the sync interval (2^-16 s, or 2^-15 s
with two cores), the Pdelay_Req interval (2^-16 to 2^-14 s), ``WINDOW`` (2 to
8), ``ALLOWED_LOST`` (1 to 4) and ``SYNC_TIMEOUT`` (3 to 6). Background
traffic of 20 to 100% is only placed where the specification's shortest
interval under load allows it (10 Gb/s, and 2.5 Gb/s at 2^-15 s and longer).
Backpressure of 5 to 30% is placed on half the message streams.

Disturbances are light or heavy. A light one drops or corrupts the next frame
of one message type in one direction of a link. Light disturbances are spaced
at least four sync intervals and two Pdelay_Req intervals apart, so none of
them can end in a Sync receipt time-out or a loss of asCapable, and the time
error stays under check through them. A heavy one is one of these:

* a link outage, clearly shorter or clearly longer than the Sync receipt
  time-out, with ``ALLOWED_LOST`` raised so that the Slave ports stay
  asCapable;
* a second responder that answers one to three exchanges of one port of the
  Sync path ahead of the real responder, which takes asCapable from that port
  (``SYNC_TIMEOUT`` is raised above the gap it leaves, because within one
  interval of the time-out the model cannot tell whether it ran out);
* a grandmaster step, either below ``STEP_THRESH`` (slewed) or from twice the
  threshold up to 0.9 s (stepped);
* a grandmaster ``TRIM`` of 5 to 100 ppm either way.

The chain settles for 76 sync intervals, then one heavy disturbance is
applied (two with two cores at 2^-16 s). The test waits for every core to
lock again, and checks the time error target from 64 sync intervals after
that relock for another 8, with light disturbances going on. The relock is
measured as in the Sync tests. A host process on every core reads
configuration and status registers at random moments against the values
written, repeats writes of values in force, writes a read-only register, and
makes writes that must be refused (``SYNC_CTRL`` out of range, ``WINDOW`` of
1, ``RATE_BOUND`` above 1000 ppm, ``TRIM`` outside grandmaster mode) and
accesses that must answer PSLVERR (an unused global address and the page of
a port beyond ``num_ports``).

``rand_roles`` joins two cores on two links and runs peer delay alone. The
seed picks the Pdelay_Req interval, the speeds, delays and oscillators, the
backpressure and eight to fourteen changes: a role change of one port (a
second Slave port must be refused), a speed change of a link at both ends, a
dropped or corrupted peer delay message, or a second responder. Every port is
compared with ``omp_ts_ref_pkg`` after each change. At the end every port is
made Master again and must be asCapable with valid results within four
intervals, and every responder stamp of the run is held to 0.01 ns of the
true local time.

``rand_resets`` runs peer delay on two or three cores with up to 30% of
background traffic and of backpressure, and applies three to five resets, each on
``rst_n``, ``time_rst_n`` or both, to a random core for 3 to 80 cycles,
some of them while a message frame is half taken. After each reset it
checks the first APB access, the reset values, the cut frame, the
sequenceIds, the return of asCapable on every port of the reset core and
the stamps, and
``ptp_time_o`` of every core is checked against the clock model in every
cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Set-up and heavy disturbances
     - Time error (target 0.1 ns)
     - Relock in Syncs (target 32)
     - Wall time
   * - ``rand_sync_a``
     - 6101
     - Ring at 2.5, 2.5 and 10 Gb/s, Syncs and Pdelay_Req every 2^-16 s,
       182 ns of asymmetry on the grandmaster's link, a grandmaster step
       forward by 0.66 s
     - 0.0042 ns
     - 1
     - 23.1 s
   * - ``rand_sync_b``
     - 6102
     - Ring at 1, 10 and 2.5 Gb/s with traffic on the 10 Gb/s link, an
       outage of the bridge's Master link for 5 intervals
     - 0.0017 ns
     - 0
     - 22.4 s
   * - ``rand_sync_c``
     - 6103
     - Pair at 1 and 2.5 Gb/s, a grandmaster trim of -50 ppm, then an
       outage of 10 intervals that runs out the Sync receipt time-out
     - 0.0043 ns
     - 0
     - 21.7 s
   * - ``rand_sync_d``
     - 6104
     - Pair at 10 and 1 Gb/s, Syncs every 2^-15 s, traffic on the
       grandmaster's link, a grandmaster trim of -71 ppm
     - 0.0058 ns
     - 0
     - 32.4 s
   * - ``rand_sync_e``
     - 6105
     - Chain at 10 and 1 Gb/s, 98% and 79% traffic on the grandmaster's
       link, a second responder to three exchanges of the bridge's Slave
       port
     - 0.0006 ns
     - 0
     - 21.1 s
   * - ``rand_roles_a``
     - 6201
     - Pdelay_Req every 2^-14 s, 12 changes: 6 of role, 2 of speed, 2 faults
       and 2 second responders
     - stamps 0.0011 ns (target 0.01 ns)
     - no servo
     - 14.6 s
   * - ``rand_roles_b``
     - 6202
     - Pdelay_Req every 2^-15 s, 9 changes: 7 of role and 2 faults
     - stamps 0.0010 ns
     - no servo
     - 5.9 s
   * - ``rand_resets_a``
     - 6301
     - Three cores, 5 resets: 3 on ``time_rst_n``, 2 on ``rst_n`` (one
       cutting a frame)
     - stamps 0.0001 ns
     - no servo
     - 9.2 s
   * - ``rand_resets_b``
     - 6302
     - Three cores, 4 resets: 2 on ``rst_n``, 2 on both (each cutting a
       frame)
     - stamps 0.0001 ns
     - no servo
     - 9.4 s

The time error and relock figures are the MEASURE lines of each test, and
the wall time is that of ``make ts-top-NAME`` (``time.txt``) on the shared
machine with two tests at a time. The same lists took 35 to 77 s for
``rand_sync`` when the machine was heavily loaded, which is above the budget
of about 60 s a test.

Outside the list, ``rand_sync`` ran at the 20 seeds 7001 to 7020,
``rand_roles`` at the 10 seeds 7201 to 7210 and ``rand_resets`` at the 10
seeds 7301 to 7310, and all pass. Their failures on the way were all in the
testbench, and each was fixed there:

* a second responder that sent its follow-up at once completed the exchange
  before the real Pdelay_Resp came, so it now sends the Pdelay_Resp alone;
* the Sync path model kept the lock and the waiting Sync of a Slave port
  that lost asCapable, and ended its holdover before the first result after
  the port was Slave again, against the specification's Roles and Slave port
  sections;
* it judged a grandmaster's Sync spacing across a time in which the port was
  not asCapable, and therefore sent no Syncs;
* an outage within one interval of ``SYNC_TIMEOUT`` left the model unable to
  tell whether the time-out ran out, and a long one took asCapable from the
  Slave port, so outages now keep clear of both;
* a peer delay fault armed while an end of its link was Disabled hit the
  first exchange after the port came back, where ``rand_roles`` expected a
  clean start;
* background frames started before the latency registers were written, and
  the harness stamped them with the values it was about to write.

Some of what the specification asks for is not yet covered by the random
tests. The Sync path model does not follow a reset, a role change or a speed
change, so ``rand_sync`` has none of them, and these are covered with peer
delay alone (``rand_roles``, ``rand_resets``) and by the directed tests with
the servo locked. The random tests do not start from a random initial state,
and they have not been run under Verilator.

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
message for the simulator. Every test of ``make ts-top`` passes with the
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
     - From the core's entry into a reset on ``rst_n`` alone until the
       host's first write or the first Sync result after the release, the
       clock unit gets no new local increment or step and keeps its rate,
       local increment and step count. Its one load is the servo's refresh
       after the release, and ``ptp_time_o`` advances by the whole
       nanoseconds of its increment or one more. Whenever the servo is idle
       three cycles after both resets are released, the rate in force was
       computed for the local increment in force
     - bounded at 36 cycles. The covers reach the release after a cut
       increment job at step 9 and after a cut host step at step 10, a
       checked ``ptp_time_o`` after a cut host step at step 13, and the
       servo idle again after a reset that came while the clock unit ran a
       local increment without its rate at step 33
   * - ``reset_edge``
     - ``omp_tsync`` as for ``reset``, with the host writing ``CTRL``,
       ``LOCAL_INC_FRAC``, ``LOCAL_INC_NS``, ``TRIM``, ``SET_NS`` and
       ``TIME_CMD``. The harness toggles the clock, each solver step is half
       a cycle, and both resets may change at every step
     - Whatever the resets do, the clock unit's increment, rate and step
       requests, its request registers, both clocks, its step count and
       ``ptp_time_o`` change only at a rising clock edge, and so do the
       servo's flag that its reset clears and the APB response. The checker
       of ``reset`` is bound too. Both setups start with the reset
       synchronizers at 0, as after the second edge of the power-up reset
     - bounded at 32 steps (16 cycles). The covers reach a fall of ``rst_n``
       between two edges while a host step or a local increment is on its
       way to the clock unit at step 27, and the core in reset after such a
       fall at step 29. They reach a fall of ``time_rst_n`` alone between
       two edges with ``ptp_time_o`` running at step 27, and the clock unit
       in reset after it at step 29. A fall of ``time_rst_n`` between two
       edges while the core is in reset and ``ptp_time_o`` runs is reached
       at step 27, and a fall of ``rst_n`` between two edges while the clock
       unit is in reset at step 19

``reset_edge`` is the only setup in which a reset can fall between two
clock edges, so it runs with ``multiclock on`` and the clock is a signal of
the harness rather than the solver's step. The falls of ``rst_n`` it
reaches cut a host step and a local increment, and a fall of ``time_rst_n``
alone reaches the clock unit while it runs. A rate load cut the same way needs a servo
answer to a host write, which does not fit in 32 steps, but its strobe is
reset by the same core reset as the other two. Metastability is not
modelled. A register that a reset clears between edges already fails the
proof, which is the case that could go metastable on silicon. The bmc took
127 s and 130 s in two runs on the shared machine.

Each setup has a planted bug in ``dv/formal/planted_bugs.tsv``, and its proof
must fail on it. ``reset_edge`` has one for each reset, and ``reset`` has two.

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
     - The synchronized accumulator takes a step's kind straight from the
       request, one edge early
     - fails at step 4 (``sync_advance_a``)
   * - P7
     - ``msg:prove``
     - The builder drops ``valid`` for the sixth word of a frame
     - fails at step 8 (``valid_kept_a``)
   * - P8
     - ``reset:bmc``
     - The clock unit is also reset by ``rst_n``
     - fails at step 10 (``time_continues_a``)
   * - P12
     - ``reset:bmc``
     - The servo asks for no increment job after a core reset
     - fails at step 12 (``rate_for_local_inc_a``)
   * - P9
     - ``service:bmc``
     - The Sync receipt job starts at the second step of its program
     - fails at step 37 (``answer_on_time_a``)
   * - P10
     - ``reset_edge:bmc``
     - The core's reset is also cleared at once while both resets are low,
       so ``rst_n`` falling while ``time_rst_n`` is low clears the core
       between two edges
     - fails at step 27 (``requests_on_edge_a``)
   * - P11
     - ``reset_edge:bmc``
     - The clock unit's reset is also cleared at once while both resets are
       low, so ``time_rst_n`` falling while ``rst_n`` is low clears
       ``ptp_time_o`` between two edges
     - fails at step 23 (``clock_on_edge_a``)

Under ``make -j2 formal-tsync`` the ten tasks and five planted bugs took 1.9
minutes on the shared machine and 3.3 core-minutes, and 2.2 to 2.3 minutes
after the arithmetic unit was split. The longest task was the
service cover at 68 s, then the reset bmc at 36 s and the clock proof at
26 s. The rest took 3 s or less each. Under ``make -j2 formal`` the same
tasks took within 5 s of these times, and the whole run with the port's
setups passed in 13.7 minutes. These times were taken before the
``reset_edge`` setup was added. At its present depth of 36 cycles the reset
bmc took 94 s and 103 s in two runs beside one or two other tasks.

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
   * - Four ports (synthesis step of ``make pnr-tsync``)
     - 174,444
     - 45,762
     - +19.3 ps
     - 24 s
   * - Eight ports (``make synth-tsync-eight``)
     - 316,483
     - 81,839
     - -79.0 ps
     - 50 s

These are the runs on the current RTL and constraints, whose four-port
netlist was laid out. They are figures of synthesis alone, with an ideal
clock, wire loads estimated from fan-out and the reset trees not yet
buffered. The estimate of the layout that synthesis prints (wires, clock
tree and port buffers) meets the clock by 1 ps at four ports, with its latest
path in the arithmetic unit (``u_arith``), and by 55 ps at eight, where
synthesis alone misses by 79.0 ps at port 0's transmit stamp adder. The
layout at four ports then missed the clock by 9.6 ps at the slow corner (see
Layout).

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

Layout
------

``make pnr-tsync`` synthesizes the core at its default four ports and lays
it out whole, not at a reduced size or unit by unit, with the settings in
``syn/config_tsync.mk`` and the constraints in ``syn/omp_tsync.sdc``. It uses
the port's hooks, so the reset trees are timed from clock tree synthesis on
and a second detailed route runs if the first leaves violations. The layout
is then read back at the slow (WC) and fast (BC) corners, and the target
fails unless every signal net is routed, the router reports no violation,
every port but the clock has a minimum and a maximum delay, and setup and
hold slack are not negative at either corner. There are no macros, so the
floorplan is a square core started at 45% utilization with pins on all four
edges.

The figures below are from the run on the current RTL, whose netlists the
sign-off below checks. The run time is the wall time of layout on three
threads, with other runs on the machine. The run misses setup at the slow
corner by 9.6 ps, on the path from ``rx_ce_i`` to a receive tap's input
register, which arrives 80% into the cycle and which the hold repair padded
with about 15 buffers against its earliest change. A second run with the
hold repair stopping at a slack just under 0, as on the port, missed by
37.6 ps, so the first is the layout of record and the miss is listed in the
README's known issues.

.. list-table::
   :header-rows: 1

   * - Figure
     - Four ports (``make pnr-tsync``)
   * - Die
     - 251.4 um x 251.4 um
   * - Utilization
     - 48.7% of the 61,100 um2 core, fill and decap cells left out
   * - Standard cells after synthesis
     - 174,444, with 45,762 flops
   * - Unrouted nets
     - 0 of 201,689 signal nets
   * - Router violations
     - 0
   * - Setup slack, WC and BC
     - -9.6 ps and +223.4 ps
   * - Hold slack, WC and BC
     - +51.0 ps and +23.5 ps
   * - Run time
     - 711 s

The slack figures come from
the router's own timing engine on its extracted parasitics. No separate DRC
or LVS deck was run on the layout, and the eight-port configuration has not
been laid out.

Sign-off
--------

Three more checks take the layout's netlists, as for the port, and each must
end with a decided pass.

``make equiv-tsync`` proves the routed netlist equal to the RTL in two links.
The first (``make equiv-tsync-synth``) proves the synthesized netlist that
layout read against the RTL from a reset of two cycles with ``rst_n`` and
``time_rst_n`` both low, with the registers free to be merged or moved and
the stages of the synthesis run as hints. Each reset reaches its registers
through a synchronizer flop, which has no partner in the reference, so the
control rule is off as in the port's job. As in the port's job, the checker
shows in its place that clocks run through buffers alone and that every
clear comes from one reset input or a plain synchronizer, which the core's
synchronizers are now that they have no clear of their own. The reference
reports an unknown constant in the RTL. It is the default input of 51
multiplexers that the reference builds for if and case chains, and in the
one we traced (the servo's sum) no select reaches it. The job therefore
treats unknown values of the RTL as don't-cares, and the pass line says
so. The second link (``make equiv-tsync-routed``) proves the routed netlist
against the synthesized one register by register, since the router keeps
every register under its name, and the target checks that both links read
the same synthesized netlist.

``make gls-tsync`` runs one top-level test on the synthesized netlist with
the kit's cell models and no timing. The netlist stands in for every core of
``tb_tsync``, which is built at four ports with ``TS_TB_NETLIST`` defined so
that the core is instantiated without its ``CFG`` override. The checkers that
the testbench binds into the RTL hierarchy are left out of the file list. We
run ``sync_lock_offsets_below``, in which a grandmaster and an end station
measure their link's delay with peer delay exchanges, after which the
grandmaster sends Sync and Follow_Up every 2^-16 s and the end station's
servo locks from an offset 1 ns below its step threshold. Every message is
compared with the reference models, the grandmaster's ``ptp_time_o`` is
checked in each of its 434,965 cycles, and the end station's lock time is
measured against its target. On the netlist the end station locked 8 Syncs
after its first usable one, against a target of 32. The whole test is 0.8 ms
of simulated time.

``make reset-x-tsync`` starts the netlist with every flop unknown
(``dv/gls/tb_tsync_reset_x.sv``). Both resets are held for 16 cycles and
released together, the ports are idle at 10G with their clock enables high,
and the fabric is ready. For 17,268 cycles after the release, two interval
ticks and 1,000 cycles more, every cycle is checked for a known
``apb_rsp_o.pready``, ``apb_rsp_o.pslverr``, ``irq_o``, ``ptp_time_o`` and
``valid`` of each message stream (with ``first``, ``last`` and ``error``
while it is high). The flops that are still unknown at the end are listed.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Run time
     - Peak memory
   * - ``make equiv-tsync``, first link
     - Equivalent, exit 0
     - 41 s
     - 5.2 GB
   * - ``make equiv-tsync``, second link
     - Equivalent, exit 0
     - 7 s
     - 1.0 GB
   * - ``make gls-tsync``
     - ``sync_lock_offsets_below`` passed
     - 247 s
     - 1.2 GB
   * - ``make reset-x-tsync``
     - Every checked output known in every cycle
     - 5 s of simulation
     - 1.7 GB

These are the runs on the current RTL, one each, after the layout above.

After reset 27,310 of the 45,762 flops are still unknown. They have no
reset and hold data until it is first written (the rate ratio windows,
message buffers, timestamps and the like). Only 64 of the 16,494 flops with a
reset are among them, each port's transmit-tap copy of the sequenceId of
the Pdelay_Resp slot. The tap copies the whole slot every cycle, and the
responder's sequenceId has no reset, but it is only read while the slot's
``valid`` bit is set, and that bit is known.

The run times are wall times on the shared machine. Not run: the direct
proof of the routed netlist against the RTL (``make equiv-rtl`` with the
core's settings), a gate-level run with timing, and any gate-level test but
the one above.

Verilator runs and coverage
---------------------------

``make coverage`` runs the core's whole suite under Verilator beside the
port's: every line of ``dv/tests/tsync/list_*.txt`` on ``tb_tsync``, every
line of ``dv/tests/tsync_ports/list_ports.txt`` on ``tb_tsync_ports`` with
its capture check, and the seeds of ``unit-ts_arith`` and ``unit-ts_rx_tap``.
The testbenches are built at 1ns/1fs as under the simulator. A ``+define+``
on a list line needs a build of its own, so ``tb_tsync`` is built twice (two
and eight ports), and the other plusargs are given at run time. A run passes
on ``TEST PASSED`` and exit status 0, and a failure fails the target unless
the list marks it ``KNOWN`` or ``dv/coverage/known_verilator.tsv`` gives its
cause under Verilator alone. ``make test-verilator`` judges the same runs.

The counters of every run go into one report, but each block is tallied from
its own runs. The core's figure covers the files of ``rtl/tsync/`` over the
core's runs only, and the files it shares with the port (``omp_pkg``,
``omp_crc32`` and ``omp_regs_counters``) count for the port, from the port's
runs. The target is 90% of lines and 90% of branches. A core
figure below it fails ``make coverage`` as a port figure does, and so does a
file of ``rtl/tsync/`` that has code but no coverage data, or a run in which
no test of the core passed. The per-file table is
``build/cov/summary_tsync.txt`` and the points never reached are listed in
``build/cov/unreached_tsync.txt``. There are no exclusions for the core.

Every run of the core passes under Verilator except ``ts_reset_core_sync``,
whose cause ``dv/coverage/known_verilator.tsv`` gives (the test, not the
design). Points whose statement is a ``return`` are left out of both blocks'
figures, because Verilator 5.052 counts no hit on them however often they
run (a function with ``if (s) return a;`` reads 0 hits on that arm). The
figures below are those of ``make coverage`` in a ``.ci/run`` on a fresh
clone of the current RTL.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Lines of ``rtl/tsync/``
     - 90%
     - 98.4% (2,312 of 2,350)
   * - Branches of ``rtl/tsync/``
     - 90%
     - 97.5% (1,008 of 1,034)
   * - Points left out at a ``return``
     -
     - 478
   * - Least covered files (lines, branches)
     -
     - ``omp_ts_sync_master`` 90.6% and 87.5%, ``omp_ts_frame_track`` 96.5%
       and 88.9%, ``omp_ts_arith_seq`` 95.9% and 93.1%

Verilator reads an unsized decimal literal over 32 bits as a signed number
of just that width, so ``5_000_000_000`` becomes negative. Spans in
femtoseconds past 32 bits are therefore written sized (``64'sd5_000_000_000``).

A run takes two to four times as long as under the simulator, and most of
that time goes to the design and its sampled assertion values. The coverage
step took 2,458 s of the 46.1-minute ``.ci/run``, whose 304 core-minutes put
CI over its budget, as the README says.

Not yet measured
----------------

The eight-port configuration has not been laid out.
The direct proof of the routed netlist against the RTL in one step has not
been run for the core, and the gate-level test runs without timing.
