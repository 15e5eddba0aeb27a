=====================================
sojourn-puf controller specification
=====================================

.. contents::
   :depth: 2

1. Overview
===========

sojourn-puf is the digital controller around an analog arbiter-PUF hard macro
(two symmetric multiplexer delay chains, the delay-difference test circuit
(DDTC) and a delay select). It runs a small command program that drives the
two-stage response-feedback scheme of "A Response-Feedback-Based Strong PUF
with Improved Strict Avalanche Criterion and Reliability" (Sensors, 2024;
"the paper" below), Section 4, with the paper's two-level reliability
improvement (Section 4.3) and a reliability screen with majority voting.

::

  Wishbone B4 pipelined slave (32 bit)                  PUF hard macro (analog)
           |                                        +--------------------------+
     +-----v------+    +---------+                  | mux chains, DDTC, dsel   |
     | puf_host_if|--->| puf_csr |--> irq_o         +--^--------^-------+------+
     +--+---+--+--+    +----+----+                     |chal    |launch | r1 r2 r3 done
        |   |  |  start/abort|                         |        |       v (async)
        |   |  |       +-----v---------+  fetch        |        |   +-----------+
        |   |  +------>| puf_prog_mem  |<------+       |        +---| eval_ctrl | 4x sync_2ff
        |   |          +---------------+       |       |            +--^----+---+
        |   |                          +-------+-----+ |        eval req | result
        |   |                          |puf_sequencer| |               |    v
        |   |                          +------+------+ |          +----+---------+
        |   |                        stage op |        |          |  puf_tlri    |
        |   |                          +------v------+ |          +----+---------+
        |   |                          |puf_stage_ctrl|<------ decision
        |   |                          +--+------+---+ |
        |   |          final bits         |      | shift / init / commit / next
        |   |   +--------------+          |   +--v-------+   +-----------+
        |   |   | puf_resp_asm |<---------+   | puf_lfsr |-->| puf_mixer |--> puf_challenge_o
        |   |   +------+-------+              +----------+   +-----------+
        |   v pop      | words, commit, discard
        |  +-----------v---+
        +--| puf_resp_fifo |--> puf_resp_stream --> resp_* (stream port)
           +---------------+
                                  eval result --> puf_csr --> evt_* (event port)

One clock domain (``clk_i``). The only clock-domain crossing is the four macro
outputs, which pass through ``puf_sync_2ff`` cells inside ``puf_eval_ctrl``.

2. Parameters
=============

================  =======  ==========================================================
parameter         default  legal values (anything else stops elaboration)
================  =======  ==========================================================
N_STAGES          64       32 .. 128, multiple of 4
EVAL_CYCLES       4        2 .. 15
MAX_VOTES         7        odd, 1 .. 1023
PROG_DEPTH        32       power of two, 4 .. 128 (words)
RESP_FIFO_DEPTH   8        power of two, 2 .. 128 (32-bit words)
================  =======  ==========================================================

Derived: ``CHAL_WORDS = ceil(N_STAGES/32)`` (1 .. 4), ``IDX_W =
$clog2(N_STAGES)``, ``PC_W = $clog2(PROG_DEPTH)``. Vote counts, loop counts,
stage-2 bit counts and the program counter use the fixed widths of
``puf_pkg`` (section 10), so that structs do not depend on parameters.

3. Ports of ``sojourn_puf``
===========================

===================  =====  ============  ===========================================
port                 dir    width         meaning
===================  =====  ============  ===========================================
clk_i                in     1             the single clock (400 MHz target)
rst_ni               in     1             active-low reset, asynchronous assert,
                                          synchronous deassert (section 15)
wb_cyc_i             in     1             Wishbone B4 pipelined slave
wb_stb_i             in     1
wb_we_i              in     1
wb_adr_i             in     12            byte address; bits [1:0] ignored
wb_dat_i             in     32
wb_sel_i             in     4
wb_dat_o             out    32            from a flop
wb_ack_o             out    1             from a flop
wb_err_o             out    1             from a flop
wb_stall_o           out    1             combinational (section 11.1)
irq_o                out    1             from a flop
puf_challenge_o      out    N_STAGES      from a flop; bit i drives mux stage i
puf_delay_sel_o      out    1             from a flop; 0: delay 10, 1: delay 12
puf_launch_o         out    1             from a flop
puf_r1_i             in     1             asynchronous: arbiter 1 (plain response)
puf_r2_i             in     1             asynchronous: arbiter 2 (upper path + D)
puf_r3_i             in     1             asynchronous: arbiter 3 (lower path + D)
puf_done_i           in     1             asynchronous: all three arbiters resolved
resp_valid_o         out    1             from a flop; response stream (section 8.1)
resp_ready_i         in     1             the sink takes the word at an edge with
                                          valid and ready
resp_data_o          out    32            from a flop; a committed response word
resp_last_o          out    1             from a flop; last word of its committed group
evt_valid_o          out    1             from a flop; one-cycle strobe per completed
                                          evaluation (section 8.2)
evt_reliable_o       out    1             from a flop; that evaluation's screen flag
                                          (r1 = r2 = r3); 0 when evt_valid_o is low
evt_stage2_o         out    1             from a flop; 1: the evaluation belongs to a
                                          STAGE2 op; 0 when evt_valid_o is low
===================  =====  ============  ===========================================

4. Macro contract and evaluation timing
=======================================

The block assumes of the analog macro, at the macro's pins:

1. Challenge and delay select change only while launch is low, and are stable
   for at least one clock period less the skew S before launch rises. S is
   the latest a macro input may reach its port after a clock edge (20 % of
   the period at this block's ports, 40 % at the self-test's, whose
   multiplexer drives the macro in a system: self-test specification, section
   4.1), plus what the wiring to the macro adds between a challenge bit and
   launch. At 400 MHz that is at least 1.5 ns through the self-test (2.0 ns
   from this block alone), less the wiring's difference.
2. Launch rising starts the race. r1, r2, r3 settle no later than done rises
   and stay stable while launch is high. A healthy macro raises done no later
   than EVAL_CYCLES-1 clock periods after launch rises at its pin.
3. Launch falling resets the arbiters: done falls within one clock period of
   launch falling at its pin; r1..r3 may then change.

At the flops the schedule below gives exactly one period for clause 1: the
next challenge is registered at edge L+k+2 and launch rises from its own
flop at L+k+3; the evaluation budget (EVAL_CYCLES+4) leaves no earlier edge.
Clauses 2 and 3 leave one period to the way out and back, which the
constraints (``flow/sojourn_puf.sdc``, ``flow/selftest/puf_selftest.sdc``)
and the integrator share:

==================================================  ==================================
leg                                                 bound (share of the period)
==================================================  ==================================
launch from its flop to the macro-input port        20 % here, 40 % at the self-test
wiring: launch port to the macro, and the macro's   20 %, both together (integrator)
done to every done port
done from its port to the first synchronizer flop   25 %
that flop's setup and the clock uncertainty         5 %
==================================================  ==================================

