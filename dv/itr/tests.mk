# =============================================================================
# tests.mk : timing-recovery and gearbox tests
# =============================================================================

ITR_SRC := dv/itr/itr_src.c

define itr_test
TESTS += $(1)
$(1)_F    := dv/itr/itr_$(2).f
$(1)_TOP  := tb_itr_$(2)
$(1)_DUT  := kkp_itr
$(1)_C    := $(ITR_SRC)
$(1)_ARGS := +mode=$(3)
$(1)_SEED := 1
endef

define itr_long
TESTS += $(1)
$(1)_F    := dv/itr/itr_$(2).f
$(1)_TOP  := tb_itr_$(2)
$(1)_DUT  := kkp_itr
$(1)_C    := $(ITR_SRC)
$(1)_ARGS := +mode=$(3)
$(1)_SEED := 1
$(1)_TIMEOUT := 3600
endef

$(eval $(call itr_test,itr_latency_large,large,latency))
$(eval $(call itr_test,itr_latency_small,small,latency))
$(eval $(call itr_test,itr_acq_pos,large,acq_pos))
$(eval $(call itr_test,itr_acq_neg,large,acq_neg))
$(eval $(call itr_test,itr_acq_pos_small,small,acq_pos))
$(eval $(call itr_test,itr_acq_neg_small,small,acq_neg))
$(eval $(call itr_test,itr_acq_zero,large,acq_zero))
$(eval $(call itr_test,itr_acq_zero_small,small,acq_zero))
$(eval $(call itr_test,itr_slip,large,slip))
$(eval $(call itr_test,itr_slip_small,small,slip))
$(eval $(call itr_test,itr_ta,large,ta))
$(eval $(call itr_test,itr_reset,large,reset))
$(eval $(call itr_test,itr_reset_small,small,reset))
$(eval $(call itr_test,itr_ta_offset,large,ta_offset))
# A full 32-sector read at ratio 0.99, +0.5% and -0.5%
$(eval $(call itr_long,itr_slip_long,large,slip_long))
$(eval $(call itr_long,itr_slip_small_long,small,slip_long))

# The equalizer and loop detector in the loop instead of the stand-in
define itr_eq_test
TESTS += $(1)
$(1)_F    := dv/itr/itr_$(2)_eq.f
$(1)_TOP  := tb_itr_$(2)_eq
$(1)_DUT  := kkp_itr
$(1)_C    := $(ITR_SRC)
$(1)_ARGS := +mode=$(3)
$(1)_SEED := 1
endef

$(eval $(call itr_eq_test,itr_eq_latency_large,large,latency))
$(eval $(call itr_eq_test,itr_eq_latency_small,small,latency))
$(eval $(call itr_eq_test,itr_eq_acq_pos,large,acq_pos))
$(eval $(call itr_eq_test,itr_eq_acq_neg,large,acq_neg))
$(eval $(call itr_eq_test,itr_eq_acq_pos_small,small,acq_pos))
$(eval $(call itr_eq_test,itr_eq_acq_neg_small,small,acq_neg))
$(eval $(call itr_eq_test,itr_eq_slip,large,slip))
$(eval $(call itr_eq_test,itr_eq_ta,large,ta))

# Streams against the bit-true model
define itr_model
TESTS += $(1)
$(1)_F    := dv/itr/itr_$(2).f
$(1)_TOP  := tb_itr_$(2)
$(1)_DUT  := kkp_itr
$(1)_C    := $(ITR_SRC) dv/itr/itr_mdl.c dv/model/kkp_mdl_read.c
$(1)_ARGS := +mode=model
$(1)_SEED := 1
endef

$(eval $(call itr_model,itr_model_large,large))
$(eval $(call itr_model,itr_model_small,small))

# Zone step changed at a gate fall with the fragment's tail in the delay line
define itr_zone
TESTS += $(1)
$(1)_F    := dv/itr/itr_$(2).f
$(1)_TOP  := tb_itr_$(2)
$(1)_DUT  := kkp_itr
$(1)_C    := $(ITR_SRC) dv/itr/itr_mdl.c dv/model/kkp_mdl_read.c
$(1)_ARGS := +mode=zone_switch
$(1)_SEED := 1
endef

$(eval $(call itr_zone,itr_zone_switch_large,large))
$(eval $(call itr_zone,itr_zone_switch_small,small))

# Known issues, all at the test plan's nominal channel (24 dB, 2% jitter):
# - small build, ratio 0.99 (and 0.5 at -0.5%): the preamble's third harmonic
#   biases the frequency load and the loop does not pull it in within the
#   measured 512 bits;
# - large build with the equalizer in the loop, ratio 0.9375 at +0.5%: 0.0401;
# - reader 1 flagged over the preamble: a window partly outside the preamble
#   joins the run and the phase load is off (0.042 against 0.04);
# - zone switch, small build: the loop is open in this test, and a frequency
#   load from a run with a partial last window drifts into one slip.
XFAIL += itr_acq_pos_small itr_acq_neg_small itr_acq_zero_small
XFAIL += itr_eq_acq_pos itr_eq_acq_pos_small itr_eq_acq_neg_small
XFAIL += itr_ta itr_eq_ta
XFAIL += itr_zone_switch_small
