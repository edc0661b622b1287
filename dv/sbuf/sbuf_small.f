+define+KKP_SMALL
+incdir+../../rtl/include
-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
-F ../../rtl/sbuf/files.f
-F ../../rtl/sbuf/chk.f
tb_kkp_sbuf.sv
