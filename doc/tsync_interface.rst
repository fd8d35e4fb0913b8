Time synchronization core: interface
====================================

This page describes what is seen at the ports and registers of
``omp_tsync``. The behaviour behind them is in the time synchronization
core's specification. Everything here is meant to be enough to drive and
check the core from its pins.

Parameters
----------

The top takes one configuration struct and the request and response structs
as type parameters. The defaults are those of ``omp_ts_pkg`` and
``omp_pkg``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``OmpTsDefaultCfg``
     - ``num_ports`` (1 to 8, default 4), ``window_depth`` (2 to 8, default
       8), ``tick_cycles`` (default 8134) and ``clock_period_ps`` (default
       1876)
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``omp_apb_req_t``, ``omp_apb_rsp_t``
     - APB4 request and response, the port's types
   * - ``msg_req_t``, ``msg_rsp_t``
     - ``omp_fab_tx_req_t``, ``omp_fab_tx_rsp_t``
     - Message stream, the port's fabric transmit types
   * - ``xgmii_t``
     - ``omp_xgmii_t``
     - 32 data and 4 control bits

Ports
-----

Every port-indexed signal is an array over ``CFG.num_ports``. Element *p*
belongs to port *p*, whose portNumber on the wire is *p* + 1.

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
     - Reset of the core without its clock unit, active low, asynchronous
       and taken in on the clock
   * - ``time_rst_n``
     - in
     - 1
     - Reset of the clock unit, active low, asynchronous and taken in on the
       clock
   * - ``apb_req_i`` / ``apb_rsp_o``
     - in / out
     - struct
     - APB4 slave: PSEL, PENABLE, PWRITE, PADDR[15:0], PWDATA, PSTRB, PPROT /
       PRDATA, PREADY, PSLVERR
   * - ``ptp_time_o``
     - out
     - 80
     - Synchronized time, seconds [79:32] and nanoseconds [31:0] below 10^9,
       to ``ptp_time_i`` of every port
   * - ``msg_req_o`` / ``msg_rsp_i``
     - out / in
     - struct per port
     - Message frames to the port's transmit stream, and ready
   * - ``xgmii_tx_i``
     - in
     - 36 per port
     - Transmit XGMII between the port and its PCS
   * - ``tx_ce_i``
     - in
     - 1 per port
     - Transmit clock enable from the PCS
   * - ``tx_phase_i``
     - in
     - 18 per port
     - Phase of the transmit word, 2 bits of ns and 16 bits of 2^-16 ns
   * - ``xgmii_rx_i``
     - in
     - 36 per port
     - Receive XGMII from the PCS
   * - ``rx_ce_i``
     - in
     - 1 per port
     - Receive clock enable from the PCS
   * - ``rx_phase_i``
     - in
     - 18 per port
     - Phase of the receive word
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits

Synchronized time
~~~~~~~~~~~~~~~~~

``ptp_time_o`` shows in cycle *n* the seconds and whole nanoseconds of the
synchronized time of edge *n*, the edge that starts the cycle. The
nanoseconds sit in the low 30 bits of the 32-bit field and the two bits above
them are zero. It is registered and changes at every edge, by a step of the
synchronized clock as well.

XGMII taps
~~~~~~~~~~

The taps only watch. ``xgmii_tx_i`` is the word the port presents to its PCS
and ``xgmii_rx_i`` the word the PCS gives to the port, with the lanes and
codes of the port's XGMII (lane *n* is ``data[8n+7:8n]`` with ``ctrl[n]``).
A word is transferred at the edge that ends a cycle in which its enable is
high, and the tap looks at no word in a cycle with the enable low. This is
the same enable the port receives, so the tap sees exactly the words the PCS
takes or gives.

The phase is valid with the enable. It is the time from the start of the word
at the XGMII reference plane to the edge that transfers it, in 2^-16 ns, and
is below one clock period. For example, a word that started 0.5 ns before the
edge has a phase of 0x08000. The specification's Timestamps section gives how
the phase enters a timestamp.

Message streams
~~~~~~~~~~~~~~~

