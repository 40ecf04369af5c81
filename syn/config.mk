export PLATFORM = asap7
export DESIGN_NAME = gly_top
export DESIGN_NICKNAME ?= gly_top

export PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell sed -e 's/\#.*//' $(PROJECT_ROOT)/rtl/gly.f))
export VERILOG_DEFINES = -DGLY_ASAP7_MACROS

export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 0
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# the layout runs at one rank of four groups of four bits, because the
# default build is far above what the flow routes in one piece here
ifeq ($(DESIGN_NICKNAME),gly_top_small)
export VERILOG_TOP_PARAMS = RANKS 1 GROUPS 4 GROUP_BITS 4 FINE_W 6
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 20
endif
