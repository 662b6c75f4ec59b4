+incdir+rtl
rtl/rpk_mul16.v
rtl/rpk_mm_tiles.v
rtl/rpk_mm_rows.v
rtl/rpk_mm_csa.v
rtl/rpk_mm_lane.v
rtl/rpk_mm_quot.v
rtl/rpk_mm_store.v
rtl/rpk_mm_accum.v
rtl/rpk_mm_fin.v
rtl/rpk_mm_ctrl.v
rtl/rpk_mm.v
rtl/rpk_wordmac.v
rtl/rpk_addsub_lane.v
rtl/rpk_const.v
rtl/rpk_modarith.v
rtl/rpk_cmd_mux.v
rtl/rpk_validator.v
rtl/rpk_expseq_bits.v
rtl/rpk_expseq_prog.v
rtl/rpk_expseq_run.v
rtl/rpk_expseq.v
rtl/rpk_arith_route.v
rtl/rpk_arith.v
