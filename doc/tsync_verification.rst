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

Not yet measured
----------------

Line and branch coverage of the core under Verilator is not yet part of
``make coverage``, so no coverage figure is given for it.
