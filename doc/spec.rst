Specification
=============

Omphacite-TSN is one port of a TSN switch. It takes frames from the switch
fabric, queues them in eight class queues, gates them on an IEEE 802.1Qbv
schedule and sends them through an IEEE 802.3br MAC merge sublayer to a
32-bit XGMII-style interface. The receive side (MAC merge receive, stream
identification, IEEE 802.1Qci stream gates and IEEE 802.1CB recovery) hands
frames back to the fabric. Everything runs on one 533 MHz clock. Ports and
registers are described on the Interface page. This page gives the behaviour
and every number that verification needs.

Numbers
-------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Use
   * - Clock period
     - 1.876 ns
     - core clock at 533 MHz
   * - Byte time
     - 0.8 ns, 3.2 ns, 8 ns
     - at 10, 2.5 and 1 Gb/s
   * - Wire bytes of a frame of *L* bytes
     - 8 + max(*L*, 60) + 4
     - preamble and delimiter, data with padding, FCS
   * - ``GuardSlackBytes``
     - 28
     - worst start delay allowed for in the guard band
   * - Express wait allowance
     - 160 + 64 × addFragSize bytes
     - longest preemptable piece an express frame can wait for
   * - ``MinIntervalNs``
     - 32 ns
     - shortest list entry interval and cycle time
   * - Event queue
     - 1024 events
     - flat events held ahead of the apply stage
   * - Open-run FIFO
     - 32 runs per class
     - gate open windows ahead of now
   * - ``ConfigChangeMarginNs``
     - 20,000 ns
     - earliest ConfigChangeTime after a request
   * - Egress latency
     - 0 to 2047 ns
     - ``EGRESS_LATENCY``
   * - ``TxDecisionToWire``
     - 2 cycles
     - shortest path from a start decision to ``xgmii_tx_o``
   * - verifyLimit
     - 3
     - verify attempts before failure
   * - Cycles per millisecond
     - 533,333
     - verify timer

Time
----

``ptp_time_i`` carries seconds and nanoseconds, and the nanoseconds stay below
10^9. All schedule arithmetic keeps this format. An interval is added by a
three-stage normalizing adder.

Transmit path
-------------

Queues
~~~~~~

The egress buffer holds 4096 lines of 64 bits. Each class has a static
partition of the buffer (``Q_PART``), a ring of lines in which every frame
starts on a new line, and a ring of descriptors with one descriptor for every
8 lines of its partition. Partitions are changed only while ``EQ_CTRL.ENABLE``
is low. While it is low every queue is empty, frames from the fabric are taken
and dropped as ``DROP_ROOM``, and nothing is offered for transmission. When it
rises the queues start empty at their new partitions.

A frame is admitted at its first word. It is dropped whole, and all its words
are still taken from the fabric, in these cases:

* its length is known and exceeds ``Q_MAX_SDU`` of its class (``DROP_SDU``);
* the queue lacks the lines or a descriptor for it (``DROP_ROOM``). Room is
  judged on the known length, or on ``Q_MAX_SDU`` when the length is not
  given;
* it grows past ``Q_MAX_SDU`` while it is received (``DROP_SDU``). A
  cut-through frame that has already started on the wire is then ended with
  ``/E/`` as below.

The buffer takes a line write on every other cycle. We number the rising
edges of ``clk`` from the first at which ``rst_n`` is sampled high, which is
edge 1, and the write slots are the even edges. The fabric's words are packed
two to a line, and a line can take a slot from the third edge after the edge
that accepts the word completing it (its second word, or the frame's last
word). It takes the first such slot that is also at least two edges after
the slot of the line before it. A store-and-forward frame is at the head of
an empty queue, and ready for selection, at the slot of its last line. For
example, a frame of five words accepted at edges 100 to 104 has its lines
written in the slots at edges 104, 106 and 108 and is at the head at edge
108. On an idle fabric this is three to five edges after the last word is
accepted.

A store-and-forward frame whose last word carries ``error`` is dropped
(``DROP_ERROR``) and never offered.

A frame cuts through when its class is express, ``CT_ENABLE`` is set for the
class and the fabric marks it ``ct_eligible``. It is ready once
``CT_THRESHOLD`` words are buffered in whole lines and at least two lines are
written, or at its end if that comes first. A cut-through frame's reader stays
one whole line behind its writer, so its first word can be read only once the
second line is written. For example, a ``CT_THRESHOLD`` of 0 to 4 words makes
an open frame ready when its fourth word is written, and one of 5 when its
sixth word is. The guard band uses the fabric's length when given, and
``Q_MAX_SDU`` otherwise. A cut-through frame that runs dry on the wire ends
with ``/E/`` and is counted as ``UNDERRUN``. One whose last word carries
``error`` ends with ``/E/`` in place of its FCS and is counted as
``CT_ERROR``. If the error arrives before the frame has started, it is dropped
as a store-and-forward frame would be. A frame that ran dry still has its
remaining words taken and checked, so it also counts in ``DROP_SDU`` when they
run past its limit, and one frame can count in both. An error flag on its last
word is not counted again.

Frames of one class leave in the order they were admitted.
A class offers its next frame only once the frame before it has left its read
channel, so order holds even when ``SEL_CTRL`` moves a class between the MACs
while one of its frames is suspended.

A ``Q_MAX_SDU`` of 0 gives the class no limit of its own, as queueMaxSDU 0
does in IEEE 802.1Q. The queue then takes the largest SDU of the port's MAC,
which is 1524 bytes (``CFG.max_frame_bytes`` less the FCS), so a class with
``Q_MAX_SDU`` 0 behaves exactly as one with ``Q_MAX_SDU`` 1524. Like every
``Q_MAX_SDU`` value this counts the frame as the fabric's ``len`` does, without
FCS and with any VLAN tag and the R-tag that sequence generation inserts. For
example, with ``Q_MAX_SDU`` 0 a 1524-byte frame passes, a 1525-byte frame counts
as ``DROP_SDU``, and a frame without a length needs room for 191 lines.

When the fabric gives a length, the limit is the smaller of that length and
``Q_MAX_SDU``, and a frame that runs past its stated length counts as
``DROP_SDU``. A cut-through frame cut for its length ends at the last whole
word before the one that went over, with ``error`` on that word.

After ``ENABLE`` falls, frames already queued are dropped without being
counted, and a frame in the middle of reception counts as ``DROP_ROOM``. The
queues stop and withdraw every head in the first cycle that shows ``ENABLE``
low. Selection registers its start, so a start decided in the cycle before
can meet a withdrawn head. Selection then cancels it towards the queues and
the MAC merge alike, and the frame is dropped with the others. A frame that
had started before leaves whole. The queues restart once both read channels
are idle, and partitions must be written at least one cycle before
``ENABLE`` rises.

A frame is judged on ``ENABLE`` as it stands when its first word reaches the
queue manager, two cycles after the fabric takes it (later while ``ready``
has been low). A write that raises ``ENABLE`` therefore admits, with the
queues idle, every frame whose first word is taken in the write's first
access cycle or later. After a write that clears it, a frame whose first
word was taken in the cycle before the first access cycle is still admitted
and then counts as ``DROP_ROOM``, like every later frame.

The two read channels share one line read every other cycle, and the express
channel goes first whenever it wants a line. The preemptable MAC drains its
channel into its lookahead as fast as words come, so fill levels say nothing
about need. An express frame that waits for a preemptable piece takes only
two line reads from it, which the lookahead covers.

Selection
~~~~~~~~~

Every class is mapped to the express or the preemptable MAC by ``SEL_CTRL``.
In each cycle selection picks, by strict priority (class 7 highest), at most
one express and one preemptable frame to start. A frame of class *c* may
start when its queue head is ready, its MAC can take a frame, the schedule is
not restarting, gate *c* is open and the frame fits.

A frame fits when its wire bytes plus ``GuardSlackBytes`` take no longer than
the gate's open time *T* (``open_ns`` of the gate view). The test is exact in
integers: 4 × bytes ≤ 5 × *T* at 10 Gb/s, 16 × bytes ≤ 5 × *T* at 2.5 Gb/s,
8 × bytes ≤ *T* at 1 Gb/s. An express frame chosen while the preemptable MAC
is in the middle of a frame also counts the express wait allowance. With the
gate list disabled every gate is open without end and every frame fits.

While preemption is not active the two MACs send one frame at a time, so a
start needs both MACs free and the highest ready class of either kind wins.
While it is active the two MACs still take one start per cycle: a preemptable
start or resume waits while an express frame is chosen or waiting for the
wire, and an express start waits for a preemptable start already commanded.
Otherwise the frame that goes second would start later than its guard band
allowed for.

