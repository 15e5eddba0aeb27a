=======================================
puf_health online monitor specification
=======================================

.. contents::
   :depth: 2

1. Overview
===========

``puf_health`` watches the output of the sojourn-puf controller and raises an
alarm when the responses stop looking like those of a working PUF: a failing,
aged or attacked macro is noticed before its responses are trusted. It is a
companion block with its own top level; it sits beside the controller and
observes, it never stalls or changes the response stream.

Four tests run continuously, each with its own enable, limits and alarm cause:

=============  ============================================================  ==================
test           fails when                                                    input
=============  ============================================================  ==================
repetition     a run of identical response bits reaches the cutoff C         response bits
proportion     the ones in a window of W response bits fall outside          response bits
               [PROP_LOW, PROP_HIGH]
stuck          the same committed group is seen K times in a row             response groups
screen rate    the screen-reliable evaluations in a window of N              evaluation events
               evaluations fall outside [SCREEN_LOW, SCREEN_HIGH]
=============  ============================================================  ==================

::

   resp_valid_i resp_ready_i resp_data_i resp_last_i     evt_valid_i evt_reliable_i evt_stage2_i
        |  (passive tap: a word counts when valid & ready)       |
   +----v--------------------------------------------------------v------+
   |                          puf_health_tap                           |--counts--+
   |   input registers, group boundary, per-test valid, scope filter   |          |
   +----+---------------+-----------------+-------------------+--------+          |
        | word          | word            | word              | event             |
   +----v------+  +-----v----------+  +---v--------+  +-------v--------+          |
   | run       |  | window (prop)  |  | group      |  | window (scr)   |          |
   | rep. count|  | ones per W bits|  | CRC-32,len |  | reliable per N |          |
   +----+------+  +-----+----------+  +---+--------+  +-------+--------+          |
        |  fail and window pulses, watermarks                 |                   |
   +----v-----------------------------------------------------v--+                |
   |                        puf_health_alarm                      |--> alarm_o     |
   |     sticky causes, start-up done flags, healthy, interrupt   |--> healthy_o   |
   +------------------------------^-------------------------------+--> irq_o       |
                                  | enables, clears, irq enables                   |
   Wishbone <--> puf_health_host_if <--> puf_health_csr <---- stats, status -------+

One clock domain (``clk_i``); every input is synchronous to it (the
controller drives the stream and the event port from flops). The block holds
no RAM: the only memory of past responses is one group signature.

2. Parameters and fixed widths
==============================

``puf_health`` has no parameters. Every width is fixed in ``puf_health_pkg``
(section 13):

=================  =====  ======================================================
name               value  use
=================  =====  ======================================================
HEALTH_WORD_W      32     stream word, host word
HEALTH_ADDR_W      8      Wishbone byte address
HEALTH_RUN_W       16     run length, cutoff C (saturates at 65,535)
HEALTH_COUNT_W     17     window counts 0 .. 65,536
HEALTH_LOG2_W      5      window size fields
HEALTH_STEP_W      16     steps within a window (up to 65,536 steps)
HEALTH_REPEAT_W    8      stuck repeat count and K (saturates at 255)
HEALTH_LEN_W       16     group length in words (saturates at 65,535)
HEALTH_CRC_W       32     group signature
HEALTH_N_TESTS     4      tests: bit 0 repetition, 1 proportion, 2 stuck, 3 screen
=================  =====  ======================================================

The test order of the last line is the bit order of every per-test field
(CTRL.EN, STATUS.DONE, ALARM, IRQ_ENABLE).

3. Ports of ``puf_health``
==========================

==============  =====  =====  =========================================================
port            dir    width  meaning
==============  =====  =====  =========================================================
clk_i           in     1      the single clock (400 MHz target)
rst_ni          in     1      active-low reset, asynchronous assert, synchronous
                              deassert (section 11)
wb_cyc_i        in     1      Wishbone B4 pipelined slave (section 9)
wb_stb_i        in     1
wb_we_i         in     1
wb_adr_i        in     8      byte address; bits [1:0] ignored
wb_dat_i        in     32
wb_sel_i        in     4
wb_dat_o        out    32     from a flop
wb_ack_o        out    1      from a flop
wb_err_o        out    1      from a flop
wb_stall_o      out    1      constant 0: every request is accepted at once
irq_o           out    1      from a flop (section 10)
resp_valid_i    in     1      response stream tap: the controller's resp_valid_o
resp_ready_i    in     1      the consumer's ready (observed, never driven)
resp_data_i     in     32     committed response word; bit 0 is the earliest bit
resp_last_i     in     1      last word of a committed group (one PUSH)
evt_valid_i     in     1      evaluation event: high for one cycle per completed
                              evaluation (each cycle it is high counts as one)
