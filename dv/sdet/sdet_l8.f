+define+KKP_SDET_LANES=8
-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
-F ../../rtl/sdet/files.f
-F ../../rtl/sdet/chk.f
tb_kkp_sdet.sv
