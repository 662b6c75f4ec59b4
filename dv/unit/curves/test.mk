UNIT_TESTS += test-curves check-curves

CURVES_DIR := dv/unit/curves
CURVES_BIN := $(BUILD)/curves/Vcurves

$(CURVES_BIN): $(COVER_DEPS) rtl/rpk_ecc_curves.v rtl/rpk_defs.vh $(wildcard $(CURVES_DIR)/*.cpp)
	@mkdir -p $(BUILD)/curves
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/curves -o Vcurves --top-module rpk_ecc_curves $(call cover_flags,rpk_ecc_curves) \
	  rtl/rpk_ecc_curves.v $(CURVES_DIR)/test_curves.cpp \
	  >$(BUILD)/curves/build.log 2>&1 || { tail -n 40 $(BUILD)/curves/build.log; exit 1; }

.PHONY: test-curves check-curves

test-curves: $(CURVES_BIN)
	$(CURVES_BIN) +verilator+rand+reset+2 +verilator+seed+41

# the committed table must be the generator's output, formatted and lint-clean
check-curves:
	@mkdir -p $(BUILD)/curves
	python3 rtl/gen/rpk_ecc_curves.py --out $(BUILD)/curves/rpk_ecc_curves.v
	cmp $(BUILD)/curves/rpk_ecc_curves.v rtl/rpk_ecc_curves.v
	verible-verilog-format --verify rtl/rpk_ecc_curves.v
	$(VERILATOR) --lint-only -Wall -I$(RTL) rtl/rpk_ecc_curves.v --top-module rpk_ecc_curves
	$(SLANG) -q --top rpk_ecc_curves -I $(RTL) rtl/rpk_ecc_curves.v
