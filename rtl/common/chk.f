kkp_rst_sync_chk.sv
kkp_cdc_sync_chk.sv
kkp_cdc_hs_chk.sv
kkp_ram_sp_chk.sv
kkp_ram_1r1w_chk.sv
kkp_fifo_chk.sv
