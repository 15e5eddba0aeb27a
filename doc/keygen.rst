==========================================
puf_keygen key generator specification
==========================================

.. contents::
   :depth: 2

1. Overview
===========

puf_keygen turns noisy PUF responses into a stable 256-bit key. It is a
code-offset fuzzy extractor ("Fuzzy Extractors: How to Generate Strong Keys
from Biometrics and Other Noisy Data", Dodis, Reyzin and Smith, EUROCRYPT
2004) over a concatenated code: an outer binary BCH code (n = 255, k =
191, t = 8) and an inner repetition code of odd length REP_LEN. The host keeps
the helper data in non-volatile memory; the key leaves the block only on the
key port.

* **Enrollment** (ENROLL): 191 random bits from the rng stream are BCH-encoded
  to c; W response bits w arrive from the response stream; the helper data is
  w XOR Rep(c), a header word and a 64-bit check value derived from w; the key
  is derived from w and the host's KEY_ID.
* **Reconstruction** (RECONSTRUCT): the host writes the helper data back; a
  fresh response w' arrives; y = w' XOR helper is majority-decoded per
  repetition group to c', BCH-decoded to c; w = helper XOR Rep(c) is re-formed
  word by word while it is hashed; the check value must match; the key for
  KEY_ID is released. Any KEY_ID may be used, so one enrollment gives many keys.

::

   Wishbone B4 slave        irq_o     rng stream   response stream   alarm_i
          |                   ^            |        (sojourn_puf)       |
   +------v---------+   +-----+------+     |             |              |
   | puf_kg_host_if +-->| puf_kg_csr |     |             |              |
   +--+-------------+   +-----+------+     |             |              |
      |                       | start, abort, status     |              |
      |               +-------v--------------------------v--------------v--+
      |               |                     puf_kg_fsm                     |
      |               +--+-------------+-----------+-----------+--------+--+
      |   host port      | buffer      | rep ops   | enc start | dec    | kdf start
      |                  v             v           v           v start  v
      |   +-------------------+   +------------+  +---------------+  +------------+
      +-->| puf_kg_helper_buf |<->| puf_kg_rep |<-| puf_kg_bch_enc|  | puf_kg_kdf |
          | (puf_ram_1r1w)    |   | codeword   |  +---------------+  +--+------+--+
          +-------------------+   | register   |  +---------------+     |      |
                                  | cw, 256 b  |<>| puf_kg_bch_dec|     | words|
                                  +--+---------+  | syn, bm, chien|     v      |
                                     | w words    +---------------+  +--------+-----+
                                     +------------------------------>| puf_sha256    |
                                                  (to the framer)    +------+--------+
                                                                            | digest
                               key_valid_o, key_o <-- puf_kg_keyreg <-------+

One clock (``clk_i``), one active-low asynchronous reset (``rst_ni``), no clock
crossing: the response stream, the rng stream and ``alarm_i`` come from flops
of blocks on the same clock.

2. Parameters and derived constants
===================================

=========  =======  =====================================================
parameter  default  legal values (anything else stops elaboration)
=========  =======  =====================================================
REP_LEN    5        odd, 1 .. 15
=========  =======  =====================================================

Derived constants (``puf_keygen_pkg`` functions of REP_LEN):

==============  ===================  =========  =========================================
name            formula              at 5       meaning
==============  ===================  =========  =========================================
W_BITS          255 x REP_LEN        1,275      response bits used
RESP_WORDS      8 x REP_LEN          40         response words taken (256 x REP_LEN bits)
HELPER_WORDS    RESP_WORDS + 3       43         helper buffer words (header, helper, check)
MID_BLOCKS      (REP_LEN - 1) / 2    2          whole 512-bit blocks of w hashed into the midstate
SHA_BLOCKS      MID_BLOCKS + 1       3          blocks of each padded message (section 4.5)
MSG_BITS        32 x (RESP_WORDS+1)  1,312      length of M_C and of M_K before padding
==============  ===================  =========  =========================================

Fixed constants: t = 8 (``KG_T``), n = 255, k = 191, 64 parity bits, the
syndrome, Chien and encoder unit each handle 8 bits per cycle
(``KG_PAR = 8``), KEY_ID is 24 bits, helper buffer addresses are 7 bits
(HELPER_WORDS is at most 123).

3. Ports of ``puf_keygen``
==========================

=============  =====  ======  ==============================================================
port           dir    width   meaning
=============  =====  ======  ==============================================================
clk_i          in     1       the single clock (400 MHz target)
rst_ni         in     1       active-low reset, asynchronous assert, synchronous deassert
wb_cyc_i       in     1       Wishbone B4 pipelined slave (section 12)
wb_stb_i       in     1
wb_we_i        in     1
wb_adr_i       in     12      byte address; bits [1:0] ignored
wb_dat_i       in     32
wb_sel_i       in     4
wb_dat_o       out    32      from a flop
wb_ack_o       out    1       from a flop
wb_err_o       out    1       from a flop
wb_stall_o     out    1       combinational (section 12.1)
irq_o          out    1       from a flop (section 13)
resp_valid_i   in     1       response stream: committed words in order, bit 0 first
resp_ready_o   out    1       high in every cycle of the response phase (section 10)
resp_data_i    in     32
resp_last_i    in     1       last word of a committed group; the command's last word must
                              carry it (section 10.4, error FRAMING)
rng_valid_i    in     1       rng stream: 32 random bits per transfer
rng_ready_o    out    1       high in every cycle of the rng phase
rng_data_i     in     32
alarm_i        in     1       health alarm, a level from a flop of the health monitor
key_valid_o    out    1       from a flop: key_o holds a released key
key_o          out    256     from a flop; changes only at an edge at which no consumer
                               may take it; 0 while key_valid_o is low but for the one
                               cycle after a KEY_CLEAR or a start drops it (section 14)
key_ack_i      in     1       consumer acknowledge: with key_valid_o, clears the key
=============  =====  ======  ==============================================================

A transfer on a stream is a cycle with valid and ready both high.

4. The algorithm
================

4.1 Conventions
---------------

* Bit vectors are written with bit 0 first where they stand for sequences.
  Words on both streams and in the helper data carry sequence bit 32j+p in bit
  p of word j (LSB first), as the controller packs its responses.
* GF(2^8) elements are 8-bit vectors in the polynomial basis: bit i is the
  coefficient of alpha^i, where alpha is a root of the field polynomial
  p(x) = x^8+x^4+x^3+x^2+1 (0x11D). alpha = 0x02 is primitive, alpha^255 = 1,
  alpha^-1 = alpha^254 = 0x8E.
* A binary polynomial a(x) is held with bit i = coefficient of x^i.

4.2 Outer code
--------------

Binary narrow-sense BCH code, n = 255, k = 191, designed distance 17 (t = 8),
over GF(2^8) as above. Its generator polynomial is the product of the eight
distinct minimal polynomials of alpha^1 .. alpha^16 (those of alpha^1,
alpha^3, .., alpha^15; each of degree 8):

=======  ========  =======  ========  =======  ========  ========  ========
m1       m3        m5       m7        m9       m11       m13       m15
=======  ========  =======  ========  =======  ========  ========  ========
0x11D    0x177     0x1F3    0x169     0x1BD    0x1E7     0x12B     0x1D7
=======  ========  =======  ========  =======  ========  ========  ========

::

  g(x) = 0x1_6CE7_07E2_6B6F_9977      (degree 64; bit i = coefficient of x^i)

The constant was computed once with the galois package (minimal polynomials
of alpha^j, j = 1 .. 16, the distinct ones multiplied) and agrees with that
package's BCH(255, 191) generator. ``puf_keygen_pkg`` holds the low 64
coefficients as ``KG_BCH_G`` (x^64 implied).

**Codeword layout.** c(x) = sum of c_i x^i, i = 0 .. 254. Systematic encoding:
c(x) = x^64 m(x) + (x^64 m(x) mod g(x)). The message bits sit at c_64 ..
c_254 (c_(64+b) = m_b, b = 0 .. 190), the parity at c_0 .. c_63.