A preemptable frame starts only when the whole frame fits before its gate
closes. It is not available while hold is requested or while an earlier
preemptable frame is suspended. With every start and resume selection gives
the MAC merge a byte budget, *B* = floor(*T* × bytes per ns) − 28, computed
as (5 × *T*) >> 2, (5 × *T*) >> 4 and *T* >> 3 at the three speeds, held at
0xFFFE at most, or 0xFFFF when the gate stays open past the horizon. The
fragment then on the wire, from its first preamble byte through its mCRC or
FCS, never takes more than *B* bytes.

A frame cut for an express frame, for hold or for its budget is suspended. It
resumes when its gate is open, hold is not requested, and either the whole
remainder or a legal first piece of it fits its new budget. It is abandoned,
counted in ``ABANDON``, and its remaining words are discarded, when

* the time in which its own gate is closed, or open without room for a legal
  piece, adds up to one OperCycleTime while it is suspended (time spent
  waiting for express frames or for hold does not count);
* a config change takes effect, or a time-step restart begins;
* preemption stops being active;
* ``PORT_CTRL.SPEED`` changes.

The next preemptable frame then starts with a new SMD-S, which makes the
partner discard the partial frame.

A ready head reaches a start decision within one cycle. On an idle link the
start word of an express frame is on ``xgmii_tx_o`` at most 20 cycles after
the edge at which the frame is at the head of its queue (see Queues), at
every speed. The PCS then takes it at its next word slot (``tx_ce_i``), a
wait that depends on the link partner and is not part of the 20 cycles. At
1 and 2.5 Gb/s the start word goes out in the cycle the decision reaches the
MAC merge, because the two preamble words take longer than the queue manager
needs for the first data word. At 10 Gb/s the MAC merge waits for the first
data word, which costs a few cycles.

Selection works from the open times of the previous cycle less 2 ns, so a
frame can be refused up to 2 ns before it would just fit. An open time of all
ones means no close ahead and gives the budget 0xFFFF. Open times of 2^20 ns
or more give 0xFFFE, and a budget below zero is sent as 0. A MAC counts as
busy for two cycles after it has been given a start, and the express wait
allowance also applies then. Hold blocks the preemptable classes even while
preemption is not active.

The abandonment timer adds the forward difference of ``ptp_time_i``
nanoseconds in each cycle, at most 64 ns, so a time step adds at most 64 ns.
The remainder is abandoned about four cycles after the sum reaches
OperCycleTime. A speed change is judged on the effective speed (values 2 and
3 are the same). Starts pause in the cycle of a change of speed or of
addFragSize and the two cycles after it, because the rate constants of the
guard band are held in flops and the room follows a change three cycles
late.

MAC merge transmit
~~~~~~~~~~~~~~~~~~

Every frame is padded to 60 bytes and followed by its FCS. The FCS is
IEEE 802.3 CRC-32, lowest byte first. Frames start in lane 0 with ``/S/``.

.. list-table::
   :header-rows: 1

   * - mPacket
     - Preamble (``/S/`` replaces the first byte)
     - Ends with
   * - Express frame
     - 7 × 0x55, SFD 0xD5
     - FCS
   * - Preemptable frame, preemption not active
     - 7 × 0x55, SFD 0xD5
     - FCS
   * - First fragment
     - 7 × 0x55, SMD-S *n*
     - mCRC, or FCS if it is the whole frame
   * - Continuation fragment
     - 6 × 0x55, SMD-C *n*, frag count *k*
     - mCRC, or FCS for the last
   * - Verify
     - 7 × 0x55, SMD-V
     - 60 zero bytes and their mCRC
   * - Respond
     - 7 × 0x55, SMD-R
     - 60 zero bytes and their mCRC

The codes are those of IEEE 802.3 clause 99: SMD-S 0xE6, 0x4C, 0x7F, 0xB3,
SMD-C 0x61, 0x52, 0x9E, 0x2A, frag count 0xE6, 0x4C, 0x7F, 0xB3 for 0 to 3,
SMD-V 0x07 and SMD-R 0x19. *n* counts preemptable frames sent with SMD-S,
modulo 4. *k* is 0 for the first continuation of a frame and counts modulo 4.

The mCRC of a fragment is the FCS that the bytes sent so far would have, with
its last two bytes on the wire inverted (the XOR with 0000FFFF of IEEE 802.3
clause 99.4.7, bits in the order of clause 3.2.9). In terms of zlib's CRC-32
over the frame bytes so far, mCRC = crc32 XOR 0xFFFF0000, sent lowest byte
first.

A preemptable frame is cut only while preemption is active, and only at a
legal boundary: after *d* data bytes of the current fragment, where *d* is a
multiple of 4, *d* ≥ 64 × (1 + addFragSize) − 4, and at least 60 data bytes
(with padding) remain. Cuts fall on 4-byte boundaries of the frame, so the
data of a continuation starts in lane 0. A frame is cut at the first legal
boundary once an express frame is waiting or hold is requested, and at the
last legal boundary inside its budget. A frame of 64 × addFragSize + 119 data
bytes or fewer cannot be cut. Express frames are never cut.

Between frames the gap averages 12 bytes, kept with a deficit idle count
(IEEE 802.3 clause 46), so every start falls in lane 0. A gap is never below
9 bytes, including the gap between a fragment and the express frame that
interrupts it.

Preemption is active when ``PREEMPT_ENABLE`` is set and either
``VERIFY_DISABLE`` is set or verification has succeeded. Verification starts
whenever preemption is enabled with verification on, so clearing
``VERIFY_DISABLE`` starts it anew. A verify mPacket is sent, then again every
``VERIFY_TIME`` ms until an SMD-R is received (``VERIFY_STATUS`` succeeded) or
verifyLimit mPackets have gone unanswered (failed). An SMD-R that arrives
while the next verify mPacket is owed also ends verification, and that
mPacket is not sent. A received SMD-V makes the transmitter send one SMD-R at
the next gap. ``VERIFY_STATUS`` reads disabled while ``VERIFY_DISABLE`` is
set. Otherwise clearing ``PREEMPT_ENABLE`` returns it to initial.

An express frame that is ready to start waits for the preemptable MAC by at
most the express wait allowance, in bytes at the link speed, plus the
``GuardSlackBytes``.

The first SMD-S after reset carries frame number 0. Padding bytes are zero.
While a verify or respond mPacket is owed or on the wire, neither MAC takes a
new start, so the mPacket goes out at the next gap. The verify timer starts
with the verify mPacket's start word, and its wait ends at the first whole
millisecond from there at which it has lasted at least the current
``VERIFY_TIME``. A lower value written during a wait therefore takes effect
at the next millisecond. SMD-R is sent only while
``PREEMPT_ENABLE`` is set, and up to three owed responses are kept.

A frame that runs dry carries ``/E/`` and ``/T/`` in the word that was due.
A frame whose last channel word carries ``error`` gets ``/E/`` straight after
its last data byte, without padding. Neither counts as sent. ``TX_EXPRESS``
and ``TX_PREEMPT`` count when a frame's last word goes to the encoder,
``FRAG_COUNT_TX`` when a continuation starts, and ``TX_OVERRUN`` counts words,
not bytes.

The read-only properties are holdAdvance = ceil((160 + 64 × addFragSize) ×
byte time) ns, which is the express wait allowance at the link speed (128 ns
at 10 Gb/s with addFragSize 0), and releaseAdvance = 6 ns, three clock cycles
rounded up.

Gate list engine
~~~~~~~~~~~~~~~~

Lists
^^^^^

Each bank has a main list of up to 512 entries and sixteen sub-lists of up to
32. An entry sets the eight gate states for its interval, and Set-And-Hold-MAC
and Set-And-Release-MAC also request and release hold. A CallSubList entry in
the main list runs sub-list *k* *repeat* times in its place. The flat list of
a bank is its main list with every call expanded. Its behaviour is that of
the IEEE 802.1Qbv list with the same entries in the same order.

A cycle starts at OperBaseTime plus a whole number of OperCycleTime. The flat
list runs from each cycle start. If it is longer than the cycle it is cut at
the cycle end, and if it is shorter its last state holds until the cycle end.
Hold and release take effect at their entry's time, like the gate states,
and hold stays in force across cycle starts until released.

Before any list is operational, and with ``GATE_ENABLED`` set, the gates stand
at ``ADMIN_GATE_STATES`` without hold. With ``GATE_ENABLED`` clear every gate
is open and hold is not requested.

Config change
^^^^^^^^^^^^^

Writing ``GCL_CONFIG_CHANGE`` checks the admin bank. The change is refused, the
running list is left alone and ``CONFIG_CHANGE_ERROR`` counts one, when

* the main list is empty or longer than 512, or a called sub-list is longer
  than 32;
* an entry in a sub-list is a call, a call names an empty sub-list, or a
  repeat is zero;
* an interval of an entry that runs is below ``MinIntervalNs``;
* ``ADMIN_CYCLE_TIME`` is below ``MinIntervalNs``;
* ``ADMIN_BASE_NS`` is 10^9 or more.

Sub-list rules apply to the sub-lists that are called. Every entry inside the
list lengths is checked, also one that a cycle end would cut off.

