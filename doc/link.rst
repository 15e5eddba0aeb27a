=======================================
puf_link single-wire link specification
=======================================

.. contents::
   :depth: 2

1. Overview
===========

``puf_link`` is the tool head's one signal contact to the arm: a half-duplex,
Manchester-coded link over one wire with a pull-up (idle high), with framing,
CRC-16/CCITT, stop-and-wait acknowledged delivery and collision detection.
The same RTL serves both ends of the wire; the ``ROLE`` parameter decides only
the collision back-off. A processor can use it alone through its Wishbone
slave (TX and RX FIFO windows), or a client block (``puf_auth``) through its
client byte streams; the ROUTE setting selects which.

2. Parameters
=============

===========  =======  ===========================================================
parameter    default  range and meaning
===========  =======  ===========================================================
MAX_PAYLOAD  64       1 to 255: largest payload of a DATA frame, in bytes
ROLE         0        0: HEAD, 1: ARM; selects the back-off sequence (section 6)
===========  =======  ===========================================================

3. Ports of ``puf_link``
========================

==================  =====  =====  =============================================================
port                dir    width  meaning
==================  =====  =====  =============================================================
clk_i               in     1      the single clock (400 MHz target)
rst_ni              in     1      active-low reset, asynchronous assert, synchronous deassert
wb_cyc_i            in     1      Wishbone B4 pipelined slave, as the other blocks'
wb_stb_i            in     1
wb_we_i             in     1
wb_adr_i            in     12     byte address; bits [1:0] ignored
wb_dat_i            in     32
wb_sel_i            in     4
wb_dat_o            out    32     from a flop
wb_ack_o            out    1      from a flop
wb_err_o            out    1      from a flop
wb_stall_o          out    1
irq_o               out    1      from a flop
link_tx_o           out    1      from a flop: the level driven while ``link_oe_o`` is high
link_oe_o           out    1      from a flop: 1 drives the wire, 0 releases it to the pull-up
link_rx_i           in     1      the wire as read back; asynchronous, through the
                                  synchronizer wrapper ``puf_sync_2ff``
cli_tx_valid_i      in     1      client TX byte stream: one message per frame
cli_tx_ready_o      out    1
cli_tx_data_i       in     8
cli_tx_last_i       in     1      marks the message's last byte
cli_tx_done_o       out    1      from a flop: one-cycle strobe, one per client message
cli_tx_status_o     out    4      from a flop, valid with ``cli_tx_done_o``: 0 sent and
                                  acknowledged, else the failure's error code (section 9)
cli_rx_valid_o      out    1      client RX byte stream: one delivered message
cli_rx_ready_i      in     1
cli_rx_data_o       out    8
cli_rx_last_o       out    1      marks the message's last byte
==================  =====  =====  =============================================================

A transfer on a stream is a cycle with valid and ready both high. Push-pull
use: ``link_oe_o`` high for the whole frame with ``link_tx_o`` the line level.
Open-drain use: ``link_tx_o`` low, ``link_oe_o`` high exactly while the line
is to be low. The setting is a register (section 10); either way the line is
released (``link_oe_o`` low) outside frames and at reset.

4. Client streams
=================

This is the interface a client block is built against; it does not change
with the link's internals.

TX. While ROUTE selects the client streams and no client message is in
flight, ``cli_tx_ready_o`` is high and the link takes a message's bytes, one
per transfer, into its TX frame buffer; the transfer with ``cli_tx_last_i``
ends the message (1 to MAX_PAYLOAD bytes). ``cli_tx_ready_o`` then stays low
until the message ends: exactly one ``cli_tx_done_o`` strobe per message,
with ``cli_tx_status_o`` 0 when the DATA frame was acknowledged, or the error
code of the failure (no ACK after the retries, collision, line stuck, a
message longer than MAX_PAYLOAD, the link disabled or reset by the host). A
message longer than MAX_PAYLOAD is not sent: its bytes are taken and dropped
up to its last byte and its status is LENGTH. A client waits for the strobe
before its next message.

RX. Each DATA frame received whole, with a good CRC and not a duplicate, is
delivered once, in order of arrival: its payload bytes in order, one per
transfer, ``cli_rx_last_o`` on the last. A DATA frame of length 0 is
acknowledged and counted but not delivered on the client stream. The client
may hold ``cli_rx_ready_i`` low as long as it likes; a frame that arrives while
both RX buffers are full is dropped and answered with NAK (RX_OVERFLOW).

A client such as ``puf_auth`` connects its own ports ``lnk_tx_*`` and
``lnk_rx_*`` one to one to these, on the same clock.

4.1 Client stream timing
------------------------

The cycle-level rules below make section 4 precise; they add nothing to it.

* A message is *in flight* from its first byte's transfer to its
  ``cli_tx_done_o`` strobe. With ROUTE = 1, ``cli_tx_ready_o`` is high except
  from the cycle after a transfer with ``cli_tx_last_i`` up to and including
  the strobe cycle; with ROUTE = 0 it is low. It never depends on
  ``cli_tx_valid_i`` in the same cycle.
* The strobe of a LENGTH message comes in the cycle after its last transfer.
  A message taken while CTRL.EN = 0, or in flight when CTRL.EN is written 0,
  ends with DISABLED (the strobe within four cycles of the last transfer or
  of the write). Otherwise the strobe comes at most four cycles after the cycle in
  which the ACK frame's last bit is decoded (status 0), or after the failure
  of section 8.4 is decided.
* ``cli_tx_status_o`` holds the last status until the next strobe (0 after
  reset).
* ``cli_rx_valid_o`` is high while ROUTE = 1 and a delivered frame has bytes
  left; ``cli_rx_data_o`` and ``cli_rx_last_o`` are valid with it and change
  only after a transfer. Once a frame is delivered its bytes stay offered
  until taken, whatever the line does or CTRL.EN says; only reset removes
  them (with ROUTE = 0 the same bytes are read through RX_DATA instead).
  Back-to-back transfers run at one byte per cycle, across the end of one
  frame into the next.
* ROUTE changes only while CTRL.EN = 0 and no message is partly taken
  (section 10.3), so a message never changes route while in flight and a
  delivered frame goes whole to one route.

5. Line code and frame waveform
===============================

5.1 Levels and output modes
---------------------------

The wire is high when nobody drives it (pull-up). A node's outputs:

=============  ================================  ==========================
mode           in a frame                        outside frames, at reset
=============  ================================  ==========================
push-pull      ``link_oe_o`` = 1 for the whole   ``link_oe_o`` = 0,
(CTRL.OD = 0)  frame; ``link_tx_o`` = level      ``link_tx_o`` = 0
open-drain     ``link_tx_o`` = 0; ``link_oe_o``  ``link_oe_o`` = 0,
(CTRL.OD = 1)  = 1 exactly while level is low    ``link_tx_o`` = 0
=============  ================================  ==========================

``link_tx_o`` is 0 whenever ``link_oe_o`` is 0. Open-drain use on a shared
wire gives wired-AND: a node that drives low always wins, which the collision
rule of section 6.3 relies on. Push-pull is for a PHY (a transceiver with a
direction input) that resolves contention itself and returns the bus level on
``link_rx_i``.

5.2 Bit timing and Manchester code
----------------------------------

