# =============================================================================
# store_tests.mk : averaging store, staging and combine unit tests
# =============================================================================

# The three modules have no LANES or SLOTS parameter, so one build serves both.

# Directed: one to nine reads, LBA change, empty staging, empties, clears and
# resets, loads at every shift with extreme values
TESTS += store_directed
store_directed_F    := dv/sbuf/store.f
store_directed_TOP  := tb_kkp_sbuf_store
store_directed_DUT  := kkp_sbuf_store
store_directed_ARGS := +mode=directed +seed=41
store_directed_SEED := 41

# Random steps, loads, empties, clears and holds
TESTS += store_rand
store_rand_F    := dv/sbuf/store.f
store_rand_TOP  := tb_kkp_sbuf_store
store_rand_DUT  := kkp_sbuf_store
store_rand_ARGS := +mode=random +ops=300 +seed=42
store_rand_SEED := 42

TESTS += store_rand_s43
store_rand_s43_F    := dv/sbuf/store.f
store_rand_s43_TOP  := tb_kkp_sbuf_store
store_rand_s43_DUT  := kkp_sbuf_store
store_rand_s43_ARGS := +mode=random +ops=300 +seed=43
store_rand_s43_SEED := 43

# Random traffic with resets in mid-step and mid-load, and an access in the
# first cycle after each
TESTS += store_reset
store_reset_F    := dv/sbuf/store.f
store_reset_TOP  := tb_kkp_sbuf_store
store_reset_DUT  := kkp_sbuf_store
store_reset_ARGS := +mode=reset +ops=300 +seed=44
store_reset_SEED := 44
