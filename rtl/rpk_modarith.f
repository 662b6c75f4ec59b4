+incdir+rtl
rtl/rpk_mul16.v
rtl/rpk_wordmac.v
rtl/rpk_addsub_lane.v
rtl/rpk_const.v
rtl/rpk_modarith.v
