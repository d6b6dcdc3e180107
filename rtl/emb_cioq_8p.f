-f rtl/emb_cioq.f
-GNUM_PORTS=8
