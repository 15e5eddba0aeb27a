# sojourn-puf: lint, test and elab (see README.md).
SHELL := /bin/bash
RTL_F := rtl/sojourn_puf.f
CHK_F := rtl/checkers/checkers.f
RTL_SRC := $(shell cat $(RTL_F))
CHK_SRC := $(shell cat $(CHK_F) 2>/dev/null)
SV_ALL := $(RTL_SRC) $(CHK_SRC) $(shell find tests/tb -name '*.sv' | sort)
export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang lint-format test elab model-test clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

# Verilator -Wall over the synthesizable RTL; waivers stand in the source
# beside the line they cover, each with its reason.
lint-verilator:
	verilator --lint-only -Wall --top-module sojourn_puf -f $(RTL_F)
	verilator --lint-only -Wall --top-module sojourn_puf -GN_STAGES=36 -f $(RTL_F)
	verilator --lint-only -Wall --top-module sojourn_puf -f $(RTL_F) -f $(CHK_F)

lint-slang:
	slang -q --top sojourn_puf $(RTL_SRC)
	slang -q --top sojourn_puf $(RTL_SRC) $(CHK_SRC)

lint-format:
	verible-verilog-format --verify $(SV_ALL)

# C model self-test, then every bench (unit and top level).
model-test:
	$(MAKE) -C tests/model test

test: model-test
	python3 tests/run_benches.py $(BENCH)

elab:
	yosys -q -l build/elab.log -c flow/elab.tcl

clean:
	rm -rf build
