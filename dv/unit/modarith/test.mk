UNIT_TESTS += test-modarith test-modarith-r2 test-modarith-wide
FIGURES += modarith-figures

MODARITH_DIR := dv/unit/modarith
MODARITH_CFLAGS := -CFLAGS -I$(ROOT)/dv/unit/common -CFLAGS -I$(ROOT)/$(MODARITH_DIR)

$(BUILD)/modarith/unit/Vrpk_modarith: $(COVER_DEPS) rtl/rpk_modarith.f $(wildcard rtl/rpk_*.v) \
    dv/checkers/rpk_modarith_chk.sv $(wildcard $(MODARITH_DIR)/*)
	@mkdir -p $(BUILD)/modarith/unit
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/modarith/unit -o Vrpk_modarith \
	  --top-module rpk_modarith $(call cover_flags,rpk_modarith) -f rtl/rpk_modarith.f dv/checkers/rpk_modarith_chk.sv \
	  $(MODARITH_DIR)/test_modarith.cpp $(MODARITH_CFLAGS) \
	  >$(BUILD)/modarith/unit/build.log 2>&1 || { tail -n 40 $(BUILD)/modarith/unit/build.log; exit 1; }

$(BUILD)/modarith/r2/Vtb_r2: $(COVER_DEPS) rtl/rpk_modarith.f rtl/rpk_mm.f $(wildcard rtl/rpk_*.v) \
    dv/checkers/rpk_modarith_chk.sv $(wildcard $(MODARITH_DIR)/*)
	@mkdir -p $(BUILD)/modarith/r2
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/modarith/r2 -o Vtb_r2 --top-module tb_r2 $(call cover_flags,tb_r2) \
	  -f rtl/rpk_modarith.f -f rtl/rpk_mm.f dv/checkers/rpk_modarith_chk.sv \
	  $(MODARITH_DIR)/tb_r2.v $(MODARITH_DIR)/test_r2.cpp $(MODARITH_CFLAGS) \
	  >$(BUILD)/modarith/r2/build.log 2>&1 || { tail -n 40 $(BUILD)/modarith/r2/build.log; exit 1; }

.PHONY: test-modarith test-modarith-r2 test-modarith-wide modarith-figures

TEST_PREREQS += $(BUILD)/modarith/unit/Vrpk_modarith $(BUILD)/modarith/r2/Vtb_r2

test-modarith: $(BUILD)/modarith/unit/Vrpk_modarith
	$(BUILD)/modarith/unit/Vrpk_modarith +verilator+rand+reset+2 +verilator+seed+21

test-modarith-r2: $(BUILD)/modarith/r2/Vtb_r2
	$(BUILD)/modarith/r2/Vtb_r2 +verilator+rand+reset+2 +verilator+seed+22

# moduli whose bit length is neither 64m nor 64m-1 (P-521 p and n, Curve25519 l)
test-modarith-wide: $(BUILD)/modarith/unit/Vrpk_modarith $(BUILD)/modarith/r2/Vtb_r2
	$(BUILD)/modarith/unit/Vrpk_modarith +verilator+rand+reset+2 +verilator+seed+25 +wide; \
	  unit=$$?; \
	  $(BUILD)/modarith/r2/Vtb_r2 +verilator+rand+reset+2 +verilator+seed+26 +wide; \
	  test $$unit -eq 0 -a $$? -eq 0

modarith-figures: $(BUILD)/modarith/unit/Vrpk_modarith $(BUILD)/modarith/r2/Vtb_r2
	$(BUILD)/modarith/unit/Vrpk_modarith +verilator+rand+reset+2 +verilator+seed+23 +figures
	$(BUILD)/modarith/r2/Vtb_r2 +verilator+rand+reset+2 +verilator+seed+24 +figures
