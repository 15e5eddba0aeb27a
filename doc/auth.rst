==============================================
puf_auth mutual authentication specification
==============================================

.. contents::
   :depth: 2

1. Overview
===========

``puf_auth`` runs the mutual authentication between a tool head and the arm.
Both ends hold the same 256-bit key K: the head takes it from the key
generator's key port, the arm from write-only registers that the arm's
processor fills from its database. The protocol is the three-pass mutual
authentication with a cryptographic check function of ISO/IEC 9798-4
(Section 5.2.2, three pass), with HMAC-SHA-256 (FIPS 198-1) as the check
function, followed by a session key:

::

   ARM  -> HEAD : M1 CHALLENGE  R_A                                (128-bit nonce)
   HEAD -> ARM  : M2 RESPONSE   ID_H, R_H, T_H = HMAC_K(d1 | R_A | R_H | ID_H)
   ARM  -> HEAD : M3 CONFIRM    T_A = HMAC_K(d2 | R_H | R_A | ID_H)
   HEAD -> ARM  : M4 RESULT     code (0 accepted, else the refusal code)
   both         : SK = HMAC_K(d3 | R_A | R_H | ID_H) -> session key port

The same RTL serves both ends; the ROLE parameter selects HEAD (responder)
or ARM (initiator). Each message is one ``puf_link`` DATA frame, carried by
the link's client streams (link specification, section 4). A factory-only
PROVISION exchange carries ID_H and K from an unprovisioned head to the arm
(section 7).

::

                   +----------------------------------------------------------+
   Wishbone <----->| puf_auth_host_if --> puf_auth_csr (config, status, counters,
                   |                       IRQ, KEY words, PROV_K)             |
                   |                          |  ctrl / status                 |
   lnk_rx_* ------>|  puf_auth_fsm  <---------+                                |
   lnk_tx_* <------|  (protocol sequencer, RX parser, TX builder, timers)      |
   rng_* <-------->|      |  mac start/done       | key load   | lock events   |
                   |  puf_auth_hmac ------------> puf_auth_keyreg  puf_auth_lock
                   |   (ipad/opad midstates,        (K)                        |
                   |    puf_sha256)                                            |
   key_* <-------->|  puf_auth_keyreg (HEAD: key port)                         |
   sk_* <--------->|  puf_auth_skreg (session key port)                        |
                   +----------------------------------------------------------+

The SHA-256 core is ``puf_sha256`` (key generator specification, section 8),
the one the key generator instantiates, unchanged. It stands in its own
folder ``rtl/sha256/`` with its package ``puf_sha256_pkg`` (widths, IV,
round constants) and its file list ``puf_sha256.f``; the file list of
``puf_auth`` lists those two files and nothing of the key generator. Its
bound checker and bind file (``rtl/sha256/checkers/checkers.f``) attach to
every instance of the core in a design, so they are compiled once per
design: the key generator's checker list carries them, and a bench of
``puf_auth`` without the key generator adds that list itself (a second
bind of the same instance name would be an error).

2. Parameters
=============

=========  =======  ===========================================================
parameter  default  range and meaning
=========  =======  ===========================================================
ROLE       0        0: HEAD (responder), 1: ARM (initiator); any other value
                    stops elaboration (``$fatal`` in the top level)
=========  =======  ===========================================================

3. Ports of ``puf_auth``
========================

==================  =====  =====  =============================================================
port                dir    width  meaning
==================  =====  =====  =============================================================
clk_i               in     1      the single clock (400 MHz target)
rst_ni              in     1      active-low reset, asynchronous assert, synchronous deassert
wb_cyc_i            in     1      Wishbone B4 pipelined slave (section 11)
wb_stb_i            in     1
wb_we_i             in     1
wb_adr_i            in     12     byte address; bits [1:0] ignored
wb_dat_i            in     32
wb_sel_i            in     4
wb_dat_o            out    32     from a flop
wb_ack_o            out    1      from a flop
wb_err_o            out    1      from a flop
wb_stall_o          out    1      constant 0
irq_o               out    1      from a flop (section 12)
lnk_tx_valid_o      out    1      to ``cli_tx_valid_i`` of ``puf_link``; from flops
lnk_tx_ready_i      in     1      from ``cli_tx_ready_o``
lnk_tx_data_o       out    8      to ``cli_tx_data_i``; from flops
lnk_tx_last_o       out    1      to ``cli_tx_last_i``; from flops
lnk_tx_done_i       in     1      from ``cli_tx_done_o``: one strobe per message
lnk_tx_status_i     in     4      from ``cli_tx_status_o``: 0 sent, else the link's code
lnk_rx_valid_i      in     1      from ``cli_rx_valid_o``
lnk_rx_ready_o      out    1      to ``cli_rx_ready_i``; from flops
lnk_rx_data_i       in     8      from ``cli_rx_data_o``
lnk_rx_last_i       in     1      from ``cli_rx_last_o``
key_valid_i         in     1      HEAD: ``key_valid_o`` of ``puf_keygen``; ARM: ignored
key_i               in     256    HEAD: ``key_o`` of ``puf_keygen`` (byte 0 of K in 255:248)
key_ack_o           out    1      HEAD: from a flop, one cycle per key taken; ARM: 0
rng_valid_i         in     1      rng stream: 32 random bits per transfer
rng_ready_o         out    1      from flops: high in every cycle of the RNG step
rng_data_i          in     32
alarm_i             in     1      health alarm, a level from a flop
selftest_fail_i     in     1      self-test failure, a level from a flop
provision_en_i      in     1      PROVISION allowed (HEAD; a level, tied to a one-time
                                  "unprovisioned" bit); ARM: ignored
id_h_i              in     64     HEAD: the head's identity ID_H (a constant or from fuses);
                                  ARM: ignored
sk_valid_o          out    1      from a flop: ``sk_o`` holds a session key
sk_o                out    256    from a flop; 0 while ``sk_valid_o`` is low (section 10)
sk_ack_i            in     1      consumer acknowledge: with ``sk_valid_o``, clears the key
==================  =====  =====  =============================================================

A transfer on a stream is a cycle with valid and ready both high. No output
depends combinationally on an input. The ``lnk_*`` ports connect one to one
to the ``cli_*`` ports of a ``puf_link`` on the same clock, whose ROUTE
setting selects the client streams and whose MAX_PAYLOAD is at least 57.

4. Conventions and constants
============================

* A multi-byte value goes on the wire and into HMAC most significant byte
  first. A 128-bit nonce R is bytes R[127:120], R[119:112], ..., R[7:0];
  ID_H is ``id_h_i[63:56]`` first; K, a MAC and SK are 32 bytes with byte 0
  in bits 255:248 (the layout of ``key_i`` and of the SHA-256 digest, H0 in
  255:224).
