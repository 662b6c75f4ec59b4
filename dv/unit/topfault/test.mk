UNIT_TESTS += test-topfault

# the injections reach state registers by their flat names, so every module is inlined
.PHONY: test-topfault
test-topfault:
	@mkdir -p $(BUILD)/topfault
	$(VERILATOR) $(VFLAGS) --flatten -Mdir $(BUILD)/topfault -o Vtopfault \
	  dv/unit/topfault/tb_topfault.vlt -f rtl/rpk_top.f -f rtl/macros.f --top-module rpk_top $(call cover_flags,rpk_top) \
	  $(wildcard dv/checkers/*.sv) \
	  dv/unit/topfault/tb_topfault.cpp
	$(BUILD)/topfault/Vtopfault +verilator+rand+reset+2 +verilator+seed+13
