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

The proofs of the core are in ``dv/formal/tsync`` and run under
``make formal`` with the port's.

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

The counters of every run go into one report, but each block is tallied
from its own runs. The core's figure covers the files of ``rtl/tsync/`` over
the core's runs only, and the files it shares with the port (``omp_pkg``,
``omp_rst_sync``, ``omp_crc32`` and ``omp_regs_counters``) count for the port,
from the port's runs. The target is 90% of lines and 90% of branches. A
figure below it is printed as an unmet target of the core and does not fail
``make coverage``. The per-file table is ``build/cov/summary_tsync.txt`` and
the points never reached are listed in ``build/cov/unreached_tsync.txt``.
There are no exclusions for the core.

All 88 runs pass under Verilator except ``ts_ports_first_list``, a known
failure of its list. The figures below were tallied by the script's own
report over the core's runs alone, because ``make coverage`` as a whole, with
the port's runs, has not yet been run with the core in it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Lines of ``rtl/tsync/``
     - 90%
     - 94.9% (2,362 of 2,489)
   * - Branches of ``rtl/tsync/``
     - 90%
     - 89.4% (1,003 of 1,122), below the target
   * - Least covered files (lines, branches)
     -
     - ``omp_ts_arith`` 75.3% and 53.5%, ``omp_ts_sync_master`` 89.2% and
       82.4%, ``omp_ts_frame_track`` 96.5% and 88.9%

Most of the arms missed in ``omp_ts_arith`` are in its step and job tables,
although ``unit-ts_arith`` runs every job type. That suggests points that
Verilator places in code evaluated only at elaboration, as with the two
lines of ``num_requesters`` in ``omp_ts_pkg``, but it has not been confirmed
against the RTL, so nothing is excluded.

Verilator reads an unsized decimal literal over 32 bits as a signed number
of just that width, so ``5_000_000_000`` becomes negative. Spans in
femtoseconds past 32 bits are therefore written sized (``64'sd5_000_000_000``).

The core's part took 65 CPU minutes on the shared machine under heavy load,
of which 13.6 went to the five builds and 51.5 to the runs (54.4 in a second
round of the same runs). Each build compiled its own run-time library here,
where ``make coverage`` links the one of the port's build. With the port's
139, that is well over the 180 core-minutes of CI. A run takes two to four
times as long as under the simulator (2,497 CPU seconds for the runs of
``tb_tsync`` against 1,063 s of wall time in ``make ts-top``), and most of
that time goes to the design and its sampled assertion values.
``sync_chain_loaded_1g`` alone takes 9 CPU minutes.
