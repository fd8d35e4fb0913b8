Time synchronization core: specification
========================================

``omp_tsync`` is the IEEE 802.1AS time base of the chip. One instance serves
every port. It timestamps gPTP event messages on each port's XGMII, runs the
peer delay exchange of IEEE 802.1AS clause 11 (full-duplex Ethernet, two-step)
on every port, and keeps a local and a synchronized clock. The synchronized
time drives ``ptp_time_i`` of every ``omp_tsn_port``. Ports and registers are
described in the time synchronization core's interface chapter. This page
gives the behaviour and every number that verification needs.

The core is in development. The Sync and Follow_Up exchanges and the PI
servo are not built yet. The sections below say what the current RTL does.

Numbers
-------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Use
   * - Clock period
     - 1.876 ns nominal
     - core clock at 533 MHz
   * - Ports
     - 1 to 8, 4 by default
     - ``CFG.num_ports``
   * - Rate ratio window
     - 2 to 8 exchanges
     - ``CFG.window_depth`` is the most the ``PD_CTRL.WINDOW`` field can ask for
   * - Interval tick
     - 8134 cycles (``CFG.tick_cycles``)
     - 2^-16 s of the nominal clock, the unit of every interval and time-out
   * - Byte time
     - 0.8 ns, 3.2 ns, 8 ns
     - at 10, 2.5 and 1 Gb/s
   * - Log intervals
     - -16 to 3
     - log2 seconds of the Pdelay_Req and Sync intervals
   * - neighborRateRatio bound
     - 2^-12 (244 ppm)
     - a measured ratio further from 1 is not used
   * - Local increment at reset
     - 0x1_E041_8937 (1.876 ns in 2^-32 ns)
     - ``LOCAL_INC``
   * - Response target
     - 64 cycles
     - from a trigger to the first word of the message it causes

Formats
-------

Every time is kept in PTP form. The clocks hold 48 bits of seconds, 30 bits
of nanoseconds below 10^9 and 32 bits of fractional nanoseconds. A timestamp
keeps 16 bits of fraction. An interval (a difference of two times, a link
delay, a correction) is a signed count of 2^-16 ns in 64 bits, which is the
unit of correctionField. A rate ratio is kept as its offset from 1 in units
of 2^-41, which is the unit of cumulativeScaledRateOffset, so a ratio of
1 + 100 ppm is the offset 219,902,326. The increment of a clock per cycle has
4 bits of nanoseconds and 32 bits of fraction. A phase has 2 bits of
nanoseconds and 16 bits of fraction.

Clocks
------

The clock unit keeps two clocks. Both restart from zero at a reset on
``time_rst_n`` and are not touched by a reset on ``rst_n``.

- The local clock advances by ``LOCAL_INC`` at every clock edge. It is never
  stepped or slewed. Every protocol timestamp, difference and rate ratio is
  taken in local time.
- The synchronized clock advances by its own increment at every edge. That
  increment is ``LOCAL_INC`` times (1 + y), where y is the rate offset in
  force, truncated to 2^-32 ns. y is 0 after a reset on ``time_rst_n``. The
  synchronized clock can be set or stepped, and it counts its steps in 8 bits
  (wrapping). A set counts as a step.

Cycle *n* starts at clock edge *n*. The clocks are presented to the taps as
the time of edge *n+1*, the edge that takes whatever an input shows in cycle
*n*. ``ptp_time_o`` shows in cycle *n* the seconds and whole nanoseconds of
the synchronized time of edge *n*, in the port's time format (nanoseconds in
the low 30 bits of the 32-bit field).

After ``time_rst_n`` rises, the core's reset synchronizer releases the clock
unit two edges later. Let *R* be the first edge at which the clock unit is out
of reset. The local time of edge *R + k* is *k* times the increment (with a
new increment written by the host taking effect as given under Registers).
The register ``TIME_CAPTURE`` gives both clocks of one edge to the host, so a
testbench can find the zero point from the pins alone.

