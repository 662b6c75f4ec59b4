UNIT_TESTS += test-expseq

EXPSEQ_DIR      := dv/unit/expseq
EXPSEQ_BUILD    := $(BUILD)/expseq
EXPSEQ_SEED     ?= 1
EXPSEQ_ARGS     ?=
EXPSEQ_CHECKERS := dv/checkers/rpk_arith_chk.sv dv/checkers/rpk_validator_chk.sv \
                   dv/checkers/rpk_expseq_chk.sv dv/checkers/rpk_cmd_mux_chk.sv

EXPSEQ_SOURCES  := -f rtl/rpk_arith.f -f rtl/rpk_common.f -f rtl/macros.f
EXPSEQ_OUT      := $(EXPSEQ_BUILD)/rtl

.PHONY: test-expseq
test-expseq:
	@mkdir -p $(EXPSEQ_OUT)
	$(VERILATOR) $(VFLAGS) --top-module tb_expseq --Mdir $(EXPSEQ_OUT) -o Vtb_expseq \
	  $(EXPSEQ_DIR)/tb_expseq.vlt $(EXPSEQ_SOURCES) $(EXPSEQ_CHECKERS) $(EXPSEQ_DIR)/tb_expseq.sv $(EXPSEQ_DIR)/tb_expseq.cpp
	$(EXPSEQ_OUT)/Vtb_expseq +verilator+rand+reset+2 +verilator+seed+$(EXPSEQ_SEED) \
	  +seed=$(EXPSEQ_SEED) $(EXPSEQ_ARGS)
