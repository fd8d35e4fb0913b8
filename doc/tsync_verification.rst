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

The proofs of the core are in ``dv/formal/tsync`` and run under
``make formal`` with the port's.

Not yet measured
----------------

Line and branch coverage of the core under Verilator is not yet part of
``make coverage``, so no coverage figure is given for it.
