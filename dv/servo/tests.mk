# =============================================================================
# tests.mk : servo demodulator unit tests
# =============================================================================

TESTS += servo_large
servo_large_F    := dv/servo/servo.f
servo_large_TOP  := tb_kkp_servo_large
servo_large_DUT  := kkp_servo
servo_large_C    := dv/servo/servo_ref.c dv/servo/servo_gen.c
servo_large_ARGS := +wedges=60 +seed=7
servo_large_SEED := 7

TESTS += servo_small
servo_small_F    := dv/servo/servo.f
servo_small_TOP  := tb_kkp_servo_small
servo_small_DUT  := kkp_servo
servo_small_C    := dv/servo/servo_ref.c dv/servo/servo_gen.c
servo_small_ARGS := +wedges=60 +seed=8
servo_small_SEED := 8

TESTS += servo_div
servo_div_F    := dv/servo/servo_div.f
servo_div_TOP  := tb_kkp_servo_div
servo_div_DUT  := kkp_servo_div
servo_div_ARGS := +ops=20000
servo_div_SEED := 9

# mark position at low SNR against the noiseless correlation peak
TESTS += servo_lowsnr_large
servo_lowsnr_large_F    := dv/servo/servo.f
servo_lowsnr_large_TOP  := tb_kkp_servo_large
servo_lowsnr_large_DUT  := kkp_servo
servo_lowsnr_large_C    := dv/servo/servo_ref.c dv/servo/servo_gen.c
servo_lowsnr_large_ARGS := +lowsnr=600 +seed=11
servo_lowsnr_large_SEED := 11

TESTS += servo_lowsnr_small
servo_lowsnr_small_F    := dv/servo/servo.f
servo_lowsnr_small_TOP  := tb_kkp_servo_small
servo_lowsnr_small_DUT  := kkp_servo
servo_lowsnr_small_C    := dv/servo/servo_ref.c dv/servo/servo_gen.c
servo_lowsnr_small_ARGS := +lowsnr=600 +seed=12
servo_lowsnr_small_SEED := 12