* A nonce is four rng transfers: the first word gives bits 127:96, the
  fourth bits 31:0.
* Each nonce is drawn from four fresh rng transfers in its session's RNG
  step, used only in that session's messages and MACs, and zeroized at its
  END: no register keeps a nonce from one session to the next. The block
  does not judge the rng's output (that is the rng's own health test) and
  does not compare R_H with R_A.
* ``|`` is concatenation of byte strings.

==========  =====  ===========================================================
constant    value  use
==========  =====  ===========================================================
T_CHAL      0x11   type byte of M1 CHALLENGE
T_RESP      0x12   type byte of M2 RESPONSE
T_CONF      0x13   type byte of M3 CONFIRM
T_RESULT    0x14   type byte of M4 RESULT (also every refusal)
T_PROV_REQ  0x21   type byte of P1 PROVISION request
T_PROV_KEY  0x22   type byte of P2 PROVISION answer
d1          0xD1   domain byte of T_H
d2          0xD2   domain byte of T_A
d3          0xD3   domain byte of SK
==========  =====  ===========================================================

5. Messages
===========

Every message is one DATA frame payload, delivered whole by the link. Its
first byte is the type; each type has exactly one length. A received message
whose type is not the one the receiver waits for, or whose length is not its
type's, is *malformed* (code FORMAT).

===========  =========  ======  ===========================================================
message      direction  length  bytes (offset: content)
===========  =========  ======  ===========================================================
M1 CHAL      ARM->HEAD  17      0: 0x11; 1..16: R_A
M2 RESP      HEAD->ARM  57      0: 0x12; 1..8: ID_H; 9..24: R_H; 25..56: T_H
M3 CONF      ARM->HEAD  33      0: 0x13; 1..32: T_A
M4 RESULT    HEAD->ARM  2       0: 0x14; 1: code (0 accepted; else section 9, in bits 3:0,
                                bits 7:4 zero)
P1 PROV_REQ  ARM->HEAD  1       0: 0x21
P2 PROV_KEY  HEAD->ARM  41      0: 0x22; 1..8: ID_H; 9..40: K
===========  =========  ======  ===========================================================

The ARM takes a RESULT with a code byte above 15 as a refusal (REFUSED)
with STATUS.REMOTE set to the byte's bits 3:0.

6. Cryptography
===============

6.1 MACs and session key
------------------------

Each MAC input is 41 bytes, one domain byte and three fields:

======  ===============================  ==========================================
value   HMAC-SHA-256 with key K over     bytes
======  ===============================  ==========================================
T_H     d1 | R_A | R_H | ID_H            0: 0xD1; 1..16: R_A; 17..32: R_H; 33..40: ID_H
T_A     d2 | R_H | R_A | ID_H            0: 0xD2; 1..16: R_H; 17..32: R_A; 33..40: ID_H
SK      d3 | R_A | R_H | ID_H            0: 0xD3; 1..16: R_A; 17..32: R_H; 33..40: ID_H
======  ===============================  ==========================================

HMAC is that of FIPS 198-1 with SHA-256 (block 64 bytes), so the values are
exactly Python's ``hmac.new(K, msg, hashlib.sha256).digest()``. The three
domain bytes keep the three values apart: a T_H can never be reflected as a
T_A, and SK is never a value that was on the wire.

6.2 HMAC engine
---------------

K is 32 bytes, so the HMAC key block is K followed by 32 zero bytes. At each
key load (section 8) the engine computes, with the SHA-256 core from the
IV, the two midstates

* ``MID_I`` = chaining value after the block (K XOR 0x36..36) | 0x36 x 32,
* ``MID_O`` = chaining value after the block (K XOR 0x5C..5C) | 0x5C x 32,

and holds them until zeroized. A MAC over a 41-byte message m is then two
blocks:

1. inner: start from ``MID_I``, block = m (bytes 0..40) | 0x80 (byte 41) |
   14 zero bytes (42..55) | the 8-byte bit length (64 + 41) x 8 = 840 =
   00 00 00 00 00 00 03 48 (56..63);
2. outer: start from ``MID_O``, block = inner digest (32 bytes) | 0x80 |
   23 zero bytes | 00 00 00 00 00 00 03 00 ((64 + 32) x 8 = 768).

The outer digest is the MAC. Block words are taken big-endian (bytes
4i..4i+3 form word i, byte 4i in bits 31:24).

6.3 Comparison
--------------

A received tag (T_H at ARM, T_A at HEAD) is compared with the computed one
over all 32 bytes in one cycle (the OR of the XOR of all 256 bits, into a
flop): the compare takes the same cycle count whatever bytes differ, and the
received tag is never sent back or shown.

6.4 Worked example
------------------

T_H, T_A and SK computed with Python 3's ``hmac`` and ``hashlib`` modules
(``hmac.new(K, msg, hashlib.sha256).hexdigest()``) from these inputs; the
midstates (H0 first) and the inner digest of T_H with a plain Python SHA-256
compression function written to FIPS 180-4, whose outer block from MID_O
gave the same T_H as ``hmac``:

===========  ==================================================================
value        hexadecimal bytes, first byte first
===========  ==================================================================
K            000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f
R_A          00112233445566778899aabbccddeeff
R_H          0f1e2d3c4b5a69788796a5b4c3d2e1f0
ID_H         0123456789abcdef
T_H          377d0e225e805bc2149f061d5894f91ba80745ace63892df8add228fbd57e55e
T_A          304ba0b103f198e2993cd7636312560f81bd9481a3875e6ace355a31e471f4da
SK           13c8b40109aff991f2005a53e2e58ce7fb5d3535df1dd726aecd194ad4606fd7
MID_I        82a26513761c632fbc26416e638933010a68c71d1fe0fa8dae920cf900f3f280
MID_O        2367d3671fd96f8babce4f4dfcaef265bc99abd9c4550ac474cb6365b8eef166
inner (T_H)  a22d1885897e3d5ca2ab0be8ec844252e9b903e73b0f2e4b87838b215f15c5a0
===========  ==================================================================

The messages of that session:

::

   M1 (17) 11 00112233445566778899aabbccddeeff
   M2 (57) 12 0123456789abcdef 0f1e2d3c4b5a69788796a5b4c3d2e1f0
              377d0e225e805bc2149f061d5894f91ba80745ace63892df8add228fbd57e55e
   M3 (33) 13 304ba0b103f198e2993cd7636312560f81bd9481a3875e6ace355a31e471f4da
   M4 (2)  14 00

