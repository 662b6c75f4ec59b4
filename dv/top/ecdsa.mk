# ECDSA sign and verify at the top level
TOP_HARNESS += dv/top/tests_ecdsa.cpp
TOP_CASES   += ecdsa-model ecdsa-sign ecdsa-sign-p521 ecdsa-verify ecdsa-verify-reject ecdsa-verify-p384 \
               ecdsa-verify-p521 ecdsa-edges ecdsa-edges-p521 ecdsa-nonce ecdsa-spans ecdsa-entropy ecdsa-entropy-fresh ecdsa-bus \
               ecdsa-aborts ecdsa-scan

TOP_CASES   += ecdsa-sign-target
# P-521 at the top level takes minutes, so it runs with the long runs, outside make ci
TOP_LONG    += ecdsa-sign-p521 ecdsa-verify-p521 ecdsa-edges-p521
# the second valid signature, the low digest bits, s = 0 and r = n on P-256, and the valid and digest
# cases on P-384
TOP_CASES   += ecdsa-verify-full ecdsa-verify-reject-full ecdsa-verify-p384-full
TOP_LONG    += ecdsa-verify-full ecdsa-verify-reject-full ecdsa-verify-p384-full

# queued random runs take minutes, so they stay out of the test list
ECDSA_RANDOM_SEEDS := 1 2
LONG_TESTS         += $(addprefix test-top-ecdsa-random-,$(ECDSA_RANDOM_SEEDS))
FIGURES            += ecdsa-cycles

# directed upsets of the ecdsa_ rows of the ECC upset list, on the fault-injection build of dv/top/keys.mk; this
# file is included ahead of keys.mk so that build lists tests_ecdsa.cpp among its sources
ECDSA_FAULT_BIN := $(BUILD)/top-fault/Vrpk_top
ECDSA_UPSETS    := test-top-ecdsa-upsets-sign test-top-ecdsa-upsets-verify
TOP_TESTS       += $(ECDSA_UPSETS)

.PHONY: $(addprefix test-top-ecdsa-random-,$(ECDSA_RANDOM_SEEDS)) ecdsa-cycles $(ECDSA_UPSETS)

$(addprefix test-top-ecdsa-random-,$(ECDSA_RANDOM_SEEDS)): test-top-ecdsa-random-%: $(TOP_BIN)
	$(TOP_BIN) +test=ecdsa-random +verilator+rand+reset+2 +verilator+seed+$* +seed=$*

ecdsa-cycles: $(TOP_BIN)
	$(TOP_BIN) +test=ecdsa-cycles $(TOP_RUNFLAGS)

# a list without ecdsa_ rows fails in the test itself, which says so
$(ECDSA_UPSETS): test-top-%: $(ECDSA_FAULT_BIN)
	$(ECDSA_FAULT_BIN) +test=$* $(TOP_RUNFLAGS) +ecc-upsets=$(ROOT)/dv/tests/cases/ecc_upsets.txt
