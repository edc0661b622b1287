+incdir+../include
kkp_servo.v
kkp_servo_in.v
kkp_servo_sym.v
kkp_servo_mark.v
kkp_servo_gray.v
kkp_servo_dft.v
kkp_servo_cordic.v
kkp_servo_div.v
kkp_servo_pes.v
kkp_servo_rro.v
kkp_servo_outq.v
