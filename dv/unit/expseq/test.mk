UNIT_TESTS += test-expseq
LONG_TESTS += test-expseq-class2 test-expseq-long test-expseq-dh-long

EXPSEQ_DIR      := dv/unit/expseq
EXPSEQ_BUILD    := $(BUILD)/expseq
EXPSEQ_SEED     ?= 1
EXPSEQ_ARGS     ?= +plast=1
EXPSEQ_CHECKERS := dv/checkers/rpk_arith_chk.sv dv/checkers/rpk_modarith_chk.sv \
                   dv/checkers/rpk_validator_chk.sv dv/checkers/rpk_expseq_chk.sv \
                   dv/checkers/rpk_cmd_mux_chk.sv

EXPSEQ_SOURCES  := -f rtl/rpk_arith.f -f rtl/rpk_common.f -f rtl/macros.f
EXPSEQ_OUT      := $(EXPSEQ_BUILD)/rtl

.PHONY: test-expseq test-expseq-class2 test-expseq-long test-expseq-dh-long expseq-bin
expseq-bin:
	@mkdir -p $(EXPSEQ_OUT)
	$(VERILATOR) $(VFLAGS) --top-module tb_expseq --Mdir $(EXPSEQ_OUT) -o Vtb_expseq $(call cover_flags,tb_expseq) \
	  $(EXPSEQ_DIR)/tb_expseq.vlt $(EXPSEQ_SOURCES) $(EXPSEQ_CHECKERS) $(EXPSEQ_DIR)/tb_expseq.sv $(EXPSEQ_DIR)/tb_expseq.cpp

# public jobs of every class, private jobs of class 1, and the injected faults
test-expseq: expseq-bin
	$(EXPSEQ_OUT)/Vtb_expseq +verilator+rand+reset+2 +verilator+seed+$(EXPSEQ_SEED) \
	  +seed=$(EXPSEQ_SEED) $(EXPSEQ_ARGS)

# every private case of class 2, CRT and DH, about 1.4 million cycles
test-expseq-class2: expseq-bin
	$(EXPSEQ_OUT)/Vtb_expseq +verilator+rand+reset+2 +verilator+seed+$(EXPSEQ_SEED) \
	  +seed=$(EXPSEQ_SEED) +suite=private +pfirst=2 +plast=2 +nofaults

# two CRT jobs for each of classes 3 to 8 and one DH job for classes 3 and 4, about ten minutes
test-expseq-long: expseq-bin
	$(EXPSEQ_OUT)/Vtb_expseq +verilator+rand+reset+2 +verilator+seed+$(EXPSEQ_SEED) \
	  +seed=$(EXPSEQ_SEED) +suite=private +pfirst=3 +plast=8 +pshort +nofaults +dhlast=4

# one DH job for each of classes 5 to 8, about 20 million cycles
test-expseq-dh-long: expseq-bin
	$(EXPSEQ_OUT)/Vtb_expseq +verilator+rand+reset+2 +verilator+seed+$(EXPSEQ_SEED) \
	  +seed=$(EXPSEQ_SEED) +suite=private +pfirst=5 +plast=8 +pshort +nofaults +nocrt