With this K, ``key_i`` = ``256'h0001_0203_..._1e1f`` (byte 0x00 in bits 255:248),
the ARM writes ``KEY[0] = 0x00010203`` ... ``KEY[7] = 0x1c1d1e1f``, and
``id_h_i`` = ``64'h0123_4567_89ab_cdef``.

7. Protocol sequencer
=====================

7.1 Steps
---------

The sequencer (``puf_auth_fsm``) is one state machine; the steps below are
its states (``auth_state_e``, readable in STATUS.STATE). Every wait has a
timeout except IDLE and MID (bounded by the hardware, section 13).

=====  ==========  ==============================================================
value  state       activity
=====  ==========  ==============================================================
0      IDLE        not in a session; takes RX messages (HEAD: while CONFIG.EN;
                   ARM: always, and drops them)
1      DECIDE      one cycle after the last byte of a message taken in IDLE
                   (HEAD) or RX (both roles): acts on the message
2      RNG         ``rng_ready_o`` high; four transfers form the own nonce;
                   RNG_TIMEOUT
3      TX          offers the message in the TX register, one byte per transfer;
                   MSG_TIMEOUT
4      TX_WAIT     waits for ``lnk_tx_done_i``; MSG_TIMEOUT
5      RX          ``lnk_rx_ready_o`` high, takes one whole message; MSG_TIMEOUT
6      KEY_WAIT    ARM: waits for CTRL.KEY_DONE; KEY_TIMEOUT
7      MID         waits for the midstates and an idle HMAC engine (key load
                   in progress)
8      MAC         one MAC in the HMAC engine
9      CMP         one cycle: the received tag against the computed MAC
10     END         one cycle: code, counters, lockout, zeroization
=====  ==========  ==============================================================

The wait counter restarts at 0 on entry to every state with a timeout and
counts the cycles spent in it; the state times out in the cycle in which the
counter equals the timeout register's value (so a wait lasts at most that
many cycles plus one).

7.2 HEAD (ROLE 0)
-----------------

In IDLE with CONFIG.EN = 1 the HEAD takes any message. At its last byte it
goes to DECIDE, which acts on the first matching row:

====  =====================================  =====================================
row   condition                              action
====  =====================================  =====================================
1     type 0x11 or 0x21 and length right,    send RESULT(ALARM), end ALARM
      ``alarm_i`` high
2     same, ``selftest_fail_i`` high         send RESULT(SELFTEST), end SELFTEST
3     same, lockout running                  send RESULT(LOCKED), end LOCKED
4     type 0x21, ``provision_en_i`` low      send RESULT(PROV_DENIED), end PROV_DENIED
5     same (0x11 or 0x21), no K taken        send RESULT(NOKEY), end NOKEY
      since the last zeroization of K
6     type 0x21                              send P2 (ID_H from ``id_h_i``, K); end 0
                                             if its status is 0, else LINK
7     type 0x11                              start a session: R_A from the message,
                                             ID_H from ``id_h_i``; clear the
                                             session key port; go to RNG
8     anything else                          send RESULT(FORMAT), end FORMAT
====  =====================================  =====================================

"send X, end C": the message goes through TX and TX_WAIT; the session ends
with code C whatever the link's status (a link failure of a refusal is only
counted by the link). While a RESULT with a code not 0 is being sent (a
*refusal*: DECIDE rows 1 to 5 and 8, steps 5 and 6 below) only CTRL.ABORT,
CTRL.CLEAR and the timeout of section 7.4 apply, so an alarm does not stop
its own refusal; ``alarm_i`` and ``selftest_fail_i`` still zeroize as in
section 10.

A session (row 7) then runs:

1. RNG: R_H from four rng words. Timeout: end TIMEOUT_RNG.
2. MID: until the midstates are valid (only while a key load is running).
3. MAC T_H; the TX register is loaded with M2.
4. TX M2, TX_WAIT: status not 0 ends LINK (STATUS.LINK_CODE = status);
   timeout ends TIMEOUT_MSG.
5. RX M3: timeout ends TIMEOUT_MSG. At DECIDE: type 0x13 with 33 bytes: T_A
   into the tag register; anything else: send RESULT(FORMAT), end FORMAT.
6. MAC T_A', then CMP. Mismatch: send RESULT(MAC), end MAC.
7. Match: TX RESULT(0), TX_WAIT. Status not 0: end LINK, no session key.
8. MAC SK; SK into the session key port; end 0.

The HEAD keeps K and the midstates from one session to the next.

7.3 ARM (ROLE 1)
----------------

In IDLE the ARM takes and drops every message (a late or stray frame cannot
stall the link). A CTRL write with START or PROVISION accepted in cycle A
acts at the edge closing A+1; STATUS.BUSY is high from cycle A+1. The first
matching of ALARM (``alarm_i``), SELFTEST (``selftest_fail_i``), LOCKED
sends the sequencer to END with that code, without a message. Otherwise the
session key port is cleared and the sequencer goes to RNG (START) or to TX
with P1 loaded (PROVISION). STATUS.REMOTE is cleared at every START or
PROVISION.

Session (START):

1. RNG: R_A. Timeout: end TIMEOUT_RNG.
2. TX M1, TX_WAIT (LINK, TIMEOUT_MSG as at the HEAD).
3. RX M2 (timeout TIMEOUT_MSG). Type 0x12 with 57 bytes: ID_H, R_H, T_H kept
   (ID_H readable in ID_H_LO/HI); IRQ cause ID_RX; go to KEY_WAIT. Type 0x14
   with 2 bytes and a code byte not 0: end REFUSED, STATUS.REMOTE = bits 3:0
   of the code byte. Anything else (a RESULT(0) included): end FORMAT.
4. KEY_WAIT: the processor looks ID_H up, writes KEY[0..7] and CTRL.KEY_DONE
   (or CTRL.ABORT for an unknown head). Timeout: end TIMEOUT_KEY. KEY_DONE
   starts the key load.
5. MID, MAC T_H', CMP. Mismatch: end MAC (nothing is sent; the head times
   out).
6. MAC T_A; TX M3, TX_WAIT.
7. RX M4 (timeout TIMEOUT_MSG). Type 0x14, 2 bytes: code 0: go on; else end
   REFUSED with STATUS.REMOTE = code. Anything else: end FORMAT.
8. MAC SK; SK into the session key port; end 0.

Provisioning (PROVISION): TX P1, TX_WAIT; RX: type 0x22 with 41 bytes: ID_H
into ID_H_LO/HI, K into PROV_K[0..7], end 0; type 0x14 with 2 bytes: end
REFUSED with REMOTE (code byte not 0); else FORMAT.

The ARM zeroizes K and the midstates at every END.

