Time synchronization core: specification
========================================

``omp_tsync`` is the IEEE 802.1AS time base of the chip. One instance serves
every port. It timestamps gPTP event messages on each port's XGMII, runs the
peer delay exchange of IEEE 802.1AS clause 11 (full-duplex Ethernet, two-step)
on every port, and keeps a local and a synchronized clock. The synchronized
time drives ``ptp_time_i`` of every ``omp_tsn_port``. Ports and registers are
described in the time synchronization core's interface chapter. This page
gives the behaviour and every number that verification needs.

The core is in development. Its units are all built. The sections below say
what the RTL does.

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

While the clock unit is in reset both clocks read zero, the taps' stamps are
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
``ct_eligible``, ``error`` and ``seq_gen_valid``. A frame carries
``CTRL.DOMAIN``, ``CLOCK_ID``, ``CTRL.PTP_TC`` and the port's ``MAC`` as they
stand in the cycle in which the builder takes its request, so a write to them
never splits a frame.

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
``PD_EGRESS_TIMEOUT`` counts. A time-out that the host lowers below the ticks
already counted runs out at the next tick, here and at the Master ports.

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
A record outside that range, or one whose timestamp has 10^9 nanoseconds or
more, counts ``PD_BAD_CORRECTION`` and is dropped. A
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
than 2^-12 (244 ppm) from 1, or a rate ratio job that answers with its error
flag, counts ``PD_NRR_RANGE`` and is not used, and the previous one stays.
The bound is wider than the 200 ppm that two oscillators within 100 ppm of
nominal suggest, because two oscillators at +100 and -100 ppm are
already 200.02 ppm apart (1.0001 / 0.9999), and a bound of exactly 200 ppm
would refuse exactly the links the core is meant for. Then

  meanLinkDelay = ((t4 - t1) × neighborRateRatio - (t3 - t2)) / 2

is computed with the neighborRateRatio in force (1 until the first valid
one). The result is truncated toward minus infinity in 2^-16 ns and held in
40 bits signed, a result outside that range taking its nearest end.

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

In the following, L is ``SYNC_CTRL.LOG_SYNC_INTERVAL`` and one sync interval
is 2^(16 + L) ticks.

Roles
~~~~~

In bridge mode (``CTRL.GRANDMASTER`` clear) the Slave port is the port whose
role is Slave and which is asCapable. In grandmaster mode no port is Slave. A
Master port is a port whose role is Master and which is asCapable. Any change
of these, a change of ``GRANDMASTER`` included, counts as a role change of the
ports concerned. An end station is a bridge with a Slave port and no Master
port.

Slave port
~~~~~~~~~~

A Sync record at the Slave port becomes the waiting Sync, and a Sync already
waiting is dropped. A Follow_Up record pairs with the waiting Sync when both
its sequenceId and its sourcePortIdentity match. Any other Follow_Up is
dropped and counts ``SYNC_FU_NO_MATCH``. The waiting Sync is dropped, and
counts ``SYNC_FU_TIMEOUT``, at the (2^(16 + L) + 1)-th tick after its record,
so it waits between one and two intervals. A pair starts one Sync receipt job
when the Slave's place at the arithmetic unit is free, and otherwise waits in
one place, where a newer pair replaces it. A role change of the Slave port
drops the waiting Sync and the waiting pair, and the answer of a job already
started is dropped when it comes.

.. list-table::
   :header-rows: 1

   * - Sync receipt operand
     - Content
   * - stamp 0
     - the Sync's ingress time in the synchronized clock (S)
   * - stamp 1
     - preciseOriginTimestamp (POT), fraction 0
   * - value 0
     - the Follow_Up's correctionField (c)
   * - value 1
     - meanLinkDelay of the Slave port (D, 0 when not valid)
   * - value 2
     - neighborRateRatio offset of the Slave port (r, 0 when not valid)
   * - value 3
     - cumulativeScaledRateOffset (cum, 0 without the TLV)

