UNIT_TESTS += test-entropy

ENTROPY_FILES := dv/checkers/rpk_entropy_chk.sv dv/checkers/rpk_fifo_chk.sv

test-entropy:
	@mkdir -p $(BUILD)/entropy
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/entropy -o Vrpk_entropy --top-module rpk_entropy $(call cover_flags,rpk_entropy) \
	  -f rtl/rpk_common.f $(ENTROPY_FILES) dv/unit/entropy/test_entropy.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common >$(BUILD)/entropy/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/entropy/build.log; exit 1; }
	$(BUILD)/entropy/Vrpk_entropy +verilator+rand+reset+2 +verilator+seed+14
