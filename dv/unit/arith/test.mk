UNIT_TESTS += test-arith

ARITH_DIR := dv/unit/arith
ARITH_BIN := $(BUILD)/arith/Varith

$(ARITH_BIN): $(COVER_DEPS) rtl/rpk_arith.f $(wildcard rtl/rpk_*.v) rtl/rpk_defs.vh dv/checkers/rpk_arith_chk.sv \
    dv/checkers/rpk_modarith_chk.sv dv/checkers/rpk_mm_chk.sv $(wildcard $(ARITH_DIR)/*) \
    $(wildcard dv/unit/modarith/*.h)
	@mkdir -p $(BUILD)/arith
	$(VERILATOR) $(VFLAGS_QUICK) --Mdir $(BUILD)/arith -o Varith --top-module rpk_arith $(call cover_flags,rpk_arith) \
	  -f rtl/rpk_arith.f dv/checkers/rpk_arith_chk.sv dv/checkers/rpk_modarith_chk.sv \
	  dv/checkers/rpk_mm_chk.sv $(ARITH_DIR)/probe.vlt $(ARITH_DIR)/test_arith.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common -CFLAGS -I$(ROOT)/dv/unit/modarith \
	  >$(BUILD)/arith/build.log 2>&1 || { tail -n 40 $(BUILD)/arith/build.log; exit 1; }

.PHONY: test-arith
TEST_PREREQS += $(ARITH_BIN)

test-arith: $(ARITH_BIN)
	$(ARITH_BIN) +verilator+rand+reset+2 +verilator+seed+31

# validator programs of the private operations on the complex
UNIT_TESTS += test-validator

VAL_BIN := $(BUILD)/validator/Vtb_val

$(VAL_BIN): $(COVER_DEPS) rtl/rpk_arith.f $(wildcard rtl/rpk_*.v) rtl/rpk_defs.vh dv/checkers/rpk_arith_chk.sv \
    dv/checkers/rpk_validator_chk.sv $(wildcard $(ARITH_DIR)/*) $(wildcard dv/unit/modarith/*.h)
	@mkdir -p $(BUILD)/validator
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/validator -o Vtb_val --top-module tb_val $(call cover_flags,tb_val) \
	  -f rtl/rpk_arith.f dv/checkers/rpk_arith_chk.sv dv/checkers/rpk_modarith_chk.sv \
	  dv/checkers/rpk_validator_chk.sv $(ARITH_DIR)/tb_val.sv $(ARITH_DIR)/test_val.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common -CFLAGS -I$(ROOT)/dv/unit/modarith \
	  >$(BUILD)/validator/build.log 2>&1 || { tail -n 40 $(BUILD)/validator/build.log; exit 1; }

.PHONY: test-validator
TEST_PREREQS += $(VAL_BIN)

test-validator: $(VAL_BIN)
	$(VAL_BIN) +verilator+rand+reset+2 +verilator+seed+32

FIGURES += arith-figures
.PHONY: arith-figures
arith-figures: $(ARITH_BIN)
	$(ARITH_BIN) +verilator+rand+reset+2 +verilator+seed+33 +figures
