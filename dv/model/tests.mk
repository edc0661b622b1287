# =============================================================================
# tests.mk : reference model self-tests
# =============================================================================

MODEL_DIR    := dv/model
MODEL_SRC    := $(MODEL_DIR)/kkp_mdl_wr.c $(MODEL_DIR)/kkp_mdl_code.c \
                $(MODEL_DIR)/kkp_mdl_chan.c $(MODEL_DIR)/kkp_mdl_read.c \
                $(MODEL_DIR)/kkp_mdl_ldpc.c $(MODEL_DIR)/kkp_mdl_servo.c \
                $(MODEL_DIR)/kkp_mdl_medium.c $(MODEL_DIR)/kkp_mdl_iter.c \
                $(MODEL_DIR)/kkp_model.c
MODEL_HDR    := $(wildcard $(MODEL_DIR)/*.h)
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -I$(MODEL_DIR)
MODEL_TESTS  := model_crc_scr model_ldpc_enc model_frame model_loopback model_cmd model_avg \
                model_readchain model_ldpc_dec model_customer model_timing \
                model_channel model_acq model_acq_image model_servo model_iter model_rro
# The sweep of reads after a gate cut in the preamble runs as eight tests, one
# build and one cut (or the one-command run) each, so that each part stays well
# inside the time limit on a loaded machine
MODEL_CUT_PARTS := large_8 large_64 large_127 large_run small_8 small_64 small_127 small_run
MODEL_TESTS  += $(addprefix model_cut_pre_,$(MODEL_CUT_PARTS))
$(foreach p,$(MODEL_CUT_PARTS),$(eval model_cut_pre_$(p)_BIN := model_cut_pre) \
  $(eval model_cut_pre_$(p)_ARGS := $(subst _, ,$(p))))
MODEL_BIN    := $(abspath $(BUILD))/model
MODEL_RUN    := $(abspath $(BUILD))/test

TESTS += $(MODEL_TESTS)

# The preamble's image leaks into each window's bin near the odd multiples of
# 1/32 of the ratio, which moves the position load by 1.4% to 3.4% of a baud on
# a clean preamble against the case's limit of 1%
XFAIL += model_acq_image

# The servo unit testbench's reference decodes the same samples on its own,
# and its generator's wedges go through the model
model_rro_EXTRA := dv/servo/servo_ref.c dv/servo/servo_gen.c
$(MODEL_BIN)/model_rro: $(model_rro_EXTRA)

# -----------------------------------------------------------------------------
# Build and run one self-test program
# -----------------------------------------------------------------------------
$(MODEL_BIN)/%: $(MODEL_DIR)/%.c $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_BIN)
	gcc $(MODEL_CFLAGS) -o $@ $< $($*_EXTRA) $(MODEL_SRC) -lm

define MODEL_TEST_RULE
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(MODEL_RUN)/$(1)
	@rm -f $(MODEL_RUN)/$(1)/result
	@mkdir -p $(MODEL_BIN)
	@flock $(MODEL_BIN)/.$(or $($(1)_BIN),$(1)).lock $(MAKE) --no-print-directory $(MODEL_BIN)/$(or $($(1)_BIN),$(1)) \
	    > $(MODEL_RUN)/$(1)/build.log 2>&1; \
	  if [ $$$$? -ne 0 ]; then cat $(MODEL_RUN)/$(1)/build.log; echo FAIL > $(MODEL_RUN)/$(1)/result; \
	  else cd $(MODEL_RUN)/$(1) && \
	    timeout 120 $(MODEL_BIN)/$(or $($(1)_BIN),$(1)) $(CURDIR) $($(1)_ARGS) > sim.log 2>&1; \
	    rc=$$$$?; \
	    if [ $$$$rc -eq 0 ] && tail -n 1 sim.log | grep -q '^TEST PASSED'; then echo PASS > result; \
	    elif [ $$$$rc -eq 124 ]; then echo TIMEOUT > result; \
	    else echo FAIL > result; fi; \
	  fi; \
	  echo "$(1): $$$$(cat $(MODEL_RUN)/$(1)/result)"
endef

$(foreach test,$(MODEL_TESTS),$(eval $(call MODEL_TEST_RULE,$(test))))

# -----------------------------------------------------------------------------
# Sector failure rate of averaged retries (outside CI)
# -----------------------------------------------------------------------------
# Each sector is read up to eight times, every read kept and combined with the
# store, until one converges. A sector fails at k reads when none of its first
# k reads converged.
AVG_SFR_SNRS   ?= 18.0 19.0
AVG_SFR_TRIALS ?= 1000
AVG_SFR_JOBS   ?= 4
AVG_SFR_SEED   ?= 9001

.PHONY: avg-sfr
avg-sfr: $(MODEL_BIN)/model_avg_sfr
	@mkdir -p $(MODEL_RUN)/avg_sfr
	$(MODEL_BIN)/model_avg_sfr $(addprefix snr=,$(AVG_SFR_SNRS)) trials=$(AVG_SFR_TRIALS) \
	  jobs=$(AVG_SFR_JOBS) seed=$(AVG_SFR_SEED) > $(MODEL_RUN)/avg_sfr/table.txt
	@cat $(MODEL_RUN)/avg_sfr/table.txt
