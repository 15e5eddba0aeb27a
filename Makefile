# sojourn-puf: lint, test and elab for the controller and its companion
# blocks (see README.md).
SHELL := /bin/bash
RTL_F := rtl/sojourn_puf.f
CHK_F := rtl/checkers/checkers.f
RTL_SRC := $(shell cat $(RTL_F))
CHK_SRC := $(shell cat $(CHK_F) 2>/dev/null)
# The SHA-256 core shared by the key generator and the authentication
# sequencer, with its own package, file list and checker.
SHA256_F := rtl/sha256/puf_sha256.f
SHA256_CHK_F := rtl/sha256/checkers/checkers.f
HEALTH_F := rtl/health/puf_health.f
HEALTH_CHK_F := rtl/health/checkers/checkers.f
KEYGEN_F := rtl/keygen/puf_keygen.f
KEYGEN_CHK_F := rtl/keygen/checkers/checkers.f
# The key generator at its default and at both ends of the REP_LEN range.
KEYGEN_REP_LENS := 5 1 15
SELFTEST_F := rtl/selftest/puf_selftest.f
SELFTEST_CHK_F := rtl/selftest/checkers/checkers.f
# The controller's package, compiled for puf_eval_ctrl, has definitions the
# self-test does not use; its waiver file says so (Verilator only).
SELFTEST_VLT := rtl/selftest/puf_selftest_lint.vlt
# The self-test at its default and at both ends of the N_STAGES and
# EVAL_CYCLES ranges.
SELFTEST_PARAM_SETS := "-GN_STAGES=64 -GEVAL_CYCLES=4" "-GN_STAGES=32 -GEVAL_CYCLES=2" \
  "-GN_STAGES=128 -GEVAL_CYCLES=15"
