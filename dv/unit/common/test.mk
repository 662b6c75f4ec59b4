UNIT_TESTS += test-common

COMMON_FILES := dv/unit/common/tb_common.sv dv/checkers/rpk_ram_sp_chk.sv \
                dv/checkers/rpk_fifo_chk.sv

test-common:
	@mkdir -p $(BUILD)/common
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/common -o Vtb_common --top-module tb_common $(call cover_flags,tb_common) \
	  -f rtl/rpk_common.f -f rtl/macros.f $(COMMON_FILES) dv/unit/common/test_common.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common >$(BUILD)/common/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/common/build.log; exit 1; }
	$(BUILD)/common/Vtb_common +verilator+rand+reset+2 +verilator+seed+11
