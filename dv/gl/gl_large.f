+define+KKP_TB_GATES
+define+KKP_TB_GATES_READERS=2
+define+KKP_TB_GATES_LANES=8
+incdir+../../rtl/include
+incdir+../tb
kkp_gl_ram_sp.v
kkp_gl_ram_rf.v
kkp_gl_macros.v
../tb/kkp_tb_pkg.sv
../tb/kkp_top_chk.sv
../tb/kkp_tb_streams.sv
../tb/kkp_tb_servo.sv
../tb/tb_kkp_top.sv
