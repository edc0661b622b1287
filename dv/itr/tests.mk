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
# A reset with fragments in the load queue and an estimate in computation
$(eval $(call itr_test,itr_reset_queue_large,large,reset_queue))
$(eval $(call itr_test,itr_reset_queue_small,small,reset_queue))
$(eval $(call itr_test,itr_ta_offset,large,ta_offset))
# Reader 0 flagged over the whole preamble, reader 1 clean
$(eval $(call itr_test,itr_ta_reader0,large,ta_reader0))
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
# Ratio 0.5 at -0.5%, the loop's path through blocks of a single baud, and the
# sparsest blocks at +0.5% and in the large build
$(eval $(call itr_eq_test,itr_eq_latency_single_small,small,latency_single))
$(eval $(call itr_eq_test,itr_eq_latency_single_pos_small,small,latency_single +offset=0.005))
$(eval $(call itr_eq_test,itr_eq_latency_single_large,large,latency_single))
$(eval $(call itr_eq_test,itr_eq_latency_single_pos_large,large,latency_single +offset=0.005))
# The same blocks, counted from the stepped sample's cycle on fe_smp to the
# first difference of the two NCO positions, every lane of 13 or 7 blocks
$(eval $(call itr_eq_test,itr_eq_latency_diff_neg_small,small,latency_diff +offset=-0.005))
$(eval $(call itr_eq_test,itr_eq_latency_diff_pos_small,small,latency_diff +offset=0.005))
$(eval $(call itr_eq_test,itr_eq_latency_diff_neg_large,large,latency_diff +offset=-0.005))
$(eval $(call itr_eq_test,itr_eq_latency_diff_pos_large,large,latency_diff +offset=0.005))
# The same count with bits from 8 bauds before to 3 after the first changed
# baud set equal, that baud last in a full block ahead of a sparsest one
$(eval $(call itr_eq_test,itr_eq_latency_run_small,small,latency_run +offset=-0.005))
$(eval $(call itr_eq_test,itr_eq_latency_run_large,large,latency_run +offset=-0.005))
$(eval $(call itr_eq_test,itr_eq_acq_pos,large,acq_pos))
$(eval $(call itr_eq_test,itr_eq_acq_neg,large,acq_neg))
$(eval $(call itr_eq_test,itr_eq_acq_pos_small,small,acq_pos))
$(eval $(call itr_eq_test,itr_eq_acq_neg_small,small,acq_neg))
$(eval $(call itr_eq_test,itr_eq_slip,large,slip))
$(eval $(call itr_eq_test,itr_eq_ta,large,ta))
$(eval $(call itr_eq_test,itr_eq_ta_small,small,ta))
$(eval $(call itr_eq_test,itr_eq_ta_reader0,large,ta_reader0))
$(eval $(call itr_eq_test,itr_eq_acq_zero,large,acq_zero))
$(eval $(call itr_eq_test,itr_eq_acq_zero_small,small,acq_zero))
# Asperity over the first 64 preamble bits, gate leads of 16 to 64 bits
$(eval $(call itr_eq_test,itr_eq_ta_leads,large,ta_leads))
$(eval $(call itr_eq_test,itr_eq_ta_leads_small,small,ta_leads))
# 32 fragments of one command, every one after the first warm
$(eval $(call itr_eq_test,itr_eq_warm,large,warm))
$(eval $(call itr_eq_test,itr_eq_warm_small,small,warm))

