Interface
=========

This page describes what is seen at the ports and registers of
``omp_tsn_port``. The behaviour behind them is in the Specification.
Everything here is meant to be enough to drive and check the block from its
pins.

Parameters
----------

The top takes one configuration struct and the request and response structs
as type parameters. The defaults are those of ``omp_pkg``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``OmpDefaultCfg``
     - Every size of the instance (lists, queues, streams, buffers)
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``omp_apb_req_t``, ``omp_apb_rsp_t``
     - APB4 request and response
   * - ``fab_tx_req_t``, ``fab_tx_rsp_t``
     - ``omp_fab_tx_req_t``, ``omp_fab_tx_rsp_t``
     - Fabric to port
   * - ``fab_rx_req_t``, ``fab_rx_rsp_t``
     - ``omp_fab_rx_req_t``, ``omp_fab_rx_rsp_t``
     - Port to fabric
   * - ``xgmii_t``
     - ``omp_xgmii_t``
     - 32 data and 4 control bits

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 533 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``apb_req_i`` / ``apb_rsp_o``
     - in / out
     - struct
     - APB4 slave: PSEL, PENABLE, PWRITE, PADDR[15:0], PWDATA, PSTRB, PPROT /
       PRDATA, PREADY, PSLVERR
   * - ``ptp_time_i``
     - in
     - 80
     - PTP time, seconds [79:32] and nanoseconds [31:0] below 10^9
   * - ``fab_tx_req_i`` / ``fab_tx_rsp_o``
     - in / out
     - struct
     - Frames to transmit, and ready with per-class room
   * - ``fab_rx_req_o`` / ``fab_rx_rsp_i``
     - out / in
     - struct
     - Received frames, and ready
   * - ``xgmii_tx_o``
     - out
     - 36
     - Transmit data and control, taken by the PCS when ``tx_ce_i`` is high
   * - ``tx_ce_i``
     - in
     - 1
     - Transmit clock enable from the PCS, high once per word time of
       ``SPEED`` on average (3.2, 12.8 or 32 ns) and spread evenly, so that
       two enables are at most 2, 7 or 18 cycles apart. A longer gap can
       delay a frame's start past its guard band and is not supported
   * - ``tx_gate_state_o``
     - out
     - 8
     - Gate states in force for the word on ``xgmii_tx_o`` in the same cycle
   * - ``xgmii_rx_i``
     - in
     - 36
     - Receive data and control, valid when ``rx_ce_i`` is high
   * - ``rx_ce_i``
     - in
     - 1
     - Receive clock enable from the PCS, with the pattern of ``tx_ce_i``
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits

Fabric transmit stream
~~~~~~~~~~~~~~~~~~~~~~

A word moves when ``valid`` and ``ready`` are both high. Frames carry neither
preamble nor FCS. Byte *n* of a word is ``data[8n+7:8n]`` and goes on the wire
before byte *n+1*. ``bytes`` gives the number of valid bytes (1 to 4) in the
last word and is ignored on the others. A frame of one word has ``first`` and
``last`` together. The metadata is sampled with ``first``.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``valid``, ``data``, ``bytes``, ``first``, ``last``
     - 1, 32, 3, 1, 1
     - Framing as above
   * - ``error``
     - 1
     - Valid with ``last``: the frame is bad. Must be low on every other word
   * - ``tc``
     - 3
     - Traffic class
   * - ``ct_eligible``
     - 1
     - The fabric allows cut-through for this frame
   * - ``len_valid``, ``len``
     - 1, 11
     - Frame length in bytes without FCS, when known at the first word
   * - ``seq_gen_valid``, ``seq_gen_idx``
     - 1, 6
     - Sequence generation function: the frame gets an R-tag with that
       function's next sequence number

While ``valid`` is high and ``ready`` low, the fabric must hold the word and
every field, including those that are ignored on that word.

The response gives ``ready`` and ``room[c]``, high while queue *c* can take a
frame of its ``Q_MAX_SDU`` in full. The fabric may send a frame without room.
The port then drops it whole and counts it, and ``ready`` stays high, so a
full queue never stalls the stream for another class. A frame must not be
interrupted by another frame, and ``valid`` may drop between words.

``room[c]`` follows the buffer with a delay. A frame takes its lines as its
words arrive, not all at admission, and every second word opens a line.
``room[c]`` counts a line from the fourth cycle after the cycle in which the
word opening it is taken (later when ``ready`` has been low), and gives back
the lines of a frame that leaves from the third cycle after the cycle in
which its last word leaves its read channel. For example, a word taken in
cycle 100 shows in ``room[c]`` in cycle 104. A fabric that wants to avoid
drops therefore judges a frame on ``room[c]`` no earlier than the fourth
cycle after the last word of the previous frame of class *c*.

