# sojourn-puf

Digital controller, in SystemVerilog, around an analog arbiter-PUF hard macro
(two symmetric multiplexer delay chains, the delay-difference test circuit and
a delay select) for the authentication ASIC of robot-arm tool heads. A small
command program drives the two-stage response-feedback scheme of "A
Response-Feedback-Based Strong PUF with Improved Strict Avalanche Criterion and
Reliability" (Sensors, 2024), with a reliability screen and majority voting, a
synchronized and timed macro handshake, a Wishbone B4 pipelined host port, a
response FIFO, a response stream port, an evaluation event port and one
interrupt.

Five companion blocks, each its own top level with its own file list,
specification, checkers and benches, usable alone or with the controller:

- `puf_health`: an online health monitor (repetition count, proportion, stuck
  response, screen rate) on the controller's response stream and event port.
- `puf_keygen`: a fuzzy-extractor key generator (repetition and BCH(255,191,8)
  code offset, SHA-256 key derivation) over the controller's response stream.
- `puf_selftest`: a built-in self-test of the macro (timing, bias, r1/r2/r3
  consistency, delay select, every stage) on the macro port, beside the
  controller.
- `puf_link`: a Manchester-coded single-wire link with framing,
  CRC-16/CCITT, stop-and-wait delivery and collision back-off, with client
  byte streams for another block.
- `puf_auth`: a three-pass mutual authentication sequencer (HMAC-SHA-256, a
  session key, lockout, provisioning) for both ends of the link.

The SHA-256 core (rtl/sha256/, its own package and file list) is shared by
the key generator and the authentication sequencer. A system bench
(tests/tb/system) runs every block together as the tool head and the arm use
them.

Specifications: [doc/spec.rst](doc/spec.rst) (controller),
[doc/health.rst](doc/health.rst), [doc/keygen.rst](doc/keygen.rst),
[doc/selftest.rst](doc/selftest.rst), [doc/link.rst](doc/link.rst),
[doc/auth.rst](doc/auth.rst).

## Release 1.0 of the controller

ID register 0x5350_0100. Against the previous state of the repository:

- START and ABORT are registered in the CSRs, so every engine input that the
  host controls comes from a flop (the program RAM's shared read register is
  the one timing path left, see the known issues); STATUS.RUNNING covers the
  cycle between a START write and the run's first edge (specification
  section 7.3).
- LOCK freezes the program, POLY and ROUTE; CHALLENGE stays writable while
  idle, so a locked device still answers fresh challenges.
- Vote mode SCREENED (4): stage 1 voted as ALL, stage 2 as UNRELIABLE.
- ROUTE register and a valid/ready response stream port with a last flag per
  committed group; an evaluation event port (strobe, screen flag, stage).
- EVAL_COUNT, RELIABLE_COUNT and the event port skip a result that an abort
  drops; the FIFO RAM reads only when the head can change.
- CI adds line/branch coverage with cover points, formal proofs and planted
  faults; the reliability target is measured in `make test`.

## Layout

| path | contents |
| --- | --- |
| rtl/ | the controller, one module per file; file list `rtl/sojourn_puf.f`; top `sojourn_puf` |
| rtl/checkers/ | bound checkers and property modules (simulation and formal only); list `rtl/checkers/checkers.f` |
| rtl/health/, rtl/keygen/, rtl/selftest/, rtl/link/, rtl/auth/ | the companion blocks, each with its file list `puf_<block>.f` and `checkers/` |
| rtl/sha256/ | the SHA-256 core shared by the key generator and the authentication sequencer, with its package, file list and checker |
| tests/model/ | controller C model with DPI layer and measurements; `py/` NumPy rewrite, cross-check and galois check; `health/`, `keygen/` (with a Python rewrite), `selftest/` (with the fault layer) and `auth/` (Python with hmac and hashlib, C reference over DPI) models of the companion blocks |
| tests/tb/ | Verilator benches: `common/`, `unit/<unit>/`, `top/`, `gate/<block>/`, per companion block `<block>/` with its unit and top benches, and `system/` (every block together) |
| tests/cover/ | bound cover modules (the test plans' cover points) and exclusion and miss lists, per block |
| tests/mutants/ | the planted-fault tables of the controller, the health monitor and the key generator (deliberate test bugs), their runner and the equivalence proof of one |
| tests/cases/ | test inputs written for this project (polynomials, programs, vote counts, link CRC vectors with their generator) |
| formal/ | SymbiYosys proof files and their runner |
| flow/ | Yosys elaboration check, SDC and OpenROAD settings (ASAP7) per block, layout report reader |

## Test command

    bash .ci/run

It installs the Python packages it needs (numpy, galois 0.4.12, docutils),
then runs, each timed:

- `make lint`: Verilator `-Wall` over each block's RTL, alone and with its
  checkers (the controller at the default, largest and smallest parameters;
  the key generator at REP_LEN 5, 1 and 15; the self-test at its default and
  both ends of N_STAGES and EVAL_CYCLES; the link at MAX_PAYLOAD 64, 1 and
  255; the authentication sequencer in both roles); slang over the same;
  Verible's format check over every SystemVerilog file; every specification
  built as reStructuredText without a warning; the macro port budget of the
  controller's specification section 4 (macro inputs within the skew S;
  launch out, the wiring and done back within one period) on the controller's
  and the self-test's SDC files, in tclsh.
- `make elab`: Yosys (read_slang) elaborates the same top levels and
  parameter sets and fails on a latch, a combinational loop, an undriven or a
  multiply driven net.