# The nominal perpendicular medium at 24 dB with the nominal target, every
# ratio and offset, cold and warm, a flagged reader and asperity leads
$(eval $(call itr_eq_test,itr_perp_acq_pos,large,acq_pos +perp))
$(eval $(call itr_eq_test,itr_perp_acq_neg,large,acq_neg +perp))
$(eval $(call itr_eq_test,itr_perp_acq_zero,large,acq_zero +perp))
$(eval $(call itr_eq_test,itr_perp_acq_pos_small,small,acq_pos +perp))
$(eval $(call itr_eq_test,itr_perp_acq_neg_small,small,acq_neg +perp))
$(eval $(call itr_eq_test,itr_perp_acq_zero_small,small,acq_zero +perp))
$(eval $(call itr_eq_test,itr_perp_warm,large,warm +perp +warm_all))
$(eval $(call itr_eq_test,itr_perp_warm_small,small,warm +perp +warm_all))
$(eval $(call itr_eq_test,itr_perp_ta,large,ta +perp))
$(eval $(call itr_eq_test,itr_perp_ta_small,small,ta +perp))
$(eval $(call itr_eq_test,itr_perp_ta_reader0,large,ta_reader0 +perp))
$(eval $(call itr_eq_test,itr_perp_ta_leads,large,ta_leads +perp))
$(eval $(call itr_eq_test,itr_perp_ta_leads_small,small,ta_leads +perp))

# Cases of the review findings TR-14 to TR-17 and TR-21
$(eval $(call itr_test,itr_find_tr14,large,find_tr14))
$(eval $(call itr_test,itr_find_tr15,large,find_tr15))
$(eval $(call itr_test,itr_find_tr16,large,find_tr16))
$(eval $(call itr_test,itr_find_tr17,large,find_tr17))
$(eval $(call itr_test,itr_find_tr21,large,find_tr21))
$(eval $(call itr_test,itr_find_tr21_small,small,find_tr21))

# Streams against the bit-true model
define itr_model
TESTS += $(1)
$(1)_F    := dv/itr/itr_$(2).f
$(1)_TOP  := tb_itr_$(2)
$(1)_DUT  := kkp_itr
$(1)_C    := $(ITR_SRC) dv/itr/itr_mdl.c dv/model/kkp_mdl_read.c
$(1)_ARGS := +mode=$(3)
$(1)_SEED := 1
endef

$(eval $(call itr_model,itr_model_large,large,model))
$(eval $(call itr_model,itr_model_small,small,model))
# Asperity over windows 4 to 6, gain and DC from the reference window
$(eval $(call itr_model,itr_model_ta_large,large,model_ta))
$(eval $(call itr_model,itr_model_ta_small,small,model_ta))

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

# A read gate cut at preamble bits 8 to 127, the next fragment's gate 4 to 160
# cycles after the fall at the same step, 32 to 160 at another step
$(eval $(call itr_test,itr_cut_same_large,large,cut_same))
$(eval $(call itr_test,itr_cut_same_small,small,cut_same))
$(eval $(call itr_test,itr_cut_other_large,large,cut_other))
$(eval $(call itr_test,itr_cut_other_small,small,cut_other))
# A long fragment, a cut one and a third of one command: the cut fragment
# starts warm, the third cold
$(eval $(call itr_test,itr_cut_warm_large,large,cut_warm))
$(eval $(call itr_test,itr_cut_warm_small,small,cut_warm))
# Forty fragments of one cycle, five cycles apart, then a fragment at the
# same step
$(eval $(call itr_test,itr_cut_run_large,large,cut_run))
$(eval $(call itr_test,itr_cut_run_small,small,cut_run))
$(eval $(call itr_model,itr_cut_run_model_large,large,cut_run +cut_model))
$(eval $(call itr_model,itr_cut_run_model_small,small,cut_run +cut_model))
# The same cases with open loops, every front-end and baud stream against the
# bit-true model
$(eval $(call itr_model,itr_cut_same_model_large,large,cut_same +cut_model))
$(eval $(call itr_model,itr_cut_same_model_small,small,cut_same +cut_model))
$(eval $(call itr_model,itr_cut_other_model_large,large,cut_other +cut_model))
$(eval $(call itr_model,itr_cut_other_model_small,small,cut_other +cut_model))
# Two estimated fragments at the least finish spacing at ratio 0.99, guards of
# 0 and 31 samples, the first flagged past window 10 and the next over its
# guaranteed windows
$(eval $(call itr_test,itr_flags_late_large,large,flags_late))
$(eval $(call itr_test,itr_flags_late_small,small,flags_late))
# One-cycle fragments and a gate cut at preamble bit 8 at skews of 255/64 and
# -4 bauds, then a fragment at the same step: every fragment starts its bauds
$(eval $(call itr_test,itr_cut_skew_large,large,cut_skew))
$(eval $(call itr_test,itr_cut_skew_small,small,cut_skew))
$(eval $(call itr_model,itr_cut_skew_model_large,large,cut_skew +cut_model))
$(eval $(call itr_model,itr_cut_skew_model_small,small,cut_skew +cut_model))

