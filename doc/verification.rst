Verification
============

The block is checked at three levels. Protocol models look for ordering and
deadlock faults before and beside the RTL. Unit testbenches cover the units
whose internals are hard to reach from the ports. The top-level testbench
drives the ports with bus-functional models and compares what comes out with
a transaction-level reference model written from the specification.

Protocol model of preemption
----------------------------

``dv/model/preemption.m`` is a Murphi model of the IEEE 802.3 clause 99 MAC
merge: the fragmenter, a link that can drop or corrupt an mPacket, the
reassembler, express frames between mPackets, abandonment of a suspended
frame, disabling preemption in mid-frame, and the verify handshake over a
reverse link. ``make model`` checks two variants, with a clean link and with
a lossy one.

.. list-table::
   :header-rows: 1

   * - Variant
     - States
     - Result
   * - Clean link
     - 11,208
     - no error, no deadlock
   * - Lossy link
     - 123,320
     - no error, no deadlock

The model is small: two preemptable frames of up to three cut units, two
express frames, a link two mPackets deep and one cut unit as the minimum
fragment. It leaves out the data bytes (a ghost frame id and block index
stand in for them and for the CRC), the gap between mPackets, the timers'
durations (a timer may expire at any step) and the frame-number and
fragment-count wrap, which needs more fragments than fit. It checks that
every delivered frame is whole, delivered once, in order and never an
abandoned one, that a clean link delivers every frame that was not abandoned,
that no SMD-S or SMD-C is sent before verification succeeds, that a clean
link never shows an orphan or out-of-sequence continuation, and that nothing
deadlocks.

Writing the model settled these points, which the specification follows:

* A preemptable frame sent with a normal SFD (preemption not active) takes
  the express path at the partner. A reassembly that an abandoned frame
  leaves open stays open until the next SMD-S, which discards it.
* A continuation that does not match the open frame's number and expected
  count, or that arrives with no frame open, only follows a loss. The
  receiver discards the open frame. When four lost SMD-S make a frame number
  repeat, the FCS over the whole frame is what refuses the join.
* The partner answers each SMD-V with one SMD-R. An SMD-R that arrives after
  verification has succeeded or failed is ignored.
* Verify mPackets are sent only while no preemptable frame is open.

The checker found no counterexample in the final model. Two deliberate faults
were planted by hand to see that it can fail: a continuation carrying the
wrong frame number (caught as an unexpected continuation on a clean link) and
a receiver that keeps an open frame across a new SMD-S (caught as a lost
frame).

Protocol model of FRER recovery
-------------------------------

``dv/model/frer.m`` is a cycle-by-cycle Murphi model of the recovery
pipeline for one vector recovery function shared by an express and a
preemptable stream handle. The function holds RecovSeqNum, the history bits,
TakeAny and the reset timer. Every access goes through one two-stage pipeline
that accepts one operation a cycle: a decision at the R-tag, a commit when a
passed frame ends good, or a sweeper tick. The read stage takes the function
state from the flops, or the value that the compute stage writes in the same
cycle (the bypass). The compute stage runs the vector recovery algorithm of
IEEE 802.1CB clause 7.4.3.4 with wrap and, for a commit or a tick, writes the
result back. Decisions never write. ``make model`` checks four sizes.

.. list-table::
   :header-rows: 1

   * - Variant
     - Sequence wrap
     - History length
     - States
     - Result
   * - ``history2``
     - 8
     - 2
     - 34,408
     - no error, no deadlock
   * - ``history3``
     - 8
     - 3
     - 83,560
     - no error, no deadlock
   * - ``history4``
     - 8
     - 4
     - 198,760
     - no error, no deadlock
   * - ``history4_mod16``
     - 16
     - 4
     - 1,183,424
     - no error, no deadlock

The largest variant takes about a minute on two threads. Every R-tag carries
a freely chosen sequence number, so duplicates, rogue frames and wrap all
occur. Each MAC has one frame on the wire at a time. A frame can end good or
bad at any cycle after its decision is back, and it can also end bad before
that. A preemptable frame starts and ends only while no express frame is on
the wire, but any number of express frames can arrive and end between its
decision and its end. Events reach the pipeline in wire order, one a cycle,
with any gap down to one cycle.

The model leaves out the other 63 functions and the function number compare
in the bypass, the counters, the latent error test, software access to the
recovery table, the merge stage and the ingress buffer (a frame that finds no
room simply ends bad). Sequence numbers wrap at 8 or 16 instead of 2^16, and
the reset timer runs out after two sweeper ticks, which may come at any
cycle.

A ghost copy of the history window is built from the frames delivered to the
fabric, that is, passed frames that ended good. The model checks that no
sequence number is delivered twice inside that window, and that a good frame
is only discarded when the delivered frames alone would discard it, so a copy
that can still fail cannot cause a discard. It also checks that RecovSeqNum
moves back only through a reset, that every decision result finds its frame
waiting for it, and that both MACs and the pipeline can always return to
idle. The sweeper can tick in every state, so no state is ever stuck, and this
last liveness property is what would find a hang.

Writing the model settled these points, which the recovery RTL must follow:

* The update is not carried from the decision to the commit. When a passed
  frame ends good, its sequence number goes through the pipeline again, the
  algorithm is rerun on the committed state, and the result is written only
  if it passes. For a preemptable frame this rerun is the repeated check. For
  an express frame the frame has already cut through and the outcome is not
  used. In the model the rerun of an express frame always passes.
* The end operation carries the sequence number, so the MAC's entry is free
  for its next frame at once. A bad end sends nothing into the pipeline.
* A preemptable frame discarded at its early decision stays discarded. Only
  an early pass is checked again.
* A frame that ends bad before its decision is back (one cut short after the
  R-tag) keeps its entry until the decision arrives, and the decision is then
  dropped. This costs no stall, because the next frame on that MAC cannot
  reach its own decision that soon.
* The end of a frame must enter the pipeline ahead of the decision of any
  frame that starts after it on the wire, on either MAC. When an end and a
  decision arrive in the same cycle, the end goes first and the decision
  waits one cycle, which the 12-cycle budget has room for. Sweeper ticks wait
  behind both.
* The bypass forwards the compute stage's write data into the read stage's
  register when both hold the same function. Only the compute stage writes,
  so no other forwarding is needed.
* The reset timer is reloaded when a pass is committed, not at the decision.
  An express frame still on the wire when the timer runs out finds TakeAny
  set at its commit and is taken as the first frame.

