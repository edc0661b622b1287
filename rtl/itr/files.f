+incdir+../include
kkp_itr.v
kkp_itr_est.v
kkp_itr_est_win.v
kkp_itr_est_lead.v
kkp_itr_est_gain.v
kkp_itr_est_set.v
kkp_itr_est_fits.v
kkp_itr_est_load.v
kkp_itr_frag.v
kkp_itr_fit.v
kkp_itr_cordic.v
kkp_itr_nco.v
kkp_itr_interp.v
kkp_itr_mm.v
kkp_itr_coef.v
kkp_itr_trig.v
kkp_itr_lead_recip.v
kkp_itr_recip.v
kkp_gbox.v
