+incdir+rtl
rtl/rpk_ram_sp.v
rtl/rpk_secded_enc.v
rtl/rpk_secded_dec.v
rtl/rpk_opm_fold.v
rtl/rpk_opmem.v
