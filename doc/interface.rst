=============================================================================
Wasatch-TTC Interface Specification
=============================================================================

1 Overview
==========

Wasatch-TTC is a two-port time-transfer and servo core. Each port sits
between a SerDes PCS and the user's data path and shares the 8b/10b link
with user frames. The core exchanges timing markers and messages with its
neighbours as four-character ordered sets, timestamps them in units of
2^-16 ns, computes the one-way delay and the offset to the upstream master,
and disciplines the local oscillator through a 20-bit DAC word. It also
keeps the node's time of day, drives a PPS output, timestamps four event
inputs and is controlled through an APB4 slave.

On a slave node the upstream master sends a SYNC marker and then a
FOLLOW_UP message that carries the marker's transmit time (t1). The slave
timestamps the SYNC's arrival (t2), answers with a DELAY_REQ marker whose
transmit time it records (t3), and receives a DELAY_RESP message that
carries the DELAY_REQ's arrival time at the master (t4). From the four times
and the port's calibration the core computes the round trip, the one-way
delay and the offset. The servo first pulls the oscillator's frequency in
from the DDMTD measurement alone, then removes the remaining time error with
one step and a phase loop driven by the exchange offset.

The block diagram shows the units and the main signal paths. Port p is
replicated for p = 0 and, when built, p = 1.

::

                    +--------------------------------------------------------------+
                    |                           wtt_core                           |
                    |                                                              |
     user_tx[p] --->|--> framer tx [p] ------------------------------------------->|---> pcs_tx[p]
                    |       ^ requests      | tx stamps                            |
                    |       |               v                                      |
                    |    +----------------------+    records    +-------------+    |
                    |    |   exchange engine    |-------------->|    servo    |--->|---> dac_word
                    |    +----------------------+               +-------------+    |     dac_load
                    |       ^ messages      ^ t_rx      freq error ^     | steps   |
                    |       |               |                      |     v         |
     pcs_rx[p] ---->|--> framer rx [p] --> merger [p]              |  time base    |
     user_rx[p] <---|<--   (rx_clk[p])     ^ fine phase            |  (time and    |
                    |                      |                       |  epoch to     |
     dmtd_clk ----->|--> DDMTD detector ---+-----------------------+  every unit)  |
                    |                                                    |         |
                    |                                                    v         |
     ev_in -------->|--------------------------------------------> PPS and events  |---> pps_out
                    |                                                              |     pps_delay_code
     APB4 <-------->|<-> register file (configuration, status, records, FIFOs)     |
     irq <----------|                                                              |
                    +--------------------------------------------------------------+

Every unit on clk reads the time base through registered copies whose
latency is compensated, so each unit sees the time of its own cycle. The
register file holds the configuration that every unit reads and collects
status, counters, exchange records and event captures.

2 Top-Level Ports
=================

The top module is ``wtt_core``. The following table lists every port with
its direction, width and clock domain. Per-port signals are packed arrays
indexed by port (``[1:0]``), and ``[p]`` below stands for one port's slice.

==================  ===  =====  =========  =============================================================
Port                Dir  Width  Domain     Description
==================  ===  =====  =========  =============================================================
clk                 in   1      clk        Local clock, 533.33 MHz (1.875 ns)
rst_n               in   1      async      Local reset, active low
dmtd_clk            in   1      dmtd_clk   DDMTD helper clock, f_clk x N/(N+1)
dmtd_rst_n          in   1      async      Helper-domain reset, active low
pclk                in   1      pclk       APB clock, up to 200 MHz, asynchronous to clk
presetn             in   1      async      APB reset, active low
rx_clk[p]           in   2      rx_clk[p]  Recovered receive clock of port p, 533.33 MHz nominal
rx_rst_n[p]         in   2      async      Receive reset of port p, active low
paddr               in   12     pclk       APB byte address
psel                in   1      pclk       APB select
penable             in   1      pclk       APB enable
pwrite              in   1      pclk       APB write
pwdata              in   32     pclk       APB write data
pstrb               in   4      pclk       APB byte strobes
pprot               in   3      pclk       APB protection, ignored
prdata              out  32     pclk       APB read data
pready              out  1      pclk       APB ready, low until the access has completed on clk
pslverr             out  1      pclk       APB error response
irq                 out  1      pclk       Interrupt, active-high level
user_tx_data[p]     in   2x16   clk        User transmit characters, lane 0 in [7:0]
user_tx_k[p]        in   2x2    clk        User transmit K flags, lane 0 in [0]
pcs_tx_data[p]      out  2x16   clk        Characters to the PCS
pcs_tx_k[p]         out  2x2    clk        K flags to the PCS
pcs_rx_data[p]      in   2x16   rx_clk[p]  Characters from the PCS
pcs_rx_k[p]         in   2x2    rx_clk[p]  K flags from the PCS
pcs_rx_code_err[p]  in   2x2    rx_clk[p]  Code or disparity error per lane
pcs_rx_aligned[p]   in   2      rx_clk[p]  PCS comma alignment achieved
pcs_rx_bitslip[p]   in   2x5    rx_clk[p]  PCS bitslip, 0 to 19 bits
user_rx_data[p]     out  2x16   rx_clk[p]  Received characters, core words as IDLE, zero while link down
user_rx_k[p]        out  2x2    rx_clk[p]  Received K flags
user_rx_link_up[p]  out  2      rx_clk[p]  Link monitor state of port p
dac_word            out  20     clk        Oscillator tuning word, offset binary
dac_load            out  1      clk        One-cycle pulse when dac_word takes a new value
pps_out             out  1      clk        Pulse per second
pps_delay_code      out  9      clk        Delay-line code for pps_out, 2^-8 ns
ev_in               in   4      async      Event inputs
==================  ===  =====  =========  =============================================================

The user transmit stream is continuous. Ordered sets are word aligned with
K28.5 in lane 0, and lane 0 is the first character on the wire. The PCS
receive side can present K28.5 in either lane, and both are accepted.

3 Build Parameters
==================

The following table lists the parameters of ``wtt_core``.

==========  =======  ==============================================================
Parameter   Default  Meaning
==========  =======  ==============================================================
Port1En     1        Build port 1 (framer, merger and DDMTD channel)
PpsEn       1        Build the PPS output
EventsEn    1        Build the event inputs and their FIFOs
DdmtdLog2N  14       log2 of the DDMTD ratio N (10 gives the short ratio 1024/1025)
==========  =======  ==============================================================

A feature that is left out keeps its ports. Its outputs are driven to zero
(for example ``user_rx_link_up``, ``pcs_tx_data``, ``pps_out`` and
``pps_delay_code``) and its inputs are ignored. Its registers stay mapped,
read as zero and ignore writes, and so do its bits in CTRL, ROLES, STATUS,
PHASE, IRQ_STATUS and IRQ_ENABLE. Port 1's role therefore reads as DISABLED
when port 1 is left out. The FEATURES register reports what is built.

DdmtdLog2N is 8 to 14. The helper clock supplied to ``dmtd_clk`` must
match the built ratio (f_clk x N/(N+1)).

4 Clocks and Resets
===================

4.1 Domains
-----------

The core has five clock domains, counting one receive domain per port.
They are listed in the following table.
Each reset is asserted asynchronously and released synchronously to its own
clock by a two-stage reset synchronizer inside the core.

+-----------+-----------------------+-------------+------------------------------------------------+
| Domain    | Frequency             | Reset       | Logic                                          |
+===========+=======================+=============+================================================+
| clk       | 533.33 MHz            | rst_n       | Time base, framer transmit, merger, exchange,  |
|           |                       |             | servo, PPS, events, register storage           |
+-----------+-----------------------+-------------+------------------------------------------------+
| rx_clk[p] | 533.33 MHz, recovered | rx_rst_n[p] | Framer receive of port p                       |
+-----------+-----------------------+-------------+------------------------------------------------+
| dmtd_clk  | 533.33 x N/(N+1) MHz  | dmtd_rst_n  | DDMTD samplers, deglitchers, edge taggers,     |
|           |                       |             | averaging                                      |
+-----------+-----------------------+-------------+------------------------------------------------+
| pclk      | up to 200 MHz         | presetn     | APB4 slave and its side of the bus bridge      |
+-----------+-----------------------+-------------+------------------------------------------------+

A release is counted in rising edges of the domain's own clock. C1 is the
first rising edge after the reset port rises, known to within one edge
because the port is asynchronous to the clock. The synchronized reset rises
at C2, which this specification calls the release, and the domain's logic
first samples its inputs at C3. The first cycle after the release is the
cycle that ends at C3. Where a later section says that a domain's reset is
high at an edge, it means the synchronized reset. An assertion takes effect
at once, without a clock edge.

Every crossing between domains goes through one of three library wrappers:
a bit synchronizer, a reset synchronizer, or a request/acknowledge
handshake that holds its data stable. Each side of a handshake is reset by
its own domain's reset only. The other side learns of that reset through
synchronizers, and the two sides then restart the crossing together, so no
flop of the other side samples a level that the reset changes at once.
The side that stays out of reset sees the crossing go idle. An item in
flight is either dropped or delivered once and whole, never twice or in
part. Because the destination learns of a source reset a few of its own
cycles late, it still takes an item whose request it had sampled before the
reset. The source reports an item as dropped when the destination's reset
reaches it before the acknowledge, even if the destination took the item
just before its reset.

4.2 Reset of One Domain
-----------------------

Any one domain can be reset while the others run. The following table gives
what a reset of each domain alone does, both inside it and to the domains
that stay out of reset. No port accepts a transfer while the logic behind
it is in reset.

+-------------+--------------------------------------+------------------------------------------------------+
| Reset       | Inside the domain                    | Seen by the other domains                            |
+=============+======================================+======================================================+
| rst_n       | Time 0 in epoch 0, every register at | APB accesses complete with PSLVERR (section 4.3),    |
|             | its reset value, exchanges, queues   | dac_word is 0x80000, the rx side sees its crossings  |
|             | and FIFOs empty, receive stamps      | idle                                                 |
|             | coarse for 65535 clk cycles after    |                                                      |
|             | release                              |                                                      |
+-------------+--------------------------------------+------------------------------------------------------+
| rx_rst_n[p] | Receive framer of port p reset, link | Link down counted once, user rx outputs zero, event  |
|             | down                                 | or message in flight dropped uncounted (a message    |
|             |                                      | that clk had already sampled is delivered), port     |
|             |                                      | p's exchanges freed, its stamps coarse for 65535 clk |
|             |                                      | cycles after release                                 |
+-------------+--------------------------------------+------------------------------------------------------+
| dmtd_rst_n  | Samplers, taggers and averages       | Phase and frequency of every port invalid until a    |
|             | cleared                              | full new window, stamps coarse while the phase is    |
|             |                                      | invalid                                              |
+-------------+--------------------------------------+------------------------------------------------------+
| presetn     | APB slave reset, irq low             | Register storage, servo and time base unaffected,    |
|             |                                      | an access in flight dropped (section 4.3)            |
+-------------+--------------------------------------+------------------------------------------------------+

The following table gives, for each reset, the first transfer that the
ports accept after it. Edges count as in section 4.1 on the reset's own
clock, except for APB accesses, whose windows count pclk edges from the
reset port (section 4.3). Before these edges the ports take nothing.

===========  ======================  ==================================================================
Reset        Port                    First transfer accepted
===========  ======================  ==================================================================
rst_n        ``user_tx_*[p]``        The word sampled at C3, which appears on ``pcs_tx_*[p]`` after C5
rst_n        ``ev_in``               An edge whose new level the first synchronizer stage samples at C4
rst_n        APB                     An access that starts at R5 (PSLVERR from R1 to R4)
rx_rst_n[p]  ``pcs_rx_*[p]``         The characters sampled at C3 of ``rx_clk[p]``
dmtd_rst_n   none                    The samplers first take clk and ``rx_clk`` at C3 of ``dmtd_clk``
presetn      APB                     An access that starts at P5, where one presented earlier starts
===========  ======================  ==================================================================

A reset of ``rx_rst_n[p]``, ``dmtd_rst_n`` or ``presetn`` leaves the ports
of the other domains running, and they accept every transfer, including the
one in the first cycle after that reset ends. A reset of ``rst_n`` also
refuses APB accesses, because the register storage is on clk, but leaves
the receive ports running.

While ``rst_n`` is asserted, and up to C5 after it, ``pcs_tx_data`` and
``pcs_tx_k`` are zero. While it is asserted ``dac_load`` and ``pps_out``
are low and event inputs are ignored. A transmit request held by the
framer is lost. After
``rst_n`` is released the core starts from time 0 in epoch 0, so a
neighbour that was exchanging with it sees a round trip that is negative or
above RTT_MAX and discards those exchanges (section 11.5).

4.3 APB Access Around Resets
----------------------------

The APB slave sees the clk reset through a reset synchronizer on pclk,
driven from the ``rst_n`` port, and a two-stage bit synchronizer behind it.
The windows below therefore count pclk edges from the ports and do not
depend on the phase between clk and pclk. The edges are named as follows:

- F1 is the first rising edge of pclk after ``rst_n`` falls, and Fk the
  k-th.
- R1 is the first rising edge of pclk after ``rst_n`` rises, and Rk the
  k-th.
- P1 is the first rising edge of pclk after ``presetn`` rises, and Pk the
  k-th.

Both resets are asynchronous to pclk. A change inside the setup and hold
window of a pclk edge can be taken at that edge or at the next, so F1, R1
and P1 are each known to within one edge, and the later edges follow them
exactly. In a simulation without metastability they are exact, provided the
reset does not change in the same time step as a rising edge of pclk.

An access starts at the first rising edge of pclk at which the idle slave
samples ``psel`` high, which in normal operation is the edge that ends its
setup phase.

The following table gives the outcome of an access by its start edge after
``rst_n`` rises, with ``presetn`` high throughout.

=============  ============================================================
Start edge     Outcome
=============  ============================================================
Before R1      PSLVERR, no effect (clk reset, see below)
R1             PSLVERR, no effect (first pclk cycle after the reset ends)
R2, R3         PSLVERR, no effect
R4             PSLVERR, no effect (last edge of the window)
R5 and later   Served normally, registers at their reset values
=============  ============================================================

An access that ends with PSLVERR because of the clk reset has ``pready``
high in the cycle that ends at the later of F4 and the edge after its start
edge. Outside a short ``rst_n`` pulse this means no wait state. An access
that starts at R5 or later completes with the latency of section 15.1. The
window assumes clk is running. The clk logic leaves its reset at the second rising
edge of clk after ``rst_n`` rises, long before R5.