Each port has one message stream in the port's fabric transmit format, which
the fabric merges into that port's transmit stream at a frame boundary. A
word moves when ``valid`` and ``ready`` are both high. Frames carry neither
padding nor FCS, and ``bytes`` counts the valid bytes of the last word. The
metadata of the first word is ``tc`` = ``CTRL.PTP_TC``, ``len_valid`` = 1,
``len`` = 14 + messageLength, and zero for ``ct_eligible``, ``error`` and
``seq_gen_valid``. ``room`` is not used by the core.

A frame is never interleaved with another. Once the first word of a frame is
offered, ``valid`` stays high and every field is held until the word is
taken, and the words that follow are offered back to back until the last
one. The specification's Message frames section gives the content.

Pin timing
~~~~~~~~~~

Every port but ``clk`` is timed against ``clk``. The PCS, the fabric, the APB
master and the interrupt controller are given 30% of the period on their side
of a pin, as the port assumes of them, so an input arrives 30% into the cycle
and an output must settle 30% before the next edge.

``ptp_time_o`` and the tap inputs (``xgmii_tx_i``, ``tx_ce_i``,
``tx_phase_i``, ``xgmii_rx_i``, ``rx_ce_i`` and ``rx_phase_i``) are different,
because they run across the chip to and from the ports and their PCS. The
period is split as in the port: the sending block has 35% from its clock
edge to its pin, the route and the clock skew between the two blocks have
45%, and the receiving block has 20% from its pin to its registers. The
sender gets the larger share because its own clock tree takes about 250 ps
of it before the register launches. A PCS that drives the tap inputs must
therefore launch them from registers within 35% of the period.

.. list-table::
   :header-rows: 1

   * - Port
     - Latest change at the pin
     - Earliest change at the pin
     - Load or driver
   * - Other inputs
     - 30% (563 ps) after the edge
     - 5% (94 ps) after the edge
     - Driven by a BUFx2
   * - Tap inputs
     - 80% (1501 ps) after the edge
     - 5% (94 ps) after the edge
     - Driven by a BUFx2
   * - Other outputs
     - 70% (1313 ps) after the edge
     - 5% (94 ps) after the edge
     - 2 fF
   * - ``ptp_time_o``
     - 35% (657 ps) after the edge
     - 5% (94 ps) after the edge
     - 38 fF

``ptp_time_o`` comes straight from the clock unit's ``ptp_time_q``. It splits
at the pin into one branch per port, each taken as 50 um of wire ending in a
repeater, so the load is that of four branches at the default size. The taps
take ``xgmii_tx_i`` into the frame tracker's input register with only the
enable in front of it. The hold budget of 5% holds across the route as long
as the clock skew between the blocks stays below the route's shortest delay,
which is left to the chip's own timing. The ports take that shortest delay
as 10% of the period, so they time ``ptp_time_i`` as changing no earlier than
15% after the edge.

Resets
------

Each reset alone is taken in on the clock, so that ``ptp_time_o`` and the
requests to the clock unit change only at clock edges. If ``rst_n`` falls in
cycle *m*, the core works normally in cycles *m* and *m* + 1 and is in reset
from cycle *m* + 2. If ``time_rst_n`` falls in cycle *m*, the clock unit
works normally in cycles *m* and *m* + 1 and is in reset from cycle *m* + 2
in the same way. When a reset falls close to edge *m* + 1 it may take effect
a cycle later. This holds whatever the other reset is doing, so
``ptp_time_o`` and every output change only at rising edges while the clock
runs. A pulse on either reset must span two rising edges. At power-up both
resets must be held low for at least two rising edges, and every output is
unknown until the second one. Each reset is released inside the core two
clock edges after it rises, so in the third cycle after ``rst_n`` rises an
APB access offered in that cycle is taken.

A transfer at the ports in cycles *m* and *m* + 1 behaves as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - Cycles *m* and *m* + 1
     - From cycle *m* + 2 until the release
   * - APB
     - An access with PREADY high in these cycles completes. A write whose
       first access cycle is *m* or *m* + 1 never completes, and the reset
       clears the register it wrote. A write to ``LOCAL_INC_NS`` or
       ``TIME_CMD`` whose first access cycle is *m* still reaches the clock
       unit, and one in *m* + 1 does not.
     - PREADY is low, so no transfer completes
   * - ``msg_req_o`` / ``msg_rsp_i``
     - A word with ``valid`` and ``ready`` high is taken as usual
     - ``valid`` is low, and the frame in progress is cut

