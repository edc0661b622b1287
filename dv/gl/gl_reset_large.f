+incdir+../../rtl/include
kkp_gl_ram_sp.v
kkp_gl_ram_rf.v
kkp_gl_macros.v
tb_kkp_gl_reset.sv