Otherwise ``CONFIG_PENDING`` is set and ConfigChangeTime (CCT) is computed
against the request time *R* plus ``ConfigChangeMarginNs``. If AdminBaseTime
is at or after that reference, CCT is AdminBaseTime. Otherwise CCT is the
first time at or after the reference that is AdminBaseTime plus a whole
number of AdminCycleTime. The old list runs until CCT, and its final cycle
is cut or extended as described under End of the old list. At CCT the admin
values become operational, the banks swap, ``CONFIG_PENDING`` clears and
``CONFIG_CHANGED`` is raised. The new operational bank is then copied back to
the admin bank (``BUSY``), and a ConfigChange written meanwhile is acted on
when the copy ends.

The admin bank stays writable while a change is pending. A write to it
withdraws the change: ``CONFIG_PENDING`` clears, the old list runs on as if
the change had never been requested, and then the write is taken. The next
ConfigChange checks the bank as it is then, so the list that was checked is
always the list that runs. A write that arrives while a ConfigChange is being
checked or its CCT computed waits (PREADY low) and withdraws the change once
it is pending.

A change can be withdrawn until the walker switches to the new list. With a
list running, the walker switches when it hands the last old event before
CCT to the scheduler, one horizon (see Open time) before that event's time.
With no list running it switches at once, and the change can be withdrawn
while CCT is more than 4096 ns after ``ptp_time_i`` (judged on a sample up
to six cycles old), because the walker then holds only the new list and is
simply flushed. From the switch until the copy-back after the
swap has ended, an admin bank write is refused with PSLVERR and changes
nothing. The admin registers (``ADMIN_LIST_LEN``, ``ADMIN_SUB_LEN``, the
cycle, extension and base) never withdraw a change, because a pending change
runs with the values taken at its request.

A ConfigChange that arrives while the check or the calculator runs, while
the walker judges a new pending change against its queue, after the walker
has switched, or while a time-step restart runs, waits until it can be
acted on, and its request time is the time it is acted on. A ConfigChange
while a change is pending, up to the walker's switch, replaces that change
(see Replacing a pending change). A calculator error clears
``CONFIG_PENDING`` and counts ``CONFIG_CHANGE_ERROR``. The copy-back takes
three RAM cycles per entry, 5.8 to 11.5 us.

End of the old list
^^^^^^^^^^^^^^^^^^^

The old list does not simply stop at CCT. We follow the cycle timer of
IEEE Std 802.1Q-2018 clause 8.6.9.1.1 (SetCycleStartTime(), which came in with
IEEE 802.1Qbv): while a change is pending, the cycle that starts at *S* is
followed directly by CCT when CCT ≤ *S* + OperCycleTime +
OperCycleTimeExtension. Put per cycle start, an old cycle start *N* is
skipped when

   CCT − OperCycleTimeExtension ≤ *N* < CCT

and the cycle before it is extended until CCT. An old cycle that contains CCT
and is not extended is cut at CCT. Every start in that window is skipped, so
an extension longer than a cycle can swallow several.

The extension used is OperCycleTimeExtension, the value that was written
with the running list, as in the standard. The requirements name
AdminCycleTimeExtension, but the standard's List Config state machine copies
that value to OperCycleTimeExtension when the list is installed, so the value
written with the new list governs the change after it. While no list runs
there is nothing to extend.

In an extended cycle the list runs to the end of its cycle as usual, and the
state in force at the cycle end holds until CCT. Entries of a list longer
than its cycle, which a cycle end cuts off, are not run in the extended part.

Example: OperCycleTime 10 us, OperCycleTimeExtension 3 us, old cycle starts
at 100, 110 and 120 us. With CCT at 112 us the start at 110 us lies within
3 us before CCT, so it is skipped and the state at the end of the cycle from
100 us holds from 110 to 112 us. With CCT at 115 us the start at 110 us stays
and that cycle is cut at 115 us.

We judge every old cycle start that has not been applied when the change
becomes pending, including one that is already queued. The queue is then cut
at that start, which removes it and everything after it, and the states
applied before it stay. This equals the standard whenever OperCycleTime plus
OperCycleTimeExtension is at most ``ConfigChangeMarginNs``, because every
start that the extension reaches then lies more than a cycle after the
request. With a longer extension a start that falls within one cycle after
the request can be skipped, where the standard, which decides at the start
before it, keeps it. The engine remembers the four latest queued cycle
starts. If an extension covers more queued starts than that, which needs
cycles shorter than a quarter of the horizon, the older ones still run.

Time steps
^^^^^^^^^^

Successive samples of ``ptp_time_i`` differ by 1 or 2 ns, the whole-ns
readings of the 1.876 ns clock. A difference *D* between two samples, in ns
and across a seconds boundary, is a time step when

   *D* < 1 − ``STEP_THRESHOLD`` or *D* > 2 + ``STEP_THRESHOLD``.

``STEP_THRESHOLD`` resets to 1000 ns and applies in both directions. Below it
the list runs on, because every queued event has an absolute time. We count
the first cycle whose ``ptp_time_i`` shows the new time as cycle 0.

The queue's lookahead and the open times assume that the time runs evenly,
so every sample that does not follow the one before by 1 or 2 ns, whatever
the size of the difference, starts a catch-up in the scheduler. Every open
time reads 0 from cycle 2 on, so selection starts no frame on an open time of
the old time base. The catch-up ends seven cycles after the uneven sample, or
seven cycles after the last cycle in which the scheduler held a state back,
showed one at once or applied one without showing it, if that is later. With
``GATE_ENABLED`` clear the open times keep their all-ones value.

After a backward step the states that the scheduler had already taken from
the queue wait in order until the new time reaches them. Since the wire takes
a state only on a sample that has reached its time (see "Apply timing"),
every entry changes ``tx_gate_state_o`` at its time on the new time base,
also when the step comes in the cycle in which the entry would have shown on
the old one. While a state waits, the view is ahead of the wire and every
open time reads 0, so after a step of 900 ns back no frame starts for about
480 cycles.

A forward step passes the entries whose time now lies behind
``ptp_time_i``. An entry whose successor is due as well has no time left on
the new time base, so only the state in force is shown. The scheduler holds
the next 33 entries of the queue in flops, which is every entry that a step
just below the reset value of ``STEP_THRESHOLD`` can pass at the shortest
interval of 32 ns, and the one after it.

* When the state in force and the entry after it are among those held, the
  state in force reaches ``tx_gate_state_o`` in cycle 2. A state that was on
  its way to the wire counts as a passed entry. For example, a step over 28
  entries of 32 ns shows the state after them in cycle 2.
* When a raised ``STEP_THRESHOLD`` lets a step pass more queued entries, and
  the state in force lies *n* entries past those held at the step, the
  passed entries are read from the queue one a cycle and applied without
  being shown, and the state in force reaches ``tx_gate_state_o`` by cycle
  *n* + 10.
* Entries that the walker had not yet queued when the step passed them are
  not in the scheduler, so no design can show the state in force among them
  by cycle 2. They come at the walker's pace, and each is shown as it
  arrives, also when its successor is due. The first of them reaches
  ``tx_gate_state_o`` in cycle 14, also when queued entries came before it,
  and each further one two cycles after the one before. This needs a step
  larger than the queue's horizon, so a raised ``STEP_THRESHOLD``.
* While a config change cuts the queue at a cycle start, no entry is read,
  so a state in force beyond those held waits until the cut is done.
* An entry that falls due a few cycles after the step, while the entry after
  it is still being read into the prefetch, waits for that entry on the
  short path as a passed one would, and then reaches ``tx_gate_state_o``
  three cycles after the first cycle whose ``ptp_time_i`` reaches it.

Frames on the wire at a step are covered in the interface chapter (XGMII
transmit).

A step above the threshold restarts the engine while a list runs or the first
list has been started. The restart goes as follows:

1. Step detection takes until cycle 4, and a forward step shows passed
   entries until then as above. The event queue and the open-run FIFOs are
   then flushed, together with every state not yet on ``tx_gate_state_o``,
   so the gates and the hold request stay as they are on the wire and no
   later entry of the old queue reaches it. ``RESTARTING`` is set, so no
   frame starts, and every open time reads 0. The gate view's ``restarted``
   pulses once, and selection abandons a suspended preemptable frame on it.
2. A config change that is being checked or computed finishes first, and no
   new one starts until the restart ends.
3. The reference is the new ``ptp_time_i`` plus ``EGRESS_LATENCY`` plus
   15 ns. If a change is pending and the reference is at or after its CCT,
   the new list starts at once. Otherwise the running list is restarted and
   the pending change stays, with the same CCT.
4. The calculator returns the cycle start at or before the reference (the
   restart rule of the calculator). This holds also when the base time is
   later than the reference, so after a step back to before OperBaseTime the
   list carries on on its cycle grid at once.