A reset on ``rst_n`` resets everything but the clock unit. Until it is
released:

* ``apb_rsp_o.pready`` is low, so no APB transfer completes;
* every ``msg_req_o[p].valid`` is low;
* ``irq_o`` is low;
* ``ptp_time_o`` runs on at the rate it had, without a step.

A frame that a message stream was sending when the core entered reset is
cut. That is the one case in which a frame of the core ends without its last
word. A fabric that sees a ``first`` word while a frame from the core is
unfinished must end the unfinished frame with error. After the reset every stream starts
again with a first word. Every register holds its reset value, except those
that read the clock unit, which read what the clock unit holds.

A reset on ``time_rst_n`` restarts both clocks from zero with the reset
increment and a rate offset of 0, and clears the step count. While the clock
unit is in reset the clock registers answer PSLVERR (see below), and the
rest of the core runs on. When ``time_rst_n`` alone falls in cycle *m*, the
ports see the following.

.. list-table::
   :header-rows: 1

   * - Port
     - Cycles *m* and *m* + 1
     - From cycle *m* + 2 until the clock unit restarts
   * - ``ptp_time_o``
     - Counts on as usual
     - Reads 0
   * - APB, clock registers
     - An access whose first access cycle is *m* or *m* + 1 is taken. A
       request that it makes of the clock unit (``LOCAL_INC_NS``, ``TRIM``
       or ``TIME_CMD``) is lost in the reset
     - An access whose first access cycle is here answers PSLVERR

For example, if ``time_rst_n`` falls 95% of the way into cycle 338,
``ptp_time_o`` counts on in cycles 338 and 339 and reads 0 from cycle 340 on.
It goes to 0 at edge 340, as it would change at any other edge.

Registers
---------

The APB slave decodes 16 address bits. Every register is 32 bits wide and
word aligned. Unused bits read as zero and ignore writes. PSTRB and PPROT are
ignored, and PADDR[1:0] too.

Access
~~~~~~

A transfer has its setup phase in cycle *S* and its access phase in cycles
*S* + 1 to *S* + 3. The address and write data are decoded in the setup
phase. Cycle *S* + 1 is the first access cycle. In it a write takes effect,
so the register holds the new value from edge *S* + 2 on, and a read samples
the register as it stands in that cycle. PREADY is high in *S* + 3, the
access completes with exactly two wait states, and PSLVERR is valid with
PREADY.

* An address that decodes to nothing answers PSLVERR, for reads and writes.
  So does every address of a port page at or beyond ``CFG.num_ports``.
* A write of a value that the register refuses answers PSLVERR and changes
  nothing. The refusals are given with each register.
* A write to a read-only register is ignored without error.
* While the clock unit is in reset every access to 0x040 to 0x098 answers
  PSLVERR, and a write there changes nothing. The state of the clock unit's
  reset in the first access cycle decides.
* Counters are 32 bits, read only, and stop at 0xFFFFFFFF. A write of any
  value clears a counter. An event in the first access cycle of the clearing
  write is counted, so the counter then reads 1.
* A port counter includes an event from the second edge after the event's
  cycle. A read whose first access cycle directly follows the event does not
  show it yet.
* ``IRQ_STATUS`` bits are set by their events and cleared by writing 1. An
  event in the first access cycle of the clearing write leaves the bit set.
* A read of the low word of ``SYNC_INC``, ``RATE``, ``OFFSET``,
  ``RATE_RATIO`` or a port's ``LINK_DELAY`` latches the high word, and the
  next read of that high word returns the latched value, so the two halves
  belong together. A read of the high word without such a latch returns the
  live value.