One bit lasts BIT_CYCLES clock cycles (register, 16 to 65,535) and consists of
two half-bits: the first lasts ``H1 = floor(BIT_CYCLES / 2)`` cycles, the
second ``H2 = BIT_CYCLES - H1``. A bit of value b is sent as level ``not b``
in the first half and ``b`` in the second (the convention of IEEE Std 802.3,
Clause 7: a 1 is a rising edge in the middle of the bit, a 0 a falling edge)::

              |<-- BIT_CYCLES -->|
   bit 1:     |_________/~~~~~~~~|      low, then high: rising edge mid-bit
   bit 0:     |~~~~~~~~~\________|      high, then low: falling edge mid-bit
              | H1      | H2     |

Between two bits the line changes at the boundary only when the two bits are
equal. Every edge-to-edge interval of legal data is therefore a half-bit (H)
or a full bit (2H); a run of 3H or more never occurs in data, which is what
the start delimiter uses.

5.3 Frame waveform
------------------

A frame is a sequence of half-bit *slots*, slot 0 first; even slots last H1
cycles, odd slots H2, so every pair of slots is one bit period. Levels
(H = high, L = low):

===========  ===================  ============================================
part         slots                levels
===========  ===================  ============================================
preamble     2 x PREAMBLE         PREAMBLE bits of value 1: L H L H ... L H
delimiter    6 (3 bit periods)    H H L L L H
bytes        16 per byte          each bit b as (not b, b), MSB of each byte
                                  first, bytes in the order of section 5.4
===========  ===================  ============================================

After the last slot the node releases the line (``link_oe_o`` = 0) at once.
The first slot begins in the cycle in which ``link_oe_o`` (push-pull) or the
low level (open-drain) first appears; the frame lasts exactly
``(PREAMBLE + 3 + 8 x (4 + length)) x BIT_CYCLES`` cycles.

The delimiter is a code violation: with the preamble's last high half it holds
the line high for 3 half-bits, then low for 3 half-bits, then rises. That
rising edge stands where the middle of a 1 bit would stand, so the receiver
decodes the first data bit from it exactly as from any middle edge::

   ... preamble ...|   delimiter (3 bit periods)   | header bit 7 ...
    L   H   L   H  | H   H | L   L | L   H |  not b  b
   _/~~~\___/~~~~~~~~~~~~~~\___________/~~~~~~ ...
               |<--- 3H high --->|<- 3H low ->|^ reference edge

5.4 Frame fields and byte order
-------------------------------

=======  =========  =============================================================
byte     field      contents
=======  =========  =============================================================
0        header     [1:0] TYPE: 1 DATA, 2 ACK, 3 NAK (0 reserved); [2] SEQ (the
                    sequence bit); [3] SYNC (DATA only, section 8.2);
                    [7:4] reserved, 0
1        length     payload bytes, 0 to 255; a node takes 0 to MAX_PAYLOAD
2 ..     payload    ``length`` bytes (none in ACK and NAK)
last 2   CRC        CRC-16 of section 5.5, high byte first
=======  =========  =============================================================

Every byte goes MSB first (bit 7 first). ACK and NAK frames have length 0,
SYNC = 0, and the SEQ of the DATA frame they answer. A DATA frame with SYNC 1
is a *SYNC frame* (section 8.2) and has length 0. A frame whose CRC is good
but whose TYPE is 0, whose reserved header bits are not 0, whose SYNC is 1 in
an ACK or NAK, or which is an ACK, a NAK or a SYNC frame with a length other
than 0, is a FORMAT error (section 9) and is ignored.

5.5 CRC
-------

CRC-16/CCITT in the form also catalogued as CRC-16/IBM-3740 (formerly
"CCITT-FALSE"): polynomial 0x1021 (x^16 + x^12 + x^5 + 1), initial value
0xFFFF, no reflection of input or output, no final XOR. It covers the header,
length and payload bytes, fed MSB first in the order they are sent, which is
the order a bit-serial register sees them::

  crc = 0xFFFF
  for each bit b sent, in order:   feedback = crc[15] xor b
                                   crc = (crc << 1) & 0xFFFF
                                   if feedback: crc = crc xor 0x1021

The two CRC bytes are ``crc >> 8`` then ``crc & 0xFF``; sent MSB first, they
are the register's bits 15 down to 0. Running the same register over the whole
frame including its CRC bytes leaves 0, which is how the receiver checks it.
Python's ``binascii.crc_hqx(data, 0xFFFF)`` computes the same function; the
values below were computed with it.

5.6 Worked example
------------------

A DATA frame, SEQ 0, SYNC 0, payload ``"ABC"``:

==========  ========================================================
field       bytes (hex)
==========  ========================================================
header      01 (TYPE 1, SEQ 0, SYNC 0)
length      03
payload     41 42 43
CRC         ``crc_hqx(bytes.fromhex("0103414243"), 0xFFFF)`` = 0x1915:
            19 15
==========  ========================================================

Bits on the wire after the delimiter (56 bits, left first)::

  00000001 00000011 01000001 01000010 01000011 00011001 00010101

Further values of ``binascii.crc_hqx(data, 0xFFFF)``:

============================  ==============  =======
frame                         header, length  CRC
============================  ==============  =======
ACK, SEQ 0                    02 00           0x7B6D
ACK, SEQ 1                    06 00           0xB7A9
NAK, SEQ 1                    07 00           0x8498
DATA, SEQ 0, SYNC 0, empty    01 00           0x2E3E
SYNC frame, SEQ 0             09 00           0xA797
SYNC frame, SEQ 1             0D 00           0x6B53
check string "123456789"      (9 bytes)       0x29B1
============================  ==============  =======

6. Transmitter, collision and back-off
======================================

6.1 Bit timer and frame sequencer
---------------------------------

The transmitter holds one frame at a time: a DATA frame from the TX buffer or
an ACK/NAK. From a start it runs the slots of section 5.3 with a 16-bit slot
timer (H1 or H2 cycles per slot), fetching each payload byte from the TX
buffer one byte ahead, and computing the CRC bit by bit as the header, length
and payload bits go out; the CRC bits are the register shifted out MSB first.
When the last slot ends it releases the line in the next cycle and reports
*done*. A stop (collision, line stuck, CTRL.EN written 0) releases the line in
the cycle after the stop is decided.

6.2 Read-back
-------------

The transmitter reads the wire as the receiver does (section 7.1: two-flop
synchronizer, then the glitch filter), ``3 + FILTER`` cycles behind the wire.
In the last cycle of every slot of its own frame (preamble, delimiter and
bytes alike) it compares the filtered level with the slot's level. A mismatch
is a **collision**: the frame stops at once and the line is released.

The check is meaningful when the wire has settled within the slot, that is
when ``FILTER + t_rise + 4 <= H1`` with ``t_rise`` the wire's rise time
through the pull-up in clock cycles (at BIT_CYCLES = 16, ``FILTER + t_rise <=
4``). The integrator sets FILTER and BIT_CYCLES for the wire.

6.3 What a collision means
--------------------------

On a wired-AND line a node can only see another node pulling low while it
itself releases: in open-drain use the node that drives low never sees a
mismatch. When two nodes start within a few cycles of each other, the one
whose high half-bit is pulled low stops; the other's frame continues intact
(non-destructive arbitration), and is received by the other node if it stops
early enough in the preamble for its receiver to lock (section 7.3). A line
stuck high shows as a collision too (the node drives low and reads high).

