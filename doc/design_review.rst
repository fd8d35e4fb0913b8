Design review
=============

The architecture was reviewed before design work started, and a second
reading of it added six more cases. A later reading of the landed transmit,
gate list and receive paths added the last rows, together with faults that
the new tests found on the way. Each row gives the failing case, its
severity, what the design does about it and the test or run that covers it.
Tests named ``unit-*`` are unit testbenches, the others are top-level tests
in ``dv/tests``. Both run under ``make test``, except ``cls_b2b_100k``, which
runs outside CI. A ``make`` target in a row names its own run.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The guard band read a 16-event preview, too short for a 512-entry list
       in a 31.25 us cycle at 10 Gb/s or a 64-entry list at 1 Gb/s
     - serious
     - Event queue of 1024 events and per-class open-run FIFOs, open time
       exact while the queue covers the horizon
     - ``gcl_guard_512_10g``, ``gcl_guard_64_1g``, ``unit-gcl_sched``
   * - A walker loop with a normalizing add made events of a sub-list
       repeat late
     - serious
     - Walker in 32-bit cycle offsets, one event every two cycles, minimum
       interval enforced at config change
     - ``gcl_walker_rate_10g``, ``gcl_walker_rate_1g``, ``unit-gcl_walker``
   * - Hold applied early by a second pointer was lost at a cut and applied
       twice
     - serious
     - Hold and release at their entry's time, advances read-only
     - ``gcl_hold_express_1g``, ``gcl_hold_express_10g``,
       ``gcl_hold_cct_10g``, ``gcl_hold_cct_1g``
   * - Config change as a one-time edit: base far ahead froze the gates, an
       extension dropped applied entries, a CCT too close to apply, a frame
       started under the old list ran past the new close
     - serious
     - Pending change as walker state, margin of 20 us, open times capped at
       request plus margin while CCT is computed
     - ``gcl_cc_future_10g``, ``gcl_cc_past_1g``, ``gcl_cc_far_10g``,
       ``gcl_cc_extend_*``, ``gcl_cc_truncate_10g``, ``gcl_guard_cct_10g``,
       ``gcl_guard_cct_1g``
   * - Time steps froze the gates for a cycle, and stream gates ignored them
     - serious
     - One threshold both ways, restart through the calculator with a
       fast-forward
     - ``gcl_time_step_10g``, ``gcl_step_*``, ``unit-gcl_walker``
       (restarts), ``unit-cfg_change`` (restart rule), ``unit-stream_gate``
       (backward and forward steps), ``cls_gates_10g``, ``cls_gates_1g``
       (backward step with stream gates running)
   * - The parser after the CRC hold-back missed the 12-cycle decision at
       1 Gb/s
     - serious
     - Parser taps the words ahead of the hold-back, header valid three
       cycles after the R-tag's last byte
     - ``unit-mm_rx`` (tap timing), ``unit-ing_parse``, ``cls_latency_10g``,
       ``cls_latency_2g5``, ``cls_latency_1g`` (11 cycles at every speed)
   * - FRER committed at the R-tag, so a bad first copy shadowed a good one
     - serious
     - Pending update committed only on a good end
     - ``make model`` (FRER recovery model), ``unit-frer_rcv`` (bad first
       copy, then a good second copy), ``cls_frer_recovery_*``
   * - A suspended preemptable frame stayed suspended for ever after a config
       change or a disable
     - serious
     - Abandonment on each listed condition, counted, next frame with a new
       SMD-S
     - ``tx_abandon_config``, ``tx_abandon_disable``, ``tx_abandon_speed``,
       ``unit-tx_sel``
   * - The express wait budget left out frames too short to cut
     - serious
     - Bound is the longer of the uncuttable frame and the rest of a minimum
       fragment, plus gap and alignment
     - ``tx_preempt_cut_*`` measure the wait against the reference model's
       bound, the express wait property ``omp_tx_props`` bound into every
       top-level test and ``unit-mm_tx``, and its proof ``tx_wait``
       (``make formal``, bounded)
   * - SMD-S sent while preemption was not active
     - minor
     - Whole frames with a normal SFD while inactive
     - ``tx_preempt_inactive_10g``
   * - A cut-through guard band used the length without the R-tag
     - minor
     - Sequence generation adds six to the length
     - ``unit-frer_gen`` (length checked on every tagged frame),
       ``cls_frer_gen_10g``, ``cls_frer_gen_1g``
   * - 0.8 and 3.2 ns per byte rounded away frames that fit
     - minor
     - Exact integer comparisons per speed
     - ``gcl_fit_byte_10g``, ``gcl_fit_byte_2g5``, ``gcl_fit_byte_1g``,
       ``unit-tx_sel``
   * - A second ConfigChange during the copy-back mixed two lists
     - minor
     - The request waits until the copy ends
     - ``unit-gcl_walker``, ``gcl_cc_busy_10g``
   * - With sequence generation, 64-byte frames overflowed the queue
     - minor
     - The throughput target counts the R-tag in the 64 bytes
     - ``tx_throughput_10g``, ``cls_b2b_10g`` (2,000 frames with R-tags in
       both directions), ``cls_b2b_100k`` (100,000 frames, outside CI)
   * - Arrays too large for their macros
     - minor
     - List RAM two macros wide, one descriptor per 8 lines, recovery state
       in flops
     - ``make elab`` and ``make synth`` (the design builds on the macros),
       ``unit-eq_mgr`` (repartitioning)
   * - Stream gate intervals shorter than an updater round
     - minor
     - Minimum interval of 1000 ns enforced at config change, including a
       piece cut at the cycle end
     - ``unit-stream_gate`` (refused changes), ``cls_gates_10g``,
       ``cls_gates_1g`` (refused interval)
   * - A preemptable frame cut at its gate close kept every other
       preemptable class silent for its window
     - serious
     - A new preemptable frame starts only when it fits whole, the budget
       serves only frames already delayed
     - ``gcl_review_window_1g``, ``unit-tx_sel``
   * - A dense list at 1 Gb/s kept the open time of an always-open class
       below a maximum frame for ever
     - serious
     - 1024 events with a 32 ns minimum interval reach past the horizon
     - ``gcl_always_open_1g``
   * - A long express burst abandoned a preemptable remainder that could
       still resume
     - serious
     - The abandonment timer runs only while the remainder's own gate keeps
       it from resuming
     - ``gcl_review_burst_1g``, ``unit-tx_sel``
   * - A pending recovery update from a corrupt preemptable copy discarded
       the only good express copy, or moved RecovSeqNum back
     - serious
     - Express decisions on committed state, preemptable frames checked
       again at their end (specification, receive side rules)
     - ``make model`` (FRER recovery model, the planted faults reproduce the
       case), ``unit-frer_rcv`` (two copies on the two MACs in every order of
       decisions and ends), SymbiYosys proof ``frer`` (unbounded, by
       k-induction),
       ``cls_frer_recovery_*``
   * - A backward time step to before OperBaseTime stopped transmission
       until that time came back
     - serious
     - Restart with a later base uses the cycle grid on the far side
     - ``gcl_step_base_10g``, ``gcl_step_base_1g``, ``unit-gcl_walker``,
       ``unit-cfg_change`` (base 1000.0 s, reference 998.5 s)
   * - A stream gate judged a frame by a state that began after the frame
       arrived
     - serious
     - Previous state kept for the lookup, minimum interval covers the
       arrival-to-lookup delay (specification, receive side rules)
     - ``unit-stream_gate`` (lookups within 4 ns of a change, arrivals up to
       a few hundred ns in the past), ``cls_gates_10g``, ``cls_gates_1g``
   * - An event seemed to reach the wire before its time less the egress
       latency (walker seed 5, and seed 1 under Verilator)
     - serious until explained
     - The RTL applied the change on time. The scheduler's check skipped the
       cycles after a backward step by a registered history that did not
       yet hold a step arriving in the cycle being checked. The check now
       skips that cycle as well
     - ``gcl_step_wire_10g``, ``gcl_step_wire_1g`` (18 backward steps swept
       across a gate change, failing on the old check), ``unit-gcl_walker``
       and ``unit-gcl_sched`` on their listed seeds (6 and 7)
   * - ``tx_reset`` failed under Verilator when its reset landed after a
       short frame had ended
     - minor
     - The reset now lands on a chosen word of a long frame, for each MAC
       and for a suspended preemptable frame. The fabric model kept offering
       an aborted frame's word after a reset, and now drops it
     - ``tx_reset``, ``tx_reset_express``, ``make test-verilator``
   * - The sequence generator took no fabric word in the first cycle after
       reset, against the rule for every port
     - minor
     - Ready follows the queue side from the first cycle
     - ``tx_reset``, ``unit-frer_gen``
   * - A pending config change could not be withdrawn, and admin writes were
       dropped without an error
     - serious
     - An admin bank write withdraws the change until the walker switches
       lists. A write that cannot be taken answers PSLVERR
     - ``gcl_cc_withdraw_10g``, ``gcl_cc_withdraw_ext_10g``,
       ``gcl_cc_withdraw_first_10g``, ``gcl_cc_copy_write_10g``
   * - The idle-link start was measured from the last fabric word against a
       limit of 25 derived from the result
     - minor
     - The specification defines the cycle a frame reaches the head of its
       queue. The test measures from it with a limit of 20 and reports the
       wait for the PCS separately
     - ``tx_single_10g``, ``tx_single_2g5``, ``tx_single_1g``
   * - A forward time step across a pending stream gate change restarted the
       new list on the old list's cycle grid
     - serious
     - The restart takes its parameters after the instance has gone idle, so
       a change that landed first restarts on its own grid
     - ``unit-stream_gate`` seed 6
   * - A stream gate restart with a change pending could run an old cycle
       that the extension skips
     - serious
     - With a change pending the restart asks for the cycle start at or
       before CCT less the extension, and holds the extended cycle's last
       state until CCT
     - ``unit-stream_gate`` seed 15
   * - The classifier model left every frame within 300 ns of a stream gate
       change unchecked, so a wrong choice between the previous and the
       current gate state would pass
     - serious
     - The model takes the arrival time from the cycle the specification
       names and predicts one outcome for every frame, with no guard window.
       Every classifier test prints its unchecked frames, and the count is 0
     - ``cls_gate_edge_10g``, ``cls_gate_edge_1g`` (arrival one cycle
       before, at and after a close, an open, an IPV change, the change at
       CCT and a cycle start skipped by an extension, on both MACs)
   * - The model accepted either result for a key within 6 cycles of a CAM
       word write
     - moderate
     - The specification fixes the write's cycle (the cycle before PREADY),
       and the model predicts the one result. The wait of a preemptable key
       behind an express one cannot occur at the ports, which the
       specification now says, and stays covered by the unit testbench
     - ``cls_cam_edge_10g``, ``cls_cam_edge_1g``, ``unit-ing_cls``
   * - A frame that its stream gate discarded was still counted by its
       recovery function in ``RCV_ROGUE``, ``RCV_DISCARDED`` or
       ``RCV_TAGLESS``, because the recovery request goes out beside the
       gate lookup. IEEE 802.1CB counts only frames that reach the sequence
       recovery function, which comes after the stream filter and gate
     - moderate
     - The counts of a decision are held a cycle in the counter path and
       kept only when the merge stage finds that the gate passed the frame.
       The decision still takes 11 cycles at every speed. The state was
       already written only at the commit of a good end
     - ``unit-ing_cls``, ``unit-frer_rcv``, ``frer_gate_counters_10g``,
       ``frer_gate_counters_1g``
   * - A frame that recovery discards at its decision and that then ends with
       a bad FCS or over its maximum SDU stays counted in ``RCV_DISCARDED``,
       ``RCV_ROGUE`` or ``RCV_TAGLESS``
     - minor
     - None yet. The end from the ingress buffer does not tell an intact
       frame that its decision discarded from a corrupt one. The
       specification states the deviation and the README lists it
     - none
   * - An oversize frame that its gate or its recovery function discarded is
       also counted in ``STREAM_SDU_DISCARD`` at its end, where IEEE 802.1Qci
       applies the maximum SDU before the gate
     - minor
     - None yet. The specification states the end-time count as it is and
       the README lists it
     - none
   * - A second stream gate ConfigChange while one was pending waited for
       the first change's CCT and let that list run, where the gate list
       engine replaces the pending change
     - moderate
     - The sequencer drops the pending change before it copies the new list
       into the spare bank, and the updater keeps the old list's next event
       beside the change's first entry, so a dropped change leaves the old
       list where it was, also inside the extension window. The
       specification states one rule for both units
     - ``unit-stream_gate``, ``frer_sg_replace_10g``, ``frer_sg_replace_1g``
   * - The register block read the table answer with a 3-bit index over six
       windows, so indices 6 and 7 read past the array
     - minor (not reachable, only a window hit enters the table state)
     - The answer is decoded per window, an index past the last one answers
       with an error, and an assertion holds the index inside the windows
     - ``unit-regs``, and the assertion ``table_index_in_range_a`` in every
       test that reaches a window
   * - A sequence wrap was tested while the reset timer ran, but not across a
       reset by the sweeper with a frame in the same cycle as its visit
     - moderate
     - Test only. The specification now gives the cycle of each function's
       visit, and the decision in the cycle of a visit goes first
     - ``frer_wrap_sweep_10g``, ``frer_wrap_sweep_1g``
   * - A stream gate restart that the calculator answers with an error left
       the instance with a stale next event or none, so its state froze or
       ran through old events, and nothing was counted
     - moderate
     - The restart stops the list, the instance shows its admin state and
       IPV, and one error is counted and signalled. A pending change whose
       CCT is ahead stays pending. One rule for both units in the
       specification
     - ``unit-stream_gate`` (a step of 2 x 10^10 s forward, and back while
       restarts run)
   * - A time step beyond the calculator's 2^64 ns while a gate list runs:
       the walker stopped but the control still reported a list running,
       the gates froze at their last state and no error was raised. With a
       pending change whose CCT the step had passed, the control stayed in
       its reached state for good, so ``CONFIG_PENDING`` stayed set, admin
       writes were refused and the gates froze until reset. A list started
       after such a stop also inherited the stopped list's hold
     - serious (a hang until reset in the passed-CCT case)
     - The control stops the list on the error answer of a restart that no
       further step has overtaken: running clears, the config error is
       counted and raised, the gates show the admin states without hold. A
       pending change whose CCT is ahead stays pending and starts at its
       CCT, one whose CCT was passed swaps in with ``CONFIG_CHANGED`` and
       then stops. A first list after a stop starts without hold
     - ``unit-gcl_walker`` (restart testbench: steps of 2 x 10^10 s with a
       running list, with pending changes on either side of the step, and a
       further step while the error is in flight), with assertions in the
       control and the engine. No top-level test, because the top-level
       testbench's 64-bit nanosecond time cannot reach 2^64 ns from a base
   * - The transmit proofs were bounded at depths 28 and 40, below the 50
       and 90 cycles at which a violation could first appear, and the
       reassembly proof timed out, so none of them showed anything
     - serious
     - The proofs run at small sizes through two new fields of the
       configuration struct (minimum frame and fragment step) and their
       harnesses, each bounded past the step at which its own cover first
       reaches a violating scenario's antecedent. The recovery proof is
       unbounded by k-induction. Each proof must fail on its planted bug
     - ``make formal``
   * - The top-level testbench took over an hour to build under Verilator,
       because every test was inlined into one coroutine
     - moderate
     - The top-level build keeps tasks as calls, the C++ is split and
       compiled in parallel, and one build serves every test
     - ``make coverage``
   * - No single test sent frames both ways with the gate list, preemption and
       the classifier on, so the gate-level run could not show the whole port
     - moderate
     - A whole-port test with every feature on that reads nothing inside the
       design
     - ``sys_all_10g``, ``sys_all_1g``, ``make gls``
   * - The receive model counted an unknown frag count byte after an SMD-C as
       an SMD error and left the frame open, where the specification makes
       it an assembly error that discards the open frame
     - minor (testbench)
     - The model leaves that byte to the assembly checks
     - ``rx_err_frag_count_code``
   * - Synthesis met the clock by +0.9 ps, with a 16:1 instance mux, a state
       decode and a pad mux in front of adders and a CRC tree
     - serious
     - Registered heads on the FIFOs in front of adders and the CRC, open
       times cleared in the scheduler's output register, operands and
       selects captured a state early in the stream gates, the pad CRC chosen
       after the XOR tree, recovery forwarding selected from flops. No
       latency changed
     - ``make synth`` (+69.0 ps), every latency test of ``make test``
   * - Fourteen RAM columns no longer fit along one edge of the core, and the
       first full layout left 15 router violations at the event queue's
       register files
     - moderate
     - Columns in two bands along the bottom and top edges, ports on the side
       edges, a second detailed route. The last 4 violations were line ends
       of adjacent register file pins stacked on the M5 track of the pin
       edge, so an M5 obstruction along each register file's pin edge makes
       the pins leave on M4
     - ``make pnr`` (0 violations, setup and hold met at both corners)
   * - After a time-step restart that the calculator refused, ``RESTARTING``
       cleared two cycles before ``OPER_GATE_STATES`` showed the admin states
     - minor
     - ``RESTARTING`` stays up for eight cycles after the refusal, by which
       time the admin states are on the wire
     - ``gcl_restart_refused_10g``, ``gcl_restart_refused_1g`` (steps to
       another epoch), ``sg_restart_refused_10g``, ``sg_restart_refused_1g``
   * - A write that cleared ``SG_CONFIG_CHANGE_ERROR`` in the cycle of a
       refusal lost that refusal, unlike every other counter
     - minor
     - The clear keeps an event of its own cycle. The counters are now a bank
       of the register block's shared counters with an event and a clear per
       instance, so they saturate and clear by the same code as every other
       counter
     - ``unit-stream_gate`` (the clear swept across the refusal, one cycle a
       round)
   * - Which gate lookups see a new ``SG_CTRL`` value was not specified, so
       the tests wrote it only with no frame in flight. A lookup also took
       ``CLOSED_INVALID_RX_ENABLE`` a cycle later than the rest of the
       register, so a frame judged on the old admin state could set the flag
       under the new enable and keep the gate closed until software cleared it
     - moderate
     - A lookup takes every field of ``SG_CTRL`` in its own cycle. The
       specification gives the write's cycle, two before PREADY, and the
       lookups that see the new value
     - ``cls_sg_ctrl_edge_10g``, ``cls_sg_ctrl_edge_1g`` (lookups one cycle
       before, in the cycle of and one cycle after nine kinds of write, on
       both MACs, failing on the earlier RTL)
   * - The hold of the stream gates after a time step had no bound per
       instance, so the tests sent no frame for 3,000 cycles after a step
     - minor
     - The specification bounds the release of each instance (12 cycles plus
       110 + 6 × *L* for each held instance up to it) and gives the cycle
       from which its lookups follow the new time
     - ``unit-stream_gate`` (every release against the bound),
       ``cls_gates_10g``, ``cls_gates_1g`` (frames for instances 2 and 15
       looked up at their bounds after a backward step with all 16 on
       lists), ``sg_restart_refused_10g``, ``sg_restart_refused_1g``
   * - The equivalence check of the whole port gave no answer, because the
       synchronized reset flop has no partner of its own in the reference
     - moderate
     - The check of the synthesized netlist runs with the control rule off
       and plain controls instead, and the routed netlist is proved against
       the synthesized one register by register
     - ``make equiv``
   * - An express frame that started shortly before the first list's CCT,
       with no list running, ran past the first entry's close (74 words of
       a 1500-byte class 6 frame at 10 Gb/s in ``gcl_first_list_guard_10g``),
       because the open time of an admin gate read all ones until the list
       was shown
     - serious
     - With no list running, the open time of an open admin gate is capped
       at the reference while the change is checked and computed, and at
       CCT once it is pending. The specification gives the cap of a config
       change with and without a running list
     - ``gcl_first_list_guard_10g``, ``gcl_first_list_guard_1g`` (a
       1500-byte frame ready 1.0 us and 10 us before CCT, and a 200-byte
       frame that still fits, failing on the earlier RTL),
       ``unit-gcl_sched`` (every open time before a first list against its
       CCT), ``unit-gcl_walker`` (the cap only with no list running, at CCT)