The checker found no counterexample in the final model. The faults in the
table were planted by hand to see that it can fail. Their traces are short
and start from reset. ``unit-frer_rcv`` replays the two-MAC orderings they
are built from, with two copies of one number in every order of decisions
and ends. The last one, a frame that ends bad before its decision is back,
has no directed case and is left to the random runt frames of
``unit-ing_cls``.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Report
     - Trace
   * - Update written at the decision
     - good copy discarded on account of a copy not delivered
     - Preemptable copy of 0 passes and is written. Express copy of 0 is
       decided in the next cycle, sees it and is discarded, then ends good.
       If the preemptable copy now fails its FCS, 0 is lost.
   * - Express decision sees the pending preemptable update
     - good copy discarded on account of a copy not delivered
     - The same trace as above, with the update held as pending.
   * - Preemptable frame passed at its end without the repeated check
     - sequence number passed twice inside the history window
     - Preemptable 0 passes early, express 0 passes and ends good, then the
       preemptable frame ends good and is passed as well.
   * - Bypass removed
     - sequence number passed twice inside the history window
     - As above, but with the repeated check in place. The preemptable end
       enters one cycle behind the express commit and reads the state
       without it.
   * - Bypass removed, duplicate check off
     - RecovSeqNum moved back
     - After reset, preemptable 0 and express 1 pass early. The express
       commit writes 1, and the preemptable end in the next cycle reads
       TakeAny still set and writes 0.
   * - Preemptable end accepted while an express frame is on the wire
     - sequence number passed twice inside the history window
     - Preemptable 0 and express 0 pass early. The preemptable frame ends
       good and passes, then the express frame ends good.
   * - Dropped decision that does not free its entry
     - liveness property violated
     - A preemptable frame ends bad before its decision is back, and its
       MAC never starts another frame.

Testbenches
-----------

Every unit with hard-to-reach internals has its own testbench under
``dv/unit``: the queue manager, selection, the MAC merge transmit (with a
second testbench for a verify timer that expires as a preemptable start
arrives), the gate list walker with the whole engine for restarts, the
scheduler, the config change calculator, the registers (with the receive
pages in a testbench of their own), and on the receive side the MAC merge
receive, the parser, the ingress buffer, the classifier, the stream CAM, the
stream gates, FRER recovery and the counter RAM, with FRER generation on the
transmit side. Each checks its unit against a model in the testbench written
from the specification, on the seeds listed in ``dv/unit/NAME/seeds`` (one
to seven, three for most). ``make test`` runs them under the simulator and
``make test-verilator`` under Verilator.

The top-level testbench in ``dv/tb`` drives the ports with a fabric model
(metadata, gaps, stalls, error flags), a PCS model (clock enable patterns for
1, 2.5 and 10 Gb/s), a time base that advances 1.876 ns a clock and can step,
and an APB master. A wire monitor decodes every mPacket, checks each FCS and
mCRC with its own CRC, reassembles fragments as a link partner would, and
checks every word against ``tx_gate_state_o`` (the time step tests take over
that check, as described under Gate schedule across time steps). Test frames
come from a frame library built with scapy. After each test the monitor's
capture is checked again outside the simulator: zlib recomputes every FCS and
mCRC and tshark dissects the delivered frames, R-tags included. The expected
gate states, fits and bounds come from the reference model ``omp_ref_pkg``,
and the received frames' fate from ``omp_rx_ref_pkg`` and ``omp_cls_ref_pkg``,
all written from the specification without reading the RTL.

The test lists are ``dv/tests/list_*.txt``. A test that fails and cannot be
fixed at once stays in its list with a ``KNOWN`` mark and a reason, and the
README lists it.

Proofs
------

``make formal`` runs every SymbiYosys task under ``dv/formal`` and then the
planted bugs of ``dv/formal/planted_bugs.tsv``, as many tasks at a time as
make's ``-j`` gives or else as the machine has cores. Each setup sets its own
limit with the ``timeout`` option (1,500 s for the transmit setups, 900 s for
reassembly and 300 s for FRER). The limit counts the CPU time of the task and
every process it starts, not wall time, because a loaded machine should make
the run slower but not make it fail. SymbiYosys itself would count
``timeout`` in wall time, and the runner therefore hands it the setup without
that option and checks the task's CPU time itself every 5 s. A task past its
limit is stopped as a time-out, and so is a task that still runs after five
times its limit in wall time. The longest task (``tx_gate:bmc``) takes about
490 s of CPU time, a third of its limit. The run prints one line per task
with its status, its depth (``bmc`` and the depth, ``unbounded``, or the
deepest step a cover reached), and its wall and CPU time. It fails unless
every proof and every cover passes and every planted bug makes its proof
fail, so an undecided proof, a time-out, an error, a missing setup or task,
and a planted bug that passes or no longer applies all fail it. ``make ci``
runs ``make formal`` with its planted bugs.

There is one setup per property, each with a proof task and a cover task.
The proofs run at small sizes, which are set through ``omp_cfg_t`` and the
harnesses and never by a change to the design. Two fields of ``omp_cfg_t``
hold the sizes of preemption.

.. list-table::
   :header-rows: 1

   * - Field
     - Product value
     - Use
   * - ``min_frame_bytes``
     - 60
     - Length a frame is padded to. With its CRC it is the shortest mPacket
       the receiver takes, and the least data left behind a cut.
   * - ``frag_step_bytes``
     - 64
     - Step of the minimum fragment, which carries ``frag_step_bytes`` × (1 +
       addFragSize) − 4 data bytes

The express wait allowance grows byte for byte with both, so it is 160 + 64
× addFragSize bytes at the product sizes and 52 + 8 × addFragSize bytes with
both at 8. A bounded proof runs at least through the step at which its own
cover task first reaches the start of a violating scenario, and for the
express wait through the first step at which the wait that follows could
overrun.

