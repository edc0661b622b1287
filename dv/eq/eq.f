-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
-F ../../rtl/eq/files.f
-F ../../rtl/eq/chk.f
tb_kkp_eq.sv
