-F ../../rtl/ldet/files.f
-F ../../rtl/ldet/chk.f
tb_kkp_ldet.sv
