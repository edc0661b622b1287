+incdir+../include
kkp_smd_chk.sv