evt_reliable_i  in     1      screen flag r1 = r2 = r3 of that evaluation
evt_stage2_i    in     1      1: the evaluation belongs to a STAGE2 op
alarm_o         out    1      from a flop: OR of the sticky alarm causes
healthy_o       out    1      from a flop: start-up complete, no alarm (section 6)
==============  =====  =====  =========================================================

4. What the monitor counts
==========================

4.1 Words, bits and groups
--------------------------

A word *transfers* at a rising edge at which ``resp_valid_i`` and
``resp_ready_i`` are both 1; call that edge T. ``resp_data_i`` and
``resp_last_i`` are taken at the same edge. Cycles without a transfer are
ignored, so back-pressure or idle cycles between words change nothing.

The response bits form one sequence in transfer order, and within a word from
bit 0 to bit 31 (the controller packs final bits LSB first). Repetition runs
and proportion windows run over this sequence without regard to words, groups
or idle cycles.

A *group* is the words from one word with ``first`` to the next word with
``resp_last_i`` = 1, inclusive. ``first`` is tracked by the tap for every
transfer, whether or not a test is enabled: the first word after reset is
``first``, and so is every word after a word with ``last``. The monitor
assumes that it leaves reset together with the controller.

4.2 Evaluations
---------------

An evaluation event is a rising edge with ``evt_valid_i`` = 1. The screen test
counts it when it is *in scope*: SCREEN_CFG.SCOPE bit 0 takes events with
``evt_stage2_i`` = 0 (stage-1 and initialization evaluations, votes included),
bit 1 those with ``evt_stage2_i`` = 1. ``evt_reliable_i`` is the screen flag
of the event.

4.3 Enables
-----------

CTRL.EN holds one enable per test. A test is reset (all its state cleared,
see each test) at every edge at which its enable reads 0, and starts afresh
with the first word or event that transfers after the edge that set its
enable.

A word (event) transferring at edge T is *counted* by a test when the test's
enable reads 1 in the cycles ending at edges T, T+1, T+2 and T+3 (the
enable is carried down the test's pipeline, section 8; a disable flushes the
pipeline). Configuration and limit registers of a test are writable only
while the test is disabled (a write while it is enabled answers ERR), so a
test never sees a limit change within a window or a run.

Statistics (section 7) are not cleared by a disable; CTRL.CLEAR clears them.

5. The tests
============

The rules below are normative; a model written from them must agree with the
RTL event for event. Pseudo-code uses saturating arithmetic where ``min`` is
written.

5.1 Repetition count
--------------------

State: ``run_len`` (0 .. 65,535; 0 means no bit seen), ``run_bit``,
``bits_seen``. Limit: REP_CUTOFF = C, 2 .. 65,535. For each counted word, for
each bit b from bit 0 to bit 31::

  if run_len > 0 and b == run_bit: run_len = min(run_len + 1, 65535)
  else:                            run_len = 1; run_bit = b
  REP_MAX_RUN = max(REP_MAX_RUN, run_len)
  the word fails if run_len >= C

After the word: ``bits_seen = bits_seen + 32``. The test's start-up window is
complete at the word with which ``bits_seen`` first reaches C or more (the
first word that could have failed).

* A run of exactly C identical bits fails; C-1 does not. Every further bit of
  the same run fails again: a word fails when any of its bits has
  ``run_len >= C``. One alarm event per failing word.
* Runs continue across word and group boundaries and idle cycles. Disabling
  the test clears ``run_len`` to 0 and ``bits_seen`` to 0.
* Padding: the controller zero-pads the last word of a group that is not a
  multiple of 32 bits, and the monitor cannot tell padding from response bits.
  Programs that are monitored should PUSH multiples of 32 bits, or the cutoff
  must allow for the padding zeros (section 15).

5.2 Proportion
--------------

Limits: PROP_CFG.LOG2_W (9 .. 16, W = 2^LOG2_W bits = 2^(LOG2_W-5) words),
PROP_LOW and PROP_HIGH (0 .. 131,071). Windows are disjoint and back to back;
the first begins with the first counted word after the enable, each next one
with the word after the last word of the previous one. W is a multiple of 32,
so every window is whole words::

  on each counted word:  ones += popcount(word); words += 1
  if words == W/32:      count = ones; ones = 0; words = 0
                         the word fails if count < PROP_LOW or count > PROP_HIGH
                         PROP_LAST = count; PROP_MIN = min(PROP_MIN, count);
                         PROP_MAX = max(PROP_MAX, count)
                         window complete

* The limits are inclusive: ``count == PROP_LOW`` and ``count == PROP_HIGH``
  pass; one below PROP_LOW or one above PROP_HIGH fails.
* The verdict is taken only at the last word of the window (the offending
  word). PROP_LOW > PROP_HIGH makes every window fail.
* Disabling the test clears ``ones`` and ``words``: a partial window is
  dropped.