7.4 Events in any state
-----------------------

Checked every cycle outside IDLE and END, in this order, before the state's
own event (a refusal being sent: section 7.2). The HEAD's DECIDE on a
request taken in IDLE answers ALARM and SELFTEST with its own refusal rows;
there only CTRL.ABORT and CTRL.CLEAR apply. A DECIDE inside a session (on
M2, M3, M4 or P2) is checked like any other state, so an alarm or a clear
there ends the session before a MAC could run on zeroized midstates.

=========================  ==================================================
event                      effect
=========================  ==================================================
``alarm_i`` high           end ALARM (no message sent)
``selftest_fail_i`` high   end SELFTEST (no message sent)
CTRL.ABORT or CTRL.CLEAR   end ABORT (no message sent)
the state's timeout        end TIMEOUT_RNG / TIMEOUT_MSG / TIMEOUT_KEY
=========================  ==================================================

Two guards keep every MAC on the midstates of K: MID ends with NOKEY when
the engine is idle without valid midstates (the key was zeroized), and MAC
ends with NOKEY in any cycle in which the midstates are not valid.

An end in TX never leaves a message half offered to the link: section 7.6
completes it so that the link drops it. The sequencer does not wait in
TX_WAIT for the strobe of a message it abandoned, but it offers no byte of
its next message before that strobe (section 7.6).

An end while a message is being taken drops the rest of it: its remaining
bytes are taken (in IDLE or RX, whenever the stream is ready) and dropped up
to ``lnk_rx_last_i``, with no DECIDE, so the event's END is the only one and
no message answers them. The same holds for a message whose first byte the
ARM dropped in IDLE: a message is parsed only if its first byte was.

7.5 END
-------

In END (one cycle) with code C:

* STATUS.CODE = C; IRQ DONE if C = 0, ERROR otherwise;
* C = 0: OK_COUNT + 1 and CONSEC = 0 for a session; PROV_COUNT + 1 for a
  provisioning (CONSEC unchanged);
* C != 0: FAIL_COUNT + 1; when C *counts* (section 9), CONSEC + 1 and the
  lockout rule of section 9.2;
* the session state is zeroized (section 10).

Every counter saturates, none wraps: OK_COUNT, FAIL_COUNT, LOCK_COUNT and
PROV_COUNT (32 bits) hold at 0xFFFF_FFFF, CONSEC at 255 (section 9.2); the
received-length count holds at 127 (any length above 57 is malformed
anyway); LOCK_LEFT counts down and stops at 0; the wait counter of
section 7.1 never passes the timeout value, at which its state ends; the
byte count of section 7.6 ends each message at its last byte (at most 256).

7.6 Link TX stream: whole messages only
---------------------------------------

The link's client stream (link specification, section 4) has no abort: a
message ends only with the transfer that carries ``cli_tx_last_i``, and the
bytes taken before it wait in the link's TX buffer for it. The one outcome
the contract gives for a message that must not go out is LENGTH: a message
longer than MAX_PAYLOAD is taken to its last byte and dropped, never sent,
and its strobe comes in the cycle after its last transfer (link
specification, sections 4 and 4.1). MAX_PAYLOAD is at most 255 (link
specification, section 2), so no link sends a message of 256 bytes.

A message is *open* from the transfer of its first byte to the transfer of
its last byte. The sequencer *cuts* a message when it leaves TX for END (an
event of section 7.4: ``alarm_i``, ``selftest_fail_i``, CTRL.ABORT or
CTRL.CLEAR, MSG_TIMEOUT) while the message is still open after that
cycle's transfer. Then:

* From the cycle after the cut, ``lnk_tx_valid_o`` stays high in every cycle
  until the message's last transfer, whatever the sequencer does meanwhile,
  and the message is completed to exactly 256 bytes: 0x00 bytes, with
  ``lnk_tx_last_o`` on the 256th. The link takes and drops it (status
  LENGTH): no byte of it, the bytes taken before the cut included, reaches
  the line, and the peer sees no message (its own timeout ends its
  session). The filler carries nothing of the message: the TX register is
  zeroized at the END of the cut.
* Hold rule: a byte offered and not taken in the cycle of the cut stays
  offered, unchanged and with its last flag, until taken, and the filler
  follows it; when that byte is the message's last byte the message ends
  with it, whole as built (and the link sends it). A ``puf_link`` with
  ROUTE = 1 takes a byte in every cycle of a message (its
  ``cli_tx_ready_o`` is low only from a last transfer to its strobe, link
  specification, section 4.1), so the byte of the cut cycle is taken in it;
  the held byte arises only with a link whose ROUTE was changed in the
  middle of a message.
* A cut takes at most 255 cycles with the link taking a byte per cycle. It
  runs beside the sequencer, which goes through END and IDLE and may start
  the next exchange; STATUS.BUSY and STATE do not show it. Only ``rst_ni``
  stops it.

An end with no byte of the message taken (a timeout or an event in TX
while the link still holds a message, or before the link took the first
byte) withdraws the offer: the link holds nothing of it. A message whose
last byte was taken is whole: when the sequencer leaves TX_WAIT before its
strobe the link still sends it and strobes it later.

One message at a time (link specification, section 4: a client waits for
the strobe before its next message): after the last transfer of any
message, whole, cut or abandoned in TX_WAIT, ``lnk_tx_valid_o`` stays low
until that message's ``lnk_tx_done_i`` strobe. A TX step whose message has
to wait for it waits with its MSG_TIMEOUT running. The strobe seen in
TX_WAIT therefore always belongs to the message just sent; a strobe in any
other state only ends that wait.

Integration: ``puf_auth`` and its ``puf_link`` share ``rst_ni``. A reset of
the link alone loses its message in flight without a strobe (link
specification, section 12), and a reset of ``puf_auth`` alone would leave
an open message in the link; with one reset neither happens.

Port timing (``flow/auth/puf_auth.sdc``): the Wishbone ports and ``rst_ni``
leave 30 % of the period to the host bus in each direction; the ports to
other blocks of the project split the period: outputs reach their port by
40 % of it, inputs may arrive as late as 40 % (``id_h_i`` and
``provision_en_i`` too). Every input may change 30 ps after the edge, every
output holds for 10 ps. ``key_i`` is held for a period after every take:
the key generator changes its ``key_o`` only at an edge whose preceding
cycle has ``key_valid_o`` low or ``key_ack_i`` high (key generator
specification, section 14), and the sequencer takes at an edge whose
preceding cycle has ``key_valid_i`` high and ``key_ack_o`` low (section 8);
its hold is checked against the edge one period earlier. ``id_h_i`` is a
constant and ``provision_en_i`` a one-time bit that the integrator changes
only while no session runs; neither has a hold check. Reset the key
generator together with ``puf_auth``: its reset clears ``key_o`` at once.

