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

Not yet measured
----------------

Line and branch coverage of the core under Verilator is not yet part of
``make coverage``, so no coverage figure is given for it.
