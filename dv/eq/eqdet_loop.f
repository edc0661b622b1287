-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
-F ../../rtl/eq/files.f
-F ../../rtl/eq/chk.f
-F ../../rtl/ldet/files.f
-F ../../rtl/ldet/chk.f
tb_kkp_eqdet_loop.sv