XGMII transmit
~~~~~~~~~~~~~~

Lane *n* is ``data[8n+7:8n]`` with control bit ``ctrl[n]``. The PCS takes a
word in each cycle where ``tx_ce_i`` is high, and ``xgmii_tx_o`` holds its
word until then. The one exception is a spare idle word between frames, which
can be replaced by a start word before it is taken. An idle that counts
towards the gap after a frame is never replaced. A frame starts with ``/S/`` (0xFB) in lane 0, followed by
preamble bytes and the start delimiter, and ends with ``/T/`` (0xFD). Idle
lanes carry ``/I/`` (0x07). A frame that must be abandoned on the wire carries
``/E/`` (0xFE) in place of its next byte, followed by ``/T/``.

``tx_gate_state_o[c]`` is high while the gate of class *c* is open, for the
word on ``xgmii_tx_o`` in the same cycle. A byte of a frame of class *c* is
never presented while ``tx_gate_state_o[c]`` is low, except in a frame whose
start was decided before a time step or a ``GCL_CTRL`` write could be seen.

A time step (a sample of ``ptp_time_i`` that does not follow the one before
by 1 or 2 ns) can close a gate earlier than the open time that a frame was
started on. Counting the first cycle whose ``ptp_time_i`` shows the new time
as cycle 0, a frame whose start was decided in cycle 2 or earlier may have
been judged on the old time base. Its start word appears in cycle 4 + *W* at
the latest, where *W* is 12, 48 or 120 cycles at 10, 2.5 and 1 Gb/s (28 byte
times, for the gap that can still run ahead of it). Such a frame is sent in
full even when its gate closes first, and ``TX_OVERRUN`` counts its words.
Every frame whose start word appears in cycle 5 + *W* or later fits its open
time on the new time base.

A ``GCL_CTRL`` write can close a gate under a frame in the same way, for
example by setting ``GATE_ENABLED`` or changing ``ADMIN_GATE_STATES`` while no
list runs. We count from cycle *A*, the first
cycle of the write's APB access phase. Selection sees the closed gate from
*A* + 2, and ``tx_gate_state_o`` falls in *A* + 4. A frame already on the wire,
or one whose start was decided in *A* + 1 or earlier, is sent in full, and
``TX_OVERRUN`` counts its words that are taken after the gate has closed. Its
start word reaches ``xgmii_tx_o`` two cycles after the decision, or up to *W*
cycles later while the gap after a previous frame runs (*W* as above). From
*A* + 4 + *W* on, every start word on ``xgmii_tx_o``
fits the new state. A write that leaves the gate open but shortens its open
time (setting ``GATE_ENABLED`` under a running list, say) reaches the fit test
one cycle later, so there the bounds are *A* + 2 and *A* + 5 + *W*.

XGMII receive
~~~~~~~~~~~~~

``xgmii_rx_i`` uses the lanes and codes of the transmit side. A word is taken
in each cycle where ``rx_ce_i`` is high. The specification's receive path
section gives what is accepted, what is discarded and what is counted.

Fabric receive stream
~~~~~~~~~~~~~~~~~~~~~

Received frames go to the fabric with the framing of the transmit stream. A
word moves when ``valid`` and ``ready`` are both high, frames carry neither
preamble nor FCS, and ``bytes`` counts the valid bytes of the last word.
While ``valid`` is high and ``ready`` low the word and every field are held.
A frame is never interrupted by another, but ``valid`` can drop between words
of a frame that cuts through. ``valid`` is low while the block is in reset.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``valid``, ``data``, ``bytes``, ``first``, ``last``
     - 1, 32, 3, 1, 1
     - Framing as above
   * - ``error``
     - 1
     - Valid with ``last``: the frame cut through and then failed
   * - ``stream_valid``, ``stream``
     - 1, 7
     - Stream handle of a frame that matched a stream identification entry
   * - ``prio``
     - 3
     - Internal priority value of the frame's stream gate when it gives one,
       otherwise the PCP of the C-tag, 0 when untagged
   * - ``seq_valid``, ``seq``
     - 1, 16
     - Sequence number of an R-tag
   * - ``preemptable``
     - 1
     - Received on the preemptable MAC

The metadata is valid with ``first`` and held over the frame.

Pin timing
~~~~~~~~~~

Every port but ``clk`` is timed against ``clk``. The blocks around the port
(fabric, PCS, APB master) are given 30% of the period on their side of a pin,
so an input arrives 30% into the cycle and an output must settle 30% before
the next edge. Their registers launch behind clock trees like the port's
own, so an input must not change earlier than 15% after the edge, while the
port holds its outputs for 5% after it.