5.3 Stuck response
------------------

Limit: STUCK_CFG.K, 2 .. 255. Each group is reduced to a signature, its
CRC-32 and its length in words, and compared with the signature of the group
before it::

  on each counted word (data, last, first):
    if first:  open = 1; crc = 0xFFFFFFFF; len = 0
    if open:   crc = crc32_word(crc, data); len = min(len + 1, 65535)
               if last: complete(crc, len); open = 0
  complete(sig):
    repeat = (prev_valid and sig == prev) ? min(repeat + 1, 255) : 1
    prev = sig; prev_valid = 1
    groups = min(groups + 1, 255); window complete when groups reaches K
    the word fails if repeat >= K
    STUCK_MAX_REPEAT = max(STUCK_MAX_REPEAT, repeat)

``crc32_word`` is the reflected CRC-32 of IEEE Std 802.3, Clause 3.2.9 (the
frame check sequence; polynomial 0x04C11DB7, reflected constant 0xEDB88320),
fed the 32 bits of the word from bit 0 to bit 31::

  for i in 0 .. 31:
    feedback = crc[0] xor data[i]
    crc = (crc >> 1) xor (feedback ? 0xEDB88320 : 0)

No final XOR is applied (only equality matters). The signature with the final
XOR is the zlib ``crc32`` of the group's bytes in little-endian word order;
examples: group {0x0000_0000} gives raw crc 0xDEBB_20E3, group {0x0000_0001}
0x6607_4786, group {0x1234_5678, 0x9ABC_DEF0} 0x797D_6214.

* K identical groups in a row fail, the K-th and every further one; K-1 do not.
* A word with ``first`` and ``last`` is a one-word group. After an enable the
  test waits for a ``first`` word: words of a group already under way are
  skipped.
* Disabling the test clears ``open``, ``crc``, ``len``, ``prev_valid``,
  ``repeat`` and ``groups``.
* False matches: identical groups always match, so a stuck output is never
  missed. Groups of different lengths never match (below 65,535 words). Two
  different groups of the same length match only if their CRC-32 values are
  equal: never when they differ within a single 32-bit burst (any CRC of degree
  32 detects every burst up to 32 bits), with probability about 2^-32 for
  unrelated contents. A false match can only raise ``repeat``, so its effect
  is a false or early alarm, never a missed one.
* A stuck test is only meaningful while the challenges change from group to
  group: the same challenge gives the same response by design.

5.4 Screen rate
---------------

Limits: SCREEN_CFG.LOG2_N (4 .. 16, N = 2^LOG2_N evaluations), SCREEN_CFG.SCOPE
(1 .. 3), SCREEN_LOW and SCREEN_HIGH (0 .. 131,071). Windows are N in-scope
evaluations, disjoint and back to back from the first in-scope event after the
enable::

  on each counted in-scope event:  reliable += evt_reliable; events += 1
  if events == N:  count = reliable; reliable = 0; events = 0
                   the event fails if count < SCREEN_LOW or count > SCREEN_HIGH
                   SCREEN_LAST, SCREEN_MIN, SCREEN_MAX as for proportion
                   window complete

Boundaries as for proportion (inclusive limits, verdict at the N-th event).
The expected rate depends on the macro, the delay select and the operating
point (temperature, voltage and aging move it), so the reset limits accept
every window: the host learns the rate from the watermarks and then narrows
the limits.

5.5 Relation to NIST SP 800-90B
-------------------------------

The repetition and proportion tests follow NIST Special Publication 800-90B,
*Recommendation for the Entropy Sources Used for Random Bit Generation*,
Section 4.4 (the approved continuous health tests), with one response bit as
the sample:

* Repetition count test (Section 4.4.1): the same counter and the same
  failure rule (the count reaching C fails). C is the publication's
  1 + ceil(-log2(alpha) / H), with H the assessed min-entropy per response
  bit. The reset value C = 21 is alpha = 2^-20 and H = 1. Adaptations: the
  count saturates at 65,535, and every further repeated bit fails again.
* Adaptive proportion test (Section 4.4.2): disjoint windows of W samples as
  there, W programmable (the publication uses 1,024 for binary samples). The
  publication counts occurrences of the window's first sample and fails at C;
  for binary samples that is a bound on the ones on either side, so the
  monitor counts ones and checks both bounds, independent of the first bit:
  PROP_HIGH = C-1 and PROP_LOW = W-C+1 reproduce the publication's cutoff for
  either value of the first bit, with about twice its false-alarm rate.
  Reset values: W = 1,024, PROP_LOW = 436, PROP_HIGH = 588, from C = 589 =
  1 + CRITBINOM(1024, 0.5, 1 - 2^-20) (H = 1, alpha = 2^-20); an unbiased
  source fails a window with probability 1.7e-6. The verdict comes at the end
  of the window; the publication's fails as soon as the count reaches C,
  which for the upper bound is the same verdict, earlier.
