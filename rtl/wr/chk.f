+incdir+../include
+incdir+../ldpc
kkp_wr_chk.sv