A set or step asked for in cycle *n* changes the synchronized time of edge
*n + 4* and every later one, and the step count of the same edge. A set
loads the given seconds, nanoseconds and 16 fraction bits (the lower 16
fraction bits become zero). A step adds or subtracts the given value to the
time that edge would otherwise have had. A new rate
asked for in cycle *n* gives the increment used from edge *n + 4* on. These
latencies are fixed. A step and a rate change never meet in the same request
path, so their order is that of their requests.

While ``time_rst_n`` is low both clocks read zero, the taps' stamps are
meaningless and are still delivered, and the clock registers answer PSLVERR
(see the interface chapter).

Timestamps
----------

Each port has a receive tap on ``xgmii_rx_i`` and a transmit tap on
``xgmii_tx_i``. A tap only watches. With each word the PCS gives a clock
enable and a phase. The word is transferred at the edge that ends a cycle
with the enable high, and the phase is the time in nanoseconds from the start
of that word at the XGMII reference plane to that edge, in 2^-16 ns, below one
clock period.

The message timestamp point is the start of the first byte after the start
frame delimiter. A frame is timestamped only if it starts with ``/S/`` (0xFB)
in lane 0 of a word, followed by six preamble bytes and the SFD 0xD5, so the
first byte after the SFD is lane 0 of the next word. A word with SMD-S, SMD-C,
SMD-V or SMD-R in place of the SFD starts an mPacket that both taps skip
whole. The timestamp of a frame whose first data byte is in lane *l* of a word
transferred at the end of cycle *n*, with phase *p*, is

  T(*n*) - *p* + *l* × byte time - ``RX_LATENCY``  (receive)

  T(*n*) - *p* + *l* × byte time + ``TX_LATENCY``  (transmit)

where T(*n*) is the clock's time of edge *n+1* as above, the byte time is
that of the port's speed and the latency registers are per port, in
nanoseconds with 16 fraction bits. The host writes the latencies of the speed
it sets. The result keeps 16 bits of fraction, truncated. Both clocks are
stamped, and the synchronized stamp carries the step count of the same edge.
The phase is subtracted in local units although the PCS measures it in true
time. The error is the phase times the oscillator's offset, below 0.2 ps at
100 ppm.

Receive tap
-----------

The receive tap parses every express frame at word rate. A frame is a gPTP
frame of this core if its destination is 01-80-C2-00-00-0E, bytes 12 and 13
are the EtherType 0x88F7 (untagged), majorSdoId (high nibble of the first PTP
byte) is 1, versionPTP (low nibble of the second) is 2 and domainNumber
equals ``CTRL.DOMAIN``. Every other frame is ignored and not counted. The FCS
is checked over the whole frame. A frame that ends in ``/E/`` or with a bad
FCS counts ``RX_FCS_ERR``.

A frame with a good FCS is judged in this order:

1. A frame shorter (without FCS) than 14 + messageLength, or a messageLength
   shorter than its type's (44 for Sync, 76 for Follow_Up, 54 for the three
   peer delay messages), counts ``RX_SHORT``.
2. messageType 0xB, 0xC and 0xD (Announce, Signaling, Management) are left to
   the host and not counted. Types other than 0x0, 0x2, 0x3, 0x8 and 0xA count
   ``RX_UNKNOWN``.
3. Otherwise the message record is released for one cycle to the port's peer
   delay unit (and later the Sync unit), and the matching receive counter
   counts.

The record holds the messageType, twoStepFlag, sequenceId, sourcePortIdentity,
correctionField, logMessageInterval, the body timestamp (originTimestamp,
preciseOriginTimestamp, requestReceiptTimestamp or responseOriginTimestamp),
requestingPortIdentity, the Follow_Up information TLV (cumulativeScaledRateOffset
and the fields after it, with a valid flag that needs tlvType 3,
lengthField 28, organizationId 00-80-C2 and organizationSubType 1), and the
frame's ingress timestamps in both clocks. The record is released exactly 8
cycles after the cycle in which the word with ``/T/`` is transferred
(``RxReleaseCycles``).