8. Key
======

HEAD: K is taken from the key port when ``key_valid_i`` is high, the
sequencer is in IDLE, no key load is running, ``key_ack_o`` is low and
``alarm_i``, ``selftest_fail_i`` and the CTRL.CLEAR action are low: K
loads into the key register
at that edge, ``key_ack_o`` is high in the next cycle (the key generator
clears its port at that edge) and the midstate computation starts. A new key
replaces the old one.

ARM: KEY[0..7] writes go straight into the key register (KEY[i] = bytes
4i..4i+3 of K, byte 4i in bits 31:24), accepted only in KEY_WAIT. CTRL.KEY_DONE
in KEY_WAIT starts the midstate computation.

The key load takes two SHA-256 blocks (section 13); STATUS.KEY_LOADED is 1
once both midstates are valid and 0 after a zeroization of K. K and the
midstates are readable by no register.

9. Codes, lockout
=================

9.1 Codes
---------

====  ============  ======  =========================================================
code  name          counts  cause
====  ============  ======  =========================================================
0     OK            --      session (or provisioning) completed
1     MAC           yes     received tag differs from the computed MAC
2     FORMAT        yes     malformed message (type or length)
3     LINK          yes     a message's link status was not 0 (STATUS.LINK_CODE)
4     TIMEOUT_MSG   yes     MSG_TIMEOUT in RX or TX_WAIT
5     TIMEOUT_RNG   yes     RNG_TIMEOUT in RNG
6     TIMEOUT_KEY   yes     ARM: KEY_TIMEOUT in KEY_WAIT
7     NOKEY         no      HEAD: request with no K loaded
8     LOCKED        no      request during a lockout
9     ALARM         no      ``alarm_i`` high
10    SELFTEST      no      ``selftest_fail_i`` high
11    PROV_DENIED   yes     HEAD: PROVISION with ``provision_en_i`` low
12    REFUSED       yes     ARM: the head answered RESULT with a code not 0
13    ABORT         no      CTRL.ABORT or CTRL.CLEAR during a session
====  ============  ======  =========================================================

Codes 14 and 15 are not used.

9.2 Lockout
-----------

CONSEC counts consecutive counting failures (reset 0, cleared by a session
with code 0 and by reset only). At an END whose code counts, CONSEC becomes
n = CONSEC + 1 (saturating at 255); if n >= FAIL_LIMIT a lockout starts:

* LOCK_LEFT = LOCK_BASE x 2^min(n - FAIL_LIMIT, LOCK_SHIFT_MAX) ticks, one
  tick = 1,024 cycles (the tick prescaler restarts at the lockout's start);
* LOCK_COUNT + 1, IRQ cause LOCK;
* K, midstates and the session key port are zeroized.

With the reset values (FAIL_LIMIT 3, LOCK_BASE 256, LOCK_SHIFT_MAX 6) the
third consecutive failure locks for 256 ticks (262,144 cycles, 655 us at
400 MHz), the fourth for 512, ..., the ninth and every later one for 16,384
ticks (16,777,216 cycles, 42 ms). LOCK_LEFT counts down one per tick; the
lockout runs while LOCK_LEFT is not 0 (STATUS.LOCKED). A failure ending
during a lockout replaces LOCK_LEFT with its new length. During a lockout
every request is refused with LOCKED (not counting, so it neither extends
nor ends the lockout). Only the time or a reset ends a lockout; CTRL.CLEAR
does not. The HEAD needs a new key from the key generator after a lockout.

10. Session key port and zeroization
====================================

``puf_auth_skreg`` holds the only copy of SK. It loads at the edge closing
the MAC SK step (``sk_valid_o`` high from the next cycle) and clears
(``sk_valid_o`` low, ``sk_o`` = 0) at an edge with ``sk_valid_o & sk_ack_i``,
at a session's start (HEAD: DECIDE row 7; ARM: the START or PROVISION
action), at CLEAR, lockout
start, ``alarm_i`` or ``selftest_fail_i`` high, and reset. No register reads
SK; STATUS.SK_VALID shows ``sk_valid_o``. SK is loaded only in the MAC SK step,
which follows only a matching CMP (and, at the HEAD, a RESULT(0) sent with
status 0; at the ARM, a RESULT(0) received).

============================  ===  ====  ======  =======  ===  ======
zeroized at                   K    MID   NONCE   SESSION  SK   PROV_K
============================  ===  ====  ======  =======  ===  ======
reset                         yes  yes   yes     yes      yes  yes
CTRL.CLEAR                    yes  yes   yes     yes      yes  yes
lockout start                 yes  yes   yes     yes      yes  yes
``alarm_i`` or                yes  yes   yes     yes      yes  yes
``selftest_fail_i`` (every
cycle while high)
END of every session          ARM  ARM   yes     yes      no   no
read of PROV_K[7]             no   no    no      no       no   yes
============================  ===  ====  ======  =======  ===  ======

MID: both midstates; NONCE: R_A and R_H; SESSION: the received-tag
register, the inner digest, the TX and RX message registers and the SHA-256
core's state (its zeroize input). ID_H (public) is not zeroized. K, MID and
SK clear at the edge of the event (the CTRL.CLEAR action, the lockout's END,
each cycle of ``alarm_i`` or ``selftest_fail_i``); NONCE and SESSION clear
at the END edge that the event causes (section 7.4), or are already zero
outside a session. The ARM's PROV_K clears as section 15.1 says.

11. Host interface and register map
===================================

11.1 Wishbone
-------------

32-bit Wishbone B4 pipelined slave as the other blocks': a request is
accepted in a cycle with ``cyc & stb`` (``wb_stall_o`` is 0); each accepted
request gets exactly one ACK or ERR, registered, in the next cycle, in
order, at full rate. ``wb_dat_o`` is a flop: the read data of an ACKed read,
0 otherwise. An ERR has no effect. CTRL actions are registered: they act at
the edge closing the cycle after the write's acceptance.

11.2 Registers
--------------

==============  ===========  ======  ==========================================================
offset          name         access  fields (reset value 0 unless noted)
==============  ===========  ======  ==========================================================
0x000           ID           RO      0x4155_0100 ("AU", version 1.0)
0x004           PARAM        RO      [0] ROLE, [15:8] protocol version 1
0x010           CTRL         W       [0] START (ARM), [1] PROVISION (ARM), [2] KEY_DONE
                                     (ARM), [3] ABORT, [4] CLEAR; reads 0