5. The walker fast-forwards from that cycle start to the entry in force at
   the reference, without emitting events. It reads one main entry at a time,
   skips whole passes of a called sub-list with the sub-list totals that the
   config change check recorded, and reads the entries of the one pass that
   holds the reference.
6. The entry in force is applied at once and the following entries at their
   times. The entry in force waits up to eight cycles for its successor to be
   queued, and when the successor is due as well by then, only the successor
   is shown. ``RESTARTING`` clears eight cycles after the first entry is
   applied.

When the new list starts at once, the banks swap and ``CONFIG_CHANGED`` is
raised as its first entry is applied, and ``CCT`` keeps the computed value.
The new list then runs on its own grid from the entry in force at the
reference. When the reference lands on an old cycle start that the extension
of the pending change covers, the old list shows the state of its last cycle
end until CCT.

A step during a restart starts the restart again. A step while no list runs
changes nothing, and the gates stay at ``ADMIN_GATE_STATES``. A step while
the first list waits for its CCT leaves it waiting, or starts it at once if
the reference is already past CCT.

.. list-table:: Restart duration
   :header-rows: 1

   * - Part
     - Cycles
   * - Step detection
     - 4
   * - Flush, reference, decision and hand-over to the walker
     - 10
   * - Calculator
     - 86, and up to 87 more while it serves a stream gate
   * - Fast-forward
     - 3 per main entry, 8 more per call, 3 per entry of the pass that holds
       the reference
   * - Walker restart to ``RESTARTING`` clear
     - about 25
   * - Worst case (511 calls of 255 passes, reference at the cycle end)
     - 6,000 (5,746 measured in ``unit-gcl_walker``)

The worst case does not count a config change check or calculation that is
under way when the step comes. With 1 Gb/s and the largest egress latency the
horizon plus the worst restart exceeds the 20 us margin. Nothing depends on
it, because the walker judges CCT at its head.

Apply timing
^^^^^^^^^^^^

An entry scheduled at time *S* changes ``tx_gate_state_o`` two cycles after
the first cycle whose ``ptp_time_i`` is at or after *S* − ``EGRESS_LATENCY``.
That is the latest that the requirements allow, and it is the earliest at
which the change can rest on a sample that has really reached the entry: the
port registers ``ptp_time_i``, the scheduler compares the registered sample
with the entry's time, and the wire register that drives
``tx_gate_state_o`` loads the state at the next edge. So no time step can
make a change early, however it falls. The same holds across config changes
and after a backward time step. Entries passed by a forward step follow the
rule of "Time steps".

Selection works ahead of the wire, so the scheduler also keeps a view of the
gates, which it applies on a prediction. The apply stage compares event times
with ``ptp_time_i`` plus the egress latency plus 11 ns (six cycles, rounded
down), so the view and the hold request change in the first cycle whose
``ptp_time_i`` reaches the entry or one cycle later, and the view leads the
wire by one or two cycles. A frame that selection starts on an opening
gate therefore never reaches the wire before ``tx_gate_state_o`` opens. The
open times count to the gate's close on the wire, two cycles after its time.
Events are applied to the view one per cycle in order. On the wire the
latest state whose time has been reached is shown, so an event whose
successor is due in the same cycle, which only a piece of an entry cut by a
cycle end a few ns long can give, is passed over there.

Open time
^^^^^^^^^

The engine walks the flat list ahead of time into a queue of 1024 events and
a FIFO of open runs per class, and tells selection for each gate how long it
stays open. Runs shorter than a minimum frame at the link speed are left out,
so no frame starts in them. The open time is exact while the queue reaches
beyond the horizon (one maximum frame at the link speed plus the lookahead).
When the queue or a run FIFO is full it is the time up to the last event
queued, which never lets a frame overrun. With 1024 events of at least 16 ns
on average the queue always reaches past the horizon at 1 Gb/s.

The horizon is the maximum frame time at the link speed plus the egress
latency plus 64 ns. The minimum run is 68, 269 or 672 ns at 10, 2.5 and
1 Gb/s. While the time runs evenly an open time understates the real one by at most
1.3 ns, and after a time step it reads 0 as "Time steps" gives. It reads 0
for up to five cycles at the start of a run that follows the previous run by
less than 20 ns, and while a run whose end is not yet queued is shorter than
a minimum frame.

A config change caps the open times, because the queue does not yet show
where the change will close a gate. While the change is checked and its CCT
computed, and until the walker has judged it against the queue, no open time
reaches past *R* + ``ConfigChangeMarginNs``. With a list running the queue
then holds the old list cut at CCT and the new list behind it, and the open
times are exact again.

With no list running (before the first list, or after a list has stopped)
the gates stand at ``ADMIN_GATE_STATES`` and the queue holds nothing before
CCT. The open time of an open admin gate is then capped at *R* +
``ConfigChangeMarginNs`` while the change is checked and computed, and at
CCT once it is pending, also for a gate that the first entry keeps open.
Without a change, after a refusal or a withdrawal, and while CCT lies four
seconds or more ahead, it reads all ones. For example, at 10 Gb/s a
1500-byte frame needs 1232 ns. If it is ready 1.0 us before the first list's
CCT it waits until the new list opens its gate, while a 200-byte frame
(192 ns) still starts before CCT.

Config change calculator
~~~~~~~~~~~~~~~~~~~~~~~~

One calculator serves the gate list engine first and the stream gates second.
A request gives a base time *B*, a cycle time *C* and a reference *R*.

* Config change: if *B* ≥ *R* the answer is *B*. Otherwise, with
  *E* = *R* − *B* in ns and *r* = *E* mod *C*, the answer is *R* if *r* = 0
  and *R* + *C* − *r* otherwise.
* Restart: the cycle start at or before *R*. If *B* ≤ *R*, with *r* as above,
  the answer is *R* − *r*. If *B* > *R*, with *r* = (*B* − *R*) mod *C*, the
  answer is *R* if *r* = 0 and *R* + *r* − *C* otherwise.

*E* is formed as a 64-bit count of nanoseconds, seconds times 10^9 by shift
and add, and divided by a restoring divider one quotient bit a cycle. A
difference of 2^64 ns or more, or *C* = 0, answers with an error, and the
config change is refused.
A nanosecond field of 10^9 or more in *B* or *R* is an error too. A result
before time zero wraps modulo 2^48 s. The calculator answers 87 cycles after
a request for a config change and 86 for a restart, or after 3 cycles when
*B* is not earlier than *R* or the request is refused at once.

A restart that gets an error stops the list it restarts, in the gate list
engine and in a stream gate alike, because no cycle start can be found for
it. The unit then shows its admin gate states (a stream gate its admin state
and internal priority value) as if no list had run, counts one in
``CONFIG_CHANGE_ERROR`` or ``SG_CONFIG_CHANGE_ERROR`` and raises
``CONFIG_ERROR`` or ``SG_CONFIG_ERROR``. The operational registers keep the
stopped list's values. A pending change whose CCT is still ahead stays
pending and starts at its CCT like a first list, while one whose CCT the
reference has passed takes effect first (with its ``CONFIG_CHANGED``) and
then stops. An error answered after a further step belongs to the old
reference and is dropped, and the restart of the new step decides. The limit
of 2^64 ns is about 584 years, so only a step to a wrong epoch gets here.
Software then starts the schedule again with a ConfigChange.

In the gate list engine, when a pending change takes effect and then stops,
the banks swap, ``CONFIG_CHANGED`` and ``CONFIG_ERROR`` are raised in the
same cycle, ``CCT`` keeps its value and the copy-back runs as at any CCT.
``RESTARTING`` clears eight cycles after the error is answered, by which
time ``OPER_GATE_STATES`` and ``tx_gate_state_o`` show the admin states. A list that starts after a stop begins without
hold, like a first list.

Replacing a pending change
~~~~~~~~~~~~~~~~~~~~~~~~~~

When ConfigChange is requested while a change is pending, the new request
replaces the pending change, in the gate list engine and in every stream
gate instance alike. The pending change is withdrawn, and the old list runs
on as if it had never been requested. The new request is then checked and
its CCT computed from the admin values and its own request time, like a
first request, and it is judged against the old list under End of the old
list. If it is refused, neither change runs and the refusal is counted. A
request that arrives while an earlier one is still being checked or computed
waits until that one is pending and then replaces it. A stream gate keeps
``CONFIG_PENDING`` set through a replacement, while the gate list engine
clears it during the check of the new request. Both clear it on a refusal.

A pending change can be replaced until its unit commits to it. The gate list
engine commits when the walker switches to the new list (see Config change),
and a stream gate when its updater applies the change, 19 to 72 ns ahead of
CCT (see Stream gates). A request after that point waits until the new list
is operational and then changes that list, with its own CCT.

In a stream gate a request is acted on when the sequencer takes it, three
cycles after the write when the sequencer is idle. Restarts and the requests
of lower-numbered instances go first. The withdrawal and the updater never
act on an instance in the same cycle, so the outcome is always one of the
two above:

