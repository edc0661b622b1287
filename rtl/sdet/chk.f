kkp_sdet_chk.sv
kkp_sdet_engine_chk.sv
