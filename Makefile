SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# the testbenches' timing coroutines make C++ files of over 10 MB, which gcc takes
# over half an hour to build at the default -Os and about two minutes at -O0.
# --output-split does not help at -O1, because Verilator inlines every tb_top test
# task into one coroutine, which stays one 12 MB function. -fno-inline-funcs is
# refused (IMPURE), since the tasks read module variables.
# Loops over the 64 range entries of a domain are kept as loops, because unrolled
# they make a 57 MB C++ file per slice that gcc needs over 10 minutes for.
# Verilator emits the logic of every instance as functions of its own, inlined or not,
# so the top-level C++ holds one copy of the tile agent and router per tile and one of
# the slice per slice. Hierarchical verilation, which would share one copy, stops with
# an internal error on the tile agent's type parameters, and the NI and slice have them too.
# Neither the Verilator runtime nor the generated C++ throws or catches, so -fno-exceptions
# changes no result. It cuts gcc's time for the tb_top coroutine file by about 30 percent,
# because gcc lowers the cleanup regions of a coroutine in time that grows faster than
# its size.
# A build line can raise the design's C++ to -O1 with -MAKEFLAGS OPT_FAST=-O1 and
# -MAKEFLAGS OPT_GLOBAL=-O1. Every file that holds a coroutine then stays at OPT_SLOW, and
# so does every group file, which may include one, so only builds with --output-groups 0
# gain. Those files take the slow precompiled header, because gcc refuses one built at
# another optimization level. The rules reach Verilator's make through the environment
# and are read from --eval before its makefile, where .DEFAULT_GOAL keeps their targets
# from becoming the goal. With OPT_SLOW equal to OPT_FAST the slow precompiled header
# would be the same file as the fast one, so it is linked to it rather than compiled again.
SIM_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
            --x-assign unique --x-initial unique -O2 --build-jobs 2 --unroll-count 8 \
            -CFLAGS -fno-exceptions -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
            -MAKEFLAGS "'--eval=\$$(eval \$$(value VERILATED_RULES))'"

define VERILATED_RULES
.DEFAULT_GOAL := default
ifeq ($$(OPT_FAST),$$(OPT_SLOW))
%.slow.gch: %.fast.gch
	ln -f $$< $$@
else
COROUTINE_OBJS := $$(patsubst %.cpp,%.o,$$(shell grep -l -e VlCoroutine -e '^\#include ".*\.cpp"' *.cpp))
$$(COROUTINE_OBJS): private override OPT_FAST = $$(OPT_SLOW)
$$(COROUTINE_OBJS): private override VK_PCH_I_FAST = $$(VK_PCH_I_SLOW)
$$(COROUTINE_OBJS): $$(wildcard *__pch.h).slow.gch
endif
endef
export VERILATED_RULES

# Verilator joins its C++ files into as many groups as --build-jobs, unless OUTPUT_GROUPS
# is set (0 compiles each file alone). The benches of the planted faults set
# --output-groups 0 in their builds.lst lines, so that a fault's copy recompiles only
# the files that its fault changed and takes the rest from the compiler cache.
OUTPUT_GROUPS ?=
ifneq ($(OUTPUT_GROUPS),)
GROUP_FLAGS = --output-groups $(OUTPUT_GROUPS)
endif

# line coverage and cover points in every build, the mutant copies included, and
# dv/coverage/coverage.vlt turns line coverage off for the testbenches
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
SIM_FLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
COVER_FILES = -f dv/coverage/cover.f
endif

BUILD_LISTS = $(sort $(wildcard dv/*/builds.lst))
TEST_LISTS = $(sort $(wildcard dv/*/tests.lst))
# the longest builds first, so that make -j starts them early, with large and small top-level
# builds interleaved to keep the peak memory of make -j2 down
LONG_BUILDS = top_large top_small top_reduced noc_large noc_small
BUILD_NAMES = $(LONG_BUILDS) $(filter-out $(LONG_BUILDS),$(shell cat $(BUILD_LISTS) /dev/null | sed -e 's/\#.*//' | awk 'NF {print $$1}'))