0x014           STATUS       RO      [0] BUSY (not IDLE, or a START or
                                     PROVISION pending), [1] KEY_LOADED, [2] SK_VALID,
                                     [3] LOCKED, [4] ROLE, [7:5] 0, [11:8] CODE (of the
                                     last END), [15:12] REMOTE (ARM), [19:16] LINK_CODE (the
                                     last non-zero link status), [24:20] STATE
0x018           IRQ_STATUS   RW1C    [0] DONE, [1] ERROR, [2] ID_RX, [3] LOCK
0x01C           IRQ_ENABLE   RW      [3:0]
0x020           CONFIG       RW      [0] EN (HEAD: answer messages)
0x024           MSG_TIMEOUT  RW      [31:0] cycles, reset 0x0010_0000
0x028           RNG_TIMEOUT  RW      [31:0] cycles, reset 0x0000_1000
0x02C           KEY_TIMEOUT  RW      [31:0] cycles, reset 0x0100_0000
0x030           LOCK_CFG     RW      [7:0] FAIL_LIMIT reset 3, [11:8] LOCK_SHIFT_MAX reset 6,
                                     [31:16] LOCK_BASE reset 0x0100 (ticks)
0x034           LOCK_LEFT    RO      [31:0] ticks left
0x038           ID_H_LO      RO      ID_H[31:0] (HEAD: ``id_h_i``; ARM: last received)
0x03C           ID_H_HI      RO      ID_H[63:32]
0x040           OK_COUNT     RO      [31:0] sessions with code 0
0x044           FAIL_COUNT   RO      [31:0] sessions with a code not 0
0x048           CONSEC       RO      [7:0] consecutive counting failures
0x04C           LOCK_COUNT   RO      [31:0] lockouts started
0x050           PROV_COUNT   RO      [31:0] provisionings with code 0
0x080 + 4i      KEY[i]       W       ARM only, i = 0..7: K bytes 4i..4i+3; KEY_WAIT only
0x0A0 + 4i      PROV_K[i]    RO      ARM only, i = 0..7: K bytes 4i..4i+3 of the last good
                                     P2, 0 when zeroized; a read of PROV_K[7] zeroizes
                                     all eight (section 15.1)
==============  ===========  ======  ==========================================================

Bits outside the listed fields read 0 and are ignored on write.

11.3 Wishbone ERR cases
-----------------------

* unmapped address (holes; KEY and PROV_K in the HEAD role);
* a write with ``sel != 4'hF``; a write to a RO register; a read of KEY[i];
* CTRL with START or PROVISION while BUSY or in the HEAD role, or with both
  set; CTRL with KEY_DONE outside KEY_WAIT; a KEY[i] write outside
  KEY_WAIT;
* a write to CONFIG, MSG_TIMEOUT, RNG_TIMEOUT, KEY_TIMEOUT or LOCK_CFG while
  BUSY; a write of 0 to a timeout register, of 0 to FAIL_LIMIT or of 0 to
  LOCK_BASE.

12. Interrupt
=============

``irq_o`` is a flop: the OR of ``IRQ_STATUS & IRQ_ENABLE`` from the
next-state values. DONE: an END with code 0; ERROR: an END with another
code; ID_RX: ARM, M2 received (KEY_WAIT entered); LOCK: a lockout started. A
cause raised at the edge of a write-1-to-clear of the same bit stays set.

13. Performance and cycle budget
================================

The SHA-256 core takes 68 cycles from its start strobe to its done strobe,
with a new start allowed in the done cycle (key generator specification,
section 8). The HMAC engine starts each block in the done cycle of the one
before, so with a key-load or MAC-start strobe in cycle s (engine idle):

* key load: blocks start in s and s+68; both midstates are valid (and
  STATUS.KEY_LOADED is 1) from cycle s+137;
* MAC: blocks start in s and s+68; the done strobe and the MAC come in cycle
  s+136, the engine is idle again from s+137.

Both are at most 140 cycles, the figure a unit bench holds them to. The
sequencer's MAC step raises the start strobe in its first cycle and leaves
the step in the done cycle.

HEAD, last byte of M1 taken in cycle t to the first byte of M2 offered
(``lnk_tx_valid_o`` high), the rng stream offering data in every cycle and
the midstates valid:

================================  ===============
step                              cycles
================================  ===============
DECIDE                            t+1
RNG (four transfers)              t+2 .. t+5
MID                               t+6
MAC T_H (start .. done)           t+7 .. t+143
TX, first byte offered            t+144
================================  ===============

That is 144 cycles; a key load still running when M1 arrives adds at most
137 (281 in all). Budget: 400.

HEAD, last byte of M3 taken in cycle t: DECIDE t+1, MAC T_A' t+2 .. t+138,
CMP t+139, first byte of M4 offered t+140: 140 cycles. Budget: 300.

400 MHz on ASAP7 at the slow corner: the SHA-256 core meets it (key
generator specification, section 8); the compare is an XOR and a 256-input
OR into a flop; every counter is at most 32 bits.

14. Reset
=========

``rst_ni`` low resets every flop: IDLE, no K, midstates, nonces, tags or SK,
counters 0, configuration at its reset values, no lockout, IRQ causes 0.
CONFIG.EN is 0 after reset, so the HEAD answers nothing until its host
enables it.

15. Provisioning and what it assumes of the factory
===================================================

P2 carries K in the clear. The HEAD sends it only while ``provision_en_i``
is high. This is safe only if:

* the integrator ties ``provision_en_i`` to a one-time "unprovisioned" bit
  (a fuse or OTP bit) that the factory programs right after the arm's
  database has stored ID_H and K, and that no later operation can clear;
* a head with that bit still set never leaves the factory, and the factory
  link is a physically controlled connection with no eavesdropper or
  man in the middle;
* the factory arm (and its processor) is trusted: it reads K from PROV_K,
  stores it with ID_H and then reads PROV_K[7], which clears the copy.

After provisioning the head's ``provision_en_i`` is low and every P1 is
refused with PROV_DENIED (a counting failure).

15.1 When PROV_K is readable
----------------------------

ARM only. The arm's processor reads K after a PROVISION exchange to store it
in its database; PROV_K[0..7] holds it for that read and for nothing else:

* Load: at the edge closing the DECIDE of a P2 received whole in a PROVISION
  exchange (type 0x22 and 41 bytes, section 7.3), a DECIDE that no event of
  section 7.4 ends; the exchange then ends with code 0. Nothing else loads
  PROV_K: a RESULT, a malformed or late message, a timeout, an event or a
  START session leave it as it was.
