FLOW_HOME ?= /opt/orfs/flow
BUILD ?= $(abspath ../build/syn)
NUM_CORES ?= $(shell nproc)
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) WORK_HOME=$(BUILD) NUM_CORES=$(NUM_CORES)
REPORT = $(BUILD)/reports/asap7/gly_top/base

.PHONY: synth pnr netlist
synth:
	@test -d $(FLOW_HOME) || (echo "missing OpenROAD flow at $(FLOW_HOME)"; exit 1)
	@mkdir -p $(BUILD)
	$(ORFS) synth > $(BUILD)/synth.log 2>&1 || (tail -30 $(BUILD)/synth.log; exit 1)
	$(ORFS) floorplan > $(BUILD)/floorplan.log 2>&1 || (tail -30 $(BUILD)/floorplan.log; exit 1)
	PNR_STAGE=2_floorplan $(ORFS) run RUN_SCRIPT=$(abspath pnr_report.tcl) RUN_LOG_NAME_STEM=floorplan_timing \
	  > $(REPORT)/floorplan_timing.rpt 2>&1 || (echo "timing report failed"; exit 1)
	@set -e; for figure in "cells$$" "Chip area" "fakeram"; do \
	  grep -E "$$figure" $(REPORT)/synth_stat.txt || (echo "missing $$figure in synth_stat"; exit 1); \
	done
	@set -e; for figure in "tns max" "wns max" "worst slack max" "clk period_min"; do \
	  grep -E "^$$figure" $(REPORT)/2_floorplan_final.rpt || (echo "missing $$figure in the timing report"; exit 1); \
	done
	@awk '/^worst slack max/{found=1; if ($$4 < 0) bad=1} END{exit !found || bad}' $(REPORT)/2_floorplan_final.rpt \
	  || (echo "negative setup slack"; exit 1)
	@echo "worst setup path, slow corner, floorplan stage:"
	@awk '/report_checks -path_delay max$$/{f=1;next} f&&/^====/{exit} f' $(REPORT)/2_floorplan_final.rpt \
	  | grep -E "^(Startpoint|Endpoint)|slack" | grep -B2 slack || (echo "missing worst setup path"; exit 1)
	@set -e; for path in phyupd_ack ledger_head; do \
	  echo "$$path, slow corner, floorplan stage:"; \
	  awk -v h="== path $$path WC max" '$$0==h{f=1;next} /^== /{f=0} f' $(REPORT)/floorplan_timing.rpt \
	    | grep -E "^(Startpoint|Endpoint)|slack" | grep -B2 slack || (echo "missing $$path path"; exit 1); \
	done

# layout unit by unit at the layout size named in config.mk
UNITS ?= gly_regs gly_seq gly_cmd gly_cmp gly_eye gly_lvl gly_trk gly_upd
MACRO_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x32.lib
UNIT_PARAMS = $(shell sed -n 's/^export UNIT_TOP_PARAMS = //p' config.mk)

pnr:
	@test -d $(FLOW_HOME) || (echo "missing OpenROAD flow at $(FLOW_HOME)"; exit 1)
	@set -e; for unit in $(UNITS); do $(MAKE) --no-print-directory pnr-$$unit; done
	bash check_pnr.sh $(BUILD) $(UNITS)

pnr-%:
	@mkdir -p $(BUILD)/elab $(BUILD)/reports/asap7/$*/base
	UNIT=$* PROJECT_ROOT=$(abspath ..) UNIT_TOP_PARAMS="$(UNIT_PARAMS)" \
	  MACRO_LIB=$(MACRO_LIB) UNIT_VERILOG=$(BUILD)/elab/$*.new.v \
	  yosys -c unit_elab.tcl > $(BUILD)/elab/$*.log 2>&1 || (tail -20 $(BUILD)/elab/$*.log; exit 1)
	@# an unchanged unit keeps its netlist and layout stages
	@cmp -s $(BUILD)/elab/$*.new.v $(BUILD)/elab/$*.v || mv $(BUILD)/elab/$*.new.v $(BUILD)/elab/$*.v
	$(ORFS) UNIT=$* > $(BUILD)/pnr_$*.log 2>&1 || (tail -30 $(BUILD)/pnr_$*.log; exit 1)
	$(ORFS) UNIT=$* run RUN_SCRIPT=$(abspath pnr_report.tcl) RUN_LOG_NAME_STEM=pnr_timing \
	  > $(BUILD)/reports/asap7/$*/base/pnr_timing.rpt 2>&1 || (echo "timing report failed"; exit 1)

# synthesis only of the whole top at the layout size, for the netlist checks
PNR = $(ORFS) DESIGN_NICKNAME=gly_top_small
netlist:
	@test -d $(FLOW_HOME) || (echo "missing OpenROAD flow at $(FLOW_HOME)"; exit 1)
	@mkdir -p $(BUILD)
	$(PNR) synth > $(BUILD)/synth.log 2>&1 || (tail -30 $(BUILD)/synth.log; exit 1)
	@# an interface member driven in two modules is tied off by the synthesis, so
	@# such a netlist is removed rather than simulated
	@log=$(BUILD)/logs/asap7/gly_top_small/base/1_2_yosys.log; test -f $$log || (echo "missing $$log"; exit 1); \
	  ! grep -A2 "multiple conflicting drivers" $$log \
	  || (rm -f $(BUILD)/results/asap7/gly_top_small/base/1_2_yosys.v; echo "conflicting drivers in the netlist"; exit 1)
