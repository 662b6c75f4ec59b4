# directed upsets of the job controller's order pointers, slot fields and fill and drain marks, in two or three
# queued RSA_PUBLIC jobs, on the fault-injection build that dv/top/keys.mk makes; this file is included ahead of
# keys.mk so that build lists tests_job_upsets.cpp among its sources
TOP_HARNESS     += dv/top/tests_job_upsets.cpp
JOB_UPSET_LIST  := dv/tests/cases/job_upsets.txt
JOB_UPSET_TESTS := order slot marks record
TOP_TESTS       += $(addprefix test-top-job-upsets-,$(JOB_UPSET_TESTS))

.PHONY: $(addprefix test-top-job-upsets-,$(JOB_UPSET_TESTS))

$(addprefix test-top-job-upsets-,$(JOB_UPSET_TESTS)): test-top-job-upsets-%: $(BUILD)/top-fault/Vrpk_top \
                                                       $(JOB_UPSET_LIST)
	$(BUILD)/top-fault/Vrpk_top +test=job-upsets-$* $(TOP_RUNFLAGS) +job-upsets=$(ROOT)/$(JOB_UPSET_LIST)