A collision on a DATA frame ends that attempt (section 8.3) and starts a
back-off. A collision on an ACK or NAK frame drops the response; it is not
repeated (the peer's ACK timeout recovers). Every collision counts in
ERR_COLLISION and raises the COLLISION cause.

6.4 Back-off
------------

After a collision on a DATA frame, the node waits for the line to be idle for
``TURNAROUND + BACKOFF`` bit periods (section 8.1) instead of TURNAROUND
before the next attempt. BACKOFF is drawn from a 16-bit Galois LFSR, one step
per DATA collision::

  reset:      lfsr = SEED[ROLE]                      HEAD 0xACE1, ARM 0x1D0F
  collision:  lfsr = (lfsr >> 1) xor (lfsr[0] ? 0xB400 : 0)    (step first)
              n = collisions of this message so far, this one included
              mask = (1 << min(n, 4)) - 1
              BACKOFF = 2 x (lfsr[3:0] and mask) + ROLE    bit periods

So HEAD waits an even and ARM an odd number of extra bit periods (0 .. 30 and
1 .. 31), and the two ends never draw the same delay: after a collision the
later starter finds the line busy and defers. The window doubles with each
collision of the same message up to 16 choices. After a NAK or an ACK
timeout BACKOFF is ROLE (0 for HEAD, 1 for ARM) with no draw: two ends that
sent identical frames at the same moment see no collision, both time out, and
the one bit period keeps their repeats apart. The LFSR is reset only by
``rst_ni`` (not by CTRL.EN), so its sequence depends only on the collisions
since reset. Draws for the first six collisions after reset, all of one
message (n = 1 .. 6):

====  ======================================  ======================================
n     HEAD: lfsr, BACKOFF                     ARM: lfsr, BACKOFF
====  ======================================  ======================================
1     0xE270, 0                               0xBA87, 3
2     0x7138, 0                               0xE943, 7
3     0x389C, 8                               0xC0A1, 3
4     0x1C4E, 28                              0xD450, 1
5     0x0E27, 14                              0x6A28, 17
6     0xB313, 6                               0x3514, 9
====  ======================================  ======================================

7. Receiver
===========

7.1 Input path and glitch filter
--------------------------------

``link_rx_i`` passes through ``puf_sync_2ff`` (reset value 1, the idle level),
so the synchronized level ``s`` in cycle c is the wire sampled two edges
earlier. The glitch filter keeps a filtered level ``f`` (reset 1) and a 4-bit
counter ``k`` (reset 0); at every edge::

  if s == f:            k = 0
  else if k == FILTER:  f = s; k = 0
  else:                 k = k + 1

A new level of ``s`` passes once it has held for FILTER + 1 consecutive
cycles; a pulse of FILTER cycles or fewer is removed when it stands apart
from the line's edges. A pulse next to an edge is not removed; it moves that
edge:

* a pulse of w cycles of the new level that runs into the edge advances it
  by w cycles;
* a pulse of w cycles of the old level that begins j cycles after the edge
  (j from 0 to FILTER) restarts the count: the edge is delayed by j + w
  cycles, up to FILTER + w. The first j cycles of the new level are lost
  with the pulse.

A glitch on the wire, however short, that the synchronizer's first flop
samples is a pulse of at least one cycle of ``s``: a glitch in the first
FILTER cycles after an edge delays that edge by up to FILTER + 1 cycles,
whatever its width under one cycle. Section 7.5 counts it in the margin.
FILTER is a register, 0 to 15 (0: no filtering, one cycle of delay). Both
edge directions are delayed alike, so edge intervals are preserved; the
total delay wire to ``f`` is ``3 + FILTER`` cycles. An *edge* is a cycle in
which ``f`` has a new value.

7.2 Edge intervals and classes
------------------------------

The interval I of an edge is the number of cycles since the previous edge (a
17-bit counter that saturates at 131,071). Before the delimiter only the
nominal half-bit is known; from the preamble on, the measured one is used.

*Hunt window* (from the register): an interval is a preamble half-bit when
``floor(3 x BIT_CYCLES / 8) <= I <= floor(5 x BIT_CYCLES / 8)`` (the nominal
half-bit plus or minus 25 %).

*Auto-baud*: S is the sum of the last four intervals accepted as preamble
half-bits (18 bits). From S, with integer division::

  t1 = floor(S/8)   t3 = floor(3S/8)   t5 = floor(5S/8)   t7 = floor(7S/8)

======  ================  =============================================
class   interval          meaning (h = S/4, the measured half-bit)
======  ================  =============================================
SHORT   I < t1            under 0.5 h: illegal
HALF    t1 <= I < t3      0.5 h .. 1.5 h
FULL    t3 <= I < t5      1.5 h .. 2.5 h
LONG    t5 <= I < t7      2.5 h .. 3.5 h: only in the delimiter
OVER    I >= t7           illegal
======  ================  =============================================

S and the thresholds are registered; they are ready three cycles after the
edge that changes them (an edge sooner than that, at most a SHORT interval at
the highest rate, is classified against the previous thresholds, which differ
from the new ones by a quarter of one interval's change at most).

7.3 Hunt, lock and delimiter
----------------------------

==========  ==================================  =============================
state       on an edge                          no edge
==========  ==================================  =============================
HUNT        I in the hunt window: accepted      --
            (S updated), count + 1; at count 8
            go to PRE; otherwise count = 0
PRE         HALF: accepted (S updated); LONG    I reaches t7: HUNT
            with ``f`` now 0: D1; else HUNT
D1          LONG with ``f`` now 1: DATA at      I reaches t7: HUNT
            phase MID (the reference edge of
            section 5.3); else HUNT
DATA        section 7.4                         section 7.4
==========  ==================================  =============================

Lock needs eight consecutive preamble half-bits (four bits); the preamble is at
least eight bits long (PREAMBLE register, 8 to 255), so a receiver may miss
its first bits and still lock. Noise that fails to make a delimiter returns to
HUNT without an error. The receiver is *active* (it holds the line as busy for
the link layer) in PRE, D1 and DATA.

While the node's own transmitter is busy the receiver stays in HUNT with count
0 and its interval counter at the maximum, so it never decodes its own frame
and the first edge after its own frame is never accepted.

7.4 Data decoding
-----------------

DATA keeps a phase: MID after an edge in the middle of a bit, BOUNDARY after
an edge between bits. On an edge:

=========  ======  ================================================  ==========
phase      class   action                                            next phase
=========  ======  ================================================  ==========
MID        HALF    boundary edge, no bit                             BOUNDARY
MID        FULL    middle edge: bit = ``f`` (the new level)          MID
BOUNDARY   HALF    middle edge: bit = ``f``                          MID
any        other   VIOLATION, frame ends, HUNT                       --
=========  ======  ================================================  ==========

When the interval counter reaches t5 with no edge, the frame ends: CUT_SHORT
if ``f`` is 1 (the sender stopped and released the line), VIOLATION if ``f``
is 0 (something holds the line low).

Bits fill bytes MSB first; each bit also enters a CRC register (section 5.5,
initial 0xFFFF). Byte 0 is the header, byte 1 the length: a length above
MAX_PAYLOAD is a LENGTH error (frame ends, HUNT; nothing is answered).
Payload bytes go to the RX buffer that the receiver claimed at the delimiter
(section 8.6). The frame is *complete* in the cycle in which the last CRC bit
is decoded (the middle edge of the frame's last bit); the CRC is good when the
register is 0 after that bit. A frame that ends with an error is not
complete; at most one error is counted per frame.

7.5 Clock tolerance
-------------------

Both ends time with their own clock; nothing else couples them. Let the
sender's clock run r times as fast as the receiver's (r from 0.9 to 1.1). A
half-bit of H sender cycles lasts ``H / r`` receiver cycles, and the interval
seen through synchronizer and filter varies by one more cycle either way
(sampling), and by the wire's rise time between rising and falling edges.

* Hunt: ``H / r`` lies within 0.91 H .. 1.11 H; the hunt window
  0.75 H .. 1.25 H leaves about 0.14 H for sampling and rise time, which at
  the smallest half-bit (H = 8 cycles, BIT_CYCLES = 16) is one cycle.
* Margin budget at the highest rate (BIT_CYCLES 16: h = 8 sender cycles,
  8 / r receiver cycles; a class boundary lies 0.5 h = 4 / r cycles from a
  nominal interval, 3.6 to 4.2 cycles for r from 1.1 to 0.95). On its long
  side an interval can lose: under one cycle of sampling (plus one where the
  synchronizer's first flop resolves late); up to 7/8 cycle because the
  thresholds are rounded down (``floor``: an interval up to one cycle short
  of the midpoint between two classes goes to the longer one); up to 5/8
  cycle by the sampling error of S (under one cycle over four intervals,
  taken 5/8 times in t5); the rise time where it ends on a rising edge; and
  up to FILTER + 1 cycles where a glitch falls in the first FILTER cycles
  after its closing edge (section 7.1). Without glitches the sum is
  2.5 cycles plus the rise time: with a 1 ns rise (0.4 cycle at 400 MHz)
  2.9 cycles, inside the 3.6 cycles of r = 1.1, so the 10 % holds at clk/16.
* Documented limit, glitches next to edges: the sum above with a glitch is
  ``3.5 + t_rise + FILTER`` cycles (t_rise in cycles), 4.9 cycles at FILTER
  1 and a 1 ns rise, more than the 3.6 to 4.2 cycles available at clk/16. So
  at BIT_CYCLES 16 and FILTER 1 or more, a glitch in the first FILTER cycles
  after an edge can end a frame with VIOLATION, whatever its width under
  FILTER cycles, once the clocks differ (the two-node bench shows it at 5 %
  with glitches of FILTER cycles less 0.4 ns; a larger FILTER makes it
  worse, FILTER 0 lets every sampled glitch through as an edge). The frame
  is answered NAK or not at all and the sender repeats it; the CRC rejects a
  frame decoded wrong. Decoding stays immune to glitches of up to FILTER
  cycles next to
  edges when ``0.5 x H1 / r >= 3.5 + t_rise + FILTER``, that is
  ``H1 >= 2 r (3.5 + t_rise + FILTER)``: at r = 1.1 and a 1 ns rise,
  BIT_CYCLES 22 or more at FILTER 1, 26 or more at FILTER 2 (at BIT_CYCLES
  40 the boundary is 10 cycles away).
* Lock: S/4 is the sender's half-bit in receiver cycles, so r drops out of
  the decision: HALF, FULL and LONG are judged at plus or minus 0.5 h around
  h, 2h and 3h. Each interval is measured from the previous edge
  (resynchronization on every edge), so no error accumulates over a frame;
  decoding holds while every interval stays within 0.5 h of its nominal
  length, whatever the ratio of the clocks.
* Timers of the link layer (turnaround, ACK timeout, stuck limit) are in the
  node's own bit periods; section 8.1 shows the margins they need.

8. Link layer
=============

8.1 Timers
----------

All link timers count whole bit periods of the node's own BIT_CYCLES, with
16-bit counters that saturate.

* **Idle**: bit periods since the line was last active. It restarts at every
  filtered edge and is held at 0 while the node's transmitter is busy. When a
  frame completes (section 7.4) it restarts with a first period of
  ``BIT_CYCLES + H2`` cycles, so it counts from the end of the frame's last
  bit rather than from its middle edge. The edge's cycle (for a complete
  frame, the cycle of its last middle edge) is the first cycle counted, and
  after the node's own frame the release cycle is: ``idle >= n`` first holds
  ``n x BIT_CYCLES`` cycles after the edge's cycle (``n x BIT_CYCLES + H2``
  after the last middle edge's), or after the release. The count is 0 at
  reset and while CTRL.EN = 0, so the first attempt after enabling waits
  TURNAROUND bit periods of idle line.
* **ACK timer**: bit periods since the node's own DATA frame ended (the line
  released), the release cycle the first counted. An ACK timeout is
  ``ACK timer >= ACK_TIMEOUT`` in a cycle in which the receiver is not
  active: a frame that has begun may finish.

8.2 Sequence bits
-----------------

Sender: a sequence bit SEQ (reset 0) and a SYNC flag (reset 1). While SYNC
is 1, a message begins with a *SYNC frame*: a DATA frame with SYNC 1, length
0 and the current SEQ, sent under the rules of section 8.3 with attempts of
its own. When the SYNC frame is acknowledged, SEQ toggles, SYNC becomes 0 and
the message's DATA frame follows (its attempts counted afresh, BACKOFF 0 for
the first). When the SYNC frame's attempts are used up the message fails with
their outcome (section 8.4) and its DATA frame is never sent. Every attempt
of a message's DATA frame carries the same SEQ and SYNC 0. When a message
ends, SEQ toggles whatever the outcome; SYNC becomes 0 after an acknowledged
message and 1 after a failed one (NO_ACK, COLLISION, STUCK_LOW; also after
DISABLED, which resets SEQ to 0 and SYNC to 1).

Receiver: ``have_last`` (reset 0) and ``last_seq`` of the last accepted DATA
frame with SYNC 0. A good SYNC frame is never a duplicate: it is accepted
(answered ACK, nothing delivered) and clears ``have_last``. A good DATA frame
with SYNC 0 is a *duplicate* when ``have_last and SEQ == last_seq``; accepting
it sets ``have_last = 1, last_seq = SEQ``. CTRL.EN written 0 clears
``have_last``.

Between a reset, disable or failure and the acknowledgement of its SYNC frame
a sender puts nothing on the line but copies of that SYNC frame, which carry
nothing to deliver; after it the receiver takes the first DATA frame as new
whatever its SEQ, and the alternating SEQ tells repeats from new messages
until the next failure. So a message is delivered at most once, and an
acknowledged one exactly once, whatever failed before it and whether or not
the peer received a failed message; the receiver's own reset is the one
exception (section 16).

8.3 Sending a DATA frame
------------------------

A message (from the client stream or the host's TX_CTRL.SEND) is sent as one
DATA frame, after a SYNC frame while the sender's SYNC flag is 1 (section
8.2); each of the two frames is sent in up to ``1 + RETRY_LIMIT`` attempts.
An attempt starts when all
of these hold in a cycle: no ACK/NAK is pending (section 8.5), the
transmitter is idle, the receiver is not active, the filtered line is high,
and ``idle >= TURNAROUND + BACKOFF`` (BACKOFF is 0 for a message's first
attempt, ROLE after a NAK or an ACK timeout, and the draw of section 6.4
after a collision). The first slot begins at most three cycles later. An attempt ends:

==============================================  ================================
event                                           then
==============================================  ================================
complete good ACK with the frame's SEQ,         DATA frame: message acknowledged,
while waiting (after the frame)                 status 0; SYNC frame: the DATA
                                                frame follows (section 8.2)
complete good NAK with the frame's SEQ          attempt failed (NAK)
ACK timeout                                     attempt failed (timeout)
collision while sending                         attempt failed (collision),
                                                back-off drawn
==============================================  ================================

An ACK or NAK with the other SEQ, or outside the wait, is ignored. After a
failed attempt the next one follows under the start rule above; when the
attempts of the SYNC frame or of the DATA frame are used up the message
fails: COLLISION if the last attempt collided, else NO_ACK. ERR_NO_ACK counts
such messages, TX_FRAMES every attempt that started (of SYNC frames too),
TX_RETRIES every attempt after the first of its frame, TX_ACKED every
acknowledged message.

8.4 Message outcomes
--------------------

======================  ====  ===================================================
outcome                 code  when
======================  ====  ===================================================
acknowledged            0     section 8.3
NO_ACK                  1     attempts of the SYNC or DATA frame used up, the
                              last by NAK or timeout
COLLISION               2     attempts of the SYNC or DATA frame used up, the
                              last by collision
STUCK_LOW               3     the line became stuck low (section 9.2) while the
                              message was in flight; a frame being sent stops
LENGTH                  4     client message over MAX_PAYLOAD bytes (section 4);
                              never sent, SEQ and SYNC unchanged
DISABLED                5     taken while CTRL.EN = 0, or in flight when CTRL.EN
                              is written 0; a frame being sent stops
======================  ====  ===================================================

The outcome goes to ``cli_tx_done_o`` / ``cli_tx_status_o`` for a client
message and to TX_STATUS for a host message, and raises TX_DONE in either
case. A failed message may or may not have reached the peer.

8.5 Receiving and answering
---------------------------

At a complete frame (or a CRC error):

=====================================  ===========  ==============================
frame                                  answer       counted
=====================================  ===========  ==============================
bad CRC, received TYPE = DATA          NAK (SEQ as  ERR_CRC
                                       received)
bad CRC, other TYPE                    none         ERR_CRC
good CRC, FORMAT error (section 5.4)   none         ERR_FORMAT
SYNC frame (section 8.2)               ACK          RX_FRAMES (accepted, nothing
                                                    delivered; clears have_last)
DATA, duplicate                        ACK          RX_DUPLICATES
DATA, new, length 0                    ACK          RX_FRAMES (accepted, nothing
                                                    delivered)
DATA, new, RX buffer claimed           ACK          RX_FRAMES, cause RX_FRAME
                                                    (accepted and delivered)
DATA, new, no buffer claimed           NAK          ERR_RX_OVERFLOW (not accepted)
ACK, NAK                               none         to the sender (section 8.3)
=====================================  ===========  ==============================

The answer becomes *pending* at the completion and starts when the
transmitter is idle and ``idle >= TURNAROUND``: its first edge comes
TURNAROUND bit periods (of the responder's clock) after the end of the DATA
frame's last bit, plus the responder's input delay ``3 + FILTER`` cycles and
at most three cycles. A pending answer goes before any DATA frame of the
responder. It is dropped if the receiver becomes active first (another frame
began), at a stuck line and at CTRL.EN written 0. A newer answer replaces a
pending one.

8.6 RX buffers
--------------

Two frame buffers, used in arrival order. The receiver *claims* a buffer when
it decodes the delimiter, if one is free; a buffer is free from the cycle
after its frame's last byte has been read (client transfer or RX_DATA read).
A frame received with no buffer claimed cannot be stored: if it turns out to
be a new DATA frame with a payload it is answered NAK (RX_OVERFLOW) and the
sender repeats it. A buffer freed during such a frame is used from the next
frame on.

8.7 Timing of a message
-----------------------

::

  sender    |DATA frame|<- gap ->|       |<- gap ->|DATA frame|
  line      ===========.........=========.........============
  responder            |<-TURN->|ACK    |
                                         |<-TURN->| next DATA

With ``T`` = TURNAROUND, a message of ``n`` bytes takes, from its first slot
to its acknowledgement, ``(P + 3 + 8(4 + n)) + T + (P + 3 + 32)`` bit periods
plus a few cycles of input delay, and the next message starts ``T`` bit
periods after the ACK's last bit: the frames follow each other with only the
turnaround gap between them. The first message after a reset, a disable or a
failure takes one exchange more, its SYNC frame and the ACK
(``2 (P + 3 + 32) + 2 T`` bit periods), before its DATA frame. ACK_TIMEOUT must exceed ``1.1 x (T + 8)`` plus
the input delay so that an answer from a peer on a clock 10 % slower begins
(the receiver is active from its eighth preamble half-bit on) before the
timeout; the reset value 64 leaves room for T up to 48.

9. Errors, counters and interrupt causes
========================================

9.1 Codes
---------

Every error has a 4-bit code, a 16-bit saturating counter ERR_COUNT at
``0x080 + 4 x code`` and the interrupt cause ISR bit ``code``. Codes 1 to 5
are also message outcomes (section 8.4, ``cli_tx_status_o``, TX_STATUS.CODE).

====  ============  ====================================================  ==========
code  name          counted once per                                      cause bit
====  ============  ====================================================  ==========
0     (none)        --                                                    --
1     NO_ACK        message failed with its attempts used up by NAK or    1
                    timeout
2     COLLISION     collision (any frame: DATA attempt, ACK or NAK)       2
3     STUCK_LOW     stuck-low episode (section 9.2)                       3
4     LENGTH        client message over MAX_PAYLOAD; received length      4
                    field over MAX_PAYLOAD
5     DISABLED      message ended by DISABLED                             5
6     VIOLATION     frame ended by an illegal interval (section 7.4)      6
7     CRC           frame complete with a bad CRC                         7
8     RX_OVERFLOW   new DATA frame with payload and no buffer claimed     8
9     CUT_SHORT     frame ended by the line idle before its last bit      9
10    FORMAT        frame complete with a good CRC and a FORMAT error     10
====  ============  ====================================================  ==========

Codes 11 to 15 are not used. Two further causes: ISR bit 0 TX_DONE (a
message ended, any outcome, either route) and ISR bit 11 RX_FRAME (a DATA
frame with a payload was delivered to an RX buffer). When two events of the
same code fall in one cycle (a LENGTH message from the client and a LENGTH
frame on the line) the counter counts one.

9.2 Line stuck low
------------------

While CTRL.EN = 1 the node counts the bit periods in which the filtered line
has been low without a break (16-bit cycle and bit counters, cleared whenever
the line is high). When the count reaches STUCK_LIMIT (register, 2 to 65,535
bit periods) the line is *stuck*: one STUCK_LOW event, STATUS.STUCK high until
the line is high again. A legal frame never holds the line low longer than
1.5 bit periods, so a stuck line is a fault (a short, a dead peer holding the
line, a PHY failure). While STATUS.STUCK is high: a message in flight (also
one offered while the line is stuck) fails with STUCK_LOW, a frame being sent
stops, a pending answer is dropped; the receiver has already ended any frame
with VIOLATION.

9.3 Traffic counters
--------------------

16-bit, saturating, cleared with the error counters by CTRL.CLEAR:
TX_FRAMES (DATA attempts started, of SYNC frames too), TX_RETRIES (attempts
after the first of their frame), TX_ACKED (messages acknowledged),
RX_FRAMES (DATA frames accepted, SYNC frames too), RX_DUPLICATES (duplicate
DATA frames answered). RX_BAUD holds S of the last
lock (section 7.2; 0 after reset, not cleared by CLEAR): four times the peer's
half-bit in this node's cycles, so ``RX_BAUD / (2 x BIT_CYCLES)`` is the ratio
of the peer's bit period to this node's.

10. Host interface and registers
================================

10.1 Wishbone
-------------

32-bit Wishbone B4 pipelined slave, as the other blocks': a request is
accepted in a cycle with ``cyc & stb`` (``wb_stall_o`` is always 0); every
accepted request gets exactly one ACK or ERR, registered, in the next cycle;
back-to-back requests at full rate. ``wb_dat_o`` is a flop: the read data of
an ACKed read, 0 otherwise. A read accepted at edge A returns the register
values of the cycle ending at A; a write takes effect at its acceptance edge.
Writes must be full words (``sel = 4'hF``); reads ignore ``sel``. Bits not
listed read 0 and are ignored on write. Address bits [1:0] are ignored.

10.2 Register map
-----------------

======  ==============  ======  ==================================================  ===========
offset  name            access  fields                                              reset
======  ==============  ======  ==================================================  ===========
0x000   ID              RO      0x504C_0100 ("PL", version 1.0)                     0x504C_0100
0x004   CTRL            RW      [0] EN; [1] ROUTE (0 host FIFO windows, 1 client    0
                                streams); [2] OD (0 push-pull, 1 open-drain);
                                [8] CLEAR (write 1: clear the counters; reads 0)
0x008   STATUS          RO      [0] EN; [1] TX_BUSY (a message in flight);          0x0000_0048
                                [2] RX_ACTIVE; [3] LINE (filtered level);
                                [4] STUCK; [5] TX_SEQ; [6] TX_SYNC;
                                [9:8] RX_FRAMES (frames in the RX buffers)
0x00C   ISR             RW1C    [11:0] causes (section 9.1; write 1 clears)         0
0x010   IRQ_ENABLE      RW      [11:0] one per cause                                0
0x014   BIT_CYCLES      RW *    [15:0] 16 .. 65,535                                 400
0x018   PREAMBLE        RW *    [7:0] bits, 8 .. 255                                16
0x01C   FILTER          RW *    [3:0] 0 .. 15                                       2
0x020   TURNAROUND      RW *    [7:0] bit periods, 2 .. 255                         4
0x024   ACK_TIMEOUT     RW *    [15:0] bit periods, 1 .. 65,535                     64
0x028   RETRY_LIMIT     RW *    [3:0] 0 .. 15                                       3
0x02C   STUCK_LIMIT     RW *    [15:0] bit periods, 2 .. 65,535                     16
0x040   TX_DATA         WO      [7:0] appends a byte to the host message            --
0x044   TX_CTRL         WO      [0] SEND (send the bytes written); [1] CLEAR        --
                                (discard them)
0x048   TX_STATUS       RO      [7:0] COUNT (bytes in the TX buffer); [8] BUSY;     0
                                [9] DONE (a host message ended; cleared by SEND
                                and CLEAR); [15:12] CODE (its outcome)
0x050   RX_DATA         RO      [7:0] byte; [8] LAST. A read pops the byte          0
0x054   RX_STATUS       RO      [7:0] LENGTH of the oldest frame; [15:8]            0
                                REMAINING bytes of it; [17:16] FRAMES
0x084   ERR_COUNT[1]    RO      [15:0] one counter per code, at 0x080 + 4 x code,   0
 ..      ..                     codes 1 .. 10 (0x084 .. 0x0A8)
0x0A8   ERR_COUNT[10]
0x0C0   TX_FRAMES       RO      [15:0]                                              0
0x0C4   TX_RETRIES      RO      [15:0]                                              0
0x0C8   TX_ACKED        RO      [15:0]                                              0
0x0CC   RX_FRAMES       RO      [15:0]                                              0
0x0D0   RX_DUPLICATES   RO      [15:0]                                              0
0x0D4   RX_BAUD         RO      [17:0]                                              0
======  ==============  ======  ==================================================  ===========

RW * marks the link settings: writable only while CTRL.EN reads 0. Reads of
TX_DATA and TX_CTRL return 0. RX_DATA, RX_STATUS and TX_STATUS read 0 in the
fields that have nothing to show. STATUS reads 0x0000_0048 after reset (the
line idle high, SYNC set).

10.3 Wishbone ERR cases
-----------------------

An ERR has no effect at all. A request is answered with ERR when it is:

* to an unmapped address (0x030 .. 0x03C, 0x04C, 0x058 .. 0x080,
  0x0AC .. 0x0BC, 0x0D8 .. 0xFFC);
* a write with ``sel != 4'hF`` (sub-word write);
* a write to a read-only register (ID, STATUS, TX_STATUS, RX_DATA,
  RX_STATUS, the counters, RX_BAUD);
* a write to a link setting (``RW *``) while CTRL.EN reads 1, or a CTRL write
  that changes ROUTE or OD while CTRL.EN reads 1, or that changes ROUTE while
  a message is partly taken: TX_STATUS.BUSY (a message under way while
  disabled), a client TX transfer in the write's cycle (the message is in
  flight from its first transfer, section 4.1), or an RX frame of which some
  but not all bytes have been taken (RX_STATUS.REMAINING below LENGTH, or a
  client RX transfer in the write's cycle that is not the frame's last);
* a write of an illegal value: BIT_CYCLES below 16, PREAMBLE below 8,
  TURNAROUND below 2, ACK_TIMEOUT 0, STUCK_LIMIT below 2 (only the field bits
  are checked);
* a TX_DATA write while ROUTE = 1, while TX_STATUS.BUSY (a frame in flight),
  or with COUNT = MAX_PAYLOAD (the buffer full);
* a TX_CTRL write with SEND or CLEAR while ROUTE = 1 or TX_STATUS.BUSY, with
  SEND while CTRL.EN = 0, or with both SEND and CLEAR;
* an RX_DATA read while ROUTE = 1 or with RX_STATUS.FRAMES = 0 (empty).

A TX_CTRL write with neither bit is ACKed and does nothing. A SEND with COUNT
= 0 sends a DATA frame of length 0.

11. Interrupt
=============

ISR bits are set by their events (section 9.1) and cleared by writing 1; an
event in the cycle of its clear wins. ``irq_o`` is a flop: the OR of ``ISR &
IRQ_ENABLE`` computed from their next-state values, so it rises at the edge
that sets an enabled cause (or unmasks a set one) and falls at the edge of the
write that clears or masks the last one. It is a level.

12. Reset and disable
=====================

``rst_ni`` low resets every flop: the line released (``link_oe_o`` = 0,
``link_tx_o`` = 0), the synchronizer and filter at the idle level 1, receiver
in HUNT, no message, buffers empty (the RAM arrays keep their contents, as a
RAM macro would, but no pointer reaches them), SEQ 0 and SYNC 1, registers
and counters at their reset values, the LFSR at its seed. It may be asserted
at any time, also mid-frame; it must be deasserted synchronously to ``clk_i``.
A client must treat a reset as the loss of its message in flight (it gets no
strobe).

CTRL.EN written 0 (at the write's edge): the line is released within two
cycles; transmitter, receiver, link timers, pending answers and the sequence
state return to their reset values; a message in flight ends with DISABLED.
The settings, counters, ISR, the LFSR, the host's unsent TX bytes and the
frames already in the RX buffers are kept (the frame being received is
dropped). While EN = 0 nothing is sent or received, the stuck-low check is
off, and client messages are taken and end with DISABLED.

A CTRL write that changes ROUTE (legal only while EN reads 0 and no message
is partly taken, section 10.3) empties the TX buffer as TX_CTRL.CLEAR does:
TX_STATUS.COUNT then reads 0 and DONE is cleared. A message therefore
carries only bytes written for its own route, and every client message of 1
to MAX_PAYLOAD bytes is sent whole.

13. Performance
===============

* Bit rates from ``f_clk / 65,535`` to ``f_clk / 16``: 25 Mbit/s at
  400 MHz.
* Frames back to back: the next DATA frame starts TURNAROUND bit periods
  after the ACK's last bit (section 8.7), with no further gap, once the next
  message is in the TX buffer. The one TX buffer is filled after the previous
  message's strobe, at one byte per cycle, so a client message of n bytes
  adds a gap only when ``n + 8`` cycles exceed ``TURNAROUND x BIT_CYCLES``
  (at BIT_CYCLES 16 and TURNAROUND 2, messages above 24 bytes).
* Client streams at one byte per cycle in both directions.
* 400 MHz on ASAP7 at the slow corner: counters and timers are 16 bits (the
  edge interval 17, the auto-baud sum 18); every compare that selects a state
  change is taken between registers, the thresholds are computed a cycle
  ahead, and the CRC is bit-serial.

14. Shared definitions (``rtl/link/puf_link_pkg.sv``)
=====================================================

``puf_link_pkg`` holds the widths (LINK_WORD_W 32, LINK_ADDR_W 12,
LINK_CYC_W 16, LINK_IVL_W 17, LINK_SUM_W 18), the register offsets
(``LINK_ADDR_*``), reset values and legal minimums of section 10.2, the
frame constants (TYPE codes, CRC polynomial and initial value, LFSR taps and
seeds), the error codes ``link_err_e``, the CSR select enum
``link_csr_sel_e``, the CRC function ``link_crc16_step`` (one bit) and the
packed structs that cross unit boundaries:

====================  =========================================================
type                  fields (first field is the most significant)
====================  =========================================================
``link_hdr_t``        reserved[3:0], sync, seq, ftype[1:0] (the header byte)
``link_rx_info_t``    hdr (``link_hdr_t``), length[7:0], crc_ok, format_ok
``link_rx_evt_t``     violation, cut, length, crc, format (pulses)
``link_arq_evt_t``    no_ack, collision, disabled, overflow, tx_frame,
                      tx_retry, tx_acked, rx_frame, rx_accept, rx_dup
                      (pulses)
``link_csr_req_t``    wr, rd, sel (``link_csr_sel_e``), code[3:0] (of an
                      ERR_COUNT access), wdata[31:0]
``link_ctrl_reg_t``   CTRL as read and written
``link_cfg_t``        bit_cycles, preamble, filter, turnaround, ack_timeout,
                      retry_limit, stuck_limit, open_drain
====================  =========================================================

15. Units and their interfaces
==============================

::

                 +-------------+      +-----------+
  Wishbone <---->| host_if     |<---->|   csr     |--> irq_o, settings, counters
                 +-------------+      +-----------+
                        ^ pop / TX writes      ^ events
  cli_tx_* ---->+-------+----+       +---------+----------+       +--------+
                |   txbuf    |------>|        arq         |<----->|   rx   |<--+
                | 1R1W RAM   |  msg  | sender, responder, |  info |        |   |
                +-----+------+       | timers, LFSR, SEQ  |       +---+----+   |
                      | bytes        +----+----------+----+           | bytes  |
                +-----v------+  start/done|          | commit    +----v----+   |
                |     tx     |<-----------+          +---------->|  rxbuf  |---+--> cli_rx_*
   link_tx_o <--|  slots,CRC,|                                   | 1R1W RAM|
   link_oe_o <--|  read-back |<-- f --+                          +---------+
                +------------+        |
   link_rx_i --> line: puf_sync_2ff, glitch filter, edges, stuck-low --> f, edge

Port names follow ``source_destination_meaning``; unit short names: host,
csr, line, rx, tx, arq, txb (TX buffer), rxb (RX buffer); ``all`` is a
fan-out. All units take ``clk_i`` and ``rst_ni``. A *pulse* is high for one
cycle. "In cycle c+k" means visible k cycles after the input's cycle c. AW is
``max(1, clog2(MAX_PAYLOAD))``.

``puf_link_line``
  ``link_rx_i``; ``csr_line_en_i``, ``csr_line_filter_i[3:0]``,
  ``csr_line_bit_cycles_i[15:0]``, ``csr_line_stuck_limit_i[15:0]``.
  Outputs, flops: ``line_all_level_o`` (f, section 7.1), ``line_all_edge_o``
  (1 in the first cycle of a new f), ``line_all_stuck_o`` (STATUS.STUCK),
  ``line_all_stuck_evt_o`` (pulse, the STUCK_LOW event). The synchronizer is
  the only ``puf_sync_2ff`` of the block.

``puf_link_rx``
  ``csr_rx_en_i``, ``csr_rx_bit_cycles_i[15:0]``; ``line_all_level_i``,
  ``line_all_edge_i``; ``tx_all_busy_i`` (hold in HUNT). Outputs:
  ``rx_arq_active_o`` (PRE, D1 or DATA), ``rx_all_start_o`` (pulse, delimiter
  decoded), ``rx_arq_done_o`` (pulse: frame complete, CRC good or bad),
  ``rx_arq_info_o`` (``link_rx_info_t``, valid with done),
  ``rx_rxb_wr_o``, ``rx_rxb_wr_idx_o[AW-1:0]``, ``rx_rxb_wr_data_o[7:0]``
  (one write per payload byte, with its index in the payload),
  ``rx_csr_evt_o`` (``link_rx_evt_t``), ``rx_csr_baud_o[17:0]``. Done, start,
  writes and events in the cycle after the deciding edge.

``puf_link_tx`` (parameter MAX_PAYLOAD)
  ``csr_tx_en_i``, ``csr_tx_bit_cycles_i``, ``csr_tx_preamble_i[7:0]``,
  ``csr_tx_open_drain_i``; ``line_all_level_i``; ``arq_tx_start_i`` (pulse),
  ``arq_tx_hdr_i`` (``link_hdr_t``), ``arq_tx_len_i[7:0]`` (held from the
  start to done), ``arq_tx_stop_i`` (level: stop and release while high);
  ``txb_tx_rd_data_i[7:0]``. Outputs: ``tx_txb_rd_o``,
  ``tx_txb_rd_idx_o[AW-1:0]`` (the data is read one cycle later),
  ``link_tx_o``, ``link_oe_o`` (flops), ``tx_all_busy_o`` (from the start
  pulse's cycle to the cycle before the done or collision pulse), ``tx_arq_done_o``,
  ``tx_arq_collision_o`` (pulses). A start in cycle c drives the first slot
  from cycle c+1.

``puf_link_arq`` (parameter ROLE)
  Settings ``csr_arq_en_i``, ``csr_arq_bit_cycles_i``,
  ``csr_arq_turnaround_i[7:0]``, ``csr_arq_ack_timeout_i[15:0]``,
  ``csr_arq_retry_limit_i[3:0]``; ``line_all_level_i``, ``line_all_edge_i``,
  ``line_all_stuck_i`` (the level); ``rx_arq_active_i``, ``rx_arq_done_i``,
  ``rx_arq_info_i``; ``rxb_arq_claimed_i`` (a buffer is claimed for the frame
  under way); ``txb_arq_ready_i`` (a message waits, a level until its done),
  ``txb_arq_len_i[7:0]``; ``tx_all_busy_i``, ``tx_arq_done_i``,
  ``tx_arq_collision_i``. Outputs: ``arq_tx_start_o``, ``arq_tx_hdr_o``,
  ``arq_tx_len_o``, ``arq_tx_stop_o``; ``arq_rxb_commit_o`` (pulse, with
  ``arq_rxb_len_o[7:0]``); ``arq_txb_done_o`` (pulse) with
  ``arq_txb_status_o[3:0]``; ``arq_csr_evt_o`` (``link_arq_evt_t``);
  ``arq_csr_seq_o``, ``arq_csr_sync_o``. Sections 6.4 and 8.

``puf_link_txbuf`` (parameter MAX_PAYLOAD)
  ``csr_txb_route_i``; client ``cli_tx_valid_i``,
  ``cli_tx_data_i``, ``cli_tx_last_i``, ``cli_tx_ready_o``,
  ``cli_tx_done_o``, ``cli_tx_status_o``; host ``csr_txb_wr_i`` with
  ``csr_txb_wdata_i[7:0]``, ``csr_txb_send_i``, ``csr_txb_clear_i`` (pulses of
  legal accesses; the clear also pulses with a CTRL write that changes ROUTE,
  section 12); ``arq_txb_done_i``, ``arq_txb_status_i``; ``tx_txb_rd_i``,
  ``tx_txb_rd_idx_i``. Outputs ``txb_arq_ready_o``, ``txb_arq_len_o``,
  ``txb_tx_rd_data_o``, ``txb_all_busy_o`` (TX_STATUS.BUSY),
  ``txb_host_open_o`` (BUSY or a client transfer in this cycle),
  ``txb_host_count_o[7:0]``, ``txb_csr_done_o``, ``txb_csr_code_o[3:0]``,
  ``txb_csr_length_evt_o``, ``txb_csr_tx_done_o`` (pulses). Holds the TX
  frame RAM (``puf_ram_1r1w``, 8 x 2^AW).

``puf_link_rxbuf`` (parameter MAX_PAYLOAD)
  ``csr_rxb_route_i``; ``rx_all_start_i``, ``rx_rxb_wr_i``,
  ``rx_rxb_wr_idx_i``, ``rx_rxb_wr_data_i``; ``arq_rxb_commit_i``,
  ``arq_rxb_len_i``; client ``cli_rx_valid_o``, ``cli_rx_ready_i``,
  ``cli_rx_data_o``, ``cli_rx_last_o``; ``csr_rxb_pop_i`` (an RX_DATA read
  accepted). Outputs ``rxb_arq_claimed_o``, ``rxb_all_frames_o[1:0]``,
  ``rxb_csr_len_o[7:0]``, ``rxb_csr_remaining_o[7:0]``,
  ``rxb_csr_data_o[7:0]``, ``rxb_csr_last_o``, ``rxb_host_open_o`` (the
  oldest frame partly taken, or a client transfer in this cycle that is not
  its last). Holds the RX RAM
  (``puf_ram_1r1w``, 8 x 2^(AW+1), one half per buffer). The oldest frame's
  next byte is always in the RAM's read register, so RX_DATA and the client
  stream need no wait state.

``puf_link_host_if`` (parameter MAX_PAYLOAD)
  ``wb_*``; ERR inputs ``csr_host_ctrl_i`` (``link_ctrl_reg_t``),
  ``txb_all_busy_i``, ``txb_host_open_i``, ``txb_host_count_i``,
  ``rxb_all_frames_i``, ``rxb_host_open_i``;
  ``host_csr_req_o`` (``link_csr_req_t``, legal accesses only,
  combinational), ``csr_host_rdata_i``. Makes every decision of section 10.3.

``puf_link_csr``
  ``host_csr_req_i``, ``csr_host_rdata_o``, ``csr_host_ctrl_o``; settings out
  (``csr_all_cfg_o``, ``link_cfg_t``; ``csr_all_en_o``, ``csr_all_route_o``);
  host TX and RX strobes to txbuf and rxbuf; event inputs from line, rx, arq
  and txbuf; status inputs for STATUS, TX_STATUS, RX_STATUS; the ISR,
  IRQ_ENABLE, counters and ``irq_o``.

``puf_link``
  The top: ports of section 3; wires the units, no logic of its own.

16. Integration notes and limitations
=====================================

* Open-drain use needs a pull-up and a PHY that pulls the wire low while
  ``link_oe_o`` is high; ``link_rx_i`` is the wire itself. Push-pull use
  needs a PHY that detects contention, or a point-to-point wire on which the
  ends never drive together.
* FILTER, BIT_CYCLES and the wire's rise time must satisfy section 6.2;
  the hunt window (section 7.5) needs the rise time to stay under about a
  tenth of a half-bit at the highest rates.
* The peer's MAX_PAYLOAD may differ; a frame longer than this node's
  MAX_PAYLOAD is a LENGTH error here, not answered, and fails at the sender
  with NO_ACK.
* Sequence bits (section 8.2): a message is never taken for a duplicate of
  an earlier one, after a failure or a reset of the sender alike; the SYNC
  frame costs one more exchange for the first message after each reset,
  disable or failure. The receiver's reset (or its CTRL.EN written 0) clears
  ``have_last``: a DATA frame that it had accepted before and whose ACK was
  lost, repeated by the sender after that reset, is delivered a second time.
  A failed message may or may not have reached the peer; a client that gets
  a failure should treat the exchange as lost (``puf_auth`` ends its
  session).
* Starvation: both ends use the same idle rule; under a stream from one end
  the other's DATA frame competes after each ACK and wins or backs off by the
  collision rule.
* The RAM arrays are not cleared by reset (section 12).
* Port timing (``flow/link/puf_link.sdc``): the Wishbone ports and ``rst_ni``
  leave 30 % of the period to the host bus in each direction; the ports to
  other blocks of the project split the period: outputs reach their port by
  40 % of it, inputs may arrive as late as 40 %. Every input may change 30 ps
  after the edge, every output holds for 10 ps. ``link_tx_o`` and
  ``link_oe_o`` leave 30 % to the PHY; ``link_rx_i`` is asynchronous and has
  no hold check.

17. Verification notes
======================

* The line-level encoder and decoder in the bench follow sections 5 to 7
  alone: the waveform of section 5.3, the classes of section 7.2 and the
  decoding table of section 7.4; CRC values from ``binascii.crc_hqx``.
* Two instances (ROLE 0 and 1) on clocks up to 10 % apart over a wired-AND
  line with pull-up delay; both ends sending at once (collision, back-off,
  arbitration), glitches under and over FILTER, intervals at each class
  boundary, a line stuck low and stuck high, frames cut short, bad CRC,
  lengths 0, 1, MAX_PAYLOAD and MAX_PAYLOAD + 1, duplicates by lost ACKs,
  both RX buffers full, every ERR case, CTRL.EN cleared and reset mid-frame.
* Scoreboard: every delivered message equals a sent one, in order, once;
  every failed message has its code; counters and causes as section 9.