* A request written from 19 ns before the old CCT on, the cycle of CCT
  included, finds the old change operational and ``SG_CONFIG_CHANGED``
  raised, and changes the new list.
* A request written 100 ns or more before the old CCT, with the sequencer
  idle, replaces the change, which never becomes operational. In between the
  outcome depends on where the updater's round stands.
* A request written while the instance's first change is still in the
  calculator waits for the answer, which makes that change pending, and then
  replaces it. CCT lies at least ``ConfigChangeMarginNs`` (20 us) after the
  first request, and all that can be queued ahead (a change of every other
  instance and a restart of all 16) adds up to about 11 us, so the first
  change never becomes operational.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
   * - Gate timing
     - every gate change on ``tx_gate_state_o`` within 2 cycles of its time
       less the egress latency
   * - Express start, idle link
     - 20 cycles from the edge at which the frame is at the head of its
       queue to its start word on ``xgmii_tx_o`` (see Selection)
   * - Express start, preemptable load
     - within the reference model's bound for the speed and addFragSize
   * - Throughput
     - back-to-back 64-byte frames at 10 Gb/s, no underrun in 100,000
   * - Stream gate and FRER decision
     - registered within 12 cycles of the R-tag's last byte (see Decision
       pipeline)

Receive path
------------

MAC merge receive
~~~~~~~~~~~~~~~~~

The receiver takes a word from ``xgmii_rx_i`` in every cycle where
``rx_ce_i`` is high. An mPacket starts with ``/S/`` in lane 0 and ends at the
first ``/T/``, in any lane. Words outside an mPacket are ignored. Express
frames and preemptable fragments share one pipeline, because only one mPacket
is on the wire at a time, and each process keeps its own reassembly state,
CRC and output stream.

Start of an mPacket
^^^^^^^^^^^^^^^^^^^

Counting ``/S/`` as byte 0, bytes 1 to 5 must be 0x55. Byte 6 is either 0x55,
and byte 7 is then the start code, or an SMD-C, and byte 7 is then the frag
count.

.. list-table::
   :header-rows: 1

   * - Bytes 6 and 7
     - mPacket
   * - 0x55, SFD 0xD5
     - express frame, or a preemptable frame sent while preemption is not
       active
   * - 0x55, SMD-S 0xE6, 0x4C, 0x7F, 0xB3
     - first fragment of frame number 0 to 3
   * - SMD-C 0x61, 0x52, 0x9E, 0x2A, frag count
     - continuation of frame number 0 to 3, frag count 0xE6, 0x4C, 0x7F,
       0xB3 for 0 to 3
   * - 0x55, SMD-V 0x07
     - verify
   * - 0x55, SMD-R 0x19
     - respond

A frag count byte outside the four codes is an assembly error. Any other
byte 6, or byte 7 after a 0x55, is an unknown start code. A control character
in the first eight bytes counts as a code error, or as a bad preamble when it
is ``/T/``.

Express frames and preemptable fragments
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The last four bytes before ``/T/`` are the mPacket's CRC, so the receiver
holds the data back by four bytes and only then knows which bytes belong to
the frame. The CRC is checked against the CRC of every byte of the frame so
far, with the previous fragments of a preemptable frame included and their
mCRCs left out.

* If the CRC equals the FCS, the mPacket completes its frame.
* If it equals the mCRC (the FCS XOR 0xFFFF0000 in zlib's integer form), the
  mPacket is a first fragment or continuation, and its length with the mCRC
  is a multiple of four, it is a non-final fragment and the frame stays open.
* Anything else is a bad CRC.

Every mPacket that carries frame data must be at least 64 bytes long with its
CRC, so a fragment or frame of fewer than 60 data bytes is short. A frame is
oversize when its data with the FCS grows past ``CFG.max_frame_bytes`` (1528
bytes, or 1524 data bytes, by default). It is discarded when the word after
the one that holds its first byte past this limit arrives, or at its ``/T/``
if that comes first.

A bad CRC cannot always be put down to the right field. An express frame, and
an mPacket whose length with the CRC is not a multiple of four, can only have
ended with an FCS, so we count those in ``FCS_ERROR``. Every other bad CRC of a
first fragment or continuation is counted in ``MCRC_ERROR``. Note that a final
fragment of aligned length whose FCS is corrupt is therefore counted as an
mCRC error, because its CRC matches neither value and the wire carries
nothing else that tells it from a non-final fragment.

Reassembly
^^^^^^^^^^

The preemptable process keeps one open frame with its frame number and the
frag count it expects next.

* An SMD-S opens a frame with its frame number and expects frag count 0. If
  a frame was already open, that frame is discarded and counted as an
  assembly error.
* An SMD-C continues the open frame only if its frame number matches and its
  frag count is the one expected. After each good non-final continuation the
  expected count goes up by one, modulo 4.
* An SMD-C that does not match discards the open frame and is itself
  dropped, with one assembly error. An SMD-C with no frame open is an orphan,
  is dropped and counts one assembly error.
* An mPacket that fails for any other reason discards the whole frame, and
  the frame is closed.

Verify mPackets, express frames and mPackets refused at their start never
touch the open frame, so fragments can arrive with any of them in between. A
frame left open by a lost final fragment stays open until the next SMD-S. A
continuation that still arrives after its frame was discarded counts as an
orphan, as the partner cannot know about the discard. For example, a corrupt
mCRC in the first of three fragments gives one ``MCRC_ERROR`` and then two
``ASSEMBLY_ERROR``.

A verify or respond mPacket is good when it holds exactly 60 zero bytes and
their mCRC. A good one pulses ``verify_req_o`` or ``verify_rsp_o`` for one
cycle. Other verify and respond mPackets are ignored and counted only for a
code error.

Counters
^^^^^^^^

Each event is a one-cycle pulse in ``evt_o``. A discarded frame or refused
mPacket counts once, for the first fault found. Faults are found word by
word. A word whose first control character is not ``/T/`` counts as a code
error whatever its other lanes hold, because its data bytes are dropped. A
code error therefore wins over oversize both in the word that holds the first
byte past the limit and in the word after it. For example, an express frame
with that byte in lane 0 and ``/E/`` in lane 1 of the same word counts as a
code error. At the end of an mPacket a short length goes before oversize, and
oversize before the CRC.

.. list-table::
   :header-rows: 1

   * - Event
     - Counted when
   * - ``rx_express``
     - an express frame ends with a good FCS
   * - ``rx_preempt``
     - a preemptable frame ends with a good FCS, whole or reassembled
   * - ``rx_fragment``
     - a continuation ends with a good mCRC or FCS
   * - ``assembly_ok``
     - a reassembled frame ends with a good FCS in a continuation
   * - ``assembly_error``
     - an SMD-S finds a frame open, or an SMD-C is an orphan or does not
       match (frame number, frag count or an unknown frag count byte)
   * - ``smd_error``
     - the start code is unknown
   * - ``fcs_error``
     - a bad CRC that can only be an FCS, as above
   * - ``mcrc_error``
     - any other bad CRC of a first fragment or continuation
   * - ``short_fragment``
     - a frame or fragment is shorter than 64 bytes with its CRC
   * - ``oversize``
     - a frame grows past ``CFG.max_frame_bytes``
   * - ``code_error``
     - a control character other than ``/T/`` inside an
       mPacket that was still being received
   * - ``bad_preamble``
     - a preamble byte is not 0x55, or ``/T/`` comes before the start code

A start word inside an mPacket ends that mPacket with a code error and
starts a new one, which is judged like any other. A start word with a control
character in lanes 1 to 3 therefore counts twice: once for the mPacket it
ended, and once for the new one it refused, as a bad preamble when the first
such character is ``/T/`` and as a code error otherwise. For example, an
express frame cut after 40 bytes by a start word with ``/E/`` in lane 2 gives
two ``code_error`` events, and the same start word on an idle link gives one.

Events of different kinds in one cycle are counted together, so their order
is free. Each counter steps by at most one per cycle. When two code errors
fall in one cycle, the second is counted in the next cycle that has no code
error of its own.

Output streams
^^^^^^^^^^^^^^

``words_o[MacExpress]`` and ``words_o[MacPreempt]`` carry frames without
their FCS and without the mCRCs between fragments. A reassembled frame is one
continuous word stream from ``first`` to ``last``, whatever came in between on
the wire. The data of a continuation starts in lane 0, so every word but the
last holds four bytes. Both streams together carry at most one word per
cycle.

A discarded frame that has already put words on ``words_o`` ends with one
more word with ``last`` and ``error`` set, whose data and ``bytes`` are not
part of the frame. The ingress buffer rewinds the frame on it. A discarded
frame with no words out yet leaves no trace on ``words_o``.

``taps_o[m]`` carries every data word of an express frame (``m`` 0) or of a
first fragment or continuation (``m`` 1) two cycles after the cycle in which
the word was on ``xgmii_rx_i`` with ``rx_ce_i`` high, ahead of the hold-back. The CRC bytes and the
bytes ahead of ``/T/`` are included, because the parser only reads the header,
which always lies inside the first 60 bytes. ``first`` marks the first data
word of an SFD or SMD-S mPacket. ``abort`` pulses when the frame then in
progress on the tap is discarded. It can come with or after that frame's last
tap word, and an abort that would fall after the next ``first`` is dropped, so
it never ends a newer frame.

Latency
^^^^^^^

The last word of a good frame is on ``words_o`` 6 cycles after the word with
``/T/`` is taken when ``/T/`` is in lane 0, and 7 cycles after it otherwise.
The FCS comes between the frame's last byte and ``/T/``, so from the word that
holds the last byte the latency is two word times and 6 cycles for a frame
whose length is a multiple of 4, and one word time and 7 cycles for any other
length. Word times are averages over the clock enable pattern.

.. list-table::
   :header-rows: 1

   * - Speed
     - Word time
     - Last byte to last word
   * - 10 Gb/s
     - 1.71 cycles
     - 8.7 to 9.4 cycles
   * - 2.5 Gb/s
     - 6.83 cycles
     - 13.8 to 19.7 cycles
   * - 1 Gb/s
     - 17.07 cycles
     - 24.1 to 40.1 cycles

Reset
^^^^^

While ``rst_ni`` is low every output is zero and every frame in progress is
forgotten, including an open reassembly. A word taken in the first cycle
after reset is decoded, so an mPacket can start there. A frame cut by reset
is lost without an event, and a frame of which words were already out ends
without ``last``, so the ingress buffer must be reset with the receiver.

Header parser
~~~~~~~~~~~~~

Each MAC context has a parser on the frame bytes that the MAC merge receive
taps off ahead of its CRC hold-back. It counts the words of a frame and reads
the destination address, a C-tag (TPID 0x8100, giving PCP and VID) and an
R-tag (EtherType 0xF1C1, 16 reserved bits and a 16-bit sequence number). The
R-tag is recognized after the source address, or after the C-tag when there
is one. Any other EtherType ends the header, so an S-tag or a second C-tag is
taken as payload.

The header is registered once, in the cycle after the tap word that
completes it.

.. list-table::
   :header-rows: 1

   * - Frame
     - Completing word (bytes)
     - Fields reported
   * - Untagged
     - 3 (12 to 15)
     - DA
   * - C-tag
     - 4 (16 to 19)
     - DA, PCP, VID
   * - R-tag
     - 4 (16 to 19)
     - DA, sequence number
   * - C-tag and R-tag
     - 5 (20 to 23)
     - DA, PCP, VID, sequence number

For a frame with an R-tag the header is valid three cycles after the word
holding the tag's last byte is taken at ``xgmii_rx_i`` (two decoder stages
and the parser). An untagged frame reports ``vlan_valid`` 0 with PCP and VID
0, and a frame without an R-tag reports ``rtag_valid`` 0 with sequence 0.

