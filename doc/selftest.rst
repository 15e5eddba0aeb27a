=============================================
puf_selftest built-in self-test specification
=============================================

.. contents::
   :depth: 2

1. Overview
===========

``puf_selftest`` checks the arbiter-PUF macro (its two delay chains, the
arbiters and the delay-difference test circuit) before its responses are
trusted: after reset when the strap ``selftest_auto_i`` is high, and on host
command. It needs challenges of its own choosing, which the controller's
command set cannot produce, so it sits on the macro port: the macro's inputs
pass through its multiplexer, and the macro's asynchronous outputs fan out to
the controller's synchronizers and to the self-test's own.

::

                       +---------------- puf_selftest ----------------+
  sojourn_puf          |                                              |
  puf_challenge_o ---->| ctrl_challenge_i --+                         |
  puf_delay_sel_o ---->| ctrl_delay_sel_i --+--[AND-OR mux]--> puf_*_o|----> macro inputs
  puf_launch_o ------->| ctrl_launch_i -----+      ^ select (flop)    |
                       |                                              |
  puf_r1_i .. done_i <-+------------------------------+  puf_r*_i     |<---- macro outputs
   (controller's own   |                              +--> own sync   |      (asynchronous)
    synchronizers)     +----------------------------------------------+

2. Parameters
=============

===========  =======  ================================================
parameter    default  range
===========  =======  ================================================
N_STAGES     64       multiples of 4 from 32 to 128 (the controller's)
EVAL_CYCLES  4        2 to 15 (the controller's)
===========  =======  ================================================

3. Ports of ``puf_selftest``
============================

==================  =====  ========  ========================================================
port                dir    width     meaning
==================  =====  ========  ========================================================
clk_i               in     1         the single clock (400 MHz target)
rst_ni              in     1         active-low reset, asynchronous assert, synchronous deassert
wb_cyc_i            in     1         Wishbone B4 pipelined slave, as the controller's
wb_stb_i            in     1
wb_we_i             in     1
wb_adr_i            in     12        byte address; bits [1:0] ignored
wb_dat_i            in     32
wb_sel_i            in     4
wb_dat_o            out    32        from a flop
wb_ack_o            out    1         from a flop
wb_err_o            out    1         from a flop
wb_stall_o          out    1
irq_o               out    1         from a flop
ctrl_challenge_i    in     N_STAGES  the controller's ``puf_challenge_o``
ctrl_delay_sel_i    in     1         the controller's ``puf_delay_sel_o``
ctrl_launch_i       in     1         the controller's ``puf_launch_o``
puf_challenge_o     out    N_STAGES  to the macro: one AND-OR level from the selected flops
puf_delay_sel_o     out    1         to the macro, likewise
puf_launch_o        out    1         to the macro, likewise
puf_r1_i            in     1         from the macro, asynchronous; the same nets also reach
puf_r2_i            in     1         the controller's ``puf_r*_i`` and ``puf_done_i`` directly
puf_r3_i            in     1
puf_done_i          in     1
selftest_auto_i     in     1         strap, static after reset: run the enabled tests after
                                     reset with their reset-default limits
selftest_busy_o     out    1         from a flop: the self-test owns the macro or is running
selftest_pass_o     out    1         from a flop: the last run ended with every enabled test
                                     passed
selftest_fail_o     out    1         from a flop: the last run ended with a fail or an error;
                                     taken by ``puf_keygen`` (ORed into ``alarm_i`` by the
                                     integrator) and by ``puf_auth`` (``selftest_fail_i``)
==================  =====  ========  ========================================================

``selftest_pass_o`` and ``selftest_fail_o`` are never high together; both are
low after reset and while a run is in progress.

Throughout this document "edge X" is a rising edge of ``clk_i`` and "cycle X"
the clock period that follows it, as in the controller specification
(section 4): a flop written at edge X shows its new value in cycle X.
``done_s`` is ``puf_done_i`` after the self-test's own two-flop synchronizer
(``puf_sync_2ff``, section 4.2).

4. Position and ownership of the macro port
===========================================

4.1 Multiplexer
---------------

The select is one flop, OWNER (1: the self-test drives the macro), readable
in STATUS. Each macro input is one AND-OR level::

  puf_challenge_o = (ctrl_challenge_i & ~{N_STAGES{OWNER}}) | (st_challenge_q & {N_STAGES{OWNER}})
  puf_delay_sel_o = (ctrl_delay_sel_i & ~OWNER)              | (st_delay_sel_q & OWNER)
  puf_launch_o    = (ctrl_launch_i    & ~OWNER)              | (st_launch_q    & OWNER)

``st_challenge_q`` and ``st_delay_sel_q`` are the self-test's challenge and
delay select registers, ``st_launch_q`` the launch flop of its own
``puf_eval_ctrl`` instance. The controller's outputs are flops, so the
controller's path to the macro is its flop, one AND-OR gate and the wire: its
evaluation timing (at most EVAL_CYCLES+4 cycles, the 1,040-cycle program) is
unchanged. The macro outputs are not multiplexed: ``puf_r1_i .. puf_done_i``
are the same nets that reach the controller's ``puf_r*_i, puf_done_i``.

4.2 Synchronizers
-----------------

The self-test's ``puf_eval_ctrl`` holds four ``puf_sync_2ff`` cells (r1, r2,
r3, done), exactly as the controller's: evaluations, captures, timeouts and
stuck-done checks are the controller's (controller specification, section 4).
``puf_eval_ctrl`` does not export its synchronized done, so the ownership
rule reads a fifth ``puf_sync_2ff`` on ``puf_done_i``, ``done_s``. Both sample
the same pin; after a change they may disagree for one cycle, which the rule
below tolerates (it waits for ``done_s`` low, and ``puf_eval_ctrl`` checks
its own copy at every launch).

4.3 Hand-over rule
------------------

OWNER changes only at an edge E whose preceding cycle (E-1) has
``ctrl_launch_i`` = 0, ``st_launch_q`` = 0 and ``done_s`` = 0 (the
*hand-over condition*). It rises in the ACQUIRE state (section 5.2) at the
first edge whose preceding cycle meets the condition, and falls at the end of
the run (edge R, section 5.6). Reset clears it at once (section 13). An error
caused in the cycle before the acquire edge keeps OWNER at 0.

* Acquire at edge E: OWNER, ``st_challenge_q`` (the first challenge) and
  ``st_delay_sel_q`` change at E while both launches are low; the first
  self-test launch rises at edge E+1 at the earliest, so the macro contract
  holds (challenge stable one period before launch at the flops, one period
  less the skew S at the macro: section 17).
* Release at edge R: ``st_challenge_q`` and ``st_delay_sel_q`` clear to 0 and
  OWNER falls at R; the controller's challenge and delay select, which are
  its flops, are on the macro from R on.

4.4 CONFLICT
------------

A cycle with OWNER = 1 and ``ctrl_launch_i`` = 1, while the run has no error
yet, is a *conflict*: the run stops with error CONFLICT (section 8). Its
evaluation in flight is dropped (``puf_eval_ctrl`` is zeroized in that cycle,
so its launch falls at the next edge) and no result is released (STATUS.DONE
and CAUSE stay 0, the counts read 0, ``selftest_pass_o`` stays low and
``selftest_fail_o`` rises at R). The same holds when the conflict comes after
the last evaluation, while the run waits to release the macro: the verdict is
replaced by CONFLICT.

What the controller sees. Its launch does not reach the macro (OWNER = 1), so
the macro never evaluates the controller's challenge. Its synchronizers see
the macro's done of the self-test's evaluation, if one was in flight, and
nothing otherwise. The controller therefore ends that evaluation with
MACRO_STUCK (done already high in its cycle L+1), with MACRO_TIMEOUT (done
never seen) or, if the self-test's done rises within its window, by capturing
r1..r3 of the self-test's challenge as if they were its own. The self-test
keeps the macro until the controller's launch has fallen and ``done_s`` is
low, then releases it; a controller evaluation launched after R runs on the
macro normally.

What the host must do. The controller's run that overlapped the self-test is
invalid even when it reports no error: abort it (or let it end), discard every
response word of that run, wait for ``selftest_busy_o`` low, start a new
self-test run, and start the controller's program again only after
``selftest_pass_o`` is high. The rule that avoids all of this: never start the
controller while ``selftest_busy_o`` is high, and never start a self-test
while the controller runs.

A controller that goes on launching after a conflict can also meet the
release: if its next launch rises at edge R itself, the macro sees the
challenge change and launch rise at the same edge, outside the macro contract.
The host rule above (discard that run) covers this too.

A controller launch while OWNER = 0 (the run waiting in ACQUIRE) is not a
conflict: the controller's evaluation runs on the macro and the self-test
waits for the hand-over condition.

5. Run sequence
===============

5.1 Start
---------

A run starts on a CTRL write with START = 1 accepted at edge A while the
block is idle (section 11.3 lists when such a write is refused), or, when
``selftest_auto_i`` is 1 at the first edge after reset (edge 1), as if START
had been accepted at edge 1. The request is registered (START is high in
cycle A); at edge A+1:

* ``selftest_busy_o`` rises, ``selftest_pass_o`` and ``selftest_fail_o`` fall;
* the state goes to ACQUIRE;
* ERR_CODE, ERR_TEST (to 7), CAUSE, DONE, EVAL_COUNT, every count and the
  result-valid flag clear; the challenge generator loads SEED (section 6);
* TEST_EN is captured as the run's set of tests (RUN_EN, shown in STATUS.DONE
  at the end).

