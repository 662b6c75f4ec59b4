# directed upsets of the registers whose upsets the fault campaign missed, each in a job with an inline key as
# the campaign runs it, on the fault-injection build that dv/top/keys.mk makes; this file is included ahead of
# keys.mk so that build lists tests_upsets.cpp among its sources
TOP_HARNESS  += dv/top/tests_upsets.cpp
UPSET_LIST   := dv/tests/cases/miss_upsets.txt
UPSET_GROUPS := place pending quotient rowop cmd eccjob prog
TOP_TESTS    += $(addprefix test-top-upsets-,$(UPSET_GROUPS))

.PHONY: $(addprefix test-top-upsets-,$(UPSET_GROUPS))

$(addprefix test-top-upsets-,$(UPSET_GROUPS)): test-top-upsets-%: $(BUILD)/top-fault/Vrpk_top $(UPSET_LIST)
	$(BUILD)/top-fault/Vrpk_top +test=upsets-$* $(TOP_RUNFLAGS) +upsets=$(ROOT)/$(UPSET_LIST)

# seed 4 gives the DH job of the first cmd row a clear swap in the step that the row's flip drops, as the
# campaign's job had
test-top-upsets-cmd: TOP_SEED := 4
