# =============================================================================
# tests.mk : floating-point model self-tests
# =============================================================================

FLOAT_DIR     := dv/float
FLOAT_BIN     := $(abspath $(BUILD))/float
FLOAT_DRIVER  := $(FLOAT_BIN)/loss_driver
FLOAT_LIB     := $(FLOAT_BIN)/libkkp_model.so
FLOAT_CFLAGS  := -std=c99 -O2 -Wall -Wextra -Idv/model

# This fragment is read before the model's own, so it names the model sources
FLOAT_MODEL_SRC := $(filter-out dv/model/model_%.c,$(wildcard dv/model/*.c))
FLOAT_MODEL_HDR := $(wildcard dv/model/*.h)

TESTS += float_selftest float_hard

# -----------------------------------------------------------------------------
# Bit-true driver and model library
# -----------------------------------------------------------------------------
# Both self-tests build the driver from their own make, so each build writes a
# file of its own and renames it into place, and a test never runs a half
# written driver.
$(FLOAT_DRIVER): $(FLOAT_DIR)/loss_driver.c $(FLOAT_MODEL_SRC) $(FLOAT_MODEL_HDR)
	@mkdir -p $(FLOAT_BIN)
	gcc $(FLOAT_CFLAGS) -o $@.$$$$ $< $(FLOAT_MODEL_SRC) -lm && mv -f $@.$$$$ $@

$(FLOAT_LIB): $(FLOAT_MODEL_SRC) $(FLOAT_MODEL_HDR)
	@mkdir -p $(FLOAT_BIN)
	gcc $(FLOAT_CFLAGS) -fPIC -shared -o $@ $(FLOAT_MODEL_SRC) -lm

# -----------------------------------------------------------------------------
# Self-tests
# -----------------------------------------------------------------------------
# float_selftest checks the model's stages and four clean sectors. float_hard
# checks sectors that the bit-true model recovers only in later global
# iterations.
define float_test
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(abspath $(BUILD))/test/$(1)
	@rm -f $(abspath $(BUILD))/test/$(1)/result
	@run=$(abspath $(BUILD))/test/$(1); \
	  $$(MAKE) --no-print-directory $$(FLOAT_DRIVER) > $$$$run/build.log 2>&1; \
	  if [ $$$$? -ne 0 ]; then cat $$$$run/build.log; \
	    echo FAIL > $$$$run/result; \
	  else \
	    timeout 300 python3 $$(FLOAT_DIR)/$(1).py --driver $$(FLOAT_DRIVER) \
	      --work $$$$run > $$$$run/sim.log 2>&1; \
	    rc=$$$$?; \
	    if [ $$$$rc -eq 0 ] && tail -n 1 $$$$run/sim.log | grep -q '^TEST PASSED'; \
	    then echo PASS > $$$$run/result; \
	    elif [ $$$$rc -eq 124 ]; then echo TIMEOUT > $$$$run/result; \
	    else echo FAIL > $$$$run/result; fi; \
	  fi; \
	  echo "$(1): $$$$(cat $$$$run/result)"
endef

$(foreach test,float_selftest float_hard,$(eval $(call float_test,$(test))))
