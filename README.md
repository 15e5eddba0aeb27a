# sojourn-puf

Digital controller, in SystemVerilog, around an analog arbiter-PUF hard macro
(two symmetric multiplexer delay chains, the delay-difference test circuit and
a delay select) for the authentication ASIC of robot-arm tool heads. A small
command program drives the two-stage response-feedback scheme of "A
Response-Feedback-Based Strong PUF with Improved Strict Avalanche Criterion and
Reliability" (Sensors, 2024), with a reliability screen and majority voting, a
synchronized and timed macro handshake, a Wishbone B4 pipelined host port, a
response FIFO and one interrupt.

The specification is [doc/spec.rst](doc/spec.rst).

## Layout

| path | contents |
| --- | --- |
| rtl/ | the RTL, one module per file; file list `rtl/sojourn_puf.f`; top `sojourn_puf` |
| rtl/checkers/ | bound checker modules and the bind file (simulation only); list `rtl/checkers/checkers.f` |
| tests/model/ | C reference model with its DPI layer and measurement driver; `py/` NumPy rewrite, cross-check and galois check |
| tests/tb/ | Verilator benches: `common/` (synchronizer simulation model), `unit/<unit>/`, `top/` |
| tests/cases/ | test inputs written for this project (polynomials, programs) |
| flow/ | Yosys elaboration check, SDC and OpenROAD settings (ASAP7) |

## Test command

    bash .ci/run

It installs the Python packages it needs (numpy, galois 0.4.12, docutils),
then runs:

- `make lint`: Verilator `-Wall` over the RTL, alone and with the checkers,
  at the default, largest and smallest parameters; slang over both at the
  default parameters; Verible's format
  check over every SystemVerilog file, and the specification built as
  reStructuredText without a warning.
- `make test`: the C model self-test and measurements, the galois check, the
  NumPy cross-check, and every unit and top-level bench
  (`python3 tests/run_benches.py [filter]`).
- `make elab`: Yosys (read_slang) elaborates the design at N_STAGES 64, 36 and
  128 and fails on a latch, a combinational loop, an undriven or a multiply
  driven net.

Outside CI: `make reliability` (the model's reliability measurement on a
larger sample, minutes), `make pnr` (OpenROAD flow, `$FLOW_HOME`, results in
build/pnr) and `make gate` (after `make pnr`, Icarus).

Tools used where the machine image puts them: Verilator 5.052, slang, Verible,
Yosys with read_slang, gcc, python3, Icarus and OpenROAD-flow-scripts.

## What works

Everything below was run by `bash .ci/run` (`make lint`, `make test`,
`make elab`) unless a line names another target.

- The whole block in RTL (`rtl/sojourn_puf.f`): Wishbone host interface,
  CSRs, program memory, sequencer with all nine ops, stage controller, Galois
  LFSR, mixer, evaluation controller with the four two-flop synchronizers,
  two-level reliability unit (OFF, UNRELIABLE, ALL, PURE, early exit), word
  assembler and response FIFO with pending and committed pointers.
- Bound checkers for every unit and the top (`rtl/checkers/`), compiled into
  every bench.
- C reference model (`tests/model/`): the paper's 4-bit example of Section 4.1
  reproduced value for value, every vote mode and error case; NumPy rewrite
  agreeing with it on 400 cases (N_STAGES 32, 36, 64, 128, every mode, random
  programs with errors and macro faults); galois confirms that every
  polynomial the benches and the model self-test use is primitive.
- Unit benches (eval_ctrl, host, sequencer, stage_ctrl, lfsr_mixer, tlri,
  resp, and sync_2ff for the product synchronizer cell, which the other
  benches replace by its simulation model: 95 runs) and the top-level bench (67 runs at N_STAGES 64, 32, 128 and
  36): main path in every vote mode, random programs, bad input, macro
  timeout and stuck done, abort, reset mid-run and during stage 2, every
  stage-1 bit unreliable, r1..r3 toggling at the synchronizer edge, host
  back-pressure (a FIFO full of committed words stops the engine until the
  host pops). Every
  applied challenge, popped word, error code and counter is checked against
  the C model under the same noise stream.

## Measured figures

