# =============================================================================
# signoff.mk : eqcheck of unit netlists and gate-level Poppy runs
# =============================================================================

EQCHECK     ?= eqcheck
# Folder whose synth/ holds the unit netlists, their stages and layouts
PNR_BUILD   ?= $(BUILD)
EQ_DIR      ?= $(BUILD)/eq
# Units as laid out, some of them at a reduced size where the layout has one
EQ_UNITS    ?= $(or $(PNR_UNITS),$(SYNTH_UNITS))
EQ_THREADS  ?= 3
EQ_WALL     ?= 3600
# routed: the layout's final netlist; synth: the netlist of synthesis
EQ_NETLIST  ?= routed

ctrl_EQ_CLOCKS = clk pclk

# UNIT_EQ_MODE=reset proves a unit equal from two cycles of reset on, a
# weaker claim that the result line names

eq_synth_dir   = $(PNR_BUILD)/synth/$(1)
eq_routed      = $(PNR_BUILD)/synth/pnr-$(1)/results/asap7/$(or $($(1)_SYN_TOP),$(call part_module,$(1)))/base/6_final.v
# Routed layout of a check; $(1) run folder, $(2) unit
eq_blocked     = $(and $(filter-out synth,$(EQ_NETLIST)),$(filter $(1),$(PNR_BLOCKED)))
eq_layout      = $(if $(and $(call eq_blocked,$(2)),$(filter-out top,$(call part_module,$(1)))),$(1),$(2))
eq_netlist     = $(if $(filter synth,$(EQ_NETLIST)),$(call eq_synth_dir,$(2))/$($(2)_SYN_TOP).v,$(call eq_routed,$(call eq_layout,$(1),$(2))))
eq_rtl_dirs    = rtl/include rtl/common rtl/$(or $($(1)_SYN_DIR),$(1))
eq_clocks      = $(or $($(1)_EQ_CLOCKS),clk)
eq_mode        = $(or $($(1)_EQ_MODE),replace)
eq_reset_map   = {$(subst @, ,$(subst $(space),$(comma)@,$(foreach r,rst_n $($(1)_SYN_RESETS),$(r):@0)))}
eq_quote_list  = [$(subst ' ','$(comma) ',$(foreach w,$(1),'$(w)'))]
comma         := ,
empty         :=
space         := $(empty) $(empty)

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------
# The inputs are copied one folder below the run folder, because eqcheck
# refuses links and inputs in its own folder. The netlist must agree with
# every value that an x of the reference could take. Only where that fails
# and the reference holds x (undriven nets, reads past an array end, full or
# parallel case) is the job run again with golden_x: dont_care, and the
# result line says so. Only exit 0 passes.
EQ_ALL     = $(sort $(SYNTH_UNITS) $(PNR_UNITS))
EQ_PARTED  = $(foreach u,$(EQ_ALL),$(if $($(u)_SYN_PARTS),$(u)))
EQ_TARGETS = $(addprefix eq-,$(filter-out $(EQ_PARTED),$(EQ_ALL)))
.PHONY: equiv eqcheck eq-summary $(EQ_TARGETS)

