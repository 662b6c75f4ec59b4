# engine aborts timed around the operand bank clears, on the fault-injection build that dv/top/keys.mk makes, whose
# probes read the operand memory; this file is included ahead of keys.mk so that build lists tests_abort_banks.cpp
# among its sources
TOP_HARNESS        += dv/top/tests_abort_banks.cpp
ABORT_BANKS_PROBES := dv/tests/cases/zeroize_probes.txt
ABORT_BANKS_FLAGS   = $(TOP_RUNFLAGS) +zeroize-probes=$(ROOT)/$(ABORT_BANKS_PROBES)
TOP_TESTS          += test-top-engine-abort-banks

# the full sweep takes one run per cycle of the jobs' lives, a few CPU hours, so it is split over
# ABORT_BANKS_SHARDS processes and runs with the long tests
ABORT_BANKS_SHARDS ?= $(JOBS)
ABORT_BANKS_DIR    := $(BUILD)/abort-banks
LONG_TESTS         += test-top-engine-abort-banks-full

.PHONY: test-top-engine-abort-banks test-top-engine-abort-banks-full

test-top-engine-abort-banks: $(BUILD)/top-fault/Vrpk_top $(ABORT_BANKS_PROBES)
	$(BUILD)/top-fault/Vrpk_top +test=engine-abort-banks $(ABORT_BANKS_FLAGS)

test-top-engine-abort-banks-full: $(BUILD)/top-fault/Vrpk_top $(ABORT_BANKS_PROBES)
	@mkdir -p $(ABORT_BANKS_DIR)
	@pids=""; for shard in $$(seq 0 $$(($(ABORT_BANKS_SHARDS) - 1))); do \
	  $(BUILD)/top-fault/Vrpk_top +test=engine-abort-banks-full $(ABORT_BANKS_FLAGS) +sweep-shard=$$shard \
	    +sweep-shards=$(ABORT_BANKS_SHARDS) >$(ABORT_BANKS_DIR)/shard-$$shard.log 2>&1 & pids="$$pids $$!"; \
	done; status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	grep -h "^failed: \|abort cycles failed\|^PASS\|^FAIL" $(ABORT_BANKS_DIR)/shard-*.log; exit $$status
