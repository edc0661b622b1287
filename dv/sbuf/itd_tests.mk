# =============================================================================
# itd_tests.mk : iterative detector feed unit tests
# =============================================================================

# Every grant given: contents, write order and the chapter's latencies
TESTS += itd_full_l8
itd_full_l8_F    := dv/sbuf/itd_l8.f
itd_full_l8_TOP  := tb_kkp_sbuf_itd
itd_full_l8_DUT  := kkp_sbuf_itd
itd_full_l8_C    := dv/sbuf/itd_ref.c
itd_full_l8_ARGS := +mode=full +passes=10 +seed=21
itd_full_l8_SEED := 21

TESTS += itd_full_l4
itd_full_l4_F    := dv/sbuf/itd_l4.f
itd_full_l4_TOP  := tb_kkp_sbuf_itd
itd_full_l4_DUT  := kkp_sbuf_itd
itd_full_l4_C    := dv/sbuf/itd_ref.c
itd_full_l4_ARGS := +mode=full +passes=8 +seed=22
itd_full_l4_SEED := 22

# Random grants and write ready
TESTS += itd_rand_l8
itd_rand_l8_F    := dv/sbuf/itd_l8.f
itd_rand_l8_TOP  := tb_kkp_sbuf_itd
itd_rand_l8_DUT  := kkp_sbuf_itd
itd_rand_l8_C    := dv/sbuf/itd_ref.c
itd_rand_l8_ARGS := +mode=rand +passes=10 +seed=23
itd_rand_l8_SEED := 23

TESTS += itd_rand_l4
itd_rand_l4_F    := dv/sbuf/itd_l4.f
itd_rand_l4_TOP  := tb_kkp_sbuf_itd
itd_rand_l4_DUT  := kkp_sbuf_itd
itd_rand_l4_C    := dv/sbuf/itd_ref.c
itd_rand_l4_ARGS := +mode=rand +passes=8 +seed=24
itd_rand_l4_SEED := 24

# Aborts, and resets in mid-pass
TESTS += itd_abort_l8
itd_abort_l8_F    := dv/sbuf/itd_l8.f
itd_abort_l8_TOP  := tb_kkp_sbuf_itd
itd_abort_l8_DUT  := kkp_sbuf_itd
itd_abort_l8_C    := dv/sbuf/itd_ref.c
itd_abort_l8_ARGS := +mode=abort +passes=12 +seed=25
itd_abort_l8_SEED := 25

TESTS += itd_abort_l4
itd_abort_l4_F    := dv/sbuf/itd_l4.f
itd_abort_l4_TOP  := tb_kkp_sbuf_itd
itd_abort_l4_DUT  := kkp_sbuf_itd
itd_abort_l4_C    := dv/sbuf/itd_ref.c
itd_abort_l4_ARGS := +mode=abort +passes=10 +seed=26
itd_abort_l4_SEED := 26

TESTS += itd_reset_l8
itd_reset_l8_F    := dv/sbuf/itd_l8.f
itd_reset_l8_TOP  := tb_kkp_sbuf_itd
itd_reset_l8_DUT  := kkp_sbuf_itd
itd_reset_l8_C    := dv/sbuf/itd_ref.c
itd_reset_l8_ARGS := +mode=reset +passes=12 +seed=27
itd_reset_l8_SEED := 27

TESTS += itd_reset_l4
itd_reset_l4_F    := dv/sbuf/itd_l4.f
itd_reset_l4_TOP  := tb_kkp_sbuf_itd
itd_reset_l4_DUT  := kkp_sbuf_itd
itd_reset_l4_C    := dv/sbuf/itd_ref.c
itd_reset_l4_ARGS := +mode=reset +passes=10 +seed=28
itd_reset_l4_SEED := 28

# Column reads withheld far beyond the stated bound: column contents and write
# order still hold, with the detector's output taken as it came back
TESTS += itd_drought_l8
itd_drought_l8_F    := dv/sbuf/itd_l8.f
itd_drought_l8_TOP  := tb_kkp_sbuf_itd
itd_drought_l8_DUT  := kkp_sbuf_itd
itd_drought_l8_C    := dv/sbuf/itd_ref.c
itd_drought_l8_ARGS := +mode=drought +passes=8 +seed=29
itd_drought_l8_SEED := 29

TESTS += itd_drought_l4
itd_drought_l4_F    := dv/sbuf/itd_l4.f
itd_drought_l4_TOP  := tb_kkp_sbuf_itd
itd_drought_l4_DUT  := kkp_sbuf_itd
itd_drought_l4_C    := dv/sbuf/itd_ref.c
itd_drought_l4_ARGS := +mode=drought +passes=6 +seed=30
itd_drought_l4_SEED := 30