# One check. $(1) run folder, $(2) unit, $(3) module proved, $(4) its
# parameters, $(5) modules taken as black boxes on both sides, $(6) the
# synthesis folder whose stages and netlist guide the proof
define eq_run
	@rm -rf $(EQ_DIR)/$(1) && mkdir -p $(EQ_DIR)/$(1)/in
	@net=$(call eq_netlist,$(1),$(2)); stages=$(call eq_synth_dir,$(6))/stages; \
	  if [ ! -f $$net ]; then echo "NO-NETLIST $$net" > $(EQ_DIR)/$(1)/result; \
	    echo "eqcheck $(1): no netlist at $$net: FAILED"; exit 1; fi; \
	  if [ ! -d $$stages ]; then echo "NO-STAGES $$stages" > $(EQ_DIR)/$(1)/result; \
	    echo "eqcheck $(1): no stages at $$stages: FAILED"; exit 1; fi; \
	  for module in $(3) $(if $(call eq_blocked,$(2)),,$(5)); do grep -qE "^module $$module( |\(|$$)" $$net || \
	    { echo "NO-MODULE $$module" > $(EQ_DIR)/$(1)/result; \
	      echo "eqcheck $(1): $$module is not in the netlist: FAILED"; exit 1; }; done; \
	  $(if $(call eq_blocked,$(2)),for module in $(5); do grep -qE "^[[:space:]]*$$module[[:space:]]+[[:alpha:]_\\]" $$net || \
	    { echo "NO-INSTANCE $$module" > $(EQ_DIR)/$(1)/result; \
	      echo "eqcheck $(1): no instance of $$module in the netlist: FAILED"; exit 1; }; done;) \
	  awk -v module=$(3) -f $(CURDIR)/syn/kkp_eq_netlist.awk $$net > $(EQ_DIR)/$(1)/in/net.v && \
	  cp -rL $$stages $(EQ_DIR)/$(1)/in/stages && \
	  cp $(call eq_synth_dir,$(6))/$(3).v $(EQ_DIR)/$(1)/in/synth.v
	@rtl=$$(git -C $(CURDIR) log -1 --format=%h -- $(call eq_rtl_dirs,$(2)))$$(git -C $(CURDIR) status --porcelain \
	    -- $(call eq_rtl_dirs,$(2)) | grep -q . && echo -modified); head=$$(git -C $(CURDIR) log -1 --format=%h); \
	  cd $(EQ_DIR)/$(1) && start=$$(date +%s) && \
	  env TMPDIR=/tmp $(GATESYN) ref --top $(3) $(foreach p,$(4),-G $(p)) $(foreach b,$(5),--blackbox $(b)) \
	    $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) --findings in/findings.txt -o in/ref.v \
	    $(call synth_sources,$(2)) > ref.log 2>&1 || \
	  { echo "REF-FAILED" > result; tail -20 ref.log; echo "eqcheck $(1): reference not written: FAILED"; exit 1; }; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$(3)'"; \
	    echo "verilog_design2_top: '$(3)'"; \
	    echo "liberty_files: $(call eq_quote_list,$(SYNTH_LIBS))"; \
	    echo "mode: $(call eq_mode,$(2))"; \
	    $(if $(filter reset,$(call eq_mode,$(2))),echo "reset: $(call eq_reset_map,$(2))"; echo "reset_cycles: 2";) \
	    echo "golden_x: GOLDEN_X"; \
	    echo "coarse_cells: true"; \
	    echo "clock: $(call eq_quote_list,$(call eq_clocks,$(2)))"; \
	    $(if $(word 2,$(call eq_clocks,$(2))),echo "control_rule: off";) \
	    echo "hints: ['in/stages', 'in/synth.v']"; \
	    echo "threads: $(EQ_THREADS)"; \
	    echo "budget_wall_s: $(EQ_WALL)"; \
	    echo "report_json: report.json"; \
	    echo "log_file: eqcheck.log"; \
	  } > job.in; \
	  gx=free; sed "s/GOLDEN_X/$$gx/" job.in > job.yaml; \
	  timeout $$(( $(EQ_WALL) + 300 )) $(EQCHECK) --config job.yaml > run.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] && grep -qE '^(x|undriven|full_case|parallel_case) ' in/findings.txt; then \
	    mv run.log run_free.log; gx=dont_care; sed "s/GOLDEN_X/$$gx/" job.in > job.yaml; \
	    timeout $$(( $(EQ_WALL) + 300 )) $(EQCHECK) --config job.yaml > run.log 2>&1; rc=$$?; \
	  fi; \
	  echo $$(( $$(date +%s) - start )) > seconds; \
	  case $$rc in 0) word=PASS;; 1) word=NOT-EQUIVALENT;; 2) word=NO-ANSWER;; 3) word=NETLIST-REFUSED;; \
	    4) word=JOB-REFUSED;; 124) word=TIMEOUT;; *) word=ERROR;; esac; \
	  cells=$$(grep -cE '^\s*[A-Za-z0-9_]+_ASAP7_75t_[A-Z]+ ' in/net.v); \
	  echo "$$word exit=$$rc seconds=$$(cat seconds) cells=$$cells golden_x=$$gx mode=$(call eq_mode,$(2)) netlist=$(EQ_NETLIST) rtl=$$rtl head=$$head" > result; \
	  grep -h 'Verdict' run.log | tail -1; \
	  echo "eqcheck $(1): $$(cat result)"; [ $$rc -eq 0 ]
endef

$(EQ_TARGETS): eq-%:
	$(call eq_run,$*,$*,$($*_SYN_TOP),$($*_SYN_PARAMS),,$*)