When ``rst_n`` falls, an access that starts at F3 or later completes with
PSLVERR and no effect. An access that starts at F1 or F2, and an access
that is waiting for the clk side when ``rst_n`` falls, complete with PSLVERR
at F4. The exceptions complete normally. They are an access that has been
given ``pready`` before ``rst_n`` falls, and an access whose response the
slave had sampled on pclk at least two edges before F1. The ``pready`` of
the latter rises at F2 at the latest. A write that ends with
PSLVERR this way can have reached the register storage before the reset,
but the reset returns every register on clk to its reset value, so none of
its effect remains. A pulse on ``rst_n`` shorter than four pclk cycles
overlaps the two sequences of edges, and the rules of both apply. For
example, an access that starts at R1 where R1 is F1 completes with PSLVERR
at F4.

A reset of ``presetn`` alone resets the APB slave and nothing else. The
register storage, the time base and every other unit on clk keep their
state and keep running. The following table gives the outputs and the
outcome of an access around it.

======================  ======================================================
Interval                APB slave
======================  ======================================================
``presetn`` low to P2   In reset, ``pready``, ``pslverr``, ``prdata`` and
                        ``irq`` low
P3 and P4               Out of reset but takes no access, ``irq`` can rise at
                        P4 at the earliest
P5 and later            An access starts at the first edge at which ``psel``
                        is sampled high, at P5 at the earliest, and is served
                        normally
======================  ======================================================

The slave takes no access before P5, so that its view of the clk reset has
been sampled afresh when it takes the first one. An access that is on the
bus earlier waits with ``pready`` low and starts at P5.

An access in flight when ``presetn`` falls is dropped at once. The slave
never completes it, and ``pready`` stays low. Whether it took effect is
free. It did exactly when the clk side had sampled its request before
``presetn`` fell, in which case the register storage takes it up to three
clk cycles after ``presetn`` falls and its response is discarded. An APB
master is expected to be reset with ``presetn``. A master that keeps the
access on the bus sees it taken again at P5 as a new access, so a write can
take effect twice and a read of an event FIFO can pop two entries.

When both resets are released, an access is served normally if it starts at
or after both P5 and R5. One that starts at P5 or later but before R5
completes with PSLVERR and no effect. A reset of ``rx_rst_n[p]`` or
``dmtd_rst_n`` does not touch the APB slave, and an access in the first
pclk cycle after either is served normally.

5 Formats and Constants
=======================

The following table lists the formats that cross unit boundaries and appear
in registers. All are defined in the package ``wtt_pkg``.

=====================  =================================================================================
Quantity               Format
=====================  =================================================================================
Timestamp              {sec[47:0], ns[29:0], frac[15:0]}, ns below 10^9, frac in 2^-16 ns
Subsecond              subsec = ns x 2^16 + frac, below LsbPerSec
Epoch                  8 bits, incremented by every step, wraps 255 to 0
Interval               Signed 64 bits in 2^-16 ns (range +/-2^47 ns, about +/-39.1 hours)
Step amount            Signed sec[47:0] and signed subsec[46:0] (relative), or sec and subsec (absolute)
Slew                   Signed rate[15:0] per cycle and signed total[31:0], 2^-16 ns
Fine phase             14 bits, 1/16384 of a clk period (7.5 LSB of 2^-16 ns)
Frequency error        Signed 32 bits in 2^-40 (fractional frequency)
Fixed delays           Unsigned 32 bits in 2^-16 ns, per port and direction
Fiber asymmetry alpha  Signed Q0.32 per port
DAC word               20 bits offset binary, 0x80000 nominal
=====================  =================================================================================

The following table lists the constants that verification needs.

==============  ==================  ================================================
Constant        Value               Meaning
==============  ==================  ================================================
LsbPerSec       65 536 000 000 000  One second in 2^-16 ns (10^9 x 2^16)
PeriodLsb       122 880             One clk period (1.875 ns)
CharLsb         61 440              One character at 10.667 GBd
BitLsb          6 144               One bit
RxEventLatency  6                   rx_clk cycles from marker edge E to event launch
N               2^DdmtdLog2N        DDMTD ratio, 16384 or 1024
DacNominal      0x80000             DAC word at reset and nominal frequency
==============  ==================  ================================================

6 Time Base
===========

6.1 Counting
------------

The time base holds seconds, nanoseconds and fraction, and the nanoseconds
and fraction are kept as one 46-bit subsecond value. Cycle k is the clk
cycle that starts at rising edge k, and T(k) is the time that every unit on
clk sees during cycle k, with the epoch in force in that cycle. Every cycle
the time base adds one period of 122880 LSB plus the current slew amount
a(k), so T(k+1) = T(k) + 122880 + a(k) outside a step. When the subsecond
would reach LsbPerSec it wraps by LsbPerSec and the seconds increment
modulo 2^48.

While ``rst_n`` is low the time is 0 in epoch 0. The first cycle after the
first clk edge with ``rst_n`` high shows 122880.

The seconds indication used by the PPS unit is high exactly in the cycles
whose seconds value differs from the previous cycle's by counting, that is
in the first cycle of a new second. It is never high in a step cycle, even
when the step changes the seconds.

6.2 Steps
---------

The time base takes step requests from the servo and from the register
file, each with a valid, done and refused handshake. A request is relative
(signed 48-bit seconds and signed 47-bit subsecond added to the time) or
absolute (seconds and subsecond that replace the time). The following table
gives the timing of a request that is valid in cycle q while the time base
is idle.

=========  ========================================================================
Cycle      Event
=========  ========================================================================
q          Request valid, amount latched at the end of the cycle
q+1..q+10  Step busy, every other request valid in these cycles is refused
q+4        Refused pulse when the amount is out of range
q+11       First cycle in which a new request can be accepted
q+12       Stepped value shown with epoch + 1 (modulo 256), done and stepped pulses
q+13       Counting continues from the stepped value
=========  ========================================================================

A relative amount is in range when -LsbPerSec < subsec < LsbPerSec, with
subsec read as a signed 47-bit value. An absolute amount is in range when
subsec, read as unsigned, is below LsbPerSec. The stepped value is

   relative:  T(q+12) = T(q+11) + 122880 + sec x LsbPerSec + subsec
   absolute:  T(q+12) = {sec, subsec}

with the relative result normalized and the seconds taken modulo 2^48. The
period replaced by a relative step is always nominal. A refused request
gets its refused pulse in the cycle after its valid cycle (in cycle q+4 for
an amount out of range). When the servo and the register file are both
valid in the same cycle, the servo's request is taken and the register
file's is refused in the next cycle. The done pulse goes to the source
whose request was applied.

Only the value and the epoch change in a step. Time runs backward only by
a commanded step.

6.3 Slew
--------

A write of SLEW_TOTAL starts a slew in cycle c with the rate last written
to SLEW_RATE. The magnitude of the rate (2^15 at most) is taken per cycle,
and the sign of the total decides the direction. Each cycle in which an
amount remains and no step is busy, the time base takes min(rate,
remaining) and adds it with the sign of the total to one period. The first
slewed period is T(c+5) - T(c+4). The deviations add up exactly to the
total. Every period lies between 90112 and 155648 LSB, so time is strictly
monotonic during a slew.

A rate or a total of 0 cancels a running slew. A new slew replaces the
remaining amount of a running one, and up to two amounts already computed
for the old one are still applied. While a step is busy no amounts are
taken, and the slew resumes after the step with its remainder.
STATUS.slew_busy is high from cycle c+1 until the first cycle whose time
includes the whole total.

7 Link Words
============

7.1 Primitive Table
-------------------

Every core word is an ordered set of four characters: K28.5 (0xBC with K
set) followed by three data characters (type, byte 1, byte 2). The type
codes 0xE0 to 0xEF are reserved for the core in the product's primitive
table, so core words are never confused with user ordered sets. The
following table lists the codes.

=========  =================  =========  =========  ========================
Type       Word               Byte 1     Byte 2     Kind
=========  =================  =========  =========  ========================
0x95       IDLE               0xB5       0xB5       Fill word (not reserved)
0xE0       reserved           any        any        Unassigned
0xE1       SYNC               seq[7:0]   check      Marker
0xE2       DELAY_REQ          seq[7:0]   check      Marker
0xE3       reserved           any        any        Unassigned
0xE4       FOLLOW_UP header   seq[15:8]  seq[7:0]   Message word 0
0xE5       DELAY_RESP header  seq[15:8]  seq[7:0]   Message word 0
0xE6       Info               epoch      flags      Message word 1
0xE8+i     Data i (i 0..5)    d[15:8]    d[7:0]     Message words 2 to 7
0xE7       Check              crc[15:8]  crc[7:0]   Message word 8
0xEE-0xEF  reserved           any        any        Unassigned
=========  =================  =========  =========  ========================

The fill word IDLE is K28.5 D21.4 D21.5 D21.5 (BC 95 B5 B5). The product's
primitive table uses D21.4 as a type character in IDLE only. A received
word with an unassigned reserved code is a core word. It is replaced by
IDLE toward the user, and inside a message it is a message error.

A marker carries the low eight bits of its sequence number and a check
character over its type and that number:

   check = type XOR seq[7:0] XOR 0x5A

A change confined to one data character of a marker therefore fails the
check, and a SYNC never passes as the DELAY_REQ of the same number or the
reverse. Because 0x5A differs from both marker types, the check of type t
and number a never equals a. An ordered set whose last two data characters
are equal (IDLE, and the usual form of a fixed primitive) cannot become a
marker through one damaged character. For sequence number 0x34 the markers
are the following words.

::

   BC E1 34 8F    SYNC 0x34
   BC E2 34 8C    DELAY_REQ 0x34

7.2 Messages
------------

