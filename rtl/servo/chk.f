+incdir+../include
kkp_servo_chk.sv
