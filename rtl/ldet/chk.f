+incdir+../include
kkp_ldet_chk.sv
