kkp_fe_chk.sv