# Known issues, all at the test plan's nominal channel (24 dB, 2% jitter):
# - small build at ratio 0.99: 0.0673 at +0.5%, 0.0591 at -0.5% and 0.0854 at
#   0 (0.0542 and 0.0496 with the equalizer in the loop), and 0.0588 at ratio
#   0.5 and -0.5%; the frequency load leaves up to about twice its bound, and
#   the loop does not pull the rest in within the measured 512 bits at the
#   test's gains (removing the preamble's third harmonic from the source leaves
#   the miss where it was);
# - reader 1 flagged over the preamble: 0.0410 (0.0412 with the equalizer);
# - reader 0 flagged over the whole preamble with reader 1 leading: 0.0452 at
#   +0.5% (0.0423 with the equalizer); every load is made, and -0.5% passes.
XFAIL += itr_acq_pos_small itr_acq_neg_small itr_acq_zero_small
XFAIL += itr_eq_acq_pos_small itr_eq_acq_neg_small
XFAIL += itr_ta itr_eq_ta
XFAIL += itr_ta_reader0 itr_eq_ta_reader0

# Finding TR-15: both readers flagged over windows 4 to 6 now give the pair
# load from reader 1's windows 9 and 10, but a pair 16 bits apart leaves about
# 31% of the offset, and the rms is 0.126 at +0.5% and 0.0419 at -0.5%.
XFAIL += itr_find_tr15

# Finding FR-1: with the bits around the stepped sample's first baud decided
# equal, the small build's phase first moves up to 16 cycles after the sample.
XFAIL += itr_eq_latency_run_small

# The nominal perpendicular medium at 24 dB and the testbench's own gains, rms
# of a bit against the specification's 4% (ratios 0.9375, 0.5 and 0.99 in that
# order):
# - itr_perp_acq_pos: 0.0441, 0.0145, 0.1006; itr_perp_acq_neg: 0.0590,
#   0.0569, 0.0619; itr_perp_acq_zero: 0.0366, 0.0591, 0.1958;
# - itr_perp_acq_pos_small: 0.0434, 0.0334, 0.0111; itr_perp_acq_neg_small:
#   0.0425, 0.0288, 0.0841; itr_perp_acq_zero_small: 0.0390, 0.0805, 0.0327;
# - itr_perp_warm, every warm fragment of 32-fragment reads: 0.0327 to 0.0411,
#   no slip; itr_perp_warm_small: 0.0362 to 0.0852, one slip at ratio 0.5 and
#   -0.5%;
# - itr_perp_ta, itr_perp_ta_small, itr_perp_ta_reader0, itr_perp_ta_leads and
#   itr_perp_ta_leads_small, with the test plan's 6 Vpk asperity: in most
#   cases no frequency is loaded from the windows left after the asperity (or a
#   wrong one), and the loop does not pull in (0.064 to 0.365 rms);
# - itr_perp_ta_leads: 0.0789 at a lead of 64 bits and +0.5%, else 0.279 to
#   0.313; itr_perp_ta_leads_small: 0.138 at 32 bits and -0.5%, else 0.275 to
#   0.336. The clean preamble after the asperity and its guard holds one whole
#   window, and the next runs into the data, so there is rarely a pair for the
#   frequency, and a pair at the bound of 45 bits would still leave about half
#   the offset to the loop.
# With +kp_acq=4 +ki_acq=10 +kp_trk=6 +ki_trk=13 +acq_len=15 added, the timing
# gains and schedule of the LOOP_GAIN reset value, the cold cases give 0.0145 to
# 0.1355 and the warm ones 0.0301 to 0.0498 with no slip.
XFAIL += itr_perp_acq_pos itr_perp_acq_neg itr_perp_acq_zero
XFAIL += itr_perp_acq_pos_small itr_perp_acq_neg_small itr_perp_acq_zero_small
XFAIL += itr_perp_warm itr_perp_warm_small
XFAIL += itr_perp_ta itr_perp_ta_small itr_perp_ta_reader0
XFAIL += itr_perp_ta_leads itr_perp_ta_leads_small

