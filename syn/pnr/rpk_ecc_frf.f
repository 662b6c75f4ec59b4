+incdir+rtl
syn/pnr/rpk_ecc_frf_size.vh
rtl/rpk_ecc_frf_store.v
rtl/rpk_ecc_frf_lane.v
rtl/rpk_ecc_frf_xfer.v
rtl/rpk_ecc_frf_load.v
rtl/rpk_ecc_frf_cap.v
rtl/rpk_ecc_frf.v
