UNIT_TESTS += test-topfault test-topfault-gate

TOPFAULT_BIN := $(BUILD)/topfault/Vtopfault
TOPFAULT_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/rpk_top.f rtl/macros.f 2>/dev/null)
TEST_PREREQS += $(TOPFAULT_BIN)

# The injections reach state registers by their flat names, so every module is inlined. The
# flat model is built without coverage, whose code makes its one large file take many minutes
# to compile; the top-level models count the same lines. Its two tests run for seconds, so it
# compiles at QUICK_OPT.
COVERAGE_NONE += test-topfault test-topfault-gate
$(TOPFAULT_BIN): dv/unit/topfault/tb_topfault.cpp dv/unit/topfault/tb_topfault.vlt $(TOPFAULT_RTL) \
                 $(wildcard dv/checkers/*.sv) rtl/rpk_defs.vh rtl/rpk_top.f rtl/macros.f
	@mkdir -p $(BUILD)/topfault
	$(VERILATOR) $(VFLAGS_QUICK) --flatten -Mdir $(BUILD)/topfault -o Vtopfault \
	  dv/unit/topfault/tb_topfault.vlt -f rtl/rpk_top.f -f rtl/macros.f --top-module rpk_top \
	  $(wildcard dv/checkers/*.sv) \
	  dv/unit/topfault/tb_topfault.cpp

.PHONY: test-topfault test-topfault-gate
test-topfault: $(TOPFAULT_BIN)
	$(TOPFAULT_BIN) +verilator+rand+reset+2 +verilator+seed+13

# a sequencer gate pair that is no code, the GATE alarm and the destination after it
test-topfault-gate: $(TOPFAULT_BIN)
	$(TOPFAULT_BIN) +verilator+rand+reset+2 +verilator+seed+13 +gate