# -----------------------------------------------------------------------------
# Slips of the bit-true model over many sectors
# -----------------------------------------------------------------------------
SLIP_BIN           := $(abspath $(BUILD))/slip/model_slip
SLIP_SECTORS       ?= 128
SLIP_COLD          ?= 128
SLIP_SWEEP         ?= 22:768 21:768 20:128 18:64 16:64 14:64
SLIP_SWEEP_SECTORS ?= 256
SLIP_JOBS          ?= 3
SLIP_LOOP_GAIN     ?= 0xF0069944
SLIP_ARGS          ?=

$(SLIP_BIN): dv/model/model_slip.c $(FLOAT_MODEL_SRC) $(FLOAT_MODEL_HDR)
	@mkdir -p $(dir $@)
	gcc -std=c99 -O2 -Wall -Wextra -Idv/model -o $@ $< $(FLOAT_MODEL_SRC) -lm

# Every ratio and offset of both builds at the nominal SNR (9 cases of 128
# sectors in reads of 32, 1,152 a build, and as many single-sector reads),
# then the sweep, each point given as SNR:SECTORS
.PHONY: slip
slip: $(SLIP_BIN)
	python3 dv/itr/slip.py --binary $(SLIP_BIN) --sectors $(SLIP_SECTORS) \
	  --cold-sectors $(SLIP_COLD) --sweep $(SLIP_SWEEP) \
	  --sweep-sectors $(SLIP_SWEEP_SECTORS) --jobs $(SLIP_JOBS) \
	  --loop-gain $(SLIP_LOOP_GAIN) $(SLIP_ARGS)

# Bounds, load errors and the loop model's terms of the cold start
.PHONY: itr-budget
itr-budget: $(SLIP_BIN)
	python3 dv/itr/itr_budget.py --binary $(SLIP_BIN) --sectors $(SLIP_COLD) \
	  --loop-gain $(SLIP_LOOP_GAIN) --jobs $(SLIP_JOBS)

# 64 sectors of each build at ratios 0.9375 and 0.99 with +0.5%, after a
# self-check in which one sector is mapped one bit late, in CI
TESTS += itr_slip_model

.PHONY: test-itr_slip_model
test-itr_slip_model:
	@mkdir -p $(BUILD)/test/itr_slip_model
	@rm -f $(BUILD)/test/itr_slip_model/result
	@$(MAKE) --no-print-directory $(SLIP_BIN) > $(BUILD)/test/itr_slip_model/build.log 2>&1; \
	  if [ $$? -ne 0 ]; then cat $(BUILD)/test/itr_slip_model/build.log; \
	    echo FAIL > $(BUILD)/test/itr_slip_model/result; \
	  else \
	    timeout 300 python3 dv/itr/slip.py --binary $(SLIP_BIN) --sectors 64 --cases ci \
	      --jobs 2 > $(BUILD)/test/itr_slip_model/sim.log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && tail -n 1 $(BUILD)/test/itr_slip_model/sim.log | grep -q '^PASS'; \
	    then echo PASS > $(BUILD)/test/itr_slip_model/result; \
	    elif [ $$rc -eq 124 ]; then echo TIMEOUT > $(BUILD)/test/itr_slip_model/result; \
	    else echo FAIL > $(BUILD)/test/itr_slip_model/result; fi; \
	  fi; \
	  echo "itr_slip_model: $$(cat $(BUILD)/test/itr_slip_model/result)"
