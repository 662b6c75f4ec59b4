# the engine abort against the operand banks, the integrity rule beat by beat, the keep pair over a pair area,
# pair writes cut short and the span watchdog's done and start cases, on the fault-injection build that
# dv/top/keys.mk makes; this file is included ahead of keys.mk so that build lists tests_rules_pair.cpp among its
# sources, and dv/top/rules_pair.vlt makes the registers these tests set public in that build alone
TOP_HARNESS       += dv/top/tests_rules_pair.cpp
RULES_PAIR_TESTS  := abort-banks integrity-beats integrity-pair keep-pair pair-cut span
RULES_PAIR_PROBES := dv/tests/cases/zeroize_probes.txt
TOP_TESTS         += $(addprefix test-top-rules-,$(RULES_PAIR_TESTS))

$(BUILD)/top-fault/Vrpk_top: TOP_SIMFLAGS += $(ROOT)/dv/top/rules_pair.vlt
$(BUILD)/top-fault/Vrpk_top: dv/top/rules_pair.vlt

.PHONY: $(addprefix test-top-rules-,$(RULES_PAIR_TESTS))

$(addprefix test-top-rules-,$(RULES_PAIR_TESTS)): test-top-rules-%: $(BUILD)/top-fault/Vrpk_top $(RULES_PAIR_PROBES)
	$(BUILD)/top-fault/Vrpk_top +test=rules-$* $(TOP_RUNFLAGS) +zeroize-probes=$(ROOT)/$(RULES_PAIR_PROBES)