A message (FOLLOW_UP or DELAY_RESP) is nine words sent in the order header,
info, data 0 to data 5, check. The header carries the full 16-bit sequence
number, which the CRC covers. Data word i carries bits [95-16i:80-16i] of
the 96-bit value {2'b00, sec[47:0], ns[29:0], frac[15:0]}. The info word
carries the epoch in which the timestamp was taken and a flags byte, in
which bit 0 is the coarse flag and bits 7:1 are sent as zero and ignored.

The check word holds a CRC-16 with polynomial 0x1021, initial value 0xFFFF,
MSB first, no reflection and no final XOR. It covers the 24 data characters
of the header, info and six data words in transmission order (type, byte 1,
byte 2 of each word). The check value of the ASCII string "123456789" under
this rule is 0x29B1.

The following example is a FOLLOW_UP with sequence number 0x1234, epoch 3,
flags 0 and time sec = 1, ns = 500 000 000, frac = 0x8000.

::

   BC E4 12 34    header
   BC E6 03 00    info
   BC E8 00 00    data 0
   BC E9 00 00    data 1
   BC EA 00 00    data 2
   BC EB 5D CD    data 3
   BC EC 65 00    data 4
   BC ED 80 00    data 5
   BC E7 DF C1    check

The words of one message go out in consecutive fill slots. The header and
the info word always take two adjacent word slots, and user frames can lie
between the later words (section 8.1). No marker is inserted between the
words of a message, and no IDLE word lies between them. A receiver drops a
message with a missing or repeated word, a word out of order, a code error
in any of its characters, or a bad CRC, and counts it (section 8.4).

8 Link Framer
=============

8.1 Transmit
------------

The transmit half runs on clk. It passes the user stream to the PCS with a
fixed latency of 3 clk cycles, so ``pcs_tx_data`` and ``pcs_tx_k`` in cycle
n+3 equal ``user_tx_data`` and ``user_tx_k`` in cycle n for every word that
is not replaced. The PCS is expected to sample ``pcs_tx_data`` at every clk
rising edge. While ``rst_n`` is low, and for the first 3 cycles after its
release, both outputs are zero.

An IDLE word of the user stream is a cycle with ``user_tx_k`` = 2'b01 and
``user_tx_data`` = 16'h95BC followed by a cycle with k = 2'b00 and data =
16'hB5B5. Core words replace IDLE words, always as whole words, with the
one exception of the info word described below. A K28.5 in lane 1 of the
user stream never starts a word. A core word is sent as data {type,
8'hBC} with k 2'b01, then {byte 2, byte 1} with k 2'b00. A marker carries
the low eight bits of the requested sequence number and its check
character (section 7.1).

The framer takes one request at a time, one marker or one whole message,
with a valid/ready handshake. Ready is low in the first cycle after
``rst_n`` is released and while a request is held. A request withdrawn
before it is taken has no effect. Slots are used in the following order.

* A marker takes the first IDLE word whose first half is presented on the
  user stream in the cycle in which the request is taken or later.
* A message header takes the first such IDLE word that is directly
  followed by a cycle with ``user_tx_k`` = 2'b01 and ``user_tx_data`` =
  16'h95BC.
* The info word takes the word that this cycle starts, as a whole and
  whatever its second half holds. The next word starts after it.
* Data words 0 to 5 and the check word take the next seven IDLE words in
  order, skipping none, with any user frames between them.

A marker waits behind a frame of any length, because a frame contains no
IDLE word. A message also waits until the user stream holds two IDLE words
in a row. A stream whose gaps between frames are single IDLE words holds
the message, and every request behind it, for as long as that lasts. A
marker holds the framer until its transmit stamp is given, and a message
until its check word is placed.

The header's slot must be decided while only the first half of the next
word has been presented, because the fixed latency leaves no cycle to wait
for the second half. A user stream that follows the product's primitive
table starts a word with K28.5 D21.4 only in IDLE, so the info word always
replaces an IDLE word. A user word that starts with K28.5 D21.4 but is not
IDLE, sent right after the IDLE word that takes a header, is lost. The
info word is sent in its place, and the far end's user receives IDLE there
(section 8.2). For every user stream the info word is sent in the word
slot right after its header, so a header damaged into a marker is refused
unless its info word is damaged as well (section 8.3).

The transmit reference instant of a marker is the clk rising edge m at
which the PCS samples the marker's K28.5, two edges after the slot cycle.
Its timestamp is t_tx = T(m) with the epoch in force in cycle m. The framer
returns exactly one transmit stamp per marker placed, in cycle m+1, with
the marker's kind and the low eight bits of its sequence number. Messages
get no transmit stamp. The fixed delay tx_fixed of a port is the delay from
the transmit reference instant to the launch of the K28.5 into the fiber,
and is supplied by software.

A reset of ``rst_n`` clears the transmit pipeline and a held request,
which is lost without a stamp.

8.2 Receive and Reference Instant
---------------------------------

The receive half runs on rx_clk[p]. Its input register samples
``pcs_rx_data``, ``pcs_rx_k``, ``pcs_rx_code_err`` and ``pcs_rx_bitslip``
together. It finds K28.5 in either lane and, while the link is down,
follows a clean K28.5 to a new lane whether or not ``pcs_rx_aligned`` is
high. While the link is up the word grid is frozen, and a K28.5 off the
grid is a word error. A fall of ``pcs_rx_aligned`` without an rx reset
keeps the grid.

The user receive stream has a fixed latency of 5 rx_clk cycles, so
``user_rx_data`` and ``user_rx_k`` in cycle n+5 equal ``pcs_rx_data`` and
``pcs_rx_k`` in cycle n, with the lanes as received. Every core word (a
K28.5 followed by a character with K clear and a value from 0xE0 to 0xEF,
the unassigned codes included) is replaced character by character by the
IDLE characters BC 95 B5 B5 in the same positions, whatever its errors.
Both outputs are zero in every cycle in which ``user_rx_link_up`` is low.
The user receives no code-error flags.

Let E be the rx_clk rising edge at which the input register samples the
marker's K28.5. The receive reference instant of the marker is

   R = t(E) + corr,   corr = lane x 61440 - bitslip x 6144

where t(E) is the local time of edge E, lane is the lane of the K28.5 and
bitslip is ``pcs_rx_bitslip`` sampled at E, which must lie in 0 to 19. R is
the arrival of the K28.5 at the PCS boundary as if the word had arrived in
lane 0 with bitslip 0. With bitslip b the rx_clk edges lie b bits later
relative to the character grid, and the second term removes that. The PCS
must keep its bitslip and lane stable while it reports alignment, and drop
``pcs_rx_aligned`` to realign. The fixed delay rx_fixed of a port is the
delay from the fiber to R and is supplied by software. Because corr is
exact in LSBs, the core's latency is deterministic to the character across
resets and realignments.

8.3 Marker Acceptance and Timing Event
--------------------------------------

A SYNC or DELAY_REQ marker is accepted while the link is up when it passes
two groups of rules. The first group concerns its own characters:

* none of its four characters has a code error, bytes 1 and 2 have K clear,
  and no K28.5 sits at character 1 or 3.

The second group covers the next word, the check character and the places
where no marker is ever sent:

* the next word's K28.5, four characters after the marker's, arrives with
  K set, value 0xBC and no code error,
* the next word's type character has no code error,
* the next word is not a core word other than a marker or a header, so a
  next word of type 0xE0, 0xE3 or 0xE6 to 0xEF refuses the marker,
* byte 2 equals the check of type and byte 1 (section 7.1),
* the message receiver is in IDLE, neither assembling nor discarding a
  message (section 8.4).

The PCS code error flag includes disparity errors. A marker that fails the
first group is dropped and counted once as code_error. A marker that passes
the first group and fails the second is refused and counted once as
marker_refused. Neither produces a timing event. When the failing next word
is itself a core word with a code error, it counts its own code_error as
well. The receiver state is the one left by the words before the marker.

An accepted marker toggles the event request toward the merger at exactly
edge E + RxEventLatency (E + 6) in either lane, and the descriptor (kind,
sequence number, lane, bitslip, corr) is loaded at the same edge and held
until the next toggle. The sequence number of the descriptor is byte 1,
the low eight bits of the sender's number. The framer is busy while the
toggle differs from the merger's acknowledge as synchronized on rx_clk. A
marker accepted while busy causes no toggle and is counted as event_drop.
After any reset the toggle is 0.

8.4 Message Receive
-------------------

The receiver assembles messages while the link is up, with the rules of
the following table. It keeps a state of IDLE, BUSY (expecting word index
k) or DISCARD. A word that is neither a core word nor an IDLE word leaves
the state unchanged. A core word with K set on byte 1 or 2 is handled as a
word with a code error. Message words take consecutive fill slots, so an
IDLE word never lies inside a message and ends both BUSY and DISCARD.

============================================  ==================================================
Word                                          Action
============================================  ==================================================
Clean header (0xE4 or 0xE5)                   Start a message (BUSY), msg_bad first if BUSY
Header with a code error                      code_error, plus msg_bad if BUSY, then DISCARD
Other core word with a code error             code_error, then DISCARD
Clean word with the expected index, BUSY      Stored
Clean word with another index or unused type  msg_bad, then DISCARD
Clean non-header word while IDLE              msg_bad, then DISCARD
Check word, BUSY after data 5                 Delivered and IDLE when the CRC matches,
                                              otherwise msg_bad, then DISCARD
Marker while IDLE                             No change (marker as in section 8.3)
Marker while BUSY                             msg_bad, then DISCARD, marker refused
Marker while DISCARD                          No change, marker refused
IDLE word (BC 95 B5 B5, no code error), BUSY  msg_bad, then IDLE
IDLE word, DISCARD                            IDLE, nothing counted
Clean non-header word while DISCARD           Ignored
Link down                                     IDLE, nothing counted
============================================  ==================================================

A marker while BUSY or DISCARD counts code_error or marker_refused by the
two groups of section 8.3, and while BUSY it also counts msg_bad.

Bits 95:94 of the data words are ignored. A checked message waits in one
register and crosses to clk whole, and the exchange engine sees it as one
pulse starting 6 to 7 clk periods after the rx_clk edge that samples the
check word's byte 2. That edge comes one rx_clk edge after the edge that
samples the check word's K28.5 when the K28.5 is in lane 0, and two edges
after it in lane 1. A message that completes while the previous one has not
crossed is dropped and counted (msg_bad), which cannot happen at the link
rate.

8.5 Link Monitor
----------------

LINK_CFG crosses to the rx domain whenever it changes and after every rx
reset, and the link stays down until the rx side holds a configuration. A
word error is a word with a code error in any of its four characters, a
K28.5 at character 1 or 3, a core word with K set on byte 1 or 2, or a word
cut short by a K28.5 where its second half was due. Words inside frames are
checked on the four-character grid.

While the link is down and ``pcs_rx_aligned`` is high, the monitor counts
consecutive clean words from a word that begins with K28.5, and a word
error restarts the count. After a clean K28.5 moves the grid to lane 1, the
word that it begins is counted. After a move to lane 0 the count starts at
the next word that begins with K28.5. When up_run clean words are reached
(0 acts as 1), ``user_rx_link_up`` rises four rx_clk edges after the edge at
which the input register samples the last character of the up_run-th clean
word.

While the link is up, errors are counted in fixed windows of
max(err_window, 1) x 256 words from link-up. The err_limit-th word error in
one window takes the link down, and ``user_rx_link_up`` falls four rx_clk
edges after the edge that samples the last character of that word. An
err_limit of 0 disables the limit. That word is still judged by the rules
of sections 8.3 and 8.4. Its own code_error, and the marker_refused of a
marker whose next word it is, are counted, and then the link falls.
``user_rx_link_up`` also falls two rx_clk edges after the edge that first
samples ``pcs_rx_aligned`` low.

The link state reaches clk through a two-stage synchronizer, and each fall
counts link_down once. The link is down from reset, so no link_down is
counted before the link has first come up. The counts of the receive side
(code_error, msg_bad, event_drop, marker_refused) are gathered in the rx
domain and paid
out on clk 10 to 20 cycles later, at most one per cycle per count. They are
exact, but their order across counts is not kept. Counts that occur while
``rst_n`` holds the clk domain in reset wait on the rx side (up to 63 of
each) and are paid out after the reset.

8.6 Receive Reset
-----------------

A reset of ``rx_rst_n[p]`` alone takes the link of port p down (counted
once as link_down if it was up), zeroes the user outputs, returns the event
toggle to 0 (the merger tracks it without an event), drops a message in
assembly or waiting to cross without counting it, loses receive-side counts
not yet paid out, and resends the configuration. Markers are accepted again
once the link is up.

9 DDMTD Phase Detector
======================

9.1 Sampling and Edge Tags
--------------------------

The helper clock runs at f_h = f_clk x N/(N+1), with N = 2^DdmtdLog2N and
DdmtdLog2N from 8 to 14 (other values stop elaboration). It samples clk and
every built rx_clk[p] through two-stage synchronizers. All channels share
one free-running 20-bit helper-cycle counter C. The local channel and each
rx channel use the same deglitcher and tagger, so constant offsets cancel
between them.

The deglitcher works with a window of W = N/8 helper cycles. It arms after
W consecutive low samples, and any high sample restarts that count. The
first high sample after arming opens a window with c0 = C in that cycle.
Among the next W - 1 samples it counts the low ones (Z), and the edge tag
is (c0 + Z) modulo 2^20, which is the 50 % point of the noisy transition.
It then waits for a low sample and arms again. Each channel produces one
edge per beat, and successive edges are at least 2W helper cycles apart.

The beat period of a channel is the difference of successive tags modulo
2^20. It is plausible when it is at least N/2, a previous edge exists, and
the channel has not timed out in between. A channel times out (dead) after
2^20 - N helper cycles without an edge (1.94 ms at N = 16384, 1.97 ms at
N = 1024), and
is alive again at its next edge, whose period is not plausible.

The beat phase of rx edge j is phi_j = (rx tag_j - latest local tag)
modulo N, taken against the latest local edge declared at or before the rx
edge. A positive value means the rx edge lies after the clk edge.

9.2 Windows
-----------

A port averages over windows of 2^k consecutive rx beats, where k is
DDMTD_CFG.avg_log2. A window runs from edge e_0 to edge e_(2^k), and
e_(2^k) is the next window's e_0. k is latched at e_0. A window starts at
the first rx edge at which both channels are alive and the configuration
has arrived, and a dead channel stops it. S_rx is the sum of the window's
2^k rx periods. The local channel runs its own contiguous windows of 2^k
local beats, and S_local is the sum of its last complete window.

A window is valid for frequency (freq_ok) when all its rx periods are
plausible, the local channel is alive at every rx edge of the window, and a
complete local window with all periods plausible and the same k exists. It
is valid for phase (phase_ok) when, in addition, for j = 1 to 2^k

   abs(wrap(phi_j - phi_(j-1))) <= floor(phase_tol / 2^(14 - DdmtdLog2N))

in helper cycles, where phase_tol is DDMTD_CFG.phase_tol and wrap() maps to
the range -N/2 to N/2 - 1. Each transition is checked once, in the window
in which it ends. The first check of a window compares phi_1 with phi_0,
and a jump into e_(2^k) clears phase_ok of that window only.

9.3 Phase and Frequency
-----------------------

The phase of a window is exact. With

   A = phi_0 x 2^k + sum over j = 1 to 2^k of wrap(phi_j - phi_0)

the reported phase is

   phase = floor((A x 2^(7-k) + 2^(L-8)) / 2^(L-7)) modulo 16384

with L = DdmtdLog2N. This is A / 2^k scaled to 1/16384 of a period and
rounded to nearest with halves up. Because the average is taken relative to
phi_0, a phase that jitters across the wrap averages correctly.

The frequency error is

   y = trunc((S_local - S_rx) x 2^40 / ((N + 1) x S_rx))

rounded toward zero, with its magnitude saturated at 2^31 - 1, as a signed
32-bit value in 2^-40. This is the fractional frequency (f_rx - f_clk) /
f_clk, so a positive y means the remote clock is faster and the local
oscillator must speed up. The beat period must be at least N/2 helper
cycles and end before the timeout, so y is measured from
(N/(2^20 - N) - 1)/(N + 1), exclusive, up to 1/(N + 1). This is
-60.06 ppm to +61.03 ppm at N = 16384 and -974.7 ppm to +975.6 ppm at
N = 1024. The lower limit is nominal, because the timeout counts from the
deglitcher's edge report rather than from the tag. With 5 ps of clock
jitter the deglitcher holds to about -50 ppm at N = 16384.

9.4 Results on clk
------------------

Each closed window crosses to clk as one message. When the window is
freq_ok, the clk side divides, and then in one cycle sets freq_valid,
writes y, sets phase_valid to phase_ok, writes the phase, and pulses the
update to the servo for exactly that cycle. When the window is not
freq_ok, freq_valid and phase_valid clear in the cycle the message lands,
the values keep their old contents, and no update is pulsed. phase_valid
is therefore never set without freq_valid, and an update always comes with
freq_valid set.

One update is made per 2^k rx beats. A beat lasts N / (1 + (N + 1) x y)
helper cycles, which is N + 1 clk cycles at y = 0 (30.7 us at N = 16384 and
1.92 us at N = 1024). Let X be the helper edge at which the deglitcher
opens its sampling window for the last rx edge of an averaging window (the
cycle of its c0). The port hands its message to the crossing at helper edge X + W + 7. Let K1
be the first clk edge after that. The message lands on clk at K3, and the
results and the update pulse are set at K142, after 139 cycles of division
and rounding. K1 carries the one-edge uncertainty of a synchronizer, and
the figures hold at every supported N.

The results also clear in these cases:

* an rx beat whose phase difference to the previous beat exceeds the
  tolerance clears phase_valid alone, as soon as its crossing lands, so an
  rx clock that returns at another phase is caught within one beat,
* a dead rx channel clears both flags of its port, and a dead local
  channel clears both flags of every port,
* ``dmtd_rst_n`` clears both flags of every port from the next clk edge
  and discards a division in flight, and the results become valid again
  after a full new window,
* ``rst_n`` sets every result to zero.

DDMTD_CFG is sent continuously to the helper domain. A new k applies from
the next window start, and a window in which the local and rx k differ is
invalid. The results of a port that is not built are zero and never
updated.

10 Coarse-Fine Merger
=====================

10.1 Captures
-------------

Each port's merger turns the framer's timing event into the receive
timestamp t_rx of the marker, equal to R of section 8.2 to within the
phase error. The event's request toggle, launched at E + 6 rx_clk cycles,
is captured on clk twice:

* rising capture: a two-stage rising-edge synchronizer, and Cr is the time
  value of the cycle in which its output first differs from its previous
  level,
* falling capture: a two-stage falling-edge synchronizer followed by one
  rising-edge flop, and Cf is the time value of the cycle in which that
  flop's output first differs.

Let m0 be the last clk rising edge at or before E, and phi = (t(E) -
t(m0)) / P the true phase. Then Cr = T(m0 + 8) for every phi, Cf = T(m0 + 8)
for phi below 1/2, and Cf = T(m0 + 9) for phi above 1/2. Each capture
carries its epoch.

10.2 Rule
---------

The merger chooses the capture and the signed phase s from the DDMTD phase
of the port as given in the following table. The fine phase is usable when
phase_valid is set, no holdoff runs and the event's bitslip equals that of
the previous event taken (section 10.4). The chosen sampling
edge then lies at least a quarter period from the rx_clk edge that launched
the toggle.

======  ==============  =======  =============  ======
Usable  Phase           Capture  s              coarse
======  ==============  =======  =============  ======
no      any             Cr       0              1
yes     0 to 4095       Cf       phase          0
yes     4096 to 12287   Cr       phase          0
yes     12288 to 16383  Cf       phase - 16384  0
======  ==============  =======  =============  ======

For phases above one half the falling capture lands one cycle later, and s
is negative there, so a phase that jitters across the wrap gives the same
arrival to within the phase error.

10.3 Arithmetic
---------------

With C the chosen capture, the merger computes exactly

   fine     = floor((15 x s + 1) / 2)
   total    = fine + corr - 983040
   subsec   = C.subsec + total

where fine is 7.5 x s rounded to nearest with halves up, and 983040 is
(RxEventLatency + 2) x 122880. total is always negative. When subsec is
negative, LsbPerSec is added and the seconds are C.sec - 1 modulo 2^48,
otherwise they are C.sec. The stamp carries the epoch of C and the coarse
flag from the table.

10.4 Timing and Resets
----------------------

The stamp is valid for one cycle, the cycle that starts at clk edge m0 + 16
for phi below 1/2 or m0 + 17 above it, which is 10.5 to 11.5 clk periods
after the toggle launch. In silicon a metastable first stage of the
capture that is not chosen can delay the stamp by one cycle without
changing its value. The merger takes a new event every cycle. It
returns the acknowledge toggle in the cycle after both captures are
latched (edge m0 + 10 or m0 + 11), and the framer can launch its next event
from then on.

The raw ``rx_rst_n[p]`` is synchronized on clk and asserts at once. While it
is low, for 7 clk cycles after its synchronized release, and for 7 cycles
after the merger's own reset, the merger tracks the toggle. It follows the
toggle without producing events, clears half-captured events and returns
the acknowledge equal to the synchronized toggle. A toggle change caused
by a reset of either side is therefore never an event, and a pending
framer event is released without a stamp and without a count.

After an rx reset, and after ``rst_n``, the merger marks its stamps coarse
(rising capture, s = 0) for a holdoff of 65535 clk cycles (123 us) from the
synchronized release. The rx clock can return at another phase, and the
DDMTD needs up to a beat plus a window, the crossing and the division to
clear phase_valid. For the same reason an event whose bitslip differs from that
of the previous event taken since the merger's own reset is coarse itself
and restarts the holdoff when it is taken, because a realignment without an
rx reset moves the rx clock by whole bits. A reset of ``dmtd_rst_n`` alone
makes stamps coarse while phase_valid is clear. The merger counts nothing.

11 Exchange Engine
==================

11.1 Roles
----------

Each port has a role of DISABLED (0), MASTER (1) or SLAVE (2), held in the
ROLES register. The register file refuses a write that would make both
ports SLAVE or set a role of 3 (section 15.1). Should both fields read SLAVE
all the same, port 0 is served as the slave and port 1 stays idle, and a
role of 3 is treated as DISABLED.

A port runs only when its link is up and its role was the same in the
previous cycle, and the slave port also only when the slave port index is
unchanged. Any role change therefore stops the port for at least one cycle
and frees its state. Inputs that do not fit a port are handled as follows:

* SYNC receive stamps, messages and DELAY_REQ transmit stamps on a port
  that is not the running slave, and SYNC transmit stamps on a port that is
  not a running master, are ignored and not counted,
* a DELAY_REQ receive stamp on a port that is not a running master is
  dropped and counted (unknown_seq).

The engine asks the framer for one marker or one message at a time per
port. A request, once valid, stays valid and stable until the framer takes
it, and it is never withdrawn, not even on a link loss, a role change or a
step. The marker or message then still goes out, and its stamp or answer
is dropped by the rules below. A port's master side and the slave never
present requests at the same time. Marker requests carry the kind and the
16-bit sequence number, of which the framer sends the low eight bits.
Message requests also carry the epoch, the flags (bit 0 coarse) and the time
value. The transmit and receive stamps of a marker carry its 8-bit number.

11.2 Master Port
----------------

A master port sends a SYNC every 2^S clk cycles, where S is SYNC_CFG (14 to
24, 17 at reset, which gives 245.76 us or about four per millisecond). The
SYNC timer is zero while the port is stopped and ticks whenever its low S
bits are all ones, so the steady interval is exactly 2^S cycles. A tick
makes a SYNC due. A due SYNC waits while the previous SYNC's FOLLOW_UP is
still owed or another request is loaded, and further ticks are absorbed, so
SYNCs are never doubled. The sequence number is a 16-bit counter that is 0
after ``rst_n`` and increments with every SYNC, so the first SYNC after
``rst_n`` carries 0. It is kept across role changes and link losses.

A stamp carries only the low eight bits n of its marker's number. The port
extends n to 16 bits as the most recent SYNC number it has sent whose low
eight bits equal n, that is L - ((L[7:0] - n) mod 2^8), where L is the
number of the last SYNC loaded into the request register before the cycle of
the stamp. For example, L = 0x1203 and n = 0xFE give 0x11FE. L is kept across
role changes and link losses like the counter, so a DELAY_REQ that arrives
before the first SYNC of a new MASTER period is extended against the last
SYNC of the earlier one. Before the first SYNC after ``rst_n`` no stamp is
extended, because the DELAY_REQ stamps of that time are dropped (see below)
and no SYNC stamp is owed.

When the SYNC's transmit stamp returns, the port owes a FOLLOW_UP with the
stamp's extended number (the SYNC's own), the value t1 = t_tx + tx_fixed,
the stamp's epoch and flags 0. Each DELAY_REQ receive stamp enters a queue
of four for a DELAY_RESP with the stamp's extended number, the value
t4 = t_rx - rx_fixed, the stamp's epoch and the stamp's coarse flag. A
stamp that finds the queue full is dropped and counted (resp_drop).

The port has one request register. When it is free, it is loaded with the
FOLLOW_UP first, then a due SYNC, then the oldest DELAY_RESP. A SYNC is
valid from the next cycle. For a message the fixed delay of this port's
active calibration in the load cycle is applied in place, carrying or
borrowing across the second exactly, and the request is valid 5 cycles
after the load, or 6 when the second wraps. A stamp in cycle c thus gives a
message request in cycle c + 6 or c + 7 at the earliest.

When a master port stops, its timer, due SYNC and owed FOLLOW_UP are
cleared. A held FOLLOW_UP, the queued responses and a message still being
adjusted are dropped, and each counts resp_drop. A request already
presented stays and goes out. A SYNC stamp that returns after the stop
gives no FOLLOW_UP.

After ``rst_n`` the sequence number and the epoch restart at 0, so words
sent before the reset could be taken for new ones. A port therefore sends
its first SYNC after ``rst_n`` only when it has held the MASTER role (the
link state does not matter) for 2 x XCHG_TIMEOUT cycles, to within 2
cycles, at the first timer tick after that. Until that first SYNC, every
DELAY_REQ receive stamp is dropped and counted (unknown_seq) and gets no
DELAY_RESP. Later role changes need no wait until the next ``rst_n``,
because the sequence number and the epoch continue.

The following operating conditions apply to every link:

* the slave's XCHG_TIMEOUT is not above the master's, and the round trip is
  below XCHG_TIMEOUT, because the quiet period after ``rst_n`` must outlast
  every word and entry of the earlier incarnation,
* the slave's XCHG_TIMEOUT is below 2^6 sync intervals of the upstream
  master (2^(S+6) cycles of the master's clk), because the slave table and
  the master match markers on eight bits and judge age modulo 2^8, so the
  entries and words alive at one time must span fewer than 2^7 numbers.

The reset value of XCHG_TIMEOUT (2^19 cycles) meets the second condition at
every legal S. It is half the limit at S = 14 and further below it at larger
S, which covers any clock offset within the tolerance of the link. The slave
also bounds the timeout it applies (section 11.4) to 60 sync intervals at
S = 14, which is below 2^6 intervals at every legal S. A setting that breaks
the second condition is therefore still safe for the table, and together
with the 16-bit check of section 11.3 no exchange is completed from pieces
of two exchanges.

11.3 Slave Port
---------------

The slave keeps up to four exchanges in flight in a table indexed by
seq[1:0]. An entry holds t1 (from the FOLLOW_UP), t2 (the SYNC's receive
stamp), t3 (the DELAY_REQ's transmit stamp) and t4 (from the DELAY_RESP),
each with its epoch and, for t1, t2 and t4, its coarse flag.

Every arrival is matched on the low eight bits of its sequence number, also
a FOLLOW_UP or DELAY_RESP that carries all 16. In this section n stands for
those eight bits, and two numbers are equal when their low eight bits are.
Number a is newer than b when (a[7:0] - b[7:0]) modulo 2^8 lies in 1 to
127, so equal numbers are not newer. The DELAY_REQ carries the SYNC's
eight bits with the upper eight bits zero.

The FOLLOW_UP and the DELAY_RESP of one entry must in addition agree on all
16 bits. An entry opened by a SYNC stamp holds the stamp's eight bits with
the upper eight bits zero. The entry takes the 16-bit number of the first of
its FOLLOW_UP and DELAY_RESP that it stores and keeps it, and the other one
is stored only when its 16-bit number equals the kept number. When the
DELAY_RESP is stored first, a FOLLOW_UP that disagrees is dropped and the
entry keeps the DELAY_RESP as t4. The record carries the kept number, which
is then the FOLLOW_UP's.

An entry is opened by whichever of the SYNC's receive stamp and its
FOLLOW_UP arrives first, because the FOLLOW_UP can overtake the merger. A
SYNC receive stamp whose epoch is not the current local epoch is dropped
and counted as freed, and opens nothing. Every other arrival is handled by
the state of slot seq[1:0] as given in the following table. A ready entry
(section 11.4) is frozen, so no arrival changes it.

==========  ================================================  ======================================================
Arrival n   Slot state                                        Outcome
==========  ================================================  ======================================================
SYNC stamp  free                                              Open with t2, DELAY_REQ n wanted
SYNC stamp  holds n without t2                                Store t2, DELAY_REQ n wanted
SYNC stamp  holds n with t2                                   Drop (unknown_seq)
SYNC stamp  holds an older number, not ready                  Free it (slot_reuse), open with t2, DELAY_REQ n wanted
SYNC stamp  holds a newer number, or is ready                 Drop (unknown_seq), no DELAY_REQ
FOLLOW_UP   free                                              Open with t1
FOLLOW_UP   holds n without t1 or t4                          Store t1, keep its 16-bit number
FOLLOW_UP   holds n without t1, t4 of the same 16-bit number  Store t1
FOLLOW_UP   holds n without t1, t4 of another 16-bit number   Drop (unknown_seq)
FOLLOW_UP   holds n with t1                                   Drop (unknown_seq)
FOLLOW_UP   holds an older number, not ready                  Free it (slot_reuse), open with t1
FOLLOW_UP   holds a newer number, or is ready                 Drop (unknown_seq)
DELAY_RESP  holds n with t3, without t1 or t4                 Store t4, keep its 16-bit number
DELAY_RESP  holds n with t3 and t1 of the same 16-bit number  Store t4
            and without t4
DELAY_RESP  holds n with t3 and t1 of another 16-bit number   Drop (unknown_seq)
            and without t4
DELAY_RESP  any other state                                   Drop (unknown_seq)
==========  ================================================  ======================================================

A DELAY_RESP that arrives after its entry timed out, or before t3, is
therefore dropped and counted as unknown_seq and never opens an entry. A
dropped FOLLOW_UP or DELAY_RESP of another 16-bit number leaves its entry
unchanged, so the entry completes only if the matching word still arrives,
and is otherwise freed by its timeout. This refuses a DELAY_RESP whose
number was damaged above bit 7, and one that the master extended to a
later SYNC with the same low eight bits (section 11.2).

DELAY_REQs are presented one at a time, for the lowest slot among the
entries that want one, in the cycle after the SYNC stamp at the earliest.
No DELAY_REQ is presented in a cycle with a step or a stop, with the
entry's timeout, or with a SYNC stamp or FOLLOW_UP addressed to its slot,
and it follows one cycle later if the entry still wants it. A DELAY_REQ
presented in cycle c is offered to the framer from cycle c + 1, so the
framer takes it in cycle c + 1 at the earliest. A DELAY_REQ not yet
presented disappears with its entry. A DELAY_REQ already presented stays
until the framer takes it, even after its entry is freed. When it is
taken, the entry of its number that holds t2 at that step of the cycle
(section 11.4) counts it as its own DELAY_REQ, whether that entry presented
it or opened after it was presented, and then wants no other. At most one
DELAY_REQ is therefore taken for each entry. A DELAY_REQ transmit stamp is
stored as t3 only in the entry of its number whose DELAY_REQ was taken by
the framer, that has no t3, and when the stamp carries the current epoch.
Otherwise it is ignored and not counted, because its exchange was already
freed and counted.

The epoch is 8 bits wide. The rules assume that it does not wrap while a
stamp or message of the same epoch is still alive, that is, fewer than 256
steps within an entry's timeout (section 11.4).

11.4 Order Within a Cycle
-------------------------

The three inputs of the slave (SYNC receive stamps, DELAY_REQ transmit
stamps and messages) have no ready signal, so all three can arrive in one
cycle, also for the same slot. The table applies the following steps in
this order, each seeing the result of those before:

#. flush on a local step, a slave link loss or a role change: every
   entry, ready ones included, is freed and counted (freed),
#. timeout: an entry that is not ready and was opened T cycles ago is
   freed and counted (timeout), while a ready entry never times out. T is
   XCHG_TIMEOUT in the cycle of the open, taken as 1 when it is 0 and as
   983,040 (0xF0000) when it is larger than 983,040,
#. dispatch: when the arithmetic is idle and there was no flush, the
   oldest ready entry is copied into the arithmetic and freed, and the
   inputs of the same cycle see the slot free,
#. the SYNC receive stamp,
#. the DELAY_REQ transmit stamp,
#. the message (FOLLOW_UP or DELAY_RESP),
#. the DELAY_REQ presented, or taken by the framer,
#. completion: an entry that holds t1 to t4 becomes ready at the end of
   the cycle when epoch(t1) equals epoch(t4) and epoch(t2) and epoch(t3)
   both equal the current epoch, and is otherwise freed and counted
   (epoch_bad).

Ready entries wait in the table in the order in which they became ready,
and entries that became ready in the same cycle go in slot order. The
outcomes of requests that meet in one cycle follow from this order and are
listed in section 17.

11.5 Round-Trip Check and Records
---------------------------------

The arithmetic takes the calibration (tx_fixed, rx_fixed and alpha of the
slave port) from the active set in the dispatch cycle and latches all its
inputs there. An exchange in the arithmetic is never aborted. A computed
exchange is discarded and counted (rtt_bad) when diff(t4, t1), diff(t3, t2)
or the round trip lies outside the signed 64-bit range, when the round
trip is negative, or when it exceeds RTT_MAX x 2^16 LSB (a round trip equal
to it passes). The check also catches a master whose time restarted from
reset. diff(t2, t1) outside the signed 64-bit range is not an error. It
sets offset_wide, so a master step of any size still reaches the servo.

Every other exchange is published to the servo and the register file as
one record, in the order the entries became ready, and counted
(exchange_ok). The record holds the FOLLOW_UP's 16-bit sequence number,
the local epoch (of t2 and t3), the remote epoch (of t1 and t4), t1 to t4
as received (t1 and t4 already include the master's fixed delays), rtt,
delay, offset, offset_sec, offset_sub, and two flags:

* coarse, set when the FOLLOW_UP, the SYNC's receive stamp or the
  DELAY_RESP was coarse, and
* offset_wide, set when the offset does not fit the signed 64-bit range.

Only entries of the current epoch are dispatched. A step, link loss or
role change after the dispatch still gives the record, with its own local
epoch, and the servo drops it (section 13.1). Such records still reach the
REC registers. When the arithmetic is idle, the record is published 621
clk cycles after the cycle in which the last piece arrived. Exchanges that
are ready while the arithmetic is busy are published one every 620 cycles.

A single bit error in a marker shows as a code or disparity error by the
next word's K28.5 at the latest, and section 8.3 drops the marker. A change
confined to one data character fails the check character (section 7.1),
so two bit errors in one character cannot turn SYNC n+1 into SYNC n or a
DELAY_REQ into another number. IDLE and every fixed primitive whose last
two data characters are equal cannot become a marker through one damaged
character, and a header damaged into a marker is refused by the info word
that follows it. A marker that arrives while a message is assembled or
discarded is refused as well.

Two cases remain, and their rates are residual rates in the same sense as
that of the message CRC, which passes about one damaged message in 2^16.
A user ordered set with variable data characters that is damaged into a
marker passes the check with probability 2^-8. A marker with errors in two
or more characters, none of them shown as a code or disparity error, passes
when the damaged word still carries a matching check, which holds for about
one such word in 2^8. A wrong marker that passes can mix two SYNCs in one
record, wrong by about one sync interval. The round-trip check discards
that record when the sync interval exceeds the round trip. Otherwise one
wrong record is published, and because its offset (about half an interval)
is above any useful step threshold, a servo in PHASE only counts it toward
step_run.

11.6 Counts
-----------

The engine counts the table's events on the slave port and a master's
events on its own port. Several events of one count in one cycle give one
pulse each in consecutive cycles, so a flush that frees three entries
counts three. A table event is counted on the port that was the slave port
in the cycle of the event, also when the role changes in the next cycle.
The following table gives the cycle of the first pulse.

===========================  =====================================  ===============================  ===========
Source                       Counts                                 Cycle c                          First pulse
===========================  =====================================  ===============================  ===========
Slave table                  unknown_seq, timeout, epoch_bad,       Table step (section 11.4)        c + 3
                             slot_reuse and freed
Master port                  resp_drop, and unknown_seq before the  Stamp, or first cycle in which   c + 3
                             first SYNC                             the port is stopped
Port not a running master    unknown_seq of a DELAY_REQ             Stamp                            c + 2
Arithmetic                   exchange_ok                            Record valid                     c + 2
Arithmetic                   rtt_bad                                Record would have been valid     c + 1
===========================  =====================================  ===============================  ===========

12 Exchange Arithmetic
======================

All quantities are integers in 2^-16 ns. The results are exact, and the
reference model uses the same rules. For two timestamps a and b

   diff(a, b) = (a.sec - b.sec) x LsbPerSec + (a.subsec - b.subsec)

with the sign of the seconds difference kept, so a seconds rollover during
an exchange needs no special case. The following table gives the results
in order of computation.

==========  ======================================================================  ====================
Result      Rule                                                                    Width
==========  ======================================================================  ====================
rtt         diff(t4, t1) - diff(t3, t2) - tx_fixed - rx_fixed                       signed 64
r           floor(((2^32 + alpha) x 2^65 + (2^33 + alpha)) / (2 x (2^33 + alpha)))  unsigned Q0.64
delay       floor((rtt x r + 2^63) / 2^64)                                          signed 64
offset      diff(t2, t1) - rx_fixed - delay                                         signed 64, saturated
offset_sec  floor(offset_exact / LsbPerSec)                                         signed 49
offset_sub  offset_exact - offset_sec x LsbPerSec                                   unsigned 46
==========  ======================================================================  ====================

The ratio r is (1 + alpha/2^32) / (2 + alpha/2^32) in Q0.64, rounded to
nearest with halves up, and lies between 1/3 and 3/5. The product rtt x r
is formed at its full 128 bits, because a signed 64-bit product of rtt and
2^32 + alpha would overflow from rtt = 2^31 LSB (32.77 us) at alpha = 0.
The delay is rounded to nearest with halves up.

offset_exact is the offset at unlimited width. offset_sec and offset_sub
always hold it exactly as offset_sec x LsbPerSec + offset_sub with
0 <= offset_sub < LsbPerSec, computed by an exact division of the full
offset. offset_sec wraps only when floor(offset_exact / LsbPerSec) lies
outside -2^48 to 2^48 - 1. That needs a seconds difference of t2 and t1
within (rx_fixed + abs(delay)) / LsbPerSec + 1 s of 2^48 s or -2^48 s.
When offset_exact lies outside the signed 64-bit range, offset_wide is set
and offset saturates at -2^63 or 2^63 - 1. The round-trip checks of section
11.5 apply to rtt, and a diff(t2, t1) outside the signed 64-bit range does
not discard the exchange. The arithmetic unit latches its inputs in its
start cycle c and raises done in cycle c + 617 for every input.

13 Servo
========

13.1 Inputs
-----------

The servo acts on the slave port s, which is port 0 when its role is SLAVE,
otherwise port 1 when its role is SLAVE, otherwise none. The port is up for
the servo (link_ok) when it exists and its link monitor reports link up.

A frequency update is a cycle in which the DDMTD announces a new result for
port s with its frequency error valid. Announcements with the frequency
error invalid are ignored. Every frequency update, in any state and with
SERVO_EN either way, is latched into FREQ_ERROR.

Every published exchange record is old, coarse or valid as defined in the
following table, and a valid record can also be inside or large. abs() is
the exact magnitude, so abs(-2^31) is 2^31. Comparisons against thresholds
are strict in both directions.

======  ==========================================================
Class   Condition
======  ==========================================================
old     The record's local epoch differs from the current epoch
coarse  Not old, and the record's coarse flag is set
valid   Not old, and the coarse flag is clear
inside  Valid, offset_wide clear, and abs(offset) < PHASE_THRESH
large   Valid, and offset_wide is set or abs(offset) > STEP_THRESH
======  ==========================================================

An old record is dropped in every state and only restarts the miss timer
(section 13.6). An exchange that started before a step therefore never
causes a second step.

13.2 States
-----------

The servo has the states listed in the following table. The HOLDOVER flag
of STATUS is high exactly when the state is HOLDOVER.

========  ====  ===================================================================
State     Code  Activity
========  ====  ===================================================================
IDLE      0     SERVO_EN low, or waiting for the slave port and its frequency error
FREQ      1     Frequency loop on every frequency update
STEP      2     Frequency loop, and the first valid record at a small frequency
                error steps or enters PHASE
PHASE     3     Phase loop on every valid record that is not large, frequency
                aid while the phase term is held at the bound
HOLDOVER  4     Word held at the integrator, no loop updates
========  ====  ===================================================================

The servo keeps six 8-bit run counters that saturate at 255: freq_ok,
freq_bad, phase_ok, phase_bad, large and missed. "Counters clear" below
sets all six to zero. A run length of 0 in RUNS behaves as 1. A MISSED_RUN
of 0 disables holdover by missed exchanges.

13.3 Transitions
----------------

Clearing SERVO_EN acts at once in any state, also in the middle of an
operation. It empties the event buffers and abandons a loop step in
progress. A step request already sent still completes at the time base,
and the servo ignores its answer. Otherwise the servo handles one event at
a time and, between events, checks in this order:

#. in FREQ, STEP or PHASE, whether the slave port's link is down, went
   down at any time since the last check, or the slave port changed,
#. in PHASE, whether missed has reached MISSED_RUN,
#. in HOLDOVER with cause LINK, whether the exit condition holds,
#. a waiting record,
#. a waiting frequency update.

The following table gives every transition.

+-------------------+-------------------------------+--------------+-------------------------------+
| From              | Event                         | To           | Action                        |
+===================+===============================+==============+===============================+
| any               | SERVO_EN low                  | IDLE         | Lock flags low, counters      |
|                   |                               |              | clear, word follows           |
|                   |                               |              | DAC_MANUAL                    |
+-------------------+-------------------------------+--------------+-------------------------------+
| IDLE              | SERVO_EN high, link_ok and    | FREQ         | Counters clear                |
|                   | port s frequency error valid  |              |                               |
+-------------------+-------------------------------+--------------+-------------------------------+
| FREQ              | Frequency update              | FREQ         | Frequency loop step, freq_ok  |
|                   |                               |              | counts abs(y) < FREQ_THRESH   |
+-------------------+-------------------------------+--------------+-------------------------------+
| FREQ              | freq_ok reaches freq_lock_run | STEP         | FREQ_LOCK set, counters clear |
+-------------------+-------------------------------+--------------+-------------------------------+
| STEP              | Frequency update              | STEP         | Frequency loop step,          |
|                   |                               |              | frequency unlock counting     |
+-------------------+-------------------------------+--------------+-------------------------------+
| STEP              | Valid record, entry allowed,  | PHASE        | Integrator loaded from the    |
|                   | not large                     |              | word, bound flag clear,       |
|                   |                               |              | record used as first phase    |
|                   |                               |              | update                        |
+-------------------+-------------------------------+--------------+-------------------------------+
| STEP              | Valid record, entry allowed,  | STEP         | Step request by -offset,      |
|                   | large                         |              | state held until done or      |
|                   |                               |              | refused                       |
+-------------------+-------------------------------+--------------+-------------------------------+
| STEP              | Valid record, entry not       | STEP         | None                          |
|                   | allowed                       |              |                               |
+-------------------+-------------------------------+--------------+-------------------------------+
| STEP              | Step done                     | PHASE        | Integrator loaded from the    |
|                   |                               |              | word, bound flag clear,       |
|                   |                               |              | counters clear                |
+-------------------+-------------------------------+--------------+-------------------------------+
| STEP              | Step refused                  | STEP         | Next valid record is checked  |
|                   |                               |              | again                         |
+-------------------+-------------------------------+--------------+-------------------------------+
| PHASE             | Valid record, not large       | PHASE        | Phase loop step, large and    |
|                   |                               |              | missed cleared, lock          |
|                   |                               |              | counting, recovery flag clear |
+-------------------+-------------------------------+--------------+-------------------------------+
| PHASE             | Frequency update, recovery    | PHASE        | Recovery step, frequency      |
|                   | flag set                      |              | unlock counting               |
+-------------------+-------------------------------+--------------+-------------------------------+
| PHASE             | Frequency update, recovery    | PHASE        | Aid step, frequency unlock    |
|                   | flag clear, bound flag set    |              | counting                      |
+-------------------+-------------------------------+--------------+-------------------------------+
| PHASE             | Frequency update, both flags  | PHASE        | Frequency unlock counting     |
|                   | clear                         |              |                               |
+-------------------+-------------------------------+--------------+-------------------------------+
| PHASE             | Valid record, large           | PHASE        | large counts, integrator and  |
|                   |                               |              | word hold, missed cleared,    |
|                   |                               |              | recovery flag clear           |
+-------------------+-------------------------------+--------------+-------------------------------+
| PHASE             | large reaches step_run        | STEP         | Step request by -offset,      |
|                   |                               |              | PHASE_LOCK cleared, counters  |
|                   |                               |              | clear                         |
+-------------------+-------------------------------+--------------+-------------------------------+
| PHASE             | Coarse record                 | PHASE        | missed counts, recovery flag  |
|                   |                               |              | set                           |
+-------------------+-------------------------------+--------------+-------------------------------+
| PHASE             | Missed exchange (timer)       | PHASE        | missed counts                 |
+-------------------+-------------------------------+--------------+-------------------------------+
| PHASE             | missed reaches MISSED_RUN     | HOLDOVER     | Cause MISSED, lock flags low, |
|                   |                               |              | counters clear, word set to   |
|                   |                               |              | integrator                    |
+-------------------+-------------------------------+--------------+-------------------------------+
| STEP, PHASE       | freq_bad reaches unlock_run   | FREQ         | Lock flags low, counters      |
|                   |                               |              | clear, integrator loaded from |
|                   |                               |              | the word                      |
+-------------------+-------------------------------+--------------+-------------------------------+
| FREQ, STEP, PHASE | Port s link down, or slave    | HOLDOVER     | Cause LINK, lock flags low,   |
|                   | port changed or removed       |              | counters clear, word set to   |
|                   |                               |              | integrator                    |
+-------------------+-------------------------------+--------------+-------------------------------+
| HOLDOVER          | Cause LINK: link_ok and port  | FREQ or STEP | See below                     |
|                   | s frequency error valid       |              |                               |
+-------------------+-------------------------------+--------------+-------------------------------+
| HOLDOVER          | Cause MISSED: a valid record  | FREQ or STEP | See below, the record is used |
|                   |                               |              | for nothing else              |
+-------------------+-------------------------------+--------------+-------------------------------+
| HOLDOVER          | Cause MISSED: link down or    | HOLDOVER     | Cause becomes LINK            |
|                   | slave port changed            |              |                               |
+-------------------+-------------------------------+--------------+-------------------------------+

On leaving HOLDOVER the servo goes to STEP with FREQ_LOCK set when port s's
frequency error is valid and abs(y) < FREQ_THRESH in the leaving cycle, and
to FREQ with FREQ_LOCK low otherwise. Counters clear. In STEP a coarse or
old record is ignored and counts no miss. In FREQ records are ignored. A
record that steps in STEP and the direct entry from STEP to PHASE clear no
counters, so freq_bad keeps counting across them.

Entry is allowed when the frequency error of the most recent frequency
update of port s (the value of FREQ_ERROR) satisfies abs(y) <
ENTRY_THRESH. Entry is judged in the cycle in which the record arrives,
so a record that meets a frequency update in the same cycle is judged
against the value before that update, and a record that waits in its
buffer is not judged again. STEP and PHASE both judge
an offset against STEP_THRESH: STEP steps on the first large record at an
allowed entry, and PHASE steps after step_run large records. Every offset
below STEP_THRESH is removed by the phase loop at the bound, so a relock
does not step the time base for a few picoseconds. Section 13.10 gives the
budget behind ENTRY_THRESH, PHASE_BOUND, BOUND_FREQ and STEP_THRESH.

A link loss or a change of the slave port is seen by the check of the
cycle in which it happens, and is kept for a later check only when the
servo is busy in that cycle. A change that meets the HOLDOVER exit decision
therefore acts once, and the exit waits one cycle. In HOLDOVER with cause
MISSED, a valid record that meets a link loss or slave-port change in its
cycle is used for nothing, and the cause becomes LINK.

FREQ_LOCK is set only on entering STEP, from FREQ or from HOLDOVER. It is
judged from the measured frequency error alone, whether or not the word
sits at a rail. A step clears only PHASE_LOCK, so FREQ_LOCK stays set
through a step. FREQ_LOCK falls on HOLDOVER, on SERVO_EN low, or after
unlock_run consecutive frequency updates with abs(y) > FREQ_UNLOCK in STEP
or PHASE.

13.4 Phase Lock
---------------

After each valid record in PHASE that did not issue a step, including a
large one, the servo counts lock. phase_ok counts records with abs(offset)
< PHASE_THRESH and is cleared by any other, and PHASE_LOCK is set when
phase_ok reaches phase_lock_run. While PHASE_LOCK is set, phase_bad counts
records with abs(offset) > PHASE_UNLOCK and is cleared by any other. When
phase_bad reaches unlock_run, PHASE_LOCK falls, the state stays PHASE and
both counts clear. A record with offset_wide counts as above every
threshold.

13.5 Loop Arithmetic
--------------------

The integrator I and the output W are unsigned 36-bit values in 2^-16 of a
DAC code, in the range 0 to MaxI = 2^36 - 1. ``dac_word`` is W[35:16].
A gain g is a 16-bit unsigned mantissa and a 5-bit shift, and for a signed
error e (abs(e) <= 2^31)

   mul(g, e) = sign(e) x min(floor(mant x abs(e) / 2^shift), 2^36)

so the product is truncated toward zero. The frequency loop uses e = y with
the gains FREQ_KP and FREQ_KI. The phase loop uses e = -offset, clamped to
-2^31 and 2^31 - 1, with PHASE_KP and PHASE_KI. A positive frequency error
therefore raises the word, and a positive offset (slave ahead) lowers it.
One loop step computes, with exact integers:

   dI = mul(Ki, e),  P = mul(Kp, e),  S = I + dI + P

   I' = max(I, clamp(MaxI - P, 0, MaxI))   when dI > 0 and S > MaxI
   I' = min(I, clamp(-P, 0, MaxI))         when dI < 0 and S < 0
   I' = clamp(I + dI, 0, MaxI)             otherwise

   W' = clamp(I' + P, 0, MaxI)

The first two lines are the anti-windup rule. When the output would pass a
rail, the integrator moves at most up to the point where the output meets
the rail, never past it and never away from it. Every loop step writes
``dac_word`` = W'[35:16] and pulses ``dac_load``, also when the value is
unchanged.

In PHASE the phase term is bounded. Let B = PHASE_BOUND x 2^16 and
P0 = mul(PHASE_KP, e). When abs(P0) <= B the phase step is the loop step
above and clears the bound flag. When abs(P0) > B the step is held at the
bound: P = sign(P0) x B, dI = 0, so I' = I and W' = clamp(I + P, 0, MaxI),
and the bound flag is set with the sign of P0. The phase integrator
therefore never winds up while the term is held.

While the bound flag is set, every frequency update in PHASE makes an aid
step. With h = +1 for a flag set by a positive P0 and h = -1 otherwise, it
is the loop step above with

   e = clamp(y + h x BOUND_FREQ, -2^31, 2^31 - 1),
   dI = mul(FREQ_KI, e),  P = h x B

and it leaves the flag unchanged. The integrator thus follows the measured
frequency error until the DDMTD sees the recovered clock BOUND_FREQ away
from the local one, in the direction that removes the offset. The aid
runs only while the term is held, so it adds no frequency noise in steady
state. In PHASE, abs(W - I) <= B after every step, except where W is
clamped to a rail.

A coarse record in PHASE sets the recovery flag, and the next valid
record clears it. While it is set, every frequency update in PHASE makes a
recovery step instead of an aid step: the loop step with e = y,
dI = mul(FREQ_KI, y) and P = 0, which also clears the bound flag. A coarse
record means that the clocks have drifted beyond the fine-phase range, for
example through the aid's noise at the bound or a master frequency change
larger than BOUND_FREQ, and the recovery step brings the local clock back
to the recovered clock's frequency so that records turn fine again before
MISSED_RUN is reached.

Other changes of I and W are listed in the following table.

=========================  ========================================  ========
Event                      Effect                                    dac_load
=========================  ========================================  ========
rst_n                      I = W = 0x80000 x 2^16, dac_word 0x80000  no
Entering HOLDOVER          W := I, dac_word = I[35:16]               yes
Entering PHASE from STEP   I := W, word unchanged, both flags clear  no
Entering FREQ by unlock    I := W, word unchanged                    no
SERVO_EN low, every cycle  I := W := DAC_MANUAL x 2^16               see 13.8
=========================  ========================================  ========

STATUS.rail_high is set while ``dac_word`` is 0xFFFFF and STATUS.rail_low
while it is 0, in every state and mode. INTEGRATOR reads I[35:4].
SERVO_STATE.at_bound shows the bound flag. Both flags are clear outside
PHASE.

13.6 Missed Exchanges
---------------------

The servo learns the sync interval from the records. A 26-bit counter
measures the cycles since the previous record of any class. When a record
arrives whose sequence number is the previous record's plus one (modulo
2^16), and a previous record exists since reset, the gap g between the two
arrivals sets the learned exponent L = clamp(msb(g + floor(g / 2)), 14,
24), where msb is the index of the highest set bit. L is 17 after reset.

A miss timer runs only in PHASE and is zero elsewhere. Every record, of
any class, restarts it. When the last record was valid in cycle r, misses
are counted at the ends of cycles r + 3 x 2^(L-1) + j x 2^L for j = 0, 1,
and so on, while the servo is still in PHASE and no record has come. The
first miss is therefore counted 1.5 intervals after the last record, and
one more every interval after that. A miss and a coarse record in the same
cycle count two. HOLDOVER follows within 2 cycles of the miss that reaches
MISSED_RUN when the servo is idle, and one cycle later right after a
load. L is 14 for every interval below 2^14 x 4/3 cycles.

13.7 Step Request
-----------------

The servo's step is relative, by minus the record's offset: step seconds
= -offset_sec (48 bits) and step subsecond = -offset_sub as a 47-bit
two's-complement value, so -LsbPerSec < subsec <= 0. This holds for records
with offset_wide as well. The request is a one-cycle valid pulse, and its
amount is held until the time base answers done or refused. When the servo
is idle, the request is valid 8 cycles after the cycle in which the record
that causes it is published. At most one request is outstanding, and the
servo handles no other event until the answer arrives. After the step the
exchange engine frees its entries, and records of the old epoch that follow
are dropped.

13.8 Sequencing and Manual Mode
-------------------------------

A waiting record and a waiting frequency update are each held in a
one-entry buffer, and a newer one of the same kind replaces a waiting one.
When both wait, the record is handled first. ``dac_load`` is never high in
two consecutive cycles. The cycle in which it is high belongs to the
operation that loaded, so the next decision comes one cycle later after
every load. ``dac_word`` and ``dac_load``
change at most 40 clk cycles after the cycle of the record or update that
caused them (a loop step takes 26 cycles to dac_load), counted from the end
of the operation ahead of it when the servo was busy, and state and flag
changes reach STATUS within 80 cycles of their cause.

While SERVO_EN is low the state is IDLE, the lock flags are low and
``dac_word`` equals DAC_MANUAL. ``dac_load`` pulses in the first cycle of
SERVO_EN low and in the cycle after each write to DAC_MANUAL. A manual load
that falls in a cycle in which ``dac_load`` is already high waits one
cycle, and ``dac_word`` then takes DAC_MANUAL together with the next
pulse. When
SERVO_EN is set, I and W hold the manual value until the frequency loop
starts.

13.9 Reset Gains
----------------

The reset values of the servo registers lock the reference oscillator
(50 ppm per 2^19 codes, 104.8576 units of 2^-40 per code) at the
default interval S = 17 within the lock targets. The following table lists
them. For another interval, software lowers both phase-loop shifts by
17 - S (raising them when S is above 17). The reset STEP_THRESH is the
value for S = 14, and software multiplies it by 2^(S-14) for a longer
interval (3 ns x 2^(S-14)), because the bound removes that much more per
record. PHASE_BOUND, BOUND_FREQ and ENTRY_THRESH serve every S.
BOUND_FREQ is PHASE_BOUND times the oscillator gain, so it changes with
the oscillator.

==============  ===================  ====================================
Register        Reset                Meaning
==============  ===================  ====================================
FREQ_KP         mant 0, shift 0      No proportional term
FREQ_KI         mant 28000, shift 7  218.75 / 2^16 code per unit of 2^-40
PHASE_KP        mant 47787, shift 3  0.0911 code per LSB
PHASE_KI        mant 54613, shift 7  0.00651 code per LSB
FREQ_THRESH     0x00100000           2^-20, about 0.95 ppm
FREQ_UNLOCK     0x00800000           2^-17, about 7.6 ppm
PHASE_THRESH    0x00000800           2048 LSB, 31.25 ps
PHASE_UNLOCK    0x00004000           16384 LSB, 250 ps
STEP_THRESH     0x00030000           196608 LSB, 3 ns
PHASE_BOUND     0x1000               4096 codes, 0.39 ppm
BOUND_FREQ      0x00068DB9           429497 units of 2^-40, 0.39 ppm
ENTRY_THRESH    0x00040000           2^-22, about 0.24 ppm
freq_lock_run   3
phase_lock_run  16
unlock_run      4
step_run        4
MISSED_RUN      8
==============  ===================  ====================================

13.10 Phase-Loop Gain Limits
----------------------------

Let Kp and Ki be the phase-loop gains in codes per LSB (mant / 2^(shift +
16)) and g the oscillator gain in units of 2^-40 per code. One phase update
then removes the fractions

   a = Kp x g x 1.875 x 2^(S-24),  b = Ki x g x 1.875 x 2^(S-24)

of the reported offset from the offset and from the integrated frequency.
The reset gains give a = 0.140 and b = 0.0100 with the reference
oscillator, and the rule of section 13.9 keeps both exactly at every S,
because it changes the gains by the same power of two as the interval.

The frequency error that the phase loop asks of the oscillator is about
a x offset / (2^S x 1.875 ns), several ppm for a few nanoseconds at
S = 14. The DDMTD keeps its fine phase valid only while the local and
recovered clocks differ by less than F = phase_tol x 2^26 / N units of
2^-40, which is 1,044,480 (0.95 ppm) for the reset phase_tol of 255 at
N = 16384 and sixteen times more at N = 1024. Beyond it the records turn
coarse and no longer move the word. The bound of section 13.5 keeps the
difference inside F with the budget

   ENTRY_THRESH + BOUND_FREQ + overshoot < F

where ENTRY_THRESH covers the frequency error left by the frequency loop at
PHASE entry, BOUND_FREQ the difference that the aid settles at, and the
overshoot the aid's approach to it and the DDMTD's noise. The reset values
use 691,641 of the 1,044,480 at N = 16384 and leave 0.32 ppm for the
overshoot. The same budget holds after a master step, a master frequency
change inside BOUND_FREQ, or a relock of an upstream node, because the aid
measures against the recovered clock's present frequency.

At the bound the offset moves by BOUND_FREQ x 2^(S-40) x 1.875 ns per
record, 12.0 ps at S = 14 with the reset value. STEP_THRESH scales with
2^S (section 13.9), so an offset just below it takes about the same number
of records at every S: about 190 records at the bound down to the offset
at which the phase term leaves the bound (686 ps at S = 14), the linear
tail of the PI loop, and phase_lock_run records inside PHASE_THRESH. The
loop model puts the whole at 319 to 380 records from S = 14 to 23, more
than the 300 exchanges within which phase lock follows frequency lock from
a large frequency error, where the first record is stepped. Larger offsets
are stepped. A frequency error left at entry that moves the
offset outward can carry an entry just below STEP_THRESH past it, and the
servo then steps once in PHASE.

Phase lock within 300 exchanges is specified for the reset values of
PHASE_KP and PHASE_KI with the shifts of section 13.9, for every S from 14
to 23, with the reference oscillator. Other phase-loop gains are outside
the specification, and so is phase lock at S = 24 (see below). Larger gains ask more frequency per offset and, at
S = 14 over 10 km, where a record reaches the servo three to four
intervals after its SYNC, leave little stability margin. Smaller gains
slow the lock.

Phase lock is specified for S of 23 or less. SYNC_CFG still accepts 24.

14 PPS and Events
=================

14.1 PPS
--------

A PPS pulse starts when the seconds indication is high in cycle k (the
first cycle of a new second by counting) while PPS_EN is set. ``pps_out``
rises in cycle k+1 and stays high for PPS_CFG.width cycles, as sampled in
cycle k, and a width of 0 acts as 1. The PPS interrupt source pulses in
cycle k+1. Clearing PPS_EN ends a running pulse, and ``pps_out`` is low
from the cycle after the first cycle with PPS_EN clear. A new second during
a pulse restarts the width count. A step never produces a PPS.

``pps_delay_code`` is loaded in cycle k+1 together with the rise and held
until the next pulse starts. With x the subsecond of T(k), which is how far
edge k lies past the true second boundary, the code in 2^-8 ns (256 LSB)
is

   code = floor((122880 + 128 - x) / 256)   when x <= 123008
   code = 0                                 otherwise

which is (122880 - x) / 256 rounded to nearest with halves up, clamped at
0, in the range 0 to 480. The edge after the external delay line then lies
at the boundary plus x + 122880 + 256 x code, which is 2 periods (3.75 ns)
after the true second boundary to within 128 LSB (1.95 ps). This holds for
x up to 122880, which is always the case without slew. With a positive
slew x can reach 155647, the code is then 0 and the edge is late by
x - 122880.

14.2 Events
-----------

Each event input passes through a two-stage bit synchronizer, and an edge
is detected by comparing the synchronizer's output with its value one
cycle earlier. EVENT_CFG selects per input no edge, rising, falling or both
edges. While EVENTS_EN is clear detected edges are dropped, not queued.
After ``rst_n`` an edge is taken when the first synchronizer stage samples
its new level at C4 or later (section 4.1). A level sampled at C3 is the
starting level, so an input that is high when the reset ends gives no
event.

Let k be the first clk rising edge at which the first synchronizer stage
samples the new level. The capture is T(k) with the epoch of cycle k,
together with the edge direction, so a timestamp is between 0 and one
period (1.875 ns) late with respect to the true input edge. It is written
into the input's FIFO at the end of cycle k+2. Several inputs can capture
in the same cycle. A level must be held across at least one sampling edge
to be seen, so a pulse shorter than a period that falls between two edges
gives no event for either of its edges. Two transitions of one input in
consecutive periods are both captured.

Each input has a FIFO of depth 8 in the register file, read through its
event registers (section 15.6). A capture that finds the FIFO full is
dropped, the overflow count increments and the overflow flag is set.

15 Register Map
===============

15.1 Access
-----------

The APB4 slave runs on pclk and forwards each access to the register
storage on clk. ``pready`` stays low until the access has completed there,
and the completing cycle carries ``pready``, ``pslverr`` and ``prdata``.
``prdata`` is zero for writes and for errors. Address bits [1:0] and
``pprot`` are ignored.

An access that starts at pclk edge S (section 4.3) is handed to the bus
bridge at S + 1. Let K1 be the first clk edge after S + 1. The register
storage takes the access at K4, and the bridge takes its response at K5,
or later while its crossing restarts after ``presetn``. Let Q1 be the first
pclk edge after the bridge takes the response. The slave raises ``pready``
at Q4, so the access completes at Q5. K1 and Q1 each carry the one-edge
uncertainty of a synchronizer, and every other edge follows exactly. With
pclk at 200 MHz and clk at 533.33 MHz an access therefore completes at
S + 7 in a simulation without metastability, and at S + 7 to S + 9 in
silicon. The hand-over comes later than S + 1 only while the bridge's
crossing restarts after a reset. An access that starts at R5 is handed over
at R7 or R8. After ``presetn`` the crossing is ready at pclk edge H, the
third rising edge of pclk after the fourth rising edge of clk after P6, and
an access that starts at S (P5 or later) is handed over at the later of
S + 1 and H. With clk at 533.33 MHz, H is P9 if that clk edge comes before
P7 and P10 otherwise. It is therefore P9 with pclk up to 133.3 MHz, P10
above 177.8 MHz, and either one in between, depending on the phase. In
silicon H can come up to two edges later, because both directions of the
restart pass through synchronizers.

A read is served in the cycle that ends at K4, and a write is in force from
the cycle that starts at K4. A STEP_CMD write is therefore a request valid
in cycle q = K4 (section 6.2), and a SLEW_TOTAL write starts a slew in
cycle c = K4 (section 6.3).

An access completes with ``pslverr`` high in the cases of the following
table. It then changes nothing and has no read side effect.

====  ========================================================================================
Case  Access
====  ========================================================================================
1     An access refused by the clk reset, as section 4.3 defines
2     An unmapped offset, including the gaps inside blocks and counter index j of 13 and above
3     A write with ``pstrb`` other than 4'b1111 (partial writes are not supported)
4     A write to a read-only register
5     A ROLES write with both fields SLAVE or any field 3
6     A SYNC_CFG write with a value outside 14 to 24
7     A STEP_CMD write of 3 in [1:0], or of a request while a register step is pending
====  ========================================================================================

A write of case 3 is refused by the APB slave and completes at S + 1
without reaching the register storage.

The unmapped offsets are 0x130 to 0x13C, offset 0x1C of each calibration
block, offsets 0x14 to 0x1C of each event block, and every offset above the
last event block. A read of CAL_COMMIT returns zero without error. The
registers of a feature that is left out stay mapped, read as zero and
ignore writes without error, and so do its bits in CTRL, ROLES, STATUS,
PHASE, IRQ_STATUS and IRQ_ENABLE.

The following table defines the access codes.

====  ====================================================
Code  Meaning
====  ====================================================
RO    Read only, a write completes with PSLVERR
RW    Read and write
W1C   Write 1 to clear
WO    Write only, reads as zero
RS    Read only, with a side effect (snapshot or FIFO pop)
WC    A write of any value clears
====  ====================================================

15.2 Map
--------

The following table lists every register by byte offset. Per-port and
per-input blocks repeat at the stride given.

=============  ================  ======  ==========  ======================================================
Offset         Name              Access  Reset       Description
=============  ================  ======  ==========  ======================================================
0x000          ID                RO      0x57545443  Block identifier
0x004          VERSION           RO      0x00010000  Version 1.0
0x008          FEATURES          RO      build       Built features
0x00C          CTRL              RW      0           Enables
0x010          ROLES             RW      0           Roles of both ports
0x014          SYNC_CFG          RW      17          Sync interval exponent S
0x018          XCHG_TIMEOUT      RW      0x00080000  Exchange timeout, clk cycles
0x01C          RTT_MAX           RW      1000000     Maximum round trip, ns
0x020          LINK_CFG          RW      0x00010410  Link monitor
0x024          DDMTD_CFG         RW      build       DDMTD averaging and tolerance
0x028          STATUS            RO      0           Link, DDMTD and servo status
0x02C          IRQ_STATUS        W1C     0           Interrupt status
0x030          IRQ_ENABLE        RW      0           Interrupt enable
0x034          PHASE             RO      0           Fine phase of both ports, valid or not
0x038          FREQ0             RO      0           Frequency error, port 0
0x03C          FREQ1             RO      0           Frequency error, port 1
0x040 + 0x20p  CAL_TX_FIXED      RW      0           tx_fixed shadow, port p
0x044 + 0x20p  CAL_RX_FIXED      RW      0           rx_fixed shadow, port p
0x048 + 0x20p  CAL_ALPHA         RW      0           alpha shadow, port p
0x04C + 0x20p  CAL_COMMIT        WO      0           Commit the shadows of port p
0x050 + 0x20p  CAL_ACTIVE_TX     RO      0           Active tx_fixed, port p
0x054 + 0x20p  CAL_ACTIVE_RX     RO      0           Active rx_fixed, port p
0x058 + 0x20p  CAL_ACTIVE_ALPHA  RO      0           Active alpha, port p
0x080          FREQ_KP           RW      0x00000000  Frequency loop proportional gain
0x084          FREQ_KI           RW      0x00076D60  Frequency loop integral gain
0x088          PHASE_KP          RW      0x0003BAAB  Phase loop proportional gain
0x08C          PHASE_KI          RW      0x0007D555  Phase loop integral gain
0x090          FREQ_THRESH       RW      0x00100000  Frequency lock threshold, 2^-40
0x094          FREQ_UNLOCK       RW      0x00800000  Frequency unlock threshold, 2^-40
0x098          PHASE_THRESH      RW      0x00000800  Phase lock threshold, 2^-16 ns
0x09C          PHASE_UNLOCK      RW      0x00004000  Phase unlock threshold, 2^-16 ns
0x0A0          STEP_THRESH       RW      0x00030000  Step threshold, 2^-16 ns
0x0A4          RUNS              RW      0x04041003  Run lengths
0x0A8          MISSED_RUN        RW      8           [7:0] missed exchanges before HOLDOVER, 0 disables
0x0AC          DAC_MANUAL        RW      0x80000     [19:0] DAC word while SERVO_EN is low
0x0B0          DAC_WORD          RO      0x80000     [19:0] current DAC word
0x0B4          INTEGRATOR        RO      0x80000000  Servo integrator I[35:4]
0x0B8          SERVO_STATE       RO      0           Servo state and flags
0x0BC          FREQ_ERROR        RO      0           Last frequency update seen by the servo
0x0C0          TIME_SEC_LO       RS      0           sec[31:0], a read takes the time snapshot
0x0C4          TIME_SEC_HI       RO      0           [15:0] sec[47:32] of the snapshot
0x0C8          TIME_NS           RO      0           [29:0] ns of the snapshot
0x0CC          TIME_FRAC         RO      0           [15:0] frac, [23:16] epoch of the snapshot
0x0D0          STEP_SEC_LO       RW      0           Step seconds [31:0]
0x0D4          STEP_SEC_HI       RW      0           [15:0] step seconds [47:32]
0x0D8          STEP_SUB_LO       RW      0           Step subsecond [31:0]
0x0DC          STEP_SUB_HI       RW      0           [14:0] step subsecond [46:32]
0x0E0          STEP_CMD          RW      0           Step request and status
0x0E4          SLEW_RATE         RW      0           [15:0] signed slew per cycle, read sign extended
0x0E8          SLEW_TOTAL        RW      0           Signed slew total, a write starts the slew
0x0EC          PHASE_BOUND       RW      0x1000      [15:0] bound of the phase term, DAC codes
0x0F0          PPS_CFG           RW      53333       [23:0] PPS width in clk cycles (about 100 us)
0x0F4          EVENT_CFG         RW      0x55        Edge selection, two bits per input
0x0F8          BOUND_FREQ        RW      0x00068DB9  Frequency difference at the bound, 2^-40
0x0FC          ENTRY_THRESH      RW      0x00040000  Frequency error for PHASE entry, 2^-40
0x100          REC_SEQ           RS      0           Sequence and epochs, a read takes the record snapshot
0x104          REC_DELAY_LO      RO      0           delay[31:0]
0x108          REC_DELAY_HI      RO      0           delay[63:32]
0x10C          REC_OFFSET_LO     RO      0           offset[31:0]
0x110          REC_OFFSET_HI     RO      0           offset[63:32]
0x114          REC_RTT_LO        RO      0           rtt[31:0]
0x118          REC_RTT_HI        RO      0           rtt[63:32]
0x11C          REC_OFF_SEC_LO    RO      0           offset_sec[31:0]
0x120          REC_OFF_SEC_HI    RO      0           offset_sec[48:32], sign extended
0x124          REC_OFF_SUB_LO    RO      0           offset_sub[31:0]
0x128          REC_OFF_SUB_HI    RO      0           [13:0] offset_sub[45:32]
0x12C          REC_FLAGS         RO      0           [0] coarse, [1] offset_wide
0x140 + 0x10i  REC_Tn_SEC_LO     RO      0           tn sec[31:0], n = i + 1, i = 0 to 3
0x144 + 0x10i  REC_Tn_SEC_HI     RO      0           [15:0] tn sec[47:32]
0x148 + 0x10i  REC_Tn_NS         RO      0           [29:0] tn ns
0x14C + 0x10i  REC_Tn_FRAC       RO      0           [15:0] tn frac
0x180 + 0x40p  COUNT             WC      0           Counter j of port p at +4j, j = 0 to 12 (section 15.4)
0x200 + 0x20i  EVENT_STATUS      RO/W1C  0           FIFO level and overflow of input i
0x204 + 0x20i  EVENT_DATA0       RS      0           Pops the head into the snapshot, returns sec[31:0]
0x208 + 0x20i  EVENT_DATA1       RO      0           Snapshot sec[47:32], epoch, edge and valid
0x20C + 0x20i  EVENT_DATA2       RO      0           Snapshot ns
0x210 + 0x20i  EVENT_DATA3       RO      0           Snapshot frac
=============  ================  ======  ==========  ======================================================

Counters are read and written like RW registers, but any write clears the
counter to zero.

15.3 Fields
-----------

The following table gives the fields of the registers that hold more than
one value. Bits not listed read as zero and ignore writes. The four gain
registers share the layout given under "gains".

============  =========  ==============  ======  =====  ======================================================
Register      Bits       Field           Access  Reset  Meaning
============  =========  ==============  ======  =====  ======================================================
FEATURES      [0]        port1           RO      build  Port1En
FEATURES      [1]        pps             RO      build  PpsEn
FEATURES      [2]        events          RO      build  EventsEn
FEATURES      [11:8]     log2n           RO      build  DdmtdLog2N
CTRL          [0]        SERVO_EN        RW      0      Servo runs
CTRL          [1]        PPS_EN          RW      0      PPS output enabled
CTRL          [2]        EVENTS_EN       RW      0      Event capture enabled
ROLES         [1:0]      role0           RW      0      Port 0 role: 0 DISABLED, 1 MASTER, 2 SLAVE
ROLES         [3:2]      role1           RW      0      Port 1 role, same codes
SYNC_CFG      [4:0]      S               RW      17     Sync interval 2^S cycles, 14 to 24
LINK_CFG      [7:0]      up_run          RW      16     Clean words before link up
LINK_CFG      [15:8]     err_limit       RW      4      Code errors per window before link down
LINK_CFG      [23:16]    err_window      RW      1      Window in units of 256 words
DDMTD_CFG     [2:0]      avg_log2        RW      build  2^avg_log2 beats, reset 15 - DdmtdLog2N within 0..7
DDMTD_CFG     [15:8]     phase_tol       RW      255    Consecutive-phase tolerance, 1/16384 of a period
STATUS        [1:0]      link_up         RO      0      Link up per port
STATUS        [3:2]      phase_valid     RO      0      Fine phase valid per port
STATUS        [5:4]      freq_valid      RO      0      Frequency error valid per port
STATUS        [6]        FREQ_LOCK       RO      0      Frequency lock
STATUS        [7]        PHASE_LOCK      RO      0      Phase lock
STATUS        [8]        HOLDOVER        RO      0      Servo in HOLDOVER
STATUS        [9]        rail_high       RO      0      dac_word is 0xFFFFF
STATUS        [10]       rail_low        RO      0      dac_word is 0
STATUS        [14:12]    servo_state     RO      0      Servo state code (section 13.2)
STATUS        [15]       step_busy       RO      0      A register step is pending
STATUS        [16]       slew_busy       RO      0      A slew is running
STATUS        [31:24]    epoch           RO      0      Current epoch
PHASE         [13:0]     phase0          RO      0      Fine phase, port 0
PHASE         [29:16]    phase1          RO      0      Fine phase, port 1
CAL_COMMIT    [0]        commit          WO      0      1 copies the three shadows of port p to the active set
gains         [15:0]     mantissa        RW      13.9   Gain mantissa, unsigned
gains         [20:16]    shift           RW      13.9   Gain = mantissa x 2^-shift
RUNS          [7:0]      freq_lock_run   RW      3      Updates below FREQ_THRESH for FREQ_LOCK
RUNS          [15:8]     phase_lock_run  RW      16     Records below PHASE_THRESH for PHASE_LOCK
RUNS          [23:16]    unlock_run      RW      4      Updates or records above the unlock thresholds
RUNS          [31:24]    step_run        RW      4      Large records before a step in PHASE
SERVO_STATE   [2:0]      state           RO      0      Servo state code
SERVO_STATE   [3]        freq_lock       RO      0      FREQ_LOCK
SERVO_STATE   [4]        phase_lock      RO      0      PHASE_LOCK
SERVO_STATE   [5]        holdover        RO      0      HOLDOVER
SERVO_STATE   [6]        rail_high       RO      0      Upper rail
SERVO_STATE   [7]        rail_low        RO      0      Lower rail
SERVO_STATE   [8]        at_bound        RO      0      The phase term is held at the bound (section 13.5)
STEP_CMD      [0]        relative        W       0      1 requests a relative step from the STEP registers
STEP_CMD      [1]        absolute        W       0      1 requests an absolute step from the STEP registers
STEP_CMD      [0]        busy            R       0      The register step is pending
STEP_CMD      [1]        last_refused    R       0      The last register step was refused
STEP_CMD      [2]        last_done       R       0      The last register step was applied
EVENT_CFG     [2i+1:2i]  edge_i          RW      1      Input i: 0 off, 1 rising, 2 falling, 3 both
REC_SEQ       [15:0]     seq             RS      0      Sequence number
REC_SEQ       [23:16]    local_epoch     RS      0      Epoch of t2 and t3
REC_SEQ       [31:24]    remote_epoch    RS      0      Epoch of t1 and t4
EVENT_STATUS  [3:0]      level           RO      0      FIFO entries, 0 to 8
EVENT_STATUS  [8]        overflow        W1C     0      A capture was dropped, writing 1 clears flag and count
EVENT_STATUS  [31:16]    overflow_count  RO      0      Dropped captures, saturating at 65535
EVENT_DATA1   [15:0]     sec_hi          RO      0      sec[47:32]
EVENT_DATA1   [23:16]    epoch           RO      0      Epoch of the capture
EVENT_DATA1   [30]       rising          RO      0      The edge was rising
EVENT_DATA1   [31]       valid           RO      0      The pop found an entry
============  =========  ==============  ======  =====  ======================================================

A STEP_CMD write sends one request to the time base with the amount held
in the STEP registers (section 6.2). It clears last_refused and last_done.
A done answer sets last_done, and a refusal sets last_refused.

15.4 Counters
-------------

Each port has thirteen 32-bit counters that saturate at 0xFFFFFFFF. Counter j
of port p is at 0x180 + 0x40 x p + 4 x j and counts one per clk cycle in
which its source is high. A write of any value clears it, and a count in
the same cycle as the clearing write leaves the value 1. The following
table lists the counters.

==  ==============  ============================================================================================================
j   Name            Counts
==  ==============  ============================================================================================================
0   exchange_ok     Records published, including records of an old local epoch
1   resp_drop       Master: DELAY_REQ stamps dropped at a full queue, responses dropped when the port stops
2   freed           Entries freed by a step, a link loss or a role change, and SYNC stamps of an old epoch
3   slot_reuse      Open entries replaced by a newer sequence number
4   rtt_bad         Computed exchanges discarded by the round-trip check
5   epoch_bad       Complete entries whose epochs do not match
6   timeout         Entries timed out
7   unknown_seq     Stamps or messages not taken (section 11.3), DELAY_REQs before a master's first SYNC or on a non-master port
8   event_drop      Timing events dropped at the crossing
9   msg_bad         Messages dropped for CRC, index or length, or left unfinished (section 8.4)
10  code_error      Markers or message words dropped for a code error
11  link_down       Link losses
12  marker_refused  Markers without a code error of their own refused by their check or their context (section 8.3)
==  ==============  ============================================================================================================

15.5 Calibration Shadows
------------------------

Software writes a port's CAL_TX_FIXED, CAL_RX_FIXED and CAL_ALPHA shadows
and then writes CAL_COMMIT with bit 0 set. The three shadows are copied to
the active set in one clk cycle. The exchange engine reads the active set
at the start of each computation, so a commit never splits one exchange's
calibration.

15.6 Snapshots
--------------

Every published exchange record is latched whole into a live copy, which is
zero before the first record. A read of REC_SEQ copies the live copy into
the record snapshot in the clk cycle in which the read is served and returns
its first word. Every other REC register returns the snapshot.

A read of TIME_SEC_LO copies the time and epoch of the clk cycle in which
the read is served into the time snapshot. The other TIME registers return
the snapshot.

A read of EVENT_DATA0 of input i pops the head of that FIFO into the input's
snapshot with valid set and returns sec[31:0]. On an empty FIFO it clears
the snapshot (valid 0) and returns zero.

16 Interrupts
=============

Each IRQ_STATUS bit is set by its source and cleared by writing 1. When a
set and a clear meet in one cycle the set wins. ``irq`` is the OR of the
status bits whose IRQ_ENABLE bit is set, crossed to pclk by a two-stage
synchronizer, and is low while ``presetn`` is asserted. The following
table lists the sources.

=======  ==============  ========================================================
Bits     Name            Set when
=======  ==============  ========================================================
[3:0]    event           In every cycle in which event FIFO i is not empty
[7:4]    event_overflow  Event FIFO i dropped a capture
[8]      freq_lock       FREQ_LOCK rises
[9]      phase_lock      PHASE_LOCK rises
[10]     holdover        HOLDOVER rises
[12:11]  link_up         The link of port p comes up
[14:13]  link_down       The link of port p goes down
[15]     xchg_error      Any counter of either port other than exchange_ok counts
[16]     pps             A PPS pulse starts
[17]     rail            rail_high or rail_low rises
[18]     step_refused    A register step is refused
[19]     step_done       A step from the servo or the registers is applied
=======  ==============  ========================================================

An event bit therefore stays set until its FIFO is drained and the bit is
cleared.

17 Concurrent Requests
======================

The following table gives the outcome wherever two requests can meet on one
register, entry or resource. "Order free" means that either outcome is
correct.

+-------------+-----------------------------------------+------------------------------------------+
| Resource    | Case                                    | Outcome                                  |
+=============+=========================================+==========================================+
| Time base   | Servo and register step requests in the | The servo's step is taken, the register  |
|             | same cycle                              | request is refused in the next cycle     |
+-------------+-----------------------------------------+------------------------------------------+
| Time base   | Step request while another step is busy | Refused in the cycle after its valid     |
|             |                                         | cycle                                    |
+-------------+-----------------------------------------+------------------------------------------+
| Time base   | STEP_CMD request while a register step  | The write completes with PSLVERR         |
|             | is pending                              |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| Time base   | Servo step refused                      | The servo stays in STEP and checks the   |
|             |                                         | next valid record                        |
+-------------+-----------------------------------------+------------------------------------------+
| Time base   | Step while a slew runs                  | No slew amounts are taken while the step |
|             |                                         | is busy, the slew resumes after it       |
+-------------+-----------------------------------------+------------------------------------------+
| Time base   | New slew while a slew runs              | It replaces the remainder, up to two     |
|             |                                         | computed amounts of the old one still    |
|             |                                         | apply                                    |
+-------------+-----------------------------------------+------------------------------------------+
| Time base   | Seconds rollover during an exchange     | No effect, diff() carries the seconds    |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | SYNC stamp n and FOLLOW_UP n in one     | One entry with t1 and t2, one DELAY_REQ  |
|             | cycle, or in either order               |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | SYNC stamp m and FOLLOW_UP m+4 in one   | The FOLLOW_UP claims the slot            |
|             | cycle                                   | (slot_reuse), no DELAY_REQ m             |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | SYNC stamp m+8 and FOLLOW_UP m+4 in one | The FOLLOW_UP is dropped (unknown_seq)   |
|             | cycle                                   |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | t3 stamp and DELAY_RESP of n in one     | Both are stored                          |
|             | cycle                                   |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | Step and the last piece of an exchange  | The entry is freed (freed), a DELAY_RESP |
|             | in one cycle                            | then counts unknown_seq                  |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | Timeout in the cycle of the last piece  | Timeout wins (timeout), a DELAY_RESP     |
|             |                                         | then counts unknown_seq                  |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | Last piece one cycle before the timeout | The exchange completes                   |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | Ready entry past its timeout            | It never times out and is computed in    |
|             |                                         | turn                                     |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | Newer number for the slot of a ready    | Dropped (unknown_seq), the ready entry   |
|             | entry                                   | is kept                                  |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | Dispatch and a FOLLOW_UP or stamp for   | The slot is free for the arrival, which  |
|             | the same slot                           | opens a new entry                        |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | Step, link loss or role change during   | The record is published with its old     |
|             | the arithmetic                          | epoch and the servo drops it             |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | Step in the cycle a record is published | The servo drops the record as old        |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | DELAY_REQ presented when its entry is   | The marker still goes out, its stamp is  |
|             | freed                                   | ignored                                  |
+-------------+-----------------------------------------+------------------------------------------+
| Slave table | DELAY_REQ n held from a freed entry and | The new entry takes it as its own and    |
|             | taken while a new entry n holds t2      | presents no DELAY_REQ n of its own       |
+-------------+-----------------------------------------+------------------------------------------+
| Engine      | Calibration commit during a computation | The running computation keeps its        |
|             |                                         | calibration, the next one uses the new   |
|             |                                         | set                                      |
+-------------+-----------------------------------------+------------------------------------------+
| Engine      | CAL_COMMIT whose K4 (section 15.1) is   | The exchange uses the new set            |
|             | the dispatch cycle of an exchange       |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| Engine      | FOLLOW_UP, SYNC and DELAY_RESP due on a | Presented in the order FOLLOW_UP, SYNC,  |
|             | master port                             | DELAY_RESP                               |
+-------------+-----------------------------------------+------------------------------------------+
| Engine      | Role change or link loss with a request | The request stays and goes out, the      |
|             | presented                               | port's state is freed                    |
+-------------+-----------------------------------------+------------------------------------------+
| Framer      | Marker request during a message         | The marker waits until the message's     |
|             |                                         | last word is sent                        |
+-------------+-----------------------------------------+------------------------------------------+
| Framer      | Second timing event while one is in the | The second is dropped and counted        |
|             | crossing                                | (event_drop)                             |
+-------------+-----------------------------------------+------------------------------------------+
| Framer      | Request withdrawn before it is taken    | No effect                                |
+-------------+-----------------------------------------+------------------------------------------+
| Framer      | Message completes before the previous   | The new message is dropped (msg_bad)     |
|             | one has crossed                         |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| Framer      | Header while a message is in progress   | The old message counts msg_bad, the new  |
|             |                                         | one starts                               |
+-------------+-----------------------------------------+------------------------------------------+
| Servo       | Record and frequency update waiting     | The record is handled first              |
|             | together                                |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| Servo       | Second record or update while one waits | The newer one replaces the waiting one   |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | Commit and a shadow write               | APB accesses are served one at a time,   |
|             |                                         | so the bus order holds                   |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | ROLES write with both ports SLAVE or a  | PSLVERR, ROLES unchanged                 |
|             | field of 3                              |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | ROLES write that changes a port's role  | That port's state is freed, the servo    |
|             |                                         | enters HOLDOVER if it loses its slave    |
|             |                                         | port                                     |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | DAC_MANUAL write while SERVO_EN is high | The value is stored, the word does not   |
|             |                                         | change                                   |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | Event FIFO push and pop in the same     | Both take effect, also when the FIFO is  |
|             | cycle                                   | full                                     |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | Event FIFO pop when empty               | The snapshot is cleared with valid 0 and |
|             |                                         | the read returns zero                    |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | Counter count and clearing write in the | The counter reads 1 afterwards           |
|             | same cycle                              |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | Interrupt set and W1C in the same cycle | The bit stays set                        |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | New record while the record snapshot is | Only the live copy changes, the snapshot |
|             | read                                    | changes at the next REC_SEQ read         |
+-------------+-----------------------------------------+------------------------------------------+
| Registers   | Time snapshot in the cycle of a step    | The snapshot holds one cycle's time and  |
|             |                                         | epoch                                    |
+-------------+-----------------------------------------+------------------------------------------+
| APB         | Access in the clk reset window, or      | PSLVERR, no effect remains (section 4.3) |
|             | waiting for clk when rst_n falls        |                                          |
+-------------+-----------------------------------------+------------------------------------------+
| APB         | Access in flight when presetn falls     | Dropped without completion, whether it   |
|             |                                         | took effect is free (section 4.3)        |
+-------------+-----------------------------------------+------------------------------------------+

18 Errors
=========

The following table gives what each fault does and where it is counted.
Counters are those of the port concerned (section 15.4).

+---------------------------------------+---------------------------------------+------------------+
| Fault                                 | Outcome                               | Counter          |
+=======================================+=======================================+==================+
| PCS alignment lost                    | Link down at once, the port stops and | link_down, freed |
|                                       | its state is freed, servo to HOLDOVER |                  |
|                                       | if it is the slave port               |                  |
+---------------------------------------+---------------------------------------+------------------+
| Code error in a marker or the next    | Marker dropped, no timing event       | code_error       |
| word's K28.5                          |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| Code error in a message word          | Message dropped, the exchange later   | code_error       |
|                                       | times out                             |                  |
+---------------------------------------+---------------------------------------+------------------+
| Bad CRC, word index or message length | Message dropped, the exchange later   | msg_bad          |
|                                       | times out                             |                  |
+---------------------------------------+---------------------------------------+------------------+
| FOLLOW_UP or DELAY_RESP with no       | Dropped                               | unknown_seq      |
| matching entry                        |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| Duplicate SYNC stamp, FOLLOW_UP or    | Dropped                               | unknown_seq      |
| DELAY_RESP                            |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| SYNC stamp of an old local epoch      | Dropped, no entry, no DELAY_REQ       | freed            |
+---------------------------------------+---------------------------------------+------------------+
| Exchange not complete within its      | Entry freed                           | timeout          |
| timeout (section 11.4)                |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| Epochs of a complete entry do not     | Exchange discarded                    | epoch_bad        |
| match                                 |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| Round trip negative, above RTT_MAX or | Exchange discarded                    | rtt_bad          |
| out of range                          |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| Newer sequence number claims a slot   | Old entry freed                       | slot_reuse       |
+---------------------------------------+---------------------------------------+------------------+
| Local step                            | All entries freed, epoch incremented, | freed            |
|                                       | records of the old epoch dropped by   |                  |
|                                       | the servo                             |                  |
+---------------------------------------+---------------------------------------+------------------+
| Second timing event in the crossing   | Dropped                               | event_drop       |
+---------------------------------------+---------------------------------------+------------------+
| Response queue full on a master port  | DELAY_REQ stamp dropped, no           | resp_drop        |
|                                       | DELAY_RESP                            |                  |
+---------------------------------------+---------------------------------------+------------------+
| Marker or header inside a message     | The message in progress is dropped    | msg_bad          |
+---------------------------------------+---------------------------------------+------------------+
| Word errors reach err_limit in one    | As for alignment loss                 | link_down, freed |
| window                                |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| DELAY_REQ on a master port before its | Dropped, no DELAY_RESP                | unknown_seq      |
| first SYNC after rst_n                |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| DELAY_REQ on a port that is not a     | Dropped, no DELAY_RESP                | unknown_seq      |
| running master                        |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| Coarse record in PHASE                | Not used for steering or lock,        | none             |
|                                       | counted as a missed exchange          |                  |
+---------------------------------------+---------------------------------------+------------------+
| Master stepped while the slave is in  | After step_run large offsets the      | none             |
| PHASE                                 | slave steps, PHASE_LOCK falls         |                  |
+---------------------------------------+---------------------------------------+------------------+
| Exchanges stop while the link is up   | HOLDOVER after MISSED_RUN missed      | none             |
|                                       | exchanges, left by the next valid     |                  |
|                                       | record                                |                  |
+---------------------------------------+---------------------------------------+------------------+
| Both ports set to SLAVE, or a role of | PSLVERR, nothing changes              | none             |
| 3                                     |                                       |                  |
+---------------------------------------+---------------------------------------+------------------+
| DAC word at a rail                    | Word saturates, integrator stops at   | none             |
|                                       | the rail, rail status set             |                  |
+---------------------------------------+---------------------------------------+------------------+
| Event FIFO full                       | Newest capture dropped, overflow flag | EVENT_STATUS     |
|                                       | set                                   |                  |
+---------------------------------------+---------------------------------------+------------------+
