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

# -----------------------------------------------------------------------------
# Repeatable-runout fields
# -----------------------------------------------------------------------------
# servo_unit NAME, TOP, SEED, PLUSARGS
define servo_unit
TESTS += $(1)
$(1)_F    := dv/servo/servo.f
$(1)_TOP  := $(2)
$(1)_DUT  := kkp_servo
$(1)_C    := dv/servo/servo_ref.c dv/servo/servo_gen.c
$(1)_ARGS := +seed=$(3) $(4)
$(1)_SEED := $(3)
endef

# Extreme values of every field length, parity errors, no RRO mark, no servo
# mark, gate falls in the field and at its last sample, weak dibits and the
# fields off, each timed against the latency table without backpressure
$(eval $(call servo_unit,servo_rro_large,tb_kkp_servo_large,21,+rro=cases +wedges=72))
$(eval $(call servo_unit,servo_rro_small,tb_kkp_servo_small,22,+rro=cases +wedges=72))

# SV_RRO.ENABLE and BITS written before the command is taken, in the PES
# part, in the RRO field and after the PES word
$(eval $(call servo_unit,servo_rro_regs_large,tb_kkp_servo_large,23,+rro=regs))
$(eval $(call servo_unit,servo_rro_regs_small,tb_kkp_servo_small,24,+rro=regs))

# A command always waiting, so wedges follow at the closest spacing, and a
# consumer that takes one word at a time
$(eval $(call servo_unit,servo_rro_spacing_large,tb_kkp_servo_large,25,+rro=spacing +wedges=60))
$(eval $(call servo_unit,servo_rro_spacing_small,tb_kkp_servo_small,26,+rro=spacing +wedges=60))

# A clk reset before the PES word, between the words and after the RRO word
$(eval $(call servo_unit,servo_rro_reset_large,tb_kkp_servo_large,27,+rro=reset))
$(eval $(call servo_unit,servo_rro_reset_small,tb_kkp_servo_small,28,+rro=reset))

# RRO values at the noise of servo_lowsnr
$(eval $(call servo_unit,servo_rro_lowsnr_large,tb_kkp_servo_large,29,+rro=lowsnr +wedges=600))
$(eval $(call servo_unit,servo_rro_lowsnr_small,tb_kkp_servo_small,30,+rro=lowsnr +wedges=600))
