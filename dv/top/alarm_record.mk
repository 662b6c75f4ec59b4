# the alarm against a completion record at every cycle around its address and response, on the fault-injection
# build that dv/top/keys.mk makes; this file is included ahead of keys.mk so that build lists
# tests_alarm_record.cpp among its sources. alarm-record-sent takes the record whose beat is out and unanswered
# at the alarm as CPL_BUS only.
TOP_HARNESS   += dv/top/tests_alarm_record.cpp
ALARM_RECORD  := alarm-record alarm-record-sent
TOP_TESTS     += $(addprefix test-top-,$(ALARM_RECORD))

.PHONY: $(addprefix test-top-,$(ALARM_RECORD))

$(addprefix test-top-,$(ALARM_RECORD)): test-top-%: $(BUILD)/top-fault/Vrpk_top dv/tests/cases/fault_points.txt
	$(BUILD)/top-fault/Vrpk_top +test=$* $(TOP_RUNFLAGS) +fault-points=$(ROOT)/dv/tests/cases/fault_points.txt
