SHELL := /bin/bash

BUILD := ../../build/murphi
CASES := ../tests/cases/murphi
CHI_CASES := $(CASES)/chi
TRACE := $(CASES)/reference_rule_trace.txt

RUMUR ?= rumur
CC ?= cc
CFLAGS := -O2 -mcx16
RUMUR_FLAGS := --deadlock-detection stuck --threads 2 --colour off
TIME_LIMIT := 300

# rumur has no memory option and its seen set grows until the run ends, so each
# checker runs under a 3 GB address space limit and fails if it needs more
MEMORY_LIMIT_KB := 3000000

MODELS := qlock_msg qlock_msg_4tile qlock_msg_excl qlock_home_pipe chi_port chi_port_full \
  chi_port_reuse

FAULTS := NO_BYPASS_S1 NO_BYPASS_S2 EARLY_SWEEP_DONE NO_BYPASS_MODE NO_BYPASS_COUNT \
  NO_BYPASS_ACTIVE NO_BYPASS_DRAIN NO_BYPASS_SIZE NO_BYPASS_LEADER NO_BYPASS_LEADER_VALID \
  NO_BYPASS_CLOSURES EVICT_EMPTY_TAIL SINGLE_PUSH

MSG_FAULTS := EVICT_BUSY_ENTRY READER_REL_NO_POISON READER_GRANTS_WRITER EARLY_DRAIN_GRANT

expect_EVICT_BUSY_ENTRY := invariant "exactly one token per lock" failed
expect_READER_REL_NO_POISON := grant poison differs from the lock.s mark
expect_READER_GRANTS_WRITER := invariant "exactly one token per lock" failed
expect_EARLY_DRAIN_GRANT := invariant "exactly one token per lock" failed

# one thread, so the search is breadth first and each trace is a shortest one
CHI_FAULT_FLAGS := --deadlock-detection stuck --threads 1 --colour off

CHI_FAULTS := ISSUE_ANY_READY COMP_WITH_DBID CREDIT_BUSY_ENTRY GEN_NOT_CHECKED NO_TX_REACTIVATION \
  NO_DRAIN_WAIT

expect_ISSUE_ANY_READY := execution order differs from request order
expect_COMP_WITH_DBID := completion before execution
expect_CREDIT_BUSY_ENTRY := invariant "REQ credits only against free entries" failed
expect_GEN_NOT_CHECKED := AMO answer from before the reset taken
expect_NO_TX_REACTIVATION := deadlock
expect_NO_DRAIN_WAIT := AMO answer from before the reset taken

# The drain wait alone keeps stale answers from new entries, so the generation check is
# planted together with NO_DRAIN_WAIT. NO_DRAIN_WAIT alone needs the generation to wrap,
# which takes the two chi_rst_ni pulses of the reuse configuration.
with_GEN_NOT_CHECKED := NO_DRAIN_WAIT
source_NO_DRAIN_WAIT := $(BUILD)/chi_port_reuse.m

.PHONY: all reference faults msg-faults chi chi-faults clean tools $(MODELS) \
  $(addprefix fault-,$(FAULTS)) $(addprefix msg-fault-,$(MSG_FAULTS)) \
  $(addprefix chi-fault-,$(CHI_FAULTS))

all: $(MODELS)

tools:
	@command -v $(RUMUR) > /dev/null || { echo "FAIL: $(RUMUR) not found"; exit 1; }
	@command -v $(CC) > /dev/null || { echo "FAIL: $(CC) not found"; exit 1; }

$(BUILD)/%.c: %.m | tools
	@mkdir -p $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/qlock_msg_reference.m: qlock_msg.m
	@mkdir -p $(BUILD)
	sed -e 's/REFERENCE_RULE: false;/REFERENCE_RULE: true;/' $< > $@
	@grep -q 'REFERENCE_RULE: true;' $@ || { echo "FAIL: REFERENCE_RULE switch not found"; exit 1; }

# a group opened behind the writer that closed an earlier group needs 4 acquires
$(BUILD)/qlock_msg.m: qlock_msg.m
	@mkdir -p $(BUILD)
	sed -e '/cover "closed group releases with a newer group waiting"/d' $< > $@
	@! grep -q 'cover "closed group releases' $@ || { echo "FAIL: 4-acquire cover not dropped"; exit 1; }