LINK_F := rtl/link/puf_link.f
LINK_CHK_F := rtl/link/checkers/checkers.f
# The link at its default and at both ends of the MAX_PAYLOAD range.
LINK_PAYLOADS := 64 1 255
AUTH_F := rtl/auth/puf_auth.f
AUTH_CHK_F := rtl/auth/checkers/checkers.f
AUTH_ROLES := 0 1
# Every SystemVerilog file of the repository, RTL and benches alike.
SV_ALL := $(shell find rtl tests -name '*.sv' -o -name '*.svh' | sort)
DOCS := $(wildcard doc/*.rst)
export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang lint-format lint-doc lint-sdc test elab model-test coverage formal mutants pnr pnr-report pnr-health pnr-keygen pnr-report-health pnr-report-keygen pnr-selftest pnr-report-selftest pnr-link pnr-report-link pnr-auth pnr-report-auth gate clean

all: lint test elab

lint: lint-verilator lint-slang lint-format lint-doc lint-sdc

# Verilator -Wall over the synthesizable RTL; waivers stand in the source
# beside the line they cover, each with its reason.
# Default parameters, the largest and the smallest legal values.
PARAM_SETS := "" \
  "-GN_STAGES=128 -GEVAL_CYCLES=15 -GMAX_VOTES=1023 -GPROG_DEPTH=128 -GRESP_FIFO_DEPTH=128" \
  "-GN_STAGES=36 -GEVAL_CYCLES=2 -GMAX_VOTES=1 -GPROG_DEPTH=4 -GRESP_FIFO_DEPTH=2"

lint-verilator:
	@for params in $(PARAM_SETS); do \
	  echo "verilator -Wall $$params"; \
	  verilator --lint-only -Wall --top-module sojourn_puf $$params -f $(RTL_F) || exit 1; \
	  verilator --lint-only -Wall --top-module sojourn_puf $$params -f $(RTL_F) -f $(CHK_F) || exit 1; \
	done
	@echo "verilator -Wall puf_sha256"
	verilator --lint-only -Wall --top-module puf_sha256 -f $(SHA256_F)
	verilator --lint-only -Wall --top-module puf_sha256 -f $(SHA256_F) -f $(SHA256_CHK_F)
	@echo "verilator -Wall puf_health"
	verilator --lint-only -Wall --top-module puf_health -f $(HEALTH_F)
	verilator --lint-only -Wall --top-module puf_health -f $(HEALTH_F) -f $(HEALTH_CHK_F)
	@for rep_len in $(KEYGEN_REP_LENS); do \
	  echo "verilator -Wall puf_keygen -GREP_LEN=$$rep_len"; \
	  verilator --lint-only -Wall --top-module puf_keygen -GREP_LEN=$$rep_len -f $(KEYGEN_F) || exit 1; \
	  verilator --lint-only -Wall --top-module puf_keygen -GREP_LEN=$$rep_len -f $(KEYGEN_F) \
	    -f $(KEYGEN_CHK_F) || exit 1; \
	done
	@for params in $(SELFTEST_PARAM_SETS); do \
	  echo "verilator -Wall puf_selftest $$params"; \
	  verilator --lint-only -Wall --top-module puf_selftest $$params $(SELFTEST_VLT) \
	    -f $(SELFTEST_F) || exit 1; \
	  verilator --lint-only -Wall --top-module puf_selftest $$params $(SELFTEST_VLT) \
	    -f $(SELFTEST_F) -f $(SELFTEST_CHK_F) || exit 1; \
	done
	@for payload in $(LINK_PAYLOADS); do \
	  echo "verilator -Wall puf_link -GMAX_PAYLOAD=$$payload"; \
	  verilator --lint-only -Wall --top-module puf_link -GMAX_PAYLOAD=$$payload -f $(LINK_F) || exit 1; \
	  verilator --lint-only -Wall --top-module puf_link -GMAX_PAYLOAD=$$payload -f $(LINK_F) \
	    -f $(LINK_CHK_F) || exit 1; \
	done
	@for role in $(AUTH_ROLES); do \
	  echo "verilator -Wall puf_auth -GROLE=$$role"; \
	  verilator --lint-only -Wall --top-module puf_auth -GROLE=$$role -f $(AUTH_F) || exit 1; \
	  verilator --lint-only -Wall --top-module puf_auth -GROLE=$$role -f $(AUTH_F) \
	    -f $(AUTH_CHK_F) || exit 1; \
	done

lint-slang:
	slang -q --top sojourn_puf $(RTL_SRC)
	slang -q --top sojourn_puf $(RTL_SRC) $(CHK_SRC)
	slang -q --top puf_sha256 $(shell cat $(SHA256_F))
	slang -q --top puf_sha256 $(shell cat $(SHA256_F) $(SHA256_CHK_F))
	slang -q --top puf_health $(shell cat $(HEALTH_F))
	slang -q --top puf_health $(shell cat $(HEALTH_F) $(HEALTH_CHK_F))
	slang -q --top puf_keygen $(shell cat $(KEYGEN_F))
	slang -q --top puf_keygen $(shell cat $(KEYGEN_F) $(KEYGEN_CHK_F))
	@for params in $(SELFTEST_PARAM_SETS); do \
	  slang -q --top puf_selftest $${params//-G/-G } $(shell cat $(SELFTEST_F)) || exit 1; \
	  slang -q --top puf_selftest $${params//-G/-G } $(shell cat $(SELFTEST_F) $(SELFTEST_CHK_F)) || exit 1; \
	done
	@for payload in $(LINK_PAYLOADS); do \
	  slang -q --top puf_link -G MAX_PAYLOAD=$$payload $(shell cat $(LINK_F)) || exit 1; \
	  slang -q --top puf_link -G MAX_PAYLOAD=$$payload $(shell cat $(LINK_F) $(LINK_CHK_F)) || exit 1; \
	done
	@for role in $(AUTH_ROLES); do \
	  slang -q --top puf_auth -G ROLE=$$role $(shell cat $(AUTH_F)) || exit 1; \
	  slang -q --top puf_auth -G ROLE=$$role $(shell cat $(AUTH_F) $(AUTH_CHK_F)) || exit 1; \
	done

lint-format:
	verible-verilog-format --verify --inplace $(SV_ALL)

# Every specification must build as reStructuredText without a warning.
lint-doc:
	mkdir -p build/doc
	for doc in $(DOCS); do \
	  python3 -m docutils --halt=warning $$doc build/doc/$$(basename $$doc .rst).html || exit 1; \
	done

# The macro port budget of doc/spec.rst section 4 on the controller's and the
# self-test's SDC files (launch out, the wiring, done back within one period).
lint-sdc:
	tclsh flow/check_sdc_budget.tcl

# Controller: C model self-test and measurements, galois check of the test
# polynomials, NumPy cross-check of the C model; health monitor and key
# generator: their models' self-tests and the key generator's Python
# cross-check (model-test); then every bench (unit and top level of every
# block), each variant built once with coverage instrumentation, the data
# files kept for make coverage. Each step runs even when another one failed;
# the target fails if any did.
# The model steps run beside the benches (their log follows the benches').
test:
	rc=0; mkdir -p build; \
	$(MAKE) --no-print-directory model-test >build/model-test.log 2>&1 & model=$$!; \
	python3 tests/run_benches.py $(BENCH) || rc=1; \
	wait $$model || rc=1; \
	cat build/model-test.log; \
	exit $$rc

model-test:
	rc=0; \
	$(MAKE) -C tests/model test || rc=1; \
	python3 tests/model/py/check_polys.py || rc=1; \
	python3 tests/model/py/cross_check.py || rc=1; \
	$(MAKE) -C tests/model/health test || rc=1; \
	$(MAKE) -C tests/model/keygen test || rc=1; \
	python3 tests/model/keygen/py/cross_check.py || rc=1; \
	$(MAKE) -C tests/model/selftest test || rc=1; \
	python3 tests/model/auth/test_auth_model.py || rc=1; \
	exit $$rc

# OpenROAD flow on ASAP7 (outside CI): results, logs and reports in build/pnr.
pnr:
	mkdir -p build/pnr
	cd build/pnr && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk

pnr-health:
	mkdir -p build/health_pnr
	cd build/health_pnr && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/health/config.mk

pnr-keygen:
	mkdir -p build/keygen_pnr
	cd build/keygen_pnr && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/keygen/config.mk

pnr-selftest:
	mkdir -p build/selftest_pnr
	cd build/selftest_pnr && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/selftest/config.mk

pnr-link:
	mkdir -p build/link_pnr
	cd build/link_pnr && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/link/config.mk

pnr-auth:
	mkdir -p build/auth_pnr
	cd build/auth_pnr && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/auth/config.mk

pnr-report-selftest:
	python3 flow/pnr_report.py build/selftest_pnr puf_selftest

pnr-report-link:
	python3 flow/pnr_report.py build/link_pnr puf_link

pnr-report-auth:
	python3 flow/pnr_report.py build/auth_pnr puf_auth

pnr-report-health:
	python3 flow/pnr_report.py build/health_pnr puf_health

pnr-report-keygen:
	python3 flow/pnr_report.py build/keygen_pnr puf_keygen

# After make pnr: routed nets, DRC count, setup and hold worst slack, area and
# cell count from the flow's reports; fails on a miss or an unread report.
pnr-report:
	python3 flow/pnr_report.py build/pnr

# Every block's synthesized netlist (from its make pnr-* folder, or else the
# OpenROAD flow's synth step in build/gate/<block>/synth; the routed netlist
# too when a layout run left one): flop structure, reset from unknown flop
# values in Icarus (every flop with a reset known, outputs, ID read), two
# reset probes on copies, and the block's top bench runs in Verilator against
# its model (tests/tb/gate/<block>/gate_runs.txt). Outside CI.
gate:
	python3 tests/tb/gate/run_gate.py $(GATE_ARGS)

# Line, branch, expression and FSM coverage of each block's RTL and its test
# plan's cover points over the block's bench runs: merges the data files of
# make test, builds and runs only what is missing or out of date (build/cov).
coverage:
	python3 tests/run_coverage.py

# SymbiYosys k-induction proofs (formal/*.sby): the controller's eval_ctrl,
# stage_ctrl, resp_fifo, host_if and sequencer; the health monitor's alarm,
# window, run and group units and the whole block; the key generator's FSM,
# CSRs, BCH decoder schedule, key register and the whole block.
formal:
	python3 formal/run_formal.py

# Ninety planted one-line RTL faults, thirty per block (deliberate test bugs in
# tests/mutants/mutants.tsv, health.tsv and keygen.tsv, applied only to copies
# under build/mutants), each run against the test that must catch it.
mutants:
	python3 tests/mutants/run_mutants.py

elab:
	mkdir -p build
	yosys -q -l build/elab.log -c flow/elab.tcl

clean:
	rm -rf build