**Extended codeword.** The datapath holds 256 bits c_0 .. c_255 with c_255 = 0
(the message's bit 191, always 0). 256 groups of REP_LEN bits then fill exactly
RESP_WORDS = 8 x REP_LEN words; group 255 is a dummy (its response bits are
dropped, its helper bits are 0).

**Message bits.** Enrollment takes six rng words: m_b = bit b%32 of rng word
b/32 for b = 0 .. 190; bit 31 of the sixth word (stream bit 191) is dropped.

Example: m_0 = 1 and every other message bit 0 gives c(x) = g(x): parity
c_0 .. c_63 = 0x6CE7_07E2_6B6F_9977, c_64 = 1. m_190 = 1 alone gives parity
0xB673_83F1_35B7_CCBB.

4.3 Inner code
--------------

Rep(c) repeats every codeword bit REP_LEN times: bit b of Rep(c) is
c_(b / REP_LEN) (integer division), b = 0 .. 256 x REP_LEN - 1. Decoding group
g (bits g x REP_LEN .. g x REP_LEN + REP_LEN - 1 of y) gives c'_g = 1 when more
than REP_LEN/2 of its bits are 1. The group's *disagreements* are min(ones,
REP_LEN - ones): the bits the majority overruled. Group 255 is not decoded
(c'_255 = 0) and not counted.

4.4 Helper data
---------------

HELPER_WORDS words in the helper buffer, word index i at host offset 0x400 +
4i:

==============================  ==================================================================
word                            contents
==============================  ==================================================================
0                               header (``kg_header_t``): [31:16] magic 0x4B47 ("KG"),
                                [15:8] format version 1, [7:0] REP_LEN; 0x4B47_0105 at the default
1 .. RESP_WORDS                 helper bits: word 1+j bit p = h_(32j+p), h_b = w_b XOR Rep(c)_b
RESP_WORDS+1                    check value bits 63:32 (SHA-256 digest word H0 of the check message)
RESP_WORDS+2                    check value bits 31:0 (digest word H1)
==============================  ==================================================================

w_b is response bit b (bit b%32 of response word b/32) for b < W_BITS and 0
for W_BITS <= b < 256 x REP_LEN, so the top REP_LEN bits of helper word
RESP_WORDS are 0. The whole header word is compared at reconstruction.

4.5 Hash messages
-----------------

SHA-256 as in FIPS 180-4 ("Secure Hash Standard"), Sections 5.1.1 (padding),
5.3.3 (initial value), 6.2 (computation). w is hashed as 4 x RESP_WORDS bytes:
byte 4j+k is bits 8k .. 8k+7 of w word j (w_(32j+8k) is the byte's least
significant bit), so the SHA-256 message word of a w word is that word byte
swapped.

================  ======================================================================
message           bytes
================  ======================================================================
check, M_C        the w bytes, then 0x01, 0x01 (format version), REP_LEN, 0x00
key, M_K          the w bytes, then 0x02, KEY_ID[23:16], KEY_ID[15:8], KEY_ID[7:0]
================  ======================================================================

The four bytes after w are the *suffix*; its first byte is the message's
domain byte (0x01 check, 0x02 key). Both messages are MSG_BITS = 32 x
(RESP_WORDS + 1) bits long and padded per FIPS 180-4: a 1 bit (byte 0x80),
zero bytes, the 64-bit big-endian bit length; SHA_BLOCKS blocks each. As 32-bit
message words (big-endian) of the padded message, q = 0 .. 16 x SHA_BLOCKS - 1:

======================================  ==============================================
word q                                  value
======================================  ==============================================
0 .. RESP_WORDS-1                       byte swap of w word q
RESP_WORDS                              the suffix: 0x0101_0500 (M_C at the default),
                                        {0x02, KEY_ID} (M_K)
RESP_WORDS+1                            0x8000_0000
RESP_WORDS+2 .. 16 SHA_BLOCKS - 2       0
16 SHA_BLOCKS - 1                       MSG_BITS (0x0000_0520 at the default)
======================================  ==============================================

RESP_WORDS = 8 x REP_LEN = 16 x MID_BLOCKS + 8, so:

::

   block:     0 .. MID_BLOCKS-1                 MID_BLOCKS (final block, words 0 .. 15)
            +-------------------------------+  +-------+------+------+--------+------+
   M_C      | w words 0 .. 16 MID_BLOCKS-1  |  | last 8| 0101 | 8000 | 5 x 0  | len  |
            | (identical in M_C and M_K)    |  | w wds | RL00 | 0000 |        |      |
   M_K      |                               |  | last 8| 02 + | 8000 | 5 x 0  | len  |
            +-------------------------------+  | w wds | KEYID| 0000 |        |      |
                 compressed once:                +-------+------+------+--------+------+
                 midstate V                        compressed from V, once per message

* The whole blocks 0 .. MID_BLOCKS-1 hold w words only and are the same in
  both messages. They are compressed once, from the initial value; the
  chaining value after them is the *midstate* V (V = IV at REP_LEN 1, where
  MID_BLOCKS = 0).
* The final block holds the last 8 w words (w words 16 x MID_BLOCKS ..
  RESP_WORDS-1), the suffix word, 0x8000_0000, five zero words and the
  length (word 14, the length's high half, is 0; word 15 is MSG_BITS). It is
  the only block in which the messages differ.
* Order: the whole blocks; the final block of M_C from V; the check value is
  compared (reconstruction) or stored (enrollment); only then the final block
  of M_K from the same V. V is kept in a register (section 9) from its
  computation to the end of the command and is zeroized with the other
  secrets (section 15).

check value = the first 64 bits of SHA-256(M_C) (digest words H0, H1);
key = SHA-256(M_K), all 256 bits: ``key_o[255:224]`` = H0 .. ``key_o[31:0]``
= H7, so ``key_o[255:248]`` is the digest's first byte. Both are the plain
SHA-256 digests of the messages above; V is only how they are computed.

**Why the layout is sound.**

* The two messages differ only in their final block, and each carries its own
  domain byte there, so M_C and M_K are distinct messages for every KEY_ID;
  the format version and REP_LEN in M_C's suffix bind the check value to the
  helper format as before.
* V is a function of the secret w (its first 16 x MID_BLOCKS words). The final
  compression f(V, block) with a secret chaining input acts as a pseudorandom
  function keyed by V: the assumption under which NMAC and HMAC are proved
  ("Keying Hash Functions for Message Authentication", Bellare, Canetti and
  Krawczyk, CRYPTO 1996). The check value is 64 bits of f(V, B_C) and the key is
  f(V, B_K) with B_C != B_K, so the stored check value says nothing useful about
  the key; it only lets a party that already holds a candidate w test it, as it
  did before.
* The final block itself also holds 256 secret bits (the last 8 w words). At
  REP_LEN 1, V is the public IV and the whole of w is in that block: then each
  value is SHA-256 of w with its own domain byte in a single block, as in the
  previous layout (which put the domain byte first).
* SHA-256's length extension needs the full 256-bit chaining value after a
  message; the helper data shows 64 bits of one digest, and M_K is not an
  extension of M_C (they differ before the padding). An attacker who does not
  know w gains nothing from it; one who knows w needs nothing more.
* The strength argument of section 4.6 (a key carries at most 191 bits of
  entropy given the helper data) is unchanged: the same bits of w enter the
  same two digests.

**What it costs and saves.** SHA-256 blocks per command, enrollment or
reconstruction:

==========================  =========  =========  ==========  ==============
blocks                      REP_LEN 1  REP_LEN 5  REP_LEN 15  formula
==========================  =========  =========  ==========  ==============
before (prefix, then w)     2          6          16          REP_LEN + 1
now (w, then suffix)        2          4          9           MID_BLOCKS + 2
==========================  =========  =========  ==========  ==============

It costs the 256-bit midstate register in the framer, and the key message's
pass over w steps through the whole-block words at one per cycle without
hashing them (16 x MID_BLOCKS cycles, section 9), since w is re-formed from
the helper buffer and c and not stored. From the last response word to
``key_valid_o`` (section 16): reconstruction 227 + 84 x MID_BLOCKS cycles,
enrollment 142 + 84 x MID_BLOCKS:

=====================  =========  =========  ==========  =========
cycles                 REP_LEN 1  REP_LEN 5  REP_LEN 15  target
=====================  =========  =========  ==========  =========
reconstruction before  227        499        1,179
reconstruction now     227        395        815         1,000
enrollment before      142        414        1,094
enrollment now         142        310        730         1,000
=====================  =========  =========  ==========  =========

4.6 Enrollment and reconstruction
---------------------------------

Enrollment:

1. m from six rng words; c = BCH encode of m (c_255 = 0).
2. w from RESP_WORDS response words (bits at and above W_BITS set to 0); the
   last of them must carry ``resp_last_i``, else FRAMING.
3. helper = w XOR Rep(c); check = SHA-256(M_C)[0:64]; key = SHA-256(M_K), the
   two digests computed from one midstate (section 4.5).
4. The buffer ends with header, helper words and check value; the key goes to
   the key port.

Reconstruction:

1. The header word must equal 0x4B47_01xx with xx = REP_LEN, else HEADER.
2. y = w' XOR helper (w' from RESP_WORDS response words, the last carrying
   ``resp_last_i``, else FRAMING); c' = majority per group (c'_255 = 0); INNER
   = sum of the groups' disagreements.
3. BCH decode of c' (section 7): failure gives DECODE; else c, and OUTER = the
   number of bits corrected.
4. w = helper XOR Rep(c), bits at and above W_BITS forced to 0.
5. SHA-256(M_C)[0:64] must equal the check words, else CHECK.
6. key = SHA-256(M_K) for the current KEY_ID, computed only after the check
   value matched.

The key can be no stronger than the response: given the helper data, w is
fixed by the 191 random bits of c, so a key carries at most 191 bits of
entropy, and at least the min-entropy of w less W_BITS - 191 bits.

4.7 Worked examples
-------------------

**Repetition at REP_LEN = 3** (first two words). Rep(c) word 0: bits 0..2 =
c_0, 3..5 = c_1, .., 27..29 = c_9, 30..31 = c_10 (two of its three copies).
Word 1 begins with the third copy of c_10 (phase 2, section 5). Decoding: word
0 completes groups 0 .. 9 and keeps y bits 30, 31 as a residue; word 1
prepends them, completes groups 10 .. 20 (33 of 34 bits) and keeps one bit.

**Decode** of c = g(x) (m_0 = 1) with bit errors at positions 0, 100 and 254:
syndromes S_1 .. S_16 = 9E 5A 6D 94 84 E8 B4 1E 67 03 06 EA B2 6A 09 49
(hex). Berlekamp-Massey (section 7.2), per iteration i: delta, update, L:

======  =====  ======  ===  ===========================================
i       delta  update  L    Lambda_0 .. Lambda_3 after the iteration
======  =====  ======  ===  ===========================================
0       9E     yes     1    01 9E 00 00
1       89     yes     2    9E 5A 89 00
2       F6     yes     3    B2 B6 A4 A0
3       00     no      3    17 E8 C2 3D
4 .. 6  00     no      3    (scaled by gamma = F6 each time)
7       00     no      3    5D 19 36 72
======  =====  ======  ===  ===========================================

Lambda_4 .. Lambda_8 stay 0. The Chien search finds the roots at positions 0,
100 and 254 (3 = L): OUTER = 3.

**End to end**, REP_LEN = 1, KEY_ID = 0x00A5C3. Rng words: 3C88596C 5E8885DB
8116017E B4733AC5 0CF06D60 5E98C13F. Response words 0 .. 7: 3CA1BF79
75C0E284 305F0C13 BDED2256 B78DF5BD 1E02BBF8 34AF4EF7 78EB5FEA. Parity c_0 ..
c_63 = 0xA572_35BD_5FA4_6871. Helper buffer words 0 .. 10:

::

  4B470101 6305D708 D0B2D739 0CD7557F E365A78D 369BF4C3
  AA71813D 385F2397 26739ED5 95A04097 7076D60D

key = 12ab873885d566acf8693073ddb7313b541d541c4c4c04ed90625288c9f51855 (digest
bytes in order). Reconstruction with response bits 0 .. 7 flipped: INNER 0,
OUTER 8, the same key. The same helper data with KEY_ID = 0x000001 gives
0134a12e30755f7f1d42b123e41a0085e3688354222838636f973ccc4a84101b. Message
words 0 .. 3 of M_C: 79BFA13C 84E2C075 130C5F30 5622EDBD; word 8 is the
suffix 0x0101_0100, word 9 0x8000_0000, word 15 0x0000_0120 (one block, V =
IV).