# 4 tiles of one NEXT register on one lock, which never NACKs, so the covers of NACK,
# backoff and eviction are dropped
$(BUILD)/qlock_msg_4tile.m: qlock_msg.m
	@mkdir -p $(BUILD)
	sed -e 's/TILE_COUNT: 3;/TILE_COUNT: 4;/' -e 's/NEXT_COUNT: 2;/NEXT_COUNT: 1;/' \
	  -e 's/LOCK_COUNT: 2;/LOCK_COUNT: 1;/' -e 's/ACQ_LIMIT: 3;/ACQ_LIMIT: 4;/' \
	  -e '/cover ".*\(NACK\|evict\|backoff\|BACKOFF\)/d' $< > $@
	@grep -q 'TILE_COUNT: 4;' $@ && grep -q 'NEXT_COUNT: 1;' $@ && grep -q 'LOCK_COUNT: 1;' $@ && \
	  grep -q 'ACQ_LIMIT: 4;' $@ || { echo "FAIL: 4-tile bounds not set"; exit 1; }

# exclusive acquires only, at the bounds of release 1.0, with the reader covers dropped
$(BUILD)/qlock_msg_excl.m: qlock_msg.m
	@mkdir -p $(BUILD)
	sed -e 's/SHARED_MODE: true;/SHARED_MODE: false;/' -e 's/ACQ_LIMIT: 3;/ACQ_LIMIT: 4;/' \
	  -e '/cover ".*\(reader\|group\|COUNT\|ACTIVE\|ACTIVATING\|drain\)/d' $< > $@
	@grep -q 'SHARED_MODE: false;' $@ && grep -q 'ACQ_LIMIT: 4;' $@ || \
	  { echo "FAIL: exclusive-only bounds not set"; exit 1; }

# two requests cannot fill the tracker of three entries, and one chi_rst_ni cannot wrap the
# generation onto an operation in the AMO unit
$(BUILD)/chi_port.m: chi_port.m
	@mkdir -p $(BUILD)
	sed -e '/cover "\(tracker full\|generation wraps\)/d' $< > $@
	@! grep -q 'cover "\(tracker full\|generation wraps\)' $@ || { echo "FAIL: covers not dropped"; exit 1; }

# the CHI port with a third request, so the tracker fills and REQ credits wait for a free
# entry, without the two resets and their covers
$(BUILD)/chi_port_full.m: chi_port.m
	@mkdir -p $(BUILD)
	sed -e 's/REQUEST_LIMIT: 2;/REQUEST_LIMIT: 3;/' -e 's/^  RESET_LIMIT: 1;/  RESET_LIMIT: 0;/' \
	  -e 's/CHI_RESET_LIMIT: 1;/CHI_RESET_LIMIT: 0;/' \
	  -e '/cover "\(rst_ni\|chi_rst_ni\|AMO answer\|request taken while\|data flit for an\|write completed\|link up while\|zeroing ends\|generation wraps\)/d' \
	  $< > $@
	@grep -q 'REQUEST_LIMIT: 3;' $@ && grep -q '^  RESET_LIMIT: 0;' $@ && grep -q 'CHI_RESET_LIMIT: 0;' $@ || \
	  { echo "FAIL: full-tracker bounds not set"; exit 1; }

# three requests around two chi_rst_ni pulses, so the generation of 1 bit wraps while an
# operation from before both is still in the AMO unit, without rst_ni and the tile operation
$(BUILD)/chi_port_reuse.m: chi_port.m
	@mkdir -p $(BUILD)
	sed -e 's/REQUEST_LIMIT: 2;/REQUEST_LIMIT: 3;/' -e 's/^  RESET_LIMIT: 1;/  RESET_LIMIT: 0;/' \
	  -e 's/CHI_RESET_LIMIT: 1;/CHI_RESET_LIMIT: 2;/' -e 's/TILE_OP_LIMIT: 1;/TILE_OP_LIMIT: 0;/' \
	  -e '/cover "\(rst_ni\|request taken while\|data flit for an\|write completed\|zeroing ends\|.*tile operation\)/d' \
	  $< > $@
	@grep -q 'REQUEST_LIMIT: 3;' $@ && grep -q '^  RESET_LIMIT: 0;' $@ && grep -q 'CHI_RESET_LIMIT: 2;' $@ && \
	  grep -q 'TILE_OP_LIMIT: 0;' $@ || { echo "FAIL: entry reuse bounds not set"; exit 1; }

