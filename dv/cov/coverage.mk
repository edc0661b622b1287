# =============================================================================
# coverage.mk : line, branch and cover-point coverage of the top-level tests
# =============================================================================

COV_DIR      = $(abspath $(BUILD))/cov
COV_FLAGS   := --binary --timing --assert --coverage-line --coverage-user \
               -Wno-fatal -Wno-lint -Wno-style --top-module tb_kkp_top -j 4 \
               --output-split-cfuncs 1000 -O1 -CFLAGS -O1 -MAKEFLAGS -j4 -MAKEFLAGS OPT_SLOW=-O0
COV_SMALL_G := -GREADERS=1 -GLANES=4 -GSLOTS=2

# Every top-level test of the CI set runs once in the coverage build
COV_TESTS    = $(filter-out %_long,$(filter tb_%,$(TESTS)))
COV_LIMIT   ?= 90

# The model is C and is built apart, because Verilator compiles listed .c
# files as C++.
COV_MODEL_O  = $(patsubst dv/model/%.c,$(COV_DIR)/model/%.o,$(TB_MODEL_C))

$(COV_DIR)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	$(CC) -std=gnu11 -O2 -fPIC -Idv/model -c $< -o $@

$(COV_DIR)/model/libkkp_model.a: $(COV_MODEL_O)
	rm -f $@ && ar rcs $@ $^

# -----------------------------------------------------------------------------
# Coverage build of the testbench, one per build
# -----------------------------------------------------------------------------
$(COV_DIR)/%/tb_kkp_top: $(COV_DIR)/model/libkkp_model.a
	@mkdir -p $(COV_DIR)/$*
	$(VERILATOR) $(COV_FLAGS) $(if $(filter small,$*),$(COV_SMALL_G)) \
	  -Mdir $(COV_DIR)/$* dv/cov/coverage.vlt -F dv/tb/tb_$*.f dv/cov/kkp_cover.sv $< \
	  -LDFLAGS -lm -o tb_kkp_top > $(COV_DIR)/$*/build.log 2>&1 \
	  || (tail -40 $(COV_DIR)/$*/build.log; exit 1)

# -----------------------------------------------------------------------------
# One run; the coverage file must exist for the run to count
# -----------------------------------------------------------------------------
define COV_RUN_RULE
cov-run-$(1): $(COV_DIR)/$(patsubst dv/tb/tb_%.f,%,$($(1)_F))/tb_kkp_top
	@mkdir -p $(COV_DIR)/run/$(1)
	@cd $(COV_DIR)/run/$(1) && rm -f result coverage.dat && \
	  timeout $(or $($(1)_TIMEOUT),900) $$< \
	    +verilator+error+limit+1000000000 +verilator+seed+$($(1)_SEED) \
	    +verilator+coverage+file+coverage.dat \
	    +srcdir=$(CURDIR) $(filter +%,$($(1)_ARGS)) > sim.log 2>&1; \
	  rc=$$$$?; \
	  if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' sim.log && [ -s coverage.dat ]; then echo PASS > result; \
	  elif [ $$$$rc -eq 124 ]; then echo TIMEOUT > result; else echo FAIL > result; fi; \
	  echo "coverage run $(1): $$$$(cat result)"
endef

$(foreach test,$(COV_TESTS),$(eval $(call COV_RUN_RULE,$(test))))

# -----------------------------------------------------------------------------
# Report against the limit; exclusions carry their reasons
# -----------------------------------------------------------------------------
.PHONY: coverage
coverage: $(addprefix cov-run-,$(COV_TESTS))
	@python3 dv/cov/report.py --runs $(COV_DIR)/run --tests "$(COV_TESTS)" \
	  --xfail "$(XFAIL)" --exclude dv/cov/exclusions.tsv --limit $(COV_LIMIT) \
	  --known "$(COV_KNOWN_MISS)" --out $(COV_DIR)/report.txt