.. list-table::
   :header-rows: 1

   * - Task
     - What it shows
     - Size
     - Mode and depth
     - Cover
     - Result
     - Time
   * - ``reassembly:bmc``
     - Every preemptable frame delivered good is one source frame whole,
       delivered once and in order (``omp_mm_rx``)
     - Fragments of 4 data bytes, ``min_frame_bytes`` 4, one to three
       fragments a frame, lossy link
     - bmc, 33
     - step 32
     - pass
     - 172 s
   * - ``reassembly:cover``
     - The second multi-fragment frame delivered whole with an express frame
       between its fragments
     - As above, clean link
     - cover, 36
     - reached at step 32
     - pass
     - 81 s
   * - ``tx_gate:bmc``
     - No frame byte leaves while the gate of its class is closed (selection
       and the MAC merge)
     - Two classes, frames of 4 to 64 bytes, ``min_frame_bytes`` and
       ``frag_step_bytes`` 8, 10 Gb/s at the link's word rate
     - bmc, 33
     - step 32
     - pass
     - 700 s
   * - ``tx_gate:cover``
     - A gate closes on a ready frame that would still be sending at the
       close, and on a preemptable frame cut for an express frame and still
       suspended
     - As above, with one pinned gate run of 52 ns and 12-byte frames
     - cover, 36
     - reached at steps 7 and 32
     - pass
     - 31 s
   * - ``tx_gate:verify``
     - The same property on the pinned verify race
     - One class, 60 bytes, product sizes, pinned schedule
     - bmc, 95
     - none
     - pass
     - 14 s
   * - ``tx_wait:bmc``
     - An express start reaches the wire within the express wait allowance
     - Two classes, gate list off, frames of 4 to 200 bytes,
       ``min_frame_bytes`` and ``frag_step_bytes`` 8, clock enable held high
     - bmc, 38
     - step 10, so an overrun at step 31 (addFragSize 0) to 37 (3)
     - pass
     - 552 s
   * - ``tx_wait:cover``
     - An express start given while the preemptable MAC holds a frame, and an
       express frame started while a fragment is on the wire
     - As above
     - cover, 24
     - reached at steps 10 and 18
     - pass
     - 17 s
   * - ``frer:prove`` and ``frer:cover``
     - Recovery never passes a sequence number twice inside its history
       window (``omp_frer_rcv``)
     - See the FRER setup
     - k-induction, unbounded
     - step 10
     - pass
     - 13 s and 22 s

The reassembly setup drives ``omp_mm_rx`` from a free source of mPackets.
Every data word carries its frame's id, its word index and the frame length,
so the checker at the preemptable output can tell a whole frame from a joined
one. The link may drop an mPacket, flip one bit of it or put ``/E/`` in it,
and the source may abandon a frame or send an express frame between two
fragments. The CRC step is replaced in source and receiver alike by a
rotate-and-XOR step that still catches every single flipped bit. With
fragments of 4 data bytes an mPacket takes six cycles, so the second
multi-fragment frame with an express frame inside it comes out whole at step
32, and the bmc task runs through that step. The cover task runs on a link
that loses nothing, which can only make the first reach later. A cover run
on the lossy link also reached it first at step 32.

The transmit setups run selection and the MAC merge in ``omp_tx_formal``,
with the queue manager and the gate list engine replaced by constrained
inputs, and only 10 Gb/s. For the gate property the clock enable keeps the
exact word rate of the link (469 words every 800 cycles), because a faster
wire would hide a guard band that is too short. The frame data, the CRC and
the abandon timer are free inputs. The cover reaches two scenarios in which a
frame would still be sending at a gate close. At step 7 a gate closes on a
ready frame whose wire time is longer than the run it had left, which
selection holds back. At step 32 a preemptable frame that was cut at its
first legal boundary for an express frame is still suspended when its gate
closes, and the bmc task runs through that step. The second scenario cannot
come much sooner, because a preemptable frame starts only when the whole
frame and the 28 bytes of guard slack fit before the close. Pinned runs of
46 to 64 ns opening in cycles 0 to 3 reached it at step 32 or later.

The express wait is counted in clock enables, so its setup holds the enable
high. Its allowance is 20 enables at addFragSize 0 and 26 at addFragSize 3
with the small sizes. The cover reaches an express start given while the
preemptable MAC holds a frame at step 10. The wait that follows can overrun
its allowance no sooner than step 31 at addFragSize 0 and step 37 at
addFragSize 3, and the bmc task runs through step 37.

The FRER setup runs sequence recovery (``omp_frer_rcv`` with its vector and
count units) with two recovery functions, a history length of 4, a
millisecond of six cycles, free traffic on both MACs, free function resets
and timeouts, free stream gate answers (``rsp_count_i``) and sequence
numbers near the wrap (0 to 7 and 65,528 to 65,535). The counter RAM is
replaced by one with free handshakes and no storage. It checks that no
function delivers a sequence number twice within the window of the highest
number it has delivered (``omp_frer_deliver_check``). The proof is
k-induction at depth 12 and holds without a bound. The harness states the
invariants that the induction needs as assertions, and they are proved with
the property: the checker's window of each function equals the recovery
state of the cycle before, an express frame that has passed its decision
still passes on the stored state until it ends, the stored configuration
keeps the values the harness writes, and the request queue's pointers agree
with its fill level. At depth 6 the induction does not close, at depth 8 it
does. The cover task reaches a second copy of a delivered number asking for its
decision after a wrap, and after a timeout, both first at step 10. The same
property runs as concurrent SVA in ``unit-frer_rcv`` and, bound into every
recovery instance, in every top-level test.

The planted bug P4 removes the compute stage's forwarding of the write it
made in the cycle before for the same function. The proof then fails in its base case at step 9, where a second copy
ends right behind the first on the other MAC and is delivered again.

Planted bugs
~~~~~~~~~~~~

``dv/formal/planted_bugs.tsv`` lists one deliberate test bug per property.
``make formal`` applies each to a copy of the RTL in its build folder, never
to the product, and requires the named proof to fail.

.. list-table::
   :header-rows: 1

   * - Bug
     - Proof
     - Change
     - Result
   * - P1
     - ``reassembly:bmc``
     - A new SMD-S no longer restarts the output frame in ``omp_mm_rx``, so
       the words of the next frame continue the lost one
     - fails at step 17 (``preempt_first_opens_a``), 10 s
   * - P2
     - ``tx_gate:bmc``
     - Selection starts a frame alone without its guard band
       (``fits_alone`` tied high in ``omp_tx_sel``)
     - fails at step 11 (``gate_closed_a``), 15 s
   * - P3
     - ``tx_wait:bmc``
     - A waiting express frame no longer cuts the preemptable fragment
       (``express_wait`` tied low in ``omp_mm_tx``)
     - fails at step 34 (``express_wait_a``), 241 s
   * - P4
     - ``frer:prove``
     - The compute stage's forwarding of its own write of the cycle before
       removed in ``omp_frer_rcv``
     - fails at step 9 (``no_repeat_in_window_a``), 11 s

The run of the table took 12.1 minutes of wall time and 27.6 core-minutes
(user and system time of all tasks) on the 8-core machine, with three tasks
at a time while other jobs kept the load average between 20 and 36. The two
transmit bmc tasks take most of it (700 s and 552 s) and set the wall time.
The planted bugs take about 4 minutes of task time, mostly P3, which fails
only at step 34.

