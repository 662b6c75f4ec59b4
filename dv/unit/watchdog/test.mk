UNIT_TESTS += test-watchdog

WATCHDOG_FILES := rtl/rpk_job_spans.v rtl/rpk_job_watchdog.v dv/unit/watchdog/tb_watchdog.sv \
                  dv/checkers/rpk_job_watchdog_chk.sv

# the span table against the model's spans, whose ECC figures come from doc/interface.rst, then the
# watchdog's rule on jobs that end on time, early, late or never
.PHONY: test-watchdog
test-watchdog:
	@mkdir -p $(BUILD)/watchdog
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/watchdog -o Vtb_watchdog --top-module tb_watchdog $(call cover_flags,tb_watchdog) \
	  $(WATCHDOG_FILES) dv/unit/watchdog/test_watchdog.cpp $(ROOT)/dv/model/rpk_model.cpp $(ROOT)/dv/model/rpk_model_ecdsa.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common -CFLAGS -I$(ROOT)/dv/model >$(BUILD)/watchdog/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/watchdog/build.log; exit 1; }
	$(BUILD)/watchdog/Vtb_watchdog +verilator+rand+reset+2 +verilator+seed+17
