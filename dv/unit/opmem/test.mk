UNIT_TESTS += test-opmem

OPMEM_FILES := dv/unit/opmem/tb_opmem.sv dv/checkers/rpk_opmem_chk.sv \
               dv/checkers/rpk_ram_sp_chk.sv

test-opmem:
	@mkdir -p $(BUILD)/opmem
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/opmem -o Vtb_opmem --top-module tb_opmem $(call cover_flags,tb_opmem) \
	  -f rtl/rpk_common.f -f rtl/macros.f $(OPMEM_FILES) dv/unit/opmem/test_opmem.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common >$(BUILD)/opmem/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/opmem/build.log; exit 1; }
	$(BUILD)/opmem/Vtb_opmem +verilator+rand+reset+2 +verilator+seed+12
	$(BUILD)/opmem/Vtb_opmem +verilator+rand+reset+2 +verilator+seed+13 +negative \
	  >$(BUILD)/opmem/negative.log 2>&1; status=$$?; cat $(BUILD)/opmem/negative.log; \
	  test $$status -eq 0 && grep -q "opmem_chk: bank conflict" $(BUILD)/opmem/negative.log
