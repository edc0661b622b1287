+incdir+../include
kkp_eq_fir.v
kkp_eq_lms.v
kkp_eq_cmdq.v
kkp_eq.v
