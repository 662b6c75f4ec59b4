# the alarm against a completion record at every cycle around its address and response, on the fault-injection
# build that dv/top/keys.mk makes; this file is included ahead of keys.mk so that build lists
# tests_alarm_record.cpp among its sources. alarm-record-sent takes only the cycles in which the record's beat has
# been presented and its response has not come, where the record must count under its own code.
TOP_HARNESS   += dv/top/tests_alarm_record.cpp
ALARM_RECORD  := alarm-record alarm-record-sent
TOP_TESTS     += $(addprefix test-top-,$(ALARM_RECORD))

.PHONY: $(addprefix test-top-,$(ALARM_RECORD))

$(addprefix test-top-,$(ALARM_RECORD)): test-top-%: $(BUILD)/top-fault/Vrpk_top dv/tests/cases/fault_points.txt
	$(BUILD)/top-fault/Vrpk_top +test=$* $(TOP_RUNFLAGS) +fault-points=$(ROOT)/dv/tests/cases/fault_points.txt