$(addprefix $(BUILD)/,$(addsuffix .c,qlock_msg qlock_msg_reference qlock_msg_4tile qlock_msg_excl chi_port chi_port_full chi_port_reuse)): $(BUILD)/%.c: $(BUILD)/%.m | tools
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(addprefix $(BUILD)/,$(MODELS) qlock_msg_reference): %: %.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# the CHI model runs beside the layout jobs, so it gets less memory
chi_port chi_port_full chi_port_reuse: MEMORY_LIMIT_KB := 2000000

# a run passes only on a clean finish inside the time limit
$(MODELS): %: $(BUILD)/%
	@set -o pipefail; \
	(ulimit -v $(MEMORY_LIMIT_KB); timeout $(TIME_LIMIT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1); status=$$?; \
	grep -v 'states explored\|further liveness' $(BUILD)/$*.log | sed -n '/Progress Report/,$$p'; \
	if [ $$status -eq 124 ]; then echo "FAIL: $* ran past $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	  echo "FAIL: $* (exit $$status, log $(BUILD)/$*.log)"; exit 1; fi; \
	echo "PASS: $* $$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' $(BUILD)/$*.log)"

# the reference design's release rule must fail, and its trace is kept
reference: $(BUILD)/qlock_msg_reference
	@(ulimit -v $(MEMORY_LIMIT_KB); timeout $(TIME_LIMIT) $(BUILD)/qlock_msg_reference > $(BUILD)/qlock_msg_reference.log 2>&1); status=$$?; \
	if [ $$status -eq 124 ]; then echo "FAIL: reference run past $(TIME_LIMIT) s"; exit 1; fi; \
	violation=$$(grep -m1 -E 'invariant "(mutual exclusion|exactly one token per lock)" failed|grant order differs from acceptance order' \
	  $(BUILD)/qlock_msg_reference.log); \
	if [ $$status -eq 0 ] || [ -z "$$violation" ]; then \
	  echo "FAIL: reference rule run found no protocol violation (exit $$status, log $(BUILD)/qlock_msg_reference.log)"; exit 1; fi; \
	mkdir -p $(dir $(TRACE)); \
	{ echo "generated by: make -C dv/murphi reference (rumur $$($(RUMUR) --version | sed 's/^Rumur version //'))"; \
	  sed -n '/The following is the error trace/,/End of the error trace/p' $(BUILD)/qlock_msg_reference.log; } > $(TRACE); \
	echo "PASS: reference rule fails as expected:$$violation"; \
	echo "trace written to $(TRACE) ($$(grep -c '^Rule ' $(TRACE)) steps)"

# each pipeline fault switch must break the serial comparison
faults: $(addprefix fault-,$(FAULTS))

$(addprefix fault-,$(FAULTS)): fault-%: qlock_home_pipe.m | tools
	@mkdir -p $(BUILD)
	sed -e 's/$*: false;/$*: true;/' $< > $(BUILD)/pipe_$*.m
	@grep -q '$*: true;' $(BUILD)/pipe_$*.m || { echo "FAIL: switch $* not found"; exit 1; }
	$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/pipe_$*.c $(BUILD)/pipe_$*.m
	$(CC) $(CFLAGS) -o $(BUILD)/pipe_$* $(BUILD)/pipe_$*.c -lpthread
	@(ulimit -v $(MEMORY_LIMIT_KB); timeout $(TIME_LIMIT) $(BUILD)/pipe_$* > $(BUILD)/pipe_$*.log 2>&1); status=$$?; \
	if [ $$status -eq 0 ] || [ $$status -eq 124 ] || \
	   ! grep -qE 'stage 2 (row|write|output) differs from the serial' $(BUILD)/pipe_$*.log; then \
	  echo "FAIL: fault $* not detected (exit $$status, log $(BUILD)/pipe_$*.log)"; exit 1; fi; \
	echo "PASS: fault $* detected after $$(grep -c '^Rule "cycle"' $(BUILD)/pipe_$*.log) cycles"

# each reader-writer fault switch must fail its own check, and its trace is kept
msg-faults: $(addprefix msg-fault-,$(MSG_FAULTS))

$(addprefix msg-fault-,$(MSG_FAULTS)): msg-fault-%: qlock_msg.m | tools
	@mkdir -p $(BUILD)
	sed -e 's/$*: false;/$*: true;/' $< > $(BUILD)/msg_$*.m
	@grep -q '$*: true;' $(BUILD)/msg_$*.m || { echo "FAIL: switch $* not found"; exit 1; }
	$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/msg_$*.c $(BUILD)/msg_$*.m
	$(CC) $(CFLAGS) -o $(BUILD)/msg_$* $(BUILD)/msg_$*.c -lpthread
	@(ulimit -v $(MEMORY_LIMIT_KB); timeout $(TIME_LIMIT) $(BUILD)/msg_$* > $(BUILD)/msg_$*.log 2>&1); status=$$?; \
	if [ $$status -eq 124 ]; then echo "FAIL: fault $* run past $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -eq 0 ] || ! grep -q -E '$(expect_$*)' $(BUILD)/msg_$*.log; then \
	  echo 'FAIL: fault $* did not fail with: $(expect_$*)'" (exit $$status, log $(BUILD)/msg_$*.log)"; exit 1; fi; \
	trace=$(CASES)/rw_$$(echo $* | tr A-Z a-z)_trace.txt; \
	mkdir -p $(CASES); \
	{ echo "generated by: make -C dv/murphi msg-fault-$* (rumur $$($(RUMUR) --version | sed 's/^Rumur version //'))"; \
	  sed -n '/The following is the error trace/,/End of the error trace/p' $(BUILD)/msg_$*.log; } > $$trace; \
	echo 'PASS: fault $* fails with: $(expect_$*)'; \
	echo "trace written to $$trace ($$(grep -c '^Rule ' $$trace) steps)"

chi: chi_port chi_port_full chi_port_reuse

# each CHI port fault switch must fail its own check, and its trace is kept
chi-faults: $(addprefix chi-fault-,$(CHI_FAULTS))

$(addprefix chi-fault-,$(CHI_FAULTS)): chi-fault-%: chi_port.m $(BUILD)/chi_port_reuse.m | tools
	@mkdir -p $(BUILD)
	sed $(foreach switch,$* $(with_$*),-e 's/$(switch): false;/$(switch): true;/') \
	  $(or $(source_$*),chi_port.m) > $(BUILD)/chi_$*.m
	@for switch in $* $(with_$*); do \
	  grep -q "$$switch: true;" $(BUILD)/chi_$*.m || { echo "FAIL: switch $$switch not found"; exit 1; }; \
	done
	$(RUMUR) $(CHI_FAULT_FLAGS) --output $(BUILD)/chi_$*.c $(BUILD)/chi_$*.m
	$(CC) $(CFLAGS) -o $(BUILD)/chi_$* $(BUILD)/chi_$*.c -lpthread
	@(ulimit -v 2000000; timeout $(TIME_LIMIT) $(BUILD)/chi_$* > $(BUILD)/chi_$*.log 2>&1); status=$$?; \
	if [ $$status -eq 124 ]; then echo "FAIL: fault $* run past $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -eq 0 ] || ! grep -q -E '$(expect_$*)' $(BUILD)/chi_$*.log; then \
	  echo 'FAIL: fault $* did not fail with: $(expect_$*)'" (exit $$status, log $(BUILD)/chi_$*.log)"; exit 1; fi; \
	trace=$(CHI_CASES)/chi_$$(echo $* | tr A-Z a-z)_trace.txt; \
	mkdir -p $(CHI_CASES); \
	{ echo "generated by: make -C dv/murphi chi-fault-$* (rumur $$($(RUMUR) --version | sed 's/^Rumur version //'))"; \
	  sed -n -e 's|$(BUILD)/||' -e '/The following is the error trace/,/End of the error trace/p' $(BUILD)/chi_$*.log; } > $$trace; \
	echo 'PASS: fault $* fails with: $(expect_$*)'; \
	echo "trace written to $$trace ($$(grep -c '^Rule ' $$trace) steps)"

clean:
	rm -rf $(BUILD)
