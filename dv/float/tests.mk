# =============================================================================
# tests.mk : floating-point model self-test
# =============================================================================

FLOAT_DIR     := dv/float
FLOAT_BIN     := $(abspath $(BUILD))/float
FLOAT_DRIVER  := $(FLOAT_BIN)/loss_driver
FLOAT_LIB     := $(FLOAT_BIN)/libkkp_model.so
FLOAT_CFLAGS  := -std=c99 -O2 -Wall -Wextra -I$(MODEL_DIR)

TESTS += float_selftest

# -----------------------------------------------------------------------------
# Bit-true driver and model library
# -----------------------------------------------------------------------------
$(FLOAT_DRIVER): $(FLOAT_DIR)/loss_driver.c $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(FLOAT_BIN)
	gcc $(FLOAT_CFLAGS) -o $@ $< $(MODEL_SRC) -lm

$(FLOAT_LIB): $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(FLOAT_BIN)
	gcc $(FLOAT_CFLAGS) -fPIC -shared -o $@ $(MODEL_SRC) -lm

# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
.PHONY: test-float_selftest
test-float_selftest:
	@mkdir -p $(MODEL_RUN)/float_selftest
	@rm -f $(MODEL_RUN)/float_selftest/result
	@$(MAKE) --no-print-directory $(FLOAT_DRIVER) > $(MODEL_RUN)/float_selftest/build.log 2>&1; \
	  if [ $$? -ne 0 ]; then cat $(MODEL_RUN)/float_selftest/build.log; \
	    echo FAIL > $(MODEL_RUN)/float_selftest/result; \
	  else \
	    timeout 120 python3 $(FLOAT_DIR)/float_selftest.py --driver $(FLOAT_DRIVER) \
	      --work $(MODEL_RUN)/float_selftest > $(MODEL_RUN)/float_selftest/sim.log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && tail -n 1 $(MODEL_RUN)/float_selftest/sim.log | grep -q '^TEST PASSED'; \
	    then echo PASS > $(MODEL_RUN)/float_selftest/result; \
	    elif [ $$rc -eq 124 ]; then echo TIMEOUT > $(MODEL_RUN)/float_selftest/result; \
	    else echo FAIL > $(MODEL_RUN)/float_selftest/result; fi; \
	  fi; \
	  echo "float_selftest: $$(cat $(MODEL_RUN)/float_selftest/result)"
