+incdir+../../rtl/include
+incdir+../../rtl/ldpc
-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
-F ../../rtl/ldpc/files.f
-F ../../rtl/ldpc/chk.f
tb_kkp_ldpc.sv