* Read: from the cycle after the load, PROV_K[i] reads K bytes 4i..4i+3
  (byte 4i in bits 31:24). Reads of PROV_K[0] to PROV_K[6] change nothing
  and may come in any order and be repeated. A read of PROV_K[7] returns its
  word and zeroizes all eight at the edge that closes its acceptance cycle,
  so K is read whole once.
* Zeroized (all eight words 0, reads return 0) at the edge of: the read of
  PROV_K[7]; the CTRL.CLEAR action; a lockout's start (the END edge,
  section 9.2); every cycle with ``alarm_i`` or ``selftest_fail_i`` high;
  reset. A zeroization at the load edge wins over the load.
* HEAD: PROV_K and KEY are unmapped (a read or write gets ERR, section
  11.3). No register of the HEAD returns K, a midstate, SK or any part of
  them, in any state: the HEAD's K leaves the block only in a P2 on the
  link, while ``provision_en_i`` is high.

16. Units
=========

=================  =============================================================================
unit               interface (main signals)
=================  =============================================================================
puf_auth_pkg       constants (types, domains, codes, offsets, reset values), ``auth_state_e``,
                   ``auth_code_e``, the CSR-to-FSM and FSM-to-CSR packed structs
puf_auth_host_if   Wishbone slave: address decode, ERR rules of section 11.3, registered
                   ACK/ERR/data; to the CSR: write and read strobes with offset and data
puf_auth_csr       registers of section 11.2, IRQ; to the FSM: configuration, CTRL strobes;
                   from the FSM: status, END events, ID_H, PROV_K
puf_auth_fsm       the sequencer of section 7: RX parser (shift register), TX register and
                   the TX stream of section 7.6 (byte count, cut completion, strobe
                   owed), nonces, received tag, wait counter, compare; link, rng and
                   key-port handshakes; MAC requests to the HMAC engine; SK load strobe
puf_auth_keyreg    K: load from ``key_i`` (HEAD) or KEY word writes (ARM); zeroize
puf_auth_hmac      midstates and MACs over ``puf_sha256``: ``key_load``,
                   ``mac_start`` with domain and three fields, ``mac_done``, ``mac``;
                   ``ready``, ``mid_valid``; zeroize
puf_auth_lock      CONSEC, lockout length and LOCK_LEFT with the tick prescaler
puf_auth_skreg     the session key port of section 10
puf_auth           top level: ROLE check, instances
=================  =============================================================================

16.1 Unit contracts
-------------------

* ``puf_auth_hmac``: a key-load strobe (engine idle) drops ``mid_valid``
  and computes both midstates from ``keyreg_hmac_key_i``; a MAC-start strobe
  (engine idle, midstates valid) computes the MAC of domain | first | second
  | id; timing as in section 13. The key zeroize clears both midstates, the
  inner digest and the SHA-256 core and stops any block; the session zeroize
  clears the inner digest and the core and stops a MAC, but not a key load
  running beside a session (the core then holds only K-derived state, which
  the key zeroize covers). ``hmac_fsm_mac_o`` is the core's chaining value,
  valid from the done strobe until the next start or zeroize.
* ``puf_auth_keyreg``: zeroize wins over a take (``key_i`` whole) and over a
  word write (KEY[i] into bits 255-32i .. 224-32i); ``present`` is 1 after a
  take or a word write until the next zeroize.
* ``puf_auth_lock``: ``lock_start_o`` is combinational from the END cycle's
  code, so the lockout, its zeroization and the LOCK cause take effect at the
  END edge.
* ``puf_auth_skreg``: as section 10; a clear at the load edge wins.

16.2 Unit ports
---------------

Widths use the package constants (``AU_WORD_W`` 32, ``AU_KEY_W`` 256,
``AU_NONCE_W`` 128, ``AU_ID_W`` 64, ``AU_KEY_IDX_W`` 3, ``AU_TIMEOUT_W``
32, ``AU_CONSEC_W`` 8); the packed structs are those of ``puf_auth_pkg``.

``puf_auth_host_if``::

   input                               clk_i
   input                               rst_ni
   input                               wb_cyc_i
   input                               wb_stb_i
   input                               wb_we_i
   input  [ 11:0]                      wb_adr_i
   input  [AU_WORD_W-1:0]              wb_dat_i
   input  [ 3:0]                       wb_sel_i
   output [AU_WORD_W-1:0]              wb_dat_o
   output                              wb_ack_o
   output                              wb_err_o
   output                              wb_stall_o
   input                               csr_host_busy_i
   input                               csr_host_key_wait_i
   output auth_csr_req_t               host_csr_req_o
   input  [AU_WORD_W-1:0]              csr_host_rdata_i

``puf_auth_csr``::

   input                               clk_i
   input                               rst_ni
   input  auth_csr_req_t               host_csr_req_i
   output [ AU_WORD_W-1:0]             csr_host_rdata_o
   output                              csr_host_busy_o
   output                              csr_host_key_wait_o
   output auth_cfg_t                   csr_fsm_cfg_o
   input  auth_fsm_status_t            fsm_csr_status_i
   input  [ AU_ID_W-1:0]               fsm_csr_id_h_i
   input  [ AU_KEY_W-1:0]              fsm_csr_prov_key_i
   output                              csr_key_wr_o
   output [AU_KEY_IDX_W-1:0]           csr_key_index_o
   output [ AU_WORD_W-1:0]             csr_key_wdata_o
   output auth_lock_cfg_t              csr_lock_cfg_o
   input                               lock_csr_locked_i
   input                               lock_csr_start_i
   input  [ AU_WORD_W-1:0]             lock_csr_left_i
   input  [ AU_CONSEC_W-1:0]           lock_csr_consec_i
   input                               hmac_csr_mid_valid_i
   input                               sk_csr_valid_i
   output                              irq_o

