# =============================================================================
# tests.mk : loop detector unit tests
# =============================================================================

TESTS += ldet_large
ldet_large_F    := dv/ldet/ldet.f
ldet_large_TOP  := tb_kkp_ldet_large
ldet_large_DUT  := kkp_ldet
ldet_large_C    := dv/ldet/ldet_ref.c
ldet_large_ARGS := +cycles=20000
ldet_large_SEED := 3

TESTS += ldet_small
ldet_small_F    := dv/ldet/ldet.f
ldet_small_TOP  := tb_kkp_ldet_small
ldet_small_DUT  := kkp_ldet
ldet_small_C    := dv/ldet/ldet_ref.c
ldet_small_ARGS := +cycles=20000
ldet_small_SEED := 4
