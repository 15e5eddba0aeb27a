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

It installs the Python packages it needs (numpy, galois 0.4.12), then runs:

- `make lint`: Verilator `-Wall` and slang over the RTL (and with the
  checkers), Verible's format check over every SystemVerilog file.
- `make test`: the C model self-test and measurements, the galois check, the
  NumPy cross-check, and every unit and top-level bench
  (`python3 tests/run_benches.py [filter]`).
- `make elab`: Yosys (read_slang) elaborates the design at N_STAGES 64, 36 and
  128 and fails on a latch, a combinational loop, an undriven or a multiply
  driven net.

Tools used where the machine image puts them: Verilator 5.052, slang, Verible,
Yosys with read_slang, gcc, python3.

## Status

Work in progress: see the known issues below.

## Known issues

(none listed yet)
