# OpenROAD-flow-scripts settings for puf_selftest on ASAP7 (outside CI), at the
# default parameters (N_STAGES 64, EVAL_CYCLES 4).
export DESIGN_NAME = puf_selftest
export DESIGN_NICKNAME = puf_selftest
export PLATFORM = asap7
export FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export PROJECT_DIR := $(abspath $(FLOW_DIR)/../..)
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell cat $(PROJECT_DIR)/rtl/selftest/puf_selftest.f))
export SDC_FILE = $(FLOW_DIR)/puf_selftest.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.6
# Hold repair aims 10 ps above zero, as for the controller; routing took
# back most of it (+0.27 ps hold at BC after routing).
export HOLD_SLACK_MARGIN = 10
