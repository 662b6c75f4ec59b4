+incdir+rtl
rtl/rpk_fifo.v
rtl/rpk_secded_enc.v
rtl/rpk_secded_dec.v
rtl/rpk_opm_fold.v
rtl/rpk_dma_window.v
rtl/rpk_dma_pack.v
rtl/rpk_dma_unpack.v
rtl/rpk_release_gate.v
rtl/rpk_dma_opm_arb.v
rtl/rpk_dma_rd.v
rtl/rpk_dma_wr_data.v
rtl/rpk_dma_wr.v
rtl/rpk_dma.v
