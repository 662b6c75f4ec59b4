UNIT_TESTS += test-dma

DMA_CHECKERS := dv/checkers/rpk_dma_chk.sv dv/checkers/rpk_fifo_chk.sv

test-dma:
	@mkdir -p $(BUILD)/dma
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/dma -o Vrpk_dma --top-module rpk_dma $(call cover_flags,rpk_dma) \
	  -f rtl/rpk_dma.f $(DMA_CHECKERS) dv/unit/dma/test_dma.cpp \
	  -CFLAGS -I$(ROOT)/dv/unit/common >$(BUILD)/dma/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/dma/build.log; exit 1; }
	$(BUILD)/dma/Vrpk_dma +verilator+rand+reset+2 +verilator+seed+23
