# directed upsets of the DMA's command, packer and reader fields, records and counters and of the engine abort
# register, on the fault-injection build that dv/top/keys.mk makes; this file is included ahead of keys.mk so
# that build lists tests_dma_upsets.cpp among its sources
TOP_HARNESS     += dv/top/tests_dma_upsets.cpp
DMA_UPSET_LIST  := dv/tests/cases/dma_upsets.txt
DMA_UPSET_TESTS := read pack write strobes abort records counts
# the P-521 job runs for about 420,000 cycles, so it stays outside make ci
DMA_UPSET_LONG  := p521
TOP_TESTS       += $(addprefix test-top-dma-upsets-,$(DMA_UPSET_TESTS))
LONG_TESTS      += $(addprefix test-top-dma-upsets-,$(DMA_UPSET_LONG))

.PHONY: $(addprefix test-top-dma-upsets-,$(DMA_UPSET_TESTS) $(DMA_UPSET_LONG))

$(addprefix test-top-dma-upsets-,$(DMA_UPSET_TESTS) $(DMA_UPSET_LONG)): test-top-dma-upsets-%: $(BUILD)/top-fault/Vrpk_top \
                                                       $(DMA_UPSET_LIST)
	$(BUILD)/top-fault/Vrpk_top +test=dma-upsets-$* $(TOP_RUNFLAGS) +dma-upsets=$(ROOT)/$(DMA_UPSET_LIST)
