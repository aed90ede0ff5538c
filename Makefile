SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

SIM_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
            --x-assign unique --x-initial unique -O2 --build-jobs 2

BUILD_LISTS = $(sort $(wildcard dv/*/builds.lst))
TEST_LISTS = $(sort $(wildcard dv/*/tests.lst))
BUILD_NAMES = $(shell cat $(BUILD_LISTS) /dev/null | sed -e 's/\#.*//' | awk 'NF {print $$1}')

.PHONY: all build test lint elab model clean $(addprefix build-,$(BUILD_NAMES))

all: lint elab test

# one verilator build per line of dv/*/builds.lst: name top file.f [args]
build-%:
	@line=$$(cat $(BUILD_LISTS) | sed -e 's/\#.*//' | awk -v n=$* '$$1 == n'); \
	test -n "$$line" || { echo "no build named $*"; exit 1; }; \
	set -- $$line; name=$$1; top=$$2; flist=$$3; shift 3; \
	mkdir -p $(BUILD)/$$name; \
	$(VERILATOR) $(SIM_FLAGS) -f $$flist --top-module $$top -Mdir $(BUILD)/$$name "$$@" \
	  > $(BUILD)/$$name/build.log 2>&1 || { tail -40 $(BUILD)/$$name/build.log; exit 1; }; \
	echo "built $$name"

build: $(addprefix build-,$(BUILD_NAMES))

test: build
	bash dv/run_suite.sh $(BUILD) $(TEST_LISTS)

clean:
	rm -rf $(BUILD)