# -----------------------------------------------------------------------------
# Units proved by parts
# -----------------------------------------------------------------------------
# A unit built by parts (UNIT_SYN_PARTS) is proved by parts: every kept
# module against its RTL at the parameters of its instance, as UNIT.MODULE,
# and the unit's top as UNIT.top. In each check the other kept modules are
# black boxes on both sides, so every gate is proved once, and every border
# between parts is checked from the side that drives it. Each part is guided
# by the stages of its own synthesis. eq-UNIT runs them all and passes only if
# every part passes. Its result line adds up cells and time. A unit laid out
# by blocks (UNIT_PNR_BLOCKS) is proved from its layouts, each kept module from
# its block's own and the top from its own, in which the blocks are instances
# with no definition. There the top's netlist must hold an instance of every
# black box instead of its definition.
EQ_PART_TARGETS = $(addprefix eq-,$(foreach u,$(EQ_PARTED),$(call synth_parts,$(u))))
.PHONY: $(EQ_PART_TARGETS) $(addprefix eq-,$(EQ_PARTED))

$(EQ_PART_TARGETS): eq-%:
	$(if $(filter top,$(call part_module,$*)), \
	  $(call eq_run,$*,$(call part_unit,$*),$($(call part_unit,$*)_SYN_TOP),$($(call part_unit,$*)_SYN_PARAMS),$($(call part_unit,$*)_SYN_PARTS),$*), \
	  $(call eq_run,$*,$(call part_unit,$*),$(call part_module,$*),$($(call part_module,$*)_SYN_PARAMS),$(filter-out $(call part_module,$*),$($(call part_unit,$*)_SYN_PARTS)),$*))

$(addprefix eq-,$(EQ_PARTED)): eq-%:
	-@for part in $(call synth_parts,$*); do $(MAKE) --no-print-directory eq-$$part; done
	@mkdir -p $(EQ_DIR)/$* && cd $(EQ_DIR) && \
	  word=PASS; seconds=0; cells=0; \
	  for part in $(call synth_parts,$*); do \
	    if [ -f $$part/result ]; then set -- $$(cat $$part/result); this=$$1; \
	      these=$$(sed -n 's/.*seconds=\([0-9]*\).*/\1/p' $$part/result); seconds=$$(( seconds + $${these:-0} )); \
	      these=$$(sed -n 's/.*cells=\([0-9]*\).*/\1/p' $$part/result); cells=$$(( cells + $${these:-0} )); \
	    else this=NOT-RUN; fi; \
	    [ $$word = PASS ] && [ $$this != PASS ] && word=$$this; \
	  done; \
	  gx=$$(cat $(addsuffix /result,$(call synth_parts,$*)) 2>/dev/null | grep -q golden_x=dont_care && echo dont_care || echo free); \
	  rtl=$$(sed -n 's/.* rtl=\([0-9a-z-]*\).*/\1/p' $*.top/result 2>/dev/null); \
	  echo "$$word parts=$(words $(call synth_parts,$*)) seconds=$$seconds cells=$$cells golden_x=$$gx netlist=$(EQ_NETLIST) rtl=$$rtl" > $*/result; \
	  echo "eqcheck $* by parts: $$(cat $*/result)"; [ $$word = PASS ]

# All units, then one table; a unit without a result line fails
equiv: eqcheck

eqcheck:
	-@for unit in $(EQ_UNITS); do $(MAKE) --no-print-directory eq-$$unit; done
	@$(MAKE) --no-print-directory eq-summary

eq-summary:
	@{ printf "%-12s %-16s %8s %9s  %-10s %s\n" Unit Result Seconds Cells golden_x RTL; \
	  for unit in $(EQ_UNITS); do r=$(EQ_DIR)/$$unit/result; \
	    if [ -f $$r ]; then set -- $$(cat $$r); word=$$1; \
	      secs=$$(sed -n 's/.*seconds=\([0-9]*\).*/\1/p' $$r); \
	      cells=$$(sed -n 's/.*cells=\([0-9]*\).*/\1/p' $$r); \
	      gx=$$(sed -n 's/.*golden_x=\([a-z_]*\).*/\1/p' $$r); \
	      rtl=$$(sed -n 's/.* rtl=\([0-9a-z-]*\).*/\1/p' $$r); \
	    else word=NOT-RUN; secs=-; cells=-; gx=-; rtl=-; fi; \
	    printf "%-12s %-16s %8s %9s  %-10s %s\n" $$unit $$word "$${secs:--}" "$${cells:--}" "$${gx:--}" "$${rtl:--}"; \
	    for part in $(foreach u,$(EQ_PARTED),$$(if [ $$unit = $(u) ]; then echo "$(call synth_parts,$(u))"; fi)); do \
	      r=$(EQ_DIR)/$$part/result; \
	      if [ -f $$r ]; then set -- $$(cat $$r); \
	        printf "  %-22s %-16s %8s %9s\n" $$part $$1 $$(sed -n 's/.*seconds=\([0-9]*\).*/\1/p' $$r) \
	          $$(sed -n 's/.*cells=\([0-9]*\).*/\1/p' $$r); \
	      else printf "  %-22s %-16s\n" $$part NOT-RUN; fi; \
	    done; \
	  done; } | tee $(EQ_DIR)/summary.txt; \
	  ! grep -qvE '^(Unit|[a-z0-9-]+ +PASS |  [a-z0-9_.-]+ +PASS )' $(EQ_DIR)/summary.txt