A frame whose tap ends or is aborted before the completing word gives no
header. An abort ends the frame in progress, and a word that comes with it
is ignored, unless that word is the first of a new frame. Because the tap
also carries the FCS bytes, a runt can still give a header. The ingress
buffer then drops the frame on its error flag.

Ingress buffer
~~~~~~~~~~~~~~

The ingress buffer is a single-port RAM of 1024 lines of 64 bits, written on
even cycles and read on odd cycles like the egress buffer. Lines 0 to 511
(4 KB) form the express FIFO and lines 512 to 1023 the preemptable FIFO, each
a ring fed by its own MAC. Every frame starts on a new line, two words to a
line, and a line also keeps the byte count and error flag of a last word.

Each MAC packs its words into lines and queues them in a staging FIFO of four
lines. The even write slot goes to the fuller staging FIFO, express on a tie.
Both MACs share one wire and every frame pays at least three wire words of
preamble and FCS, so together they never produce more than one line every two
cycles. The slot therefore keeps up at every speed, and the staging FIFOs only
absorb the skew between the two word streams.

A frame is admitted at its first word when its FIFO holds at most 319 lines
(512 less one maximum frame of 191 lines and two spare), counting lines still
in staging, and at most 30 frames that the reader has not yet taken. The
check uses the state of the cycle before, so verification should allow two
lines and one frame of tolerance at the limits. A refused frame is skipped
to its last word and counted in ``ING_DROP_EXPRESS`` or ``ING_DROP_PREEMPT``.
An admitted frame longer than the maximum frame of 1528 bytes (382 words) is
cut after its 382nd word with the error flag set and is counted the same way.

Each frame gets its metadata from the classifier's decision (see "Decision
pipeline" below): ``stream_valid``, ``stream``, ``prio``, ``seq_valid`` and
``seq``, and ``preemptable`` tells the MAC. The decision also says whether
the frame passes, whether it may cut through and its maximum SDU. A decision
always arrives after its frame's first word is in the buffer and before its
last word, for every frame of at least 64 bytes, so the buffer attaches it to
the frame open on that MAC. A decision that finds no frame open (the frame
was refused for room, or was a runt that ended first) is answered at once as
a bad end.

The buffer answers every decision with exactly one end, in order, two cycles
after the frame's last word. The end is good when the frame was admitted,
ended without error and is no longer than its maximum SDU (bytes without FCS,
0 for no limit), and says whether the frame was oversize. A frame is removed
when its decision discards it, when it is oversize, when it ends with an
error, or when it ends without a decision.

A frame whose last word carries the error flag, or that was cut at the
maximum frame, is removed by moving its FIFO's write pointer back to the
frame's first line. It never reaches the fabric, and the MAC merge receive
counts the cause. The one exception is an express frame that has already
started to the fabric. It is never removed, and its last word goes out with
the error flag.

An express frame can cut through when ``EXPRESS_CUT_THROUGH`` is set, its
decision has passed it with cut-through allowed and ``CUT_THRESHOLD`` of its
words are in the buffer. The reader must also be at a frame boundary with no
complete express frame waiting. Its words can then run dry at the fabric
while the wire catches up, and a frame that then turns out oversize or bad
ends at the fabric with the error flag. With the threshold at 8, a frame at
10 Gb/s starts to the fabric about 21 cycles after its first word arrives.

Preemptable frames are always stored and forwarded, because an express frame
can arrive in the middle of them. A preemptable frame's recovery check is
repeated at its end (see "FRER recovery decisions"), so every good
preemptable frame also waits for a verdict from the classifier, which comes
at most 7 cycles after its end. A frame whose verdict is a discard is skipped
by the reader. A stored frame starts to the fabric about 8 cycles after its
last word arrives, and a preemptable one a few cycles later for its verdict.

At every frame boundary the reader takes the oldest complete express frame,
otherwise an express frame that may cut through, otherwise the oldest
complete preemptable frame. Frames of one MAC leave in the order they
arrived, and a frame is never interrupted. If both MACs deliver a word in the
same cycle, both are taken.

A bad frame that also finds no room is counted in the drop counter as well
as for its error. When buffered traffic is released, a preemptable frame
already on offer to the fabric goes ahead of the express frames behind it,
because a word on offer stays unchanged until it is taken.

``ING_TO_FABRIC_EXPRESS`` and ``ING_TO_FABRIC_PREEMPT`` count frames whose
last word the fabric has taken, including a cut-through frame ended with the
error flag. A reset empties both FIFOs and holds ``fab_rx_req_o.valid`` low,
and a word offered in the first cycle after the reset ends is taken.

Stream identification, stream gates and FRER
--------------------------------------------

Every parsed header goes through one classifier pipeline that is shared by
the two MAC contexts. The header's destination address, C-tag and VID are
looked up in the stream identification CAM. A hit names a stream handle,
whose stream filter entry says whether a stream gate and a recovery function
apply. The gate is asked for its state at the frame's arrival, the recovery
function for a pass or discard, and the merged decision goes to the ingress
buffer, which keeps, drops or cuts the frame through. The frame's end comes
back from the buffer, so that the filter can apply the maximum SDU and the
recovery function can commit its update.

Decision pipeline
~~~~~~~~~~~~~~~~~

The table counts cycles from the header (H), which is valid three cycles
after the word with the R-tag's last byte is taken at ``xgmii_rx_i``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - H
     - Key to the CAM. When both MACs have a header in one cycle the express
       one goes first and the other follows a cycle later
   * - H+4
     - CAM result, the lowest matching entry
   * - H+5
     - Stream filter entry registered, gate lookup and recovery request issued
   * - H+7
     - Gate state and recovery answer merged. The recovery function keeps
       the counts of its answer only when the gate passed the frame
   * - H+8
     - Decision registered for the ingress buffer

