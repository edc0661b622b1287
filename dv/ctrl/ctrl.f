+incdir+../../rtl/include
-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
-F ../../rtl/ctrl/files.f
-F ../../rtl/ctrl/chk.f
+incdir+.
tb_kkp_ctrl.sv
