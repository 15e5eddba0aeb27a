# puf_selftest model: self-test against hand-worked cases and the controller's
# delay model, the false-fail rate and the fault/test matrix (standalone gcc
# build; the benches compile st_model.c, st_fault.c and st_dpi.c with
# Verilator).
BUILD := ../../../build/selftest_tb/model
CC := gcc
CFLAGS := -O2 -std=c11 -Wall -Wextra -Werror -pthread -I..
LDLIBS := -lm -pthread

.PHONY: all test clean

all: $(BUILD)/test_st_model

$(BUILD):
	mkdir -p $(BUILD)

$(BUILD)/test_st_model: test_st_model.c st_model.c st_model.h st_fault.c st_fault.h ../puf_model.c ../puf_model.h | $(BUILD)
	$(CC) $(CFLAGS) test_st_model.c st_model.c st_fault.c ../puf_model.c -o $@ $(LDLIBS)

test: $(BUILD)/test_st_model
	$(BUILD)/test_st_model

clean:
	rm -rf $(BUILD)