**End to end**, REP_LEN = 5, the same rng words and KEY_ID; response word j
(j = 0 .. 39) is x_(j+1) of x_0 = 2, x_(i+1) = (1664525 x_i + 1013904223) mod
2^32 (the rng words are that sequence from x_0 = 1). Helper words 0 .. 3:
4B470105 C351BF66 7A40E283 4C5F0BED; words 39 .. 42: 26FBAEE8 0460FE75
C355C98A 6319A305. Midstate V after the two whole blocks (H0 .. H7): 0D135B98
DC3962C7 5D2186BE EC012E3F 49C6A6B0 9FE21F82 A693D4B2 4B421F91. Digest of M_C
c355c98a6319a3055f66769122ec876abdbac80f36082bdbb881628a04e0aa49; key =
e1991dbe3a70f2b7837fb6a2c4662b45d9daa27080be76d636ddcfabec33f825.
Reconstruction with response bits 0 .. 7, 100, 1000 and 1274 flipped: group 0
(all five bits flipped) and group 1 (three of five) decode wrongly and are
corrected by the BCH code, bits 100, 1000 and 1274 are outvoted and bits 5 ..
7 count two disagreements: INNER 5, OUTER 2, the same key. KEY_ID = 0x000001
gives b9f5d3585ca2ebceb1343d84678a25171555a376fe92ea3fe326490c29314528.

5. Repetition stage and codeword register (``puf_kg_rep``)
==========================================================

The stage holds the 256-bit codeword register ``cw`` (c_0 .. c_255, c_0 in
bit 0) and converts between it and the 32-bit word streams, several groups per
cycle. ``cw`` only ever rotates right (``cw_new[i] = cw[i+s mod 256]``) or
shifts new bits in at the top; every pass moves it by 256 positions in all, so
it is back in place after each pass.

5.1 Operations
--------------

At most one of these acts at an edge (zeroize overrides all; ``start`` may
coincide with a message or parity load):

================  ==================================================================
operation         effect at the edge
================  ==================================================================
zeroize           cw, phase, residue, word count and INNER to 0
msg load j        cw[64+32j +: 32] = rng word j (j = 0 .. 5); every load then sets
                  cw[255] = 0 (c_255)
parity load       cw[63:0] = parity from the encoder
start             phase = 0, residue = 0, word count = 0; INNER = 0 when op is DECODE
step              one word of the current op (below); word count + 1
rotate (decoder)  cw = {cw[7:0] ^ flip[7:0], cw[255:8]}: rotate right by 8 with the
                  bottom byte XORed with the decoder's flip mask
================  ==================================================================

A pass is a start and then exactly RESP_WORDS steps.

5.2 Word from the codeword (ops HELPER and REFORM)
--------------------------------------------------

phase = number of copies of c_0 (the bit in cw[0]) that earlier words of this
pass already used, 0 .. REP_LEN-1. For the current word:

* Rep word bit p = cw[(phase + p) / REP_LEN], p = 0 .. 31 (indices up to
  cw[31] at REP_LEN 1).
* HELPER: out = resp word XOR Rep word. REFORM: out = buffer word XOR Rep
  word. On the last word of the pass (word count RESP_WORDS-1) bits 31 ..
  32-REP_LEN of out are forced to 0. DECODE: out = 0.
* step: cw rotates right by s = (phase + 32) / REP_LEN; phase = (phase + 32)
  mod REP_LEN.

5.3 Decode (op DECODE)
----------------------

residue holds the first ``phase`` bits of the current group (bits that ended
the previous word). For the current word, y = resp word XOR buffer word and
v = {y, residue[phase-1:0]} (phase + 32 bits, residue in the low bits).

* G = (phase + 32) / REP_LEN groups are complete: group k is v[k REP_LEN +:
  REP_LEN], k < G (up to 7 at REP_LEN 5, 32 at REP_LEN 1, 3 at REP_LEN 15).
* step: cw = {maj_(G-1) .. maj_0, cw[255:G]} (shift right by G, the majority
  bits enter at the top, maj_0 lowest); residue = y[31 : 32-phase_new] with
  phase_new = (phase + 32) mod REP_LEN; INNER += sum of the G groups'
  disagreements.
* On the last word of the pass its last group is group 255: maj is forced to
  0 and its disagreements are not counted. After RESP_WORDS words c'_0 is in
  cw[0] and c'_255 = 0 in cw[255].

INNER (16 bits) is at most 255 x (REP_LEN-1)/2 (1,785 at REP_LEN 15), so it
never wraps.

6. BCH encoder (``puf_kg_bch_enc``)
===================================

LFSR division by g(x), 8 message bits per cycle, highest degree first. The
64-bit remainder r starts at 0; for each message bit b taken in the order
c_255 (= 0), c_254, .., c_64::

  f = b ^ r[63];   r = (r << 1) ^ (f ? KG_BCH_G : 0)      (64 bits)

Cycle k = 0 .. 23 of the run takes c_(255-8k) .. c_(248-8k), in that order,
from ``rep_enc_msg_i`` (cw[255:64]). Afterwards r = x^64 m(x) mod g(x) and
c_i = r[i] for i < 64.

Timing: start strobe in cycle s; the 24 steps at the edges closing cycles s+1
.. s+24; ``enc_rep_parity_valid_o`` (a flop) is high in cycle s+25 with the
parity, which the repetition stage loads at that edge.

7. BCH decoder (``puf_kg_bch_dec``)
===================================

Three sub-units run one after the other under the decoder's own sequencer, in
a fixed number of cycles whatever the number of errors.

7.1 Syndromes (``puf_kg_bch_syn``)
----------------------------------

S_j = c'(alpha^j), j = 1 .. 16. The unit computes the odd ones by Horner's
rule in z_j = alpha^-j, taking cw[7:0] (positions 8m .. 8m+7, position 8m+u in
bit u) at each of 32 steps m while the codeword rotates by 8::

  T_j = T_j * z_j^8  +  sum over u = 0..7 of  c'_(8m+u) * z_j^(7-u)

