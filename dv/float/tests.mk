# =============================================================================
# tests.mk : floating-point model self-test
# =============================================================================

FLOAT_DIR     := dv/float
FLOAT_BIN     := $(abspath $(BUILD))/float
FLOAT_DRIVER  := $(FLOAT_BIN)/loss_driver
FLOAT_LIB     := $(FLOAT_BIN)/libkkp_model.so
FLOAT_CFLAGS  := -std=c99 -O2 -Wall -Wextra -Idv/model

# This fragment is read before the model's own, so it names the model sources
FLOAT_MODEL_SRC := $(filter-out dv/model/model_%.c,$(wildcard dv/model/*.c))
FLOAT_MODEL_HDR := $(wildcard dv/model/*.h)

FLOAT_RUN     := $(abspath $(BUILD))/test/float_selftest

TESTS += float_selftest

# -----------------------------------------------------------------------------
# Bit-true driver and model library
# -----------------------------------------------------------------------------
$(FLOAT_DRIVER): $(FLOAT_DIR)/loss_driver.c $(FLOAT_MODEL_SRC) $(FLOAT_MODEL_HDR)
	@mkdir -p $(FLOAT_BIN)
	gcc $(FLOAT_CFLAGS) -o $@ $< $(FLOAT_MODEL_SRC) -lm

$(FLOAT_LIB): $(FLOAT_MODEL_SRC) $(FLOAT_MODEL_HDR)
	@mkdir -p $(FLOAT_BIN)
	gcc $(FLOAT_CFLAGS) -fPIC -shared -o $@ $(FLOAT_MODEL_SRC) -lm

# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
.PHONY: test-float_selftest
test-float_selftest:
	@mkdir -p $(FLOAT_RUN)
	@rm -f $(FLOAT_RUN)/result
	@$(MAKE) --no-print-directory $(FLOAT_DRIVER) > $(FLOAT_RUN)/build.log 2>&1; \
	  if [ $$? -ne 0 ]; then cat $(FLOAT_RUN)/build.log; \
	    echo FAIL > $(FLOAT_RUN)/result; \
	  else \
	    timeout 120 python3 $(FLOAT_DIR)/float_selftest.py --driver $(FLOAT_DRIVER) \
	      --work $(FLOAT_RUN) > $(FLOAT_RUN)/sim.log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && tail -n 1 $(FLOAT_RUN)/sim.log | grep -q '^TEST PASSED'; \
	    then echo PASS > $(FLOAT_RUN)/result; \
	    elif [ $$rc -eq 124 ]; then echo TIMEOUT > $(FLOAT_RUN)/result; \
	    else echo FAIL > $(FLOAT_RUN)/result; fi; \
	  fi; \
	  echo "float_selftest: $$(cat $(FLOAT_RUN)/result)"
