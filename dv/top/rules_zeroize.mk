# top-level checks of the fault monitor, alarm, zeroization and key port rules, on the fault-injection build
# that dv/top/keys.mk makes; this file is included ahead of keys.mk so that build lists tests_rules_zeroize.cpp
# among its sources, and the fault monitor's rails and the key port join the names it makes public
TOP_HARNESS        += dv/top/tests_rules_zeroize.cpp
RULES_ZEROIZE      := monitor-refault monitor-refault-during cause-order rewrite-timing fault-abort key-ready \
                      alarm-read-register slot-bounds
RULES_ZEROIZE_VLT  := dv/top/rules_zeroize.vlt
RULES_ZEROIZE_LIST := +fault-points=$(ROOT)/dv/tests/cases/fault_points.txt \
                      +zeroize-probes=$(ROOT)/dv/tests/cases/zeroize_probes.txt
# a class 8 job fills the slot that the alarm's sweep passes last, about 1.2 million cycles, so it stays outside
# make ci
RULES_ZEROIZE_LONG := alarm-read-register-wide
TOP_TESTS          += $(addprefix test-top-rules-,$(RULES_ZEROIZE))
LONG_TESTS         += $(addprefix test-top-rules-,$(RULES_ZEROIZE_LONG))

.PHONY: $(addprefix test-top-rules-,$(RULES_ZEROIZE) $(RULES_ZEROIZE_LONG))

$(BUILD)/top-fault/Vrpk_top: $(RULES_ZEROIZE_VLT)
$(BUILD)/top-fault/Vrpk_top: TOP_SIMFLAGS += $(ROOT)/$(RULES_ZEROIZE_VLT)

$(addprefix test-top-rules-,$(RULES_ZEROIZE) $(RULES_ZEROIZE_LONG)): test-top-rules-%: $(BUILD)/top-fault/Vrpk_top \
                                                dv/tests/cases/fault_points.txt dv/tests/cases/zeroize_probes.txt
	$(BUILD)/top-fault/Vrpk_top +test=rules-$* $(TOP_RUNFLAGS) $(RULES_ZEROIZE_LIST)
