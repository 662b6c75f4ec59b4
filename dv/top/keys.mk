# key port, key slots, zeroization and resets
TOP_HARNESS += dv/top/keys_slots.cpp
TOP_CASES   += keys-load keys-zeroize keys-reload-queued keys-load-bound keys-crt-blinding keys-reset

# fault injection through VPI on the shared top model, which makes public the signals of
# dv/top/keys_fault.vlt
TOP_FAULT_BIN     := $(TOP_BIN)
TOP_FAULT_SOURCES := dv/top/keys_fault.cpp dv/top/keys_fault.vlt
TOP_FAULT_FLAGS   := --vpi -CFLAGS -DRPK_FAULT_BUILD
TOP_FAULT_CASES  := keys-fault keys-fault-drain keys-fault-span keys-fault-place keys-fault-place-count \
                    keys-zeroize-shared private-upsets-ladder private-upsets-blinding drain-integrity
TOP_FAULT_LISTS  := +fault-points=$(ROOT)/dv/tests/cases/fault_points.txt \
                    +zeroize-probes=$(ROOT)/dv/tests/cases/zeroize_probes.txt \
                    +span-points=$(ROOT)/dv/tests/cases/span_points.txt \
                    +place-points=$(ROOT)/dv/tests/cases/place_points.txt \
                    +place-count-points=$(ROOT)/dv/tests/cases/place_count_points.txt

TOP_TESTS    += $(addprefix test-top-,$(TOP_FAULT_CASES))

.PHONY: $(addprefix test-top-,$(TOP_FAULT_CASES))

$(addprefix test-top-,$(TOP_FAULT_CASES)): test-top-%: $(TOP_FAULT_BIN) dv/tests/cases/fault_points.txt \
                                            dv/tests/cases/zeroize_probes.txt dv/tests/cases/span_points.txt \
                                            dv/tests/cases/place_points.txt dv/tests/cases/place_count_points.txt
	$(TOP_FAULT_BIN) +test=$* $(TOP_RUNFLAGS) $(TOP_FAULT_LISTS)
