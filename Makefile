# =============================================================================
# Makefile : lint, test, elab, mutants, coverage and formal targets
# =============================================================================

BUILD   ?= build
SEED    ?= 1
BUILDS  := large small

TESTS   :=
XFAIL   :=

include tools/flow.mk
include tools/synth.mk
include tools/signoff.mk
include $(sort $(wildcard dv/*/tests.mk))
include dv/formal/formal.mk
-include dv/known_issues.mk
include dv/cov/coverage.mk
include dv/float/loss.mk

# -----------------------------------------------------------------------------
# Top-level targets
# -----------------------------------------------------------------------------
.PHONY: all ci lint test test-long elab mutants clean list-tests
all: lint test elab

ci: lint test elab mutants coverage formal

lint: $(addprefix lint-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

# Tests named *_long are regressions outside CI
CI_TESTS   = $(filter-out %_long,$(TESTS))
LONG_TESTS = $(filter %_long,$(TESTS))

test: $(addprefix test-,$(CI_TESTS))
	@python3 dv/scripts/summary.py $(BUILD) $(CI_TESTS) --xfail "$(XFAIL)"

test-long: $(addprefix test-,$(LONG_TESTS))
	@python3 dv/scripts/summary.py $(BUILD) $(LONG_TESTS) --xfail "$(XFAIL)"

mutants: test
	@python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --build $(BUILD)

list-tests:
	@echo $(TESTS)

clean:
	rm -rf $(BUILD)
