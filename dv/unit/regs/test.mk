UNIT_TESTS += test-regs

test-regs:
	@mkdir -p $(BUILD)/regs
	$(VERILATOR) $(VFLAGS) --public-flat-rw -Mdir $(BUILD)/regs -o Vregs \
	  rtl/rpk_regs.v dv/checkers/rpk_regs_chk.sv --top-module rpk_regs $(call cover_flags,rpk_regs) \
	  dv/unit/regs/tb_regs.cpp
	$(BUILD)/regs/Vregs +verilator+rand+reset+2 +verilator+seed+5