With 90 % of a period at most, a done that falls within one period of launch
falling at the macro is low at the first synchronizer flop's sample at edge
L+k+3, the next launch, whose stuck-done check reads it; a done that rises
within EVAL_CYCLES-1 periods of launch rising is sampled high by edge
L+EVAL_CYCLES.

Schedule, launch rising at edge L; ``done_s`` is done after two synchronizer
flops; k is the first cycle in which ``done_s`` reads 1::

  edge        L    L+1   L+2  ..   L+k  L+k+1  L+k+2  L+k+3 = next L
  launch    __/~~~~~~~~~~~~~~~~~~~~~~~~~~~~\_____________/~~~~
  done_s    ______(must be 0)_______/~~~~~~~~~~~~~\__________
  capture                                 ^ r_s captured (edge L+k+1)
  decision                                       ^ fb, collector, LFSR,
                                                   challenge registered (L+k+2)
  eval req                                              (cycle L+k+2) -> launch

* k is 2 at the earliest and EVAL_CYCLES+1 at the latest (done sampled by the
  first synchronizer flop at edge L+EVAL_CYCLES). The evaluation lasts k+3
  cycles, at most EVAL_CYCLES+4.
* ``done_s`` reading 1 in cycle L+1 means done was already high at launch (no
  return to zero): error MACRO_STUCK. Launch falls at edge L+2.
* ``done_s`` still 0 in cycle L+EVAL_CYCLES+1: error MACRO_TIMEOUT. Launch
  falls at edge L+EVAL_CYCLES+2.
* At edge L+k+1 launch falls. In cycle L+k+1 the result is the synchronized
  r1..r3 (``r_s``, the second synchronizer flops): they took at edge L+k+1 the
  samples the first flops took at edge L+k, a full period after done was first
  sampled high (edge L+k-1), so they are settled. This is the capture and the
  only read of r1..r3; in every other cycle the result is forced to 0. A
  metastable settle before done, or a change after launch falls, reaches only
  synchronizer flops that are not read then: the feedback path sees one
  registered, resolved 0 or 1 per evaluation.
* The result is valid in cycle L+k+1 (one cycle). The decision is combinational
  in that cycle and registered at edge L+k+2 together with the next challenge.
* Launch rises only after it has been low for at least two full cycles (return
  to zero); the counter for this is reset to "not yet" by reset.
* A vote repeats the evaluation with the challenge register unchanged.
* Abort (zeroize) drops launch at the next edge; nothing is returned.

5. The algorithm
================

5.1 Conventions
---------------

State bits q0 .. q(n-1), written left to right. The Galois shift (multiply by
x modulo f)::

  q'(0) = g0 & q(n-1)
  q'(i) = q(i-1) ^ (g(i) & q(n-1))      for i = 1 .. n-1

The POLY registers hold g0 .. g(n-1); x^n is implied. The challenge bit c(i)
drives mux stage i (1-based stage i+1).

Feedback positions are the 1-based stages n/4, n/2 and 3n/4, i.e. bit indices
n/4-1, n/2-1, 3n/4-1 (15, 31 and 47 at n = 64).

* STAGE1 (initialization plus n cycles):

  - initialization: fb = 0, collector = 0, challenge = Q (the current LFSR
    state, no shift; after SEED this is C); one decision: a reliable decision
    sets fb to its value; nothing is collected.
  - cycle i = 1 .. n: shift Q; challenge = Q with fb XORed into the three
    feedback positions; decision: reliable: fb = value, collector(i-1) =
    value; unreliable: fb unchanged, collector(i-1) = 0.

* STAGE2 with bit count m: m times: shift Q; challenge = Q ^ collector; the
  decision's value is one final bit. No feedback. A later STAGE2 continues the
  same LFSR sequence.

A 64-bit response without voting takes 1 + 64 + 64 = 129 evaluations.

5.2 Normative example
---------------------

The paper's Section 4.1 / Figure 7 example, n = 4, f(x) = x^4 + x^3 + 1
(g = 1,0,0,1), feedback into the third stage only (bit index 2), C = 1010:

=====  =========  ====  =============  ==========================
cycle  Q          fb    challenge      response (reliable?)
=====  =========  ====  =============  ==========================
init   1010       0     1010           r0 = 1 (yes) -> fb = 1
1      0101       1     0111           r1 = 0 (no)  -> collect 0
2      1011       1     1001           r2 = 1 (yes) -> collect 1
3, 4   ...                             (collector ends 0100)
5      0011             0111           R bit 0 = 0
6      1000             1100           R bit 1 = 1
7      0100             0000           R bit 2 = 0
8      0010             0110           R bit 3 = 1
=====  =========  ====  =============  ==========================

Final response R = 0101. The C model's example test reproduces these values.

6. Two-level reliability (``puf_tlri``)
=======================================

