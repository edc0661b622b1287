+incdir+../../rtl/include
+incdir+.
../../rtl/common/kkp_ram_1r1w.v
../../rtl/common/kkp_ram_rf_tile.v
../../rtl/common/kkp_fifo.v
../../rtl/fe/kkp_fe.v
../../rtl/fe/kkp_fe_ta.v
../../rtl/fe/kkp_fe_dly.v
../../rtl/fe/kkp_fe_corr.v
../../rtl/itr/kkp_itr.v
../../rtl/itr/kkp_itr_est.v
../../rtl/itr/kkp_itr_est_win.v
../../rtl/itr/kkp_itr_est_lead.v
../../rtl/itr/kkp_itr_est_gain.v
../../rtl/itr/kkp_itr_est_set.v
../../rtl/itr/kkp_itr_est_fits.v
../../rtl/itr/kkp_itr_est_load.v
../../rtl/itr/kkp_itr_frag.v
../../rtl/itr/kkp_itr_fit.v
../../rtl/itr/kkp_itr_cordic.v
../../rtl/itr/kkp_itr_nco.v
../../rtl/itr/kkp_itr_interp.v
../../rtl/itr/kkp_itr_mm.v
../../rtl/itr/kkp_itr_coef.v
../../rtl/itr/kkp_itr_trig.v
../../rtl/itr/kkp_itr_lead_recip.v
../../rtl/itr/kkp_itr_recip.v
../../rtl/itr/kkp_gbox.v
../../rtl/fe/kkp_fe_chk.sv
../../rtl/itr/kkp_itr_chk.sv
../../rtl/itr/kkp_gbox_chk.sv
-F ../../rtl/eq/files.f
-F ../../rtl/ldet/files.f
itr_chain.sv
tb_kkp_itr.sv
tb_itr_small.sv
