UNIT_TESTS += test-topsmoke

# the smoke harness is linked against the objects of the shared top model of dv/top/test.mk, which is
# included after this file, so its paths are spelled out here
TOPSMOKE_MODEL := $(BUILD)/top
TOPSMOKE_BIN   := $(BUILD)/topsmoke/Vtopsmoke
TEST_PREREQS   += $(TOPSMOKE_BIN)

$(TOPSMOKE_BIN): $(TOPSMOKE_MODEL)/Vrpk_top dv/unit/topsmoke/tb_topsmoke.cpp dv/unit/topsmoke/link.mk
	@mkdir -p $(@D)
	$(MAKE) --no-print-directory -C $(TOPSMOKE_MODEL)/obj -f Vrpk_top.mk -f $(ROOT)/dv/unit/topsmoke/link.mk \
	  OPT_FAST=$(SIM_OPT) OPT_SLOW=-O0 TOPSMOKE_SOURCE=$(ROOT)/dv/unit/topsmoke/tb_topsmoke.cpp \
	  TOPSMOKE_BIN=$@ $@

.PHONY: test-topsmoke test-topsmoke-full
test-topsmoke: $(TOPSMOKE_BIN)
	$(TOPSMOKE_BIN) +verilator+rand+reset+2 +verilator+seed+11

# P-521 and second jobs on P-384 and X25519 as well, outside make ci
LONG_TESTS += test-topsmoke-full
test-topsmoke-full: $(TOPSMOKE_BIN)
	$(TOPSMOKE_BIN) +verilator+rand+reset+2 +verilator+seed+11 +full