Transmit tap and egress slots
-----------------------------

Each port has three egress slots, for Sync, Pdelay_Req and Pdelay_Resp. The
unit that sends the event message opens the slot with the message's
sequenceId before it asks for the frame, and closes it when the timestamp
comes back or its time-out runs out. The transmit tap parses every express
frame as the receive tap does (destination, EtherType, majorSdoId, version,
domain). When such a frame ends with ``/T/`` and no ``/E/``, and its
messageType is one of the three and its sequenceId equals that of the open
slot of its type, the tap returns the frame's egress timestamps to that slot
for one cycle, exactly 8 cycles after the cycle in which the word with ``/T/``
is transferred (``TxStampCycles``), if the slot is then still open with the
same sequenceId. The slot's owner may have given up on the frame and opened
the slot for its next exchange in the meantime, and that exchange must not
take the old frame's stamp. Such a frame counts ``TX_UNMATCHED`` instead.
An event message of the three types that finds its slot closed or another
sequenceId counts ``TX_UNMATCHED``. The FCS is not checked, because the port
computes it.

A PTP message sent in a preemptable class is skipped by the tap, so its
timestamp never comes back and its exchange ends by time-out. The PTP class
``CTRL.PTP_TC`` must be an express class of every port.

Message frames
--------------

Each port has a frame builder that sends the core's messages on ``msg_req_o``
in the port's fabric transmit format. Frames have no padding and no FCS, the
port adds both. The metadata of the first word is ``tc`` = ``CTRL.PTP_TC``,
``len_valid`` = 1, ``len`` = 14 + messageLength, and zero for
``ct_eligible``, ``error`` and ``seq_gen_valid``.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 5
     - destination 01-80-C2-00-00-0E
   * - 6 to 11
     - the port's ``MAC``
   * - 12, 13
     - 0x88F7
   * - 14
     - 0x10 + messageType
   * - 15
     - 0x12 (versionPTP 2, minorVersionPTP 1)
   * - 16, 17
     - messageLength: 44 (Sync), 76 (Follow_Up), 54 (the peer delay messages)
   * - 18
     - ``CTRL.DOMAIN``
   * - 19
     - 0 (minorSdoId)
   * - 20, 21
     - flags: 0x02, 0x08 for Sync and Pdelay_Resp (twoStepFlag and
       ptpTimescale), 0x00, 0x08 for the others
   * - 22 to 29
     - correctionField
   * - 30 to 33
     - 0
   * - 34 to 43
     - sourcePortIdentity: ``CLOCK_ID`` and the port number (port index + 1)
   * - 44, 45
     - sequenceId
   * - 46
     - controlField: 0 (Sync), 2 (Follow_Up), 5 (the others)
   * - 47
     - logMessageInterval, from the requesting unit: ``SYNC_CTRL`` interval for Sync and Follow_Up,
       the port's ``PORT_CTRL.LOG_PDELAY_INTERVAL`` for Pdelay_Req, 0x7F for Pdelay_Resp and
       Pdelay_Resp_Follow_Up
   * - 48 on
     - body

The bodies are those of IEEE 802.1AS: ten zero bytes for Sync (two-step), the
preciseOriginTimestamp and the Follow_Up information TLV for Follow_Up
(tlvType 3, lengthField 28, organizationId 00-80-C2, subtype 1, then
cumulativeScaledRateOffset, gmTimeBaseIndicator, lastGmPhaseChange and
scaledLastGmFreqChange), twenty zero bytes for Pdelay_Req, and a timestamp
followed by the requestingPortIdentity for Pdelay_Resp and
Pdelay_Resp_Follow_Up. Multi-byte fields are big-endian.

The builder takes one request at a time from three sources in a fixed order:
the peer delay responder first, then the Sync unit, then the peer delay
initiator. It acknowledges a request in the cycle it takes it, and offers the
first word in the next cycle. At least one cycle separates the last word of
one frame from the first word of the next. A frame is never interleaved with another and
every word of it is offered in order, with ``valid`` held while ``ready`` is
low.

