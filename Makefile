# =============================================================================
# Makefile : lint, test, elab, mutants and model targets
# =============================================================================

BUILD   ?= build
SEED    ?= 1
BUILDS  := large small

TESTS   :=
XFAIL   :=

include tools/flow.mk
include $(sort $(wildcard dv/*/tests.mk))
-include dv/known_issues.mk

# -----------------------------------------------------------------------------
# Top-level targets
# -----------------------------------------------------------------------------
.PHONY: all ci lint test elab mutants clean test-summary list-tests
all: lint test elab

ci: lint test elab mutants

lint: $(addprefix lint-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

test: $(addprefix test-,$(TESTS))
	@python3 dv/scripts/summary.py $(BUILD) $(TESTS) --xfail "$(XFAIL)"

mutants: test
	@python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --build $(BUILD)

list-tests:
	@echo $(TESTS)

clean:
	rm -rf $(BUILD)
