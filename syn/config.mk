export PLATFORM = asap7

# UNIT names one unit to be laid out on its own (make pnr)
ifeq ($(UNIT),)
export DESIGN_NAME = gly_top
export DESIGN_NICKNAME ?= gly_top
else
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
endif

export PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell sed -e 's/\#.*//' $(PROJECT_ROOT)/rtl/gly.f))
export VERILOG_DEFINES = -DGLY_ASAP7_MACROS

export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
ifneq ($(UNIT),)
# the unit comes from unit_elab.tcl, elaborated and written out as Verilog
export VERILOG_FILES = $(WORK_HOME)/elab/$(UNIT).v
export SYNTH_HDL_FRONTEND =
endif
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
# a fixed core of about 35 % utilization, so that the hand placement of the
# memory macros stays inside it
export CORE_UTILIZATION =
export DIE_AREA = 0 0 228 228
export CORE_AREA = 1.026 1.08 226.998 226.908
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/macro_place.tcl
export PLACE_DENSITY = 0.55
# the core is far from congested at this density, and the placer's
# routability passes cost most of its run time at this size
export GPL_ROUTABILITY_DRIVEN = 0
export SKIP_LAST_GASP = 1
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 20
endif

# a unit at the layout size, with the macros placed by the flow
ifneq ($(UNIT),)
export UNIT_TOP_PARAMS = RANKS 1 GROUPS 4 GROUP_BITS 4 FINE_W 6
# A unit has thousands of port bits, most of them without a load, so its die
# is set by the perimeter the pins need rather than by its cells. The pins are
# placed two tracks apart on M4 and M5 (96 nm) to leave the router room for a
# via beside each pin, which needs a side of about 0.026 um per port bit. The
# 5 um ring between the pins and the rows is where their wires fan in.
# gly_trk is the exception: its cells (about 8,300 um2) would fill a core
# sized for its pins to 58 %, which detailed routing does not finish in
# hours, so its die is sized for a utilization of about 37 %.
DIE_SIDE_gly_regs = 140
DIE_SIDE_gly_trk = 160
DIE_SIDE_gly_lvl = 125
DIE_SIDE_gly_seq = 120
DIE_SIDE_gly_eye = 115
DIE_SIDE_gly_upd = 110
DIE_SIDE_gly_cmd = 110
DIE_SIDE_gly_cmp = 110
DIE_SIDE = $(DIE_SIDE_$(UNIT))
export CORE_UTILIZATION =
export DIE_AREA = 0 0 $(DIE_SIDE) $(DIE_SIDE)
export CORE_AREA = 5 5 $(shell echo $$(($(DIE_SIDE) - 5))) $(shell echo $$(($(DIE_SIDE) - 5)))
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
export PLACE_DENSITY = 0.60
# the placer's timing and routability passes cost most of its run time, and
# the repairs after placement and clock-tree synthesis close the timing
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
export SKIP_LAST_GASP = 1
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 20
endif
