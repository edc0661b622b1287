+define+KKP_ITD_LANES=4
+incdir+../../rtl/include
-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
-F ../../rtl/sdet/files.f
-F ../../rtl/sdet/chk.f
../../rtl/sbuf/kkp_sbuf_itd_place.v
../../rtl/sbuf/kkp_sbuf_itd_prior.v
../../rtl/sbuf/kkp_sbuf_itd_wb.v
../../rtl/sbuf/kkp_sbuf_itd.v
../../rtl/sbuf/kkp_sbuf_itd_chk.sv
../../rtl/sbuf/kkp_sbuf_itd_wb_chk.sv
tb_kkp_sbuf_itd.sv
