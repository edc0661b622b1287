-F ../../rtl/common/files.f
-F ../../rtl/servo/files.f
-F ../../rtl/common/chk.f
-F ../../rtl/servo/chk.f
+incdir+.
tb_kkp_servo.sv