| figure | measured | target | make target |
| --- | --- | --- | --- |
| largest cycles per evaluation, slowest legal macro timing (top bench, N_STAGES 32, 36, 64, 128) | 8 | EVAL_CYCLES+4 = 8 | `make test` (top/measure and the slowest runs) |
| largest cycles per evaluation, unit bench at EVAL_CYCLES 2, 4, 8 | 6, 8, 12 | 6, 8, 12 | `make test` (eval_ctrl/perf) |
| START acceptance to DONE interrupt, 64-bit response without voting | 1,039 | 1,040 | `make test` (top/measure) |
| bare-arbiter reliability of the tuned delay model (sigma_noise 0.7506) | 95.811 % | 95.81 % | `make test` (model measure) |
| GSAC: mean response flip probability, flip counts 2..64, 100 challenges each | 0.4898, worst 0.457 at 64 bits | within 0.05 of 0.5 | `make test` (model measure) |
| evaluations of ALL (TLRI) over PURE at 95 % final reliability, delay 12, early exit / without | 0.46 / 0.52 (384 response pairs) | under 0.35 | `make test` (model measure) |
| the same on 3,072 response pairs | 0.254 / 0.324 | under 0.35 | `make reliability` |
| setup worst slack at 400 MHz, WC corner, after routing | +417.0 ps | >= 0 | `make pnr` (run 3) |
| hold worst slack, BC corner, after routing | -0.04 ps (one path) | >= 0 | `make pnr` (run 3) |

The ratio target is missed on the small sample that `make test` uses (its
standard error is about 0.8 % at the 95 % threshold, so the smallest vote
count found moves widely) and met on the larger sample of `make reliability`
(standard error about 0.3 %), which takes several minutes and is not in CI.

## Known issues

- Reliability target (ALL under 35 % of PURE's evaluations) missed at the
  `make test` sample size, met by `make reliability`; see above.
- UNRELIABLE mode (vote only when the screen flags the first evaluation
  unreliable) does not reach 95 % final-response reliability at any V up to
  1023 in the model (about 0.80 at V = 1023): one flagged evaluation decides
  a bit as reliable, so for a stage-1 bit whose delay difference is near D the
  reliable or unreliable decision itself varies from run to run, and with it
  the feedback and the collector.
- Not built yet: the coverage, formal (SymbiYosys) and mutant CI targets.
- `make pnr` (OpenROAD on ASAP7, 400 MHz, delays on all ports, WC and BC
  corners; outside CI) misses the hold target by a hair after three runs.
  Each run routed every net with 0 router DRC violations. Run 1 (no hold
  margin): 11,461 cells after synthesis, 1,686 um^2, WC setup worst slack
  +418.7 ps, BC hold -1.41 ps on one path (`u_host_if` pending-address flop
  through its own enable). Run 2 (20 ps margin) stopped in clock tree
  synthesis at the resizer's buffer limit (1,787 endpoints inside the margin;
  after 2,477 hold buffers it still reported a hold WNS of -9.6 ps at
  `u_eval_ctrl.eval_rtz_done_q`). Run 3 (5 ps margin, the setting in
  `flow/config.mk`): 1,787 um^2, WC setup +417.0 ps, best BC hold -0.04 ps on
  one path (`u_lfsr` state bit 60 to `u_mixer` challenge bit 60). `make gate`
  (the synthesized netlist in Icarus from unknown state: every control output
  known after reset, ID read correct) passed; the routed netlist has not been
  simulated.
- CTRL.ABORT reaches the sequencer combinationally from the Wishbone inputs
  in its acceptance cycle (specification section 7.3) and gates the stage-op
  and PUSH handshakes, so a path runs from `wb_dat_i` into datapath flop
  enables; the layout runs met setup with it (30 % input delay), but it is the
  kind of path a faster clock would expose.
- Verilator 5.052 mis-evaluated a per-bit generate form of the Galois shift in
  the LFSR checker at N_STAGES 36 (the RTL's own value was right); the checker
  now states the shift as a vector expression.
- A mutation probe (14 one-line faults planted by hand on copies of the RTL,
  deliberate test bugs, not part of CI) was run against the unit and top
  benches: 13 were caught, and the nine first caught by a bound checker were
  caught again by the benches' own checks with the checkers detached. The
  survivor drops the address compare of the
  PROG-read stall in `puf_host_if`; it differs only for a master that changes
  a stalled request, which Wishbone B4 forbids, so no bench drives it.
- EVAL_COUNT counts an evaluation that completes in the cycle an abort ends the
  run (specification section 11.2), though the datapath drops its result.
