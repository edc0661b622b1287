+incdir+../include
kkp_sdet_acs.v
kkp_sdet_bm.v
kkp_sdet_llr.v
kkp_sdet_sets.v
kkp_sdet_engine.v
kkp_sdet_prm.v
kkp_sdet.v