The decision is therefore registered at most 12 cycles after the R-tag's last
byte is taken, at every speed. A frame without an R-tag is decided the same
number of cycles after its own header. Frame ends go to the recovery function
only in cycles without a request (see "Frame ends and verdicts"), so the
recovery answer is never delayed here.

A frame's arrival time is the PTP time in the cycle its first word appears on
the receive tap, two cycles after the word with its first byte is taken at
``xgmii_rx_i``. For a preemptable frame that is the first word of its first
fragment.

Two headers never fall in one cycle for frames received at the ports,
because each follows its completing word by three cycles and the wire
carries at most one word a cycle. The wait of a preemptable key behind an
express one is therefore seen only when headers are driven into the
classifier directly, as its unit testbench does.

Stream identification
~~~~~~~~~~~~~~~~~~~~~

The CAM holds 128 entries of a valid bit, a destination address, a VID and a
``VLAN_VALID`` bit in flops. An entry with ``VLAN_VALID`` 0 matches untagged
frames to its address. One with ``VLAN_VALID`` 1 matches frames with a C-tag
that carries its VID. The lowest matching entry gives the stream handle. A
search compares every entry in one stage and encodes the lowest match over the
next stages, four cycles in all.

An entry word changes at the end of the cycle in which its write completes,
which is the cycle before PREADY is asserted for the access. A key that enters the
CAM in that cycle or later sees the new word, and one that entered earlier
sees the whole old entry. To change an entry without a search seeing a mix of
old and new words, software clears ``VALID``, writes the address and sets
``VALID`` again.

Stream filters
~~~~~~~~~~~~~~

Each of the 128 handles has a stream filter entry: a maximum SDU, whether
oversize frames block the stream, whether the stream may cut through, a
stream gate and a recovery function, each with an enable. A frame is handled
as follows.

* No CAM hit: the frame passes with its PCP as priority, no stream handle, no
  size limit, and may cut through.
* The stream is blocked: the frame is discarded and counted in
  ``STREAM_SDU_DISCARD``.
* Its gate is enabled and was closed at the frame's arrival: the frame is
  discarded and counted in ``STREAM_NOT_PASSING``.
* Otherwise it is counted in ``STREAM_PASSING`` and, when its recovery
  function is enabled, passed or discarded by that function.

Every hit is counted in ``STREAM_MATCHING``. The priority handed to the
fabric is the gate's internal priority value when the gate is enabled and
gives one, and the PCP otherwise. A frame longer than a nonzero maximum SDU
(bytes without FCS) is discarded at its end and counted in
``STREAM_SDU_DISCARD``. With ``BLOCK_OVERSIZE`` set it also blocks the stream
and raises ``STREAM_BLOCKED``. The stream stays blocked until software clears
``BLOCKED``. This holds also for a frame that its gate or recovery function
discarded, because IEEE 802.1Q applies the maximum SDU ahead of the gate. A
frame of a stream that was already blocked at its decision counts in
``STREAM_SDU_DISCARD`` once, there, whatever its length.

A frame is judged on the ``MAX_SDU`` read at its decision, also when
``STREAM_FILTER`` changes before its end. Whether it blocks its stream
follows ``BLOCK_OVERSIZE`` as it stands at its end.

Stream gates
~~~~~~~~~~~~

There are 16 stream gate instances. Each has an admin and an operational list
of up to 16 entries of gate state, internal priority value and interval, with
a base time, cycle time and cycle time extension, like a gate control list of
IEEE 802.1Qbv. A gate with ``GATE_ENABLED`` 0 holds its admin state and
internal priority value.

The lists are held in one single-port RAM with three banks: the admin bank
that software writes, and two run banks that take turns as the operational
one. A ConfigChange copies the admin list into the spare run bank, checks it
on the way and captures the admin registers, so later writes to the admin
list or registers do not touch the pending change. A second ConfigChange
while one is pending replaces it (see Replacing a pending change), and the
replaced change leaves the spare bank before the new list is copied in.
Clearing ``GATE_ENABLED`` stops the list and withdraws a pending change, and
a request while it is clear is dropped.

An updater visits one instance a cycle, so each instance is visited every 16
cycles, and applies every change 19 to 72 ns ahead of its time. Each instance
keeps its current and previous state and the time the current one took
effect. A lookup answers the current state when the frame arrived at or after
that time, and the previous one otherwise. This is exact for every frame that
arrived at most 928 ns before its lookup.