* The stuck and screen-rate tests are PUF-specific additions: a stuck macro
  repeats whole responses across different challenges, and the screen rate
  tracks the delay-difference margin of the macro.

6. Alarms, start-up and healthy
===============================

Each test unit emits up to two pulses per counted word or event: *fail* (the
rule of section 5 failed) and *window* (the test's start-up window completed:
repetition when ``bits_seen`` reaches C, proportion and screen at every
window end, stuck when ``groups`` reaches K). The alarm unit keeps, per test:

* ALARM cause (sticky): set by a fail pulse; cleared only by a host write of 1
  to its ALARM bit or by reset. A fail in the same cycle as the clear wins.
  Causes are independent of the enables: disabling a test does not clear its
  cause.
* DONE flag (STATUS.DONE): set by a window pulse, cleared at every edge at
  which the test's enable reads 0 or is being written to 0.

Outputs, each a flop computed from the next-state values of the above:

* ``alarm_o`` = OR of the four causes;
* ``healthy_o`` = at least one test enabled, every enabled test DONE, no cause
  set. It is low from reset until every enabled test has completed one window,
  falls at an alarm, falls when a further test is enabled (until that test has
  completed its window) and rises again when the last cause is cleared
  (clearing an alarm does not restart the start-up);
* ``irq_o`` (section 10).

The key generator takes ``alarm_o`` (and may take ``healthy_o``) directly.

7. Statistics
=============

=======================  ===========  ==========================================  ==========
register                 reset value  meaning                                     updated at
=======================  ===========  ==========================================  ==========
WORD_COUNT               0            transferred words (every transfer)          T+1
GROUP_COUNT              0            transferred words with last                 T+1
EVAL_COUNT               0            evaluation events (every event, any scope)  T+1
REP_MAX_RUN              0            longest counted run (saturates at 65,535)   T+4
PROP_LAST                0            count of the last completed window          T+3
PROP_MIN                 0x1_FFFF     smallest window count (0x1_FFFF: none yet)  T+3
PROP_MAX                 0            largest window count                        T+3
STUCK_MAX_REPEAT         0            largest ``repeat`` (saturates at 255)       T+3
SCREEN_LAST, _MIN, _MAX  as PROP      as for proportion                           T+3
=======================  ===========  ==========================================  ==========

T is the transfer edge of the word or event. The counters saturate at
0xFFFF_FFFF. A CTRL write with CLEAR = 1 accepted at edge E resets all of
these to their reset values at E; an update due at E is lost, updates due at
later edges apply (also those of words that transferred before E). Nothing
else clears them but reset.

8. Pipeline and latency
=======================

Every test has the same depth. Stage flops, counted from the transfer edge T:

=======  ==============================  ===============================  ============================  ===========================
edge     repetition                      proportion / screen              stuck                         all
=======  ==============================  ===============================  ============================  ===========================
T        tap: word, first, per-test      tap: word / in-scope event       tap: word, first, last
         valid (enable at T)
T+1      run summaries of four bytes     popcount of the word /           CRC-32 data term              WORD, GROUP, EVAL_COUNT
                                         reliable bit
T+2      run summary of the word         window sum and step; window      group CRC and length;
                                         count at the last step           signature at ``last``
T+3      run length carried across       verdict: fail and window         compare with the previous
         words; fail and window pulses   pulses; LAST, MIN, MAX           group; fail and window
                                                                          pulses; STUCK_MAX_REPEAT
T+4      REP_MAX_RUN                                                                                    ALARM, DONE, ``alarm_o``,
                                                                                                        ``healthy_o``, ``irq_o``
=======  ==============================  ===============================  ============================  ===========================

**Alarm latency: 4 cycles.** ``alarm_o`` (and ``irq_o`` when enabled, the
ALARM bit, and the fall of ``healthy_o``) takes its new value at edge T+4,
where T is the transfer edge of the offending word or event: the word with the
bit at which the run reaches C, the last word of the failing window, the
``last`` word of the K-th identical group, the N-th in-scope event of the
failing window. A bench that samples at rising edges reads the new value first
at edge T+5::

  edge        T     T+1   T+2   T+3   T+4   T+5
              |     |     |     |     |     |
  valid&ready ~\________________________________   (sampled 1 at T)
  fail pulse  __________________/~~~~~~\________   (flop set at T+3)
  alarm_o     ________________________/~~~~~~~~~   (flop set at T+4)

The same figure holds for the start-up: the DONE bit and the rise of
``healthy_o`` come at edge T+4 of the word or event that completes the window.
The monitor takes one word and one event per cycle with no gap, indefinitely.

9. Host interface and register map
==================================

9.1 Wishbone
------------