``ptp_time_i`` and ``xgmii_tx_o`` are different, because they run across the
chip to and from the time synchronization core. Both ends register these
buses next to the pin, and we split the period three ways: the sending block
has 35% from its clock edge to its pin, the route and the clock skew between
the two blocks have 45%, and the receiving block has 20% from its pin to its
registers. The sender gets the larger share because its own clock tree takes
about 250 ps of it before the register launches.

.. list-table::
   :header-rows: 1

   * - Port
     - Latest change at the pin
     - Earliest change at the pin
     - Load or driver
   * - Other inputs
     - 30% (563 ps) after the edge
     - 15% (281 ps) after the edge
     - Driven by a BUFx2
   * - ``ptp_time_i``
     - 80% (1501 ps) after the edge
     - 15% (281 ps) after the edge
     - Driven by a BUFx2
   * - Other outputs
     - 70% (1313 ps) after the edge
     - 5% (94 ps) after the edge
     - 2 fF
   * - ``xgmii_tx_o``
     - 35% (657 ps) after the edge
     - 5% (94 ps) after the edge
     - 19 fF

The earliest change of ``ptp_time_i`` is the core's hold of 5% plus the
route's shortest delay, taken as 10% of the period. The chip's clock tree
must keep the skew between the core and the ports within that.

Note that ``ptp_time_i`` leaves only 375 ps inside the port, so it must go
straight into registers (the gate list engine's ``ptp_time_q`` and the first
time registers of selection and the classifier), with at most a load enable
in front of them. Any arithmetic on the time belongs after those registers.

``xgmii_tx_o`` comes straight from the encoder's output register. Its load is
two branches, one to the PCS and one towards the core's tap, each taken as
50 um of wire ending in a repeater. The PCS sits next to the port and so sees
the word long before it needs it. The hold budget of 5% holds across the
route as long as the clock skew between the two blocks stays below the
route's shortest delay, which is left to the chip's own timing.

Reset
-----

``rst_n`` is the one reset of the one clock domain. It is applied at once and
released inside the block two clock edges after ``rst_n`` rises. Until then:

* ``apb_rsp_o.pready`` is low, so no APB transfer completes;
* ``fab_tx_rsp_o.ready``, every ``room`` bit and ``fab_rx_req_o.valid`` are
  low;
* ``xgmii_tx_o`` carries idle and ``tx_gate_state_o`` is all ones;
* ``irq_o`` is low.

In the third cycle after ``rst_n`` rises every port accepts transfers, so an
APB access or a fabric word offered in that cycle is taken. A reset in the
middle of traffic ends the frame on ``xgmii_tx_o`` at once (the PCS sees idle
without ``/T/`` and discards it), empties every queue and restores every
register to its reset value. List bank contents are not cleared, but the list
lengths are, so nothing runs from stale entries.

Registers
---------

The APB slave decodes 16 address bits. Every register is 32 bits wide and
word aligned. Unused bits read as zero and ignore writes. PSTRB is ignored.

Access
~~~~~~

* A register access completes with exactly two wait states. A write takes
  effect, and a read samples, in the first cycle of the access phase. PADDR[1:0]
  are ignored.
* ``SEQ_GEN`` is the exception. Its access completes with three wait states,
  and a write takes effect, and a read samples, in the second cycle of the
  access phase.
* An access to a list bank window waits (PREADY low) while the gate list
  engine holds the list RAM for its own reads or for the copy-back after a
  config change, and then completes. A write to the admin bank that the
  engine cannot take answers with PSLVERR high and changes nothing (see List
  bank windows).
* An address that decodes to nothing answers with PSLVERR high, for reads
  and writes. A write to a read-only register is ignored without error.
* Counters are 32 bits, read only, and stop at 0xFFFFFFFF. A write of any
  value to a counter clears it. An event in the first cycle of the clearing
  write's access phase, or later, is counted, so the counter then reads 1.
* ``IRQ_STATUS`` bits are set by their events and cleared by writing 1. An
  event in the same cycle as the clearing write leaves the bit set.

Map
~~~

