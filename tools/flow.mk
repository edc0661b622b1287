# =============================================================================
# flow.mk : simulator, lint and synthesis commands
# =============================================================================

SIM        ?= poppy
VERILATOR  ?= verilator
SLANG      ?= slang

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# A test T is registered with T_F (file list), T_TOP (testbench top),
# T_DUT (module started from a random state), T_C (C sources), T_ARGS
# (plusargs) and T_SEED. The run passes only if the simulator exits 0 and the
# log holds the testbench's closing line.
test-%:
	@mkdir -p $(BUILD)/test/$*
	@cd $(BUILD)/test/$* && rm -f result && \
	  timeout $(or $($*_TIMEOUT),900) $(SIM) sim -F $(CURDIR)/$($*_F) \
	    $(foreach c,$($*_C),$(CURDIR)/$(c)) \
	    --top $($*_TOP) --seed $(or $($*_SEED),$(SEED)) \
	    $(if $($*_DUT),--two-state=random:$(or $($*_SEED),$(SEED)) --two-state-module $($*_DUT)) \
	    +srcdir=$(CURDIR) $($*_ARGS) > sim.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' sim.log; then echo PASS > result; \
	  elif [ $$rc -eq 124 ]; then echo TIMEOUT > result; \
	  elif grep -qE '^poppy: error: the C sources|^[^ ]+:[0-9]+: error: ' sim.log; then echo BUILDERR > result; \
	  else echo FAIL > result; fi; \
	  echo "$*: $$(cat result)"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint-%:
	@mkdir -p $(BUILD)/lint/$*
	$(VERILATOR) --lint-only -Wall -Wno-fatal rtl/lint.vlt -F rtl/kkp_$*.f \
	  --top-module kkp_top > $(BUILD)/lint/$*/verilator.log 2>&1; \
	  rc=$$?; cat $(BUILD)/lint/$*/verilator.log; \
	  if grep -q '^%Warning\|^%Error' $(BUILD)/lint/$*/verilator.log || [ $$rc -ne 0 ]; then exit 1; fi
	$(SLANG) -F rtl/kkp_$*.f --top kkp_top $(SLANG_WAIVERS) \
	  > $(BUILD)/lint/$*/slang.log 2>&1 || (cat $(BUILD)/lint/$*/slang.log; exit 1)
	@if grep -q 'Build succeeded: 0 errors, 0 warnings' $(BUILD)/lint/$*/slang.log; \
	  then echo "lint $*: clean"; else cat $(BUILD)/lint/$*/slang.log; exit 1; fi

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab-%:
	@mkdir -p $(BUILD)/elab/$*
	gatesyn lint --top kkp_top --rules chip --no-latches --ours syn/kkp_macros.v \
	  --empty-blackboxes -F rtl/kkp_$*.f \
	  > $(BUILD)/elab/$*/elab.log 2>&1 || (cat $(BUILD)/elab/$*/elab.log; exit 1)
	@echo "elab $*: clean"

# -----------------------------------------------------------------------------
# Test elaboration only (mutant build check)
# -----------------------------------------------------------------------------
elabtest-%:
	@mkdir -p $(BUILD)/elabtest/$*
	@cd $(BUILD)/elabtest/$* && $(SIM) elab -F $(CURDIR)/$($*_F) --top $($*_TOP) > elab.log 2>&1

# -----------------------------------------------------------------------------
# Tools present
# -----------------------------------------------------------------------------
tools-check:
	@for tool in poppy gatesyn verilator slang sby yosys; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
