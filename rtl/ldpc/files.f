+incdir+../include
+incdir+.
kkp_ldpc_rot.v
kkp_ldpc_row.v
kkp_ldpc_out.v
kkp_ldpc_core.v
kkp_ldpc.v