After 32 steps T_j = sum of c'_i z_j^(255-i) = sum of c'_i alpha^(ij) = S_j
(alpha^255 = 1; c'_255 = 0 adds nothing). Even syndromes are squares: S_2j =
S_j^2 (binary received word). All constant multipliers; outputs S_1 .. S_16.

7.2 Inversionless Berlekamp-Massey (``puf_kg_bch_bm``)
------------------------------------------------------

The binary form of the inversionless algorithm ("High-Speed Architectures for
Reed-Solomon Decoders", Sarwate and Shanbhag, IEEE Transactions on VLSI
Systems, 2001): the odd-step discrepancies of a binary syndrome sequence are
zero, so t = 8 iterations suffice and only S_1 .. S_15 are used. Registers:
Lambda_0 .. Lambda_8 and B_0 .. B_8 (GF(2^8)), L (4 bits), gamma. S_k = 0 for
k <= 0.

::

  Lambda(x) = 1,  B(x) = x,  L = 0,  gamma = 1
  for i = 0 .. 7:
      delta = sum over j = 0..8 of  Lambda_j * S_(2i+1-j)
      Lambda_new(x) = gamma * Lambda(x) + delta * B(x)
      if delta != 0 and L <= i:
          B(x) = x^2 * Lambda(x);  L = 2i + 1 - L;  gamma = delta
      else:
          B(x) = x^2 * B(x)
      Lambda(x) = Lambda_new(x)

Products of degree 9 and 10 are dropped (B and Lambda keep 9 coefficients).
This changes nothing while L <= t (the degree of Lambda never exceeds L), and
L > t is a failure anyway. Lambda_0 is a product of nonzero factors, so
Lambda(0) != 0. Lambda is a nonzero multiple of the error locator; the scale
does not move its roots.

Timing: 2 cycles per iteration (delta into a register, then the update):
start strobe in cycle b, iterations in cycles b+1 .. b+16, ``bm_dec_done_o``
(a flop) high in cycle b+17; Lambda and L hold until the next start or
zeroize.

7.3 Chien search and correction (``puf_kg_bch_chien``)
------------------------------------------------------

An error at position p makes alpha^-p a root of Lambda. Positions are tested
8 per cycle in rising order while the codeword rotates by 8, and a bit is
flipped as it passes: registers q_k = Lambda_k alpha^(-8km), k = 1 .. 8, at
step m::

  e_u = Lambda_0 + sum over k = 1..8 of  q_k * alpha^(-ku)       u = 0 .. 7
  flip[u] = (e_u == 0) and (8m+u != 255);   q_k = q_k * alpha^(-8k)

``roots`` counts the flips (at most 8: Lambda has degree <= 8 and each
position 0 .. 254 is a distinct field element). Position 255 would repeat
position 0 (alpha^-255 = 1) and is never flipped.

7.4 Failure
-----------

The decode fails when L > t or roots != L. Otherwise roots = L = deg Lambda,
every root is simple, the corrected word is a codeword (for a binary BCH code
a locator with L <= t distinct roots that generates S_1 .. S_2t has error
values 1), and OUTER = L. For a received word within distance t of a codeword
the result is that codeword. Beyond t the result is a failure or, rarely, a
different codeword within distance t; the check value catches the latter.

7.5 Decoder timing
------------------

============  ============  ================================================
cycles        phase         activity
============  ============  ================================================
s             start         syndromes cleared at edge s
s+1 .. s+32   SYN           32 steps, rotate, flip = 0
s+33          BM start      BM loads S_1 .. S_15
s+34 .. s+49  BM            8 iterations of 2 cycles
s+50          Chien start   q_k = Lambda_k, roots = 0
s+51 .. s+82  CHIEN         32 steps, rotate, flip from the search
s+83          done          ``dec_fsm_done_o``, fail and OUTER valid
============  ============  ================================================

8. SHA-256 core (``puf_sha256``)
================================

The core is shared with the authentication sequencer (``puf_auth``, whose
HMAC engine runs it from its midstates): it stands in ``rtl/sha256/``
(``puf_sha256.sv``, its package ``puf_sha256_pkg`` with the word and digest
widths, the IV and the round constants, its file list ``puf_sha256.f`` and its
checker in ``rtl/sha256/checkers/``), and every block that instantiates it
lists those files. Its port names are those of its first user, the key
generator's units (kdf, fsm), in every block. It was ``puf_kg_sha256`` in
``rtl/keygen/``, with the same ports and behaviour.

One 512-bit block compression per run, one round per cycle, with a loadable
and readable chaining value; the core knows nothing of the key generator's
framing (a later HMAC engine can start it from its own inner and outer padded
key midstates). The 32-bit carry-propagate add is the slow element (1.1 ns
at the ASAP7 slow corner), so every register input goes through at most one
of them, after a carry-save (3:2) tree:

* ``pre`` = h + K_t + W_t is computed one round ahead: in round t the core
  forms pre_(t+1) = g + K_(t+1) + W_(t+1) (g is the next round's h); one 3:2
  level and one add.
* a_new = pre + Sigma1(e) + Ch(e,f,g) + Sigma0(a) + Maj(a,b,c): three 3:2
  levels and one add. e_new = d + pre + Sigma1(e) + Ch(e,f,g): two 3:2 levels
  and one add.
* The schedule runs two words ahead: W_k = sigma1(W_(k-2)) + W_(k-7) +
  sigma0(W_(k-15)) + W_(k-16), two 3:2 levels and one add, from a 16-word
  shift register; K_t is read from a register loaded a cycle earlier.

**Chaining value.** The core holds H0 .. H7 (the chaining value) and shows it
on ``sha_fsm_digest_o`` at all times (H0 in bits 255:224, H7 in bits 31:0):
after a block's done it is the chaining value after that block, which after a
message's last block is the digest. At a start strobe (core idle) the block
begins from one of three chaining values:

=====================  ====================  ===============================================
``kdf_sha_first_i``    ``kdf_sha_load_i``    a..h and H at the start edge
=====================  ====================  ===============================================
1                      0                     IV (FIPS 180-4 Section 5.3.3): a message's first
                                             block
0                      1                     ``kdf_sha_state_i`` (H0 in bits 255:224, the
                                             layout of ``sha_fsm_digest_o``): a stored midstate
0                      0                     H unchanged: the next block of the same message
1                      1                     not allowed (the checker asserts it); IV is taken
=====================  ====================  ===============================================

``kdf_sha_first_i``, ``kdf_sha_load_i`` and ``kdf_sha_state_i`` are sampled
only at a start. With ``kdf_sha_load_i`` held low the core behaves exactly as
before the load was added (a message from IV, block after block); both new
inputs have the port default 0, so an instance that leaves them unconnected
(a bench of the earlier interface) gets that behaviour. The chaining
value changes only at a start with first or load, at the final add of a block
(cycle c+67) and at zeroize (to 0); it holds otherwise, so a digest or midstate
may be read at any time until then.

Block timing, start strobe in cycle c (core idle), no stall:

=============  ================================================================
cycle          activity
=============  ================================================================
c              start: a..h and H per the table above
c+1 .. c+16    message words W_0 .. W_15 accepted, one per cycle
               (``sha_kdf_word_ready_o`` high); W_16 .. W_63 computed in c+17 .. c+64
c+2            pre_0 = h + K_0 + W_0
c+3 .. c+66    rounds 0 .. 63
c+67           H_i = H_i + working variable i
c+68           ``sha_kdf_done_o`` (a flop), chaining value valid; idle, a new start
               may be given in this cycle
=============  ================================================================

A cycle in c+1 .. c+16 with ready and no valid stalls the whole core.
Zeroize clears the working variables, schedule, pre, K register and H and
returns the core to idle.

9. KDF framer (``puf_kg_kdf``)
==============================

Frames one message (M_C or M_K, ``fsm_kdf_msg_i`` taken at the start) as in
section 4.5, drives the SHA-256 core, and holds the 256-bit midstate register
V. The w words come from the repetition stage's REFORM output (the helper
word from the buffer XOR the Rep word), one per ``kdf_fsm_wnext_o``.

**M_C** (``KG_MSG_CHECK``), start strobe in cycle f: SHA_BLOCKS blocks, the
first started in cycle f+1 from the IV, each later one in the cycle of the
previous block's done, continuing from the chaining value. At the done of
block MID_BLOCKS-1 (when MID_BLOCKS >= 1) the chaining value is V: the
midstate register loads it at that edge, the edge at which the final block
starts. ``kdf_fsm_done_o`` is high in the cycle of the last block's done, f + 1
+ 68 x SHA_BLOCKS (f + 205 at the default), with the digest of M_C valid.

**M_K** (``KG_MSG_KEY``), start strobe in cycle f, only after an M_C of the
same command: first a skip of 16 x MID_BLOCKS cycles, f+1 .. f + 16 x
MID_BLOCKS, with ``kdf_fsm_wnext_o`` high in each (the whole-block w words
pass without being hashed: their contribution is V). Then one block, the final
block of M_K, started in cycle f + 16 x MID_BLOCKS + 1 with
``kdf_sha_load_o`` high and ``kdf_sha_state_o`` = V (at REP_LEN 1 with
``kdf_sha_first_o`` instead: V = IV). ``kdf_fsm_done_o`` is high in cycle f +
16 x MID_BLOCKS + 69 (f + 101 at the default), with the key digest valid.

=======  ==========  ===============  ==================  ================
message  blocks      skip cycles      start to done       at REP_LEN 1/5/15
=======  ==========  ===============  ==================  ================
M_C      SHA_BLOCKS  0                1 + 68 SHA_BLOCKS   69 / 205 / 545
M_K      1           16 MID_BLOCKS    69 + 16 MID_BLOCKS  69 / 101 / 181
=======  ==========  ===============  ==================  ================

Word contract with the FSM: the word input is valid from cycle f+1 (the FSM
starts the buffer read of word 1 and the repetition pass in cycle f) and in
the cycle after each ``kdf_fsm_wnext_o``. ``kdf_fsm_wnext_o`` is high in the
cycle the core accepts message word q = 0 .. RESP_WORDS-1 (M_C; for M_K q =
16 x MID_BLOCKS .. RESP_WORDS-1) and in every skip cycle, so each message
takes every w word exactly once, RESP_WORDS in all, at most one per cycle (the
command FSM steps the repetition stage and reads the next buffer word at
that edge). The framer adds nothing of its own to the core's timing.

Zeroize returns the framer to idle and clears V.

10. Command flows (``puf_kg_fsm``)
==================================

10.1 Start and end
------------------

No path runs from the Wishbone inputs into the command FSM: every command
input it takes from the host comes from a flop. puf_kg_csr registers the
actions of a CTRL write accepted in cycle A (section 12.2):

* ``csr_fsm_enroll_o`` / ``csr_fsm_reconstruct_o`` (ENROLL or RECONSTRUCT,
  not both, written while not busy) and ``csr_fsm_abort_o`` (ABORT with
  neither start bit, written while busy) are flops, high for exactly cycle
  A+1, the *start cycle* of a command (or the abort's cycle).
* *Busy* is: the FSM runs a command, or a start request is registered and not
  yet taken (cycle A+1). STATUS.BUSY reads busy, and every rule that says
  "while BUSY" (the ERR cases of section 12.3, the idle-only registers, the
  helper window, ABORT) means busy, so the start cycle behaves as running.
* In the start cycle STATUS reads BUSY 1, CMD = the requested command, PHASE
  START (9) and ERR_CODE 0 (NONE). At the edge closing it (the *start edge*)
  the FSM leaves IDLE for the command's first phase (HEADER or RNG), records
  CMD, clears ERR_CODE; CORRECTIONS and the key port clear at the same edge.
  The first phase's first cycle is A+2.
* A command ends at the edge closing the cycle in which it completes or an
  error is raised. In that cycle ``fsm_csr_done_o`` or ``fsm_csr_error_o``
  (with the code) is a strobe; BUSY falls and ERR_CODE latches at that edge. A
  command never ends in its start cycle (section 10.4 for an alarm there).
* ``fsm_all_zeroize_o`` is a flop, high for the one cycle after every end;
  every datapath unit clears at the edge closing that cycle (section 15).
* ``resp_ready_o`` and ``rng_ready_o`` are decoded from the FSM state only;
  both are low in the start cycle.

10.2 Enrollment
---------------

=============  ====================================================================
phase          behaviour
=============  ====================================================================
START          the start cycle (section 10.1): one cycle, nothing of the command's
               own happens
RNG            first cycle: buffer word 0 written 0 (no valid header until the end).
               ``rng_ready_o`` high; transfer j loads message word j into the
               repetition stage; after six transfers: ENCODE
ENCODE         first cycle: encoder start; at the parity load edge: RESP, with a
               repetition stage start (op HELPER) at that edge (26 cycles)
RESP           ``resp_ready_o`` high; transfer j writes buffer word 1+j = the stage's
               output and steps it; the RESP_WORDS-th transfer must carry
               ``resp_last_i`` (else FRAMING, section 10.4; that word is not
               written); after RESP_WORDS transfers: HASH_CHECK
HASH_CHECK     first cycle: framer start (M_C), buffer read of word 1, repetition
               start (op REFORM); each ``kdf_fsm_wnext_o`` steps the stage and reads
               the next buffer word; at the framer's done: CHECK
               (2 + 68 x SHA_BLOCKS cycles)
CHECK          in the framer's done cycle buffer word RESP_WORDS+1 = H0, in the next
               (the one CHECK cycle) word RESP_WORDS+2 = H1; then HASH_KEY
HASH_KEY       as HASH_CHECK with M_K (70 + 16 x MID_BLOCKS cycles); in the framer's
               done cycle: key register loads the digest, buffer word 0 = header,
               the command completes (DONE)
=============  ====================================================================

10.3 Reconstruction
-------------------

=============  ====================================================================
phase          behaviour
=============  ====================================================================
START          the start cycle (section 10.1)
HEADER         first cycle: buffer read of word 0; second cycle: compare it with the
               header; mismatch: error HEADER; match: buffer read of word 1,
               repetition start (op DECODE), RESP (2 cycles)
RESP           ``resp_ready_o`` high; transfer j steps the stage (y = response word
               XOR buffer word j+1) and reads buffer word j+2; the RESP_WORDS-th
               transfer must carry ``resp_last_i`` (else FRAMING); after RESP_WORDS
               transfers: DECODE
DECODE         first cycle: decoder start; at done: CORRECTIONS load (INNER, OUTER or
               0xF); fail: error DECODE; else HASH_CHECK (84 cycles)
HASH_CHECK     as in enrollment
CHECK          in the framer's done cycle buffer read of word RESP_WORDS+1; next
               cycle compare with H0 and read word RESP_WORDS+2; next cycle compare
               with H1; a mismatch in either compare: error CHECK at the end of the
               second compare cycle; else HASH_KEY (2 cycles)
HASH_KEY       as in enrollment, without the header write (the buffer is unchanged);
               it starts only after both compares matched
=============  ====================================================================

Each phase begins in the cycle after the previous one ends unless the tables
say otherwise. The framer's done cycle is the last cycle of HASH_CHECK
or HASH_KEY (STATUS.PHASE shows that phase in it). Cycle counts in brackets
are without stalls and errors; RNG and RESP last as long as their streams
take.

10.4 Streams, timeouts, alarm, abort and framing
------------------------------------------------

* The command takes the next RESP_WORDS response words, whatever their group
  boundaries: the controller's response FIFO commits at most its depth per
  PUSH, so one key needs several groups, and words before the command's last
  may carry ``resp_last_i`` or not. The RESP_WORDS-th word must carry it: a
  transfer of that word with ``resp_last_i`` low ends the command with FRAMING
  at that edge (a stale or misaligned group would otherwise be enrolled and
  never reconstruct, or be decoded against the wrong helper bits). Bits at and
  above W_BITS of the last word are dropped. The host programs the controller
  to deliver 256 x REP_LEN bits with the last PUSH ending the command's words
  (for example eight words per PUSH, STAGE2 and PUSH in a loop) and keeps other
  words out of the stream while a command runs.
* FRAMING releases nothing: the word is not written to the buffer
  (enrollment), no decode runs (reconstruction), no check value, header or
  key follows. What the helper window then holds: section 11.
* Timeout: in the RNG and RESP phases a wait counter counts consecutive cycles
  with ready high and valid low; it clears at each transfer and at the phase's
  first cycle. When a waiting cycle would make it reach RNG_TIMEOUT (rng) or
  RESP_TIMEOUT (response), the command ends with RNG_TIMEOUT or RESP_TIMEOUT
  at the edge closing that cycle: a word arriving after limit-1 waiting cycles
  is taken, one more waiting cycle is an error. A limit of 0 disables the
  timeout. The limits are taken from the registers while the command runs
  (they cannot change while busy).
* Alarm: ``alarm_i`` high in any cycle while BUSY ends the command with
  HEALTH at the edge closing that cycle, from the first phase's first cycle
  on. ``alarm_i`` high in the start cycle is remembered: the command then ends
  with HEALTH at the edge closing its first phase's first cycle (as if the
  alarm were high there too), after that cycle's clear of buffer word 0 in
  enrollment and with nothing else done.
* Abort: CTRL.ABORT accepted while busy in cycle A raises ``csr_fsm_abort_o``
  in cycle A+1; the command ends with ABORTED at the edge closing A+1 if it is
  still running then. An ABORT accepted in the start cycle therefore ends the
  command in its first phase's first cycle. An ABORT accepted in the cycle in
  which the command ends by itself (done or error at the edge closing A) has no
  effect: the command keeps its end. An ABORT accepted in the cycle before the
  command would end (at the edge closing A+1) wins: ABORTED, no DONE, no key.
  A stream word that transfers in cycle A+1 is dropped. An ABORT while idle is
  ignored.
* Same cycle: ABORTED before HEALTH before the phase's own error (HEADER,
  DECODE, CHECK, RESP_TIMEOUT, RNG_TIMEOUT, FRAMING). An end with ABORTED or
  HEALTH replaces the phase's own actions at that edge, a completion included:
  no buffer write other than the clear of word 0 in the first RNG cycle, no
  CORRECTIONS load and no key load. An end with FRAMING drops the last word's
  buffer write. An end with DECODE still loads CORRECTIONS (OUTER 0xF).

