ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/trk
SEED ?= 1
CONFIGS := default small wide

# CONFIG runs one configuration and UNIT_COVERAGE=0 builds without coverage
CONFIG ?=
UNIT_COVERAGE ?= 1
$(if $(filter-out $(CONFIGS),$(CONFIG)),$(error unknown configuration $(CONFIG)))
RUN := $(or $(CONFIG),$(CONFIGS))
COVERAGE_FLAGS := $(if $(filter 0,$(UNIT_COVERAGE)),,-F $(ROOT)/dv/coverage/coverage.f)

params_default := -GRANKS=2 -GGROUPS=20 -GGROUP_BITS=4 -GFINE_W=6 -GRAMP_CLOCKS=400000
params_small := -GRANKS=1 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=5 -GRAMP_CLOCKS=160000
params_wide := -GRANKS=4 -GGROUPS=6 -GGROUP_BITS=8 -GFINE_W=7 -GRAMP_CLOCKS=160000

RTL := $(addprefix $(ROOT)/rtl/,gly_pkg.sv gly_cfg_if.sv gly_evt_if.sv gly_code_if.sv \
	gly_shw_if.sv gly_job_if.sv gly_cres_if.sv gly_trk_if.sv gly_ram_sp.sv gly_popcount16.sv \
	gly_trk_fifo.sv gly_trk_vote.sv gly_trk_pi.sv gly_trk_osc.sv gly_trk.sv)
TB := $(addprefix $(ROOT)/dv/unit/trk/,gly_trk_tb_pkg.sv gly_trk_tb.sv)
COVERAGE := $(wildcard $(ROOT)/dv/coverage/*.f $(ROOT)/dv/coverage/*.vlt)

.PHONY: test $(addprefix run-,$(CONFIGS))

test:
	@pass=0; fail=0; \
	for c in $(RUN); do \
	  if $(MAKE) -s run-$$c; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "trk: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

define config_rules
$(BUILD)/$(1)/gly_trk_tb: $(RTL) $(TB) $(COVERAGE)
	@mkdir -p $(BUILD)
	@verilator --binary --timing -O2 -Wno-fatal -Wno-lint -Wno-style -j 0 \
		$(COVERAGE_FLAGS) $(params_$(1)) --top-module gly_trk_tb -Mdir $(BUILD)/$(1) -o gly_trk_tb \
		$(RTL) $(TB) >$(BUILD)/$(1).build.log 2>&1 || (tail -30 $(BUILD)/$(1).build.log; exit 1)

run-$(1): $(BUILD)/$(1)/gly_trk_tb
	@$(BUILD)/$(1)/gly_trk_tb +SEED=$(SEED) +verilator+coverage+file+$(BUILD)/$(1).dat > $(BUILD)/$(1).log 2>&1; \
	grep -E '^(PASS|FAIL|trk:)' $(BUILD)/$(1).log | sed 's/^/$(1): /'
	@grep -q '^trk: [0-9]* passed, 0 failed' $(BUILD)/$(1).log
endef

$(foreach c,$(CONFIGS),$(eval $(call config_rules,$(c))))