Time synchronization core
-------------------------

The time synchronization core's plan was reviewed in the same way before its
design work, by a reviewer who had only the requirements and the plan. The
rows below are its findings, each with what the core does about it and the
test or run that covers it. The tests are in ``dv/tests/tsync`` and
``dv/tests/tsync_ports`` and run under ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One in-order arithmetic queue put a bridge's Follow_Up corrections
       behind four rate ratio divisions, about 400 cycles at eight ports
     - serious
     - Sync receipt and Follow_Up jobs are served first, a job in service is
       never preempted, and the specification bounds every job and the waits
       at eight ports. The Follow_Up target is 256 cycles
     - ``sync_eight_ports_fu``, ``unit-ts_arith`` (service order and cycle
       counts at 18 places)
   * - A trimmed grandmaster sent a rate ratio of exactly 1, so a Sync held in
       a queue got a correction short by the trim times its residence, and a
       500 ppm clamp stopped an end station that needs the trim plus two
       oscillators' offsets
     - serious
     - The grandmaster's Follow_Up carries its y as cumulativeScaledRateOffset,
       and ``RATE_BOUND`` goes up to 1000 ppm
     - ``sync_gm_trim``, ``ts_regs_refused``
   * - Timestamps of 0.1 ns and an 8-bit phase could not give
       neighborRateRatio within 2x10^-9 over a 1 ms window
     - serious
     - The phase has 16 fraction bits end to end, stamps keep 2^-16 ns
     - ``ts_stamp_*`` (every t2 and t3 within 0.01 ns of the true local
       clock at each speed), ``pd_link_*``
   * - A reset of the core set both clocks to zero, and every port saw a
       backward step of decades
     - serious
     - The clock unit has its own reset, ``time_rst_n``. A reset on ``rst_n``
       leaves both clocks running at their rate, and the clock unit keeps the
       increments and the rate
     - ``ts_reset_core``, ``ts_reset_time``, ``ts_reset_first_access``,
       ``ts_ports_core_reset``
   * - With a 500 ppm clamp and a 1 us step threshold an offset between
       244 ns and 1 us could not lock within 32 intervals at 2^-16 s
     - minor
     - The step threshold is what the clamp slews in four intervals, and the
       specification scales it and the gains with the interval
     - ``sync_lock_offsets_above``, ``sync_lock_offsets_second``,
       ``sync_lock_offsets_below``
   * - At 1 Gb/s a Follow_Up behind a maximum frame on each hop missed a
       15.26 us interval, so the end station never locked under traffic
     - minor
     - The specification gives the shortest interval per speed for a loaded
       link, 2^-13 s at 1 Gb/s
     - ``sync_chain_loaded_1g`` (2^-13 s, full background traffic)
   * - A Sync captured just before a step was judged after it, so the step
       was measured twice
     - minor
     - Every captured synchronized time carries the clock's step count, and a
       result whose count is stale is dropped
     - ``sync_step_open_sync``, ``sync_gm_step``
   * - The 128-cycle response target had no trigger, and at 1 Gb/s a record
       is released 307 cycles after its timestamp point
     - minor
     - Each response target runs from the release of the record that causes
       it, exactly 8 cycles after its ``/T/`` word, or from the egress stamp
       that completes it
     - ``pd_response_time_*``, ``eight_ports``
   * - The servo added Kp times the offset, which is positive feedback
     - minor
     - The proportional and integral terms are subtracted and a step is by
       minus the offset
     - ``sync_chain_*``, ``sync_lock_offsets_*``
   * - A window of eight t3 and t4 pairs is about 1,300 bits a port, not a
       few hundred
     - minor
     - The window stays in flops, 1,504 a port (8 pairs of two 94-bit
       stamps), 6,016 of the core's 45,760 flops at four ports
     - ``make synth-tsync`` (window flops counted by name in the netlist)
   * - Two oscillators at +100 and -100 ppm are 200.02 ppm apart, so a
       neighborRateRatio bound of exactly 200 ppm refused the very links the
       targets name (found by the error tests)
     - serious
     - The bound is 2^-12 (244 ppm)
     - ``pd_link_*``, ``err_nrr_range``, ``err_nrr_range_core``
   * - An egress stamp returned eight cycles after its frame's ``/T/`` went
       to a slot that had been closed and opened again for the next
       exchange, giving that exchange the old frame's time (found by reading)
     - serious
     - The slot is judged again at the return
     - ``unit-ts_rx_tap`` (slots changed between a frame's end and its
       return), ``model_stamp_slot_change``, protocol model of the peer delay
       exchange
   * - A second Pdelay_Resp that came after its exchange completed cleared
       asCapable only until that exchange's link delay answer set it again
       (found by reading)
     - serious
     - A link delay answer sets asCapable only for an exchange without a
       second response
     - ``pd_two_responders``, ``model_two_resp_both``
   * - At a sync interval of one tick the Follow_Up wait could end at the next
       tick, a few microseconds after its Sync (found by reading)
     - serious
     - The wait and the Sync receipt time-out start counting at the tick
       after their start, so a wait lasts one to two intervals
     - ``sync_chain_*`` at 2^-16 s, ``sync_lost_fu``
   * - A rate job in flight when the clock unit alone was reset loaded its old
       rate after the reset (found by reading)
     - minor
     - The servo drops a rate answer when the clock unit was reset meanwhile
     - ``ts_reset_rate_job`` (a trim's job in flight at resets of the clock
       unit, short and long)
   * - The servo took the clock unit's reset, which asserts at any point of
       the core clock, straight into its own flops, so a reset of the clock
       unit alone could leave its sequencer or job place in a mixed state
       (found by reading)
     - minor
     - The servo sees that reset through a two-flop synchronizer and drops
       its state while the synchronized signal is low. Whether an increment
       job came before the reset is kept in a flag that the reset clears at
       once, so a trim written in the first cycle after the reset still loads
     - ``ts_reset_rate_job``, ``ts_reset_time``, ``ts_reset_time_b`` and
       ``ts_reset_first_access`` check the behaviour at the edges. No
       simulation shows metastability
   * - The clock registers take the clock unit's reset unsynchronized, so a
       reset that asserts in a ``SET_NS`` write could leave 10^9 or more
       staged, which a later set would load (found by reading)
     - minor
     - ``TIME_CMD`` is refused while ``SET_NS`` holds 10^9 or more, which
       keeps the first access after the release exact to the edge
     - The assertion that a host step never carries 10^9 ns or more runs in
       every top-level test. No simulation writes a register partly
   * - A grandmaster Follow_Up built in the cycle in which the clock unit's
       reset asserts could carry a garbled cumulativeScaledRateOffset (found
       by reading)
     - minor
     - The Sync unit takes y three cycles late and gives 0 while a two-flop
       synchronizer shows the clock unit in reset
     - ``sync_gm_trim`` and ``sync_gm_step`` check the rate that the
       Follow_Ups carry. No simulation shows metastability
   * - A trigger that reused a Sync still waiting at the frame builder
       restarted its egress time-out, and the specification was silent
       (found by reading)
     - minor
     - The time-out counts from the request of the Sync that goes out, and
       the Master ports section says so
     - ``ts_regs_sync_egress_queued`` (a grandmaster Sync held at the
       builder until its time-out). No test checks the count across a
       reusing trigger
   * - A ``Q_MAX_SDU`` or a stated ``len`` of 2041 to 2047 needs 256 lines,
       which the 8-bit line need wrapped to 0, so admission always found
       room and later frames overwrote queued ones
     - serious
     - The line need holds 256. Every other byte-to-line and byte-to-word
       count of the queues and of selection was checked for the same wrap
     - ``tx_sdu_need_*``, ``unit-eq_mgr``
   * - ``Q_MAX_SDU`` 0 was taken as a limit of 0 bytes and dropped every
       frame of its class
     - minor
     - 0 means the MAC's largest SDU, 1524 bytes, in admission and in
       ``room``
     - ``tx_sdu_zero_10g``, ``tx_sdu_zero_1g``, ``unit-eq_mgr``
   * - ``ENABLE`` cleared in the cycle after selection decided a start: the
       registered start met a head withdrawn without a pop
     - minor
     - Offers fall with the queue's run state, and selection sends a start
       only while its head is still offered
     - ``tx_disable_queued_s1`` to ``_s4``, ``unit-eq_mgr``, ``unit-tx_sel``
   * - A forward time step below ``STEP_THRESHOLD``: for about ten cycles the
       open times came from samples of the old time base, so frames started
       that met their closed gate, also on passed entries applied late
     - serious
     - Every uneven time sample starts a catch-up in the scheduler, in which
       every open time reads 0 until the open side has seen the new time.
       The interface chapter states which frames may still meet their gate
     - ``gcl_step_fit_10g``, ``gcl_step_random_10g``, ``gcl_step_random_1g``,
       ``gcl_step_replay_10g``, ``gcl_step_replay_1g``, ``unit-gcl_sched``
       (step epochs)
   * - An entry passed by a small forward step reached ``tx_gate_state_o``
       eight cycles after the step, because the lookahead hid the apply path
     - serious
     - During a catch-up the eight prefetched entries are compared with the
       registered PTP time, and the last due one goes to the view and the
       wire at once while the entries it supersedes are applied without
       being shown
     - ``gcl_step_pass_10g``, ``gcl_step_pass_1g``, ``gcl_step_pass_lat_10g``,
       ``unit-gcl_sched`` (step epochs)
   * - A start word with ``/T/``, ``/E/`` or 0x9C in lanes 1 to 3 that cut an
       mPacket counted only the cut mPacket, and the same word straight after
       an end lost its count in the hold-back's tail slot
     - minor
     - The decoder flags the refused start word beside the cut mPacket's
       record or alone, and a second code error in one cycle is counted in
       the next cycle without one
     - ``rx_start_fault_*``, ``unit-mm_rx``, the reassembly proof
   * - A reset on the core's ``rst_n`` alone, falling close to an edge while
       an increment, rate or step request was on its way, cleared the
       request between edges, so the clock unit could take partly cleared
       bits or go metastable and every port's time moved
     - serious
     - The core reset is asserted on the clock through two flops without a
       clear of their own, also while ``time_rst_n`` is low
     - ``tsync/reset_edge.sby`` (asynchronous resets between edges, planted
       bug P10), ``tsync/reset.sby``, the core's reset tests,
       ``ts_reset_core_in_time_reset``
   * - The time bus and the transmit taps gave the route across the chip and
       the skew between the core and the ports no share of the cycle, and
       ``ptp_time_o`` carried the load of one light input
     - minor
     - Both blocks split those buses' cycle into 35% for the sender, 45% for
       the route and 20% for the receiver, each end registers them at the
       pin, and the loads are four branches (``ptp_time_o``) and two
       (``xgmii_tx_o``)
     - ``make synth``, ``make synth-tsync``, ``make pnr``, ``make pnr-tsync``
   * - The core's line and branch figures below 90%, or a core file without
       coverage data, were printed but did not fail ``make coverage``
     - minor
     - The core's shortfalls fail the run as the port's do
     - ``make coverage``
   * - A core reset within about 20 cycles after a ``LOCAL_INC_NS`` write cut
       the increment job, while the clock unit had taken the new local
       increment, so ``SYNC_INC`` kept the old value for good
     - serious
     - After every core reset the servo asks for one increment job from the
       clock unit's own local increment and rate, once it sees the clock unit
       running. A ``TRIM`` whose job a reset cuts is dropped whole
     - ``ts_reset_inc_race``, ``ts_reset_inc_race_eight``,
       ``ts_reset_trim_race``, ``ts_reset_trim_race_eight``,
       ``tsync/reset.sby`` (planted bug P12)
   * - ``time_rst_n`` alone cleared ``ptp_time_o`` and the clock unit between
       two clock edges, which every port samples
     - serious
     - ``time_rst_n`` is taken in on the clock as ``rst_n`` is, whatever the
       other reset does, so at power-up the core enters reset at the second
       edge
     - ``ts_reset_time_edge``, ``ts_reset_time_edge_eight``,
       ``ts_reset_time_in_core_reset``, ``ts_reset_time_in_core_reset_eight``,
       ``tsync/reset_edge.sby`` (planted bugs P10 and P11)
   * - A small forward step over several queued entries showed the state in
       force only in cycle *k* + 1, one passed entry a cycle
     - serious
     - Superseded entries are applied without being shown, and the 33
       prefetched entries hold every entry that a step below the reset
       threshold can pass, so the state in force reaches
       ``tx_gate_state_o`` in cycle 2. Entries that the walker had not queued,
       which only a raised threshold lets a step pass, still come at its
       pace (a known issue)
     - ``gcl_step_ladder_10g``, ``gcl_step_ladder_lat_10g``,
       ``gcl_step_ladder_lat_1g``, ``gcl_step_ladder_restart_10g``,
       ``gcl_step_ladder_deep_10g``, ``gcl_step_ladder_deep_1g``,
       ``gcl_step_ladder_wide_10g`` (known), ``unit-gcl_sched``
   * - A backward step in the last cycles before an entry put the entry on
       the wire up to the step size early
     - serious
     - Every state carries its wire time, and the wire takes a state only on
       a sample that has reached it, so it changes two cycles after its time
       and never before, however a step falls. A restart drops the states
       not yet on the wire
     - ``gcl_step_back_*`` (``gcl_step_back_lead0_*`` with frames waiting),
       ``unit-gcl_sched`` (directed backward steps)
   * - A tagged frame with a stated ``len`` of 2042 to 2047 got a length that
       wrapped past 2047, so a full queue counted it as ``DROP_ROOM``
     - minor
     - Sequence generation passes the length's twelfth bit beside ``len``,
       and the queue writer takes it as over ``Q_MAX_SDU``
     - ``tx_tag_sdu_10g``, ``tx_tag_sdu_2g5``, ``tx_tag_sdu_1g``,
       ``unit-frer_gen``, ``unit-eq_mgr``
   * - An express cut-through frame could start before its first line could
       be read and then run dry at once
     - minor
     - A cut-through frame is offered only once two of its lines are
       written, as well as ``CT_THRESHOLD`` words
     - ``tx_ct_first_*``, ``unit-eq_mgr``
   * - The core's receive word, clock enables and phases from each port's
       PCS had the ordinary 30% budget, which leaves the route across the
       chip nothing
     - minor
     - They get the time bus's split, arriving 80% into the cycle
     - ``make synth-tsync``, ``make synth-tsync-eight``, ``make pnr-tsync``
