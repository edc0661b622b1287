# =============================================================================
# Makefile : lint, test, elab and model targets
# =============================================================================

BUILD   ?= build
SEED    ?= 1
BUILDS  := large small

include tools/flow.mk
include $(sort $(wildcard dv/*/tests.mk))

# -----------------------------------------------------------------------------
# Top-level targets
# -----------------------------------------------------------------------------
.PHONY: all lint test elab model mutants clean
all: lint test elab

lint: $(addprefix lint-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

test: $(addprefix test-,$(TESTS))
	@$(MAKE) --no-print-directory test-summary

test-summary:
	@python3 dv/scripts/summary.py $(BUILD) $(TESTS) --xfail "$(XFAIL)"

clean:
	rm -rf $(BUILD)
