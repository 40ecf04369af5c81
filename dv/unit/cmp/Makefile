ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/cmp
SEED ?= 1
JOBS ?= $(shell nproc)
CONFIGS := full large small fine7

# CONFIG runs one configuration and UNIT_COVERAGE=0 builds without coverage
CONFIG ?=
UNIT_COVERAGE ?= 1
$(if $(filter-out $(CONFIGS),$(CONFIG)),$(error unknown configuration $(CONFIG)))
RUN := $(or $(CONFIG),$(CONFIGS))
COVERAGE_FLAGS := $(if $(filter 0,$(UNIT_COVERAGE)),,-F $(ROOT)/dv/coverage/coverage.f)

params_full := -GRANKS=2 -GGROUPS=20 -GGROUP_BITS=4 -GFINE_W=6
params_large := -GRANKS=4 -GGROUPS=20 -GGROUP_BITS=8 -GFINE_W=6
params_small := -GRANKS=1 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=4
params_fine7 := -GRANKS=3 -GGROUPS=4 -GGROUP_BITS=8 -GFINE_W=7

RTL := $(addprefix $(ROOT)/rtl/,gly_pkg.sv gly_cfg_if.sv gly_ldg_if.sv gly_cres_if.sv \
	gly_lat_if.sv gly_evt_if.sv gly_popcount16.sv gly_cmp_replay.sv gly_cmp_lat.sv gly_cmp.sv)
TB := $(ROOT)/dv/unit/cmp/gly_cmp_tb.sv
DEPS := $(RTL) $(TB) $(ROOT)/dv/unit/cmp/gly_cmp_tests.svh $(wildcard $(ROOT)/dv/coverage/*.f $(ROOT)/dv/coverage/*.vlt)

.PHONY: test $(addprefix run-,$(CONFIGS))

# a configuration whose log has no summary line counts as one failure
test: $(addprefix run-,$(RUN))
	@for c in $(RUN); do \
	  grep -h "^cmp: [0-9]* passed" $(BUILD)/$$c.log || echo "cmp: 0 passed, 1 failed"; \
	done | awk '{ p += $$2; f += $$4 } END { print "cmp: " p " passed, " f " failed"; exit f > 0 }'

define config_rules
$(BUILD)/$(1)/gly_cmp_tb: $(DEPS)
	@mkdir -p $(BUILD)
	verilator --binary --timing -O2 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
		$(COVERAGE_FLAGS) -I$(ROOT)/dv/unit/cmp $(params_$(1)) --top-module gly_cmp_tb \
		-Mdir $(BUILD)/$(1) -o gly_cmp_tb $(RTL) $(TB) >$(BUILD)/$(1).build.log 2>&1 \
		|| (cat $(BUILD)/$(1).build.log; exit 1)

run-$(1): $(BUILD)/$(1)/gly_cmp_tb
	$(BUILD)/$(1)/gly_cmp_tb +SEED=$(SEED) +verilator+coverage+file+$(BUILD)/$(1).dat > $(BUILD)/$(1).log 2>&1; grep "^TEST\|^cmp:" $(BUILD)/$(1).log
endef

$(foreach c,$(CONFIGS),$(eval $(call config_rules,$(c))))