10.5 STATUS.PHASE through a command
-----------------------------------

STATUS.PHASE (``kg_phase_e``) in each cycle, without stalls (RNG and RESP
stretch with their streams; every other count is fixed):

::

  enrollment:      START  RNG    ENCODE  RESP        HASH_CHECK        CHECK  HASH_KEY          IDLE
  cycles:          1      >= 6   26      >= RESP_W.  2 + 68 SHA_BLOCKS  1      70 + 16 MID_BLOCKS

  reconstruction:  START  HEADER  RESP        DECODE  HASH_CHECK        CHECK  HASH_KEY          IDLE
  cycles:          1      2       >= RESP_W.  84      2 + 68 SHA_BLOCKS  2      70 + 16 MID_BLOCKS

PHASE is IDLE (0) exactly when BUSY is 0. A command that ends with an error
shows IDLE from the cycle after the ending edge; the phase in which it ended
is the one shown in its last cycle (never START).

10.6 Reset in every phase
-------------------------

``rst_ni`` low resets every flop at once, whatever the phase: the command
stops with no DONE or ERROR strobe, no interrupt cause and ERR_CODE 0; BUSY 0,
PHASE IDLE, CMD 0 (enroll); a registered start or abort request is dropped (a
CTRL write accepted in the cycle before reset has no effect); no key
(``key_valid_o`` 0, ``key_o`` 0); CORRECTIONS 0; the repetition stage,
encoder, decoder, framer (V included) and SHA-256 core clear; KEY_ID 0 and the
timeouts at their reset values; IRQ_STATUS and IRQ_ENABLE 0; both stream
readies low. The helper RAM keeps its contents, so after a reset:

==========================  ================================================================
reset while                 helper buffer afterwards
==========================  ================================================================
idle, or a start cycle      unchanged
reconstruction, any phase   unchanged (a reconstruction never writes the buffer)
enrollment, any phase       word 0 = 0 once the edge closing RNG's first cycle has passed
                            (unchanged before); helper words 1 .. n for the n response
                            words written; word RESP_WORDS+1 = H0 once HASH_CHECK's done
                            edge has passed, word RESP_WORDS+2 = H1 once CHECK's edge has
                            passed; every other word unchanged
==========================  ================================================================

An enrollment's header is written only at its completing edge, so a reset
never leaves a valid header over incomplete helper data.

11. Errors
==========

=====  ==============  ====================================================================
code   name            cause
=====  ==============  ====================================================================
0      NONE
1      HEADER          reconstruction: helper word 0 is not 0x4B47_01xx with xx = REP_LEN
2      DECODE          BCH decode failure (L > t or roots != L): more than t outer errors
3      CHECK           check value of the re-formed w differs from helper words
                       RESP_WORDS+1 .. RESP_WORDS+2
4      RESP_TIMEOUT    section 10.4
5      RNG_TIMEOUT     section 10.4
6      HEALTH          ``alarm_i`` high while BUSY
7      ABORTED         CTRL.ABORT while BUSY
8      FRAMING         the command's RESP_WORDS-th response word arrived without
                       ``resp_last_i`` (section 10.4)
=====  ==============  ====================================================================

Every error ends the command with its code in STATUS.ERR_CODE and the ERROR
interrupt cause, releases no key (the key port was cleared at the start) and
zeroizes the datapath. Codes 9 .. 15 are never reported.

**Helper window after a failed enrollment.** The buffer is written in place
as the command runs, so what the host reads afterwards is a mix, and never a
usable helper record:

===============================  ===============================================================
word                             contents after an enrollment that ended with an error
===============================  ===============================================================
0                                0 (cleared in the first RNG cycle; the header is written only
                                 at completion), so a reconstruction from it ends with HEADER
1 .. n                           helper words w XOR Rep(c) of the n response words that the
                                 command took and wrote (n = RESP_WORDS-1 for FRAMING: the
                                 word without ``resp_last_i`` is not written; n = 0 for an
                                 end in RNG or ENCODE)
n+1 .. RESP_WORDS                what they held before the command
RESP_WORDS+1, RESP_WORDS+2       the previous check words, except after an end in CHECK or
                                 HASH_KEY: then H0 of the new check value in word RESP_WORDS+1,
                                 and H1 in word RESP_WORDS+2 after an end in HASH_KEY
===============================  ===============================================================

The words of the new command belong to a random c that is zeroized with the
command, so they reconstruct nothing; the previous record is destroyed (its
header is 0). A host that needs the previous record keeps its own copy until
an enrollment completes.

12. Host interface and register map
===================================

12.1 Wishbone
-------------

