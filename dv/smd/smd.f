-F ../../rtl/smd/files.f
-F ../../rtl/smd/chk.f
tb_kkp_smd.sv
