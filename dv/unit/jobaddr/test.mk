UNIT_TESTS += test-job-addr

.PHONY: test-job-addr
test-job-addr:
	@mkdir -p $(BUILD)/jobaddr
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/jobaddr -o Vrpk_job_addr --top-module rpk_job_addr $(call cover_flags,rpk_job_addr) \
	  rtl/rpk_job_addr.v dv/unit/jobaddr/test_addr.cpp \
	  >$(BUILD)/jobaddr/build.log 2>&1 || { tail -n 40 $(BUILD)/jobaddr/build.log; exit 1; }
	$(BUILD)/jobaddr/Vrpk_job_addr
