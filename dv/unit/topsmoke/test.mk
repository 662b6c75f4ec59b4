UNIT_TESTS += test-topsmoke

test-topsmoke:
	@mkdir -p $(BUILD)/topsmoke
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/topsmoke -o Vtopsmoke \
	  -f rtl/rpk_top.f -f rtl/macros.f --top-module rpk_top $(call cover_flags,rpk_top) \
	  $(wildcard dv/checkers/*.sv) \
	  dv/unit/topsmoke/tb_topsmoke.cpp
	$(BUILD)/topsmoke/Vtopsmoke +verilator+rand+reset+2 +verilator+seed+11