The strobes to the clock unit and the servo (``inc_load``, ``trim`` and
``host_step``) are asserted for one cycle, in cycle *S* + 2, the cycle after
the first access cycle. A host set or step written with its first access
cycle *S* + 1 is therefore asked for in cycle *S* + 2 and changes the
synchronized time of edge *S* + 6, by the specification's latency of four
edges. A new local increment is taken with the same latency, so the local
clock advances by it from edge *S* + 6 on. The synchronized increment
follows it through an increment job, from edge *S* + 27 on an idle
arithmetic unit, and until then the two clocks run at different rates with y
unchanged. When a reset on ``rst_n`` cuts that job, the servo asks for it
again after the release, as the specification's Resets section describes.

Requests that meet
~~~~~~~~~~~~~~~~~~

* A counter event and a clearing write in the same cycle leave the counter at
  1, and an ``IRQ_STATUS`` event and a clear of the same bit leave it set.
* A ``TRIM`` write is taken even while the servo still works on the previous
  trim. The synchronized clock ends with the rate of the last ``TRIM``
  written, unless a reset on ``rst_n`` drops it before its rate reaches the
  clock unit (see the specification, Resets). Whether an earlier value is in
  force for a time in between is not defined.
* A ``TIME_CAPTURE`` takes both clocks and the step count of one edge. If a
  step of the synchronized clock lands on that edge, the captured time and
  ``CAP_STEPS`` both include it, and if it lands later neither does, so a
  capture is always consistent with its step count.
* A ``LOCAL_INC_NS`` write uses the ``LOCAL_INC_FRAC`` staged since the last
  load. Without such a write the fraction in force is kept.
* Two host steps are always at least four cycles apart, because each takes a
  whole APB transfer, so they reach the clock in the order written.

Map
~~~

Addresses are byte addresses. The global page is at 0x000 and port *p*'s page
at 0x100 × (*p* + 1), up to 0x800 for port 7.

Global page
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4F4D5453
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00000001
     - [31:16] major, [15:0] minor
   * - 0x008
     - ``CTRL``
     - RW
     - 0x00070000
     - [0] ``GRANDMASTER``, [15:8] ``DOMAIN`` (domainNumber), [18:16]
       ``PTP_TC`` (traffic class of the message streams)
   * - 0x00C
     - ``CLOCK_ID_HI``
     - RW
     - 0
     - clockIdentity [63:32], the first byte on the wire in [31:24]
   * - 0x010
     - ``CLOCK_ID_LO``
     - RW
     - 0
     - clockIdentity [31:0]
   * - 0x014
     - ``SYNC_CTRL``
     - RW
     - 0x000000FD
     - [7:0] ``LOG_SYNC_INTERVAL``, signed, -16 to 3. Another value is
       refused
   * - 0x018
     - ``PD_CTRL``
     - RW
     - 0x00000430 + ``CFG.window_depth``
     - [3:0] ``WINDOW`` (exchanges in the rate ratio window, 2 to
       ``CFG.window_depth``), [7:4] ``ALLOWED_LOST``, [15:8]
       ``EGRESS_TIMEOUT`` in ticks (1 to 255). A ``WINDOW`` or
       ``EGRESS_TIMEOUT`` outside its range is refused
   * - 0x01C
     - ``PD_DELAY_THRESH``
     - RW
     - 10000
     - meanLinkDelay threshold of asCapable in ns
   * - 0x020
     - ``RATE_BOUND``
     - RW
     - 1099511628
     - Bound on the magnitude of the rate offset y in 2^-41, at most
       2199023256 (1000 ppm). A larger value is refused. The reset value is
       500 ppm
   * - 0x024
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit *p* (below ``CFG.num_ports``): port *p*'s asCapable changed.
       [8] ``LOCK_CHANGE``: the servo's lock state changed. [9]
       ``HOLDOVER_CHANGE``: the servo entered or left holdover. [10]
       ``SYNC_TIMEOUT``: a port's Sync receipt time-out ran out
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``

Clock registers
^^^^^^^^^^^^^^^

