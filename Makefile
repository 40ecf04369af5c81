SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1

RTL_F := rtl/gly.f
DV_F := dv/dv.f
RTL_SRC := $(shell sed -e 's/\#.*//' $(RTL_F))

VERILATOR ?= verilator

# Every Verilator build compiles its C++ through scripts/compile.sh and ccache.
# The runtime library is the same in every build, and the mutant copies of one
# testbench differ in a few generated files only.
export OBJCACHE ?= $(CURDIR)/scripts/compile.sh
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
# More output groups than jobs, so that make can balance the large test processes
# across the jobs it has.
VFLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) -O2 --output-groups 16
# Optimization of the generated C++ of a testbench. At -O2 a top-level test
# takes about 12 % less CPU time than at the default -Os, and the build about
# 3 CPU-minutes more, because only the files that are not test processes are
# compiled at this level.
CXX_OPT ?= OPT_FAST=-O2
LINT_FLAGS := --lint-only -Wall rtl/lint_waivers.vlt
COV_FLAGS := -F dv/coverage/coverage.f

# tests run at the default size; a test listed in doc/known_issues.rst does
# not fail the target when it fails on the messages of its bullet alone
TESTS := $(shell sed -e 's/\#.*//' dv/tests/test_list.txt)
KNOWN_FAIL := $(shell python3 scripts/known_fail.py)

# parameter corners of the tested range: name and -G overrides
CORNERS := small large wide fine5 fine7 proof
small_G := -GRANKS=1 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=6
large_G := -GRANKS=4 -GGROUPS=20 -GGROUP_BITS=8 -GFINE_W=6
wide_G := -GRANKS=2 -GGROUPS=8 -GGROUP_BITS=8 -GFINE_W=6
fine5_G := -GRANKS=2 -GGROUPS=8 -GGROUP_BITS=4 -GFINE_W=5
fine7_G := -GRANKS=2 -GGROUPS=8 -GGROUP_BITS=4 -GFINE_W=7
proof_G := -GRANKS=2 -GGROUPS=2 -GGROUP_BITS=4 -GFINE_W=4 -GLEDGER_DEPTH=4

.PHONY: all lint elab test corners coverage formal mutants synth pnr netlist clean
all: lint elab test

# lint, every corner of the tested range
lint:
	$(VERILATOR) $(LINT_FLAGS) --top-module gly_top -f $(RTL_F)
	@set -e; $(foreach c,$(CORNERS),echo "lint $(c)"; $(VERILATOR) $(LINT_FLAGS) --top-module gly_top -f $(RTL_F) $($(c)_G);)
	slang --quiet --top gly_top -f $(RTL_F)
	@echo "lint passed"

# elaboration checks
elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -s syn/elab.ys && echo "elab passed"

# unit testbenches of the hardest units
UNITS := cmd cmp eye lvl regs seq trk upd

# one configuration without coverage, for example make unit-eye
# UNIT_CONFIG=default UNIT_COVERAGE=0, builds in a folder that make coverage
# does not read
UNIT_CONFIG ?=
UNIT_COVERAGE ?= 1
UNIT_BUILD = $(abspath $(BUILD))/unit$(if $(filter 0,$(UNIT_COVERAGE)),-nocov)/$*

# Unit testbenches whose runs take a few seconds compile at -O0, which cuts
# the CPU time of their target by a quarter to two thirds. The update unit's
# testbench is 25 MB of C++ in one output group, which took about 150 CPU
# seconds to build and 3 to run at -Os, 68 and 40 at -O0, and 130 and 4 at
# -O1.
QUICK_UNITS := cmd eye lvl seq upd

unit-%:
	@mkdir -p $(UNIT_BUILD)
	@export GLY_CXX_OPT=$(if $(filter $*,$(QUICK_UNITS)),-O0); \
	if [ -f dv/unit/$*/Makefile ]; then \
	  $(MAKE) -s -C dv/unit/$* BUILD=$(UNIT_BUILD) CONFIG=$(UNIT_CONFIG) UNIT_COVERAGE=$(UNIT_COVERAGE); \
	else \
	  UNIT_CONFIG=$(UNIT_CONFIG) UNIT_COVERAGE=$(UNIT_COVERAGE) bash dv/unit/$*/run.sh $(UNIT_BUILD); \
	fi

