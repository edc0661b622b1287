+incdir+../../rtl/include
+incdir+../../rtl/ldpc
../../rtl/common/kkp_ram_rf_tile.v
../../rtl/common/kkp_ram_1r1w.v
../../rtl/common/kkp_fifo.v
../../rtl/common/kkp_ram_1r1w_chk.sv
../../rtl/common/kkp_fifo_chk.sv
-F ../../rtl/wr/files.f
-F ../../rtl/wr/chk.f
tb_kkp_wr.sv
