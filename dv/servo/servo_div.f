-F ../../rtl/servo/files.f
tb_kkp_servo_div.sv