UNIT_PARALLEL ?= 4
unit:
	@mkdir -p $(BUILD)
	@printf '%s\n' $(UNITS) | xargs -P $(UNIT_PARALLEL) -I{} sh -c \
	  '$(MAKE) -s --no-print-directory unit-{} > $(BUILD)/unit-{}.log 2>&1 && echo pass > $(BUILD)/unit-{}.rc || echo fail > $(BUILD)/unit-{}.rc'
	@pass=0; fail=0; \
	for u in $(UNITS); do \
	  if grep -q pass $(BUILD)/unit-$$u.rc; then pass=$$((pass+1)); echo "PASS unit $$u"; \
	  else fail=$$((fail+1)); echo "FAIL unit $$u"; tail -5 $(BUILD)/unit-$$u.log; fi; \
	done; \
	echo "unit: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# top-level testbench
TB_SRC := $(RTL_SRC) $(shell sed -e 's/\#.*//' -e '/^[-+]/d' $(DV_F) dv/ver.f 2>/dev/null) \
  $(wildcard dv/tb/*.svh dv/tb/*.cpp dv/tests/*.svh dv/coverage/*.f dv/coverage/*.vlt)

# build one testbench: binary path, extra options
define build_tb
	@mkdir -p $(dir $(1))
	@GLY_SPLIT_GROUPS=1 $(VERILATOR) --binary $(VFLAGS) $(if $(CXX_OPT),-MAKEFLAGS "$(CXX_OPT)") $(COV_FLAGS) -f $(RTL_F) -f $(DV_F) --top-module gly_tb $(2) \
	  dv/tb/gly_inline.cpp -Mdir $(dir $(1))obj -o ../$(notdir $(1)) > $(dir $(1))build.log 2>&1 \
	  || (tail -40 $(dir $(1))build.log; echo "BUILD FAILED"; exit 1)
endef

# extra build options of the default testbench, for example a training-only
# build of a mutant copy
TB_OPTIONS ?=
TB := $(BUILD)/tb/gly_tb
$(TB): $(TB_SRC)
	$(call build_tb,$@,$(TB_OPTIONS))

# training corners of the tested range, a small build each with the training tests only
TRAIN_CORNERS := one_rank four_ranks four_groups eight_bits fine5 fine7
one_rank_T := $(small_G)
four_ranks_T := -GRANKS=4 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=6
four_groups_T := -GRANKS=2 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=6
eight_bits_T := -GRANKS=2 -GGROUPS=4 -GGROUP_BITS=8 -GFINE_W=6
fine5_T := -GRANKS=2 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=5
fine7_T := -GRANKS=2 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=7
# The tracking corner runs the restart and settle ramp tests at the layout
# size, and its build holds the class of its one test alone.
RAMP_CORNERS := one_rank_ramp
one_rank_ramp_T := $(small_G)
CORNERS_BUILT := $(RAMP_CORNERS) $(TRAIN_CORNERS)
CORNER_TBS := $(foreach c,$(CORNERS_BUILT),$(BUILD)/corner/$(c)/gly_tb)
CORNER_TESTS := $(addprefix corner_,$(CORNERS_BUILT))
corner_define = $(if $(filter $(1),$(RAMP_CORNERS)),GLY_RAMP_ONLY,GLY_TRAINING_ONLY)

# Make coverage reads no corner run, so the corners build without coverage.
# Their evaluation code is compiled at -O1 and their test processes at -O0.
# Built from an empty compiler cache and run, the fine7 corner then took 169
# CPU seconds, 18 of them in its run, against 262 and 135 with all of its C++
# at -O0.
$(CORNER_TBS): COV_FLAGS :=
$(CORNER_TBS): CXX_OPT := OPT_FAST=-O1
$(CORNER_TBS): $(BUILD)/corner/%/gly_tb: $(TB_SRC)
	$(call build_tb,$@,+define+$(call corner_define,$*) $($*_T))

# the corner builds run side by side, two compile jobs each
CORNER_PARALLEL := $(shell echo $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )))
corners:
	@$(MAKE) -j $(CORNER_PARALLEL) --no-print-directory JOBS=2 $(CORNER_TBS)

# Every run starts from random initial state. Its seed is drawn from the test
# name, so a failure repeats with the same command.
rand_init = +verilator+rand+reset+2 +verilator+seed+$$(( $$(printf %s $(1) | cksum | cut -d' ' -f1) % 65521 + 1 ))

# run one test: binary, test name
define run_tb
	@mkdir -p $(BUILD)/test
	@$(1) +TEST=$(2) +SEED=$(SEED) $(call rand_init,$(2)) +verilator+coverage+file+$(BUILD)/test/$(2).dat \
	  > $(BUILD)/test/$(2).log 2>&1; \
	grep -q "^TEST $(2) PASSED" $(BUILD)/test/$(2).log && echo "PASS $(2)" \
	  || (tail -5 $(BUILD)/test/$(2).log; echo "FAIL $(2)"; exit 1)
endef

$(addprefix run-,$(CORNER_TESTS)): run-corner_%: $(BUILD)/corner/%/gly_tb
	$(call run_tb,$<,corner_$*)

run-%: $(TB)
	$(call run_tb,$(TB),$*)

# every run writes its coverage data next to its log, for make coverage
COV_DATA = find $(BUILD)/test $(BUILD)/unit -name '*.dat' ! -name '*__verFiles.dat'

# tests, parallel runs, extra make options
run_all = printf '%s\n' $(1) | xargs -P $(2) -I{} sh -c '$(MAKE) -s --no-print-directory $(3) run-{} > /dev/null 2>&1; true'

# The test target keeps about JOBS processes busy, because runs that share the
# cores with more than that take longer in CPU time as well. The unit
# testbenches run two at a time beside the top-level build, whose front end
# uses one core. The corners are built and run one after another on their own
# lanes, two of them from four cores up, which end about when the top-level
# tests do. The top-level tests start in the order of the test list, which
# puts the longest first.
CORNER_LANES := $(if $(filter 1 2 3,$(JOBS)),1,2)
TEST_LANES := $(shell echo $$(( $(JOBS) > $(CORNER_LANES) ? $(JOBS) - $(CORNER_LANES) : 1 )))

test:
	@mkdir -p $(BUILD)/test $(BUILD)/unit
	@$(COV_DATA) -delete; touch $(BUILD)/test/coverage.stamp
	@rm -f $(BUILD)/test/*.log
	@OMP_NUM_THREADS=1 $(MAKE) -s --no-print-directory unit UNIT_PARALLEL=2 > $(BUILD)/unit.log 2>&1 & \
	$(call run_all,$(CORNER_TESTS),$(CORNER_LANES),JOBS=1) & \
	if $(MAKE) -s --no-print-directory $(TB); then $(call run_all,$(TESTS),$(TEST_LANES)); fi; \
	wait
	@cat $(BUILD)/unit.log
	@pass=0; fail=0; known=0; \
	for t in $(TESTS) $(CORNER_TESTS); do \
	  if grep -qs "^TEST $$t PASSED" $(BUILD)/test/$$t.log; then pass=$$((pass+1)); echo "PASS $$t"; \
	  elif echo " $(KNOWN_FAIL) " | grep -q " $$t "; then \
	    if python3 scripts/known_fail.py $$t $(BUILD)/test/$$t.log; then known=$$((known+1)); echo "KNOWN-FAIL $$t"; \
	    else fail=$$((fail+1)); echo "FAIL $$t"; fi; \
	  else fail=$$((fail+1)); echo "FAIL $$t"; tail -5 $(BUILD)/test/$$t.log; fi; \
	done; \
	upass=$$(sed -n 's/^unit: \([0-9]*\) passed, \([0-9]*\) failed/\1/p' $(BUILD)/unit.log); \
	ufail=$$(sed -n 's/^unit: \([0-9]*\) passed, \([0-9]*\) failed/\2/p' $(BUILD)/unit.log); \
	pass=$$((pass + $${upass:-0})); fail=$$((fail + $${ufail:-1})); \
	echo "known failures, run and listed in doc/known_issues.rst: $$known"; \
	echo "tests: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

coverage:
	@python3 scripts/coverage.py --build $(BUILD) --tests "$(TESTS)" --units "$(UNITS)" --known "$(KNOWN_FAIL)"

# figures over further channels and ramp phases, outside the CI
SWEEPS := centring centring-field tracking scenarios
SWEEP_PARALLEL ?= 2
SWEEP_OPTIONS ?=
.PHONY: $(addprefix sweep-,$(SWEEPS))
$(addprefix sweep-,$(SWEEPS)): sweep-%: $(TB)
	@python3 scripts/sweep.py $* --tb $(TB) --build $(BUILD) --parallel $(SWEEP_PARALLEL) $(SWEEP_OPTIONS)

# the proofs are single-threaded, so they run side by side
formal:
	$(MAKE) -C dv/formal -j $(JOBS)

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# synthesized netlist at the layout size: outputs known after reset from X in
# Icarus, then the smoke test in the Verilator testbench, outside the CI
FLOW_HOME ?= /opt/orfs/flow
STDCELL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NET := $(BUILD)/netlist
NETLIST := $(NET)/results/asap7/gly_top_small/base/1_2_yosys.v

$(NETLIST): $(RTL_SRC) syn/config.mk syn/constraint.sdc
	$(MAKE) -C syn netlist BUILD=$(abspath $(NET)) NUM_CORES=$(JOBS)

NET_TB := $(NET)/tb/gly_tb

# Verilator takes no UDP tables, so its cells are the combinational models
# without them and a plain flop model. The netlist has no parameters, so the
# size overrides of the testbench are dropped with a warning, and any port
# that is not found fails.
$(NET_TB): $(NETLIST) $(TB_SRC) dv/netlist/gly_net_flops.v dv/models/fakeram7_256x32.sv
	@mkdir -p $(NET)/cells $(NET)/tb
	@for file in $(filter-out %SEQ_RVT_TT_220101.v,$(wildcard $(STDCELL)/*RVT*.v)); do \
	  sed -e '/^primitive/,/^endprimitive/d' $$file > $(NET)/cells/$$(basename $$file); done
	$(VERILATOR) --binary $(VFLAGS) -DGLY_NETLIST -Wwarn-PINNOTFOUND $(small_G) \
	  $(NET)/cells/*.v dv/netlist/gly_net_flops.v $(STDCELL)/empty.v dv/models/fakeram7_256x32.sv \
	  rtl/gly_pkg.sv $(NETLIST) -f $(DV_F) --top-module gly_tb \
	  -Mdir $(NET)/tb/obj -o ../gly_tb > $(NET)/tb.build.log 2>&1 || (tail -30 $(NET)/tb.build.log; exit 1)
	@! grep "%Warning-PINNOTFOUND" $(NET)/tb.build.log | grep -v "Parameter not found" || (rm -f $@; exit 1)

netlist: $(NETLIST)
	@cells="$(wildcard $(STDCELL)/*RVT*.v)"; test -n "$$cells" -a -f $(STDCELL)/empty.v \
	  || (echo "missing cell models in $(STDCELL)"; exit 1)
	iverilog -g2012 -o $(NET)/reset.vvp rtl/gly_pkg.sv $(wildcard $(STDCELL)/*RVT*.v) $(STDCELL)/empty.v \
	  dv/models/fakeram7_256x32.sv $(NETLIST) dv/netlist/gly_net_reset_tb.sv > $(NET)/reset.build.log 2>&1 \
	  || (tail -20 $(NET)/reset.build.log; exit 1)
	vvp -n $(NET)/reset.vvp > $(NET)/reset.log 2>&1
	@grep "^NETLIST RESET PASSED" $(NET)/reset.log || (grep -m 20 "ERROR\|^NETLIST" $(NET)/reset.log; exit 1)
	@$(MAKE) --no-print-directory $(NET_TB)
	$(NET_TB) +TEST=smoke +SEED=$(SEED) $(call rand_init,netlist_smoke) > $(NET)/smoke.log 2>&1; \
	grep -q "^TEST smoke PASSED" $(NET)/smoke.log \
	  && echo "PASS netlist smoke" || (tail -5 $(NET)/smoke.log; echo "FAIL netlist smoke"; exit 1)

clean:
	rm -rf $(BUILD)

# targets that the continuous integration runs, in order
CI_TARGETS := lint elab formal test coverage mutants
print-ci-targets:
	@echo $(CI_TARGETS)