``puf_auth_fsm``::

   input                               clk_i
   input                               rst_ni
   input  auth_cfg_t                   csr_fsm_cfg_i
   output auth_fsm_status_t            fsm_csr_status_o
   output [ AU_ID_W-1:0]               fsm_csr_id_h_o
   output [ AU_KEY_W-1:0]              fsm_csr_prov_key_o
   input                               lock_fsm_locked_i
   input                               lock_fsm_start_i
   output                              lnk_tx_valid_o
   input                               lnk_tx_ready_i
   output [ 7:0]                       lnk_tx_data_o
   output                              lnk_tx_last_o
   input                               lnk_tx_done_i
   input  [ 3:0]                       lnk_tx_status_i
   input                               lnk_rx_valid_i
   output                              lnk_rx_ready_o
   input  [ 7:0]                       lnk_rx_data_i
   input                               lnk_rx_last_i
   input                               key_valid_i
   output                              key_ack_o
   output                              fsm_key_take_o
   output                              fsm_key_zeroize_o
   input                               keyreg_fsm_present_i
   input  [ AU_KEY_W-1:0]              keyreg_fsm_key_i
   input                               rng_valid_i
   output                              rng_ready_o
   input  [ AU_WORD_W-1:0]             rng_data_i
   input                               alarm_i
   input                               selftest_fail_i
   input                               provision_en_i
   input  [ AU_ID_W-1:0]               id_h_i
   output                              fsm_hmac_key_load_o
   output                              fsm_hmac_mac_start_o
   output [ 7:0]                       fsm_hmac_domain_o
   output [AU_NONCE_W-1:0]             fsm_hmac_first_o
   output [AU_NONCE_W-1:0]             fsm_hmac_second_o
   output [ AU_ID_W-1:0]               fsm_hmac_id_o
   output                              fsm_hmac_session_zeroize_o
   input                               hmac_fsm_busy_i
   input                               hmac_fsm_mid_valid_i
   input                               hmac_fsm_done_i
   input  [ AU_KEY_W-1:0]              hmac_fsm_mac_i
   output                              fsm_sk_load_o
   output                              fsm_sk_clear_o

``puf_auth_keyreg``::

   input                               clk_i
   input                               rst_ni
   input                               fsm_key_take_i
   input  [ AU_KEY_W-1:0]              key_i
   input                               csr_key_wr_i
   input  [AU_KEY_IDX_W-1:0]           csr_key_index_i
   input  [ AU_WORD_W-1:0]             csr_key_wdata_i
   input                               fsm_key_zeroize_i
   output [ AU_KEY_W-1:0]              keyreg_hmac_key_o
   output                              keyreg_fsm_present_o

``puf_auth_hmac``::

   input                               clk_i
   input                               rst_ni
   input  [ AU_KEY_W-1:0]              keyreg_hmac_key_i
   input                               fsm_hmac_key_load_i
   input                               fsm_hmac_mac_start_i
   input  [ 7:0]                       fsm_hmac_domain_i
   input  [AU_NONCE_W-1:0]             fsm_hmac_first_i
   input  [AU_NONCE_W-1:0]             fsm_hmac_second_i
   input  [ AU_ID_W-1:0]               fsm_hmac_id_i
   input                               fsm_hmac_key_zeroize_i
   input                               fsm_hmac_session_zeroize_i
   output                              hmac_fsm_busy_o
   output                              hmac_fsm_mid_valid_o
   output                              hmac_fsm_done_o
   output [ AU_KEY_W-1:0]              hmac_fsm_mac_o

``puf_auth_lock``::

   input                               clk_i
   input                               rst_ni
   input                               fsm_lock_end_i
   input  auth_code_e                  fsm_lock_code_i
   input                               fsm_lock_prov_i
   input  auth_lock_cfg_t              csr_lock_cfg_i
   output                              lock_locked_o
   output                              lock_start_o
   output [ AU_WORD_W-1:0]             lock_left_o
   output [AU_CONSEC_W-1:0]            lock_consec_o

``puf_auth_skreg``::

   input                               clk_i
   input                               rst_ni
   input                               fsm_sk_load_i
   input  [AU_KEY_W-1:0]               hmac_sk_mac_i
   input                               fsm_sk_clear_i
   input                               sk_ack_i
   output                              sk_valid_o
   output [AU_KEY_W-1:0]               sk_o

Checkers (``rtl/auth/checkers``, bound by ``puf_auth_bind``) assert the
stream handshakes (valid and payload held until ready on the TX stream, one
strobe awaited per message, rng and RX ready only in their states), the
rules of section 7.6 (an open message offered in every cycle to its last
byte, every message's length one of its role's message lengths or 256, the
filler 0x00, no byte offered while a strobe is owed), that SK loads only
after a matching compare, that no register read returns K, the midstates or
SK (PROV_K of the ARM excepted), that PROV_K holds only what section 15.1
allows, and that CMP lasts one cycle. The benches also bind the SHA-256
core's own checker (``rtl/sha256/checkers/checkers.f``, section 1).

17. Weaknesses and what the integrator does
===========================================

Properties of the protocol itself, not of this implementation; the RTL
does not change them.

* **M4 asymmetry.** The HEAD loads SK after its RESULT(0) went out with link
  status 0; the ARM loads SK only when it receives that RESULT. When M4 is
  lost for the ARM (its RX timeout ran out first, CTRL.ABORT, an alarm) the
  HEAD holds SK and the ARM ends TIMEOUT_MSG or ABORT without it. The
  reverse also occurs: the ARM's link took M4 but the HEAD's link saw no ACK
  in all its attempts (status NO_ACK, link specification, section 8.4), so
  the ARM holds SK and the HEAD ends LINK without it. Neither end can tell
  from its own result that the other holds SK. M4 carries no MAC either, so
  any party on the link can forge or suppress the RESULT, which moves the
  ARM's outcome but gives no one SK (SK needs K). What the integrator
  does: SK is a *candidate* until confirmed. The HEAD's consumer keeps SK in
  the port (``sk_ack_i`` low) and uses it only after the first message from
  the ARM that verifies under SK (key confirmation by the application's
  first authenticated message, sent by the ARM), and acknowledges
  (``sk_ack_i``, which zeroizes the port) SK that no such message confirms
  within the application's own timeout. The ARM, when it ends without SK
  after sending M3, starts a new session: the next DECIDE row 7 at the
  HEAD clears the unconfirmed SK (section 10).
* **Lockout as a denial of service.** Every counting failure (section 9.1)
  is caused by what the HEAD receives, and a malformed message or an M3
  with a wrong T_A needs no key: any party that can send frames on the
  link can drive CONSEC to FAIL_LIMIT and keep the HEAD locked: a
  malformed message counts even during a lockout (DECIDE row 8) and
  replaces LOCK_LEFT with the new, longer length, up to LOCK_BASE x
  2^LOCK_SHIFT_MAX ticks, so one such message per lockout suffices. The lockout cannot be
  dropped: it bounds the rate of sessions that an attacker can use against
  the head. What the integrator does: keeps the link a physical connection
  inside the arm (the connector of the tool head), which an attacker must
  reach; chooses FAIL_LIMIT, LOCK_BASE and LOCK_SHIFT_MAX for the downtime
  the application tolerates (at the reset values at most 42 ms per
  renewal); reports, at the ARM, a run of REFUSED with REMOTE = LOCKED and,
  at the HEAD, the LOCK interrupt and LOCK_COUNT to the application as a
  tamper or wiring fault instead of retrying without end. A reset ends a
  lockout (section 9.2), so the application's recovery may reset the head
  once the fault is cleared.