STATUS.BUSY reads 1 from cycle A (the request or the run), ``selftest_busy_o``
from cycle A+1; both read 1 until the run ends at edge R.

5.2 States
----------

::

           START / auto            hand-over condition
   IDLE -------------> ACQUIRE -----------------------> RUN
    ^                    |  error, abort                  | last result (cycle V)
    |                    v                                v
    |   edge R        RELEASE <---- edge V+3 ----------- DRAIN (cycles V+1, V+2)
    +----------------- (waits for OWNER = 0 or the       ^ error, abort, conflict
                        hand-over condition)    <--------+-- from RUN and DRAIN

==========  =========  ==========================================================
state       OWNER      what happens
==========  =========  ==========================================================
IDLE        0          nothing; the macro is the controller's
ACQUIRE     0          waits for the hand-over condition (4.3)
RUN         1          evaluations of the enabled tests, back to back (5.3, 5.4)
DRAIN       1          the last result passes the counting pipeline (section 7.1)
RELEASE     1 or 0     waits to hand the macro back; ends the run at edge R
==========  =========  ==========================================================

5.3 Evaluation schedule
-----------------------

Evaluations use the controller's macro schedule (controller specification,
section 4): launch rises at edge L, ``puf_eval_ctrl`` sees the synchronized
done first in cycle L+k (2 <= k <= EVAL_CYCLES+1), launch falls at edge L+k+1
and the result r1..r3 is valid in cycle V = L+k+1. Then:

* edge V+1: the result is registered into the counting pipeline (section
  7.1); ``st_challenge_q`` and ``st_delay_sel_q`` take the values of the next
  evaluation of the run (section 5.4), if any;
* cycle V+1: the evaluation request is high; ``puf_eval_ctrl`` is ready (two
  low cycles of return to zero);
* edge V+2 = L+k+3: the next launch.

An evaluation therefore takes k+3 cycles from launch to launch, at most
EVAL_CYCLES+4, with no idle cycle: the request is high in every RUN cycle in
which no evaluation is outstanding, between the evaluations of one test and
between tests alike. At most one evaluation is outstanding. The first launch
of a run comes at edge E+1 after the acquire edge E.

The *latency* of an evaluation is its k, the first cycle after the launch edge
in which the synchronized done reads 1 (equivalently, the result is valid k+1
cycles after the launch edge). A done that reaches the first synchronizer
flop within the first period after the launch edge gives k = 2; one that
reaches it just before the EVAL_CYCLES-th edge gives k = EVAL_CYCLES+1.

5.4 Tests and their evaluations
-------------------------------

The enabled tests run in the fixed order TIMING, BIAS, CONSISTENCY, DELAY,
STAGE (bits 0 .. 4 of every per-test field); a disabled test is skipped and
takes no challenge. ``next()`` is the next challenge of the generator
(section 6), ``e_i`` the vector with only bit i set, dsel the delay select
(0: delay 10, 1: delay 12), K_T .. K_S the sample counts of the tests
(section 11.2). The evaluations of one run, in order::

  if TIMING:  for d in 0, 1:            for p in 0 .. K_T-1:  eval(next(), dsel = d)
  if BIAS:                              for p in 0 .. K_B-1:  eval(next(), dsel = 0)
  if CONSIS:                            for p in 0 .. K_C-1:  eval(next(), dsel = p mod 2)
  if DELAY:                             for p in 0 .. K_D-1:  c = next()
                                                              eval(c, dsel = 0); eval(c, dsel = 1)
  if STAGE:   for i in 0 .. N_STAGES-1: for p in 0 .. K_S-1:  c = next()
                                                              eval(c, dsel = 0); eval(c ^ e_i, dsel = 0)

