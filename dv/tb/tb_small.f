+incdir+../../rtl/include
+incdir+.
+incdir+../servo
+define+KKP_TB_MON_FE
+define+KKP_TB_MON_BD
+define+KKP_TB_MON_EQ
+define+KKP_TB_MON_LD
+define+KKP_TB_MON_PK
+define+KKP_TB_MON_SM
+define+KKP_TB_MON_SD
+define+KKP_TB_MON_IT
+define+KKP_TB_MON_IT_IN
+define+KKP_TB_IT_WIRES
-F ../../rtl/kkp_small.f
-F ../../rtl/kkp_chk.f
kkp_tb_pkg.sv
kkp_top_chk.sv
kkp_tb_streams.sv
kkp_tb_it_in.sv
kkp_tb_servo.sv
tb_kkp_top.sv