# shipped builds, checked by lint and elab
TOPS = cmg_small cmg_large

.PHONY: all build long-builds other-builds test run-tests coverage lint elab model mutants formal clean $(addprefix build-,$(BUILD_NAMES)) \
        $(addprefix lint-,$(TOPS)) $(addprefix elab-,$(TOPS))

all: lint elab test

# one verilator build per line of dv/*/builds.lst: name top file.f [args]
$(addprefix build-,$(BUILD_NAMES)): build-%:
	@line=$$(cat $(BUILD_LISTS) | sed -e 's/\#.*//' | awk -v n=$* '$$1 == n'); \
	test -n "$$line" || { echo "no build named $*"; exit 1; }; \
	set -- $$line; name=$$1; top=$$2; flist=$$3; shift 3; \
	mkdir -p $(BUILD)/$$name; \
	TIMEFORMAT='%0R %0U %0S'; \
	{ time $(VERILATOR) $(SIM_FLAGS) -f $$flist $(COVER_FILES) --top-module $$top -Mdir $(BUILD)/$$name "$$@" $(GROUP_FLAGS) \
	  > $(BUILD)/$$name/build.log 2>&1; } 2> $(BUILD)/$$name/build.time \
	  || { tail -40 $(BUILD)/$$name/build.log; exit 1; }; \
	read -r wall user system < $(BUILD)/$$name/build.time; \
	echo "built $$name ($$wall s, cpu $$((user + system)) s)"

build: $(addprefix build-,$(BUILD_NAMES))

# the same builds in two sets, for CI to run side by side
long-builds: $(addprefix build-,$(LONG_BUILDS))
other-builds: $(addprefix build-,$(filter-out $(LONG_BUILDS),$(BUILD_NAMES)))

test: build
	COVERAGE=$(COVERAGE) bash dv/run_suite.sh $(BUILD) $(TEST_LISTS)

# the tests alone, on the builds that an earlier make build left
run-tests:
	COVERAGE=$(COVERAGE) bash dv/run_suite.sh $(BUILD) $(TEST_LISTS)

# merges the coverage files that make test left and reports the RTL's line, branch and
# cover-property figures; it runs no test
coverage:
	python3 dv/coverage/report.py $(BUILD) $(TEST_LISTS)

# verilator -Wall with the waivers in rtl/lint.vlt, then slang, on every build
lint: $(addprefix lint-,$(TOPS))

$(addprefix lint-,$(TOPS)): lint-%:
	@mkdir -p $(BUILD)/lint; status=0; \
	log=$(BUILD)/lint/$*.verilator.log; \
	if $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f dv/cmg_sim.f --top-module $* > $$log 2>&1; \
	then echo "lint $* verilator: clean"; \
	else grep -v '^ ' $$log | head -60; echo "lint $* verilator: FAILED"; status=1; fi; \
	log=$(BUILD)/lint/$*.slang.log; \
	if $(SLANG) -Werror -f dv/cmg_sim.f --top $* > $$log 2>&1; \
	then echo "lint $* slang: clean"; \
	else grep -E 'error|warning' $$log | head -60; echo "lint $* slang: FAILED"; status=1; fi; \
	exit $$status

# yosys read_slang and proc, failing on latches, loops, undriven or multiply driven nets
elab: $(addprefix elab-,$(TOPS))

$(addprefix elab-,$(TOPS)): elab-%:
	@mkdir -p $(BUILD)/elab; log=$(BUILD)/elab/$*.log; \
	if ELAB_TOP=$* ELAB_DIR=$(BUILD)/elab $(YOSYS) -q -l $$log -c syn/elab.tcl > /dev/null 2>&1; \
	then echo "elab $*: clean, $$(awk '$$2 == "cells" {n=$$1} END {print n}' $(BUILD)/elab/$*.stat) cells after proc"; \
	else grep -E 'ERROR|undriven' $$log | head -40; \
	  grep -s -A12 Warning $(BUILD)/elab/$*.check | head -80; echo "elab $*: FAILED"; exit 1; fi

