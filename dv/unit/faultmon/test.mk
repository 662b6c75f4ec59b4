UNIT_TESTS += test-faultmon

FAULTMON_FILES := rtl/rpk_fault_mon.v dv/unit/faultmon/tb_faultmon.sv dv/checkers/rpk_fault_mon_chk.sv

test-faultmon:
	@mkdir -p $(BUILD)/faultmon
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/faultmon -o Vtb_faultmon --top-module tb_faultmon $(call cover_flags,tb_faultmon) \
	  $(FAULTMON_FILES) dv/unit/faultmon/test_faultmon.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common -CFLAGS -I$(ROOT)/dv/unit/faultmon >$(BUILD)/faultmon/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/faultmon/build.log; exit 1; }
	$(BUILD)/faultmon/Vtb_faultmon +verilator+rand+reset+2 +verilator+seed+31
	$(BUILD)/faultmon/Vtb_faultmon +verilator+rand+reset+2 +verilator+seed+32 +negative \
	  >$(BUILD)/faultmon/negative.log 2>&1; status=$$?; cat $(BUILD)/faultmon/negative.log; \
	  test $$status -ne 0 && grep -q "fault_mon_chk: zeroize longer than RPK_ZEROIZE_BOUND" $(BUILD)/faultmon/negative.log
