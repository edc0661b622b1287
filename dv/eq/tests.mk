# =============================================================================
# tests.mk : equalizer unit tests
# =============================================================================

TESTS += eq_large
eq_large_F    := dv/eq/eq.f
eq_large_TOP  := tb_kkp_eq_large
eq_large_DUT  := kkp_eq
eq_large_C    := dv/eq/eq_ref.c
eq_large_ARGS := +cycles=20000
eq_large_SEED := 1

TESTS += eq_small
eq_small_F    := dv/eq/eq.f
eq_small_TOP  := tb_kkp_eq_small
eq_small_DUT  := kkp_eq
eq_small_C    := dv/eq/eq_ref.c
eq_small_ARGS := +cycles=20000
eq_small_SEED := 2

# Bursts of one-cycle fragments whose first gates rise five cycles apart,
# each reaching the baud stream as late as the read path allows
TESTS += eq_burst_large
eq_burst_large_F    := dv/eq/eq.f
eq_burst_large_TOP  := tb_kkp_eq_large
eq_burst_large_DUT  := kkp_eq
eq_burst_large_C    := dv/eq/eq_ref.c
eq_burst_large_ARGS := +cycles=20000 +burst
eq_burst_large_SEED := 12

TESTS += eq_burst_small
eq_burst_small_F    := dv/eq/eq.f
eq_burst_small_TOP  := tb_kkp_eq_small
eq_burst_small_DUT  := kkp_eq
eq_burst_small_C    := dv/eq/eq_ref.c
eq_burst_small_ARGS := +cycles=20000 +burst
eq_burst_small_SEED := 13

TESTS += eqdet_loop_large
eqdet_loop_large_F    := dv/eq/eqdet_loop.f
eqdet_loop_large_TOP  := tb_kkp_eqdet_loop_large
eqdet_loop_large_DUT  := kkp_eq
eqdet_loop_large_C    := dv/eq/eq_ref.c dv/ldet/ldet_ref.c
eqdet_loop_large_ARGS := +cycles=20000
eqdet_loop_large_SEED := 7

TESTS += eqdet_loop_small
eqdet_loop_small_F    := dv/eq/eqdet_loop.f
eqdet_loop_small_TOP  := tb_kkp_eqdet_loop_small
eqdet_loop_small_DUT  := kkp_eq
eqdet_loop_small_C    := dv/eq/eq_ref.c dv/ldet/ldet_ref.c
eqdet_loop_small_ARGS := +cycles=30000
eqdet_loop_small_SEED := 8

# Against the reference model of the whole block (its sources without its
# own self-test programs)
EQDET_MODEL_C := $(filter-out dv/model/model_%.c,$(wildcard dv/model/*.c))

TESTS += eqdet_model_large
eqdet_model_large_F    := dv/eq/eqdet_model.f
eqdet_model_large_TOP  := tb_kkp_eqdet_model_large
eqdet_model_large_DUT  := kkp_eq
eqdet_model_large_C    := $(EQDET_MODEL_C)
eqdet_model_large_SEED := 9

TESTS += eqdet_model_small
eqdet_model_small_F    := dv/eq/eqdet_model.f
eqdet_model_small_TOP  := tb_kkp_eqdet_model_small
eqdet_model_small_DUT  := kkp_eq
eqdet_model_small_C    := $(EQDET_MODEL_C)
eqdet_model_small_SEED := 10

TESTS += eqdet_model_asperity
eqdet_model_asperity_F    := dv/eq/eqdet_model.f
eqdet_model_asperity_TOP  := tb_kkp_eqdet_model_large
eqdet_model_asperity_DUT  := kkp_eq
eqdet_model_asperity_C    := $(EQDET_MODEL_C)
eqdet_model_asperity_ARGS := +asperity
eqdet_model_asperity_SEED := 11

# Target adaptation from a wrong seed at the largest step shift (10)
TESTS += eq_target_large
eq_target_large_F    := dv/eq/eq.f
eq_target_large_TOP  := tb_kkp_eq_large
eq_target_large_DUT  := kkp_eq
eq_target_large_C    := dv/eq/eq_ref.c
eq_target_large_ARGS := +cycles=150000 +target
eq_target_large_SEED := 3
