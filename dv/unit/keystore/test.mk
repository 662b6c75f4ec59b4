UNIT_TESTS += test-keystore

KEYSTORE_FILES := dv/checkers/rpk_keystore_chk.sv dv/checkers/rpk_keystore_wait.sv dv/checkers/rpk_ram_sp_chk.sv

test-keystore:
	@mkdir -p $(BUILD)/keystore
	$(VERILATOR) $(VFLAGS) --public-flat-rw --Mdir $(BUILD)/keystore -o Vkeystore \
	  --top-module rpk_keystore $(call cover_flags,rpk_keystore) -f rtl/rpk_keystore.f $(KEYSTORE_FILES) \
	  dv/unit/keystore/tb_keystore.cpp -CFLAGS -I$(ROOT)/dv/unit/keystore \
	  >$(BUILD)/keystore/build.log 2>&1 || { tail -n 40 $(BUILD)/keystore/build.log; exit 1; }
	$(BUILD)/keystore/Vkeystore +verilator+rand+reset+2 +verilator+seed+21