A run with every test enabled at the reset values takes
2 x 16 + 1,024 + 1,024 + 2 x 1,024 + 2 x 1,024 x N_STAGES evaluations:
135,200 at N_STAGES = 64, about 1.08 million cycles (2.7 ms at 400 MHz) at
the slowest legal macro timing.

5.5 Stopping a run
------------------

An error (section 8: a macro timeout or stuck done, CONFLICT, ABORT) in
ACQUIRE, RUN, DRAIN or RELEASE, with no error latched yet in the run, latches
at the edge after the cycle that causes it (the *latch edge*); at that edge
the state goes to RELEASE (it stays there when already in it). Results valid
in the cycle of the error or later are not taken. Only the first error of a
run is kept.

5.6 End of the run (edge R)
---------------------------

The state enters RELEASE at edge V+3 after the last evaluation (V its result
cycle), or at the latch edge of an error. R is the first edge after entering
RELEASE whose preceding cycle has OWNER = 0 or meets the hand-over condition;
after a healthy last evaluation (done low again one period after launch fell),
R = V+4. An error that latches at the edge that would be R moves R one edge
later (further if ``ctrl_launch_i`` is high in the cycle after the latch edge:
R waits for the hand-over condition); the run ends with that error. At edge R:

* OWNER falls (when high), ``st_challenge_q`` and ``st_delay_sel_q`` clear,
  the state goes to IDLE;
* ``selftest_busy_o`` falls and exactly one of ``selftest_pass_o`` (no error,
  CAUSE = 0) and ``selftest_fail_o`` (an error, or CAUSE != 0) rises; both
  hold until the next run starts (or reset);
* without an error: the result-valid flag sets (STATUS.DONE = RUN_EN, CAUSE
  and the counts become readable) and IRQ_STATUS.DONE sets;
* with an error: nothing of the run becomes readable; IRQ_STATUS.ERROR was set
  at the latch edge.

If ``done_s`` stays high after the run's last launch (a macro whose done is
stuck high), RELEASE does not end: the block keeps the macro, as the hand-over
rule demands, ``selftest_busy_o`` stays high and neither pass nor fail rises;
the error MACRO_STUCK (section 8) and its interrupt tell the host. The
controller could not use such a macro either (its stuck-done check fails
every evaluation). Integrators therefore take ``selftest_busy_o |
selftest_fail_o`` as "not trusted" (section 17).

6. Challenge generator
======================

A Fibonacci LFSR of 127 bits with the characteristic polynomial
``p(x) = x^127 + x^63 + 1`` gives a bit sequence s(0), s(1), ...:

* s(0) .. s(126) are SEED bits 0 .. 126 (SEED0 bit 0 is s(0), SEED3 bit 30 is
  s(126); SEED3 bit 31 is not stored);
* s(t) = s(t-127) XOR s(t-64) for t >= 127.

The trinomial is irreducible (x^(2^127) = x mod p(x), checked by 127
squarings), and 2^127 - 1 is prime, so it is primitive: every non-zero seed
gives the full period 2^127 - 1. An all-zero SEED would give only zeros;
START is refused then (section 11.3).

Challenge j of a run (j = 0, 1, ... counted over the whole run, every test
that takes ``next()`` included) is the next N_STAGES bits of the sequence,
challenge bit b being::

  c_j(b) = s(127 + N_STAGES * j + b),   b = 0 .. N_STAGES-1

Bit b drives macro stage b (``puf_challenge_o[b]``). The generator holds the
last 127 sequence bits, W = s(m) .. s(m+126), and computes the N_STAGES new
bits of a step in one cycle (each bit is one or two XOR levels deep, since
N_STAGES <= 128 < 2 x 64). It restarts from SEED at every run, so a run is
reproducible from SEED, TEST_EN and the K fields alone.

7. Tests
========

7.1 Counting pipeline
---------------------

For an evaluation with its result valid in cycle V (r1, r2, r3 as captured by
``puf_eval_ctrl``):

======  ==============================================================================
edge    update
======  ==============================================================================
V+1     the result, its latency k, its test, delay select, pair phase and stage are
        registered; EVAL_COUNT + 1
V+2     the test's counts; for the second evaluation of the last pair of a stage, the
        stage's RESULT word is written and the stage judged (7.6)
V+3     after the last evaluation of a test: the test's verdict (its CAUSE bit)
======  ==============================================================================

A result is *screen-reliable* (``rel``) when r1 = r2 = r3. Counts are cleared
at the start of a run. Every count is at most K (13 bits), the latencies are
5 bits. The verdicts and counts become readable at edge R of a run without
error (section 5.6).

7.2 TIMING
----------

K_T evaluations at delay select 0, then K_T at delay select 1 (section 5.4).
Counts: LAT_MIN_SEEN (smallest latency k, 31 before the first), LAT_MAX_SEEN
(largest, 0 before the first), over all 2 K_T evaluations. Fails (CAUSE bit 0)
when ``LAT_MIN_SEEN < LAT_MIN`` or ``LAT_MAX_SEEN > LAT_MAX``. A timeout or a
stuck done in any test is an error that stops the run (section 8), not a fail;
TIMING runs first so that a macro with broken timing stops the run before the
other tests take its outputs.

7.3 BIAS
--------

K_B evaluations at delay select 0. Count ONES = number of results with
r1 = 1. Fails (bit 1) when ``ONES < BIAS_LOW`` or ``ONES > BIAS_HIGH`` (the
limits are inclusive: ONES = BIAS_LOW passes).

7.4 CONSISTENCY
---------------

K_C evaluations, the delay select alternating 0, 1, 0, ... Count BAD = number
of results whose triple is impossible. Fails (bit 2) when
``BAD > CONS_MAX``.

Which triples cannot occur. r2 and r3 are the decisions with the delay offset D
on one path and on the other (controller specification, section 17.1): with t
the delay difference of one evaluation, r1 = (t > 0), r2 = (t + D > 0),
r3 = (t - D > 0), D > 0. The three thresholds are ordered, -D < 0 < D, so the
decisions are monotone, r3 <= r1 <= r2, whatever t:

===========  ============  ============  ==========================
t            r1 r2 r3      screen        possible
===========  ============  ============  ==========================
t > D        1  1  1       reliable      yes
0 < t <= D   1  1  0       unreliable    yes
-D < t <= 0  0  1  0       unreliable    yes
t <= -D      0  0  0       reliable      yes
===========  ============  ============  ==========================

The other four, (r1, r2, r3) = (0,0,1), (0,1,1), (1,0,0) and (1,0,1), cannot
occur for any t: each has r3 > r1 or r1 > r2. In logic::

  bad = (r1 & ~r2) | (r3 & ~r1)

In the delay model all three decisions come from one t per evaluation, so a
healthy macro gives BAD = 0 exactly; the reset limit is 0. Swapped r2/r3
lines give (1,0,1) for 0 < t <= D and (0,0,1) for -D < t <= 0, a stuck-at-0
r2 gives (1,0,x) whenever t > 0, a stuck-at-1 r3 gives (0,x,1) whenever
t <= 0 (section 10).

7.5 DELAY
---------

K_D challenges, each evaluated at delay select 0 and then at delay select 1.
Counts: UNREL0 and UNREL1, the screen-unreliable results (``~rel``) at delay
select 0 and 1. Fails (bit 3) when any of

* ``UNREL0 < DELAY_LOW`` or ``UNREL0 > DELAY_HIGH``,
* ``UNREL1 < DELAY_LOW`` or ``UNREL1 > DELAY_HIGH``,
* ``UNREL1 < UNREL0 + DELAY_MARGIN`` (14-bit sum, no wrap).

A longer offset marks more evaluations unreliable: the screen flags t with
``|t| <= D``, so UNREL1 - UNREL0 counts (up to noise) the challenges with
``10 < |t| <= 12``. A stuck delay select makes the two counts equal up to noise.

7.6 STAGE
---------

For every stage i from 0 to N_STAGES-1, K_S pairs: a new challenge c at delay
select 0, then c XOR e_i at delay select 0. For stage i:

* PAIRS(i) = pairs whose two results are both screen-reliable;
* FLIPS(i) = those of them whose r1 differ.

At the second evaluation of the last pair of stage i (edge V+2) the word
``RESULT[i] = {PAIRS(i), FLIPS(i)}`` is written into the result RAM and the
stage is judged: it *fails* when ``i >= STAGE_FIRST`` and
``FLIPS(i) < STAGE_FLOOR``. Counts: FAILED (number of failing stages) and
FIRST_FAILED (the smallest failing i, 0xFF when none). The test fails (bit 4)
when FAILED != 0.

Why the floor has a first stage, and why it is 1. In the additive model
(controller specification, section 17.1), dt = sum of w(l) phi(l) for l = 0 ..
n, and bit i enters phi(l) only for l <= i. Split dt = A_i + B_i with
A_i = sum over l <= i and B_i = sum over l > i of w(l) phi(l). Flipping bit i
negates A_i only: dt' = B_i - A_i. Without noise