32-bit Wishbone B4 pipelined slave, as the controller's specification
(Section 11.1): a request is accepted in a cycle with ``cyc & stb & !stall``;
every accepted request gets exactly one ACK or ERR, registered, in the cycle
after acceptance, in order, at full rate. ``wb_stall_o`` is high only in the
first cycle of a read of HELPER[i], i < HELPER_WORDS, while idle (the
synchronous RAM presents the word in the next cycle). ``wb_dat_o`` is a flop:
the read data of an ACKed read, 0 otherwise. Writes must be full words
(``sel = 4'hF``); reads ignore ``sel``. Bits not listed as fields read 0 and
ignore writes.

12.2 Registers
--------------

=============  ==============  ======  ==========================================================
offset         name            access  fields (reset value 0 unless noted)
=============  ==============  ======  ==========================================================
0x000          ID              RO      0x4B47_0100 ("KG", version 1.0)
0x004          PARAM           RO      [7:0] REP_LEN, [15:8] HELPER_WORDS, [23:16] format version 1
0x010          CTRL            W       [0] ENROLL, [1] RECONSTRUCT, [2] ABORT, [3] KEY_CLEAR;
                                       reads 0
0x014          STATUS          RO      [0] BUSY (section 10.1: includes the start cycle),
                                       [1] KEY_VALID, [2] CMD (0 enroll, 1 reconstruct: the
                                       requested, running or last command), [7:4] ERR_CODE (of the
                                       last command; 0 while busy), [11:8] PHASE (``kg_phase_e``,
                                       0 while idle)
0x018          IRQ_STATUS      RW1C    [0] DONE, [1] ERROR (write 1 clears)
0x01C          IRQ_ENABLE      RW      [1:0]
0x020          KEY_ID          RW      [23:0]
0x024          RESP_TIMEOUT    RW      [31:0] cycles, reset 0x0010_0000; 0: no limit
0x028          RNG_TIMEOUT     RW      [31:0] cycles, reset 0x0010_0000; 0: no limit
0x02C          CORRECTIONS     RO      [15:0] INNER, [19:16] OUTER (0 .. 8, 0xF on DECODE);
                                       cleared at a command's start edge, loaded at the decode's
                                       end
0x400 + 4i     HELPER[i]       RW      i < HELPER_WORDS; idle only
=============  ==============  ======  ==========================================================

CTRL is not stored: each accepted CTRL write's actions are registered and
take effect at the edge closing the cycle after its acceptance (cycle A+1 for
a write accepted in cycle A), so no path runs from the Wishbone inputs into
the command FSM (a KEY_CLEAR or a start reaches ``key_valid_o``'s flop and
the key's load enable in cycle A, section 14):

* while not busy, ENROLL or RECONSTRUCT starts the command: BUSY from cycle
  A+1 (the start cycle), the FSM's start at the edge closing A+1 (section
  10.1); ABORT in the same write is ignored;
* while busy, ABORT aborts (section 10.4);
* KEY_CLEAR, at any time, drops ``key_valid_o`` at the edge closing A and
  clears ``key_o`` at the edge closing A+1; a command start does the same
  (``key_o`` clears at its start edge).

PHASE values (``kg_phase_e``): 0 IDLE, 1 HEADER, 2 RNG, 3 ENCODE, 4 RESP, 5
DECODE, 6 HASH_CHECK, 7 CHECK, 8 HASH_KEY, 9 START (the start cycle only).
Sequences per command: section 10.5.

12.3 Wishbone ERR cases
-----------------------

An ERR has no effect at all.

* unmapped address (holes, HELPER at or above HELPER_WORDS);
* a write with ``sel != 4'hF``; a write to ID, PARAM, STATUS or CORRECTIONS;
* while BUSY, the start cycle included (a CTRL write that starts a command
  makes the very next request see BUSY): any HELPER access (the buffer ports
  belong to the command), a write to KEY_ID, RESP_TIMEOUT or RNG_TIMEOUT, a
  CTRL write with ENROLL or RECONSTRUCT set;
* a CTRL write with both ENROLL and RECONSTRUCT set.

13. Interrupt
=============

``irq_o`` is a flop: the OR of ``IRQ_STATUS & IRQ_ENABLE`` computed from the
next-state values, so it rises in the cycle after the command's end, with the
status bit. DONE sets when a command completes, ERROR when it ends with an
error (ABORTED included). A cause raised at the edge of a write-1-to-clear of
the same bit stays set.

14. Key port
============

``puf_kg_keyreg`` holds the only copy of a released key. It loads the digest
of M_K at the completing edge of a command (``key_valid_o`` high from the next
cycle). A consumer takes ``key_o`` at an edge whose preceding cycle has
``key_valid_o`` high and its acknowledge low, so ``key_o`` changes only at an
edge whose preceding cycle has ``key_valid_o`` low or ``key_ack_i`` high:

* at an edge with ``key_valid_o & key_ack_i``, ``key_valid_o`` falls and
  ``key_o`` clears together (the consumer has the key);
* a KEY_CLEAR or a start (a CTRL write accepted in cycle A) drops
  ``key_valid_o`` at the edge closing A and clears ``key_o`` one edge later,
  at the edge closing A+1 (the registered KEY_CLEAR; for a start, its start
  edge). ``key_o`` keeps the old key in cycle A+1 with ``key_valid_o`` low;
* reset clears both at once: reset the key generator only together with its
  consumer (section 17).

A clear wins over a load at the same edge: a KEY_CLEAR accepted in the
completing cycle or in the cycle before it leaves the key unreleased
(``key_valid_o`` stays low, ``key_o`` 0). No register reads the key;
STATUS.KEY_VALID shows ``key_valid_o``.

15. Reset and zeroization
=========================

``rst_ni`` low resets every flop: idle, no key, configuration and status
cleared, timeouts at their reset values, registered CTRL requests dropped.
The helper RAM keeps its contents (public data); section 10.6 lists what it
holds after a reset in each phase.

The secrets are w and w' (present only as words on their way through the
repetition stage), c and c' (``cw``), the syndromes, Lambda, B and the other
decoder registers (they reveal the error pattern, that is w' XOR w), the
message schedule, working variables and chaining value (digest) of the
SHA-256 core, the framer's midstate V (a function of w), and the key.
``fsm_all_zeroize_o`` clears all of them except the key register in the cycle
after every end of a command (completion, error, abort); reset clears them
all; the key register clears as in section 14. Only the helper data and the
key port carry anything derived from w out of the block.

16. Performance
===============

* Response words are taken at one per cycle (``resp_ready_o`` stays high for
  the whole RESP phase); RESP_WORDS = 40 cycles at the default.
* Every phase takes a fixed number of cycles that depends on neither w nor the
  number of errors; only stream stalls move the schedule.
* 400 MHz on ASAP7 at the slow corner: every register input behind at most one
  32-bit add (the SHA-256 round, section 8); the Chien step (constant
  multipliers, an XOR tree, a zero test, the flip and the root count) in one
  cycle. The midstate load is a multiplexer in front of the start value of the
  working variables, off the round's add path.
* A command's CTRL write adds the start cycle (one cycle) before the first
  phase; it is not part of the latency below.

Budget from the edge T at which the last response word transfers to the first
cycle with ``key_valid_o`` high, REP_LEN = 5 (MID_BLOCKS 2, SHA_BLOCKS 3):

======================================  ==========  =====================================
phase                                   cycles      at
======================================  ==========  =====================================
reconstruction: DECODE                  84          start T+1, done T+84
HASH_CHECK (2 whole blocks + final)     206         start T+85, done T+290
CHECK (two compares after the done)     2           T+291, T+292
HASH_KEY (32 skip cycles + final)       102         start T+293, done T+394
key_valid_o high                        1           T+395
reconstruction total                    395         target at most 1,000
enrollment: HASH_CHECK                  206         start T+1, done T+206
CHECK (second write after the done)     1           T+207
HASH_KEY                                102         start T+208, done T+309
enrollment total                        310         target at most 1,000
======================================  ==========  =====================================

HASH_CHECK takes 2 + 68 x SHA_BLOCKS cycles from the framer start to its done,
both counted, and HASH_KEY 70 + 16 x MID_BLOCKS. From T to the first cycle
with ``key_valid_o`` high, reconstruction takes 84 + (2 + 68 x SHA_BLOCKS) +
2 + (70 + 16 x MID_BLOCKS) + 1 = 227 + 84 x MID_BLOCKS cycles and enrollment
(2 + 68 x SHA_BLOCKS) + 1 + (70 + 16 x MID_BLOCKS) + 1 = 142 + 84 x MID_BLOCKS:

=======  ==========  ==============  ==========
REP_LEN  MID_BLOCKS  reconstruction  enrollment
=======  ==========  ==============  ==========
1        0           227             142
3        1           311             226
5        2           395             310
7        3           479             394
9        4           563             478
11       5           647             562
13       6           731             646
15       7           815             730
=======  ==========  ==============  ==========

Every value is within the target of 1,000 cycles. Stalls of the response
stream do not move these figures (they end at T); nothing after T waits on a
stream.

17. Integration notes
=====================

* Stream ports connect to the controller's response stream and to a TRNG on
  the same clock. ``alarm_i`` is the health monitor's alarm flop.
* The helper RAM is HELPER_WORDS x 32 bits (3,936 bits at REP_LEN 15) behind
  ``puf_ram_1r1w``.
* The helper data is public but must be stored with integrity by the host: a
  changed helper word makes reconstruction fail (CHECK or DECODE) or, for the
  header, HEADER; it never gives a different key for the same check value.
* The response stream's group boundaries must line up with the command: the
  host has the controller commit the command's RESP_WORDS words with the
  last PUSH ending on the last of them (``resp_last_o`` on it), and lets no
  other word into the stream while the command runs. A misaligned stream ends
  the command with FRAMING (or, when the last word happens to carry last, it
  is taken as w and reconstruction fails with DECODE or CHECK). A command that
  ends before its last response word leaves the controller's words in the
  stream for the next command: reset the controller, with the blocks that
  share its reset, before that command.
* A CTRL write that starts a command and the command's first phase are one
  cycle apart (the start cycle, section 10.1); a host that polls STATUS sees
  BUSY from the first read after the write.
* Port timing (``flow/keygen/puf_keygen.sdc``): the Wishbone ports and
  ``rst_ni`` leave 30 % of the period to the host bus in each direction; the
  ports to other blocks of the project split the period: outputs reach their
  port by 40 % of it, inputs may arrive as late as 40 %. Every input may
  change 30 ps after the edge, every output holds for 10 ps. The rng stream's
  source is timed as such a block. ``key_o`` never changes at an edge at
  which the consumer may take it (section 14), so the consumer may time its
  hold against the edge one period earlier.
* Reset the key generator together with the key's consumer (``puf_auth``):
  reset clears ``key_o`` and ``key_valid_o`` at once, at any moment.

18. Unit interfaces
===================

Port names follow ``source_destination_meaning``; ``_i``/``_o`` give the
direction. Unit short names: host, csr, fsm, buf, rep, enc, dec (syn, bm,
chien inside it), sha, kdf, key; ``resp``, ``rng`` and ``alarm`` are the top
ports. All units take ``clk_i`` and ``rst_ni``; every strobe is one cycle. A
signal named for one destination may fan out to others, as listed.
``fsm_all_zeroize_i`` reaches rep, enc, dec (and its sub-units), sha and kdf.

``puf_kg_host_if #(REP_LEN)``
  Wishbone ports; ``csr_host_busy_i``; ``host_csr_req_o`` (``kg_csr_req_t``:
  wr, rd, sel (``kg_csr_sel_e``), wdata; a strobe in the acceptance cycle of a
  legal register access); ``csr_host_rdata_i`` (combinational read data of
  the selected register); ``host_buf_req_o`` (``kg_buf_req_t``: wr, rd,
  addr[6:0], wdata; ``rd`` high in the stall cycle and the acceptance cycle of
  an idle HELPER read, ``wr`` in the acceptance cycle of a legal HELPER
  write); ``buf_host_rdata_i``. ERR decisions (section 12.3) are made here.

``puf_kg_csr #(REP_LEN)``
  ``host_csr_req_i, csr_host_rdata_o, csr_host_busy_o`` (=
  ``fsm_csr_status_i.busy``, the start cycle included);
  ``csr_fsm_enroll_o, csr_fsm_reconstruct_o, csr_fsm_abort_o`` (flops, high
  for exactly the cycle after the acceptance of the CTRL write that requests
  them: the starts only when written while not busy, abort only when written
  while busy without a start bit; section 10.1); ``csr_key_revoke_o``
  (combinational in the acceptance cycle of a CTRL write with KEY_CLEAR or a
  start) and ``csr_key_clear_o`` (its flop, in the cycle after);
  ``csr_kdf_key_id_o[23:0]``;
  ``csr_fsm_resp_timeout_o[31:0], csr_fsm_rng_timeout_o[31:0]``;
  ``fsm_csr_status_i`` (``kg_fsm_status_t``: busy, cmd, phase, err_code, as
  STATUS shows them), ``fsm_csr_done_i, fsm_csr_error_i``;
  ``fsm_csr_corr_load_i, rep_csr_inner_i[15:0], dec_csr_outer_i[3:0]``;
  ``key_csr_valid_i``; ``irq_o``. CORRECTIONS clears when a start request
  flop is high (the start edge).

``puf_kg_fsm #(REP_LEN)``
  ``csr_fsm_enroll_i, csr_fsm_reconstruct_i, csr_fsm_abort_i,
  csr_fsm_resp_timeout_i, csr_fsm_rng_timeout_i``; ``fsm_csr_status_o``
  (busy = running or a start request high; in the start cycle cmd = the
  request, phase START, err_code NONE), ``fsm_csr_done_o, fsm_csr_error_o,
  fsm_csr_corr_load_o``; ``resp_valid_i, resp_ready_o, resp_last_i,
  rng_valid_i, rng_ready_o, alarm_i``; ``fsm_rep_start_o,
  fsm_rep_op_o`` (``kg_rep_op_e``, held for the pass), ``fsm_rep_step_o,
  fsm_rep_msg_load_o, fsm_rep_msg_index_o[2:0]``; ``rep_kdf_word_i`` (the
  stage's output, written to the buffer in enrollment); ``fsm_buf_sel_o``
  (1: the command owns the buffer), ``fsm_buf_wr_o, fsm_buf_wr_addr_o[6:0],
  fsm_buf_wr_data_o[31:0], fsm_buf_rd_o, fsm_buf_rd_addr_o[6:0],
  buf_core_rdata_i``; ``fsm_enc_start_o, enc_rep_parity_valid_i``;
  ``fsm_dec_start_o, dec_fsm_done_i, dec_fsm_fail_i``; ``fsm_kdf_start_o,
  fsm_kdf_msg_o`` (``kg_msg_e``), ``kdf_fsm_wnext_i, kdf_fsm_done_i``;
  ``sha_fsm_check_i[63:0]`` (digest bits 255:192); ``fsm_key_load_o``;
  ``fsm_all_zeroize_o``.

``puf_kg_helper_buf #(REP_LEN)``
  ``host_buf_req_i, buf_host_rdata_o``; ``fsm_buf_sel_i, fsm_buf_wr_i,
  fsm_buf_wr_addr_i, fsm_buf_wr_data_i, fsm_buf_rd_i, fsm_buf_rd_addr_i``,
  ``buf_core_rdata_o`` (to fsm and rep). One ``puf_ram_1r1w`` of
  HELPER_WORDS words; both read outputs are its read register.

``puf_kg_rep #(REP_LEN)``
  ``fsm_rep_start_i, fsm_rep_op_i, fsm_rep_step_i, fsm_rep_msg_load_i,
  fsm_rep_msg_index_i[2:0]``; ``resp_rep_word_i[31:0]`` (``resp_data_i``),
  ``rng_rep_word_i[31:0]`` (``rng_data_i``), ``buf_rep_word_i[31:0]``;
  ``rep_kdf_word_o[31:0]`` (section 5.2, combinational; to kdf and fsm);
  ``rep_enc_msg_o[191:0]`` (cw[255:64]); ``enc_rep_parity_valid_i,
  enc_rep_parity_i[63:0]``; ``rep_dec_window_o[7:0]`` (cw[7:0]);
  ``dec_rep_rotate_i, dec_rep_flip_i[7:0]``; ``rep_csr_inner_o[15:0]``;
  ``fsm_all_zeroize_i``.

``puf_kg_bch_enc``
  ``fsm_enc_start_i, rep_enc_msg_i[191:0], enc_rep_parity_valid_o`` (to rep
  and fsm), ``enc_rep_parity_o[63:0]``, ``fsm_all_zeroize_i``.

``puf_kg_bch_dec``
  ``fsm_dec_start_i, rep_dec_window_i[7:0], dec_rep_rotate_o,
  dec_rep_flip_o[7:0], dec_fsm_done_o, dec_fsm_fail_o`` and
  ``dec_csr_outer_o[3:0]`` (valid with done: roots, or 0xF on failure),
  ``fsm_all_zeroize_i``. Instantiates:

  * ``puf_kg_bch_syn``: ``dec_syn_clear_i, dec_syn_step_i,
    rep_syn_window_i[7:0], syn_bm_syndromes_o`` (``kg_syndromes_t``: S_1 ..
    S_16, S_j at index j-1), ``fsm_all_zeroize_i``.
  * ``puf_kg_bch_bm``: ``dec_bm_start_i, syn_bm_syndromes_i, bm_dec_done_o,
    bm_chien_lambda_o`` (``kg_lambda_t``: Lambda_0 .. Lambda_8 at index j),
    ``bm_dec_len_o[3:0]`` (L), ``fsm_all_zeroize_i``.
  * ``puf_kg_bch_chien``: ``dec_chien_start_i, dec_chien_step_i,
    bm_chien_lambda_i, chien_dec_flip_o[7:0]`` (combinational, 0 outside a
    step), ``chien_dec_roots_o[3:0]`` (flips so far), ``fsm_all_zeroize_i``.

``puf_sha256`` (``rtl/sha256/``, package ``puf_sha256_pkg``)
  ``kdf_sha_start_i, kdf_sha_first_i, kdf_sha_load_i,
  kdf_sha_state_i[255:0], kdf_sha_word_valid_i, kdf_sha_word_i[31:0],
  sha_kdf_word_ready_o, sha_kdf_done_o``, ``sha_fsm_digest_o[255:0]`` (the
  chaining value H0 .. H7, H0 in bits 255:224; to fsm, bits 255:192, to key,
  and to kdf as ``sha_kdf_chain_i``), ``fsm_all_zeroize_i``. At a start:
  first selects the IV, load selects ``kdf_sha_state_i`` (same layout as the
  digest), neither continues from H; first and load never together (section
  8). ``kdf_sha_load_i`` and ``kdf_sha_state_i`` default to 0 when left
  unconnected.

``puf_kg_kdf #(REP_LEN)``
  ``fsm_kdf_start_i, fsm_kdf_msg_i, csr_kdf_key_id_i[23:0],
  rep_kdf_word_i[31:0], kdf_fsm_wnext_o, kdf_fsm_done_o``; ``kdf_sha_start_o,
  kdf_sha_first_o, kdf_sha_load_o, kdf_sha_state_o[255:0]`` (the midstate
  register V; 0 at REP_LEN 1, where load stays low), ``kdf_sha_word_valid_o,
  kdf_sha_word_o[31:0], sha_kdf_word_ready_i, sha_kdf_done_i,
  sha_kdf_chain_i[255:0]`` (the core's chaining value, loaded into V);
  ``fsm_all_zeroize_i``.

``puf_kg_keyreg``
  ``fsm_key_load_i, sha_key_digest_i[255:0], csr_key_revoke_i,
  csr_key_clear_i, key_ack_i, key_valid_o, key_o[255:0], key_csr_valid_o``.

**Port changes** against the previous version of this specification:

=====================  ===========================================================
unit                   change
=====================  ===========================================================
``puf_keygen``         ``resp_last_i`` is used (FRAMING); no port added or removed
``puf_kg_csr``         ``csr_fsm_enroll_o``, ``csr_fsm_reconstruct_o``,
                       ``csr_fsm_abort_o``, ``csr_key_clear_o`` are flops, one cycle
                       after the CTRL write (were combinational in its acceptance
                       cycle); ``csr_host_busy_o`` includes the start cycle
``puf_kg_csr``,        new ``csr_key_revoke_o`` / ``csr_key_revoke_i`` (section 14)
``puf_kg_keyreg``
``puf_kg_fsm``         new input ``resp_last_i``; ``fsm_csr_status_o`` covers the
                       start cycle (busy, cmd, phase START, err_code NONE)
``puf_sha256``         moved from ``rtl/keygen/puf_kg_sha256.sv`` to
                       ``rtl/sha256/puf_sha256.sv`` (section 8), its constants from
                       ``puf_keygen_pkg`` to ``puf_sha256_pkg``; new inputs ``kdf_sha_load_i``, ``kdf_sha_state_i[255:0]``;
                       ``sha_fsm_digest_o`` documented as the chaining value after
                       every block; with load low, behaviour unchanged
``puf_kg_kdf``         new outputs ``kdf_sha_load_o``, ``kdf_sha_state_o[255:0]``,
                       new input ``sha_kdf_chain_i[255:0]``; message layout and
                       block schedule of sections 4.5 and 9
``puf_keygen_pkg``     ``KG_ERR_FRAMING`` (8), ``KG_PH_START`` (9),
                       ``kg_mid_blocks()``
=====================  ===========================================================

19. Verification notes
======================

* The examples of section 4.7 come from a prototype written from this text;
  galois and hashlib confirmed its BCH code and SHA-256. The check values,
  digests, keys and the midstate of the layout of section 4.5 were computed
  with Python's hashlib from the messages as written there, the midstate with a
  separate compression function whose completion of both messages from it
  matched hashlib.
* Observable per command: the streams' handshakes, the helper buffer through
  the host port, STATUS, CORRECTIONS, the interrupt and the key port; the
  phase in STATUS.PHASE for aborts and alarms at chosen points.
* The decoder's result is fixed by the code (section 7.4), so a model may use
  any bounded-distance decoder; intermediate values (syndromes, Lambda after
  each iteration) follow section 7 exactly for unit benches.

20. Model and DPI
=================

20.1 Reference model (C, ``tests/model/keygen/``)
-------------------------------------------------

``kg_model.c`` is a transaction-level model of one instance: the helper
buffer, KEY_ID, the key port, STATUS and CORRECTIONS, and one command at a
time on the words queued for the rng and response streams. The codes follow
sections 4 and 7: the decoder is the Berlekamp-Massey of section 7.2 (its
state after every iteration is available), a Chien search over positions 0 ..
254 that flips every root of Lambda, and failure when L > t or roots != L; on
failure the decoder's output word still carries those flips. SHA-256 is
FIPS 180-4 ("Secure Hash Standard (SHS)") Sections 5.1.1, 5.3.3 and 6.2.

A command runs on the words queued since the last command, then empties both
queues:

* It takes six rng words (enrollment) and RESP_WORDS response words; with
  fewer queued it ends with RNG_TIMEOUT or RESP_TIMEOUT after the last one.
  Extra words are not taken. The numbers taken are reported.
* Each queued response word carries its ``resp_last_i`` flag. When the
  RESP_WORDS-th word taken has it 0, the command ends with FRAMING in RESP:
  that word counts as taken (it transferred) but is not written to the buffer
  and nothing after it happens (no decode, CORRECTIONS stays 0).
* An injected alarm (HEALTH) or abort (ABORTED) names a phase and, for RNG
  and RESP, a word count n: the command ends in that phase after n of its
  words were used (a word transferring in the event's cycle is dropped and
  not counted), or,
  in any other phase, before that phase's result (the header compare, the
  decoder's result and the CORRECTIONS load, the check compare, the key
  load). In enrollment's CHECK phase H0 is already in the buffer and H1 is
  not written. The event has no effect in a phase the command does not reach.
  An alarm in the start cycle is an alarm in the first phase with n = 0
  (RNG) or before the header compare (HEADER); an abort cannot act in the
  start cycle (section 10.4). START is never an end phase.
* Buffer writes as in section 10: an enrollment writes word 0 to 0 first, the
  helper words as the response words arrive, H0 and H1, and the header last;
  an enrollment that ends with an error leaves word 0 at 0. A reconstruction
  never writes the buffer.
* Interrupt causes of the last command: DONE when it completes without an
  error, ERROR when it ends with one.

20.2 DPI entry points (``tests/model/keygen/kg_dpi.c``)
-------------------------------------------------------

A ``bit [N-1:0]`` argument is ``(N+31)/32`` words, vector bit i in bit i%32 of
word i/32. A 256-bit digest or key has H0 in bits 255:224 (its first byte in
bits 255:248), as ``key_o``. A codeword has c_i in bit i.

::

  chandle kg_dpi_new(int rep_len);              // null for an illegal REP_LEN
  void    kg_dpi_free(chandle h);
  void    kg_dpi_set_key_id(chandle h, int key_id);
  void    kg_dpi_write_helper(chandle h, int i, int word);  // host write HELPER[i]
  int     kg_dpi_read_helper(chandle h, int i);
  void    kg_dpi_push_rng(chandle h, int word);
  void    kg_dpi_push_resp(chandle h, int word);  // with resp_last_i = 1
  void    kg_dpi_push_resp_last(chandle h, int word, int last);
  void    kg_dpi_set_event(chandle h, int code, int phase, int transfers);
  int     kg_dpi_run(chandle h, int cmd);       // 0 ENROLL, 1 RECONSTRUCT; ERR_CODE
  int     kg_dpi_err(chandle h);                int kg_dpi_end_phase(chandle h);
  int     kg_dpi_status(chandle h);             int kg_dpi_corrections(chandle h);
  int     kg_dpi_inner(chandle h);              int kg_dpi_outer(chandle h);
  int     kg_dpi_irq_done(chandle h);           int kg_dpi_irq_error(chandle h);
  int     kg_dpi_rng_taken(chandle h);          int kg_dpi_resp_taken(chandle h);
  int     kg_dpi_key_valid(chandle h);
  void    kg_dpi_key(chandle h, output bit [255:0] key);
  void    kg_dpi_key_clear(chandle h);
  int     kg_dpi_check_valid(chandle h);
  int     kg_dpi_check_word(chandle h, int i);  // check value computed: 0 H0, 1 H1
  void    kg_dpi_codeword(chandle h, output bit [255:0] cw);  // c
  void    kg_dpi_received(chandle h, output bit [255:0] cw);  // c' (reconstruction)
  int     kg_dpi_w_word(chandle h, int j);      // w word j as hashed
  int     kg_dpi_msg_word(chandle h, int msg, int q);  // word q of M_C (0) or M_K (1)
  void    kg_dpi_midstate(chandle h, output bit [255:0] v);  // V (IV at REP_LEN 1)

  void    kg_dpi_sha256_clear();                // one byte string at a time
  void    kg_dpi_sha256_byte(int value);
  void    kg_dpi_sha256_digest(output bit [255:0] digest);
  void    kg_dpi_sha256_block(input bit [255:0] state_in, input bit [511:0] block,
                              output bit [255:0] state_out);  // block[511:504] first byte
  void    kg_dpi_bch_encode(input bit [190:0] msg, output bit [63:0] parity);
  void    kg_dpi_bch_syndromes(input bit [254:0] rx, output bit [127:0] syn);
  void    kg_dpi_bch_bm(input bit [127:0] syn, int iter, output bit [71:0] lambda,
                        output int len, output int delta, output int update);
  int     kg_dpi_bch_decode(input bit [254:0] rx, output bit [254:0] corrected,
                            output int roots, output int len);  // 1: failure
  int     kg_dpi_rep_decode(int group_bits, int rep_len, output int disagreements);

``kg_dpi_status`` is STATUS while idle (BUSY 0, PHASE 0) and
``kg_dpi_corrections`` is CORRECTIONS. ``kg_dpi_end_phase`` is the phase in
which the last command ended. ``syn`` holds S_j in bits 8(j-1)+7 .. 8(j-1);
``lambda`` holds Lambda_j in bits 8j+7 .. 8j, the state after iteration
``iter`` (0 .. 7) with that iteration's delta and update. ``msg`` is m_0 ..
m_190 (bit b = m_b), ``parity`` c_0 .. c_63.

20.3 Checks
-----------

* ``make -C tests/model/keygen test``: the self-test (SHA-256 on the
  standard's example messages, the field, minimal polynomials and g(x), BCH
  within and beyond t, the examples of sections 4.2 and 4.7 value for value,
  both flows at every REP_LEN, every error code); it ends with
  ``N passed, N failed``.
* ``python3 tests/model/keygen/py/cross_check.py``: ``kg_ref.py``, a Python
  rewrite from this text with other algorithms (classical Berlekamp-Massey
  with inverses, generator from the cyclotomic cosets, SHA-256 constants
  from the primes' roots), against the C model through its DPI layer, galois
  (BCH(255, 191): field polynomial, minimal polynomials, generator, encoding
  and decoding) and hashlib, on random cases of every part and a few hundred
  random commands.
* ``make -C tests/model/keygen dpi-smoke``: the imports above compiled by
  Verilator against the C definitions, with the REP_LEN 1 example of section
  4.7 through them.

21. Test plan
=============

``make coverage`` merges the coverage data of every key generator bench run
(``tests/tb/keygen/``, unit and top level) and measures the RTL of
``rtl/keygen/puf_keygen.f``: line and branch points (target 90 % each), the
terms of every expression, ``assign`` statements included (target 90 %), and
the cover points below, each of which must be hit. Points left out of the
figures are listed in ``tests/cover/keygen/exclusions.txt``, each with its
reason; a point that no run reaches stays in the figures and is printed with
the reason recorded in ``tests/cover/keygen/misses.txt``. Verilator 5.052's
FSM coverage instruments only a clocked ``case`` without a reset branch, so it
finds no FSM in this RTL (every flop has an asynchronous reset); the phase
arcs of section 10.5 are cover points instead.

The cover modules (``tests/cover/keygen/``) are bound to ``puf_kg_fsm``,
``puf_kg_bch_dec`` and ``puf_kg_keyreg`` and read only their ports of section
18; phases, commands and error codes are read from ``fsm_csr_status_o`` as
STATUS shows them, and the stream wait counts are counted in the cover module
from the stream ports.

====================================  ==========================================  =========
cover point                           hit when                                    section
====================================  ==========================================  =========
c_arc_idle_start                      IDLE to START                               10.1
c_arc_enroll_<from>_<to> (6)          each step of the enrollment sequence:       10.2, 10.5
                                      START-RNG-ENCODE-RESP-HASH_CHECK-CHECK-
                                      HASH_KEY
c_arc_recon_<from>_<to> (6)           each step of the reconstruction sequence:   10.3, 10.5
                                      START-HEADER-RESP-DECODE-HASH_CHECK-CHECK-
                                      HASH_KEY
c_done_enroll, c_done_recon           DONE in HASH_KEY, each command              10.1
c_err_<code> (8)                      the error ends a command: HEADER, DECODE,   11
                                      CHECK, RESP_TIMEOUT (each command),
                                      RNG_TIMEOUT, FRAMING (each command)
c_aborted_<cmd>_<phase> (12)          ABORTED ends each phase after START of      10.4
                                      each command
c_health_<cmd>_<phase> (12)           HEALTH ends each phase after START of each  10.4
                                      command
c_reset_idle, c_reset_<cmd>_<phase>   reset asserted while idle and in each       10.6
(15)                                  phase of each command, START included
c_alarm_in_start_cycle                ``alarm_i`` high in the start cycle         10.4
c_abort_from_start_cycle              an abort request raised in the first cycle  10.4
                                      after the start cycle
c_abort_after_end                     an abort request in the cycle after a       10.4
                                      command ended by itself
c_abort_with_alarm                    abort and alarm in the same busy cycle      10.4
c_rng_word_at_limit,                  a word after limit-1 waiting cycles         10.4
c_resp_word_at_limit                  (RNG_TIMEOUT, RESP_TIMEOUT)
c_rng_wait_timeout_off,               1,024 waiting cycles with the limit 0       10.4
c_resp_wait_timeout_off
c_rng_stall_then_transfer,            a transfer after a waiting cycle            10.4
c_resp_stall_then_transfer
c_resp_back_to_back                   response words in consecutive cycles        10.4
c_resp_last_before_final              ``resp_last_i`` on a word before the        10.4
                                      command's last
c_decode_no_error, _below_t, _at_t    a decode with 0, 1 .. t-1 and t outer       7
                                      corrections
c_decode_failure                      a decoder failure                           7.4
c_key_acknowledged                    ``key_ack_i`` while a key is valid          14
c_key_cleared_while_valid             KEY_CLEAR (or a start) while a key is       14
                                      valid
====================================  ==========================================  =========

A new key loaded while one is valid cannot happen (a command's start edge
clears the key): the key register's cover module asserts that it never does
(``a_no_key_load_while_valid``).

Gate level (``make gate``, outside CI): the synthesized netlist (the layout
run's or the OpenROAD flow's synth step) runs the top bench's REP_LEN 5 runs
against the model, and from unknown flop values reset alone makes every flop
with a reset known; the helper buffer RAM is the only array without reset.
