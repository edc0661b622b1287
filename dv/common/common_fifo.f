+incdir+../../rtl/include
-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
tb_kkp_fifo.sv