Each evaluation gives r1, r2, r3; the screen flags it reliable when r1 = r2 =
r3 (the DDTC's r2 = r3 test). V is the vote count (odd, 1 .. MAX_VOTES) and
M = (V+1)/2. Counters per bit: ``evals``, ``flags`` (screen-reliable
evaluations), ``ones`` (evaluations with r1 = 1). ``nonflags = evals -
flags``, ``zeros = evals - ones``.

===============  ===================================  ====================================  ==========================
mode             evaluations per bit                  stage-1 (and init) decision           stage-2 bit
===============  ===================================  ====================================  ==========================
OFF (0)          1                                    reliable = flag, value = r1           r1
UNRELIABLE (1)   1; if that one is not flagged,       first flagged: reliable, value r1;    first flagged: r1;
                 continue to V in all                 else reliable = flags >= M,           else ones >= M
                                                      value = ones >= M
ALL (2)          V (the paper's TLRI)                 reliable = flags >= M,                ones >= M
                                                      value = ones >= M
PURE (3)         V (pure-voting baseline, screen      reliable = 1, value = ones >= M       ones >= M
                 bypassed: the paper's delay 0)
SCREENED (4)     stage 1 and init: V, as ALL;         as ALL: reliable = flags >= M,        as UNRELIABLE: first
                 stage 2: as UNRELIABLE               value = ones >= M                     flagged: r1; else
                                                                                            ones >= M
===============  ===================================  ====================================  ==========================

UNRELIABLE cannot reach a high final reliability: a stage-1 bit whose delay
difference lies near D is marked reliable or not at random by its one
screening evaluation, and with it the feedback and the collector change.
SCREENED votes the screen itself where it steers the feedback (initialization
and stage 1) and skips the vote only for final bits, where a flagged first
evaluation (magnitude of t above D) is already stable.

Counts include the first evaluation. Early exit (VOTE option E) stops a bit
as soon as the result can no longer change:

* stage 1 (and initialization), ALL, SCREENED, and UNRELIABLE after an
  unflagged first evaluation: done when ``nonflags >= M`` (unreliable; value
  unused) or when ``flags >= M`` and (``ones >= M`` or ``zeros >= M``).
* stage 2 (ALL, UNRELIABLE and SCREENED after an unflagged first) and PURE in
  both stages: done when ``ones >= M`` or ``zeros >= M``.

Without early exit a bit ends after exactly V evaluations (1 for OFF and for a
flagged first evaluation in UNRELIABLE or in SCREENED's stage 2). The value is always ``ones >= M`` at
the end (for OFF and a flagged first: r1). The model implements the same
rules, so evaluation counts match bit for bit.

7. Command program
==================

Instruction word: ``[31:28]`` opcode, ``[27:0]`` fields. Fields not listed are
reserved and must be 0, else ILLEGAL_OP.

======  ======  =========================================  ==========================================  ============================
opcode  name    fields                                     effect                                      error
======  ======  =========================================  ==========================================  ============================
0x1     POLY    none                                       taps <- POLY registers                      all zero: ZERO_POLY
0x2     SEED    none                                       Q <- CHALLENGE registers; fb, collector,    all zero: ZERO_SEED
                                                           stage-1-seen cleared
0x3     DSEL    [7:0] delay                                delay select: 10 -> 0, 12 -> 1              other value: ILLEGAL_OP
0x4     VOTE    [2:0] mode, [3] early exit E,              mode and vote count V                       mode > 4, V even, V = 0,
                [25:16] V                                                                              V > MAX_VOTES: ILLEGAL_OP
0x5     STAGE1  none                                       initialization + N_STAGES decisions         taps zero: ZERO_POLY, else
                                                                                                       Q zero: ZERO_SEED
0x6     STAGE2  [11:0] bit count m (1 .. 4095)             m final bits                                m = 0: ILLEGAL_OP; no STAGE1
                                                                                                       since SEED: SEQUENCE
0x7     PUSH    none                                       commit pending words, partial word          section 8
                                                           zero-padded
0x8     LOOP    [7:0] target T, [19:8] count K             section 7.1                                 T >= own PC, or another
                                                                                                       LOOP active: ILLEGAL_OP
0x9     HALT    none                                       end of run, DONE interrupt
other                                                                                                  ILLEGAL_OP
======  ======  =========================================  ==========================================  ============================

At START the run configuration is reset: delay select 0 (delay 10), vote mode
OFF with V = 1 and E = 0, no loop active, stage-1-seen cleared. Taps, Q, fb,
collector and the challenge output are zero at START (zeroized at the end of
every run and at reset), so every program loads POLY and SEED.

7.1 LOOP
--------

One loop register set: ``active``, ``loop_pc``, ``remaining`` (12 bits). At a
LOOP at PC P with target T and count K:

* T >= P: ILLEGAL_OP.
* ``active`` and ``loop_pc != P`` (a second loop while one runs): ILLEGAL_OP.
* not ``active``: if K = 0, fall through; else ``active = 1``, ``loop_pc = P``,
  ``remaining = K - 1``, jump to T.
* ``active`` (``loop_pc = P``): if ``remaining = 0``, ``active = 0`` and fall
  through; else ``remaining -= 1`` and jump to T.

The body thus runs K+1 times in all.

7.2 Execution timing
--------------------

* START reaches the sequencer one cycle after the CTRL write's acceptance
  (section 7.3); the edge closing that cycle reads program word 0, and the
  word is decoded in the next cycle.
* POLY, SEED, DSEL, VOTE, LOOP and HALT take one cycle each and wait for
  stage_ctrl to be idle (so that configuration never changes under a running
  stage op). PUSH also waits for idle and then for the response path (section
  8).
* A STAGE op is handed to stage_ctrl through a valid/ready handshake. stage_ctrl
  is ready when idle and in the decision cycle of the last decision of the
  current op, so STAGE1 followed by STAGE2 (or STAGE2 by STAGE2) costs no
  cycle: the next op's first launch follows the last decision by one cycle,
  as inside an op. Once a STAGE op is accepted the sequencer moves on.
* An instruction's field checks (reserved bits, values) come before its state
  checks (zero taps or state, SEQUENCE).
* An instruction's error is raised only when the instruction executes: for a
  non-stage op when stage_ctrl is idle, for a stage op when stage_ctrl would
  accept it. Errors therefore occur in program order.
* PC_OVERFLOW: the instruction at PROG_DEPTH-1 completes (a STAGE op: when it
  has finished its bits) without HALT or a taken LOOP.

7.3 Run start and end
---------------------

Every engine input that the host controls comes from a flop, so no path runs
from the Wishbone inputs into the datapath's flop enables. puf_csr registers
the run-control requests of a CTRL write accepted in cycle A:

* ``csr_seq_start_i`` (START, engine not busy) and ``csr_seq_abort_i`` (ABORT
  without START, engine busy) are flops, high for exactly cycle A+1. At the
  edge closing cycle A+1 the sequencer sets RUNNING and reads program word 0
  (start), or ends the run with ABORTED if it is still running in cycle A+1
  (abort).
* *Busy* is RUNNING or a START registered but not yet taken (cycle A+1 of a
  START). STATUS.RUNNING reads busy, and every host rule of section 11.3 that
  says "while running" means busy, so the cycle between a START write and the
  run's first edge behaves as running.
* An ABORT accepted in the cycle in which the run ends by itself (HALT or an
  error at the edge closing cycle A) has no effect: the run keeps its end. An
  ABORT accepted in the cycle before the run would end (by HALT or an error at
  the edge closing cycle A+1) wins: the run ends with ABORTED and no DONE.
  ERR_PC of ABORTED is the PC in cycle A+1. An ABORT while idle is ignored.
* An evaluation result that completes in the cycle in which an abort takes
  effect (cycle A+1) or in the zeroize cycle after it (cycle A+2, when done was
  seen in cycle A+1) is dropped with the run: EVAL_COUNT and RELIABLE_COUNT do
  not count it and the event port does not report it. More generally, only
  results that arrive while the sequencer is running and no abort is pending
  are counted.
* In the cycle in which an abort takes effect the current instruction has no
  effect: a PUSH there commits nothing, and its pending words are discarded
  with the rest. stage_ctrl may still transfer an evaluation request at the
  edge that ends the run; launch then rises for one cycle and the zeroize
  drops it at the next edge, so the macro sees a launch of one cycle followed
  by the usual return to zero.
* ERR_CODE, ERR_PC, EVAL_COUNT and RELIABLE_COUNT clear at the edge closing
  cycle A+1 of a START. STATUS.PC holds the last PC of a run until the next
  START.
* A run ends at the edge closing the cycle in which HALT executes, an error is
  raised (own decode, ``stage_seq_error_i``, ``asm_seq_push_overflow_i``) or
  ``csr_seq_abort_i`` is high while running. ``seq_csr_done_o`` (HALT) or ``seq_csr_error_o`` is a
  combinational strobe in that cycle, RUNNING falls and, for an error, ERR_CODE
  and ERR_PC latch at that edge.
* ``seq_all_zeroize_o`` is a flop, high for the one cycle after the run ends
  (it fans out to every datapath flop). Units clear at the edge closing that
  cycle: stage_ctrl and eval_ctrl return to idle (launch falls), tlri clears its
  counters, LFSR and mixer clear, resp_asm drops its partial
  word and the FIFO's pending pointer returns to the committed one.
* stage_ctrl and eval_ctrl stop by themselves on their own errors (eval_ctrl
  drops launch; stage_ctrl goes idle) without waiting for the zeroize strobe.

7.4 stage_ctrl handshakes
-------------------------

* ``stage_seq_op_ready_o`` is high while idle, and in the decision cycle of the
  op's last decision (``tlri_stage_decision_valid_i`` for the last bit). An op
  transfers at an edge with valid and ready; at that edge STAGE1 raises
  ``stage_mix_init_o``, STAGE2 raises ``stage_lfsr_shift_o``,
  ``stage_mix_next_o`` and ``stage_mix_next_stage2_o``.
* ``stage_seq_idle_o`` is low from an op's acceptance edge until the edge that
  registers its last decision (high in the cycle after it, unless a next op was
  accepted at that edge).
* ``stage_eval_req_valid_o`` is high from the cycle after the challenge was
  registered until the request transfers (``eval_stage_req_ready_i``); the
  launch rises at the transfer edge. Before the first evaluation of a stage-2
  bit it is held low while ``asm_stage_room_i`` is low; if
  ``asm_stage_overflow_i`` is high then, stage_ctrl raises
  ``stage_seq_error_o`` with RESP_OVERFLOW.
* In the decision cycle (result valid and decision valid) stage_ctrl drives, as
  combinational strobes registered by the receiving units at the next edge:
  ``stage_mix_commit_o`` (stage-1 and initialization decisions), the final bit
  ``stage_asm_bit_valid_o`` (stage 2), ``stage_csr_reliable_o``, and for the
  next bit of the same op ``stage_lfsr_shift_o`` with ``stage_mix_next_o``. A
  result without a decision (a vote) leaves the challenge unchanged and
  requests the next evaluation.

8. Response path
================

Final bits are packed in generation order, LSB first: bit 0 of word 0 is the
first final bit. When a word fills (32 bits) it is written to the FIFO as
*pending* in the same cycle as its last bit. PUSH writes a partial word (zero
padded; nothing if the partial word is empty) and moves the committed pointer
to the pending one. Only committed words are visible to the host (level, pop,
FIFO interrupt). On HALT, error or abort the pending pointer returns to the
committed one and the partial word is dropped: no partial response is ever
released.

When a word must be written and the FIFO is full:

* some entries are committed (host can pop): stage_ctrl does not launch the
  first evaluation of the next stage-2 bit, and PUSH does not complete, until
  the host pops;
* every entry is pending: the run can never finish: error RESP_OVERFLOW.

stage_ctrl checks for room before it launches the first evaluation of each
stage-2 bit, so every final bit is accepted when its decision is made.

A newly committed word becomes visible to the host (level, empty, FIFO
interrupt) one cycle after the commit edge: a STATUS read accepted in the cycle
right after the commit edge still returns the old level.

The FIFO's RAM read port reads only when the head word can change: at a pop
(the next read pointer) and while the FIFO shows no committed word (a word may
be written at the head). While committed words wait, the read register holds.

8.1 Response route and stream port
----------------------------------

The ROUTE register (section 11.2) chooses where committed words go:

* ROUTE = 0 (host, the reset value): the host pops them by FIFO_DATA reads.
* ROUTE = 1 (stream): ``puf_resp_stream`` pops them into its output register,
  which drives ``resp_valid_o``, ``resp_data_o`` and ``resp_last_o``. The sink
  takes a word at an edge with ``resp_valid_o`` and ``resp_ready_i``; the
  register reloads at that same edge when a further committed word waits, so
  the stream runs at one word per cycle. ``resp_ready_i`` may stay low for any
  number of cycles; a word is never lost or repeated. FIFO_DATA reads answer
  ERR; FIFO_LEVEL and the FIFO interrupt count the committed words still in
  the FIFO (not the one in the output register).

``resp_last_o`` is 1 on the last word of each committed group, the words that
one PUSH commits. The FIFO keeps one last flag per entry in a second
``puf_ram_1r1w`` (width 1): a word written as pending gets flag 0, or 1 when a
PUSH commits it at the same edge; a PUSH that commits without writing (its
partial word was empty) sets the flag of the newest pending word. A PUSH with
no pending word commits an empty group and marks nothing.

Back-pressure reaches the engine as a full FIFO does (section 8): with the
output register full and the sink not ready, the FIFO fills, stage_ctrl waits
for room, and a FIFO full of pending words is RESP_OVERFLOW. ROUTE changes only
while idle and is frozen by LOCK; a word already in the output register stays
there until the sink takes it, whatever ROUTE says. Reset empties the output
register; zeroize does not touch it (it holds a committed word).

8.2 Evaluation event port
-------------------------

For an online health monitor, puf_csr registers one event per completed
evaluation that the datapath takes (the same evaluations that EVAL_COUNT
counts): ``evt_valid_o`` is high for one cycle, the cycle after the result's
valid cycle, with ``evt_reliable_o`` = (r1 = r2 = r3) and ``evt_stage2_o`` = 1
when the evaluation belongs to a STAGE2 op. Both are 0 when ``evt_valid_o`` is
low. Nothing else of the result leaves the block.

9. Errors
=========

=====  ================  ====================================================  ===========
code   name              cause                                                 ERR_PC
=====  ================  ====================================================  ===========
0      NONE
1      ZERO_SEED         SEED with all-zero CHALLENGE; STAGE1 with Q zero      the op
2      ZERO_POLY         POLY with all-zero POLY; STAGE1 with taps zero        the op
3      ILLEGAL_OP        unknown opcode, bad field, reserved bits set          the op
4      SEQUENCE          STAGE2 without STAGE1 since SEED                      the op
5      PC_OVERFLOW       ran past the last word                                PROG_DEPTH
6      MACRO_TIMEOUT     done not seen by cycle L+EVAL_CYCLES+1                the stage op
7      MACRO_STUCK       done already high in cycle L+1                        the stage op
8      RESP_OVERFLOW     section 8                                             the op
9      ABORTED           CTRL.ABORT while busy (7.3)                            PC in A+1
=====  ================  ====================================================  ===========

On an engine error: the code and PC latch (until the next START), the ERROR
interrupt cause sets, pending words are discarded, the datapath is zeroized
and the engine stops. ABORT in the same cycle as another error wins.

ERR_CODE and ERR_PC read 0 after a run that ended by HALT. After PC_OVERFLOW,
STATUS.PC shows PROG_DEPTH - 1 and ERR_PC shows PROG_DEPTH.

10. Shared definitions (``rtl/puf_pkg.sv``)
===========================================

``puf_pkg`` holds the fixed widths, the enums (opcode ``puf_opcode_e``, error
``puf_err_e``, vote mode ``puf_vote_mode_e``, CSR select ``puf_csr_sel_e``)
and the packed structs that cross unit boundaries:

=========================  ====================================================
struct                     fields
=========================  ====================================================
``puf_vote_cfg_t``         mode (``puf_vote_mode_e``, 3 bits), early_exit, count[9:0]
``puf_stage_op_t``         stage2 (0: STAGE1), count[11:0] (stage-2 bits)
``puf_eval_result_t``      r1, r2, r3
``puf_decision_t``         reliable, value
``puf_csr_req_t``          wr, rd, sel (``puf_csr_sel_e``), word[1:0], wdata
``puf_prog_req_t``         wr, rd, addr[7:0], wdata
``puf_seq_status_t``       running, err_code, err_pc[7:0], pc[7:0]
``puf_instr_t``            opcode, fields[27:0]
``puf_dsel_fields_t``      reserved[27:8], delay[7:0]
``puf_vote_fields_t``      reserved, count[25:16], reserved, early exit, mode[2:0]
``puf_stage2_fields_t``    reserved[27:12], count[11:0]
``puf_loop_fields_t``      reserved[27:20], count[19:8], target[7:0]
``puf_status_reg_t``       the STATUS register of section 11.2
``puf_stream_word_t``      last, data[31:0] (a FIFO head or stream word)
=========================  ====================================================

11. Host interface and register map
===================================

11.1 Wishbone
-------------

32-bit Wishbone B4 pipelined slave. A request is accepted in a cycle with
``cyc & stb & !stall``. Every accepted request gets exactly one ACK or ERR,
registered, in the cycle after acceptance, in order; back-to-back requests at
full rate. ``wb_stall_o`` is high only in the first cycle of a read of
PROG[i], i < PROG_DEPTH, while idle (the synchronous RAM needs that cycle to
present the word); all other requests are accepted at once. ``wb_dat_o`` is a
flop: the read data of an ACKed read, 0 otherwise. A read accepted in cycle A
returns the register values of cycle A: an update at the edge closing cycle A
is seen only by a later read.

Every write must be a full word (``sel = 4'hF``); any other ``sel`` on a write
is answered with ERR and has no effect. Reads ignore ``sel``.

11.2 Registers
--------------

============  ==============  ======  =========================================================
offset        name            access  fields (reset value 0 unless noted)
============  ==============  ======  =========================================================
0x000         ID              RO      0x5350_0100 ("SP", version 1.0)
0x004         PARAM0          RO      [7:0] N_STAGES, [15:8] EVAL_CYCLES, [25:16] MAX_VOTES
0x008         PARAM1          RO      [7:0] PROG_DEPTH, [15:8] RESP_FIFO_DEPTH
0x010         CTRL            W/R     W: [0] START, [1] ABORT, [2] LOCK (sticky until reset);
                                      R: [2] LOCK, rest 0
0x014         STATUS          RO      [0] RUNNING, [1] LOCKED, [7:4] ERR_CODE, [15:8] ERR_PC,
                                      [23:16] PC, [31:24] FIFO_LEVEL (committed words)
0x018         IRQ_STATUS      RW1C    [0] DONE, [1] ERROR (write 1 clears); [2] FIFO (live,
                                      read-only: THRESH != 0 and FIFO_LEVEL >= THRESH)
0x01C         IRQ_ENABLE      RW      [2:0]
0x020         FIFO_THRESH     RW      [7:0]
0x024         EVAL_COUNT      RO      completed evaluations since START that the datapath
                                      took (saturates; not one that an abort drops, 7.3)
0x028         RELIABLE_COUNT  RO      stage-1 decisions (not initialization) that were reliable,
                                      since START (saturates)
0x02C         FIFO_DATA       RO      read pops the oldest committed word (ROUTE = 0)
0x030         ROUTE           RW      [0] ROUTE: 0 host FIFO_DATA reads, 1 response stream
                                      (section 8.1)
0x040 + 4w    CHALLENGE[w]    RW      w < CHAL_WORDS; bits c(32w) .. c(32w+31); bits at or
                                      above N_STAGES read 0 and ignore writes
0x060 + 4w    POLY[w]         RW      same layout, g(32w) .. g(32w+31)
0x400 + 4i    PROG[i]         RW      i < PROG_DEPTH
============  ==============  ======  =========================================================

Bits outside the listed fields read 0 and are ignored on write.

CTRL write while idle: START starts a run (ABORT is ignored); LOCK sets. While
busy (section 7.3): a write with START set is ERR (no effect at all); otherwise
ABORT aborts the run (error ABORTED) and LOCK sets. START and ABORT reach the
engine one cycle after the write's acceptance (section 7.3).

LOCK (sticky until reset) freezes the program, POLY and ROUTE: writes to them
answer ERR with no effect. CHALLENGE stays writable while idle, because a
locked device must still answer each fresh challenge of a verifier.

11.3 Wishbone ERR cases
-----------------------

* unmapped address (holes, CHALLENGE/POLY words at or above CHAL_WORDS, PROG
  beyond PROG_DEPTH);
* a write with ``sel != 4'hF``; a write to a read-only register;
* a write to PROG, CHALLENGE, POLY or ROUTE while busy (section 7.3);
* a write to PROG, POLY or ROUTE while LOCKED (CHALLENGE is not frozen);
* a read of PROG while busy (its read port belongs to the sequencer);
* a read of FIFO_DATA with no committed word, or with ROUTE = 1 (nothing is
  popped);
* a CTRL write with START set while busy.

12. Interrupt
=============

``irq_o`` is a flop: the OR of ``IRQ_STATUS & IRQ_ENABLE`` computed from the
next-state values, so it rises in the same cycle as the DONE or ERROR status
bit; the live FIFO cause reaches it one cycle after the level crosses the
threshold. DONE sets
when a run ends by HALT, ERROR when it ends by an error (ABORTED included). An
event in the cycle of its clear wins: a DONE or ERROR set at the edge of a
write-1-to-clear of that bit stays set.

13. Reset and zeroization
=========================

``rst_ni`` low resets every flop: engine idle, FIFO empty, counters, status,
IRQ, LOCK, ROUTE and configuration cleared, macro outputs low, the stream
output register empty and the event port low. The RAM arrays (program
and FIFO storage) keep their contents; the program must be reloaded after
reset.

Q, taps, the collector, fb, the captured r values, the vote counters and the
challenge output are readable by no register. The captured r values exist only
in the result's one valid cycle (the result is 0 otherwise); the synchronizer
flops mirror the macro pins. They are zeroized at HALT, at an
error, at abort and at reset. Only committed final responses leave the block.

14. Performance targets
=======================

* Every evaluation at most EVAL_CYCLES+4 cycles from launch to the next launch,
  at the macro's slowest legal timing.
* The program POLY, SEED, DSEL 12, VOTE OFF, STAGE1, STAGE2 64, PUSH, HALT: at
  most 1,040 cycles from the START write's acceptance to irq_o (DONE enabled).
  129 x 8 = 1,032 cycles of evaluation leave 8 for everything else.
* 400 MHz on ASAP7 at the slow corner: every macro-facing output and the host
  read data from flops; the decision path (synchronized r -> vote counters ->
  fb -> next challenge register) in one cycle.
* Reliability: with the delay model tuned to a bare-arbiter reliability of
  95.81 % and delay 12, final responses reach 95 % reliability with under 35 %
  of the evaluations that pure voting needs.
* GSAC: noise off, delay 12, 100 challenges at each flip count 2 .. 64
  (section 17.4): the mean response flip probability of every flip count, and
  the mean of those 63 means, within 0.05 of 0.5.

14.1 Timeline of the 1,040-cycle program
----------------------------------------

Edges counted from the START write's acceptance edge (edge 0), slowest legal
macro timing (k = EVAL_CYCLES+1 = 5):

==========  ==============================================================
edge        event
==========  ==============================================================
0           CTRL write accepted; START request registered (busy)
1           word 0 read; RUNNING set
2 .. 5      POLY, SEED, DSEL, VOTE execute (one each)
6           STAGE1 accepted: challenge = Q
7           first launch (L0); launches every 8 cycles: L(j) = 7 + 8 j
1038        last (129th) decision registered, last word written pending
1039        PUSH commits
1040        HALT: DONE set, irq_o rises
==========  ==============================================================

The registered START (section 7.3) costs the one cycle that the budget had
left: the program takes exactly 1,040 cycles at the slowest legal timing.

15. Integration notes
=====================

* ``rst_ni`` must be deasserted synchronously to ``clk_i`` by the integrator's
  reset synchronizer; it may be asserted at any time.
* The macro inputs are timed from flops; the macro outputs are treated as
  asynchronous and must only be read through ``puf_eval_ctrl``.
* The routing from the macro keeps r1, r2 and r3 within one clock period of
  done at the block's synchronizers: the capture reads them one period after
  the first synchronized done (section 4). ``flow/sojourn_puf.sdc`` bounds
  the wires of r1..r3 inside the block to a period less 500 ps, and done's
  to 25 % of the period.
* The macro's pins (section 4): the integrator keeps the wiring from the
  launch port to the macro and from the macro's done to every done port
  within 20 % of the period together, and keeps the difference between the
  wiring of a challenge bit or the delay select and that of launch small
  against the skew S of clause 1.
* Port timing (``flow/sojourn_puf.sdc``): the Wishbone ports and ``rst_ni``
  leave 30 % of the period to the host bus in each direction. The macro
  inputs reach their ports by 20 % of the period (the self-test's
  multiplexer takes the next 20 %). The other ports to another block (the
  response stream and ``resp_ready_i``, the event port) split the period:
  outputs reach the port by 40 % of it, inputs may arrive as late as 40 %.
  Every input may change 30 ps after the edge (a flop's clock-to-output at
  the fast corner), every output holds for 10 ps.
* The contract of section 4 is the block's assumption on the analog side, at
  the macro's pins.

16. Unit interfaces
===================

Port names follow ``source_destination_meaning``; ``_i``/``_o`` is the
direction, ``_q`` marks a flop output inside a unit, ``_d`` its next value.
Unit short names: host, csr, prog, seq, stage, lfsr, mix, eval, tlri, asm,
fifo, puf (the macro). All units take ``clk_i`` and ``rst_ni``. Every
single-cycle strobe is active for exactly one cycle.

``puf_ram_1r1w #(WIDTH, DEPTH)``
  ``wr_en_i, wr_addr_i, wr_data_i, rd_en_i, rd_addr_i, rd_data_o``. One write
  port, one synchronous read port: ``rd_data_o`` (a flop) takes
  ``mem[rd_addr_i]`` at an edge with ``rd_en_i`` and holds otherwise; a read of
  the address written at the same edge returns the old word. The array is not
  reset; the read register is reset to 0.

``puf_sync_2ff #(RESET_VALUE)``
  ``async_i, sync_o``: two flops, reset to RESET_VALUE, nothing else.

``puf_host_if``
  Wishbone ports; ``csr_host_running_i`` (busy, section 7.3),
  ``csr_host_locked_i, csr_host_route_i``;
  ``host_csr_req_o`` (``puf_csr_req_t``: one-cycle strobe in the acceptance
  cycle of a legal CSR access), ``csr_host_rdata_i`` (combinational read data
  of the selected register); ``host_prog_req_o`` (``puf_prog_req_t``; ``rd`` is
  high in the stall cycle and the acceptance cycle of an idle PROG read, ``wr``
  in the acceptance cycle of a legal PROG write), ``prog_host_rdata_i``;
  ``host_fifo_pop_o`` (acceptance cycle of a legal FIFO_DATA read),
  ``fifo_host_rdata_i`` (head word, valid whenever not empty),
  ``fifo_host_empty_i``. ERR decisions (section 11.3) are made here.

``puf_csr``
  ``host_csr_req_i, csr_host_rdata_o, csr_host_running_o, csr_host_locked_o``;
  ``csr_host_route_o``, ``csr_stream_route_o`` (the ROUTE bit);
  ``csr_seq_start_o`` and ``csr_seq_abort_o`` (flops, high in the cycle after
  the acceptance of the CTRL write, section 7.3); ``csr_lfsr_seed_o[N_STAGES]``,
  ``csr_lfsr_poly_o[N_STAGES]``; ``seq_csr_status_i`` (``puf_seq_status_t``),
  ``seq_csr_done_i`` and ``seq_csr_error_i`` (strobes at the end of a run);
  ``eval_csr_result_valid_i`` (strobe per completed evaluation) with
  ``eval_csr_result_i`` (``puf_eval_result_t``) and ``stage_csr_stage2_i``;
  ``stage_csr_reliable_i`` (strobe per reliable stage-1 decision);
  ``fifo_csr_level_i[7:0]``; ``irq_o``; the event port ``evt_valid_o,
  evt_reliable_o, evt_stage2_o`` (flops, section 8.2).

``puf_prog_mem #(PROG_DEPTH)``
  ``host_prog_req_i, prog_host_rdata_o``; ``seq_prog_sel_i`` (1: the sequencer
  owns the read port), ``seq_prog_rd_i, seq_prog_addr_i[PC_W]``,
  ``prog_seq_rdata_o``. One ``puf_ram_1r1w``; both read outputs are its read
  register.

``puf_sequencer #(PROG_DEPTH, MAX_VOTES)``
  ``csr_seq_start_i, csr_seq_abort_i``; ``seq_csr_status_o, seq_csr_done_o,
  seq_csr_error_o``; ``seq_prog_sel_o, seq_prog_rd_o, seq_prog_addr_o,
  prog_seq_rdata_i``; ``seq_stage_op_valid_o, seq_stage_op_o,
  stage_seq_op_ready_i, stage_seq_idle_i, stage_seq_error_i,
  stage_seq_err_code_i``; ``seq_lfsr_poly_load_o, seq_lfsr_seed_load_o,
  lfsr_seq_poly_in_zero_i, lfsr_seq_seed_in_zero_i, lfsr_seq_taps_zero_i,
  lfsr_seq_state_zero_i``; ``seq_mix_clear_o`` (SEED: fb and collector to 0);
  ``seq_tlri_cfg_o`` (``puf_vote_cfg_t``, a flop); ``seq_puf_delay_sel_o`` (a
  flop); ``seq_asm_push_valid_o, asm_seq_push_ready_i,
  asm_seq_push_overflow_i``; ``seq_all_zeroize_o`` (strobe at HALT, error and
  abort: every datapath unit zeroizes, stage_ctrl and eval_ctrl return to idle,
  resp_asm discards).

``puf_stage_ctrl #(N_STAGES)``
  ``seq_stage_op_valid_i, seq_stage_op_i, stage_seq_op_ready_o,
  stage_seq_idle_o, stage_seq_error_o, stage_seq_err_code_o``;
  ``seq_all_zeroize_i``; ``stage_eval_req_valid_o, eval_stage_req_ready_i,
  eval_stage_result_valid_i, eval_stage_error_i, eval_stage_err_code_i``;
  ``stage_tlri_stage2_o`` (also to csr as ``stage_csr_stage2_i``),
  ``tlri_stage_decision_valid_i,
  tlri_stage_decision_i``; ``stage_lfsr_shift_o``; ``stage_mix_init_o,
  stage_mix_commit_o, stage_mix_commit_init_o, stage_mix_commit_index_o[IDX_W],
  stage_mix_decision_o, stage_mix_next_o, stage_mix_next_stage2_o``;
  ``stage_asm_bit_valid_o, stage_asm_bit_o, asm_stage_room_i,
  asm_stage_overflow_i``; ``stage_csr_reliable_o``.

``puf_lfsr #(N_STAGES)``
  ``seq_lfsr_poly_load_i, csr_lfsr_poly_i, seq_lfsr_seed_load_i,
  csr_lfsr_seed_i, stage_lfsr_shift_i, seq_all_zeroize_i``;
  ``lfsr_mix_state_o`` (Q), ``lfsr_mix_state_next_o`` (Q shifted,
  combinational); ``lfsr_seq_poly_in_zero_o, lfsr_seq_seed_in_zero_o``
  (zero detect of the CSR inputs), ``lfsr_seq_taps_zero_o,
  lfsr_seq_state_zero_o``.

``puf_mixer #(N_STAGES)``
  ``lfsr_mix_state_i, lfsr_mix_state_next_i``; ``stage_mix_*`` as above;
  ``seq_mix_clear_i, seq_all_zeroize_i``; ``mix_puf_challenge_o`` (a flop).
  At an edge: ``init``: fb = 0, collector = 0, challenge = Q. ``commit`` (a
  stage-1 decision): reliable: fb = value, and unless ``commit_init``
  collector[index] = value; unreliable: unless ``commit_init``
  collector[index] = 0. ``next``: challenge = Q_next ^ (``next_stage2`` ?
  collector_d : fb_d at the three feedback positions), where collector_d and
  fb_d include this edge's commit. ``init`` overrides a commit in the same
  edge. ``next`` coincides with ``stage_lfsr_shift``.

``puf_eval_ctrl #(EVAL_CYCLES)``
  ``stage_eval_req_valid_i, eval_stage_req_ready_o`` (idle and return to zero
  done), ``eval_stage_result_valid_o`` (flop, cycle L+k+1),
  ``eval_stage_result_o`` (``puf_eval_result_t``: the synchronized r1..r3
  in the valid cycle, 0 otherwise),
  ``eval_stage_error_o`` (flop, one cycle), ``eval_stage_err_code_o``;
  ``seq_all_zeroize_i``; ``eval_puf_launch_o`` (flop); ``puf_eval_r1_i,
  puf_eval_r2_i, puf_eval_r3_i, puf_eval_done_i`` (asynchronous, each through
  its own ``puf_sync_2ff``). The result and the error strobes go to stage_ctrl
  and tlri; the result strobe also counts evaluations in csr.

``puf_tlri #(MAX_VOTES)``
  ``seq_tlri_cfg_i, stage_tlri_stage2_i, eval_tlri_result_valid_i,
  eval_tlri_result_i, seq_all_zeroize_i``; ``tlri_stage_decision_valid_o``
  (combinational: this result ends the bit), ``tlri_stage_decision_o``. The
  counters advance at each result and clear when a bit ends. Every mode of
  section 6, SCREENED included.

``puf_resp_asm``
  ``stage_asm_bit_valid_i, stage_asm_bit_i, asm_stage_room_o,
  asm_stage_overflow_o``; ``seq_asm_push_valid_i, asm_seq_push_ready_o``
  (the PUSH completes at an edge with valid and ready),
  ``asm_seq_push_overflow_o``; ``seq_all_zeroize_i`` (discard);
  ``asm_fifo_wr_en_o, asm_fifo_wr_data_o[32], asm_fifo_commit_o,
  asm_fifo_discard_o, fifo_asm_full_i, fifo_asm_all_pending_i``.

``puf_resp_fifo #(RESP_FIFO_DEPTH)``
  ``asm_fifo_*`` as above; ``fifo_asm_full_o, fifo_asm_all_pending_o``;
  ``host_fifo_pop_i``, ``stream_fifo_pop_i`` (the two pops never coincide:
  ROUTE selects one), ``fifo_host_rdata_o`` (head word), ``fifo_host_empty_o``
  (no committed word visible), ``fifo_stream_head_o`` (``puf_stream_word_t``:
  head word with its last flag), ``fifo_csr_level_o[7:0]``. A commit in the
  same edge as a write includes that word. The head is shown ahead: at a pop
  the RAMs read the next read pointer; otherwise they read only while the FIFO
  shows no committed word (section 8).

``puf_resp_stream``
  ``csr_stream_route_i``; ``fifo_stream_empty_i`` (the FIFO's
  ``fifo_host_empty_o``),
  ``fifo_stream_head_i`` (``puf_stream_word_t``), ``stream_fifo_pop_o``
  (combinational: ROUTE = 1, a committed word visible, and the output register
  empty or taken at this edge); ``resp_valid_o, resp_ready_i, resp_data_o,
  resp_last_o`` (the output register, section 8.1; with ``resp_valid_o`` low,
  data and last hold the last word taken, 0 after reset).

17. Verification
================

17.1 Delay model (C, ``tests/model/``)
--------------------------------------

* PRNG: splitmix64: ``s += 0x9E3779B97F4A7C15; z = s; z = (z ^ (z >> 30)) *
  0xBF58476D1CE4E5B9; z = (z ^ (z >> 27)) * 0x94D049BB133111EB; return z ^ (z >>
  31)``. Uniform ``u = ((x >> 11) + 1) * 2^-53`` in (0, 1]. Gaussian:
  Box-Muller from two consecutive uniforms u1, u2: ``sqrt(-2 ln u1) * cos(2 pi
  u2)``.
* Stage weights w(0) .. w(n), drawn in that order from a chip generator seeded
  with ``chip_seed``, each a Gaussian with sigma 1.
* dt = sum over l = 0 .. n, in that order, of w(l) * phi(l), phi(l) = product of
  (1 - 2 c(i)) for i = l .. n-1, phi(n) = 1 (the paper's Section 3, Equations
  (1) to (3)).
* Each evaluation draws exactly one Gaussian z from a noise generator seeded
  with ``noise_seed``: t = dt + sigma_noise * z (drawn even when sigma_noise is
  0). r1 = (t > 0), r2 = (t + D > 0), r3 = (t - D > 0), with D = 10 or 12 from
  the delay select (the paper's Section 4.3, Equations (7) to (9)).
* The macro model's resolve times come from the bench's own generator, never
  from the noise stream.

17.2 DPI entry points (``tests/model/puf_dpi.c``)
--------------------------------------------------

::

  chandle pm_dpi_delay_new(int n, longint chip_seed, longint noise_seed,
                           real sigma_noise);
  void    pm_dpi_delay_eval(chandle h, bit [127:0] chal, int delay,
                            output bit r1, output bit r2, output bit r3);
  chandle pm_dpi_run_new(int n, int max_votes, int fifo_depth, int prog_depth,
                         longint chip_seed, longint noise_seed, real sigma_noise);
  void    pm_dpi_set_prog(chandle h, int index, int word);
  void    pm_dpi_set_chal(chandle h, int word_index, int word);
  void    pm_dpi_set_poly(chandle h, int word_index, int word);
  void    pm_dpi_set_fault(chandle h, int eval_index, int err_code);
  void    pm_dpi_run(chandle h);
  int     pm_dpi_err(chandle h);          int pm_dpi_err_pc(chandle h);
  int     pm_dpi_num_words(chandle h);    int pm_dpi_word(chandle h, int i);
  int     pm_dpi_num_evals(chandle h);    int pm_dpi_reliable_count(chandle h);
  void    pm_dpi_eval_chal(chandle h, int i, output bit [127:0] chal);
  int     pm_dpi_eval_delay(chandle h, int i);
  int     pm_dpi_eval_flag(chandle h, int i);    // screen flag r1 = r2 = r3
  int     pm_dpi_eval_stage2(chandle h, int i);  // 1: a STAGE2 op's evaluation
  int     pm_dpi_word_last(chandle h, int i);    // 1: last word of its PUSH group
  void    pm_dpi_free(chandle h);

``pm_dpi_run`` interprets the program with the rules of sections 5 to 9 and
records every evaluation's challenge and delay (votes included), the committed
words in order (the host is assumed to pop all of them), the final error code
and PC, and the counters. ``pm_dpi_set_fault`` makes evaluation number
``eval_index`` (0-based) end with MACRO_TIMEOUT or MACRO_STUCK instead of a
result; that evaluation's challenge is recorded (it was launched) but it is not
counted in EVAL_COUNT. Challenge bit i is bit i of the 128-bit vector.
``pm_dpi_eval_flag`` and ``pm_dpi_eval_stage2`` describe evaluation i as the
event port reports it (0 for a faulted evaluation, which sends no event);
``pm_dpi_word_last`` is 1 for the last committed word of each PUSH group
(``resp_last_o``).

17.3 Benches
------------

* Unit benches ``tests/tb/unit/<unit>/``, top bench ``tests/tb/top/``. Each
  build is a Verilator argument file ``build_<variant>.f``; ``runs.txt`` lists
  ``<variant> <run name> <plusargs>``. A run passes when the simulation exits 0
  and prints a line ``TEST PASSED`` and no line with ``TEST FAILED`` or
  ``%Error``.
* Benches compile ``tests/tb/common/puf_sync_2ff_sim.sv`` instead of
  ``rtl/puf_sync_2ff.sv``: its first flop settles to a random 0 or 1 (never X)
  when its input changed within an aperture before the sampling edge.
* Every bench has a cycle watchdog, runs with assertions on and from random
  initial state (``+verilator+rand+reset+2``).

17.4 Reliability and GSAC measurement
-------------------------------------

The reliability target of section 14 is measured on the C model by
``make test`` (the model's ``measure`` command):

* Delay model (section 17.1) with n = 64 and delay 12. ``sigma_noise`` is set
  by 40 bisection steps over [0, 16] so that the bare-arbiter reliability, the
  fraction of equal r1 in two evaluations of one challenge over 200 chips x 500
  random challenges, is 95.81 %.
* Program: POLY (f(x) = x^64 + x^4 + x^3 + x + 1), SEED, DSEL 12, VOTE (mode,
  E, V), STAGE1, STAGE2 64, PUSH, HALT: one 64-bit final response.
* Sample: 128 chips x 24 challenges, 3,072 response pairs. Chip c has
  ``chip_seed`` 0xA11CE000 + c; its challenges come from a splitmix64 generator
  seeded with 0xC4A11000 + c, two draws per challenge, the first being the
  challenge (an all-zero one is drawn again). Challenge k of chip c
  runs twice, with ``noise_seed`` 2^20 (c+1) + 2k and 2^20 (c+1) + 2k + 1. Every
  mode, E and V uses the same chips, challenges and noise seeds.
* Reliability R(mode, E, V): the mean over the pairs of the fraction of the 64
  final bits that agree between the two runs. Its standard error is the sample
  standard deviation of the per-pair fractions divided by the square root of
  the number of pairs; at the V found it must be at most 0.3 %.
* Evaluations per response: EVAL_COUNT of one run (the initialization, 64
  stage-1 and 64 stage-2 decisions, every vote included), averaged over both
  runs of every pair.
* V for 95 %: over odd V from 1 to 1023, R is computed at V = 1, 3, 7, ...,
  2^k - 1 until one reaches 95 %; if V = 1023 does not, the mode does not reach
  95 % (reported at V = 1023). Otherwise a bisection over the odd V between the
  last V below 95 % and the first V at or above it runs until the two are
  adjacent odd numbers; the upper one is the result: R(V) >= 95 % and
  R(V - 2) < 95 %. R rises with V apart from sampling noise, so V is the
  smallest odd V that reaches 95 % up to that noise.
* Modes UNRELIABLE, ALL, SCREENED and PURE, each with E = 1 and E = 0. The
  ratio of a mode is its evaluations per response at its V over PURE's at
  PURE's V with the same E. The requirement is met when both reach 95 % and the
  ratio is below 0.35.
* The measurement runs one thread per core that the operating system reports
  for the process (at least one); the results do not depend on the number of
  threads. Evaluations skip the Gaussian where sqrt(-2 ln u1) bounds the noise
  below every threshold; they are equal to those of section 17.1 draw for draw
  (the model self-test compares the two).

The GSAC target of section 14 is measured by the same command, with the
program above at VOTE OFF (E = 0, V = 1) and ``sigma_noise`` = 0:

* Sample: 10 chips; chip c (0 .. 9) has ``chip_seed`` 0x65AC1000 + c. One
  splitmix64 generator, seeded with 0x65AC0000, serves the whole measurement,
  flip count 2 to 64 in turn, 100 pairs per flip count. Pair j draws a
  challenge C (two draws, the first being the challenge; an all-zero one is
  drawn again), then its f flipped positions, distinct: starting from the list
  0 .. 63, for k = 0 .. f-1 one draw d swaps entries k and
  k + (d mod (64 - k)), and the first f entries are the positions. If C with
  those bits flipped is all zero, the positions are drawn again. Pair j runs
  on chip j mod 10, once with C and once with C flipped.
* Flip probability of a pair: the fraction of the 64 final bits that differ.
  The mean of a flip count is over its 100 pairs.
