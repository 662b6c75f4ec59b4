# proofs of dv/formal, each bounded by a wall-clock limit that counts as a failure

FORMAL_BUILD   := $(BUILD)/formal
FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 900

.PHONY: formal
formal:
	@bash dv/formal/run.sh $(FORMAL_BUILD) $(FORMAL_JOBS) $(FORMAL_TIMEOUT)