Peer delay
----------

Every port whose role is not Disabled runs the peer delay initiator and
responder. A Disabled port sends nothing, answers nothing and keeps its
results invalid.

Responder
~~~~~~~~~

A Pdelay_Req record opens the Pdelay_Resp slot with its sequenceId and asks
for a Pdelay_Resp carrying the same sequenceId, the request's
sourcePortIdentity as requestingPortIdentity, the seconds and nanoseconds of
the request's ingress time t2 as requestReceiptTimestamp, and the fraction of
t2 (2^-16 ns) as correctionField. When the Pdelay_Resp's egress time t3 comes
back, the responder asks for a Pdelay_Resp_Follow_Up with t3 and its fraction
in the same way. A newer Pdelay_Req abandons a response in progress, and a
request still waiting at the frame builder is replaced by the newer one. If
t3 has not come back at the ``PD_CTRL.EGRESS_TIMEOUT``-th tick after the
builder took the Pdelay_Resp, the response is abandoned and
``PD_EGRESS_TIMEOUT`` counts.

Initiator
~~~~~~~~~

The initiator starts an exchange at the first tick after the port leaves
Disabled and then every 2^(16 + ``PORT_CTRL.LOG_PDELAY_INTERVAL``) ticks. An exchange
takes the next sequenceId (65528 first after a reset on ``rst_n``, so that
every run crosses the wrap after eight exchanges, then wrapping from 65535 to
0), opens the Pdelay_Req slot and asks for a Pdelay_Req. Its egress time
is t1. A Pdelay_Req still waiting at the frame builder when
the next exchange starts is replaced by the new one, with the interval
register's value at that start.

A Pdelay_Resp record matches the open exchange if its sequenceId is the
exchange's and its requestingPortIdentity is this port's (``CLOCK_ID`` and
port number). Its ingress time is t4, and t2 is its requestReceiptTimestamp
plus its correctionField. A Pdelay_Resp_Follow_Up matches if its sequenceId
and requestingPortIdentity match and its sourcePortIdentity is that of the
Pdelay_Resp. t3 is its responseOriginTimestamp plus its correctionField. The
core takes a correctionField of a Pdelay_Resp or Pdelay_Resp_Follow_Up only
within 0 to 65535 (below 1 ns, the fraction that a two-step responder sends).
A record outside that range counts ``PD_BAD_CORRECTION`` and is dropped. A
response or follow-up that matches no open exchange, or comes from this
core's own clock identity, counts ``PD_NO_MATCH`` and is dropped. A second
Pdelay_Resp to one request counts ``PD_MULTIPLE`` and clears asCapable.
Responses are matched against the last exchange until the next one starts,
so a second response that comes after the exchange completed is counted as
well. If it comes before, the exchange gives no result and is not counted as
lost. The second responder's Pdelay_Resp_Follow_Up then counts
``PD_NO_MATCH``, because it comes from another port than the Pdelay_Resp the
exchange took.

When t1 to t4 are known the exchange is complete. Its (t3, t4) pair goes into
the rate ratio window. Once the window holds at least two pairs,
neighborRateRatio is computed from the newest and the oldest of the last
``PD_CTRL.WINDOW`` pairs as (t3new - t3old) / (t4new - t4old). A ratio more
than 2^-12 (244 ppm) from 1 counts ``PD_NRR_RANGE`` and is not used, and the previous
one stays. The bound is wider than the 200 ppm that two oscillators within
100 ppm of nominal suggest, because two oscillators at +100 and -100 ppm are
already 200.02 ppm apart (1.0001 / 0.9999), and a bound of exactly 200 ppm
would refuse exactly the links the core is meant for. Then

  meanLinkDelay = ((t4 - t1) × neighborRateRatio - (t3 - t2)) / 2

is computed with the neighborRateRatio in force (1 until the first valid
one). The result is truncated toward minus infinity in 2^-16 ns.

