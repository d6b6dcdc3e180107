-f rtl/emb_cioq.f
-GNUM_PORTS=8
-GMCAST_EN=0
-GSTATS_EN=0
-GECC_EN=0