These registers read and drive the clock unit. Every access to them answers
PSLVERR while the clock unit is in reset.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x040
     - ``LOCAL_INC_FRAC``
     - RW
     - 0xE0418937
     - Read: the fraction of the local increment in force, in 2^-32 ns.
       Write: staged for the next ``LOCAL_INC_NS`` write
   * - 0x044
     - ``LOCAL_INC_NS``
     - RW
     - 0x00000001
     - [3:0] whole ns of the local increment in force. A write loads the
       increment {``NS``, staged fraction}
   * - 0x048
     - ``SYNC_INC_FRAC``
     - RO
     - 0xE0418937
     - Fraction of the synchronized clock's increment, 2^-32 ns
   * - 0x04C
     - ``SYNC_INC_NS``
     - RO
     - 0x00000001
     - [3:0] whole ns of the synchronized clock's increment
   * - 0x050
     - ``RATE_LO``
     - RO
     - 0
     - Rate offset y in force, bits [31:0], 2^-41
   * - 0x054
     - ``RATE_HI``
     - RO
     - 0
     - [7:0] bits [39:32] of y, which is signed
   * - 0x058
     - ``TRIM``
     - RW
     - 0
     - Signed rate offset of the synchronized clock in grandmaster mode, in
       2^-41. Refused unless ``GRANDMASTER`` is set and the magnitude is at
       most ``RATE_BOUND``. Reads give the last value taken
   * - 0x05C
     - ``STEP_COUNT``
     - RO
     - 0
     - [7:0] steps and sets of the synchronized clock, wrapping
   * - 0x060
     - ``TIME_CAPTURE``
     - WO
     - 0
     - A write of any value captures both clocks and the step count at the
       edge that ends the write's first access cycle. Reads give 0
   * - 0x064
     - ``CAP_LOCAL_SEC_HI``
     - RO
     - 0
     - [15:0] captured local seconds [47:32]
   * - 0x068
     - ``CAP_LOCAL_SEC_LO``
     - RO
     - 0
     - Captured local seconds [31:0]
   * - 0x06C
     - ``CAP_LOCAL_NS``
     - RO
     - 0
     - [29:0] captured local nanoseconds
   * - 0x070
     - ``CAP_LOCAL_FRAC``
     - RO
     - 0
     - [15:0] captured local fraction, 2^-16 ns
   * - 0x074
     - ``CAP_SYNC_SEC_HI``
     - RO
     - 0
     - [15:0] captured synchronized seconds [47:32]
   * - 0x078
     - ``CAP_SYNC_SEC_LO``
     - RO
     - 0
     - Captured synchronized seconds [31:0]
   * - 0x07C
     - ``CAP_SYNC_NS``
     - RO
     - 0
     - [29:0] captured synchronized nanoseconds
   * - 0x080
     - ``CAP_SYNC_FRAC``
     - RO
     - 0
     - [15:0] captured synchronized fraction, 2^-16 ns
   * - 0x084
     - ``CAP_STEPS``
     - RO
     - 0
     - [7:0] step count of the captured edge
   * - 0x088
     - ``SET_SEC_HI``
     - RW
     - 0
     - [15:0] seconds [47:32] of the staged time
   * - 0x08C
     - ``SET_SEC_LO``
     - RW
     - 0
     - Seconds [31:0] of the staged time
   * - 0x090
     - ``SET_NS``
     - RW
     - 0
     - [29:0] nanoseconds of the staged time. A value of 10^9 or more is
       refused
   * - 0x094
     - ``SET_FRAC``
     - RW
     - 0
     - [15:0] fraction of the staged time, 2^-16 ns
   * - 0x098
     - ``TIME_CMD``
     - WO
     - 0
     - 1 sets the synchronized clock to the staged time, 2 steps it forward
       by the staged time, 3 steps it backward by it. Refused unless
       ``GRANDMASTER`` is set, or while ``SET_NS`` holds 10^9 or more, and
       every other value is refused. Reads give 0

The reset values of the increments are those of a reset on ``time_rst_n``
(1.876 ns). A reset on ``rst_n`` alone leaves them as they were.

Servo registers
^^^^^^^^^^^^^^^

