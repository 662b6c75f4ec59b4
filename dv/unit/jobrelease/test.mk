UNIT_TESTS += test-job-release

.PHONY: test-job-release
test-job-release:
	@mkdir -p $(BUILD)/jobrelease
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/jobrelease -o Vrpk_job_release --top-module rpk_job_release $(call cover_flags,rpk_job_release) \
	  rtl/rpk_job_release.v dv/unit/jobrelease/test_release.cpp \
	  >$(BUILD)/jobrelease/build.log 2>&1 || { tail -n 40 $(BUILD)/jobrelease/build.log; exit 1; }
	$(BUILD)/jobrelease/Vrpk_job_release