32-bit Wishbone B4 pipelined slave, as the controller's: a request is accepted
in a cycle with ``cyc & stb`` (``wb_stall_o`` is always 0). Every accepted
request gets exactly one ACK or ERR, registered, in the cycle after
acceptance; back-to-back requests at full rate. ``wb_dat_o`` is a flop: the
read data of an ACKed read, 0 otherwise. A read accepted at edge A returns the
register values of the cycle ending at A. A write takes effect at its
acceptance edge. Every write must be a full word (``sel = 4'hF``); reads
ignore ``sel``. Bits not listed as fields read 0 and ignore writes.

9.2 Registers
-------------

======  ================  ======  ===================================================  =============
offset  name              access  fields                                               reset
======  ================  ======  ===================================================  =============
0x00    ID                RO      0x5048_0100 ("PH", version 1.0)                      0x5048_0100
0x04    CTRL              RW      [3:0] EN (per test); [8] CLEAR (write 1: clear the   0
                                  statistics of section 7; reads 0)
0x08    STATUS            RO      [0] HEALTHY (``healthy_o``), [1] ALARM               0
                                  (``alarm_o``), [7:4] DONE (per test)
0x0C    ALARM             RW1C    [3:0] sticky alarm causes (write 1 clears)           0
0x10    IRQ_ENABLE        RW      [3:0] per cause                                      0
0x14    REP_CUTOFF        RW *    [15:0] C, 2 .. 65,535                                21
0x18    PROP_CFG          RW *    [4:0] LOG2_W, 9 .. 16                                10
0x1C    PROP_LOW          RW *    [16:0]                                               436
0x20    PROP_HIGH         RW *    [16:0]                                               588
0x24    STUCK_CFG         RW *    [7:0] K, 2 .. 255                                    3
0x28    SCREEN_CFG        RW *    [4:0] LOG2_N, 4 .. 16; [9:8] SCOPE, 1 .. 3           0x0000_0308
0x2C    SCREEN_LOW        RW *    [16:0]                                               0
0x30    SCREEN_HIGH       RW *    [16:0]                                               0x1_FFFF
0x40    WORD_COUNT        RO      [31:0]                                               0
0x44    GROUP_COUNT       RO      [31:0]                                               0
0x48    EVAL_COUNT        RO      [31:0]                                               0
0x4C    REP_MAX_RUN       RO      [15:0]                                               0
0x50    PROP_LAST         RO      [16:0]                                               0
0x54    PROP_MIN          RO      [16:0]                                               0x1_FFFF
0x58    PROP_MAX          RO      [16:0]                                               0
0x5C    STUCK_MAX_REPEAT  RO      [7:0]                                                0
0x60    SCREEN_LAST       RO      [16:0]                                               0
0x64    SCREEN_MIN        RO      [16:0]                                               0x1_FFFF
0x68    SCREEN_MAX        RO      [16:0]                                               0
======  ================  ======  ===================================================  =============

RW * marks a test's configuration: REP_CUTOFF belongs to the repetition test,
PROP_* to proportion, STUCK_CFG to stuck, SCREEN_* to screen rate. Such a
register is writable only while its test's CTRL.EN bit reads 0.

CTRL: a write sets EN to ``wdata[3:0]`` and, with ``wdata[8]``, clears the
statistics at the same edge; several tests may be enabled or disabled in one
write. The reset values of the configuration registers make every test usable
at once (section 5.5); SCREEN_HIGH = 0x1_FFFF accepts every window.

9.3 Wishbone ERR cases
----------------------

An ERR has no effect at all. A request is answered with ERR when it is:

* to an unmapped address (0x34 .. 0x3C, 0x6C .. 0xFC);
* a write with ``sel != 4'hF``;
* a write to a read-only register (ID, STATUS, the statistics);
* a write to a test's configuration register while the test is enabled;
* a write of an illegal value: REP_CUTOFF below 2; PROP_CFG.LOG2_W outside
  9 .. 16; STUCK_CFG.K below 2; SCREEN_CFG.LOG2_N outside 4 .. 16 or
  SCREEN_CFG.SCOPE = 0. Only the field bits are checked; the other bits are
  ignored.

Reads of mapped registers never answer ERR; no read has a side effect.

10. Interrupt
=============

``irq_o`` is a flop: the OR of ``ALARM & IRQ_ENABLE`` computed from the
next-state values, so it rises at the edge at which a new cause sets (T+4, or
the edge of an IRQ_ENABLE write that unmasks a set cause) and falls at the
edge of the ALARM write that clears the last enabled cause (or of the
IRQ_ENABLE write that masks it). It is a level: it stays high while an
enabled cause is set.

11. Reset and data retention
============================

``rst_ni`` low resets every flop: tests disabled, causes and DONE clear,
``alarm_o``, ``healthy_o`` and ``irq_o`` low, statistics and configuration at
their reset values, the tap's group tracking at "next word is ``first``". It
must be deasserted synchronously to ``clk_i`` (the integrator's reset
synchronizer) and may be asserted at any time.

No register reads response bits. The pipeline registers hold a word only in
the cycles it passes (they load 0 when no word passes). While a test is
enabled it carries state derived from the responses: the repetition test the
last bit and the current run length, the windowed tests their partial sums,
the stuck test the signature of the group under way and of the previous group
(CRC-32 and length); disabling the test or reset clears it. The
window counts in PROP_LAST, PROP_MIN and PROP_MAX give the host the weight of
response windows (at most 17 bits per window): a key generator that needs the
responses to stay secret should not run with the proportion statistics
readable by an untrusted host, or should use windows much longer than its
response.

12. Performance
===============

* One 32-bit word per cycle, with no gap, and one evaluation event per cycle,
  at 400 MHz on ASAP7 at the slow corner.
* The per-word work that has no feedback (population count, run summaries of
  the word, the CRC-32 data term) is pipelined ahead of the stages that carry
  state from word to word: the run-length carry (a 16-bit add and compare),
  the window sum (a 17-bit add) and the group CRC (a 32 x 32 XOR matrix on the
  state plus the data term).
* Alarm latency 4 cycles (section 8), fixed, independent of the traffic.

13. Shared definitions (``rtl/health/puf_health_pkg.sv``)
=========================================================

``puf_health_pkg`` holds the widths of section 2, the register offsets
(``HEALTH_ADDR_*``), the reset values and legal ranges of section 9.2, the
CRC constants, the CSR select enum ``health_csr_sel_e`` and the packed
structs that cross unit boundaries:

===========================  ==================================================
type                         fields (first field is the most significant)
===========================  ==================================================
``health_tests_t``           screen, stuck, prop, rep (bit 0)
``health_scope_t``           stage2, stage1 (bit 0)
``health_word_t``            data[31:0], last, first
``health_counts_t``          evals[31:0], groups[31:0], words[31:0]
``health_win_cfg_t``         log2[4:0] (steps per window), low[16:0], high[16:0]
``health_win_stats_t``       max[16:0], min[16:0], last[16:0]
``health_run_seg_t``         lead[5:0], trail[5:0], longest[5:0], uniform,
                             first_bit, last_bit
``health_csr_req_t``         wr, rd, sel (``health_csr_sel_e``), wdata[31:0]
``health_ctrl_reg_t``        CTRL as read and written
``health_status_reg_t``      STATUS as read
``health_screen_cfg_reg_t``  SCREEN_CFG as read and written
===========================  ==================================================

``health_run_seg_t`` summarizes a stretch of bits: ``lead`` and ``trail`` are
the lengths of the runs that begin and end it, ``longest`` its longest run,
``uniform`` is 1 when all its bits are equal, ``first_bit`` and ``last_bit``
its end bits.

14. Unit interfaces
===================

Port names follow ``source_destination_meaning``; ``_i``/``_o`` is the
direction. Unit short names: host, csr, tap, run, win (prop and scr are its
two instances), grp, alarm; ``all`` as destination is a fan-out to every
unit. All units take ``clk_i`` and ``rst_ni``. A *pulse* is high for exactly
one cycle. "Cycle c" is the cycle in which an input is presented; "in cycle
c+k" means the output is visible k cycles later (set at the k-th edge).

``puf_health_host_if``
  ``wb_*`` as in section 3; ``csr_host_en_i`` (``health_tests_t``, CTRL.EN);
  ``host_csr_req_o`` (``health_csr_req_t``; ``wr`` or ``rd`` high in the
  acceptance cycle of a legal access, combinational); ``csr_host_rdata_i``
  (combinational read data of ``host_csr_req_o.sel``). Makes every decision of
  section 9.3; ACK, ERR and read data are its flops.

``puf_health_csr``
  ``host_csr_req_i, csr_host_rdata_o, csr_host_en_o``; ``csr_all_en_o``
  (``health_tests_t``, CTRL.EN flops); ``csr_all_clear_o`` (CLEAR,
  combinational in the acceptance cycle); ``csr_alarm_en_next_o`` (the value
  CTRL.EN takes at this edge), ``csr_alarm_irq_en_next_o`` (the same for
  IRQ_ENABLE), ``csr_alarm_clear_o`` (``health_tests_t``, the 1 bits of an
  accepted ALARM write, combinational); ``csr_tap_scope_o``
  (``health_scope_t``); ``csr_run_cutoff_o[15:0]``; ``csr_prop_cfg_o`` and
  ``csr_scr_cfg_o`` (``health_win_cfg_t``; for proportion ``log2`` is
  LOG2_W - 5, words per window); ``csr_grp_repeat_o[7:0]`` (K). Read inputs:
  ``tap_csr_counts_i`` (``health_counts_t``), ``run_csr_max_run_i[15:0]``,
  ``prop_csr_stats_i`` and ``scr_csr_stats_i`` (``health_win_stats_t``),
  ``grp_csr_max_repeat_i[7:0]``, ``alarm_csr_cause_i``, ``alarm_csr_done_i``
  (``health_tests_t``), ``alarm_csr_healthy_i``, ``alarm_csr_alarm_i``.

``puf_health_tap``
  ``resp_valid_i, resp_ready_i, resp_data_i, resp_last_i, evt_valid_i,
  evt_reliable_i, evt_stage2_i``; ``csr_all_en_i``, ``csr_tap_scope_i``,
  ``csr_all_clear_i``. Outputs, flops, in cycle c+1 for a transfer in cycle c:
  ``tap_all_word_o`` (``health_word_t``; all 0 in a cycle without a word),
  ``tap_run_valid_o``, ``tap_prop_valid_o``, ``tap_grp_valid_o`` (a word
  transferred and the test's enable was 1 in cycle c), ``tap_scr_valid_o`` (an
  in-scope event and the screen enable was 1 in cycle c),
  ``tap_scr_reliable_o`` (its flag; 0 without ``tap_scr_valid_o``).
  ``tap_csr_counts_o`` (``health_counts_t``) in cycle c+2.

``puf_health_run``
  ``csr_run_en_i, csr_run_cutoff_i[15:0], csr_all_clear_i``;
  ``tap_run_valid_i, tap_run_data_i[31:0]``; ``run_alarm_fail_o``,
  ``run_alarm_window_o`` (pulses, flops); ``run_csr_max_run_o[15:0]``.
  An input in cycle c (counted when ``csr_run_en_i`` is 1 in cycles c, c+1 and
  c+2) gives its pulses in cycle c+3 and its REP_MAX_RUN update in cycle c+4.

``puf_health_window #(DATA_W)``
  ``csr_win_en_i``, ``csr_win_cfg_i`` (``health_win_cfg_t``; ``log2`` 4 .. 16
  steps per window), ``csr_all_clear_i``; ``tap_win_valid_i``,
  ``tap_win_data_i[DATA_W-1:0]`` (a step adds the number of ones of the data);
  ``win_alarm_fail_o``, ``win_alarm_window_o`` (pulses, flops; the window
  pulse at every window end); ``win_csr_stats_o`` (``health_win_stats_t``).
  An input in cycle c (counted when ``csr_win_en_i`` is 1 in cycles c, c+1 and
  c+2) gives its pulses and statistics in cycle c+3. DATA_W 1 .. 32: 32 for
  proportion, 1 for screen rate.

``puf_health_group``
  ``csr_grp_en_i, csr_grp_repeat_i[7:0], csr_all_clear_i``;
  ``tap_grp_valid_i, tap_grp_word_i`` (``health_word_t``);
  ``grp_alarm_fail_o``, ``grp_alarm_window_o`` (pulses, flops);
  ``grp_csr_max_repeat_o[7:0]``. Timing as the window unit.

``puf_health_alarm``
  ``csr_alarm_en_i``, ``csr_alarm_en_next_i``, ``csr_alarm_irq_en_next_i``,
  ``csr_alarm_clear_i`` (``health_tests_t``); ``test_alarm_fail_i``,
  ``test_alarm_window_i`` (``health_tests_t``, the four units' pulses);
  ``alarm_csr_cause_o``, ``alarm_csr_done_o`` (``health_tests_t``, flops);
  ``alarm_o``, ``healthy_o``, ``irq_o`` (flops). A pulse in cycle c shows in
  cycle c+1. At each edge, with ``en`` the current and ``en_next`` the next
  enables::

    cause_d   = fail | (cause & ~clear)
    done_d    = en & en_next & (done | window)
    alarm_d   = |cause_d
    healthy_d = (en_next != 0) & &(done_d | ~en_next) & (cause_d == 0)
    irq_d     = |(cause_d & irq_en_next)

``puf_health``
  The top: ports of section 3, wires the units; no logic of its own.

15. Integration notes and limitations
=====================================

* Connect ``resp_*`` and ``evt_*`` to the controller's ports of the same names
  (its outputs ``resp_valid_o, resp_data_o, resp_last_o, evt_*_o`` and the
  consumer's ``resp_ready``). A stream with nobody ready transfers nothing and
  the tests see nothing.
* Padding zeros of a partial last word are tested as response bits (sections
  5.1 and 5.2). Monitored programs should commit multiples of 32 bits per
  PUSH.
* The stuck test needs changing challenges (section 5.3); a program that
  repeats a challenge for a reliability check should run with it disabled or
  with K above the number of repeats.
* The monitor holds no memory of responses across a disable or reset beyond
  the statistics.
* Port timing (``flow/health/puf_health.sdc``): the Wishbone ports and
  ``rst_ni`` leave 30 % of the period to the host bus in each direction; the
  ports to other blocks of the project split the period: outputs reach their
  port by 40 % of it, inputs may arrive as late as 40 %. Every input may
  change 30 ps after the edge, every output holds for 10 ps.

16. Verification notes
======================

* Expected values come from a model of section 5 fed the same word and event
  streams; the model also predicts the edges of section 8, so a bench can
  check ``alarm_o``, ``irq_o``, ``healthy_o`` and every register cycle by
  cycle.
* Directed streams at each limit (one below, at, one above): runs of C-1, C
  and C+1 bits, also across a word boundary and across a group boundary; window
  counts PROP_LOW-1, PROP_LOW, PROP_HIGH, PROP_HIGH+1 at W = 512 and
  65,536; K-1, K and K+1 identical groups, groups differing in length only or
  in one bit, and a crafted pair of same-length groups with equal CRC-32 (a
  false match); screen windows at each limit, each scope.
* Random streams on fixed seeds with random idle cycles and back-pressure
  (``resp_ready_i`` low), words every cycle for the throughput, enables and
  CLEAR changing while words pass, every ERR case, reset in operation.

17. Test plan
=============

``make coverage`` merges the coverage data of every health bench run
(``tests/tb/health/``) and measures the RTL of ``rtl/health/puf_health.f``:
line and branch points (target 90 % each), the terms of every expression,
``assign`` statements included (target 90 %), and the cover points below,
each of which must be hit. Points left out of the figures are listed in
``tests/cover/health/exclusions.txt``, each with its reason; a point that no
run reaches stays in the figures and is printed with the reason recorded in
``tests/cover/health/misses.txt``. Verilator's FSM coverage finds no state
machine here (the block has none: its tests are counters and windows).

The cover points are bound to ``puf_health`` (``tests/cover/health/``) and
read the unit wires of section 14; the ERR class of a request is decided in
the cover module from the request and CTRL.EN by the rules of section 9.3,
independently of the host interface.

=================================  =============================================  =========
cover point                        hit when                                       section
=================================  =============================================  =========
c_fail_<test> (4)                  the test's fail pulse (rep, prop, stuck,       5, 6
                                   screen)
c_window_<test> (4)                the test's window pulse                        6
c_rep_fail_cutoff_min              a repetition fail at C = 2                     5.1
c_rep_fail_cutoff_reset            a repetition fail at the reset value C = 21    5.1
c_rep_fail_cutoff_over_word        a repetition fail at C > 32 (a run across      5.1
                                   words)
c_prop_window_w512, _w65536        a proportion window at LOG2_W 9 and 16         5.2
c_prop_count_at_low, _at_high      a window count equal to PROP_LOW, PROP_HIGH    5.2
c_prop_count_below_low,            a count one below PROP_LOW, one above          5.2
_above_high                        PROP_HIGH
c_scr_window_scope_stage1,         a screen window at SCOPE 1, 2 and 3            5.4
_stage2, _both
c_scr_window_n16, _n65536          a screen window at LOG2_N 4 and 16             5.4
c_scr_count_at_low, _at_high,      the screen count at, one below and one above   5.4
_below_low, _above_high            its limits
c_stuck_fail_k_min, _k_reset       a stuck fail at K = 2 and at K = 3             5.3
c_stuck_one_word_group             a counted word with both first and last        5.3
c_resp_stall_then_transfer         a transfer after a cycle with valid and not    4
                                   ready
c_resp_back_to_back                transfers in two consecutive cycles            4, 12
c_evt_stage1, c_evt_stage2         an event with ``evt_stage2_i`` 0 and 1         4
c_err_unmapped, _partial_write,    an ERR for each case of section 9.3            9.3
_read_only, _config_enabled,
_illegal_value
c_enable_change_in_transfer        CTRL.EN changes at a transfer edge             4
c_clear_in_transfer                CLEAR at a transfer edge                       7
c_alarm_clear_of_set_cause         an ALARM write clears a set cause              6
c_fail_with_clear                  a fail pulse in the cycle of a clear of its    6
                                   cause
c_irq_rise, c_irq_fall             ``irq_o`` rises; falls                         10
c_healthy_rise                     ``healthy_o`` rises                            6
c_healthy_fall_at_alarm            ``healthy_o`` falls as ``alarm_o`` rises       6
c_reset_in_operation               reset asserted with a test enabled             11
=================================  =============================================  =========

Gate level (``make gate``, outside CI): the synthesized netlist from the
OpenROAD flow's synth step passes every run of the top bench against the
model, and from unknown flop values reset alone makes every flop known (the
block has no RAM, so every flop has an asynchronous reset).