An exchange that has not completed when the next one starts counts
``PD_LOST``, and so does one whose t1 has not come back by then (which also
counts ``PD_EGRESS_TIMEOUT``). The count of consecutive lost exchanges is
cleared by a complete exchange.

Protocol model
~~~~~~~~~~~~~~

The peer delay exchange and the unit's jobs have protocol models
(``make model``). The exchange model has an initiator, a responder and an
optional second responder that answers at once, the frame builders, the
taps, lossy links that keep their order, role changes on both sides and
records addressed to another port or from the core's own clock, with a
2-bit sequenceId. The job model runs the unit's job sequence against its
place in the arithmetic unit, one rule a cycle. Both pass. The second
responder's variant is cut down to links one frame deep, ``ALLOWED_LOST`` 0,
no bad corrections, no role changes of the responders and no progress check,
because the full model did not finish within five minutes. The models rest
on these rules, which the unit follows:

- A sequenceId is reused only after 65,536 exchanges, and matching assumes
  that no frame, record or stamp of an exchange is still in flight by then
  (about 1 s at the shortest interval).
- A stamp is checked against its slot again when it returns. Without that, an
  exchange takes the t1 of the previous Pdelay_Req if the next exchange starts
  or the role changes within the eight cycles between that frame's ``/T/``
  and its stamp.
- The Pdelay_Resp_Follow_Up's sourcePortIdentity is checked. Without that, a
  second responder's t3 is paired with the first responder's t2 and t4.
- The correction range is judged after the match, so each record counts
  exactly one of ``PD_NO_MATCH``, ``PD_BAD_CORRECTION`` and ``PD_MULTIPLE``. A
  Pdelay_Resp_Follow_Up after its exchange completed, or a second one, counts
  ``PD_NO_MATCH``. Records that arrive while the port is Disabled are not
  counted by the peer delay unit.
- A change of role or speed withdraws a request still waiting at the frame
  builder, which is safe because the builder copies a request when it
  acknowledges it.
- A completion while jobs are out waits in one place, and a newer completion
  replaces it. Because every interval is longer than the worst job wait, an
  exchange's link delay job never runs on the next exchange's times.

asCapable
~~~~~~~~~

A port is asCapable after a complete exchange whose meanLinkDelay is at most
``PD_DELAY_THRESH`` (nanoseconds). It stops being asCapable when the count of
consecutive lost exchanges exceeds ``PD_CTRL.ALLOWED_LOST``, when an exchange
has more than one response, when a meanLinkDelay exceeds the threshold (which
counts ``PD_DELAY_HIGH``), and when the role or speed changes. Each change of
asCapable sets the port's interrupt bit.

Changes of role and speed
~~~~~~~~~~~~~~~~~~~~~~~~~

A write that changes a port's role or speed abandons the port's open
exchanges, closes its slots, clears its window and lost count, sets
neighborRateRatio back to 1 (invalid) and meanLinkDelay to invalid. A result
of a job that was in flight is dropped. The next exchange starts at the next
tick if the new role is not Disabled.

Sync and Follow_Up
------------------

The Sync unit is not built yet. Its protocol model (``make model``) settled
these rules, which the unit will follow.

- A Follow_Up is paired only with the Sync waiting at the Slave port, and
  only if both its sequenceId and its sourcePortIdentity equal that Sync's.
  Any other Follow_Up is dropped and counted. Without the identity check, an
  upstream whose port identity changes gets a Follow_Up paired with another
  port's Sync.
- A Sync received at the Slave port replaces the one waiting, which is
  abandoned, so a Follow_Up never pairs with a Sync older than the newest.
- The Follow_Up receipt time-out drops the waiting Sync one sync interval
  after its receipt. A Sync must never wait as long as the upstream takes to
  wrap its sequenceId. At a 2-bit sequenceId the model passes with waits of
  up to three intervals and fails at four, where a Follow_Up pairs with the
  Sync four before it after lost Syncs. This assumes that a source sends at
  most one Sync an interval and each Follow_Up within one interval of its
  Sync, and that a link holds a frame for at most one interval.
