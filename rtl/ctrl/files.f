+incdir+../include
kkp_ctrl.v
kkp_ctrl_apb.v
kkp_ctrl_regs.v
kkp_ctrl_cmd.v
kkp_ctrl_stat.v
kkp_ctrl_ratio.v