These words of the global page follow the clock registers. They hold the
servo's settings and show its state and the Sync unit's. Unlike the clock
registers, they answer while the clock unit is in reset. The gains and the
step threshold at reset suit the default sync interval of 2^-3 s, and the
specification's Servo section gives how to scale them with the interval.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0A0
     - ``SERVO_KP``
     - RW
     - 13194
     - Proportional gain, unsigned. A gain *k* takes *k* × 2^-16 units of
       2^-41 off y for every 2^-16 ns of offset
   * - 0x0A4
     - ``SERVO_KI``
     - RW
     - 5278
     - Integral gain, unsigned, in the same units per 2^-16 ns of the sum of
       offsets
   * - 0x0A8
     - ``STEP_THRESH``
     - RW
     - 250000
     - Step threshold in ns. An offset of larger magnitude steps the
       synchronized clock
   * - 0x0AC
     - ``LOCK_THRESH``
     - RW
     - 65536
     - Lock threshold in 2^-16 ns (1 ns at reset)
   * - 0x0B0
     - ``UNLOCK_THRESH``
     - RW
     - 262144
     - Unlock threshold in 2^-16 ns (4 ns at reset)
   * - 0x0B4
     - ``SYNC_TIMEOUT``
     - RW
     - 3
     - [7:0] Sync receipt time-out in sync intervals, 1 to 255. A value of 0
       in [7:0] is refused
   * - 0x0B8
     - ``SERVO_STATUS``
     - RO
     - 0x2
     - [0] ``LOCKED``, [1] ``HOLDOVER``, [2] ``SLAVE_VALID`` (a port is
       Slave), [6:4] ``SLAVE_PORT`` (its index)
   * - 0x0BC
     - ``OFFSET_LO``
     - RO
     - 0
     - Last offset the servo used, bits [31:0], in 2^-16 ns
   * - 0x0C0
     - ``OFFSET_HI``
     - RO
     - 0
     - Bits [63:32] of that offset, which is signed
   * - 0x0C4
     - ``RATE_RATIO_LO``
     - RO
     - 0
     - rateRatio of the last Sync result as its offset from 1, bits [31:0],
       in 2^-41
   * - 0x0C8
     - ``RATE_RATIO_HI``
     - RO
     - 0
     - [7:0] bits [39:32] of that rate offset, which is signed
   * - 0x0CC
     - ``SERVO_STEPS``
     - counter
     - 0
     - Steps of the synchronized clock made by the servo
   * - 0x0D0
     - ``SERVO_STALE``
     - counter
     - 0
     - Sync results dropped because their Sync was captured before the
       servo's latest step, or while a step was on its way to the clock

Outside grandmaster mode ``HOLDOVER`` reads 1 while no port is Slave, from
a reset on ``rst_n`` until the first Sync result, and after a Sync receipt
time-out until the next result. In grandmaster mode ``LOCKED`` and
``HOLDOVER`` read 0.

Port pages
^^^^^^^^^^

Offsets are from the page base 0x100 × (*p* + 1).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``PORT_CTRL``
     - RW
     - 0x00000008
     - [1:0] ``ROLE``: 0 Disabled, 1 Master, 2 Slave, 3 Passive. [3:2]
       ``SPEED``: 0 is 1 Gb/s, 1 is 2.5 Gb/s, 2 is 10 Gb/s. [15:8]
       ``LOG_PDELAY_INTERVAL``, signed, -16 to 3. ``SPEED`` 3, an interval
       outside its range, and ``ROLE`` Slave while another port is Slave are
       refused
   * - 0x04
     - ``MAC_HI``
     - RW
     - 0
     - [15:0] MAC address bits [47:32], the first byte on the wire in [15:8]
   * - 0x08
     - ``MAC_LO``
     - RW
     - 0
     - MAC address bits [31:0]
   * - 0x0C
     - ``RX_LATENCY``
     - RW
     - 0
     - Ingress latency, ns with 16 fraction bits
   * - 0x10
     - ``TX_LATENCY``
     - RW
     - 0
     - Egress latency, ns with 16 fraction bits
   * - 0x14
     - ``PD_STATUS``
     - RO
     - 0
     - [0] ``AS_CAPABLE``, [1] ``NRR_VALID``, [2] ``DELAY_VALID``, [31:16]
       ``LOST`` (consecutive lost exchanges)
   * - 0x18
     - ``NRR``
     - RO
     - 0
     - neighborRateRatio offset from 1, signed, 2^-41
   * - 0x1C
     - ``LINK_DELAY_LO``
     - RO
     - 0
     - meanLinkDelay bits [31:0], 2^-16 ns
   * - 0x20
     - ``LINK_DELAY_HI``
     - RO
     - 0
     - [7:0] meanLinkDelay bits [39:32], which is signed
   * - 0x80 + 4k
     - counters
     - counter
     - 0
     - Counter *k* of the table below