- A pair whose Sync receipt job cannot start yet waits in one place, and a
  newer pair replaces it. A role change of the Slave port drops the waiting
  Sync and any waiting pair. A job already in the arithmetic unit cannot be
  withdrawn, so its answer is dropped when it comes. The Sync receipt job
  must answer well within one sync interval.
- The Sync receipt time-out counts sync intervals from the last result the
  servo took, or from the port becoming Slave. After the time-out the servo
  enters holdover. It also enters holdover when the port leaves the Slave
  role, and leaves holdover at the next result. A job answered with its
  error flag is not a result.

Arithmetic
----------

Every multiply and divide of the core runs in the shared arithmetic unit. A
requester holds a job until its answer, and has at most one job at a time, so
the unit keeps one place per requester. Sync receipt and Follow_Up jobs are
served first. Among the others, and among themselves, jobs are served in
arrival order, ties going to the lower requester index. A job in service is
not preempted.

Time differences are exact. The seconds fields of two timestamps may differ
by at most 127, and a job whose operands differ by more answers with its
error flag.

.. list-table::
   :header-rows: 1

   * - Job
     - Operands
     - Result
   * - Rate ratio
     - t3new, t3old, t4new, t4old
     - (dt3 - dt4) / dt4 in 2^-41 as below. Error if dt4 is not positive or
       the offset is not below 2^31 in magnitude
   * - Link delay
     - t4, t1, t3, t2, neighborRateRatio offset r
     - ((t4 - t1) + floor((t4 - t1) × r / 2^41) - (t3 - t2)) >> 1 in 2^-16 ns,
       the shift arithmetic. Error if t4 - t1 or t3 - t2 is negative or not
       below 2^47, or r is outside [-2^31, 2^31)
   * - Increment
     - local increment, rate offset y
     - increment + floor(increment × y / 2^41). Error if y is outside
       [-2^33, 2^33) or the result does not fit in 36 bits

The divider keeps 32 significant bits of dt4. With L the bit length of dt4
and s = max(L - 32, 0), the answer is (dt3 - dt4) × 2^(41 - s) divided by
dt4 >> s, truncated toward zero. The numerator is exact. The error of the
shortened divisor is below 2^-31 of the offset, so below 10^-12 for every
offset the core accepts. An answer with its error flag carries zero values.

A job enters service two cycles after its requester raises ``valid`` on an
idle unit. Back to back, the next job's operands are taken in the cycle
before the previous job's answer, so jobs follow each other one cycle
sooner than their service time.

.. list-table::
   :header-rows: 1

   * - Job
     - Cycles from the start of service to the answer
   * - Rate ratio
     - 45
   * - Link delay
     - 25
   * - Increment
     - 21

With eight ports and every place holding a job, a job that is not urgent
waits at most 362 cycles for its service to start, which is eight rate ratio
jobs and the urgent places ahead of it. The Sync path's jobs will raise this
bound, and the Sync section will give the new figure.

Resets
------

``rst_n`` and ``time_rst_n`` are asynchronous and active low, each released
inside the core two edges after it rises.

A reset on ``rst_n`` alone resets the registers, the taps, the peer delay
units, the frame builders and the arithmetic unit. The clock unit keeps
running with the increments and rate it had, so ``ptp_time_o`` continues
without a jump and the ports see no step. While the core is in reset,
``apb_rsp_o.pready`` is low and ``msg_req_o.valid`` is low. A frame that a
builder was sending when the reset came is cut. The builder never lets ``valid``
drop inside a frame otherwise, and a fabric that sees a ``first`` word while a
frame from the core is unfinished must end that frame with error. After the reset every message stream starts again with a
first word, and every register holds its reset value except those that read
the clock unit.

A reset on ``time_rst_n`` alone restarts both clocks from zero with the
increment of its reset value and y = 0, and clears the step count. A rate
job that was in flight when it came is dropped, so y stays 0 until the host
trims again. The rest
of the core runs on. A set of the synchronized clock by the host then gives it
its time again.
