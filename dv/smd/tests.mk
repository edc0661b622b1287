# =============================================================================
# tests.mk : sync-mark detector unit tests
# =============================================================================

TESTS += smd_large
smd_large_F    := dv/smd/smd.f
smd_large_TOP  := tb_kkp_smd_large
smd_large_DUT  := kkp_smd
smd_large_C    := dv/smd/smd_ref.c
smd_large_ARGS := +cycles=40000
smd_large_SEED := 5

TESTS += smd_small
smd_small_F    := dv/smd/smd.f
smd_small_TOP  := tb_kkp_smd_small
smd_small_DUT  := kkp_smd
smd_small_C    := dv/smd/smd_ref.c
smd_small_ARGS := +cycles=60000
smd_small_SEED := 6