ConfigChangeTime, the end of the old list (truncated, or extended by the
running list's ``SG_OPER_CYCLE_EXT``) and time-step restarts follow the gate
list engine's
rules (see "Config change", "End of the old list" and "Time steps"), through
the same calculator, which serves the gate list engine first. Unlike a main
list of the gate list engine, an empty list (``SG_ADMIN_LIST_LEN`` 0) is
taken, and from its CCT the instance answers its admin state and internal
priority value, as does any enabled instance with an empty list. A time
step holds the running instances while they restart one after
another (see Time-step restarts below).

The updater keeps the old list's next event while a change is pending, so a
replaced change leaves the old list exactly where it was. A replacement that
comes inside the old change's extension window therefore resumes the old
list at the cycle start that the extension skipped. That cycle start and the
entries after it whose times have passed are applied at once, one per round
of the updater, each with its own time as its change time. Lookups answered
before the replacement saw the extended state. For example, with
OperCycleTime 5 us, OperCycleTimeExtension 7 us, old cycle starts at 100,
105 and 110 us and a pending CCT of 112 us, the starts at 105 and 110 us
are skipped. A replacement written at 107 us applies the entries of the
cycle from 105 us that have begun by then, and the old list runs on its
grid again, with its start at 110 us, until the new change's CCT.

Every interval and the cycle time must be at least 1000 ns
(``SgMinIntervalNs``). That covers the longest delay from a frame's arrival
to its lookup (about 170 ns at 1 Gb/s) and one round of the updater, so two
changes never fall between the two, and a lookup picks the current or the
previous state exactly. An entry that the cycle end cuts short must keep at
least 1000 ns too. A config change that breaks either rule is refused and
counted in ``SG_CONFIG_CHANGE_ERROR``.

When ``CLOSED_INVALID_RX_ENABLE`` is set, a frame that finds the gate closed
also sets ``CLOSED_INVALID_RX``, and the gate then stays closed until
software clears that bit.

An ``SG_CTRL`` write takes effect in the first cycle of its APB access
phase, two cycles before PREADY, like any register write. A gate lookup
(H+5 in the decision pipeline) issued after that cycle sees every field of
the new value, and one issued in that cycle or earlier sees every field of
the old value. A frame is therefore never judged on the old admin state and
flagged under the new ``CLOSED_INVALID_RX_ENABLE``, or the reverse. Clearing
``GATE_ENABLED`` stops a running list for every later lookup. The one
exception is a frame that arrived before a list's first entry took effect
and is looked up after it. That frame gets the admin state that was in force
when the updater applied the entry, 19 to 72 ns ahead of CCT.

Time-step restarts
^^^^^^^^^^^^^^^^^^

A time step holds every instance that runs a list, has a change pending or
has a ConfigChange waiting, until its own restart is done. A held instance
keeps its state, and its lookups are judged against its last change time. A
pending change whose ConfigChangeTime the new time has passed is swapped in
at once. A restart that the calculator answers with an error stops the
instance's list (see Config change calculator).

The sequencer restarts the held instances one at a time, in order of their
number. One restart takes at most 110 + 6 × *L* cycles, where *L* is the
length of the list that it walks (the pending list when the step has passed
its CCT, and 0 when the instance runs no list). Instance *g* is therefore
released at most 12 cycles plus the sum of 110 + 6 × *L* over the held
instances numbered *g* or below, counted from the first cycle whose
``ptp_time_i`` shows the step. A frame that arrives after the step and is
looked up 35 cycles or more after its instance's release is judged on the
new time base.

The bound assumes that the calculator and the list RAM are free for the
sequencer. It grows by up to 88 cycles for each calculation of the gate list
engine that the calculator serves meanwhile, and the engine's own restart
after the same step is one of them while a gate list runs. It grows by one
cycle for each list RAM read of the updater or of software that falls in a
cycle in which a restart reads an entry. Held instances are not visited, so
only the instances already released read the RAM, once for each event they
apply. A config change or restart that the sequencer has under way when the
step comes finishes first, and the bound then counts from its end. For
example, with all 16 instances on lists of 16 entries and a gate list
running, instance 0 is released within 12 + 206 + 88 = 306 cycles and
instance 15 within 12 + 16 × 206 + 88 = 3,396 cycles (6.4 us), plus any such
RAM reads.

FRER recovery
~~~~~~~~~~~~~

Each of the 64 recovery functions runs the vector recovery algorithm of IEEE
802.1CB (clause 7.4.3.4) with 16-bit sequence numbers and a history of
``HISTORY_LENGTH`` bits, up to 32. Its state (RecovSeqNum, SequenceHistory,
TakeAny and RemainingTicks) is held in flops. A reset, a timeout and a write
to ``RCV_RESET`` all do SequenceRecoveryReset (clause 7.4.3.3), which sets
RecovSeqNum to 65535, clears the history and sets TakeAny.

Every operation goes through one two-stage pipeline. The read stage picks the
operation (a frame end first, then a decision, a software reset and a sweeper
visit) and reads the function's state, with one bypass from the compute
stage's write. The compute stage runs the algorithm and writes back. A
decision is answered two cycles after its request, or three when a frame end
enters in the same cycle, and never writes. The rules for ends and commits
are in "FRER recovery decisions" below.

Recovery sees only the frames that their stream filter and stream gate pass,
because IEEE 802.1Qci filtering comes before the sequence recovery function
of IEEE 802.1CB on reception. A frame of a blocked stream is never sent to
recovery. The recovery request goes out together with the gate lookup, before
the gate's answer is known, so the counts of a decision are held for a cycle
and dropped when the merge finds the gate closed. The state is written only
by the commit of a frame that ended good, so a frame that its gate discards,
or that ends bad or over its maximum SDU, never changes it.

Every frame that reaches recovery is counted once for its outcome. A frame
discarded at its decision is counted there, and a frame that passed its
decision is counted at its commit if it ends good. A frame without an R-tag
also counts in ``RCV_TAGLESS`` at its decision. The counters follow the
standard's names.

.. list-table::
   :header-rows: 1

   * - Counter
     - Frames counted
     - Counted at
   * - ``RCV_PASSED``
     - frames whose repeated check passes at their good end, tagless frames
       taken by ``TAKE_NO_SEQUENCE`` included
     - commit
   * - ``RCV_DISCARDED``
     - frames whose number lies in the window and has been seen
     - decision, or the commit of a frame that passed its decision
   * - ``RCV_ROGUE``
     - frames whose number lies outside the window
     - decision, or the commit of a frame that passed its decision
   * - ``RCV_OUT_OF_ORDER``
     - passed frames whose number is behind RecovSeqNum or more than one
       ahead of it
     - commit
   * - ``RCV_LOST``
     - every clear history bit that a pass shifts out of the window, as the
       standard's history shift does, so the empty bits left by TakeAny
       count as lost too
     - commit
   * - ``RCV_TAGLESS``
     - frames without an R-tag, which pass only with ``TAKE_NO_SEQUENCE``
       set
     - decision
   * - ``RCV_RESETS``
     - SequenceRecoveryReset by a timeout or by ``RCV_RESET``
     - sweeper visit or write

A frame that passed its decision counted nothing there, so a repeated check
that fails at its commit counts it once, in ``RCV_ROGUE`` or
``RCV_DISCARDED``. For a preemptable frame this is the verdict that discards
it. For example, a preemptable copy that passes its decision, is preempted by
the express copy of the same number and ends after it counts one
``RCV_PASSED`` (the express copy) and one ``RCV_DISCARDED`` (itself). A frame
that passed its decision and then ends bad is not counted by recovery.

Note that a frame discarded at its decision has been counted before its end
is known. If it then ends with a bad FCS or over its maximum SDU it stays
counted in ``RCV_DISCARDED``, ``RCV_ROGUE`` or ``RCV_TAGLESS``, although IEEE
802.1CB would not count it. The end from the ingress buffer does not tell a
frame discarded at its decision that was intact from one that was not.

The table gives the first cycle in which a register read sees a count. A
read starts in the first cycle of its APB access phase, when its table
request reaches the recovery unit. The figures hold when no other update of
the recovery counters is waiting and the frame's end enters recovery in the
cycle after the ingress buffer gives it.

.. list-table::
   :header-rows: 1

   * - Count
     - First read that sees it
   * - at the decision
     - 2 cycles after the decision is registered for the ingress buffer
   * - first count of a commit
     - 6 cycles after the frame's end from the ingress buffer
   * - second count of a commit
     - 7 cycles after the end
   * - third count of a commit
     - 10 cycles after the end

The counts of one commit reach the counter RAM lowest counter first, in the
order ``RCV_PASSED``, ``RCV_DISCARDED``, ``RCV_OUT_OF_ORDER``, ``RCV_ROGUE``
and ``RCV_LOST``. The RAM takes about one update every two cycles, so
updates already waiting and register accesses to the counters delay later
ones. A read that starts earlier than the table gives answers the count as it
stood before the event.

A sweeper visits every function once a millisecond (every 533,333 cycles).
Its millisecond count starts when the internal reset is released, and a round
starts in the cycle after each 533,333rd cycle. A round visits functions 0 to
63 in order, one in each cycle in which the read stage takes no frame end,
decision or software reset and the counter path has room, so on an idle port
function *f* is visited *f* + 1 cycles after its round starts. A decision
and a visit of the same function are therefore never in the read stage
together, and the visit in the cycle after a decision sees its result
through the bypass. A tagless frame taken by ``TAKE_NO_SEQUENCE`` is a
committed pass too, so it reloads the reset timer. A function with a nonzero ``RESET_MS`` and TakeAny clear resets at the
``RESET_MS``-th visit after its last committed pass and counts in
``RCV_RESETS``. History bits above ``HISTORY_LENGTH`` are kept, so software
must reset a function after changing its history length.

FRER sequence generation
~~~~~~~~~~~~~~~~~~~~~~~~

A fabric frame whose first word has ``seq_gen_valid`` set gets an R-tag
(EtherType 0xF1C1, two reserved bytes of zero and the 16-bit sequence number,
most significant byte first) after its source address, or after its C-tag
when bytes 12 and 13 are 0x8100. The sequence number is ``GenSeqNum`` of the
function ``seq_gen_idx``, which then advances modulo 2^16. The length
metadata grows by six when it is valid, so the guard band covers the tag. A
frame that ends before its insertion point passes unchanged and takes no
number.

Only frames of at least 17 bytes get a tag, because a C-tag is seen only
after the length metadata has gone out with the first word. The tag costs
the fabric one stall cycle, and one more when the frame's last word holds
three or four bytes. A frame takes its number in the cycle in which the
fabric word that holds the first byte after the tag is taken (bytes 12 to 15,
or 16 to 19 behind a C-tag). A ``SEQ_GEN`` write that takes effect in that
cycle leaves the function at 0 while the frame keeps the old number. For
example, with bytes 12 to 15 of an untagged frame taken in cycle *T*, a write
whose first access cycle is *T* − 1 leaves the frame its old number, and one
in *T* − 2 gives it 0. Frames without ``seq_gen_valid`` pass with one cycle
of latency and no stall.

Frame ends and verdicts
~~~~~~~~~~~~~~~~~~~~~~~

Each MAC keeps up to four decisions whose frames have not ended, and every
end from the ingress buffer pairs with the oldest. An oversize end is counted
and may block its stream (the block is set two cycles after the end and wins
over a clearing write in the same cycle). The end of a frame that passed a
recovery function goes to that function in a cycle without a recovery
request. A good preemptable end gets its verdict at most 7 cycles later: the
repeated recovery check for a frame with a recovery function, and a pass
otherwise. A write to ``STREAM_FILTER`` counts for every decision whose filter
read comes in the write's cycle or later.

FRER recovery decisions
~~~~~~~~~~~~~~~~~~~~~~~

Two stream handles can share one recovery function, one received on the
express MAC and one on the preemptable MAC. A preemptable frame can be
preempted after its decision and still fail its FCS, so its update must never
decide the fate of an express copy. We therefore use this rule:

* an express frame is decided on the committed state alone, and its update
  is committed when the frame ends good;
* a preemptable frame is decided early for the 12-cycle target, and the check
  is repeated on the committed state when the frame ends (preemptable frames
  are always stored, so this costs no latency at the fabric). It is passed and
  committed only if the repeated check still passes.

With this rule a corrupt preemptable copy never discards a good express copy,
and an older pending update never moves RecovSeqNum back over a newer
committed one. The recovery model (see the verification page) fixed how the
pipeline carries it out:

* No update is carried from the decision to the commit. When a passed frame
  ends good, its sequence number goes through the pipeline again and the
  result is written only if it still passes. For a preemptable frame this is
  the repeated check.
* A preemptable frame discarded at its early decision stays discarded.
* A bad end sends nothing into the pipeline. A frame that ends bad before its
  decision is back keeps its entry until the decision arrives, and the
  decision is then dropped.
* A frame's end enters the pipeline ahead of the decision of any frame that
  starts after it on the wire, on either MAC. An end and a decision in the
  same cycle would go end first, with the decision a cycle later, but at the
  port this does not happen, because the filter sends ends only in cycles
  without a request. Sweeper visits wait behind both.
* One bypass forwards the compute stage's write to the read stage when both
  hold the same function.
* The reset timer is reloaded when a pass is committed, not at the decision.

No pending update is kept for a later decision to see, because the model
shows that a pending update seen by an express decision can discard the only
good copy.