The same properties run as concurrent SVA in simulation. The top-level
testbench binds ``omp_tx_props`` into ``omp_tsn_port`` for the gate and
express wait properties. There the gate property has one exception, set by its
``CheckSteps`` parameter. It watches ``ptp_time_i``, and a frame that is on
the wire at a sample that does not follow the one before by 1 or 2 ns, or
whose start word comes within 125 cycles of such a sample, is left to the
testbench. The interface chapter lets some of these frames meet their closed
gate, and 125 cycles covers the latest such start word at 1 Gb/s (4 + 120
cycles). The assertion stays on in every test, and a test that does not judge
gates itself still has the wire monitor fail every word taken with its gate
closed. The proof harnesses tie ``ptp_time_i`` to 0 and build the property
without the exception. The reassembly property is part of the assertions at
the end of ``omp_mm_rx``, in the form the receiver can check by itself: a
frame ends good only when the CRC of the words it delivered matches the FCS it
accepted, a continuation is joined only to the open frame of its number and
count, and every output frame begins with a first word. It runs in every
top-level test and in ``unit-mm_rx``. ``unit-mm_tx`` binds ``omp_tx_props``
with the express wait alone, because its testbench plays selection and closes
a gate under a frame on purpose to check the overrun event. ``unit-tx_sel``
has no MAC merge and no wire, so neither transmit property applies there, and
selection's own assertions run instead.

Coverage
--------

``make coverage`` runs every top-level test and every unit seed under
Verilator and merges their counters. Each testbench is built once with line,
branch and user coverage, and every test runs from that build with its own
plusargs and seed, so the run is also the Verilator half of the suite: a test
that fails there fails the target. ``make test-verilator`` runs the same
builds and judges the tests only.

Three figures are checked, over the design files of ``rtl/`` (the macro
models in ``rtl/macros`` and everything under ``dv/`` are left out):

* line coverage of at least 90%;
* branch coverage of at least 90%, where every arm of an ``if``, ``case`` and
  ``?:`` counts;
* a hit on every cover point of ``dv/tb/omp_cover.sv``.

The target prints both figures, the ten least covered files and the hits of
every cover point, and fails when a figure is short, a cover point has no
hit, or a run fails. The per-file table is ``build/cov/summary.txt`` and the
lines and arms never reached are listed in ``build/cov/unreached.txt``.
Exclusions stand in ``dv/coverage/exclusions.tsv``, one line each with the
file, the lines, the kind and the reason. An exclusion that matches no point
fails the target, so the table cannot go stale.

The cover points are covergroups bound into ``tb_top``. Each group samples
only on its own event, with the values passed to ``sample()``, because
Verilator ignores ``iff`` in a cross. Verilator 5.052 also returns 0 from
``get_coverage()``, so the script counts the bins in the coverage data.

.. list-table::
   :header-rows: 1

   * - Group
     - Sampled at
     - Bins
   * - ``cg_speed_kind``
     - start of every transmitted mPacket
     - each speed with express, preemptable with SFD, first fragment,
       continuation, verify and respond
   * - ``cg_preempt_cut``
     - every preemption cut
     - addFragSize 0 to 3, each at the first legal boundary, at a later one
       and at the last legal byte (60 bytes left)
   * - ``cg_rx_error``
     - every receive error event
     - FCS, mCRC, SMD, short, oversize, code, preamble, and the assembly
       errors by cause (repeated SMD-S, orphan, frame number, frag count,
       unknown frag count byte)
   * - ``cg_gcl_depth``, ``cg_gcl_repeat``, ``cg_gcl_pass``
     - every entry the walker fetches, and every fast-forward
     - main and sub-list entries, restarts landing in either, repeat 1,
       2 to 254 and 255, the next pass, the last pass and the last pass at
       the end of the list
   * - ``cg_cc_base``, ``cg_cc_switch``, ``cg_restart_pending``
     - config change steps of the gate list engine
     - base in the future and in the past, the walker's switch with no list
       running, at CCT, at an extension-covered cycle start at the head or
       in the queue, and a time step with a change pending that starts the
       new list at once or restarts the old one
   * - ``cg_time_step``
     - every PTP sample that is not 1 or 2 ns after the previous one
     - forward and backward, below the threshold and above it
   * - ``cg_recovery``
     - every operation of the recovery pipeline
     - TakeAny, in order, ahead with a gap, late and not seen, duplicate,
       rogue, tagless pass and discard, commit and refused commit, timeout
       reset, software reset, and a pass across the sequence wrap while the
       reset timer runs
   * - ``cg_gate_lookup``, ``cg_gate_change``
     - every stream gate lookup, and every change of an instance's state
     - admin, current or previous state, each open and closed; opened,
       closed, IPV changed, IPV to and from none
   * - ``cg_cam``
     - every CAM result
     - hit and miss for an express or preemptable header alone, an express
       header that wins the arbiter and a preemptable header held behind it
   * - ``cg_busy_table``
     - every cycle of a table access
     - a gate list access refused, held by a pending change, behind a
       walker read, during the check and during the copy-back; a stream
       gate list access behind the updater; a counter read behind a
       counter write-back in the filters and in recovery

Verilator builds
~~~~~~~~~~~~~~~~

The top-level testbench keeps its tasks and functions as calls
(``-fno-inline-funcs``). Inlined, the tests became one coroutine of about
600,000 lines, which took most of the Verilator run in the gate optimizer
and then a 45 MB C++ file to compile, over an hour in all. The unit
testbenches inline as usual, because two of them write into the design from
a task, which Verilator cannot do from a call. The C++ is split into files of
about 20,000 statements and compiled in parallel, with as many jobs as the
machine has cores, at ``-O1`` for the top-level testbench and without
optimization for the unit testbenches, whose runs are short and whose
inlined builds took up to 17 CPU minutes at ``-O1`` (``unit-tx_sel``, 2.4 at
``-O0``). Flops and memories start at zero
(``+verilator+rand+reset+0``). The build keeps ``--x-initial unique``, so
``--random-init`` of the script starts them at random values instead, seeded
by the test's seed.

A run that fails under Verilator alone is listed with its cause in
``dv/coverage/known_verilator.tsv`` (a top-level test's name, or ``unit
NAME seed N``). It still runs and is reported, but does not fail the target.
The file is empty: every top-level test and unit seed passes under both
simulators.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the deliberate one-line faults drawn by
``draw_mutants.py``, half in control logic, with the test that must catch
each. ``make mutants-ci`` applies each to a copy of the RTL and runs that test.
M65 to M75 are not drawn. They are one-line faults of the verify and respond
process, each with the test of Verify and respond that catches it. M76 to
M78 are not drawn either. They take the gate list scheduler's wire back to
leaving on a prediction (M76, M77) and its prefetch back to eight entries
(M78), each with the time-step test that catches it.
A survivor needs a new test, a waiver with its reason in ``waivers.tsv``, or
an equivalence proof (``make mutants-equiv``, from the reset state). A
decided proof writes a row in ``proofs.tsv`` with hashes of its job, the
mutated file and the original files it reads, and ``make mutants-ci`` counts
a survivor as proved only while that row matches the current files. Mutant M05 left the table because its line is gone.
Rows follow their lines when edits move them. M16's line was rewrapped when
selection took its sizes from the configuration struct, and the row now
names the rewrapped line with the same fault.

