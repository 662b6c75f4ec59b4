UNIT_TESTS += test-sched

test-sched:
	@mkdir -p $(BUILD)/sched
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/sched -o Vsched \
	  rtl/rpk_ring_sched.v --top-module rpk_ring_sched $(call cover_flags,rpk_ring_sched) dv/unit/sched/tb_sched.cpp
	$(BUILD)/sched/Vsched +verilator+rand+reset+2 +verilator+seed+3
