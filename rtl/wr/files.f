+incdir+../include
+incdir+../ldpc
kkp_wr_rot.v
kkp_wr_enc.v
kkp_wr_frm.v
kkp_wr.v
