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
endef

$(eval $(call itr_test,itr_latency_large,large,latency))
$(eval $(call itr_test,itr_latency_small,small,latency))
$(eval $(call itr_test,itr_acq_pos,large,acq_pos))
$(eval $(call itr_test,itr_acq_neg,large,acq_neg))
$(eval $(call itr_test,itr_acq_pos_small,small,acq_pos))
$(eval $(call itr_test,itr_acq_neg_small,small,acq_neg))
$(eval $(call itr_test,itr_slip,large,slip))
$(eval $(call itr_test,itr_slip_small,small,slip))
$(eval $(call itr_test,itr_ta,large,ta))
$(eval $(call itr_test,itr_reset,large,reset))
$(eval $(call itr_test,itr_reset_small,small,reset))
$(eval $(call itr_test,itr_ta_offset,large,ta_offset))
$(eval $(call itr_long,itr_slip_long,large,slip_long))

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

# Known issues: acquisition misses the rms target in some cases at nominal SNR,
# an asperity over the first half of the preamble leaves the nominal step, which
# the loop cannot pull in at 0.5%, and the bit-true model does not yet follow
# the current chapter.
XFAIL += itr_acq_pos_small itr_acq_neg_small itr_ta_offset
XFAIL += itr_model_large itr_model_small