Port counters
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - *k*
     - Offset
     - Name
     - Counts
   * - 0
     - 0x80
     - ``RX_SYNC``
     - Sync records released
   * - 1
     - 0x84
     - ``RX_FOLLOW_UP``
     - Follow_Up records released
   * - 2
     - 0x88
     - ``RX_PDELAY_REQ``
     - Pdelay_Req records released
   * - 3
     - 0x8C
     - ``RX_PDELAY_RESP``
     - Pdelay_Resp records released
   * - 4
     - 0x90
     - ``RX_PDELAY_RESP_FU``
     - Pdelay_Resp_Follow_Up records released
   * - 5
     - 0x94
     - ``RX_FCS_ERR``
     - gPTP frames of the domain with a bad FCS or ``/E/``
   * - 6
     - 0x98
     - ``RX_SHORT``
     - Frames or messageLengths too short for their type
   * - 7
     - 0x9C
     - ``RX_UNKNOWN``
     - Messages of an unknown type
   * - 8
     - 0xA0
     - ``TX_SYNC``
     - Sync frames sent on the message stream
   * - 9
     - 0xA4
     - ``TX_FOLLOW_UP``
     - Follow_Up frames sent
   * - 10
     - 0xA8
     - ``TX_PDELAY_REQ``
     - Pdelay_Req frames sent
   * - 11
     - 0xAC
     - ``TX_PDELAY_RESP``
     - Pdelay_Resp frames sent
   * - 12
     - 0xB0
     - ``TX_PDELAY_RESP_FU``
     - Pdelay_Resp_Follow_Up frames sent
   * - 13
     - 0xB4
     - ``TX_STAMPED``
     - Egress timestamps returned to a slot
   * - 14
     - 0xB8
     - ``TX_UNMATCHED``
     - Event messages on the wire that found no open slot of their
       sequenceId
   * - 15
     - 0xBC
     - ``PD_NO_MATCH``
     - Responses and follow-ups that matched no open exchange
   * - 16
     - 0xC0
     - ``PD_LOST``
     - Exchanges lost
   * - 17
     - 0xC4
     - ``PD_MULTIPLE``
     - Exchanges with more than one response
   * - 18
     - 0xC8
     - ``PD_DELAY_HIGH``
     - meanLinkDelays above ``PD_DELAY_THRESH``
   * - 19
     - 0xCC
     - ``PD_NRR_RANGE``
     - neighborRateRatios more than 2^-12 (244 ppm) from 1
   * - 20
     - 0xD0
     - ``PD_EGRESS_TIMEOUT``
     - Egress timestamps that did not come back in time
   * - 21
     - 0xD4
     - ``PD_BAD_CORRECTION``
     - Responses dropped for a correctionField out of range or a timestamp's
       nanoseconds of 10^9 or more
   * - 22
     - 0xD8
     - ``SYNC_FU_NO_MATCH``
     - Follow_Ups that matched no waiting Sync
   * - 23
     - 0xDC
     - ``SYNC_FU_TIMEOUT``
     - Syncs dropped by the Follow_Up receipt time-out
   * - 24
     - 0xE0
     - ``SYNC_RECEIPT_TIMEOUT``
     - Sync receipt time-outs
   * - 25
     - 0xE4
     - ``SYNC_EGRESS_TIMEOUT``
     - Master Sync egress timestamps that did not come back in time
   * - 26
     - 0xE8
     - ``SYNC_JOB_ERROR``
     - Sync arithmetic jobs answered with their error flag

The specification's Receive tap, Transmit tap, Peer delay and Sync and
Follow_Up sections give exactly when each event is counted.