Gate schedule across time steps
-------------------------------

Every sample of ``ptp_time_i`` that does not follow the one before by 1 or
2 ns starts a catch-up in the gate list scheduler, as the specification's
Time steps section gives. Steps above ``STEP_THRESHOLD`` restart the list and
have their own tests (``gcl_time_step_*``). The tests here cover steps below
it, and restarts as far as the scheduler sees them.

The scheduler's unit testbench starts every seed with directed cases:

* Backward steps of 200, 550 and 900 ns land 0 to 7 cycles before an entry of
  a list of 3000-ns entries, at egress latencies of 0, 400 and 2047 ns. The
  entry must change the wire at its time on the new time base or up to two
  cycles later, and the wire must show no other state before it.
* Restarts after steps of −0.3 and −1.25 ms flush the queue 4 cycles after
  the step and hand over the entry in force 100 cycles later. No state of the
  old queue may reach the wire. In a third restart the successor of the entry
  in force is due as well, and the entry in force must not be shown.
* Forward steps from 60 ns before a cycle start to 70 ns before entry
  *k* + 1 of eight 100-ns entries must show entry *k* by cycle 2, for *k* = 1
  to 7, at egress latency 0 and one other.

Every seed ends with three step epochs, one at each speed. The time base
jumps forward by a few nanoseconds, by up to 1 us, to just past the next
queued event, or by 1 to 12 us, and now and then a second step follows 2 to
9 cycles after the first. A step never passes an event that the walker has
not yet handed to the queue. The model lets the wire leave out any entry
whose successor is due, and never shows a state before the second cycle
after the first cycle whose time reaches it. It expects the state in force on
the wire by cycle 2 when it and its successor were among the 33 slots at the
step, and by
cycle *n* + 10 when it lay *n* entries past them, and it checks the open times
against their bounds from the second cycle after the step. The log gives the
latest cycle seen in either case. A seed fails if no step passed an event or
no open time was checked in the 12 cycles after a step.

The top-level tests are in ``dv/tests/list_gcl.txt``:

* ``gcl_step_pass_*`` runs a list of two 3000-ns entries and steps the time
  216 to 990 ns forward from 50 to 350 ns before an entry, at 10 and 1 Gb/s
  and with an egress latency. The passed entry's gates must reach
  ``tx_gate_state_o`` within two cycles of the first cycle that shows the new
  time, with no other gate change around the step.
* ``gcl_step_fit_10g`` opens class 4 for 3000 ns and then closes every gate
  for 1000 ns. A step of 990 ns leaves 110 ns of the open time, too little
  for a 200-byte frame, and the frame's last word is taken from 5 cycles
  before to 13 cycles after the step.
* ``gcl_step_random_*`` steps random lists 30 to 996 ns forward under
  traffic in every class, below the default threshold.
* ``gcl_step_replay_*`` raises the threshold to 10 us and steps 1.5 to 9 us,
  so that one step passes several entries.