# outside CI: the Murphi models, the reference rule's counterexample and the planted faults
# of every model
model:
	$(MAKE) -C dv/murphi all reference faults msg-faults chi-faults

# SymbiYosys proofs of dv/formal/proofs.lst, FORMAL_JOBS at a time, failing on any result but a pass
FORMAL_JOBS ?= 1

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run.sh $(BUILD)/formal

# planted one-line faults of the enabled units, each on a copy of the RTL
# The copies build with the flags of the test builds, so that the compiler cache that
# the test builds filled serves every file a fault leaves alone. Coverage slows the
# waiter bench's runs by about a third, less than the compiles that this saves there.
# Three or more rows on one unit testbench share a copy with their faults as runtime
# switches, and rows on top_small each take a plain copy (see dv/mutants/run.sh).
mutants:
	bash dv/mutants/run.sh

# outside CI: stock synthesis of a whole build, each module once, timed by OpenSTA at the slow corner
SYNTH_TOP ?= cmg_large

.PHONY: synth
synth:
	bash syn/synth.sh $(SYNTH_TOP) $(BUILD)/synth

# outside CI: OpenSTA on the netlists that make synth left for SYNTH_TOP, linked whole
# (or around the nodes listed in STA_NODES), for the paths that cross units
.PHONY: sta
sta:
	bash syn/sta_whole.sh $(BUILD)/synth/$(SYNTH_TOP) $(BUILD)/sta/$(SYNTH_TOP)

# outside CI: the gate-level checks of dv/gate in Icarus on the netlists that make synth
# left for cmg_small in GATE_SYNTH, GATE_MODE units (each unit alone through reset), whole
# (tb_gate on the whole netlist), all (both), node (tb_gate with one tile node and one
# slice node in gates and the other units at Yosys word level) or rtl (tb_gate on the RTL
# in Verilator), with results in GATE_OUT
GATE_MODE ?= all
GATE_SYNTH ?= $(BUILD)/synth/cmg_small
GATE_OUT ?= $(GATE_SYNTH)/gate

.PHONY: gate
gate:
	bash dv/gate/run.sh $(GATE_SYNTH) $(GATE_MODE) $(GATE_OUT)

# outside CI: stock ASAP7 layout of the distinct units of the small build, one after
# another, each in $(BUILD)/pnr/<unit>. The waiter, the range home and the CHI port, far
# past 40,000 cells, go at the reduced preset. The tile agent goes whole, about 50,000
# cells, because the launch path passes straight through its window unit.
PNR_UNITS = cmg_csr cmg_recovery_log cmg_noc_ni cmg_noc_ni_slice cmg_noc_router \
            cmg_tile_agent \
            cmg_slice_dispatch cmg_slice_events cmg_slice_local cmg_slice_merge \
            cmg_slice_errors cmg_amo_unit cmg_qlock_home cmg_barrier cmg_waiter cmg_range_home \
            cmg_chi_port_top
PNR_UNIT ?= $(PNR_UNITS)

PNR_MODULE_cmg_noc_ni_slice = cmg_noc_ni
PNR_PARAMS_cmg_noc_ni_slice = HasSlice=1
PNR_UTILIZATION_cmg_noc_ni = 12
PNR_UTILIZATION_cmg_slice_events = 30
PNR_PARAMS_cmg_waiter = Cfg=cmg_pkg::CmgCfgReduced
PNR_PARAMS_cmg_range_home = Cfg=cmg_pkg::CmgCfgReduced
PNR_PARAMS_cmg_chi_port_top = Cfg=cmg_pkg::CmgCfgReduced

.PHONY: pnr
pnr:
	@status=0; \
	$(foreach unit,$(PNR_UNIT),PNR_UTILIZATION=$(PNR_UTILIZATION_$(unit)) \
	  nice bash syn/orfs/run_pnr.sh $(BUILD)/pnr/$(unit) \
	  $(or $(PNR_MODULE_$(unit)),$(unit)) $(PNR_PARAMS_$(unit)) || status=1;) \
	python3 syn/orfs/pnr_report.py $(addprefix $(BUILD)/pnr/,$(PNR_UNIT)) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
