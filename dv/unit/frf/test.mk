UNIT_TESTS += test-frf
LONG_TESTS += test-frf-long

FRF_DIR   := dv/unit/frf
FRF_BUILD := $(BUILD)/frf
FRF_BIN   := $(FRF_BUILD)/Vrpk_ecc_frf
FRF_SEED  ?= 41
FRF_ARGS  ?=

$(FRF_BIN): $(COVER_DEPS) rtl/rpk_ecc_frf.f $(wildcard rtl/rpk_ecc_frf*.v) rtl/rpk_defs.vh \
    dv/checkers/rpk_ecc_frf_chk.sv $(wildcard $(FRF_DIR)/*.cpp) dv/unit/common/tb_util.h
	@mkdir -p $(FRF_BUILD)
	$(VERILATOR) $(VFLAGS) --public-flat-rw --Mdir $(FRF_BUILD) -o Vrpk_ecc_frf --top-module rpk_ecc_frf $(call cover_flags,rpk_ecc_frf) \
	  -f rtl/rpk_ecc_frf.f dv/checkers/rpk_ecc_frf_chk.sv $(FRF_DIR)/test_frf.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common >$(FRF_BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(FRF_BUILD)/build.log; exit 1; }

.PHONY: test-frf test-frf-long
TEST_PREREQS += $(FRF_BIN)

# random traffic on the four curves, the fault cases and a zeroize
test-frf: $(FRF_BIN)
	$(FRF_BIN) +verilator+rand+reset+2 +verilator+seed+$(FRF_SEED) $(FRF_ARGS)
	$(FRF_BIN) +verilator+rand+reset+2 +verilator+seed+$(FRF_SEED) +negative \
	  >$(FRF_BUILD)/negative.log 2>&1; status=$$?; cat $(FRF_BUILD)/negative.log; \
	  test $$status -eq 0 && grep -q "frf_chk: compares of both lanes done in one cycle" \
	  $(FRF_BUILD)/negative.log

# ten times the random traffic for each of four seeds, outside the regular suite
test-frf-long: $(FRF_BIN)
	for seed in 1 2 3 4; do \
	  $(FRF_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed +cycles=200000 || exit 1; \
	done