* ``gcl_step_ladder_*`` runs eight 100-ns entries (gates 0x01 to 0x80) and
  0xFF for the rest of a 6000-ns cycle, and steps forward from 60 ns before
  a cycle start to 70 ns before entry *k* + 1, for *k* = 1 to 7, at egress
  latencies of 0, 900 and 2000 ns. Entry *k* must reach
  ``tx_gate_state_o`` by cycle 2. ``gcl_step_ladder_restart_10g`` makes the
  entry in force at a restart superseded by its due successor, which must be
  shown in its place. ``gcl_step_ladder_deep_*`` runs 28 entries of 32 ns
  and 0xFF for the rest of a 6000-ns cycle, at the reset threshold, and
  steps from 12 ns before entry *j* to 20 ns into 0xFF, so that a step
  passes 1 to 28 entries. 0xFF must stand from cycle 2, no passed entry may
  show, and every open time reads 0 from cycle 2 until 0xFF stands.
  ``gcl_step_ladder_far_10g`` and ``gcl_step_ladder_wide_10g`` raise the
  threshold and step past entries that the walker had not queued (6.2 to
  18.6 us, and 25.6 to 37.1 us over five entries of 3 to 6 us). Both are
  known failures (the README's known issues).
* ``gcl_step_back_*`` runs two 3000-ns entries and steps back by 200 to
  900 ns, or by 0.3 to 1.25 ms above the threshold, 2 to 8 cycles before an
  entry, at 10, 2.5 and 1 Gb/s and egress latencies up to 2000 ns. The entry
  must change ``tx_gate_state_o`` at its time on the new time base or up to
  two cycles later, and never before. ``gcl_step_back_lead1_*`` does the same
  one cycle before the entry. ``gcl_step_back_lead0_*`` puts the step's
  first new sample in the very cycle in which the entry would show on the
  old time base, sweeps steps of 500 to 900 ns (and 0.3 and 1.25 ms above
  the threshold) at leads 0 and 1, and keeps frames of classes 4 to 7 of 60
  to 200 bytes waiting while their gates are closed. No frame of a closed
  class may be presented after the step unless its start word came by
  cycle 4 + *W*, and every frame that is not excused must fit its open time
  on the new time base.

A step can rightly let a frame run into its gate's close, so the last three
tests set ``gate_judged_by_test``. The wire monitor then logs, for each
mPacket that the PCS took partly with its gate low, the class, the cycle of
its start word and the number of such words from the start word on, counted
the way ``TX_OVERRUN`` counts them, instead of failing. The test judges every
frame by the rule of the interface chapter's XGMII transmit section. We count
the first cycle that shows the new time as cycle 0 and take *W* as 28 byte
times in whole cycles (12, 48 or 120 cycles at 10, 2.5 and 1 Gb/s). A frame
may meet its closed gate when it was on the wire at the step, or when its
start word came before cycle 5 + *W*, its gate was open in one of the four
cycles before the step and its last word was taken at least three edges
before cycle 2, so that its head was ready for a decision on the old time
base. Every other frame must have no word logged and must fit the open time
left at its start on the new time base, from the reference model, with
6 ns of tolerance. After each part ``TX_OVERRUN`` of every class must
equal the words the monitor logged for that class. The bound gate property
stays on through these tests and leaves frames near a step to them, as
described under Proofs.

Verify and respond
------------------

The verify and respond process of the MAC merge has top-level tests of its
own. ``tx_verify_fail`` and ``tx_verify_fail_2ms`` let verification fail at a
``VERIFY_TIME`` of 1 and 2 ms, and check the spacing of the verify mPackets
and the time of the failed status to within 1% of ``VERIFY_TIME``. The 2 ms
run is needed because a millisecond count that runs down instead of up gives
the right time at 1 ms. ``rx_verify_disable`` reads the disabled status,
expects no verify mPacket but an answer to the partner's SMD-V while
``VERIFY_DISABLE`` is set, and expects each clear of ``VERIFY_DISABLE`` to
start verification anew. ``rx_respond_owed`` receives four SMD-V while a long
frame is on the wire and expects three SMD-R after it, then clears
``PREEMPT_ENABLE`` with an SMD-R owed and expects none to go out, then or
after the next enable. ``rx_verify_answer_owed`` answers the first verify
mPacket after its timer has run out, while the second waits behind a long
frame, and expects success with no second verify mPacket.
``tx_verify_time_write`` lowers ``VERIFY_TIME`` from 3 to 1 ms during the
second millisecond of a wait and expects the next verify mPackets 2 and 1 ms
apart. The unit testbench of the MAC merge transmit bounds the verify spacing
to within four cycles and the failed status to within one, so it also catches
a millisecond one clock long. No test looks for a verify mPacket that starts
in the cycle after a write that ends verification (see the README's known
issues).

Queues and receive start words
------------------------------

The queue tests are in ``dv/tests/list_tx.txt``. The first two groups run
at 10 and 1 Gb/s.

* ``tx_sdu_need_*`` sets ``Q_MAX_SDU`` to 2041 to 2047 bytes, a need of 256
  lines, and sends frames back to back without a stated length or with
  stated lengths of 2041 to 2047 mixed in, in one class or in several. The
  edge tests run a phase at 2040 first. Every frame must leave whole and
  once, or be counted in ``DROP_ROOM``. A dropped frame also fails when a
  generous count of the lines then in use left room for it. That count keeps
  every frame that left on its lines until 32 cycles after its end on the
  wire, and the frame before it on its whole need until 12 cycles after its
  last word.
* ``tx_sdu_zero_*`` sets ``Q_MAX_SDU`` of one class to 0. ``room`` must be
  high while the queue is empty, and frames of up to 1524 bytes, with and
  without a stated length, must all pass. Frames without a length are then
  sent back to back and judged as in the need tests with a limit of 1524.
* ``tx_disable_queued_s1`` to ``_s4`` run 160 trials a seed at 10 Gb/s with
  preemption active. Six frames of random classes are queued, and ``ENABLE``
  is cleared 0 to 150 cycles after the fabric goes idle. Frames that left
  must be whole, no preemptable frame may be left open at the partner, and
  the rest must be dropped without a count. After ``ENABLE`` rises again
  every frame must pass, and at the end the transmit counters must match the
  frames seen, with no abandon and no drop in any class. The assertions of
  the queue manager and selection that every start meets a running queue and
  an offered head run throughout.

* ``tx_tag_sdu_*`` (10, 2.5 and 1 Gb/s) sends tagged frames with a stated
  ``len`` of 2042 to 2047, whose length with the R-tag is over every
  ``Q_MAX_SDU``, between frames that fit, into an express cut-through class
  with ``Q_MAX_SDU`` 2047 and ``CT_THRESHOLD`` of 0, 4 or 8 words, often with
  the queue full. Every such frame must count in ``DROP_SDU``.
* ``tx_ct_first_*`` sends sixteen 1312-byte cut-through express frames
  whose first words come with gaps of up to 8 cycles (20 at 1 Gb/s), one of
  them the pattern of a trace at 2.5 Gb/s, with ``CT_THRESHOLD`` of 1 to 4
  words at 2.5 and 1 Gb/s and 2 at 10 Gb/s. No assertion may fire, and every
  frame must leave whole without ``UNDERRUN`` or ``CT_ERROR``.

``unit-eq_mgr`` holds a class with ``Q_MAX_SDU`` of 2041 to 2047 while frames
without a length fill it, then does the same with stated lengths of 2041 to
2047, and checks that every admitted frame leaves intact. It also runs random
traffic with every ``Q_MAX_SDU`` at 0, expecting the drops of a 1524-byte
limit, and checks that no head is offered in the first cycle of stopped
queues. ``unit-tx_sel`` withdraws a head in the cycle after the decision,
for an express and a preemptable class, and its model cancels a start whose
head has gone.

``rx_start_fault_*`` (express frames or preemptable fragments, at 10 and
1 Gb/s) sends start words with ``/T/``, ``/E/`` or 0x9C in lane 1, 2 or 3,
first on an idle line and then cutting an express frame, a first fragment
or a continuation after 8, 12 or 40 bytes. The receive model counts the cut
mPacket as a code error and the refused start word as a bad preamble for
``/T/`` and a code error otherwise, and the rest of a cut frame as orphans.
The counters are compared with the model after every case, with good
traffic in between. ``unit-mm_rx`` sends the same start words into express
frames, first fragments, continuations, orphans and verify mPackets, in the
preamble and after 8, 12 and 40 bytes, at every speed. It also sends them
right after an end with ``/T/`` in each lane, with no gap, both on the
speed's clock enable and on one held high. Its reference receiver takes a
start word at byte 4 as the start of a new mPacket.

Receive classifier and FRER tests
---------------------------------

The classifier's tests are written from the specification with their own
reference model (``omp_cls_ref_pkg``): the CAM match rule, the stream filter
and gate merge, the stream gate state at a frame's arrival time, vector
recovery with TakeAny, the reset timeout and tagless frames, and R-tag
insertion on transmit. The cases that were planned before these units were
built are covered as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - Two stream handles share a recovery function, one on each MAC, and a
       preemptable copy fails its FCS after an express copy passed
     - ``unit-frer_rcv`` (every order of decisions and ends on the two
       MACs), ``cls_frer_recovery_10g``, ``cls_frer_recovery_2g5``
   * - The planted-fault traces of the recovery model
     - ``unit-frer_rcv`` replays the two-MAC orderings, and the unbounded
       proof ``frer:prove`` fails at step 9 with the bypass removed (P4)
   * - A frame that starts to arrive while its stream gate is open and is
       looked up after the gate closes, and the reverse
     - ``unit-stream_gate`` (lookups within 4 ns of a change),
       ``cls_gates_10g``, ``cls_gates_1g``, ``cls_gate_edge_10g``,
       ``cls_gate_edge_1g``
   * - A stream gate list with an interval, or an interval cut at the cycle
       end, below the minimum
     - ``unit-stream_gate`` (refused changes), ``cls_gates_*``
   * - A sequence wrap during a reset timeout
     - ``unit-frer_rcv``, ``cls_frer_timeout``
   * - Frames 65533 to 65535, a reset by the sweeper, then 0, 1, 65535 and 2
       on both MACs, the preemptable copy of 1 decided in the cycle of the
       sweeper's visit of its function
     - ``frer_wrap_sweep_10g``, ``frer_wrap_sweep_1g``
   * - Recovery counters of streams whose gate is closed for part of the
       run, with duplicates, rogue numbers and tagless frames on both MACs,
       and preemptable copies refused at their commit
     - ``unit-ing_cls``, ``unit-frer_rcv``, ``frer_gate_counters_10g``,
       ``frer_gate_counters_1g`` (every stream and recovery counter,
       RecovSeqNum and the history compared exactly)
   * - A stream gate ConfigChange that replaces a pending one while a second
       instance's change is pending, a replacement with an earlier CCT, one
       inside the old change's extension window, a refused one, and one
       written while the first request is still in the calculator
     - ``unit-stream_gate``, ``frer_sg_replace_10g``, ``frer_sg_replace_1g``
   * - A time step that the calculator cannot take (2 x 10^10 s) with lists
       running and changes pending, and a further step while the restarts
       run
     - ``unit-stream_gate``
   * - An ``SG_CTRL`` write while frames of its gate are looked up
     - ``cls_sg_ctrl_edge_10g``, ``cls_sg_ctrl_edge_1g`` (lookups one cycle
       before, in the cycle of and one cycle after each kind of write, on
       both MACs)
   * - A time step with every stream gate instance on a list, each instance
       checked from its own bound
     - ``unit-stream_gate``, ``cls_gates_10g``, ``cls_gates_1g``,
       ``sg_restart_refused_10g``, ``sg_restart_refused_1g``
   * - A CAM write while frames of that stream are searched
     - ``unit-stream_cam`` (every search in flight checked against the
       ordering rule), ``cls_cam_rewrite_10g``, ``cls_cam_rewrite_2g5``,
       ``cls_cam_edge_10g``, ``cls_cam_edge_1g`` (keys one cycle before, in
       the cycle of and one cycle after a write of an address word and of
       the ``VALID`` word, on both MACs)
   * - Oversize frames with and without blocking
     - ``unit-ing_cls``, ``cls_max_sdu_10g``, ``cls_max_sdu_1g``
   * - Back-to-back 64-byte frames at 10 Gb/s in both directions with every
       feature on
     - ``cls_b2b_10g`` (2,000 frames), ``cls_b2b_100k`` (100,000 frames,
       outside CI in ``dv/tests/long_cls.txt``)

The classifier model predicts one outcome for every frame. A frame's
arrival is the PTP time two cycles after the cycle in which its first data
word is on ``xgmii_rx_i`` with ``rx_ce_i`` high, and its key enters the CAM
three cycles after the word that completes its header. The CAM sees a word
write from the cycle in which the write completes. The gate edge tests plan
each frame's slot from the link partner's clock enable and then set the
list's change times from the PTP time of the arrival cycle, so that the
arrival falls one cycle before, in the cycle of or one cycle after a change.
Every classifier and FRER test prints how many frames it left unchecked, and
the count is 0 in each. The CAM word write is taken as the cycle before
PREADY of its register write. ``frer_wrap_sweep_*`` works out the sweeper's
visit from its count after reset, and because the specification fixes that
phase only to within a cycle, it places one decision at the computed visit
and one a cycle earlier and reads from ``RCV_DISCARDED`` which went first.
Only ``cls_latency_*`` still reads the decision through a probe, because a
passed frame's decision is not visible at a port.

The model takes an ``SG_CTRL`` write from the cycle two before its PREADY and
a frame's gate lookup from five cycles after its key, and judges the lookup on
every field of the value in force then. ``cls_sg_ctrl_edge_*`` places lookups
one cycle before, in the cycle of and one cycle after writes that open or
close the admin state, change or drop the IPV, set ``GATE_ENABLED``, set or
clear ``CLOSED_INVALID_RX_ENABLE`` together with the state, and clear
``GATE_ENABLED`` under a running list, on both MACs. A frame sent well after
each write and a read of ``SG_STATUS`` show whether a lookup set
``CLOSED_INVALID_RX``. After a time step, ``cls_gates_*`` and
``sg_restart_refused_*`` send each checked instance a frame that is looked up
in the first cycle that the specification's bound allows, and the state
before the step differs from the state after it, so a longer hold changes the
frame's fate. ``cls_gates_*`` does this for instances 2 and 15 with all 16
instances walking their whole lists. The unit testbench checks every release
against the bound, adding the answers of the calculator's other port and the
list RAM reads that meet a restart's read.

Every register of the map is read after reset, written with patterns and
read back, and every undecoded word of the 64 KB space is checked for
PSLVERR (``regs_reset_values``, ``regs_read_write``). ``regs_first_cycle``
makes an access to a page and to every window in the first cycle after each
reset, and ``regs_random_traffic`` mixes register accesses with traffic in
both directions.

Whole-port test
---------------

``sys_all_10g`` (and ``sys_all_1g``, in ``dv/tests/list_sys.txt``) runs the
port with every feature on and frames in both directions at once. The
transmit side runs a gate list whose main list calls a sub-list four times
and holds and releases the preemptable classes, with preemption enabled,
verification on and answered by the link partner model, classes 0 to 3
preemptable and 4 to 7 express, and an R-tag inserted on about a third of
the frames from four sequence generation functions. Class 7 is open in every
entry, so its frames show the express wait alone. The receive side carries
express and fragmented preemptable frames (express frames placed between the
fragments), two copies of one sequence on two VLANs through a stream gate
running a four-entry list and one recovery function, a stream with a maximum
SDU behind the same gate, a stream with a maximum SDU that blocks, and frames
of no stream. The partner also sends one SMD-V in the middle of the traffic.

The checks are those of the gate list, preemption, receive and classifier
tests, on the same reference models: every word against
``tx_gate_state_o`` and every FCS and mCRC in the wire monitor, every gate
change against the schedule (at most 2 cycles late), every transmitted
frame's start against its gate and guard band on its length with the R-tag,
the express wait of class 7 frames that found no other express, verify or
respond mPacket ahead of them against the reference bound, the transmit
counters, ``SEQ_GEN`` and the capture check. On receive, every frame's
delivery or discard and its metadata, the stream and recovery counters,
``BLOCKED`` and its interrupt, and the MAC merge and ingress buffer counters
are compared exactly with the models. The test fails if no frame was cut, no
frame got an R-tag, no class 7 frame could be measured, or the model shows
no gate discard, maximum SDU discard, block, duplicate discard or
reassembled frame.

The test reads nothing inside the design, so it runs unchanged without
``OMP_CLS_PROBE`` and the RTL binds. The CAM is written before any frame
arrives, and the model takes each word from the cycle of its APB answer,
which is exact when no key is searched near the write.

The table gives the runs of seed 601 and 602 with the simulator. The
gate-level runs leave out ``OMP_CLS_PROBE``, the RTL binds and the cover
points, so the testbench draws other random traffic from the same seed than
the RTL run with the full file list does. The RTL run with the gate-level
file list gives the same frames, counters and times as the netlist.

.. list-table::
   :header-rows: 1

   * - Test
     - Frames
     - Simulated time
     - Wall time, RTL
     - Wall time, netlist
   * - ``sys_all_10g``
     - 120 transmitted (12 to 15 cut), about 210 received of which about
       145 reach the fabric
     - 80 to 83 us
     - 10 to 20 s
     - 72 to 90 s
   * - ``sys_all_1g``
     - 60 transmitted, about 90 received
     - 335 us
     - 15 to 19 s
     - 271 s

Gate level, equivalence and layout
----------------------------------

``make gls`` simulates the synthesized netlist with the kit's cell models and
no timing. The top-level testbench runs unchanged except that its probes
into the RTL hierarchy (the decision probe, the bound properties and the
cover points) are left out of the file list, and it runs ``sys_all_10g``,
which needs none of them. The capture is checked outside the simulator as in
the suite.

``make reset-x`` starts the netlist with every flop and every RAM output
unknown, holds reset for 16 cycles with idle neighbours and checks at every
cycle for 2,000 cycles after the release that ``pready``, ``pslverr``, the
fabric ``ready`` and ``valid``, the XGMII transmit control lanes,
``tx_gate_state_o`` and ``irq_o`` are known. It then lists every flop that is
still unknown. Most of these have no reset and hold data (FIFO and list
storage, pipeline registers).

``make equiv`` proves the routed netlist equal to the RTL in two links. The
synthesized netlist that layout read is proved against the RTL from a reset
held for two cycles, with the RAM macros compared at their pins and the
stages of the synthesis run as hints. Where the reference reports unknown
values in the RTL, they are taken as don't-cares and the result says so. The
routed netlist is then proved against that netlist register by register,
since the router keeps every register under its name. Only a decided answer
passes. ``make equiv-units`` synthesizes each unit
instantiated in ``omp_tsn_port`` on its own and proves each netlist, which
leaves out the port's wiring and is not the netlist that goes to layout.

``make pnr`` synthesizes the port and lays it out whole, then reads the
layout back at the slow (WC) and fast (BC) corners. It fails unless every
signal net is routed, the router reports no violation, every port but the
clock has both a minimum and a maximum delay, and setup and hold slack are
not negative at either corner. The port is laid out at its full size, not at
reduced sizes or unit by unit, because a run completes in under an hour on
four threads. The RAM macros stand in columns along the bottom and top
edges of the core, and the pins are on the left and right edges. The first
two runs below were made on the RTL before the receive-side and timing
changes of release 1.0, the third on its final RTL, the fourth after the
stream gate changes and the fifth with the guard band ahead of the first gate
list. The sixth to eighth are on the RTL of release 1.0's last sign-off, with
the time bus given its share of the cycle. In the sixth the router padded ``ptp_time_i`` for hold
against an earliest change of 5% past its 20% setup share, and in the
seventh it did the same to ``fab_rx_rsp_i`` on its way to the ingress
buffer's output register. The eighth takes every input's earliest change at
15%, because the neighbours launch behind clock trees like the port's own
(376 ps at the slow corner). The ninth is on the current RTL, in which the
gate list scheduler's wire waits for a sample of its own and its prefetch
holds 33 entries, with the hold repair stopping at a slack just under 0, and
its netlists are the ones that the sign-off checks.

.. list-table::
   :header-rows: 1

   * - Run
     - Unrouted nets
     - Router violations
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - First (62 min on a loaded machine)
     - 0
     - 15
     - +236.4 ps
     - +45.4 ps
     - +839.4 ps
     - +17.0 ps
   * - Second, pins on the side edges and a second detailed route (52 min)
     - 0
     - 4
     - +222.2 ps
     - +45.5 ps
     - +845.5 ps
     - +16.5 ps
   * - Third, an M5 obstruction along each register file's pin edge
     - 0
     - 0
     - +273.1 ps
     - +47.7 ps
     - +855.7 ps
     - +16.0 ps
   * - Fourth, after the stream gate changes (29 min on four threads,
       loaded machine)
     - 0
     - 0
     - +209.1 ps
     - +44.3 ps
     - +837.5 ps
     - +16.9 ps
   * - Fifth, the current RTL (36 min on two threads after 2 min of
       synthesis, loaded machine)
     - 0
     - 0
     - +202.5 ps
     - +43.0 ps
     - +830.9 ps
     - +18.3 ps
   * - Sixth, the current RTL, inputs held for 5%
     - 0
     - 0
     - -93.0 ps
     - +48.5 ps
     - +219.5 ps
     - +19.9 ps
   * - Seventh, ``ptp_time_i`` held for 15%
     - 0
     - 0
     - -29.3 ps
     - +48.7 ps
     - +292.7 ps
     - +20.4 ps
   * - Eighth, every input held for 15% (13 min on four threads with synthesis)
     - 0
     - 0
     - +11.9 ps
     - +49.2 ps
     - +269.0 ps
     - +20.1 ps
   * - Ninth, the current RTL (14 min of layout on four threads, loaded
       machine)
     - 0
     - 0
     - +18.6 ps
     - +23.5 ps
     - +284.7 ps
     - +16.1 ps

On the netlists of the ninth run, ``make equiv`` proved both links (152 s
and 7.0 GB for the synthesized netlist against the RTL, 12 s and 1.6 GB for
the routed netlist against it), ``make gls`` passed ``sys_all_10g`` in
37 s and ``make reset-x`` found every listed output known in each of
the 2,000 cycles, with 455 of the 39,779 flops with a reset still unknown,
the groups that the README lists. The worst setup path of the ninth run at
the slow corner runs from the encoder's output register to ``xgmii_tx_o``.
