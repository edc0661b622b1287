+incdir+../include
kkp_eq_chk.sv
