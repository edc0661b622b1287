+incdir+../../rtl/include
-F ../../rtl/common/files.f
-F ../../rtl/common/chk.f
../../rtl/sbuf/kkp_sbuf_stage.v
../../rtl/sbuf/kkp_sbuf_store.v
../../rtl/sbuf/kkp_sbuf_comb.v
../../rtl/sbuf/kkp_sbuf_stage_chk.sv
../../rtl/sbuf/kkp_sbuf_store_chk.sv
../../rtl/sbuf/kkp_sbuf_comb_chk.sv
tb_kkp_sbuf_store.sv
