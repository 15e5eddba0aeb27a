# OpenROAD-flow-scripts settings for puf_auth on ASAP7 (outside CI), at its
# default ROLE (HEAD).
export DESIGN_NAME = puf_auth
export DESIGN_NICKNAME = puf_auth
export PLATFORM = asap7
export FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export PROJECT_DIR := $(abspath $(FLOW_DIR)/../..)
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell cat $(PROJECT_DIR)/rtl/auth/puf_auth.f))
export SDC_FILE = $(FLOW_DIR)/puf_auth.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.6
# Hold repair aims 5 ps above zero (the controller's flow/config.mk aims 10 ps).
export HOLD_SLACK_MARGIN = 5
