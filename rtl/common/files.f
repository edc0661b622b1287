+incdir+../include
kkp_rst_sync.v
kkp_cdc_sync.v
kkp_cdc_hs.v
kkp_ram_sp.v
kkp_ram_sp_tile.v
kkp_ram_1r1w.v
kkp_ram_rf_tile.v
kkp_fifo.v