# -----------------------------------------------------------------------------
# Gate-level simulation of the block netlist
# -----------------------------------------------------------------------------
# The kit has Verilog models of its RVT cells only. The SLVT cells share
# their function, so a renamed copy is made in the build folder for each run
# and never kept in the project.
GL_DIR        = $(BUILD)/gl
GL_KIT_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GL_TIMEOUT   ?= 14400
GL_NETLIST_large ?= $(SYNTH_DIR)/top-large/kkp_top.v
GL_NETLIST_small ?= $(SYNTH_DIR)/top-small/kkp_top.v

$(GL_DIR)/cells/slvt.v: $(GL_KIT_MODELS)
	@mkdir -p $(dir $@)
	@test -n "$(GL_KIT_MODELS)" || { echo "gate level: no cell models under $(FLOW_HOME): FAILED"; exit 1; }
	sed 's/_ASAP7_75t_R\b/_ASAP7_75t_SL/g' $(GL_KIT_MODELS) > $@

# gl_run NAME, BUILD, FILE LIST, TOP, PLUSARGS
define gl_run
	@test -f $(GL_NETLIST_$(2)) || { echo "gate level $(1): no netlist $(GL_NETLIST_$(2)) (make synth-$(2)): FAILED"; exit 1; }
	@mkdir -p $(GL_DIR)/$(1)
	@cd $(GL_DIR)/$(1) && rm -f result && start=$$(date +%s) && \
	  timeout $(GL_TIMEOUT) $(SIM) sim -F $(CURDIR)/$(3) $(abspath $(GL_NETLIST_$(2))) \
	    $(foreach m,$(GL_KIT_MODELS) $(abspath $(GL_DIR)/cells/slvt.v),-v $(m)) \
	    -nospecify --top $(4) --seed $(SEED) $(if $(filter small,$(2)),$(TB_SMALL_G)) \
	    +srcdir=$(CURDIR) $(5) > sim.log 2>&1; \
	  rc=$$?; echo $$(( $$(date +%s) - start )) > seconds; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' sim.log; then echo PASS > result; \
	  elif [ $$rc -eq 124 ]; then echo TIMEOUT > result; else echo FAIL > result; fi; \
	  tally=$$(grep -E '^\[tb\] ([0-9]+ cycles|reset from unknown state)' sim.log | tail -1 | sed 's/^\[tb\] //'); \
	  echo "$(1): $$(cat result) in $$(cat seconds) s$${tally:+ ($$tally)}"; [ "$$(cat result)" = PASS ]
endef

GL_MODEL_C = $(foreach c,$(TB_MODEL_C),$(CURDIR)/$(c))

# A short read of several sectors with a split, then a write, against the
# model as in the RTL tests; the case is gl_short.cmd
.PHONY: gl-test-large gl-test-small gl-reset-large gl-reset-small gl-large gl-small
gl-test-large gl-test-small: gl-test-%: $(GL_DIR)/cells/slvt.v
	$(call gl_run,test-$*,$*,dv/gl/gl_$*.f,tb_kkp_top,$(GL_MODEL_C) +setup=$(TB_CASES)/tb_setup.cmd +case=$(TB_CASES)/gl_short.cmd +tbseed=7)

# Both resets from an unknown start, then every control output known
gl-reset-large gl-reset-small: gl-reset-%: $(GL_DIR)/cells/slvt.v
	$(call gl_run,reset-$*,$*,dv/gl/gl_reset_$*.f,tb_kkp_gl_reset,)

gl-large: gl-reset-large gl-test-large
gl-small: gl-reset-small gl-test-small
