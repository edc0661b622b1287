# =============================================================================
# tests.mk : write path unit tests
# =============================================================================

# Reference model sources without its own self-test programs
WR_MODEL_C := $(sort $(wildcard dv/model/kkp_*.c))

TESTS += wr_basic
wr_basic_F    := dv/wr/wr.f
wr_basic_TOP  := tb_kkp_wr
wr_basic_DUT  := kkp_wr
wr_basic_C    := $(WR_MODEL_C)
wr_basic_ARGS := +mode=basic +cycles=150000
wr_basic_SEED := 1

TESTS += wr_errors
wr_errors_F    := dv/wr/wr.f
wr_errors_TOP  := tb_kkp_wr
wr_errors_DUT  := kkp_wr
wr_errors_C    := $(WR_MODEL_C)
wr_errors_ARGS := +mode=errors +cycles=150000
wr_errors_SEED := 2

TESTS += wr_reset
wr_reset_F    := dv/wr/wr.f
wr_reset_TOP  := tb_kkp_wr
wr_reset_DUT  := kkp_wr
wr_reset_C    := $(WR_MODEL_C)
wr_reset_ARGS := +mode=reset +cycles=150000
wr_reset_SEED := 3

TESTS += wr_full_rate
wr_full_rate_F    := dv/wr/wr.f
wr_full_rate_TOP  := tb_kkp_wr
wr_full_rate_DUT  := kkp_wr
wr_full_rate_C    := $(WR_MODEL_C)
wr_full_rate_ARGS := +mode=basic +ready=100 +gap=0 +cycles=150000
wr_full_rate_SEED := 4

TESTS += wr_slow
wr_slow_F    := dv/wr/wr.f
wr_slow_TOP  := tb_kkp_wr
wr_slow_DUT  := kkp_wr
wr_slow_C    := $(WR_MODEL_C)
wr_slow_ARGS := +mode=basic +ready=35 +gap=75 +cycles=300000
wr_slow_SEED := 5

# First beats at the latest lead after the gate and one cycle later, with the
# descriptor offered in the first or the second gate cycle
TESTS += wr_lead
wr_lead_F    := dv/wr/wr.f
wr_lead_TOP  := tb_kkp_wr
wr_lead_DUT  := kkp_wr
wr_lead_C    := $(WR_MODEL_C)
wr_lead_ARGS := +mode=lead +ready=100 +gap=0 +cycles=150000
wr_lead_SEED := 6

# Regression outside CI: more sectors and both scenario sets on other seeds
TESTS += wr_basic_long
wr_basic_long_F    := dv/wr/wr.f
wr_basic_long_TOP  := tb_kkp_wr
wr_basic_long_DUT  := kkp_wr
wr_basic_long_C    := $(WR_MODEL_C)
wr_basic_long_ARGS := +mode=basic +reps=8 +cycles=1000000
wr_basic_long_SEED := 11

TESTS += wr_errors_long
wr_errors_long_F    := dv/wr/wr.f
wr_errors_long_TOP  := tb_kkp_wr
wr_errors_long_DUT  := kkp_wr
wr_errors_long_C    := $(WR_MODEL_C)
wr_errors_long_ARGS := +mode=errors +reps=8 +cycles=1000000
wr_errors_long_SEED := 12
