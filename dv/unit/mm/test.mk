UNIT_TESTS += test-mm
FIGURES    += mm-figures

MM_FILES := dv/checkers/rpk_mm_chk.sv

$(BUILD)/mm/Vrpk_mm: $(COVER_DEPS) rtl/rpk_mm.f $(shell sed -n 's|^rtl/|rtl/|p' rtl/rpk_mm.f) rtl/rpk_defs.vh $(MM_FILES) \
                     dv/unit/mm/test_mm.cpp dv/unit/mm/probe.vlt
	@mkdir -p $(BUILD)/mm
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/mm -o Vrpk_mm --top-module rpk_mm $(call cover_flags,rpk_mm) \
	  -f rtl/rpk_mm.f $(MM_FILES) dv/unit/mm/probe.vlt dv/unit/mm/test_mm.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common \
	  >$(BUILD)/mm/build.log 2>&1 || { tail -n 40 $(BUILD)/mm/build.log; exit 1; }

TEST_PREREQS += $(BUILD)/mm/Vrpk_mm

test-mm: $(BUILD)/mm/Vrpk_mm
	$(BUILD)/mm/Vrpk_mm +verilator+rand+reset+2 +verilator+seed+21
	$(BUILD)/mm/Vrpk_mm +verilator+rand+reset+2 +verilator+seed+23 +mmseed=0x6d6d0002

mm-figures: $(BUILD)/mm/Vrpk_mm
	$(BUILD)/mm/Vrpk_mm +verilator+rand+reset+2 +verilator+seed+22 +figures
