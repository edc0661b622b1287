+incdir+../../rtl/include
../../rtl/common/kkp_ram_1r1w.v
../../rtl/common/kkp_ram_rf_tile.v
../../rtl/fe/kkp_fe.v
../../rtl/fe/kkp_fe_ta.v
../../rtl/fe/kkp_fe_dly.v
../../rtl/fe/kkp_fe_corr.v
../../rtl/fe/kkp_fe_chk.sv
tb_kkp_fe.sv
tb_fe_large.sv
