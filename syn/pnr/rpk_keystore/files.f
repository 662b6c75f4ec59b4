+incdir+rtl
rtl/rpk_ram_sp.v
rtl/rpk_secded_enc.v
rtl/rpk_secded_dec.v
rtl/rpk_keystore_field.v
rtl/rpk_keystore_mem.v
rtl/rpk_keystore.v
