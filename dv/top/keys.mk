# key port, key slots, zeroization and resets
TOP_HARNESS += dv/top/keys_slots.cpp
TOP_CASES   += keys-load keys-zeroize keys-reload-queued keys-load-bound keys-crt-blinding keys-reset \
               keys-pair-refused

# slot-key jobs beside zeroizations, loads and ring aborts at random cycles, one seed in make ci
KEYS_RANDOM_SEEDS      := 1
KEYS_RANDOM_LONG_SEEDS := 2 3 4 5
TOP_TESTS  += $(addprefix test-top-keys-random-,$(KEYS_RANDOM_SEEDS))
LONG_TESTS += $(addprefix test-top-keys-random-,$(KEYS_RANDOM_LONG_SEEDS))

.PHONY: $(addprefix test-top-keys-random-,$(KEYS_RANDOM_SEEDS) $(KEYS_RANDOM_LONG_SEEDS))

$(addprefix test-top-keys-random-,$(KEYS_RANDOM_SEEDS) $(KEYS_RANDOM_LONG_SEEDS)): test-top-keys-random-%: $(TOP_BIN)
	$(TOP_BIN) +test=keys-random +verilator+rand+reset+2 +verilator+seed+$* +seed=$*

# a second build of the top for fault injection, in which the harness reads and writes through VPI the
# signals listed in dv/top/keys_fault.vlt. Made public in the shared model, they slowed every other test.
TOP_FAULT_DIR    := $(BUILD)/top-fault
TOP_FAULT_BIN    := $(TOP_FAULT_DIR)/Vrpk_top
TOP_FAULT_CASES  := keys-fault keys-fault-drain keys-fault-span keys-fault-place keys-fault-place-count \
                    keys-zeroize-shared private-upsets-ladder private-upsets-blinding drain-integrity \
                    private-upsets-start private-upsets-late keys-fault-window
TOP_FAULT_LISTS  := +fault-points=$(ROOT)/dv/tests/cases/fault_points.txt \
                    +zeroize-probes=$(ROOT)/dv/tests/cases/zeroize_probes.txt \
                    +span-points=$(ROOT)/dv/tests/cases/span_points.txt \
                    +place-points=$(ROOT)/dv/tests/cases/place_points.txt \
                    +place-count-points=$(ROOT)/dv/tests/cases/place_count_points.txt

TEST_PREREQS += $(TOP_FAULT_BIN)
TOP_TESTS    += $(addprefix test-top-,$(TOP_FAULT_CASES))

.PHONY: $(addprefix test-top-,$(TOP_FAULT_CASES))

$(TOP_FAULT_BIN): $(COVER_DEPS) $(TOP_HARNESS) dv/top/keys_fault.cpp dv/top/keys_fault.vlt $(TOP_HEADERS) $(TOP_RTL) \
                  $(TOP_CHECKERS) rtl/rpk_defs.vh rtl/rpk_top.f rtl/macros.f
	@mkdir -p $(TOP_FAULT_DIR)
	$(TOP_SIM) $(TOP_SIMFLAGS) --vpi -CFLAGS -DRPK_FAULT_BUILD --Mdir $(TOP_FAULT_DIR)/obj \
	  -o $(TOP_FAULT_BIN) $(ROOT)/dv/top/keys_fault.vlt -f rtl/rpk_top.f -f rtl/macros.f $(TOP_CHECKERS) \
	  $(addprefix $(ROOT)/,$(TOP_HARNESS) dv/top/keys_fault.cpp) \
	  >$(TOP_FAULT_DIR)/build.log 2>&1 || { tail -n 40 $(TOP_FAULT_DIR)/build.log; exit 1; }

$(addprefix test-top-,$(TOP_FAULT_CASES)): test-top-%: $(TOP_FAULT_BIN) dv/tests/cases/fault_points.txt \
                                            dv/tests/cases/zeroize_probes.txt dv/tests/cases/span_points.txt \
                                            dv/tests/cases/place_points.txt dv/tests/cases/place_count_points.txt
	$(TOP_FAULT_BIN) +test=$* $(TOP_RUNFLAGS) $(TOP_FAULT_LISTS)
