+incdir+../include
kkp_fe.v
kkp_fe_ta.v
kkp_fe_dly.v
kkp_fe_corr.v
