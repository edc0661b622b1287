+incdir+../include
+incdir+.
kkp_ldpc_chk.sv
kkp_ldpc_core_chk.sv
