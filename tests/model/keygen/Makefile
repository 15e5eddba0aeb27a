# puf_keygen reference model: self-test (standalone gcc build) and the shared
# library of the model with its DPI layer for the Python cross-check; the
# benches compile kg_model.c and kg_dpi.c with Verilator.
BUILD ?= ../../../build/keygen_model
CC := gcc
CFLAGS := -O2 -std=c11 -Wall -Wextra -Werror
SVDPI_INC := $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: all test lib crosscheck dpi-smoke clean

all: $(BUILD)/test_keygen $(BUILD)/libkg_model.so

$(BUILD):
	mkdir -p $(BUILD)

$(BUILD)/test_keygen: test_keygen.c kg_model.c kg_model.h | $(BUILD)
	$(CC) $(CFLAGS) test_keygen.c kg_model.c -o $@

$(BUILD)/libkg_model.so: kg_model.c kg_dpi.c kg_model.h | $(BUILD)
	$(CC) $(CFLAGS) -shared -fPIC -I $(SVDPI_INC) kg_model.c kg_dpi.c -o $@

lib: $(BUILD)/libkg_model.so

test: $(BUILD)/test_keygen
	$(BUILD)/test_keygen

# Python rewrite against the C model, galois and hashlib.
crosscheck: $(BUILD)/libkg_model.so
	python3 py/cross_check.py

# The DPI layer under Verilator: the SystemVerilog imports of the
# specification's section 20 against the C definitions (the generated DPI
# header is included into every C file, so a type mismatch fails the build).
SMOKE := $(BUILD)/dpi_smoke
dpi-smoke: | $(BUILD)
	verilator --binary -Wall --Mdir $(SMOKE) --top-module kg_dpi_smoke \
	  -CFLAGS "-I$(CURDIR) -include Vkg_dpi_smoke__Dpi.h" \
	  $(CURDIR)/kg_dpi_smoke.sv $(CURDIR)/kg_model.c $(CURDIR)/kg_dpi.c
	$(SMOKE)/Vkg_dpi_smoke | tee $(SMOKE)/run.log
	grep -q "TEST PASSED" $(SMOKE)/run.log
	! grep -q -e "TEST FAILED" -e "%Error" $(SMOKE)/run.log

clean:
	rm -rf $(BUILD)
