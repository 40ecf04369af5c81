ROOT ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/cmd
RTL ?= $(ROOT)/rtl

SOURCES := $(RTL)/gly_pkg.sv $(RTL)/gly_cfg_if.sv $(RTL)/gly_job_if.sv $(RTL)/gly_ldg_if.sv \
	$(RTL)/gly_code_if.sv $(RTL)/gly_cmd_ledger.sv $(RTL)/gly_cmd_wdata.sv $(RTL)/gly_cmd_gen.sv \
	$(RTL)/gly_cmd_issue.sv $(RTL)/gly_cmd.sv tb_gly_cmd.sv

# builds: RANKS GROUPS GROUP_BITS LEDGER_DEPTH SEED
CONFIGS := full small single
full_PARAMS := 2 20 4 32 1
small_PARAMS := 4 4 8 4 2
single_PARAMS := 1 8 4 4 3

# CONFIG runs one configuration and UNIT_COVERAGE=0 builds without coverage
CONFIG ?=
UNIT_COVERAGE ?= 1
$(if $(filter-out $(CONFIGS),$(CONFIG)),$(error unknown configuration $(CONFIG)))
RUN := $(or $(CONFIG),$(CONFIGS))
COVERAGE_FLAGS := $(if $(filter 0,$(UNIT_COVERAGE)),,-F $(ROOT)/dv/coverage/coverage.f)

param = $(word $(2),$($(1)_PARAMS))

JOBS ?= 2
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j $(JOBS) \
	$(COVERAGE_FLAGS)

.PHONY: test $(CONFIGS)

test:
	@pass=0; fail=0; \
	for c in $(RUN); do \
	  if $(MAKE) -s $$c; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "cmd: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(CONFIGS): %:
	@mkdir -p $(BUILD)
	@verilator $(VFLAGS) --top-module tb_gly_cmd --Mdir $(BUILD)/$* \
	  -GRANKS=$(call param,$*,1) -GGROUPS=$(call param,$*,2) \
	  -GGROUP_BITS=$(call param,$*,3) -GLEDGER_DEPTH=$(call param,$*,4) \
	  -GSEED=$(call param,$*,5) $(SOURCES) > $(BUILD)/$*.build.log 2>&1 \
	  || (tail -20 $(BUILD)/$*.build.log; exit 1)
	@$(BUILD)/$*/Vtb_gly_cmd +verilator+coverage+file+$(BUILD)/$*.dat > $(BUILD)/$*.log 2>&1; grep -v '^- ' $(BUILD)/$*.log | tail -4
	@grep -q '^PASS' $(BUILD)/$*.log
