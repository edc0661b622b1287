-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
-F ../../rtl/eq/files.f
-F ../../rtl/eq/chk.f
-F ../../rtl/ldet/files.f
-F ../../rtl/ldet/chk.f
-F ../../rtl/smd/files.f
-F ../../rtl/smd/chk.f
tb_kkp_eqdet_model.sv
