# =============================================================================
# order_tests.mk : store order unit tests
# =============================================================================

# Keep, avg and plain sectors, write events and clears against the reference
TESTS += order_mix_s4
order_mix_s4_F    := dv/sbuf/order_s4.f
order_mix_s4_TOP  := tb_kkp_sbuf_order
order_mix_s4_DUT  := kkp_sbuf_order
order_mix_s4_ARGS := +seed=41 +cycles=200000
order_mix_s4_SEED := 41

TESTS += order_mix_s2
order_mix_s2_F    := dv/sbuf/order_s2.f
order_mix_s2_TOP  := tb_kkp_sbuf_order
order_mix_s2_DUT  := kkp_sbuf_order
order_mix_s2_ARGS := +seed=42 +cycles=200000
order_mix_s2_SEED := 42

# The same with clk resets in mid-traffic
TESTS += order_reset_s4
order_reset_s4_F    := dv/sbuf/order_s4.f
order_reset_s4_TOP  := tb_kkp_sbuf_order
order_reset_s4_DUT  := kkp_sbuf_order
order_reset_s4_ARGS := +seed=43 +cycles=200000 +resets=3
order_reset_s4_SEED := 43