Addresses are byte addresses. *c* is a traffic class (0 to 7), *k* a sub-list
(0 to 15).

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4F4D5054
     - Block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x0008
     - ``PORT_CTRL``
     - RW
     - 0x00000002
     - [1:0] ``SPEED``: 0 is 1 Gb/s, 1 is 2.5 Gb/s, 2 is 10 Gb/s, 3 acts as 2
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``CONFIG_CHANGED``, [1] ``CONFIG_ERROR``, [2] ``VERIFY_DONE``,
       [3] ``TX_ERROR`` (a cut-through frame ended with ``/E/``, counted in
       ``UNDERRUN`` or ``CT_ERROR``), [4] ``SG_CONFIG_CHANGED`` (a stream
       gate change took effect), [5] ``SG_CONFIG_ERROR`` (one was refused,
       or a restart stopped a list), [6] ``STREAM_BLOCKED`` (a stream was
       blocked for an oversize frame)
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x0100
     - ``EQ_CTRL``
     - RW
     - 0x00000801
     - [0] ``ENABLE``, [15:8] ``CT_THRESHOLD`` in words, [23:16]
       ``CT_ENABLE`` per class. Clearing ``ENABLE`` drops the queued frames
       uncounted, and frames already started leave whole
   * - 0x0120 + 4c
     - ``Q_PART[c]``
     - RW
     - base 512c, size 512
     - [11:0] ``BASE`` first buffer line, [28:16] ``SIZE`` in lines
   * - 0x0140 + 4c
     - ``Q_MAX_SDU[c]``
     - RW
     - 1524
     - [10:0] queueMaxSDU in bytes, frame without FCS. 0 takes the MAC's
       largest SDU of 1524 bytes
   * - 0x0180 + 4c
     - ``DROP_SDU[c]``
     - counter
     - 0
     - Frames over ``Q_MAX_SDU`` dropped
   * - 0x01A0 + 4c
     - ``DROP_ROOM[c]``
     - counter
     - 0
     - Frames dropped for want of room (or while ``ENABLE`` is low)
   * - 0x01C0 + 4c
     - ``DROP_ERROR[c]``
     - counter
     - 0
     - Store-and-forward frames dropped for their error flag
   * - 0x01E0
     - ``CT_ERROR``
     - counter
     - 0
     - Cut-through frames ended on the wire for their error flag
   * - 0x0200
     - ``SEL_CTRL``
     - RW
     - 0
     - [7:0] ``PREEMPTABLE``: frame preemption status per class, 1 is
       preemptable, 0 is express
   * - 0x0210
     - ``ABANDON``
     - counter
     - 0
     - Suspended preemptable remainders abandoned
   * - 0x0300
     - ``MM_CTRL``
     - RW
     - 0x000A0000
     - [0] ``PREEMPT_ENABLE``, [1] ``VERIFY_DISABLE``, [9:8]
       ``ADD_FRAG_SIZE``, [23:16] ``VERIFY_TIME`` in ms (1 to 128)
   * - 0x0304
     - ``MM_STATUS``
     - RO
     - 0x00000001
     - [2:0] ``VERIFY_STATUS`` (1 initial, 2 verifying, 3 succeeded, 4
       failed, 5 disabled), [4] ``PREEMPT_ACTIVE``
   * - 0x0308
     - ``HOLD_ADVANCE``
     - RO
     - 128
     - [15:0] holdAdvance in ns, following ``SPEED`` and ``ADD_FRAG_SIZE``
   * - 0x030C
     - ``RELEASE_ADVANCE``
     - RO
     - 6
     - [15:0] releaseAdvance in ns, the same at every speed
   * - 0x0320
     - ``TX_EXPRESS``
     - counter
     - 0
     - Express frames sent
   * - 0x0324
     - ``TX_PREEMPT``
     - counter
     - 0
     - Preemptable frames sent (each counted once, whole or fragmented)
   * - 0x0328
     - ``FRAG_COUNT_TX``
     - counter
     - 0
     - Continuation fragments sent
   * - 0x032C
     - ``HOLD_COUNT``
     - counter
     - 0
     - Hold requests taken while preemption is active (a hold that rises
       while it is not active is not counted)
   * - 0x0330
     - ``UNDERRUN``
     - counter
     - 0
     - Cut-through frames that ran dry on the wire
   * - 0x0334
     - ``VERIFY_SENT``
     - counter
     - 0
     - Verify mPackets sent
   * - 0x0340 + 4c
     - ``TX_OVERRUN[c]``
     - counter
     - 0
     - Words of an mPacket of class *c* that the PCS takes while its gate is
       closed, from the start word on. A word that holds only ``/T/`` and
       idles is not counted. Stays 0 in correct operation
   * - 0x0400
     - ``GCL_CTRL``
     - RW
     - 0x0000FF00
     - [0] ``GATE_ENABLED``, [15:8] ``ADMIN_GATE_STATES``
   * - 0x0404
     - ``GCL_CONFIG_CHANGE``
     - WO
     - 0
     - Write 1 to [0] to request ConfigChange, which replaces a pending one
   * - 0x0408
     - ``ADMIN_LIST_LEN``
     - RW
     - 0
     - [9:0] main list length, 0 to 512
   * - 0x040C
     - ``ADMIN_CYCLE_TIME``
     - RW
     - 0
     - AdminCycleTime in ns
   * - 0x0410
     - ``ADMIN_CYCLE_EXT``
     - RW
     - 0
     - AdminCycleTimeExtension in ns
   * - 0x0414
     - ``ADMIN_BASE_NS``
     - RW
     - 0
     - AdminBaseTime nanoseconds
   * - 0x0418
     - ``ADMIN_BASE_SEC_LO``
     - RW
     - 0
     - AdminBaseTime seconds [31:0]
   * - 0x041C
     - ``ADMIN_BASE_SEC_HI``
     - RW
     - 0
     - [15:0] AdminBaseTime seconds [47:32]
   * - 0x0420
     - ``EGRESS_LATENCY``
     - RW
     - 0
     - [10:0] egress latency in ns
   * - 0x0424
     - ``STEP_THRESHOLD``
     - RW
     - 1000
     - Time step threshold in ns
   * - 0x0440 + 4k
     - ``ADMIN_SUB_LEN[k]``
     - RW
     - 0
     - [5:0] length of sub-list *k*, 0 to 32
   * - 0x0480
     - ``GCL_STATUS``
     - RO
     - 0x0000FF00
     - [0] ``CONFIG_PENDING`` (cleared at the swap, on a refusal, or when an
       admin bank write withdraws the change), [1] ``BUSY`` (copy-back
       running), [2] ``RESTARTING``, [15:8] ``OPER_GATE_STATES``
   * - 0x0484
     - ``OPER_LIST_LEN``
     - RO
     - 0
     - Operational main list length
   * - 0x0488
     - ``OPER_CYCLE_TIME``
     - RO
     - 0
     - OperCycleTime in ns
   * - 0x048C
     - ``OPER_CYCLE_EXT``
     - RO
     - 0
     - OperCycleTimeExtension in ns
   * - 0x0490
     - ``OPER_BASE_NS``
     - RO
     - 0
     - OperBaseTime nanoseconds
   * - 0x0494
     - ``OPER_BASE_SEC_LO``
     - RO
     - 0
     - OperBaseTime seconds [31:0]
   * - 0x0498
     - ``OPER_BASE_SEC_HI``
     - RO
     - 0
     - [15:0] OperBaseTime seconds [47:32]
   * - 0x049C
     - ``CCT_NS``
     - RO
     - 0
     - ConfigChangeTime nanoseconds. The three CCT registers hold the old
       value until the new CCT is known and then all change in one cycle,
       89 cycles after ``CONFIG_PENDING`` rises (up to 87 more while the
       calculator finishes a stream gate's request), or 1 cycle after when
       AdminBaseTime is not in the past
   * - 0x04A0
     - ``CCT_SEC_LO``
     - RO
     - 0
     - ConfigChangeTime seconds [31:0]
   * - 0x04A4
     - ``CCT_SEC_HI``
     - RO
     - 0
     - [15:0] ConfigChangeTime seconds [47:32]
   * - 0x04A8
     - ``TICK_GRANULARITY``
     - RO
     - 10
     - TickGranularity in tenths of a nanosecond
   * - 0x04B0
     - ``CONFIG_CHANGE_ERROR``
     - counter
     - 0
     - ConfigChangeError: config changes refused
   * - 0x04C0 + 4k
     - ``OPER_SUB_LEN[k]``
     - RO
     - 0
     - [5:0] operational length of sub-list *k*
   * - 0x0500
     - ``RX_EXPRESS``
     - counter
     - 0
     - Good express frames received (with frames sent whole with an SFD)
   * - 0x0504
     - ``RX_PREEMPT``
     - counter
     - 0
     - Good preemptable frames reassembled
   * - 0x0508
     - ``FRAG_COUNT_RX``
     - counter
     - 0
     - Continuation fragments received
   * - 0x050C
     - ``ASSEMBLY_OK``
     - counter
     - 0
     - Preemptable frames reassembled from more than one fragment
   * - 0x0510
     - ``ASSEMBLY_ERROR``
     - counter
     - 0
     - Frames discarded for a wrong frame number or fragment count, an orphan continuation or a new SMD-S while a frame was open
   * - 0x0514
     - ``SMD_ERROR``
     - counter
     - 0
     - mPackets with an unknown start delimiter
   * - 0x0518
     - ``FCS_ERROR``
     - counter
     - 0
     - Frames discarded for a bad FCS
   * - 0x051C
     - ``MCRC_ERROR``
     - counter
     - 0
     - Fragments discarded for a bad mCRC
   * - 0x0520
     - ``SHORT_FRAGMENT``
     - counter
     - 0
     - Fragments or frames shorter than the minimum
   * - 0x0524
     - ``OVERSIZE``
     - counter
     - 0
     - Frames longer than the maximum frame
   * - 0x0528
     - ``CODE_ERROR``
     - counter
     - 0
     - Frames discarded for /E/ or a control character inside
   * - 0x052C
     - ``BAD_PREAMBLE``
     - counter
     - 0
     - mPackets with a bad preamble
   * - 0x0600
     - ``ING_CTRL``
     - RW
     - 0x00000801
     - [0] ``EXPRESS_CUT_THROUGH``, [15:8] ``CUT_THRESHOLD`` in words
   * - 0x0610
     - ``ING_DROP_EXPRESS``
     - counter
     - 0
     - Express frames dropped for want of room in the ingress buffer, or
       cut at the maximum frame
   * - 0x0614
     - ``ING_DROP_PREEMPT``
     - counter
     - 0
     - Preemptable frames dropped for want of room in the ingress buffer,
       or cut at the maximum frame
   * - 0x0618
     - ``ING_TO_FABRIC_EXPRESS``
     - counter
     - 0
     - Express frames handed to the fabric
   * - 0x061C
     - ``ING_TO_FABRIC_PREEMPT``
     - counter
     - 0
     - Preemptable frames handed to the fabric
   * - 0x2000 to 0x7FFC
     - table windows
     - 
     - 
     - FRER, stream identification, stream filters and stream gates (see
       "Table windows")
   * - 0x8000 to 0x9FFC
     - ``ADMIN_LIST``
     - RW
     - not reset
     - Admin bank, two words per entry (below)
   * - 0xA000 to 0xBFFC
     - ``OPER_LIST``
     - RO
     - not reset
     - Operational bank, same layout

List bank windows
~~~~~~~~~~~~~~~~~

A bank holds 1024 entries. Entry *i* is at window offset 8 *i*. Entries 0 to
511 are the main list, and entry 512 + 32 *k* + *j* is entry *j* of sub-list
*k*.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - +0
     - [1:0]
     - ``OP``: 0 SetGateStates, 1 Set-And-Hold-MAC, 2 Set-And-Release-MAC,
       3 CallSubList (main list only)
   * - +0
     - [15:8]
     - ``GATE_STATES``, bit *c* for class *c*, 1 is open (operations 0 to 2)
   * - +0
     - [19:16]
     - ``SUB_LIST`` (operation 3)
   * - +0
     - [31:24]
     - ``REPEAT``, 1 to 255 (operation 3)
   * - +4
     - [31:0]
     - ``INTERVAL`` in ns (operations 0 to 2)

The two words of an entry are written independently. After a config change
takes effect the new operational bank is copied back into the admin bank,
so the admin window reads back what was written. A ConfigChange request
made while ``BUSY`` is high waits until the copy has ended.

A write to the admin bank while a change is pending withdraws the change
(``CONFIG_PENDING`` clears) and is then taken, and a new ConfigChange checks
and schedules the bank as it is then. While a ConfigChange is being checked
such a write waits. From the time the walker switches to the pending list,
which comes before CCT as the specification's Config change section
describes, until the copy-back after the swap has ended, an admin bank write
answers PSLVERR and changes nothing. Writes to the operational bank are
ignored without error, like writes to other read-only registers.

Table windows
~~~~~~~~~~~~~

The tables of stream identification, stream filters, stream gates and FRER
are reached through windows. An access to a window waits (PREADY low) until
its unit answers, and a word of a window that holds no register answers with
PSLVERR. The offsets below are from the window's base.

.. list-table::
   :header-rows: 1

   * - Base
     - Size
     - Window
   * - 0x2000
     - 2 KB
     - FRER sequence generation
   * - 0x3000
     - 4 KB
     - FRER recovery functions
   * - 0x4000
     - 2 KB
     - Stream identification
   * - 0x5000
     - 4 KB
     - Stream filters and their counters
   * - 0x6000
     - 8 KB
     - Stream gates
   * - 0x8000
     - 16 KB
     - Gate list banks

Counters in the windows are held in RAM. They read and clear like the other
counters, but an access waits behind the counter updates already queued, and
an update that was queued before a clearing write may be applied before or
after it.

Stream identification
^^^^^^^^^^^^^^^^^^^^^

Entry *i* (0 to 127) is at 16 *i*. Offset 12 of an entry answers PSLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0
     - ``CAM_DA_HI``
     - RW
     - 0
     - Destination address bits [47:16], the first byte on the wire in [31:24]
   * - +4
     - ``CAM_DA_LO``
     - RW
     - 0
     - [15:0] destination address bits [15:0]
   * - +8
     - ``CAM_VLAN``
     - RW
     - 0
     - [11:0] ``VID``, [12] ``VLAN_VALID``, [31] ``VALID``

Stream filters
^^^^^^^^^^^^^^

*h* is a stream handle (0 to 127).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200 + 4h
     - ``STREAM_FILTER[h]``
     - RW
     - 0
     - [10:0] ``MAX_SDU`` in bytes without FCS (0 is no limit), [11]
       ``BLOCK_OVERSIZE``, [12] ``CUT_THROUGH``, [19:16] ``GATE``, [20]
       ``GATE_ENABLE``, [29:24] ``RECOV``, [30] ``RECOV_ENABLE``
   * - 0x400 + 4h
     - ``STREAM_STATUS[h]``
     - W1C
     - 0
     - [0] ``BLOCKED``
   * - 0x800 + 16h
     - ``STREAM_MATCHING[h]``
     - counter
     - 0
     - Frames that matched handle *h*
   * - 0x804 + 16h
     - ``STREAM_PASSING[h]``
     - counter
     - 0
     - Frames that passed the stream gate, or had none
   * - 0x808 + 16h
     - ``STREAM_NOT_PASSING[h]``
     - counter
     - 0
     - Frames discarded by a closed stream gate
   * - 0x80C + 16h
     - ``STREAM_SDU_DISCARD[h]``
     - counter
     - 0
     - Frames over ``MAX_SDU``, or received while ``BLOCKED``

Stream gates
^^^^^^^^^^^^

*g* is a stream gate instance (0 to 15), *j* a list entry (0 to 15).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x80g + 0x00
     - ``SG_CTRL``
     - RW
     - 0x00000002
     - [0] ``GATE_ENABLED``, [1] ``ADMIN_GATE_STATE`` (1 is open), [6:4]
       ``ADMIN_IPV``, [7] ``ADMIN_IPV_VALID``, [8] ``CLOSED_INVALID_RX_ENABLE``
   * - 0x80g + 0x04
     - ``SG_CONFIG_CHANGE``
     - WO
     - 0
     - Write 1 to [0] to request ConfigChange. A request while a change is
       pending replaces it.
   * - 0x80g + 0x08
     - ``SG_ADMIN_LIST_LEN``
     - RW
     - 0
     - [4:0] 0 to 16. A list of 0 is taken, and from its CCT the instance
       answers its admin state and internal priority value
   * - 0x80g + 0x0C
     - ``SG_ADMIN_CYCLE_TIME``
     - RW
     - 0
     - ns
   * - 0x80g + 0x10
     - ``SG_ADMIN_CYCLE_EXT``
     - RW
     - 0
     - ns
   * - 0x80g + 0x14
     - ``SG_ADMIN_BASE_NS``
     - RW
     - 0
     - AdminBaseTime nanoseconds
   * - 0x80g + 0x18
     - ``SG_ADMIN_BASE_SEC_LO``
     - RW
     - 0
     - AdminBaseTime seconds [31:0]
   * - 0x80g + 0x1C
     - ``SG_ADMIN_BASE_SEC_HI``
     - RW
     - 0
     - [15:0] AdminBaseTime seconds [47:32]
   * - 0x80g + 0x20
     - ``SG_STATUS``
     - RO, [8] W1C
     - 0x00000002
     - [0] ``CONFIG_PENDING`` (from the request until the change takes
       effect, through a replacement, clear after a refusal), [1]
       ``OPER_GATE_STATE``, [6:4] ``OPER_IPV``, [7] ``OPER_IPV_VALID``, [8]
       ``CLOSED_INVALID_RX``
   * - 0x80g + 0x24
     - ``SG_OPER_LIST_LEN``
     - RO
     - 0
     -
   * - 0x80g + 0x28
     - ``SG_OPER_CYCLE_TIME``
     - RO
     - 0
     -
   * - 0x80g + 0x2C
     - ``SG_OPER_CYCLE_EXT``
     - RO
     - 0
     -
   * - 0x80g + 0x30 to 0x38
     - ``SG_OPER_BASE_NS``, ``_SEC_LO``, ``_SEC_HI``
     - RO
     - 0
     - OperBaseTime
   * - 0x80g + 0x3C to 0x44
     - ``SG_CCT_NS``, ``_SEC_LO``, ``_SEC_HI``
     - RO
     - 0
     - ConfigChangeTime of the latest change that became pending, also one
       since replaced or withdrawn. They hold the old value until the change
       becomes pending and then all change in one cycle, while
       ``CONFIG_PENDING`` is set from the request on. With the sequencer idle
       the change becomes pending within 4 *L* + 190 cycles of the write (*L*
       the admin list length). A request queued behind restarts or changes
       of lower-numbered instances also waits for those
   * - 0x80g + 0x48
     - ``SG_CONFIG_CHANGE_ERROR``
     - counter
     - 0
     - Config changes refused, and restarts that stopped the list
   * - 0x800 + 0x80g + 8j
     - ``SG_ADMIN_LIST``
     - RW
     - not reset
     - Entry word 0: [0] ``GATE_STATE``, [6:4] ``IPV``, [7] ``IPV_VALID``.
       Word 1 (+4): ``INTERVAL`` in ns
   * - 0x1000 + 0x80g + 8j
     - ``SG_OPER_LIST``
     - RO
     - not reset
     - Same layout, the running list

An ``SG_CTRL`` write takes effect in the first cycle of its access phase,
two cycles before PREADY. A gate lookup issued after that cycle sees every
field of the new value, and one issued in that cycle or earlier sees every
field of the old value. The specification's Stream gates section gives the
cycle of a frame's lookup and the one exception.

FRER recovery
^^^^^^^^^^^^^

*f* is a recovery function (0 to 63).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 16f + 0
     - ``RCV_CTRL``
     - RW
     - 0x00000020
     - [5:0] ``HISTORY_LENGTH`` (frerSeqRcvyHistoryLength, 1 to 32, 0 acts
       as 1 and larger values as 32), [8] ``TAKE_NO_SEQUENCE``, [31:16]
       ``RESET_MS`` (frerSeqRcvyResetMSec, 0 is no timeout)
   * - 16f + 4
     - ``RCV_RESET``
     - WO
     - 0
     - Write 1 to [0] to reset the function (SequenceRecoveryReset)
   * - 16f + 8
     - ``RCV_STATE``
     - RO
     - 0x8000FFFF
     - [15:0] RecovSeqNum, [31] TakeAny
   * - 16f + 12
     - ``RCV_HISTORY``
     - RO
     - 0
     - SequenceHistory, bit *k* for RecovSeqNum − *k*
   * - 0x800 + 32f + 0
     - ``RCV_PASSED``
     - counter
     - 0
     - frerCpsSeqRcvyPassedPackets: frames whose repeated check passes at
       their good end
   * - 0x800 + 32f + 4
     - ``RCV_DISCARDED``
     - counter
     - 0
     - frerCpsSeqRcvyDiscardedPackets: frames whose number was already seen
       inside the window, at their decision or, after a passed decision, at
       their commit
   * - 0x800 + 32f + 8
     - ``RCV_OUT_OF_ORDER``
     - counter
     - 0
     - frerCpsSeqRcvyOutOfOrderPackets: passed frames whose number is behind
       RecovSeqNum or more than one ahead of it
   * - 0x800 + 32f + 12
     - ``RCV_ROGUE``
     - counter
     - 0
     - frerCpsSeqRcvyRoguePackets: frames whose number lies outside the
       window, at their decision or, after a passed decision, at their commit
   * - 0x800 + 32f + 16
     - ``RCV_LOST``
     - counter
     - 0
     - frerCpsSeqRcvyLostPackets: clear history bits shifted out of the
       window by a pass
   * - 0x800 + 32f + 20
     - ``RCV_TAGLESS``
     - counter
     - 0
     - frerCpsSeqRcvyTaglessPackets: frames without an R-tag, at their
       decision
   * - 0x800 + 32f + 24
     - ``RCV_RESETS``
     - counter
     - 0
     - frerCpsSeqRcvyResets: timeouts and writes to ``RCV_RESET``

The frame counters count only frames that their stream filter and stream
gate passed, and each such frame once for its outcome. A frame that its
stream gate discards, or of a blocked stream, leaves every counter and the
state of the function unchanged. The specification's FRER recovery section
gives the rules in full.

With no other recovery counter update waiting, a count made at a decision is
seen by a read whose access phase starts 2 cycles or more after the cycle in
which the decision is registered for the ingress buffer. The counts made at
a commit are seen by a read whose access phase starts 6, 7 and 10 cycles or
more after the frame's end from the ingress buffer, for its first, second
and third count in the order of the offsets above. A read that starts
earlier answers the count as it stood before.

FRER sequence generation
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 4f
     - ``SEQ_GEN[f]``
     - RW
     - 0
     - [15:0] GenSeqNum, the number the next frame of function *f* gets. A
       write of any value sets it to 0 (SequenceGenerationReset)
