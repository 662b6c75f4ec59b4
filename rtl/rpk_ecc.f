+incdir+rtl
rtl/rpk_ecc_ucode_ecdh.v
rtl/rpk_ecc_ucode_x25519.v
rtl/rpk_ecc_ucode_sign.v
rtl/rpk_ecc_ucode_verify.v
rtl/rpk_ecc_ucode.v
rtl/rpk_eccseq_bits.v
rtl/rpk_eccseq_codes.v
rtl/rpk_eccseq_chain.v
rtl/rpk_eccseq.v
rtl/rpk_ecc_curves.v
-f rtl/rpk_ecc_frf.f
rtl/rpk_ecc.v