* r1 flips when ``|A_i| > |B_i|``;
* both evaluations are screen-reliable (``|dt| > D`` and ``|dt'| > D``) *and* r1 flips
  exactly when ``|A_i| - |B_i| > D``.

Over random challenges of one chip, A_i and B_i are close to Gaussian with
variances S_i = sum of w(l)^2 for l <= i and S - S_i (S over all n+1
weights); over chips S_i is about i+1 and S - S_i about n-i. The raw flip
probability is (2/pi) arctan(sqrt(S_i / (S - S_i))): it grows with the number
of stage terms the bit crosses (i+1, the stages from the launch end up to
stage i) and falls with the number of stages after it. The screen-reliable
flip probability ``q_i = P(|A_i| - |B_i| > D)`` needs ``|A_i| > D``, which is rare
while sqrt(i+1) is small against D = 10. Averaged over 2,000 chips of the
model at n = 64 (D = 10, numerical integration of the Gaussian form, checked
against counts of the delay model):

========  ======  ======  ======  ======  ======  ======  ======  ======  ======
stage i   0       7       15      23      31      39      47      55      63
========  ======  ======  ======  ======  ======  ======  ======  ======  ======
raw flip  0.062   0.220   0.327   0.414   0.494   0.572   0.658   0.760   0.935
q_i       0.0000  0.0003  0.0029  0.0105  0.0236  0.0426  0.0695  0.1075  0.1833
========  ======  ======  ======  ======  ======  ======  ======  ======  ======

A stage whose challenge bit has no effect makes c and c XOR e_i the same
challenge: two screen-reliable results of it cannot differ in r1 (that needs
noise of 2D = 20 units against sigma 0.75), so FLIPS(i) = 0 exactly. Any floor
of 1 or more catches it, and the smallest floor, 1, gives the fewest false
fails; the position dependence is carried by STAGE_FIRST instead: stages below
it cannot be told from a dead stage in K_S pairs on every healthy chip (a chip
with small w(0) .. w(i) has q_i near 0), so they are measured and reported but
not judged. The reset value of STAGE_FIRST is the smallest first stage whose
false-fail probability (section 9) stays near 1e-5 per run at K_S = 1,024.

7.7 Result RAM
--------------

One ``puf_ram_1r1w`` of N_STAGES words of 32 bits: word i = RESULT[i],
[12:0] FLIPS(i), [28:16] PAIRS(i), other bits 0. Only the STAGE test writes
it (one write per stage); its read port belongs to the host (window RESULT,
section 11.2), readable after a run without error that had STAGE enabled.
The array is not reset; nothing of it is visible until a run has written it
(section 11.4).

8. Errors
=========

====  =============  ===============================================  ========================
code  name           cause                                            latch edge
====  =============  ===============================================  ========================
0     NONE
1     MACRO_TIMEOUT  ``puf_eval_ctrl``: done not seen by cycle        X+1, X = L+EVAL_CYCLES+2
                     L+EVAL_CYCLES+1                                  (its error strobe)
2     MACRO_STUCK    ``puf_eval_ctrl``: done already high in cycle    X+1, X = L+2;
                     L+1; or 4 consecutive busy cycles with both      or the edge ending the
                     launches low and ``done_s`` high                 4th such cycle
3     CONFLICT       ``ctrl_launch_i`` high while OWNER = 1 (4.4)     C+1 (C the cycle)
4     ABORTED        CTRL write with ABORT = 1 while busy             A+1 (A its acceptance)
====  =============  ===============================================  ========================

* Several in one cycle: ABORTED, then CONFLICT, then MACRO_STUCK, then
  MACRO_TIMEOUT. Only the first error of a run latches (section 5.5).
* At the latch edge: ERR_CODE and ERR_TEST latch (until the next run),
  IRQ_STATUS.ERROR sets, the state goes to RELEASE. In the cycle that causes
  a CONFLICT, an ABORT or the stuck-done count, ``puf_eval_ctrl`` is zeroized
  (an evaluation in flight drops its launch at the next edge; one requested in
  that cycle is not launched).
* ERR_TEST is the test of the evaluation launched or about to be launched in
  the cycle that causes the error, in RUN (in a result-valid cycle, the test
  of that result); 7 in ACQUIRE, DRAIN and RELEASE.
* The stuck-done count runs in ACQUIRE, RUN, DRAIN and RELEASE; any cycle with
  a launch high or ``done_s`` low restarts it. After a healthy evaluation it
  reaches at most 2 (done falls within one period after launch), so 4 is
  never a healthy macro. It lets a run that finds done stuck high before
  acquiring the macro end at once (OWNER is still 0) instead of waiting.
* A fail (CAUSE) is not an error: the run goes on with the next test.

9. Reset-default configuration
==============================

The reset values run every test (TEST_EN = 0x1F) and are the limits that
``selftest_auto_i`` uses. They were sized on the delay model (controller
specification, section 17.1: Gaussian stage weights of sigma 1,
``sigma_noise`` = 0.7506, delays 10 and 12) by a throwaway program that called
the model's delay functions over the challenge sequence of section 6 with the
reset SEED: per chip (``chip_seed`` 0x5E1F0000 + c) the counts of each test;
for STAGE also the numerical integration of q_i above over the chip's own
weights, so that tail probabilities below 1e-4 come from 20,000 chips
without simulating each pair.

==============  ======================  =====================================================
register        reset value             chosen from (N_STAGES = 64 unless said)
==============  ======================  =====================================================
TIMING_CFG      K_T = 16, LAT_MIN = 2,  the macro contract: every k it allows passes; a done
                LAT_MAX EVAL_CYCLES+1   later than the contract is a timeout (section 8)
BIAS_CFG        K_B = 1,024
BIAS_LIMIT      [256, 768]              ONES over 20,000 chips: mean 512, sd 53 (the model's
                                        w(n) is an arbiter offset of sigma 1), range 321 .. 733;
                                        the bounds are 4.8 sd out (about 2e-6 two-sided)
CONS_CFG        K_C = 1,024
CONS_LIMIT      0                       BAD is 0 for every healthy chip (section 7.4)
DELAY_CFG       K_D = 1,024, MARGIN 32  UNREL1 - UNREL0 over 20,000 chips: mean 80, sd 10.6,
                                        smallest 40 (MARGIN 4.5 sd below the mean); with the
                                        delay select stuck: mean 0, sd 6.3, largest 20 in
                                        5,000 chips (MARGIN 5 sd above)
DELAY_LIMIT     [256, 1016]             UNREL0 632 .. 947, UNREL1 724 .. 993 over 20,000
                                        chips; the bounds catch a screen that never or always
                                        fires
STAGE_CFG       K_S = 1,024, FLOOR 1,   FIRST = min(N_STAGES-1, 38 + N_STAGES/8) (46 at 64):
                FIRST (formula)         false fail 9e-6 per run already at FIRST 45 (20,000
                                        chips at 64); below 1e-5 at 96 (FIRST 50) and 128
                                        (FIRST 54)
SEED0 .. SEED3  0x9E37_79B9,            any non-zero value; these are fixed so that every
                0x7F4A_7C15,            chip runs the same challenges after reset
                0xF39C_C060,
                0x5CED_C834
==============  ======================  =====================================================

Estimated false-fail rate of a reset-default run of a healthy chip at
N_STAGES = 64: about 1e-5 per run, dominated by STAGE; at N_STAGES = 128
below that. As a direct check, the BIAS, DELAY and STAGE verdicts of the
reset configuration were computed by the same program for 3,000 further
chips at N_STAGES = 64 (``chip_seed`` 0x77770000 + c, random challenges):
none failed. The delay offsets 10 and 12 are matched to a chain of about 64
stages; at fewer stages the chip's delay spread (sigma about sqrt(n+1)) falls
toward the offsets, most evaluations become unreliable and the defaults lose
their margin: at N_STAGES = 48 the DELAY difference has mean 69, sd 12.8
(smallest 10 in 5,000 chips), and at N_STAGES = 32 mean 47, sd 15.9, and
STAGE judges only stage 31 (about 5e-5 false fails). An integrator of a chain
shorter than 64 stages programs limits from characterization before a
host-started run and does not rely on the strap with the defaults.

10. Faults and the tests that catch them
========================================

Each fault as a knob of the macro model; the counts are from the figures of
section 9 at N_STAGES = 64 and the reset configuration.

=============================  ==============================  ==============================================
fault                          caught by (reset limits)        the other tests
=============================  ==============================  ==============================================
stage i's challenge bit has    STAGE: FLIPS(i) = 0 < FLOOR,    TIMING, BIAS, CONSISTENCY, DELAY pass; a stage
no effect                      for i >= STAGE_FIRST            below STAGE_FIRST is not caught by any test
r2 and r3 swapped              CONSISTENCY: BAD about 0.78 K   TIMING, BIAS, DELAY, STAGE pass (the screen
                                                               flag r1 = r2 = r3 is unchanged)
r2 stuck at 0                  CONSISTENCY: BAD about K/2      STAGE fails (reliable only for t <= 0: no
                                                               flips), DELAY fails (no difference); TIMING,
                                                               BIAS pass
r3 stuck at 1                  CONSISTENCY: BAD about K/2      as r2 stuck at 0, mirrored
r2 stuck at 1                  STAGE: reliable only for t > D  CONSISTENCY passes (no impossible triple);
                               (all results 1), no flips in    DELAY may pass (UNREL1 - UNREL0 about 40
                               any stage                       against MARGIN 32); TIMING, BIAS pass
r3 stuck at 0                  STAGE, as r2 stuck at 1         as r2 stuck at 1
delay select stuck             DELAY: UNREL1 - UNREL0 about    TIMING, BIAS, CONSISTENCY pass; STAGE passes
                               0 < MARGIN                      when stuck at 0 and may fail when stuck at 1
                                                               (its pairs then see D = 12)
arbiter offset o (t + o in     BIAS: ONES leaves [256, 768]    CONSISTENCY passes; DELAY, STAGE usually
all three decisions)           for o >= 8 or o <= -8 on 99 %   pass; smaller offsets stay within the spread
                               of chips (ONES mean 858 at 8)   of healthy chips
offset o on arbiter 1 only     BIAS as above; for o beyond     TIMING, DELAY, STAGE pass (the screen flag
                               +-D also CONSISTENCY (1,0,0)    does not change while o is within +-D)
                               or (0,1,1)
done late (after the           TIMING: error MACRO_TIMEOUT at  no other test runs; ``selftest_fail_o`` at R
EVAL_CYCLES-th edge)           its first evaluation
done late within the window    TIMING only if the host sets    all pass at the reset limits
                               LAT_MAX below EVAL_CYCLES+1
done never                     TIMING: error MACRO_TIMEOUT     no other test runs
done stuck high                MACRO_STUCK in ACQUIRE (the     no test runs; the run ends at once (OWNER 0)
                               stuck-done count) or at the
                               first launch
=============================  ==============================  ==============================================

"The first evaluation" is that of the first enabled test; a timing fault
stops whichever test runs first.

11. Host interface and register map
===================================

11.1 Wishbone
-------------

32-bit Wishbone B4 pipelined slave, as the controller's. A request is
accepted in a cycle with ``cyc & stb & !stall``; every accepted request gets
exactly one ACK or ERR, registered, in the cycle after acceptance, in order;
back-to-back requests at full rate. ``wb_stall_o`` is high only in the first
cycle of a read of RESULT[i], i < N_STAGES, while idle: the synchronous RAM
needs that cycle to present the word, and the request is accepted in the next
cycle (the stall cycle is repeated if the address changed under it).
``wb_dat_o`` is a flop: the read data of an ACKed read, 0 otherwise. A read
accepted at edge A returns the values of the cycle ending at A; a write takes
effect at its acceptance edge. Every write must be a full word
(``sel = 4'hF``); reads ignore ``sel``.
Bits not listed as fields read 0 and ignore writes. ``wb_adr_i`` is a byte
address; bits [1:0] are ignored.

11.2 Registers
--------------

RW* marks the configuration: writable only while STATUS.BUSY reads 0.
K fields are LOG2_K, K = 2^LOG2_K, legal 4 .. 12 (K = 16 .. 4,096).

======  ============  ======  ===============================================  ================
offset  name          access  fields                                           reset
======  ============  ======  ===============================================  ================
0x000   ID            RO      0x5354_0100 ("ST", version 1.0)                  0x5354_0100
0x004   PARAM         RO      [7:0] N_STAGES, [15:8] EVAL_CYCLES               parameters
0x010   CTRL          W       [0] START, [1] ABORT; reads 0                    0
0x014   STATUS        RO      [0] BUSY, [1] PASS, [2] FAIL, [3] OWNER,         0x0000_0700
                              [7:4] ERR_CODE, [10:8] ERR_TEST, [20:16] CAUSE,
                              [28:24] DONE
0x018   IRQ_STATUS    RW1C    [0] DONE, [1] ERROR (write 1 clears)             0
0x01C   IRQ_ENABLE    RW      [1:0]                                            0
0x020   TEST_EN       RW*     [4:0] TIMING, BIAS, CONSISTENCY, DELAY, STAGE    0x1F
0x024   EVAL_COUNT    RO      [23:0] results taken since the run's start       0
0x030   SEED0         RW*     s(0) .. s(31)                                    0x9E37_79B9
0x034   SEED1         RW*     s(32) .. s(63)                                   0x7F4A_7C15
0x038   SEED2         RW*     s(64) .. s(95)                                   0xF39C_C060
0x03C   SEED3         RW*     [30:0] s(96) .. s(126); [31] reads 0             0x5CED_C834
0x040   TIMING_CFG    RW*     [3:0] LOG2_K, [12:8] LAT_MIN, [20:16] LAT_MAX    LOG2_K 4, LAT_MIN
                                                                               2, LAT_MAX
                                                                               EVAL_CYCLES+1
0x044   BIAS_CFG      RW*     [3:0] LOG2_K                                     10
0x048   BIAS_LIMIT    RW*     [12:0] LOW, [28:16] HIGH                         256, 768
0x04C   CONS_CFG      RW*     [3:0] LOG2_K                                     10
0x050   CONS_LIMIT    RW*     [12:0] MAX                                       0
0x054   DELAY_CFG     RW*     [3:0] LOG2_K, [28:16] MARGIN                     10, 32
0x058   DELAY_LIMIT   RW*     [12:0] LOW, [28:16] HIGH (both UNREL counts)     256, 1016
0x05C   STAGE_CFG     RW*     [3:0] LOG2_K, [14:8] FIRST, [28:16] FLOOR        10, min(N_STAGES
                                                                               -1, 38 +
                                                                               N_STAGES/8), 1
0x060   TIMING_COUNT  RO      [4:0] LAT_MIN_SEEN, [12:8] LAT_MAX_SEEN          0
0x064   BIAS_COUNT    RO      [12:0] ONES                                      0
0x068   CONS_COUNT    RO      [12:0] BAD                                       0
0x06C   DELAY_COUNT   RO      [12:0] UNREL0, [28:16] UNREL1                    0
0x070   STAGE_COUNT   RO      [7:0] FAILED, [15:8] FIRST_FAILED                0
0x800   RESULT[i]     RO      i < N_STAGES at 0x800 + 4 i: [12:0] FLIPS(i),    array not reset
                              [28:16] PAIRS(i)
======  ============  ======  ===============================================  ================

STATUS fields:

* BUSY: a run requested or in progress, from cycle A of the START (or auto)
  request to edge R. ``selftest_busy_o`` is the same one cycle later at the
  start and equal at R.
* PASS, FAIL: ``selftest_pass_o``, ``selftest_fail_o``. OWNER: the select flop.
* ERR_CODE (section 8), ERR_TEST (0 .. 4 the test, 7 none); reset ERR_TEST 7.
* CAUSE: the fail causes, DONE: RUN_EN, both as 0 unless the last run ended
  without error (the result-valid flag, section 5.6).

CTRL: while idle, START = 1 starts a run (ABORT is ignored) unless refused
(11.3); ABORT alone does nothing. While busy: START = 1 is refused;
otherwise ABORT = 1 stops the run (ABORTED). START and ABORT reach the
sequencer in cycle A, after the acceptance edge A.

11.3 Wishbone ERR cases
-----------------------

An ERR has no effect at all. A request is answered with ERR when it is:

* to an unmapped address: holes in 0x000 .. 0x07C, 0x080 .. 0x7FC, RESULT
  words at or above N_STAGES, everything from 0x800 + 4 N_STAGES up;
* a write with ``sel != 4'hF``;
* a write to a read-only register (ID, PARAM, STATUS, EVAL_COUNT, the counts,
  RESULT);
* a write to a configuration register (RW*) while BUSY: the whole
  configuration, of running tests and of tests still to come, is frozen for
  the run, so that a run evaluates one configuration;
* a write whose LOG2_K field is outside 4 .. 12 (other fields are not checked);
* a CTRL write with START = 1 while BUSY, or while TEST_EN = 0, or while
  s(0) .. s(126) are all zero;
* a read of RESULT while BUSY.

Reads of other mapped registers never answer ERR; no read has a side effect.

11.4 What reads return
----------------------

TIMING_COUNT, BIAS_COUNT, CONS_COUNT, DELAY_COUNT and STAGE_COUNT read 0
unless their test's bit of STATUS.DONE is 1; RESULT reads 0 unless
STATUS.DONE bit 4 is 1. A run ended by an error therefore releases no
count; the RAM array keeps its last contents but shows them only after a run
without error with STAGE enabled has rewritten every word. EVAL_COUNT is
always readable (it holds no response information).

12. Interrupt
=============

``irq_o`` is a flop: the OR of ``IRQ_STATUS & IRQ_ENABLE`` computed from the
next-state values, so it rises at the edge at which a cause sets (DONE at R of
a run without error, ERROR at the latch edge of an error) or at the
IRQ_ENABLE write that unmasks a set cause, and falls at the edge of the write
that clears or masks the last enabled cause. A cause set in the same cycle as
its clear stays set.

13. Reset and zeroization
=========================

``rst_ni`` low resets every flop: OWNER to 0, so the macro inputs follow the
controller at once (a reset mid-run returns the macro to the controller), the
state to IDLE, ``selftest_busy_o``, ``selftest_pass_o``, ``selftest_fail_o``
and ``irq_o`` low, the configuration to the values of section 11.2, counts,
status and IRQ cleared, ``puf_eval_ctrl`` idle with its launch low. The
result RAM array keeps its contents and shows none of them (11.4). The
integrator asserts the controller's and the self-test's resets together; if
only the self-test is reset while it has a launch high, the macro sees its
launch fall (or the controller's launch) at the reset, outside the macro
contract, and the next evaluation of either block must be treated with
suspicion.

The self-test evaluates challenges from a seed the host can read, and only
aggregate counts leave it. Its pipeline registers hold a result only in the
cycles it passes (they load 0 otherwise); the first result of a pair is held
until the pair's second result and cleared after it; ``st_challenge_q`` clears
at R.

14. Performance
===============

* One evaluation every k+3 cycles, at most EVAL_CYCLES+4, with no idle cycle
  between evaluations of a test or between tests (section 5.3).
* The controller's path to the macro: its flops, one AND-OR level (4.1).
* 400 MHz on ASAP7 at the slow corner (2.5 ns; a 32-bit add takes 1.1 ns):
  the generator's step is at most two XOR levels and a multiplexer; counts are
  13 bits, the latency 5 bits; each count is updated from registered results
  and compared with its limits a cycle later, from flops; every output of the
  block except the three multiplexed macro inputs and ``wb_stall_o`` is a
  flop.
* Run time at the reset configuration, N_STAGES = 64: 135,200 evaluations, at
  most about 1.08 million cycles.

15. Shared definitions (``rtl/selftest/puf_selftest_pkg.sv``)
=============================================================

``puf_selftest_pkg`` holds the fixed widths (ST_COUNT_W = 13 for counts and
limits, ST_LAT_W = 5, ST_LOG2K_W = 4, ST_EVALS_W = 24, ST_SEED_W = 127), the
register offsets (``ST_ADDR_*``), reset values and legal ranges of section
11.2, the test indices, the error enum ``st_err_e`` (section 8), the state
enum ``st_state_e`` and the packed structs that cross unit boundaries:

===================  ===========================================================
type                 fields (first field is the most significant)
===================  ===========================================================
``st_tests_t``       stage, delay, cons, bias, timing (bit 0)
``st_cfg_t``         the configuration registers of 11.2 (TEST_EN, SEED, the K,
                     limit and margin fields)
``st_eval_tag_t``    test index, dsel, second (of a pair), stage index, last of
                     a stage, last of a test
``st_counts_t``      every count of 11.2
``st_status_t``      the STATUS fields that the sequencer and counting units drive
``st_csr_req_t``     wr, rd, sel (``st_csr_sel_e``), wdata[31:0]
===================  ===========================================================

16. Unit interfaces
===================

Unit short names: host, csr, seq, lfsr, cnt, mux, eval (``puf_eval_ctrl``),
ram (``puf_ram_1r1w``). All units take ``clk_i`` and ``rst_ni``.

``puf_selftest_host_if #(N_STAGES)``
  ``wb_*``; ``csr_host_busy_i`` (STATUS.BUSY), ``csr_host_start_ok_i``
  (TEST_EN != 0 and SEED non-zero), ``csr_host_stage_done_i`` (STATUS.DONE
  bit 4); ``host_csr_req_o`` (``st_csr_req_t``, a legal register access in its
  acceptance cycle), ``csr_host_rdata_i``; ``host_ram_rd_en_o``,
  ``host_ram_rd_addr_o``, ``ram_host_rdata_i``. Makes every ERR decision of
  11.3 and the stall; ACK, ERR and read data are its flops.

``puf_selftest_csr #(N_STAGES, EVAL_CYCLES)``
  ``host_csr_req_i, csr_host_rdata_o, csr_host_busy_o, csr_host_start_ok_o,
  csr_host_stage_done_o``; ``selftest_auto_i``; ``csr_seq_start_o,
  csr_seq_abort_o`` (flops, cycle A); ``csr_all_cfg_o`` (``st_cfg_t``);
  ``seq_csr_status_i`` (``st_status_t``), ``seq_csr_done_i`` (edge R of a run
  without error), ``seq_csr_error_i`` (latch edge); ``cnt_csr_cause_i``
  (``st_tests_t``), ``cnt_csr_counts_i`` (``st_counts_t``),
  ``seq_csr_evals_i``; ``irq_o``.

``puf_selftest_lfsr #(N_STAGES)``
  ``seq_lfsr_load_i`` (window = SEED), ``csr_lfsr_seed_i[126:0]``,
  ``seq_lfsr_step_i`` (take the next challenge); ``lfsr_seq_chal_o`` (the next
  challenge, combinational from the window).

``puf_selftest_seq #(N_STAGES, EVAL_CYCLES)``
  ``csr_seq_start_i, csr_seq_abort_i, csr_all_cfg_i``; ``seq_csr_status_o,
  seq_csr_done_o, seq_csr_error_o, seq_csr_evals_o``; ``seq_lfsr_load_o,
  seq_lfsr_step_o, lfsr_seq_chal_i``; ``seq_eval_req_valid_o,
  eval_seq_req_ready_i, eval_seq_result_valid_i, eval_seq_error_i,
  eval_seq_err_code_i, eval_seq_launch_i``, ``seq_eval_zeroize_o``;
  ``seq_cnt_start_o`` (clear the counts), ``seq_cnt_take_o`` (a result is taken
  in this cycle), ``seq_cnt_tag_o`` (``st_eval_tag_t``), ``seq_cnt_latency_o``;
  ``cnt_seq_cause_i`` (``st_tests_t``); ``ctrl_seq_launch_i``,
  ``puf_seq_done_i`` (asynchronous, through its own ``puf_sync_2ff``);
  ``seq_mux_owner_o``, ``seq_mux_challenge_o``, ``seq_mux_delay_sel_o``
  (flops); ``selftest_busy_o, selftest_pass_o, selftest_fail_o`` (flops).

``puf_selftest_count #(N_STAGES)``
  ``seq_cnt_start_i, seq_cnt_take_i, seq_cnt_tag_i, seq_cnt_latency_i``,
  ``eval_cnt_result_i`` (``puf_eval_result_t``), ``csr_all_cfg_i``;
  ``cnt_seq_cause_o`` (flops, edge V+3), ``cnt_csr_counts_o``;
  ``cnt_ram_wr_en_o, cnt_ram_wr_addr_o, cnt_ram_wr_data_o``.

``puf_selftest_mux #(N_STAGES)``
  ``seq_mux_owner_i``, ``ctrl_challenge_i, ctrl_delay_sel_i, ctrl_launch_i``,
  ``seq_mux_challenge_i, seq_mux_delay_sel_i, eval_mux_launch_i``;
  ``puf_challenge_o, puf_delay_sel_o, puf_launch_o``: the AND-OR of 4.1,
  nothing else.

``puf_selftest``
  The top: ports of section 3, wires the units; no logic of its own.

17. Integration notes
=====================

* Connect the controller's ``puf_challenge_o, puf_delay_sel_o, puf_launch_o``
  to ``ctrl_challenge_i, ctrl_delay_sel_i, ctrl_launch_i`` and the self-test's
  ``puf_*_o`` to the macro; connect the macro's r1, r2, r3 and done nets both
  to the controller's and to the self-test's inputs.
* Reset both blocks together (section 13); ``selftest_auto_i`` is a strap,
  static from reset on.
* The routing from the macro keeps r1, r2 and r3 within one clock period of
  done at each block's synchronizers (the controller's and this block's): the
  capture reads them one period after the first synchronized done.
  ``flow/selftest/puf_selftest.sdc`` bounds the wires of r1..r3 inside the
  block to a period less 500 ps, and done's to 25 % of the period.
* The macro's pins: this block's ``puf_*_o`` drive the macro, so the
  controller's macro contract (controller specification, section 4) holds
  at them with the skew S = 40 % of the period: a challenge is stable at
  least 1.5 ns before launch rises at 400 MHz, less the wiring's difference
  between a challenge bit and launch, and done must fall within one period
  of launch falling. The integrator keeps the wiring from ``puf_launch_o`` to
  the macro and from the macro's done to both blocks' done inputs within
  20 % of the period together.
* Port timing (``flow/selftest/puf_selftest.sdc``): ``ctrl_*`` arrive by 20 %
  of the period (the controller's macro inputs reach their port by then),
  the multiplexer has 20 % less the clock uncertainty, and every macro input
  (the controller's through the multiplexer, or this block's own flops)
  reaches its port by 40 %; the Wishbone ports, ``rst_ni`` and the strap
  leave 30 % to the host, the flags reach their ports by 40 %.
* Take ``selftest_busy_o | selftest_fail_o`` as "macro not trusted" (into
  ``puf_keygen``'s ``alarm_i`` and ``puf_auth``'s ``selftest_fail_i``): the
  controller must not run while the self-test is busy, and a macro with done
  stuck high keeps the self-test busy without a fail (section 5.6).
  ``selftest_pass_o`` is the positive statement.
* Never start the controller while ``selftest_busy_o`` is high, and never
  start a self-test while the controller runs (section 4.4).
* The reset configuration is sized for N_STAGES 64 .. 128 (section 9).

18. Verification notes
======================

* A C model of a run needs only this document: the challenge sequence of
  section 6, the evaluation list of section 5.4, the counts and verdicts of
  section 7, the limits of section 11.2 and the errors of section 8. Fed the
  delay model's evaluations in the same order and with the same noise stream,
  it predicts every count, RESULT word, CAUSE bit and the pass or fail flag
  bit for bit.
* Timing a bench can check: busy at A+1, acquire at the first edge meeting the
  hand-over condition, launch to launch k+3 cycles, R = V+4 after the last
  healthy evaluation, the error latch edges of section 8, ``irq_o`` at the
  edge of its cause.
* The bound checkers (``rtl/selftest/checkers/``) hold the ownership rules:
  the multiplexer equals the owner's source, OWNER changes only under the
  hand-over condition, at most one evaluation outstanding, the self-test
  launches only while OWNER = 1, busy, pass and fail never two at a time, one
  Wishbone response per request.

Gate level (``make gate``, outside CI): the synthesized netlist (the layout
run's or the OpenROAD flow's synth step) runs the top bench's N_STAGES 64,
EVAL_CYCLES 4 runs (the netlist's parameters) against the model, and from
unknown flop values reset alone makes every flop with a reset and every
output known; the result RAM array is the only one without reset.
