kkp_itr_chk.sv
kkp_gbox_chk.sv
