# =============================================================================
# tests.mk : soft-detector unit tests
# =============================================================================

# Streaming instance: random targets, tables, lengths, gaps and erasures
TESTS += sdet_rand_l8
sdet_rand_l8_F    := dv/sdet/sdet_l8.f
sdet_rand_l8_TOP  := tb_kkp_sdet
sdet_rand_l8_DUT  := kkp_sdet
sdet_rand_l8_C    := dv/sdet/sdet_ref.c
sdet_rand_l8_ARGS := +frags=600 +seed=11
sdet_rand_l8_SEED := 11

TESTS += sdet_rand_l4
sdet_rand_l4_F    := dv/sdet/sdet_l4.f
sdet_rand_l4_TOP  := tb_kkp_sdet
sdet_rand_l4_DUT  := kkp_sdet
sdet_rand_l4_C    := dv/sdet/sdet_ref.c
sdet_rand_l4_ARGS := +frags=600 +seed=12
sdet_rand_l4_SEED := 12

# Prior path of the iterative instance, with resets in mid-fragment
TESTS += sdet_prior_l8
sdet_prior_l8_F    := dv/sdet/sdet_l8.f
sdet_prior_l8_TOP  := tb_kkp_sdet
sdet_prior_l8_DUT  := kkp_sdet
sdet_prior_l8_C    := dv/sdet/sdet_ref.c
sdet_prior_l8_ARGS := +frags=500 +priors=1 +reset_mid=1 +seed=13
sdet_prior_l8_SEED := 13

TESTS += sdet_prior_l4
sdet_prior_l4_F    := dv/sdet/sdet_l4.f
sdet_prior_l4_TOP  := tb_kkp_sdet
sdet_prior_l4_DUT  := kkp_sdet
sdet_prior_l4_C    := dv/sdet/sdet_ref.c
sdet_prior_l4_ARGS := +frags=500 +priors=1 +reset_mid=1 +seed=14
sdet_prior_l4_SEED := 14

# Sign error rate at four SNRs, white noise, K = 1 and R = 5
TESTS += sdet_ber_l8
sdet_ber_l8_F    := dv/sdet/sdet_l8.f
sdet_ber_l8_TOP  := tb_kkp_sdet
sdet_ber_l8_DUT  := kkp_sdet
sdet_ber_l8_C    := dv/sdet/sdet_ref.c
sdet_ber_l8_ARGS := +ber=1 +frags=16 +seed=15 +ber_ctl=51
sdet_ber_l8_SEED := 15

TESTS += sdet_ber_l4
sdet_ber_l4_F    := dv/sdet/sdet_l4.f
sdet_ber_l4_TOP  := tb_kkp_sdet
sdet_ber_l4_DUT  := kkp_sdet
sdet_ber_l4_C    := dv/sdet/sdet_ref.c
sdet_ber_l4_ARGS := +ber=1 +frags=16 +seed=16 +ber_ctl=51
sdet_ber_l4_SEED := 16

# Agreement of the reference with the bit-true chain model's detector
TESTS += sdet_model_l8
sdet_model_l8_F    := dv/sdet/sdet_model_l8.f
sdet_model_l8_TOP  := tb_kkp_sdet
sdet_model_l8_DUT  := kkp_sdet
sdet_model_l8_C     = dv/sdet/sdet_ref.c dv/sdet/sdet_model_cmp.c $(sort $(wildcard dv/model/kkp_*.c))
sdet_model_l8_ARGS := +frags=300 +seed=18
sdet_model_l8_SEED := 18

TESTS += sdet_model_l4
sdet_model_l4_F    := dv/sdet/sdet_model_l4.f
sdet_model_l4_TOP  := tb_kkp_sdet
sdet_model_l4_DUT  := kkp_sdet
sdet_model_l4_C     = dv/sdet/sdet_ref.c dv/sdet/sdet_model_cmp.c $(sort $(wildcard dv/model/kkp_*.c))
sdet_model_l4_ARGS := +frags=300 +seed=19
sdet_model_l4_SEED := 19

# Longer regression of both paths
TESTS += sdet_rand_l8_long
sdet_rand_l8_long_F    := dv/sdet/sdet_l8.f
sdet_rand_l8_long_TOP  := tb_kkp_sdet
sdet_rand_l8_long_DUT  := kkp_sdet
sdet_rand_l8_long_C    := dv/sdet/sdet_ref.c
sdet_rand_l8_long_ARGS := +frags=6000 +priors=1 +reset_mid=1 +seed=17 +cycles=4000000
sdet_rand_l8_long_SEED := 17

# Fragments of one to eight groups, four or more cycles apart, with table
# writes and target changes between them
TESTS += sdet_short_l8
sdet_short_l8_F    := dv/sdet/sdet_l8.f
sdet_short_l8_TOP  := tb_kkp_sdet
sdet_short_l8_DUT  := kkp_sdet
sdet_short_l8_C    := dv/sdet/sdet_ref.c
sdet_short_l8_ARGS := +short=1 +frags=3000 +seed=21
sdet_short_l8_SEED := 21

TESTS += sdet_short_l4
sdet_short_l4_F    := dv/sdet/sdet_l4.f
sdet_short_l4_TOP  := tb_kkp_sdet
sdet_short_l4_DUT  := kkp_sdet
sdet_short_l4_C    := dv/sdet/sdet_ref.c
sdet_short_l4_ARGS := +short=1 +frags=3000 +seed=22
sdet_short_l4_SEED := 22

# Long fragments followed at the minimum gap by fragments of another table,
# shift and target, so that windows of two sets meet on an engine
TESTS += sdet_handover_l8
sdet_handover_l8_F    := dv/sdet/sdet_l8.f
sdet_handover_l8_TOP  := tb_kkp_sdet
sdet_handover_l8_DUT  := kkp_sdet
sdet_handover_l8_C    := dv/sdet/sdet_ref.c
sdet_handover_l8_ARGS := +pairs=1 +frags=300 +seed=23 +cycles=2000000
sdet_handover_l8_SEED := 23

TESTS += sdet_handover_l4
sdet_handover_l4_F    := dv/sdet/sdet_l4.f
sdet_handover_l4_TOP  := tb_kkp_sdet
sdet_handover_l4_DUT  := kkp_sdet
sdet_handover_l4_C    := dv/sdet/sdet_ref.c
sdet_handover_l4_ARGS := +pairs=1 +frags=300 +seed=24 +cycles=2000000
sdet_handover_l4_SEED := 24
