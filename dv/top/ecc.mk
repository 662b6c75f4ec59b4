# ECDH and X25519 at the top level
TOP_HARNESS += dv/top/tests_ecc.cpp
TOP_CASES   += ecc-model ecc-ecdh ecc-x25519 ecc-reject ecc-reject-wide ecc-spans ecc-entropy ecc-bus ecc-slots ecc-aborts ecc-scan
# second random jobs, and inline points off the curve and slots of another curve on P-384 and
# P-521, outside make ci
TOP_CASES   += ecc-ecdh-full ecc-x25519-full ecc-reject-wide-full ecc-spans-full
TOP_LONG    += ecc-ecdh-full ecc-x25519-full ecc-reject-wide-full ecc-spans-full

# random queued runs take minutes, so they stay out of the test list
ECC_RANDOM_SEEDS := 1 2
LONG_TESTS       += $(addprefix test-top-ecc-random-,$(ECC_RANDOM_SEEDS))
ECC_FIGURES      := ecc-cycles
FIGURES          += $(ECC_FIGURES)

# directed upsets in the ECC sequencer, on the fault-injection build that dv/top/keys.mk makes; this file is
# included ahead of keys.mk so that build lists tests_ecc.cpp among its sources
ECC_UPSETS    := dv/tests/cases/ecc_upsets.txt
ECC_FAULT_BIN := $(BUILD)/top-fault/Vrpk_top
TOP_TESTS  += test-top-ecc-upsets test-top-ecc-trace

.PHONY: $(addprefix test-top-ecc-random-,$(ECC_RANDOM_SEEDS)) $(ECC_FIGURES) test-top-ecc-upsets \
        test-top-ecc-trace

$(addprefix test-top-ecc-random-,$(ECC_RANDOM_SEEDS)): test-top-ecc-random-%: $(TOP_BIN)
	$(TOP_BIN) +test=ecc-random +verilator+rand+reset+2 +verilator+seed+$* +seed=$*

$(ECC_FIGURES): $(TOP_BIN)
	$(TOP_BIN) +test=$@ $(TOP_RUNFLAGS)

# the ECDSA spans and the P-256 signature against its target come with the ECC figures
ecc-cycles: ecdsa-cycles

# a missing list fails in the test itself, which says so
test-top-ecc-upsets: $(ECC_FAULT_BIN)
	$(ECC_FAULT_BIN) +test=ecc-upsets $(TOP_RUNFLAGS) +ecc-upsets=$(ROOT)/$(ECC_UPSETS)

# scalars 1, n - 1 and random on P-256, and three X25519 scalars: the same span and the same commands
test-top-ecc-trace: $(ECC_FAULT_BIN)
	$(ECC_FAULT_BIN) +test=ecc-trace $(TOP_RUNFLAGS)