- `make test`: the model steps (controller model self-test and measurements
  with the reliability and GSAC targets, which fail the step when one is
  missed and not listed as `model/<name>` in tests/known_issues.txt, or when
  a measurement is missing or unparsed; galois check, NumPy cross-check; the health,
  key generator, self-test and authentication models' self-tests; the key
  generator's Python cross-check against its C model, galois and hashlib)
  beside every unit and top-level bench of every block
  (`python3 tests/run_benches.py [filter]`), each bench variant built once
  with coverage instrumentation and its data kept for `make coverage`; a
  build keeps only its executable, log and run data (its generated C++ and
  objects are removed), and the Verilator run-time library and the C models
  are compiled once per set of flags through an object cache
  (tests/objcache.py); a run's time-out is counted in CPU time. `make lint`
  and `make elab` run beside it, and the run prints the peak size of build/.
- `make coverage`: line, branch, expression and FSM coverage of each block's
  RTL and its test plan's cover points, merged from the data of `make test`
  (what is missing or out of date is built and run).
- `make formal`: the SymbiYosys proofs of the controller, the health monitor
  and the key generator.
- `make mutants`: ninety planted faults, thirty per block, for the
  controller, the health monitor and the key generator.

It ends with the summed 'N passed, N failed' of every step.

Outside CI: `make pnr` (OpenROAD flow, `$FLOW_HOME`, results in build/pnr),
`make pnr-report` (reads its reports and fails on a miss), and the same pair
for each companion block (`make pnr-health`, `pnr-keygen`, `pnr-selftest`,
`pnr-link`, `pnr-auth` with `make pnr-report-<block>`); `make gate` (the
synthesized and routed netlists of the controller, the health monitor, the
key generator and the self-test, from each layout folder or else from the
flow's synth step; the link and the authentication sequencer have no entry).

Tools used where the machine image puts them: Verilator 5.052, slang, Verible,
Yosys with read_slang, SymbiYosys, eqy, Yices, gcc, python3, Icarus and
OpenROAD-flow-scripts.

## What works

Everything below was run by `bash .ci/run` unless a line names another target.

Controller:

- The whole block in RTL: Wishbone host interface, CSRs, program memory,
  sequencer with all nine ops, stage controller, Galois LFSR, mixer,
  evaluation controller with the four two-flop synchronizers, two-level
  reliability unit (OFF, UNRELIABLE, ALL, PURE, SCREENED, early exit), word
  assembler, response FIFO with pending and committed pointers and last
  flags, response stream port.
- Bound checkers for every unit and the top, compiled into every bench.
- C reference model: the paper's 4-bit example of Section 4.1 reproduced value
  for value, every vote mode and error case, last flags and per-evaluation
  flags; NumPy rewrite agreeing with it on 432 cases; galois confirms every
  polynomial the benches and the model self-test use is primitive.
- Unit benches (eval_ctrl, host, sequencer, stage_ctrl, lfsr_mixer, tlri,
  resp, stream, sync_2ff: 110 runs) and the top-level bench (143 runs at
  N_STAGES 64, 32, 128, 36 and at MAX_VOTES 1023): main path in every vote
  mode over the host FIFO and over the response stream with a random-ready
  sink, random programs (some ending in RESP_OVERFLOW), bad input, macro
  timeout and stuck done, abort and reset in every engine state, START timing,
  LOCK, every stage-1 bit unreliable, r1..r3 toggling at the synchronizer
  edge, host and stream back-pressure, event port against the model, ALL and
  SCREENED at the vote counts the reliability measurement found. Every
  applied challenge, word, last flag, event, error code and counter is
  checked against the C model under the same noise stream.
- `make coverage`: 100 % of the controller RTL's 191 line, 220 branch and
  803 expression points, with three exclusions (the default arm of the CSR
  read-data case, whose select never takes the unnamed codes, and two
  sequencer expression terms that the jump condition rules out), and all 79
  cover points of the test plan hit (every opcode and error code at the top
  level, vote mode x stage x early exit, evaluation lengths and the timeout,
  FIFO states, LOOP cases, abort and reset in each engine state).
- `make formal`: 16 proofs by k-induction over five units at three or four
  parameter sets each (eval_ctrl return to zero, launch bound and result
  cycle; resp_fifo pointer order, occupancy, discard and pop; host_if one
  response per request; sequencer run end, zeroize and stage-op transfer;
  stage_ctrl one evaluation outstanding). Each property is also a concurrent
  assertion in a bound checker that every bench runs.
- `make mutants`: 30 one-line faults on lines drawn once with `shuf` (seed
  5417; 21 in control logic): 29 caught by a bench, 1 (a zeroize value of a
  count that is reloaded before it is read) proved equivalent by eqy.
- `make pnr` and `make pnr-report` (outside CI): this RTL through the
  OpenROAD flow on ASAP7 at 400 MHz with a minimum and a maximum delay on
  every port (flow/sojourn_puf.sdc: the budgets of ports wired to other
  blocks add up to the period with theirs; the macro inputs reach their
  ports by 20 % of the period, done reaches its first synchronizer flop
  within 25 % and r1..r3 within a period less 500 ps, the port budget of the
  macro contract, specification sections 4 and 15): every net routed, no router DRC violation, setup and hold met
  at the WC and BC corners over every path, port paths included (figures
  below). `make gate` on this layout: the synthesized and the routed
  netlists each have every reset pin on `rst_ni` (through the buffers that
  hold repair put on it), leave reset with every flop that has a reset and
  every output known from unknown flop values in Icarus, have both probes
  caught, and pass the top bench's 24 main-path runs in Verilator against
  the C model: 56 passed, 0 failed.

- `make gate` (outside CI, this release's RTL, netlist from the flow's synth
  step): every flop's reset pin is driven by `rst_ni` and the flops without
  reset are the listed RAM arrays (tests/tb/gate/controller/no_reset.txt);
  from unknown flop values in Icarus reset alone makes every flop with a
  reset known; two probes on copies of the netlist (the DONE cause flop's
  reset tied off, and that flop swapped for one without reset) are caught;
  the top bench's main-path runs against the C model: 28 passed, 0 failed.

Health monitor (`puf_health`, doc/health.rst): RTL with checkers; a
cycle-level C model with self-test; a block bench compared with the model
every cycle (every test at and above its limits, random streams, resets, ERR
cases, interrupt, latency), a limit bench (counter and group length
saturation, 65,536-bit and 65,536-event windows under back-pressure, changes
at window edges, padded words), a random bench with small windows, unit
benches of the window and run units against references written from the
specification, and a bench where the controller feeds the monitor and a
stuck macro raises the alarm; the block, limit and random benches share one
environment module (tests/tb/health/common/tb_health_env.sv).

- `make coverage`: 100 % of 142 line, 176 branch and 425 expression points
  (one exclusion: the CSR read-data default arm), 47 of 47 cover points of
  the test plan (doc/health.rst section 17).
- `make formal`: 6 proofs by k-induction (alarm, window at DATA_W 32 and 1,
  run, group, and the whole block with the configuration guarantee), 104
  assertions; each property is also a bound concurrent assertion every
  health bench runs.
- `make mutants`: 30 one-line faults (seed 6113, 19 in control logic), all 30
  caught by a bench.
- `make pnr-health` and `make pnr-report-health` (outside CI, release 1.0
  RTL, unchanged since, with this release's port constraints): ASAP7 at 400
  MHz with a minimum and a maximum delay on every port, every net routed, no
  DRC violation, setup and hold met over every path, port paths included
  (figures below). `make gate` on this layout: all 868 flops have a reset,
  reset from unknown values leaves every one known, both probes caught, 14
  top-bench runs against the model pass on each netlist: 36 passed, 0
  failed.

Key generator (`puf_keygen`, doc/keygen.rst): RTL of every unit with
checkers. ENROLL, RECONSTRUCT and ABORT are registered in the CSRs (STATUS.BUSY
covers the start cycle), so no path runs from the Wishbone inputs into the
command FSM; w is hashed once, its whole 512-bit blocks into a kept midstate
from which the final blocks of the check and the key messages are compressed
(doc/keygen.rst section 4.5 gives the layout and why it stays sound); the
command's last response word must carry `resp_last_i`, else FRAMING with no
key and no helper data. C model over DPI with self-test (FIPS 180-4 examples,
BCH with 0 to 16 errors, both command flows, every error code, FRAMING);
Python rewrite cross-checked with it, with galois' BCH(255,191) and with
hashlib. Benches: SHA-256 (FIPS 180-4 examples, every length class, blocks
from a loaded midstate), BCH encoder, syndrome unit, Berlekamp-Massey, Chien
search, BCH decoder, KDF framer (both messages, midstate hand-over, REP_LEN 1,
5 and 15), repetition stage, a directed top-level bench, and the top level at
REP_LEN 1, 5, 15 (noise at 0 to 10 %, chosen error positions, every error
code, the same-cycle order of abort, alarm and each phase's own error,
FRAMING and `resp_last_i` on every word, STATUS in every cycle of both
commands, reset in every phase, abort and alarm in every phase, stream
stalls, the key port). A bench where the controller with the macro model
feeds the key generator over its response stream: enrollment, then
reconstructions under fresh noise streams in ALL, SCREENED and PURE at the
measured vote counts, and another chip that never gives the enrolled key.
Every released key is compared with the model and with SHA-256 of its
message.

- `make coverage`: 100 % of 264 line points, 267 of 268 branch and 611 of
  614 expression points, 80 of 80 cover points (doc/keygen.rst section 21);
  15 exclusions (elaboration-time table functions, three unreachable default
  arms) and each miss with its reason (tests/cover/keygen/misses.txt); the
  test plan's one unreachable point (a key load while a key is valid) is an
  assertion of the cover module instead.
- `make formal`: 9 proofs by k-induction (FSM and CSRs at REP_LEN 5, 1 and
  15; decoder schedule; key register; the whole block at REP_LEN 5), 117
  assertions: one command at a time, key_valid only after matching check
  words, zeroize after every command end, the 83-cycle decoder schedule, the
  key cleared on acknowledge, the key never changing at an edge at which a
  consumer may take it; each also a bound concurrent assertion.
- `make mutants` (its key generator table, as `run_mutants.py --blocks
  keygen` runs it): 30 one-line faults (seed 7229, 16 in control logic): 30
  killed, 0 equivalent, 0 waived, 0 survived.
- `make pnr-keygen` and `make pnr-report-keygen` (outside CI): ASAP7 at 400
  MHz with a minimum and a maximum delay on every port, every net routed, no
  DRC violation, setup and hold met at WC and BC over every path, port paths
  included (figures below).
- `make gate` on that layout (outside CI; the synthesized and the routed
  netlists): every reset pin driven by `rst_ni`, the flops without reset are
  the helper RAM array, reset from unknown values leaves every reset flop
  known, both probes caught, 15 top-bench runs at REP_LEN 5 against the
  model pass on each netlist: 38 passed, 0 failed.

Self-test (`puf_selftest`, doc/selftest.rst): RTL with checkers: the AND-OR
multiplexer on the macro inputs with the ownership hand-over rule, a 127-bit
LFSR challenge generator, the sequencer running TIMING, BIAS, CONSISTENCY,
DELAY and STAGE in a fixed order over the controller's own `puf_eval_ctrl` and
synchronizer cells, the per-stage result RAM behind `puf_ram_1r1w`, CONFLICT,
the strap, Wishbone slave and interrupt. C model of every test over the
project's delay model with a fault layer (dead stage, r2/r3 swapped, r2 or r3
stuck, delay select stuck, arbiter offsets) and self-test; the SV macro model
wraps the controller's with those faults and late, missing and stuck done.
Benches: multiplexer and sequencer units, the block with the macro (every
test's pass and fail, every fault, each error, limits at and one past, ERR
cases, reset mid-run in every test, the strap, interrupts, the result RAM),
and the controller and the self-test on one macro (controller runs before
and after a self-test bit exact with the controller's model, hand-over,
CONFLICT, reset in every phase, the strap), at N_STAGES 64 and 128 and
EVAL_CYCLES 4 and 7; every count, latency, RESULT word and verdict bit exact
with the model. The fault/test matrix of doc/selftest.rst section 10 is
measured over 16 chips per fault in the model's self-test. `make
pnr-selftest` and `make pnr-report-selftest` (outside CI): ASAP7 at 400 MHz
with a minimum and a maximum delay on every port (the multiplexer's share of
the controller-to-macro path 20 % of the period less the uncertainty, every
macro input at its port by 40 %, done at its first synchronizer flop within
25 % and r1..r3 within a period less 500 ps: doc/selftest.rst section 17),
every net routed, no DRC violation, setup and hold met at WC and BC over
every path, port paths included (figures below). `make gate` on that layout
(outside CI; the synthesized and the routed netlists, at N_STAGES 64 and
EVAL_CYCLES 4): every reset pin driven by `rst_ni`, the flops without reset
are the result RAM array, reset from unknown values leaves every reset flop
and every output known, both probes (on the OWNER flop) caught, and the top
bench's eight N_STAGES 64 runs against the model pass on each netlist: 24
passed, 0 failed.

Link (`puf_link`, doc/link.rst): RTL with checkers: receiver (glitch filter,
auto-baud on the preamble, edge classification, resynchronization),
transmitter (slot timer, push-pull or open-drain drive, read-back collision
check), stop-and-wait link layer with retries and a per-ROLE back-off, one TX
and two RX frame buffers behind `puf_ram_1r1w`, the client byte streams and
the host FIFO route, Wishbone slave and interrupt. A payload-free SYNC frame
opens the first message after a reset, a disable or a failed message, and a
receiver never takes a SYNC frame for a duplicate, so a sender's reset can
no longer lose its next message (doc/link.rst section 8.2). Frames start at
the turnaround, back-off and ACK-timeout counts of sections 8.3 and 8.5
exactly (the idle and ACK timers run one cycle ahead of the counts their
registered compares stand for). A CTRL write that changes ROUTE empties the
TX buffer as TX_CTRL.CLEAR does, and one made while a message is partly
taken (in the cycle of a client message's first transfer too, or while an
RX frame is partly read) is answered with ERR, so no message mixes the two
routes' bytes or is split between them (sections 10.3 and 12). Benches:
receiver, transmitter and
link-layer unit benches; a line-level bench in seven build variants against
a bench encoder and decoder written from the specification (every frame
type and length, host route, NAK, duplicates, lost ACK, retries, the SYNC
frame with its lost ACK, its exhausted attempts and a payload (FORMAT), a
sender reset after its peer accepted a message, auto-baud from 16 to 65,535
cycles per bit, clock offsets, class boundaries, glitches around the filter,
cut frames, stuck line, collision and back-off, RX overflow, reset and
disable mid-frame, interrupts, counters, ERR cases, ROUTE changes with the
host's bytes left unsent and in the cycle of a client transfer or with a
frame partly read, frame-start timing to the cycle, at MAX_PAYLOAD 64, 8 and
255 and in both roles); a two-instance
bench on two clocks over a wired-AND line model with pull-up delay, glitches
and bit errors (random traffic with a scoreboard of delivered messages at
+10 % and -10 %, collisions, lost ACK, resets of either end mid-frame,
clock sweeps to the first failing point, message rate). CRC values come from
Python's `binascii.crc_hqx` (tests/cases/link_crc16_vectors.txt with its
generator). One run fails today (known issues). `make pnr-link` and `make
pnr-report-link` (outside CI): ASAP7 at 400 MHz with a minimum and a maximum
delay on every port, every net routed, no DRC violation, setup and hold met
at WC and BC over every path, port paths included (figures below).

Authentication (`puf_auth`, doc/auth.rst): specification of the three-pass
protocol of ISO/IEC 9798-4 with HMAC-SHA-256 (message bytes, MAC inputs,
session key, both roles' state machines, codes, lockout, registers,
zeroization, cycle budget, a worked example, the weaknesses and what the
integrator does about them); RTL of both roles with checkers (HMAC engine
over the shared SHA-256 core with the padded-key midstates kept per key
load, key and session key registers readable by no register, lockout unit,
protocol sequencer, Wishbone slave). A message cut by an event while it is
being offered to the link is completed to 256 zero-filled bytes, which the
link drops as too long, so no half message is ever sent; one message is in
the link at a time (section 7.6). The rest of a received message that an
END cut (or whose first byte the ARM dropped in IDLE) is taken and dropped
to its last byte, never parsed as a message (section 7.4). PROV_K (ARM only) holds K from a good
PROVISION answer until its last word is read, a clear, a lockout, an alarm
or a self-test failure (section 15.1). A Python model of both roles (hmac,
hashlib) with self-test on the RFC 4231 cases and the worked example, and a
C reference over DPI. Benches, every message byte, MAC, session key and
lockout length from the model:

- HMAC engine unit bench (RFC 4231 keys, the worked example, random cases,
  midstates reused, zeroize inside a MAC and a key load, reset).
- Sequencer unit bench of `puf_auth_fsm` alone in both roles, with the bench
  answering the HMAC requests from the C reference: every row of the HEAD
  table and every ARM step, malformed and truncated messages, each timeout,
  link status, every event in every state, cuts in every sending step, at
  the ARM an M2 or M4 cut by each event and followed at once by START or
  PROVISION,
  the constant-time compare (the same cycle count for a tag wrong in its
  first or its last byte), random stalls, reset; lockout unit bench (entry,
  doubling to the bound, refusals, the tick prescaler, saturation).
- HEAD bench (the bench plays the ARM, the link's client streams, the key
  port and the rng stream): good sessions, a counterfeit arm and a reflected
  T_H, a replayed M3, a tampered T_A, truncated, long and wrong-type
  messages, timeouts in every wait, link failures, ABORT, CLEAR, reset,
  alarm and self-test failure in each of 19 steps of a session, a refusal
  and a provisioning answer, cut messages, M3 cut after 2 to 32 bytes by
  ABORT, CLEAR or `alarm_i` with its rest still offered (also a rest that
  reads as an M1), PROVISION with `provision_en_i`
  low and high, lockout doubling to the bound, counter saturation, ERR cases.
- ARM bench (the bench plays the HEAD, the link and the arm's processor):
  good sessions with rng gaps, the key request interrupt and KEY_TIMEOUT, a
  counterfeit head, a replayed M2, every byte of M2 tampered, wrong-type,
  truncated and refused answers, each timeout, link failures, lockout,
  saturation, PROVISION and PROV_K, ABORT, CLEAR, reset, alarm and self-test
  failure in 20 steps.
- Pair bench: both RTL roles, each over its own `puf_link`, on a wired-AND
  line with the clocks 10 % apart in both signs, at clk/16 and 1 Mbit/s:
  every frame on the wire decoded by the bench and checked against the
  model's bytes, both session keys against the model's SK; PROVISION end to
  end, counterfeit head and counterfeit arm through the lockout, a recorded
  M2 and M3 replayed onto the wire, tampered bytes with a recomputed CRC,
  glitches and bit errors the link recovers from, resets of either end in
  seven phases followed by a good session.
- `make pnr-auth` and `make pnr-report-auth` (outside CI, ROLE HEAD): ASAP7 at
  400 MHz with a minimum and a maximum delay on every port, every net
  routed, no DRC violation, setup and hold met at WC and BC over every path,
  port paths included (figures below).

System bench (tests/tb/system/stories): the head (the controller with
the macro model behind `puf_selftest`'s multiplexer, `puf_health` on the
response stream and event port, `puf_keygen` on the stream with a bench rng,
`puf_auth` HEAD with the key generator's key port, the health alarm and the
self-test flags, `puf_link`) and the arm (`puf_link`, `puf_auth` ARM and a
bench processor with the enrolled database) on a clock 10 % off, over the
link bench's wired-AND line, with bench processors on every Wishbone port.
Stories, each a run checked against the controller, self-test, key generator
and authentication models: the factory (strap self-test, program load and
lock, enrollment, PROVISION into the arm's database), the field after a
power cycle (self-test, reconstruction under fresh noise, mutual
authentication, both session keys equal the model's) for four chips at
+10 % and -10 % (three reconstruct, see the known issues), a counterfeit head (another chip with the original's helper
data, and with its own key), a stuck r1 (health alarm; the key generator and
`puf_auth` refuse), a dead stage (the self-test fails, `puf_auth` refuses),
a counterfeit arm (refusals, then the lockout), replayed M2 and M3, and a
head reset in each phase of the field story followed by a good session.

## Measured figures

| figure | measured | target | make target |
| --- | --- | --- | --- |
| largest cycles per evaluation, slowest legal macro timing (top bench, N_STAGES 32, 36, 64, 128) | 8 | EVAL_CYCLES+4 = 8 | `make test` (top/measure and the slowest runs) |
| largest cycles per evaluation, unit bench at EVAL_CYCLES 2, 4, 8 | 6, 8, 12 | 6, 8, 12 | `make test` (eval_ctrl/perf) |
| START acceptance to DONE interrupt, 64-bit response without voting | 1,040 | 1,040 | `make test` (top/measure) |
| bare-arbiter reliability of the tuned delay model (sigma_noise 0.7506) | 95.811 % | 95.81 % | `make test` (model measure) |
| GSAC: mean response flip probability, flip counts 2..64, 100 challenges each | 0.4898, worst deviation 0.043 | within 0.05 of 0.5 | `make test` (model measure) |
| evaluations over PURE's at 95 % final reliability, delay 12, early exit / without, V up to 1023 (PURE at V 683 / 637): ALL | 0.2555 (V 175) / 0.3187 (V 203) | under 0.35 | `make test` (model measure, 3,072 response pairs) |
| the same, SCREENED | 0.2390 (V 175) / 0.2972 (V 203) | under 0.35 | `make test` (model measure) |
| the same, UNRELIABLE | 95 % not reached: reliability 0.783 / 0.793 at V 1023, ratio there 1.28 / 1.39 | under 0.35 | `make test` (model measure) |
| final-response reliability at V 7, the largest V legal at the default MAX_VOTES 7, delay 12, early exit / without: ALL; SCREENED; UNRELIABLE; PURE; no voting (mode OFF) | 0.8072 / 0.8030; 0.8072 / 0.8027; 0.7479 / 0.7478; 0.7152 / 0.7123; 0.6854 | (measured, no target; 95 % not reached, see the known issues) | `make test` (model measure) |
| response stream throughput, FIFO depth 8 | 1 word per cycle | 1 word per cycle | `make test` (stream bench) |
| health monitor alarm latency from the offending word | 4 cycles | 4 (doc/health.rst) | `make test` (health benches) |
| health monitor layout, ASAP7, 400 MHz, minimum and maximum delays on all ports: nets routed, DRC, WC setup, BC hold worst slack | 7,771 of 7,771, 0, +409.89 ps, +1.88 ps | all, 0, >= 0, >= 0 | `make pnr-health`, `make pnr-report-health` |
| health monitor area, standard cells after routing (without fill) | 1,004.3 um^2, 8,161 cells | | `make pnr-health`, `make pnr-report-health` |
| key generator, last response word to key_valid, reconstruction, REP_LEN 1 / 5 / 15 | 227 / 395 / 815 cycles | at most 1,000 | `make test` (keygen top bench) |
| the same, enrollment | 142 / 310 / 730 cycles | at most 1,000 | `make test` (keygen top bench) |
| key generator, failed reconstructions at 5 % input bit error, REP_LEN 5 | 0 of 300 | (measured, no target) | `make test` (keygen top bench) |
| key generator fed by the controller: failed reconstructions (ALL V 175 early exit REP_LEN 5; SCREENED V 175 early exit REP_LEN 5; ALL V 203 REP_LEN 1; SCREENED V 203 REP_LEN 1; PURE V 683 early exit REP_LEN 1) | 0 of 2, 2 of 2, 3 of 4, 0 of 4, 2 of 3 (one chip each); another chip's response: 5 of 5 refused | (measured, no target) | `make test` (keygen ctrl bench) |
| self-test evaluation period, no idle cycle between evaluations of a test | 8 cycles (EVAL_CYCLES 4), 0 idle | EVAL_CYCLES+4 | `make test` (selftest benches) |
| self-test false fails of a healthy chip at the reset limits | 0 of 200 chips (N_STAGES 64), 0 of 50 (128) | (measured; the specification sizes the limits for about 1e-5 per run) | `make test` (selftest model) |
| link: largest clock difference decoded without error, both signs, clk/16 / 1 Mbit/s | 18 % (+25 % / -18 %) / 19 % (+25 % / -19 %); first failing points +26 % / -19 % and +26 % / -20 % | at least 10 % | `make test` (link_pair sweeps) |
| link: 64-byte messages per second, clk/16 / 1 Mbit/s | 41,203 (41,497 with the clocks 10 % apart) / 1,650 | back-to-back with only the turnaround gap: 41,195 (41,490) / 1,650 | `make test` (link_pair rate runs) |
| authentication HMAC engine: key load / MAC cycles | 137 / 136 | at most 140 (doc/auth.rst section 13) | `make test` (auth hmac bench) |
| authentication HEAD: last byte of M1 to first byte of M2 (key loaded / key load still running) | 144 / 255 cycles | at most 400 | `make test` (auth head bench) |
| authentication HEAD: last byte of M3 to first byte of M4 | 140 cycles | at most 300 | `make test` (auth head bench) |
| authentication sequencer alone: M1 to M2 / M1 to M2 with a key load / M3 to M4; tag compare, tag wrong in its first or last byte (HEAD, ARM) | 144 / 258 / 140 cycles; 140 and 140, 276 and 276 cycles | 400 / 400 / 300; equal | `make test` (auth_fsm bench) |
| authentication over two links, ARM START to both session keys, arm clock +10 % / -10 %, at 1 Mbit/s and at clk/16 (mean) | 1,531.4 / 1,531.7 us; 53.4 / 58.7 us | (measured, no target) | `make test` (auth_pair bench) |
| system: arm's M1 to both session keys at 1 Mbit/s, arm clock +10 % / -10 % (link frames and turnarounds; authentication not overlapped with them) | 1,461.8 / 1,608.9 us (1,459.7 / 1,606.5 us; 2.1 / 2.4 us) | (measured, no target) | `make test` (system_stories field runs) |
| system: head boot, host-started self-test (16 samples per test) / reconstruction from controller start to K in `puf_auth` (REP_LEN 1, SCREENED V 203) | 34.9 us / 924.6 to 948.3 us | (measured, no target) | `make test` (system_stories field runs) |
| system: authentication success over the field runs (one noise stream per chip) | 3 of 4 chips (the fourth fails reconstruction with DECODE, as the models predict) | (measured, no target) | `make test` (system_stories field runs) |
| line / branch / expression coverage, cover points: controller | 100 % / 100 % / 100 % / 79 of 79 | 90 % / 90 % / 90 % / all | `make coverage` |
| the same, health monitor | 100 % / 100 % / 100 % / 47 of 47 | 90 % / 90 % / 90 % / all | `make coverage` |
| the same, key generator | 100 % / 99.6 % / 99.5 % / 80 of 80 | 90 % / 90 % / 90 % / all | `make coverage` |
| the same, self-test, link and authentication (not yet held to the targets) | self-test 98.9 % / 100 % / 100 % / none written; link 99.1 % / 97.3 % / 97.2 % / none written; authentication 99.3 % / 99.6 % / 99.4 % / none written | 90 % / 90 % / 90 % / all | `make coverage` |
| self-test layout, ASAP7, 400 MHz, minimum and maximum delays on all ports: nets routed, DRC, WC setup, BC hold worst slack | 16,366 of 16,366, 0, +141.40 ps, +5.57 ps | all, 0, >= 0, >= 0 | `make pnr-selftest`, `make pnr-report-selftest` |
| self-test area, standard cells after routing (without fill) | 2,167.7 um^2, 17,134 cells | | `make pnr-selftest`, `make pnr-report-selftest` |
| controller layout, ASAP7, 400 MHz, minimum and maximum delays on all ports: nets routed | 14,114 of 14,114 | all | `make pnr`, `make pnr-report` |
| router DRC violations | 0 | 0 | `make pnr`, `make pnr-report` |
| setup worst slack after routing, WC corner | +62.65 ps | >= 0 | `make pnr`, `make pnr-report` |
| hold worst slack after routing, BC corner | +4.13 ps | >= 0 | `make pnr`, `make pnr-report` |
| controller area, standard cells after routing (without fill) | 1,873.7 um^2, 14,870 cells | | `make pnr`, `make pnr-report` |
| key generator layout, ASAP7, 400 MHz, minimum and maximum delays on all ports: nets routed, DRC, WC setup, BC hold worst slack | 38,976 of 38,976, 0, +6.25 ps, +4.92 ps | all, 0, >= 0, >= 0 | `make pnr-keygen`, `make pnr-report-keygen` |
| key generator area, standard cells after routing (without fill) | 5,039.5 um^2, 40,622 cells | | `make pnr-keygen`, `make pnr-report-keygen` |
| link layout, ASAP7, 400 MHz, minimum and maximum delays on all ports: nets routed, DRC, WC setup, BC hold worst slack | 17,939 of 17,939, 0, +135.97 ps, +1.25 ps | all, 0, >= 0, >= 0 | `make pnr-link`, `make pnr-report-link` |
| link area, standard cells after routing (without fill) | 2,414.7 um^2, 18,810 cells | | `make pnr-link`, `make pnr-report-link` |
| authentication layout (ROLE HEAD), ASAP7, 400 MHz, minimum and maximum delays on all ports: nets routed, DRC, WC setup, BC hold worst slack | 32,771 of 32,771, 0, +22.84 ps, +0.57 ps | all, 0, >= 0, >= 0 | `make pnr-auth`, `make pnr-report-auth` |
| authentication area, standard cells after routing (without fill) | 4,238.0 um^2, 33,823 cells | | `make pnr-auth`, `make pnr-report-auth` |
| CI wall time on this machine (8 cores, a clean clone, beside one layout run's detailed routing): test 3,260 s (611 bench runs; lint 76 s and elab 40 s beside it), coverage 10 s, formal 15 s, mutants 231 s; build/ at most 1,195 MB | 3,518 s | about 30 minutes, `make test` about 10 | `bash .ci/run` |

The reliability standard error at the vote counts found is 0.27 % to 0.29 %.

## Known issues

Each line is a missed target, a failing or missing test, a feature not yet
built, or a weakness found by a probe, a review or a run; none of them fails
CI. The runs that fail today are listed with their reasons in
tests/known_issues.txt, where the bench runner reads them.

Controller:

- The macro contract holds at the macro's pins with less than a full period
  of challenge set-up: the schedule registers the next challenge one edge
  before launch (no earlier edge fits EVAL_CYCLES+4), and the port budget
  lets a challenge bit reach the self-test's port 40 % of a period after
  that edge, so the macro gets one period less that skew (1.5 ns at 400 MHz,
  2.0 ns from the controller alone) less the wiring's difference, and must
  raise done within EVAL_CYCLES-1 periods of launch (specification section
  4). lint-sdc checks the budget arithmetic on the SDC files; no check sees
  the integrator's wiring.
- UNRELIABLE mode (vote only when the screen flags the first evaluation
  unreliable) does not reach 95 % final-response reliability at any V up to
  1023 in the model (0.783 with early exit, 0.793 without, at V = 1023): one
  flagged evaluation decides a stage-1 bit near the delay offset, so the
  feedback and the collector vary from run to run. SCREENED is the mode that
  keeps its saving and meets the target.
- At the default MAX_VOTES 7 (the parameter of the layout, the gate-level
  runs and the area figures) no vote mode reaches 95 % final-response
  reliability: a VOTE op with V above 7 stops the run with ILLEGAL_OP, and at
  V 7 the best figure in the model is 0.807 (ALL and SCREENED with early exit;
  PURE 0.715, no voting 0.685). The target is met only with MAX_VOTES of at
  least 175 (ALL and SCREENED with early exit; 203 without, PURE 637 to 683,
  at the measured points); the benches that show it are built at MAX_VOTES
  1023, which has been through neither layout nor gate-level runs.
- A ROUTE change while a committed group is partly transferred (legal while
  idle) hands the rest of that group to the other route: after 1 to 0 the
  host reads its tail through FIFO_DATA, after 0 to 1 the stream sink gets
  the tail of a group the host began, so a sink that frames by `last` (the
  key generator, the health monitor's stuck test) is misaligned. Found by a
  review, not specified, no test.
- The vote counts found for 95 % are good to about 7 %: on the same sample
  PURE needs 683 with early exit and 637 without, which should agree
  statistically. Counted per chip instead of per pair, PURE's standard error
  with early exit is 0.32 %, just over the 0.3 % the sample is sized for.
- CI time: one `bash .ci/run` on a clean clone of this release, beside one
  layout run's detailed routing (six router threads), took `make test`
  3,260 s (611 bench runs and the model steps; lint 76 s and elab 40 s
  beside it), coverage 10 s, formal 15 s, mutants 231 s: 3,518 s in all, with
  build/ at most 1,195 MB. That is far over the ten minutes of `make test` and the half
  hour of the whole run that the requirements aim at. The builds dominate
  (the authentication ARM bench's Verilator front end alone runs for over ten
  minutes; the link, system and authentication pair benches build at -O1 for
  their long runs), then the system bench's and the link pair bench's runs
  (one to four minutes of CPU each). Not measured on a quiet machine; earlier
  runs took 3,246 s, 2,417 s, 3,032 s and 3,754 s (loaded machines) and one ran out
  of disk.
- Layout (`make pnr`, outside CI) with the 10 ps hold repair margin of
  flow/config.mk: with minimum delays on the ports, hold repair buffers every
  input against the ideal clock (the minimum input delay is a flop's
  clock-to-output, not the driving block's clock insertion delay), which
  costs area (1,873.7 um^2 against 1,834.6 without minimum port delays) and
  setup slack. The worst setup path is now launch's flop to `puf_launch_o`
  (+62.65 ps within the 20 % that the macro port budget gives). The hold margin left is a few picoseconds, on sequencer
  flop-to-flop paths.
- The gate-level runs are zero-delay and functional (no SDF), at the default
  parameters only. In the controller's gate run the 33 response-FIFO
  read-register flops (which have a reset) become unknown after reset,
  because the empty FIFO reads its unwritten head row every cycle; outputs
  stay known (listed as `from_ram` in tests/tb/gate/controller/no_reset.txt).
- The program RAM's read register is shared by the host's PROG reads (while
  idle) and the sequencer, so a timing path runs from `wb_adr_i` through the
  read-address multiplexer into the register that the sequencer decodes; it is
  blocked functionally by the flop-driven select, and no timing exception
  covers it. `resp_ready_i` reaches the FIFO read pointer and the RAM read
  enables combinationally, as section 16 specifies.
- Verilator 5.052's FSM coverage (`--coverage-fsm`) instruments only a
  clocked `case` without a reset branch, so it finds no FSM in any block of
  this project (0 points); the keygen's phase arcs are cover points instead.
  Expression coverage fills the gap that line and branch points leave in the
  logic of `assign` statements. Covergroup bins are merged across configurations
  (the evaluation-length bins are the union over EVAL_CYCLES 2, 4 and 8, whose
  per-configuration maxima only the eval bench's histogram checks).
- The formal proofs hold at the parameter sets listed in formal/*.sby, not at
  every legal value; no liveness property is proved; each property module
  has a proof-only flop with an initial value (formal branch only), because
  Yosys' reader takes no `initial assume`.
- Mutant M12 (a zeroize value of a count reloaded before it is read) is
  equivalent and proved so by eqy at N_STAGES 64 from the reset state; the
  same holds for that flop's reset value, so a fault there is invisible to
  every test by construction.
- Several checkers restate the RTL's own expression (the FIFO's last-flag
  shadow, the CSR's event gate), so a shared misreading of the specification
  would not be caught by them; the top bench's comparison with the C model
  and a review's independent FIFO/stream model agree with the RTL.
- Verilator 5.052 mis-evaluated a per-bit generate form of the Galois shift
  in the LFSR checker at N_STAGES 36 (the RTL's own value was right); the
  checker states the shift as a vector expression.


Health monitor:

- Its layout met hold by +1.88 ps at the fast corner (a group-unit flop to
  its neighbour), with the 5 ps hold repair margin of flow/health/config.mk;
  one run was made with the present constraints.
- Unit benches exist for the window and run units only; the tap, group,
  alarm, CSR and host units are seen through the block's outputs and
  registers (their line, branch and expression points are all hit).
  Counter saturation is tested by a marked white-box preload of the counter
  flops (2^32 transfers are out of reach), and the padded last words of the
  limit bench are packed by the bench, not by the controller.
- Padding zeros of a group's partial last word are tested as response bits,
  so monitored programs should push multiples of 32 bits; PROP_LAST, PROP_MIN
  and PROP_MAX show the weight of response windows to the host; the stuck
  test holds the previous group's signature until it is disabled or reset.
- Planted fault H30 (a reset value of the window-end flop) is caught only by
  an internal consistency assertion of a property module, not by an output
  check.

Key generator:

- Layout (`make pnr-keygen`, outside CI, 10 ps hold repair margin): its
  setup margin is small, +6.25 ps on the Wishbone address through the key
  revoke to the key register's load enable (256 flops; within the host's
  70 % of the period, through the hold buffers that the minimum input delay
  puts on the address). A key load that did not depend on the revoke would
  take that path out, at the cost of a key that shows for one cycle with
  `key_valid_o` low after a KEY_CLEAR in the completing cycle; not tried.
- Fed by the controller, reconstructions fail where a chip has a marginal
  stage-1 bit: its flip changes the feedback and with it the whole response,
  beyond what the code corrects. The bench's counts are one chip per run and
  give no rate; a probe on the C models alone (not in CI) gave 7 of 200
  failures for ALL and for SCREENED at V 175 with early exit (40 chips x 5),
  19 of 200 for ALL at V 203 and 14 of 100 for PURE at V 683 at REP_LEN 1. The
  controller's 95 % per-bit reliability does not make a 1,280-bit response
  reconstruct every time.
- After an ABORT (or an alarm or error) in the RESP phase, the words of the
  controller's committed group that the command did not take wait in the
  controller's stream register and are taken by the next command, which
  then ends with FRAMING, as does every later one until a group happens to
  end where a command's count does; if the words left are a whole group, an
  ENROLL completes over a shifted w. The recovery is a reset of the
  controller, with the blocks that share its reset, before the next command
  (key generator specification section 17). Found by a review; no test.
- A misaligned stream whose last word happens to carry
  `resp_last_i` passes FRAMING and fails later with DECODE or CHECK.
- The coverage points missed: the Chien search's count saturation term and
  its branch (set only by 16 roots in one step, while a decoder locator has at
  most 8: unreachable, a guard left in the RTL), and two wait-counter bits no
  timeout sets.
- The unit benches list their checker files one by one and do not run the
  new property modules; the top, ctrl and directed benches do.
- The enrollment half of the checker "key only after a matching check value"
  compares the written data with the net it came from.
- A key carries at most 191 bits of entropy given the helper data (k = 191).
- The 5 % failure-rate sample (0 of 300) shows no gross failure but cannot
  resolve the expected rate (about 1e-10).
- The C model works per command, not per cycle, so STATUS.PHASE during a
  command, the same-cycle priorities and the cycle budget are checked against
  the specification's schedule, not the model; each priority case is hit at
  one cycle with one seed per REP_LEN. The Python rewrite of the model was
  written from the specification alongside the C model, with different
  algorithms where possible, not by a different author; galois decodes every
  third case to keep the cross-check under a minute.

Self-test:

- Its layout (`make pnr-selftest`, 10 ps hold repair margin) met hold by
  +5.57 ps at the fast corner, from a SEED0 register flop to the LFSR window
  flop that it seeds.
- Stages below FIRST (46 at N_STAGES 64) are not judged: a dead stage there
  is caught by no test at the reset limits, because in the additive delay
  model (delay offset 10 against stage weights of sigma 1) its reliable flips
  are too rare to tell from a dead stage.
- The reset limits are sized for N_STAGES 64 to 128; at 32 to 48 the
  false-fail rate of DELAY and STAGE rises (doc/selftest.rst section 9).
- A done stuck high after the self-test took the macro keeps it (the
  hand-over rule), so busy stays high and neither pass nor fail rises;
  integrators use busy or fail.
- Arbiter offsets below about 8 units pass BIAS, and a late done inside the
  window passes unless the host lowers LAT_MAX.
- The benches keep aborts and conflicts out of result-valid cycles and
  aborts out of the cycle before the acquire edge (doc/selftest.rst sections
  8 and 4.3 give both cases); no test covers them.
- The sequencer's unit interface differs from section 16 in three details
  without effect at the block's ports (no EVAL_CYCLES parameter, the
  multiplexer has no clock or reset, the `second` tag set on TIMING's delay
  12 evaluations).
- No coverage test plan, proofs or planted faults yet; its coverage figures
  are printed by `make coverage` and not held to the targets.
- Verilator -Wall needs a waiver file (rtl/selftest/puf_selftest_lint.vlt,
  one rule on the controller's package, with its reason), not a waiver beside
  the line, because that package is the controller's.

Link:

- link_pair/random_noise fails (tests/known_issues.txt): at 16 cycles per bit
  a glitch narrower than FILTER inside the FILTER + 1 cycles after an edge
  restarts the filter and delays that edge by up to FILTER + 1 cycles, more
  than the margin left at 16 cycles per bit once the clocks differ. The
  specification now states the limit (doc/link.rst section 7.5: immune to such
  glitches when the measured half bit H1 >= 2r(3.5 + t_rise + FILTER), about
  22 cycles per bit at FILTER 1); the same noise at 40 cycles per bit passes
  (random_noise_40).
- The SYNC frame costs one exchange before the first message after each
  reset, disable or failure. A reset of the receiver (not the sender) still
  lets a repeat of a frame it had already accepted through a second time
  (doc/link.rst section 16). Frames injected by a third party with the SEQ
  one end would use next make that end's next message a silent duplicate.
- Layout (`make pnr-link`, outside CI, 5 ps hold repair margin): hold is
  met by +1.25 ps at the fast corner (a receiver history flop's own enable
  loop), and setup by +135.97 ps, on a RAM read register to
  `cli_rx_last_o` path within the 40 % that a block output has. `make gate`
  has not been run on this layout.
- Collision read-back needs FILTER + rise time + 4 <= half a bit: FILTER 5 at
  16 cycles per bit makes every frame collide. A line stuck high is reported
  as COLLISION. Under a continuous stream from one end the other end gets
  the line only by winning a collision.
- No line-level run has a SYNC frame NAKed, and a collision of a SYNC frame
  with a peer's frame is run in the link-layer unit bench only.
- No coverage test plan, proofs or planted faults yet; its coverage figures
  are printed by `make coverage` and not held to the targets.

Authentication:

- Layout (`make pnr-auth`, outside CI, 5 ps hold repair margin): hold repair
  against the ideal-clock minimum input delay on all 256 bits of `key_i`
  exceeds the flow's hold buffer limit (RSZ-0060 in an earlier run), so
  `key_i`'s hold is checked against the edge one period earlier
  (set_multicycle_path -hold 1: the key generator never changes `key_o` at
  an edge at which the sequencer takes it, key generator specification
  section 14), and `id_h_i` and `provision_en_i` have no hold check (a
  constant and a one-time bit changed only between sessions;
  flow/auth/puf_auth.sdc). The margins left are small: setup +22.84 ps
  (Wishbone address to the interrupt flop, within the host's 70 %), hold
  +0.57 ps (a SHA-256 schedule flop to its neighbour). `make gate` has no
  authentication entry.
- No coverage test plan, proofs or planted faults yet; its coverage figures
  are printed by `make coverage` and not held to the targets. No planted
  fault has shown that the benches' own checks (without the bound checkers)
  catch a broken sequencer.
- The RFC 4231 digests are checked in the model's self-test only, since the
  engine takes 32-byte keys and 41-byte messages.
- M4 is not authenticated, and its loss leaves one side with SK and the other
  without (either way round); malformed messages count toward the lockout
  even during one, and a lockout zeroizes K, so anyone on the wire can keep a
  head locked out and make the key generator run again. doc/auth.rst section
  17 gives the integrator's measures (SK confirmed by the application's first
  authenticated message).
- On the ARM, KEY_DONE with fewer than eight KEY words written runs the
  session with the missing words as 0. The ARM's nonce freshness rests on the
  rng alone. The message-cut completion is reachable with a byte held only if
  the link's ready drops inside a message, which `puf_link` never does.
- `puf_auth` and its `puf_link` must share a reset (section 7.6): a reset of
  one alone leaves a half message or a strobe that never comes.
- The ARM and HEAD benches read `u_fsm.fsm_state_q` and
  `u_hmac.hmac_fsm_done_o` to time events into one-cycle steps, and the
  saturation runs preload four counter flops by force.

System:

- system_stories/field_m10 fails (tests/known_issues.txt): the chip of that
  run does not reconstruct (DECODE) at the settings chosen for run time
  (REP_LEN 1, SCREENED V 203), exactly as the controller and key generator
  models predict; so the authentication success rate over the field runs is
  3 of 4 chips. Reconstruction is all or nothing (one wrong stage-1 bit
  changes every stage-2 challenge), so a product needs a larger REP_LEN or
  vote count than these runs use.
- A head reset while its M4 is on the wire, and a reset in the first
  session after power-up (auth_pair), lost the retried session's first
  message as a duplicate until the link's SYNC frame; they pass now.
- The factory and field arms are separate units in the bench (a fresh arm
  link after the factory); the field stories restart the macro's noise stream
  before each self-test and controller run so that the models can predict
  them; the seeds of consecutive runs share shifted random streams.
- The field boots run a host-started self-test with 16 samples per test; the
  strap self-test at the reset limits runs in the factory story only.
- The runs take 1.5 to 4 minutes of CPU each.
