kkp_ctrl_chk.sv
kkp_ctrl_cmd_chk.sv
kkp_ctrl_ratio_chk.sv
