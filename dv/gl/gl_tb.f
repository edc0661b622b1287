+incdir+../../rtl/include
+incdir+../tb
+incdir+../servo
kkp_gl_ram_sp.v
kkp_gl_ram_rf.v
kkp_gl_macros.v
../tb/kkp_tb_pkg.sv
../tb/kkp_top_chk.sv
../tb/kkp_tb_streams.sv
../tb/kkp_tb_it_in.sv
../tb/kkp_tb_servo.sv
../tb/tb_kkp_top.sv