The job computes the rateRatio RR = cum + r + floor(cum × r / 2^41), the link
delay in local time D' = D - floor(D × r / 2^41), the grandmaster time at the
Sync's ingress G = POT + c + D' + floor(D' × RR / 2^41), and the offset S - G.
D' is a first-order division by 1 + r. Its error is at most D × r^2 / (1 + r)
plus 2^-16 ns, which is 0.04 ps for a 1 us link at the neighborRateRatio
bound. Each answer without an error flag gives the servo one result, with the
offset, RR, G, and the Sync's synchronized ingress time and step count. An
offset whose seconds are more than 127 apart is still a result, marked far,
with G and RR valid. An answer with its error flag is no result and counts
``SYNC_JOB_ERROR`` at the Slave port.

The Sync receipt time-out counts whole sync intervals from the last result, or
from the port becoming Slave, starting at the tick after. When the count
reaches ``SYNC_TIMEOUT``, ``SYNC_RECEIPT_TIMEOUT`` counts, interrupt bit
``SYNC_TIMEOUT`` is set and the core enters holdover. Holdover is also entered
in bridge mode while no port is Slave and after a change of Slave port, and it
ends at the next result. The Master ports of a bridge send no Syncs while the
Slave is timed out.

Intervals on a loaded link
~~~~~~~~~~~~~~~~~~~~~~~~~~

A Follow_Up can wait behind a maximum frame at every hop, 12.3 us at 1 Gb/s,
4.9 us at 2.5 Gb/s and 1.2 us at 10 Gb/s. Its Sync must still be waiting
when it arrives, and a newer Sync abandons an older one, so the sync interval
must exceed those waits over the hops from the grandmaster. With full
background traffic and up to two hops, the shortest sync interval is 2^-13 s
at 1 Gb/s, 2^-15 s at 2.5 Gb/s and 2^-16 s at 10 Gb/s. The same holds for
the Pdelay_Req interval, whose responses must come back within it.

Master ports
~~~~~~~~~~~~

A grandmaster runs an interval timer from reset that ends an interval every
2^(16 + L) ticks. At each end every Master port sends a Sync. A bridge sends a
Sync on every Master port for each Sync record at its Slave port, except
during a Sync receipt time-out. Each port numbers its Syncs on its own, from
65528 after a reset on ``rst_n``, wrapping. The Sync slot is opened with the
Sync's sequenceId when the Sync is asked for, and the Follow_Up carries the
same sequenceId.

A grandmaster's Follow_Up carries the seconds and nanoseconds of the Sync's
synchronized egress time as preciseOriginTimestamp, its 16-bit fraction as
correctionField, and y saturated to 32 bits as cumulativeScaledRateOffset,
with the other TLV fields zero. y is the grandmaster's own rate against its
local clock, which downstream cores measure their neighborRateRatio against,
so a trimmed grandmaster still corrects a Sync's residence correctly.
The Follow_Up takes y as it stood three cycles before the egress stamp came
back. That delay lets a synchronizer of the clock unit's reset catch up, so a
Follow_Up built as that reset asserts carries the y of before the reset or 0,
never a value sampled while the clock unit's registers were being cleared.

A bridge's Follow_Up needs both its own Sync's egress stamp and the Slave's
answer for the Sync that triggered it. It then runs a Follow_Up job on the
port's own place at the arithmetic unit with E, the Master Sync's local egress
time, N, the Slave Sync's local ingress time, the received correctionField c,
RR and D'. The answer is c + R + floor(R × RR / 2^41) with R = E - N + D'. The
Follow_Up carries the received preciseOriginTimestamp, the answer as
correctionField, RR saturated to 32 bits as cumulativeScaledRateOffset, and the
received TLV fields after it.

Every Slave Sync abandons the older Master exchanges, whether or not new Syncs
are sent. A Sync already waiting at the frame builder when the next trigger
comes is kept, and a trigger that comes while a Follow_Up waits at the builder
sends its Sync after that Follow_Up. If the egress stamp has not come back at
the ``EGRESS_TIMEOUT``-th tick after the Sync was asked for, the exchange is
abandoned and counts ``SYNC_EGRESS_TIMEOUT``. A Sync kept at the builder for
a newer trigger is still the frame that goes out, so its time-out runs on
from its own request and is not restarted by that trigger. A role change
abandons the port's exchange.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - Slave Sync record released
     - Master Sync request
     - 2
   * - Tick that ends an interval
     - grandmaster Sync request
     - 2
   * - Follow_Up record released
     - Sync receipt job (place free)
     - 3
   * - Sync receipt answer
     - result
     - 1
   * - Sync receipt answer
     - Follow_Up job (stamp in)
     - 2
   * - Egress stamp
     - Follow_Up job (answer in)
     - 1
   * - Egress stamp
     - grandmaster Follow_Up request
     - 1
   * - Follow_Up job answer
     - Follow_Up request
     - 1

With eight Master ports whose stamps come back together, the last Follow_Up
job answers at most 190 cycles after its request (see Arithmetic), and the
frame builder offers the Follow_Up within the 256-cycle target unless it is
sending a frame of its own already.

Protocol model
~~~~~~~~~~~~~~

The Sync and Follow_Up exchange at a Slave port has a protocol model
(``make model``) at a 2-bit sequenceId with loss, both time-outs, job errors
and role changes, with two sources. It settled the pairing rules above.
Without the identity check, an upstream whose port identity changes gets a
Follow_Up paired with another port's Sync. Without the replacement of a
waiting Sync, a Follow_Up pairs with a Sync older than the newest. At a 2-bit
sequenceId the model passes with Follow_Up waits of up to three intervals
and fails at four, where a Follow_Up pairs with the Sync four before it after
lost Syncs. The wait of one to two intervals is therefore safe with 16-bit
sequenceIds, given that a source sends at most one Sync an interval and each
Follow_Up within one interval of its Sync, and that a link holds a frame for
at most one interval. The model also assumes that a Sync receipt job answers
within the interval it starts, which the job bound below meets by far.

Servo
-----

In grandmaster mode the servo takes no results, and the host's trim and
local increment writes work as described under Clocks. In bridge mode every
result is judged in this order.

- A result is dropped, and counts ``SERVO_STALE``, when its step count
  differs from the clock's, or while a step of the servo has not yet landed.
  A Sync captured before a step would otherwise measure the step again.
- While holdover is on, results are ignored and not counted, and the rate in
  force stays. A result that the servo took before holdover began still
  completes its step or rate.
- A far result, an offset whose magnitude is above ``STEP_THRESH``
  nanoseconds or is 2^29 ns or more (the servo job's range), steps the
  synchronized clock by
  G - S, computed exactly from the two times. The step clears the sum,
  unlocks and counts ``SERVO_STEPS``. It reaches the clock unit 6 cycles after
  the result. Unless the result was far, y is then set to RR (feed-forward)
  through the servo job with offset and sum zero.
- Otherwise the servo job gives y = RR - floor(kp × o / 2^16) -
  floor(ki × (s + o) / 2^16), which is clamped to ±``RATE_BOUND``. The sum s
  takes s + o unless y was clamped. y is loaded through the increment job, 48
  cycles after the result on an idle arithmetic unit.

One result waits while the servo is busy, and a newer one replaces it. The
servo locks at the first offset within ``LOCK_THRESH`` and unlocks at any
offset above ``UNLOCK_THRESH``, at a step, in holdover, in grandmaster mode
and at a clock reset. Each change of lock sets interrupt bit ``LOCK_CHANGE``
and each change of holdover bit ``HOLDOVER_CHANGE``. A reset on ``rst_n``
never changes the rate or steps the clock by itself.

Gains and thresholds
~~~~~~~~~~~~~~~~~~~~

Let T be the sync interval. With a = kp × T × 2^-41 and b = ki × T × 2^-41 (T
in ns), the offset follows x' = x - a × x - b × (s + x) once y is out of the
clamp and the rate is loaded early in the interval. The defaults give
a = 0.75 and b = 0.30 at 125 ms (L = -3), where the loop's poles are
0.475 ± 0.156j at radius 0.5, so the error halves every interval. A rate
loaded up to half an interval late still leaves the largest pole at 0.79.

.. list-table::
   :header-rows: 1

   * - L
     - ``SERVO_KP``
     - ``SERVO_KI``
     - ``STEP_THRESH``
   * - -3 (reset values)
     - 13,194
     - 5,278
     - 250,000 ns
   * - -13
     - 13,510,656
     - 5,404,672
     - 244 ns
   * - -16
     - 108,085,248
     - 43,237,376
     - 30 ns

The gains scale as kp = 13,194 × 2^(-3 - L) and ki = 5,278 × 2^(-3 - L),
rounded. The step threshold is what ``RATE_BOUND`` slews in four sync
intervals, 4 × ``RATE_BOUND`` × 2^-41 × 10^9 × 2^L ns, 250,000 × 2^(L + 3)
ns at 500 ppm. ``LOCK_THRESH`` (1 ns) and ``UNLOCK_THRESH`` (4 ns) do not
scale. With these values a model of the loop with rateRatios of ±200 ppm
locks within 13 intervals at L = -16 and -13 and within 23 at L = -3, from
any offset below the step threshold, and within 2 after a step.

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
   * - Sync receipt
     - S, POT, c, D, r, cum (see Sync and Follow_Up)
     - offset S - G, RR, D', G, and a far flag. Error if cum or r is outside
       [-2^31, 2^31), D is outside [-2^46, 2^46), POT's nanoseconds are 10^9
       or more, or c + D' + floor(D' × RR / 2^41) is outside [0, 1 s)
   * - Follow_Up
     - E, N, c, RR, D'
     - c + R + floor(R × RR / 2^41) with R = E - N + D'. Error if RR is
       outside [-2^39, 2^39), c outside [-2^62, 2^62) or R outside [0, 2^47)
   * - Servo
     - offset o, RR, sum s, kp and ki
     - y = RR - floor(kp × o / 2^16) - floor(ki × (s + o) / 2^16) and s + o.
       Error if o or s + o is outside [-2^45, 2^45) or RR outside
       [-2^39, 2^39)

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
     - 29
   * - Link delay
     - 16
   * - Increment
     - 17
   * - Sync receipt
     - 36
   * - Follow_Up
     - 21
   * - Servo
     - 18

The divider takes two quotient bits a cycle. With eight ports (18 places) and
every place holding a job, a job that is not urgent waits at most 420 cycles
for its service to start (1 + 8 × 28 + 8 × 20 + 35). Eight Follow_Up jobs and
a Sync receipt job that arrive together while a rate ratio job has just
started are answered within 190 cycles of their arrival (1 + 29 + 8 × 20).
A Sync receipt job that arrives one cycle ahead of eight Follow_Up jobs
would make the last answer 224 cycles, but the Follow_Up jobs of a Sync wait
for that Sync's receipt answer, so they can only meet the next Sync's receipt
job, a whole interval later.

Resets
------

``rst_n`` and ``time_rst_n`` are asynchronous and active low, each released
inside the core two edges after it rises.

A reset on ``rst_n`` alone resets the registers, the taps, the peer delay
units, the frame builders and the arithmetic unit. The clock unit keeps
running with the increments and rate it had, so ``ptp_time_o`` continues
without a jump and the ports see no step.

Such a reset can cut the increment job of a new local increment that the
clock unit has already taken, for example when ``rst_n`` falls just after a
``LOCAL_INC_NS`` write. After every release the servo therefore refreshes
the synchronized increment with one increment job from the clock unit's own
local increment and rate, and loads the answer with that same rate. The
synchronized increment is then ``LOCAL_INC`` times (1 + y) again. With *R*
the first cycle out of reset, the job is issued in cycle *R* + 2, as for a
write set up in cycle *R*, and the new synchronized increment is in force
from edge *R* + 27. A ``LOCAL_INC_NS`` or ``TRIM`` write set up in cycle *R*
takes the place of the refresh, and a later one waits for its answer. If the
clock unit is in reset too, the refresh waits until the servo sees it
running again.

A ``TRIM`` write is not carried over a reset in this way, because its rate
reaches the clock unit only with its job's answer. For a write set up in
cycle *S* the servo asks for the new rate in cycle *S* + 23 on an idle
arithmetic unit, and the trim is dropped if the core enters reset at edge
*S* + 23 or earlier. The clock unit then keeps the rate it had, the refresh
loads that rate again, and ``TRIM`` reads its reset value, so the host must
write it again. For example, with ``rst_n`` falling in cycle *S* + *j*, the
trim is dropped for *j* up to 21 and kept from 22 on.

The clock unit's request registers sample strobes from the registers and
the servo at every edge, and those strobes are reset by ``rst_n``. The ports,
the taps and the servo in turn sample the clock unit's time at every edge.
We therefore take each reset in through two flops of its own that also
assert on the clock, and only their outputs reset the core and the clock
unit. A reset takes effect just after the second edge that samples it low,
so the strobes, the clocks and ``ptp_time_o`` clear at a known edge and
every path from them is timed. A request that was already in a strobe at
that edge is taken by the clock unit at the next one, as without the reset.
Metastability in the first flop can delay the entry by one edge, and a pulse
on either reset must span two rising edges to be seen. The flops have no
clear of their own, so this holds whatever the other reset is doing, also
when one reset falls while the other is already low. At power-up, when both
resets are low from the start, the core and the clock unit therefore enter
reset at the second rising edge, and until then their state and outputs are
unknown. An asynchronous clear while both resets are low would reach
power-up without a clock, but it would also clear the clock unit between
two edges when ``time_rst_n`` falls during a reset on ``rst_n``, and no
logic can tell those two cases apart: the inputs are the same, and the flops
that could remember the difference may power up in any state.

While the core is in reset,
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

The clock registers take the clock unit's reset from its two flops with no
further delay, so that the first access after its release is exact to the
edge. Because that reset changes just after an edge, a write to a staging
register takes effect whole or not at all.

The servo sees the clock unit's reset through two more flops. It stops
following two cycles after the clock unit enters reset and follows again two
cycles after the clock unit restarts. A rate or step that it sends in the
first two cycles is lost in the clock unit's reset. The answer of an
increment job issued before the clock unit restarted is dropped, and so is a
request that still waits for the arithmetic unit when the servo sees the
reset. A ``TRIM`` or local increment written once the clock registers take
writes again is in force after its job, as at any other time.
