# =============================================================================
# synth.mk : gatesyn synthesis, timing and laypnr layout rules
# =============================================================================

GATESYN       ?= gatesyn
SYNTH_DIR      = $(BUILD)/synth
SYNTH_THREADS ?= 8
SYNTH_PATHS   ?= 20
SYNTH_SDC     ?= $(CURDIR)/syn/kkp.sdc
# Buffer trees are built in the netlist, so that it can be timed as it
# stands, and synthesis aims at 85% of the clock to leave room for layout.
SYNTH_AIM     ?= 0.85
synth_figures  = --figures 'hand_over 0 pin_trees 4 aim $(1)'

# -----------------------------------------------------------------------------
# Libraries (ASAP7, slow corner, NLDM)
# -----------------------------------------------------------------------------
# The first library sets the time unit (ps), so the macros come last.
SYNTH_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_VTS     ?= RVT SLVT
SYNTH_GROUPS   = AO INVBUF OA SEQ SIMPLE
SYNTH_MACROS   = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
                 fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 \
                 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_CELL_LIBS = $(foreach vt,$(SYNTH_VTS),$(foreach group,$(SYNTH_GROUPS), \
                    $(wildcard $(SYNTH_LIB_DIR)/asap7sc7p5t_$(group)_$(vt)_SS_nldm_2*.lib*)))
SYNTH_LIBS     = $(SYNTH_CELL_LIBS) $(foreach m,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(m).lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_FLAGS    = $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
                 $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
                 --sdc $(SYNTH_SDC) --same-polarity --threads $(SYNTH_THREADS)

# -----------------------------------------------------------------------------
# Units (large build parameters)
# -----------------------------------------------------------------------------
SYNTH_UNITS    = fe itr gbox eq ldet smd sdet sbuf itd ldpc ctrl wr servo

fe_SYN_TOP     = kkp_fe
fe_SYN_PARAMS  = LANES=8
itr_SYN_TOP    = kkp_itr
itr_SYN_PARAMS = READERS=2 LANES=8
gbox_SYN_TOP   = kkp_gbox
gbox_SYN_PARAMS= LANES=8
gbox_SYN_DIR   = itr
eq_SYN_TOP     = kkp_eq
eq_SYN_PARAMS  = READERS=2 LANES=8
ldet_SYN_TOP   = kkp_ldet
ldet_SYN_PARAMS= LANES=8
smd_SYN_TOP    = kkp_smd
smd_SYN_PARAMS = LANES=8
sdet_SYN_TOP   = kkp_sdet
sdet_SYN_PARAMS= LANES=8
sbuf_SYN_TOP   = kkp_sbuf
sbuf_SYN_PARAMS= LANES=8 SLOTS=4
itd_SYN_TOP    = kkp_sbuf_itd
itd_SYN_PARAMS = LANES=8 SMP_AW=12
itd_SYN_DIR    = sbuf
ldpc_SYN_TOP   = kkp_ldpc
ldpc_SYN_PARAMS= SLOT_W=2
ctrl_SYN_TOP   = kkp_ctrl
ctrl_SYN_PARAMS= READERS=2 LANES=8 SLOTS=4
ctrl_SYN_RESETS= presetn arst_n
wr_SYN_TOP     = kkp_wr
wr_SYN_PARAMS  =
servo_SYN_TOP  = kkp_servo
servo_SYN_PARAMS= LANES=8

# A unit proved by parts is built from the bottom up, so that every part has
# inner stages of its own to guide its proof. Each module of UNIT_SYN_PARTS is
# synthesized alone at the parameters of its instance (MODULE_SYN_PARAMS) with
# the part budget, as UNIT.MODULE, and the unit's top with those modules as
# black boxes, as UNIT.top. The netlists are then joined into the unit's
# netlist, which is timed whole and laid out with the modules kept, their ports
# untouched and every copy of a module alike (pnr_keep_modules.tcl).
itr_SYN_PARTS          = kkp_itr_est kkp_itr_nco kkp_itr_mm
kkp_itr_est_SYN_PARAMS = READERS=2 LANES=8 FRAG_W=5
kkp_itr_nco_SYN_PARAMS = LANES=8
kkp_itr_mm_SYN_PARAMS  = LANES=8

# A unit laid out by blocks (UNIT_PNR_BLOCKS = 1) is synthesized whole for
# its own figures, and by parts for its layout: each module of UNIT_SYN_PARTS
# alone with the part budget, and the top with those modules as black boxes.
# The parts are not joined, because the part budget leaves the buffers at a
# block's ports to its layout. The soft detector's eight engines are one such
# module.
sdet_SYN_PARTS             = kkp_sdet_engine
kkp_sdet_engine_SYN_PARAMS = LANES=8 CW=19
sdet_PNR_BLOCKS            = 1

PNR_BLOCKED    = $(foreach u,$(SYNTH_UNITS),$(if $($(u)_PNR_BLOCKS),$(u)))
SYNTH_PARTED   = $(filter-out $(PNR_BLOCKED),$(foreach u,$(SYNTH_UNITS),$(if $($(u)_SYN_PARTS),$(u))))
synth_parts    = $(1).top $(addprefix $(1).,$($(1)_SYN_PARTS))
part_unit      = $(firstword $(subst ., ,$(1)))
part_module    = $(lastword $(subst ., ,$(1)))
SYNTH_PART_TARGETS = $(addprefix synth-,$(foreach u,$(SYNTH_PARTED) $(PNR_BLOCKED),$(call synth_parts,$(u))))

# Sources of a unit, or of the whole block
synth_sources  = -I $(CURDIR)/rtl/include -F $(CURDIR)/rtl/common/files.f \
                 -F $(CURDIR)/rtl/$(or $($(1)_SYN_DIR),$(1))/files.f

# -----------------------------------------------------------------------------
# One run: synthesis, then timing of the netlist
# -----------------------------------------------------------------------------
# $(1) folder name, $(2) top module, $(3) parameters, $(4) sources,
# $(5) raw resets, $(6) extra synthesis flags, $(7) port budget (top or unit)
define synth_run
$(call synth_build,$(1),$(2),$(3),$(4),$(5),$(6),$(7))
	$(call synth_timing,$(1),$(2),$(3),$(5),$(7))
endef

define synth_build
	@rm -rf $(SYNTH_DIR)/$(1) && mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synthesis $(1): $(2) $(3)"
	@cd $(SYNTH_DIR)/$(1) && start=$$(date +%s) && \
	  env TMPDIR=/tmp KKP_RAW_RESETS='$(5)' KKP_PORTS=$(or $(7),top) $(GATESYN) --top $(2) \
	    $(foreach p,$(3),-G $(p)) $(foreach r,$(sort rst_n $(5)),--reset $(r)) $(SYNTH_FLAGS) $(6) \
	    --stages $(abspath $(SYNTH_DIR)/$(1))/stages \
	    --stat stat.txt -o $(2).v $(4) > synth.log 2>&1; \
	  rc=$$?; echo $$(( $$(date +%s) - start )) > seconds; \
	  if [ $$rc -ne 0 ]; then tail -40 synth.log; echo "synthesis $(1): FAILED (exit $$rc)"; exit 1; fi
endef

# Timing of a netlist by a script of syn/; $(1) folder, $(2) top, $(3) script,
# $(4) output, $(5) raw resets, $(6) port budget
define synth_sta
	@cd $(SYNTH_DIR)/$(1) && \
	  env TMPDIR=/tmp KKP_RAW_RESETS='$(5)' KKP_PORTS=$(or $(6),top) KKP_PATH_COUNT=$(SYNTH_PATHS) $(GATESYN) \
	    -e "$(foreach lib,$(SYNTH_LIBS),read_liberty $(lib);)" \
	       "read_rtl -top $(2) $(2).v" "link_design -as_written" \
	       "read_sdc $(SYNTH_SDC)" "source $(CURDIR)/syn/$(3)" \
	    > $(4) 2> $(basename $(4)).log || { tail -20 $(basename $(4)).log; echo "timing $(1): FAILED"; exit 1; }
endef

# Timing of the netlist and its report; $(4) raw resets, $(5) port budget
define synth_timing
$(call synth_sta,$(1),$(2),kkp_timing.tcl,timing.txt,$(4),$(5))
	$(call synth_report,$(1),$(2),$(3))
endef

# -----------------------------------------------------------------------------
# Report: figures, path table and the verdict
# -----------------------------------------------------------------------------
# Logic depth counts the cells between the launching register or port and
# the end point. A path whose arrival passes 3,000 ps is marked.
define synth_report
	@cd $(SYNTH_DIR)/$(1) && { \
	  echo "Synthesis report: $(1)"; \
	  echo "Top: $(2)  Parameters: $(or $(3),as in the file list)"; \
	  echo "Corner: ASAP7 slow (SS, 0.63 V, 100 C), NLDM, $(SYNTH_VTS); clock 3000 ps"; \
	  echo "Run time: $$(cat seconds) s"; \
	  echo; echo "== Synthesis estimate"; \
	  grep -E 'FLOW-04[0-6]' synth.log | sed 's/^Note: //'; \
	  echo; echo "== Warnings of synthesis"; grep -E '^Warning' synth.log | sort | uniq -c; \
	  echo; echo "== Netlist timing"; \
	  awk '/^== Worst setup slack/{getline; print} /^== Total negative slack/{getline; print} /^== Area/{getline; print}' timing.txt; \
	  echo; echo "== Worst path of each group (slack, arrival, depth in cells, start, end)"; \
	  awk '/^== Group /{name=substr($$0,10); found=0; next} /^== Worst endpoints/{exit} \
	       /^no path/{printf "  %-22s none\n", name; next} \
	       /^Endpoint /{end=$$2; sub(/,$$/,"",end); slack=$$4; depth=0; next} \
	       /^Startpoint /{start=$$2; sub(/,$$/,"",start); next} \
	       / -> /{if ($$0 !~ /\/(CLK|CK) -> /) depth++; next} \
	       /arrival at/{if (name != "") printf "  %-22s %9s %8s %4d  %s -> %s\n", name, slack, $$1, depth, start, end}' timing.txt; \
	  echo; echo "== Path summary (slack, arrival, depth in cells, start, end)"; \
	  awk '/^== Worst paths/{p=1; next} !p{next} \
	       /^Endpoint /{end=$$2; sub(/,$$/,"",end); slack=$$4; depth=0; next} \
	       /^Startpoint /{start=$$2; sub(/,$$/,"",start); next} \
	       / -> /{if ($$0 !~ /\/(CLK|CK) -> /) depth++; next} \
	       /arrival at/{arr=$$1; mark=(arr+0 > 3000) ? "  OVER 3.0 ns" : ""; \
	         printf "%9s %8s %4d  %s -> %s%s\n", slack, arr, depth, start, end, mark}' timing.txt; \
	  echo; sed -n '/^== Worst endpoints/,$$p' timing.txt; \
	} > report.txt
	@cd $(SYNTH_DIR)/$(1) && ws=$$(awk '/^worst slack/{print $$3}' report.txt) && \
	  cells=$$(grep -oE '[0-9]+ cells' synth.log | head -1) && \
	  area=$$(awk '/^area/{print $$2}' report.txt) && \
	  est=$$(grep -oE '(met with [0-9]+|missed by [0-9]+|period comes to [0-9]+) ps' synth.log | head -1) && \
	  if [ -z "$$ws" ]; then echo "synthesis $(1): no slack in the report: FAILED"; exit 1; \
	  elif awk -v w="$$ws" 'BEGIN{exit !(w+0 < 0)}' || echo "$$est" | grep -q missed; then \
	    echo "synthesis $(1): $$cells, area $$area um2, estimate $$est, netlist worst slack $$ws ps: MISSED ($(SYNTH_DIR)/$(1)/report.txt)"; exit 1; \
	  else \
	    echo "synthesis $(1): $$cells, area $$area um2, estimate $$est, netlist worst slack $$ws ps: met"; fi
endef

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: synth synth-large synth-small synth-units synth-speed synth-loops pnr pnr-table

$(addprefix synth-,$(filter-out $(SYNTH_PARTED),$(SYNTH_UNITS))): synth-%:
	$(call synth_run,$*,$($*_SYN_TOP),$($*_SYN_PARAMS),$(call synth_sources,$*),$($*_SYN_RESETS),$(call synth_figures,$(SYNTH_AIM)),unit)

# Parts, the top with the parts as black boxes, then the joined netlist. The
# top alone is not timed, because its boxes have no timing of their own.
$(SYNTH_PART_TARGETS): synth-%:
	$(if $(filter top,$(call part_module,$*)), \
	  $(call synth_build,$*,$($(call part_unit,$*)_SYN_TOP),$($(call part_unit,$*)_SYN_PARAMS),$(call synth_sources,$(call part_unit,$*)),$($(call part_unit,$*)_SYN_RESETS),$(call synth_figures,$(SYNTH_AIM)) $(foreach m,$($(call part_unit,$*)_SYN_PARTS),--blackbox $(m)),unit), \
	  $(call synth_run,$*,$(call part_module,$*),$($(call part_module,$*)_SYN_PARAMS),$(call synth_sources,$(call part_unit,$*)),$($(call part_unit,$*)_SYN_RESETS),$(call synth_figures,$(SYNTH_AIM)),part))

$(addprefix synth-,$(SYNTH_PARTED)): synth-%:
	@rc=0; for part in $(call synth_parts,$*); do $(MAKE) --no-print-directory synth-$$part || rc=1; done; \
	  [ $$rc -eq 0 ] || { echo "synthesis $*: a part failed: FAILED"; exit 1; }
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	@awk -v expect='$(foreach m,$($*_SYN_PARTS),$(m):$(subst $(space),$(comma),$(sort $($(m)_SYN_PARAMS))))' \
	  -f $(CURDIR)/syn/kkp_part_params.awk $(SYNTH_DIR)/$*.top/$($*_SYN_TOP).v > $(SYNTH_DIR)/$*/$($*_SYN_TOP).v || \
	  { echo "synthesis $*: parts built with other parameters than their instances: FAILED"; exit 1; }
	@cat $(foreach m,$($*_SYN_PARTS),$(SYNTH_DIR)/$*.$(m)/$(m).v) >> $(SYNTH_DIR)/$*/$($*_SYN_TOP).v
	@cat $(foreach p,$(call synth_parts,$*),$(SYNTH_DIR)/$(p)/seconds) | awk '{ s += $$1 } END { print s }' \
	  > $(SYNTH_DIR)/$*/seconds
	@{ for p in $(call synth_parts,$*); do grep -E 'FLOW-04[0-6]' $(SYNTH_DIR)/$$p/synth.log | sed "s/^/$$p: /"; done; } \
	  > $(SYNTH_DIR)/$*/parts.log
	@awk '/FLOW-040/ { for (i = 1; i < NF; i++) { if ($$(i + 1) == "cells,") cells += $$i; \
	      if ($$i == "missed" && $$(i + 1) == "by") { late = 1; if ($$(i + 2) > miss) miss = $$(i + 2) } \
	      if ($$i == "met" && $$(i + 1) == "with" && (spare == "" || $$(i + 2) < spare)) spare = $$(i + 2) } } \
	    END { printf "Note: [FLOW-040] %d cells in its parts; the estimate of the parts: ", cells; \
	      if (late) printf "missed by %d ps\n", miss; else printf "met with %d ps at the least\n", spare }' \
	  $(SYNTH_DIR)/$*/parts.log > $(SYNTH_DIR)/$*/synth.log
	@cat $(SYNTH_DIR)/$*/parts.log >> $(SYNTH_DIR)/$*/synth.log
	$(call synth_timing,$*,$($*_SYN_TOP),$($*_SYN_PARAMS),$($*_SYN_RESETS),unit)

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

# Timing and report of an existing netlist
$(addprefix synth-report-,$(SYNTH_UNITS)): synth-report-%:
	$(call synth_timing,$*,$($*_SYN_TOP),$($*_SYN_PARAMS),$($*_SYN_RESETS),unit)

synth-report-large synth-report-small: synth-report-%:
	$(call synth_timing,top-$*,kkp_top,,rst_n presetn,top)

# Builds for speed, which free the period: the delay that each stage can
# reach. Synthesis leaves that goal out for units with repeated modules, so
# itr is built for a 2.0 ns period instead.
itr_SYN_SPEED  = --period 2000
$(addprefix synth-speed-,$(SYNTH_UNITS)): synth-speed-%:
	$(call synth_run,$*-speed,$($*_SYN_TOP),$($*_SYN_PARAMS),$(call synth_sources,$*),$($*_SYN_RESETS),$(call synth_figures,1) $(or $($*_SYN_SPEED),--goal speed),unit)

synth-speed: synth-speed-itr synth-speed-eq synth-speed-ldet

# Loop stages of timing recovery, equalizer and loop detector, in the
# builds at the target and, where present, in those aimed shorter
SYNTH_LOOP_UNITS = itr eq ldet
SYNTH_LOOP_DIRS  = $(foreach u,$(SYNTH_LOOP_UNITS),$(u) $(u)-speed) top-large top-small
synth-loop-%:
	$(call synth_sta,$*,$($(firstword $(subst -, ,$*))_SYN_TOP),kkp_loops.tcl,loops.txt,,unit)

synth-loop-top-%:
	$(call synth_sta,top-$*,kkp_top,kkp_loops.tcl,loops.txt,rst_n presetn,top)

synth-loops: $(addprefix synth-loop-,$(foreach d,$(SYNTH_LOOP_DIRS), \
               $(if $(wildcard $(SYNTH_DIR)/$(d)/kkp_*.v),$(d))))
	@{ echo "Loop stages: arrival at the closing register in ps (unit inputs at 400 ps, block inputs at 600 ps)"; \
	  for d in $(SYNTH_LOOP_DIRS); do \
	    if [ ! -f $(SYNTH_DIR)/$$d/loops.txt ]; then echo "== $$d: not built"; continue; fi; \
	    echo "== $$d"; \
	    awk '/^#### /{name=substr($$0,6); next} \
	         /^Endpoint /{slack=$$4; depth=0; next} \
	         /^Startpoint /{start=$$2; sub(/,$$/,"",start); next} \
	         / -> /{if ($$0 !~ /\/(CLK|CK) -> /) depth++; next} \
	         /arrival at/{printf "  %-48s %7s slack %7s depth %3d from %s\n", name, $$1, slack, depth, start}' \
	      $(SYNTH_DIR)/$$d/loops.txt; \
	  done; } | tee $(SYNTH_DIR)/loops.txt
	@for u in $(SYNTH_LOOP_UNITS); do \
	  [ -f $(SYNTH_DIR)/$$u/loops.txt ] || { echo "synth-loops: $$u not synthesized: FAILED"; exit 1; }; done

synth-large:
	$(call synth_run,top-large,kkp_top,,-F $(CURDIR)/rtl/kkp_large.f,rst_n presetn,$(call synth_figures,$(SYNTH_AIM)))

synth-small:
	$(call synth_run,top-small,kkp_top,,-F $(CURDIR)/rtl/kkp_small.f,rst_n presetn,$(call synth_figures,$(SYNTH_AIM)))

synth: synth-large synth-small

# -----------------------------------------------------------------------------
# Layout of one unit: the stock flow on laypnr, from the unit's netlist
# -----------------------------------------------------------------------------
LAYPNR     ?= $(shell command -v laypnr)
PNR_STAGE  ?= finish
PNR_LIMIT  ?= 3600
PNR_JOBS   ?= 2

# A unit that can't be laid out whole within PNR_LIMIT is laid out reduced,
# as UNIT-PART, synthesized with the top and parameters below: its own top at
# a smaller parameter. make pnr takes that form, and pnr-UNIT still tries the
# unit whole.
ldpc_PNR_PART        = z96
ldpc_PNR_PART_TOP    = kkp_ldpc
ldpc_PNR_PART_PARAMS = SLOT_W=2 Z=96

PNR_PARTED     = $(foreach u,$(SYNTH_UNITS),$(if $($(u)_PNR_PART),$(u)))
PNR_PARTS      = $(foreach u,$(PNR_PARTED),$(u)-$($(u)_PNR_PART))
$(foreach u,$(PNR_PARTED), \
  $(eval $(u)-$($(u)_PNR_PART)_SYN_TOP    = $($(u)_PNR_PART_TOP)) \
  $(eval $(u)-$($(u)_PNR_PART)_SYN_PARAMS = $($(u)_PNR_PART_PARAMS)) \
  $(eval $(u)-$($(u)_PNR_PART)_SYN_DIR    = $(or $($(u)_SYN_DIR),$(u))) \
  $(eval $(u)-$($(u)_PNR_PART)_SYN_RESETS = $($(u)_SYN_RESETS)) \
  $(eval $(u)-$($(u)_PNR_PART)_SYN_PORTS  = $(or $($(u)_PNR_PART_PORTS),unit)))

# A unit laid out by blocks: each kept module is laid out once, alone, as
# UNIT.MODULE from its part's netlist, and written as a block (its outline and
# pins, and a timing model at each corner). The unit's top is then laid out
# from its own netlist with every instance placed as a copy of its block. Both
# layouts are rows of the table and must meet.
PNR_BLOCKS     = $(foreach u,$(PNR_BLOCKED),$(addprefix $(u).,$($(u)_SYN_PARTS)))
PNR_UNITS      = $(filter-out $(PNR_PARTED),$(SYNTH_UNITS)) $(PNR_PARTS)
# Rows of the table: every unit, each block before its unit
PNR_ROWS       = $(foreach u,$(PNR_UNITS),$(if $(filter $(u),$(PNR_BLOCKED)),$(addprefix $(u).,$($(u)_SYN_PARTS))) $(u))
# Netlists that the layouts start from
PNR_SYNTH      = $(filter-out $(PNR_BLOCKED),$(PNR_UNITS)) $(foreach u,$(PNR_BLOCKED),$(call synth_parts,$(u)))
block_folder   = $(abspath $(SYNTH_DIR)/pnr-$(1)/results/asap7/$(call part_module,$(1))/base)

$(addprefix synth-,$(PNR_PARTS)): synth-%:
	$(call synth_run,$*,$($*_SYN_TOP),$($*_SYN_PARAMS),$(call synth_sources,$*),$($*_SYN_RESETS),$(call synth_figures,$(SYNTH_AIM)),$($*_SYN_PORTS))

# One layout. $(1) folder name, $(2) top module, $(3) netlist, $(4) port
# budget, $(5) further settings of the flow, $(6) targets of the flow, $(7)
# parameters of the netlist for the table. The layout stops at PNR_LIMIT
# seconds, and every process of the run with it. A layout that meets keeps
# only its final views, because the databases of the steps before take up to
# 10 GB in sbuf; one that misses keeps them all.
define pnr_run
	@test -x "$(LAYPNR)" || { echo "layout $(1): laypnr not found: FAILED"; exit 1; }
	@test -f $(3) || { echo "layout $(1): no netlist $(3): FAILED"; exit 1; }
	@rm -rf $(SYNTH_DIR)/pnr-$(1) && mkdir -p $(SYNTH_DIR)/pnr-$(1)
	@echo '$(or $(7),(as in the file list))' > $(SYNTH_DIR)/pnr-$(1)/parameters
	@echo "layout $(1): $(2) to $(6)"
	@cd $(SYNTH_DIR)/pnr-$(1) && start=$$(date +%s) && \
	  env TMPDIR=/tmp KKP_ROOT=$(CURDIR) KKP_UNIT_TOP=$(2) KKP_PORTS=$(4) KKP_NETLIST=$(abspath $(3)) $(5) \
	    timeout -k 60 $(PNR_LIMIT) $(MAKE) -f $(FLOW_HOME)/Makefile -f $(CURDIR)/syn/flow_rules.mk DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	      WORK_HOME=$(abspath $(SYNTH_DIR)/pnr-$(1)) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(SYNTH_THREADS) $(6) > flow.log 2>&1; \
	  rc=$$?; echo $$(( $$(date +%s) - start )) > seconds; \
	  if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then tail -5 flow.log; \
	    echo "layout $(1): stopped at the limit of $(PNR_LIMIT) s: FAILED"; exit 1; \
	  elif [ $$rc -ne 0 ]; then tail -30 flow.log; echo "layout $(1): FAILED (exit $$rc)"; exit 1; fi
	@python3 $(CURDIR)/syn/pnr_table.py --check $(SYNTH_DIR) $(1)
	@rm -f $(SYNTH_DIR)/pnr-$(1)/results/asap7/$(2)/base/[1-5]_*.odb \
	  $(SYNTH_DIR)/pnr-$(1)/results/asap7/$(2)/base/6_1_*.odb $(SYNTH_DIR)/pnr-$(1)/results/asap7/$(2)/base/6_1_merged.gds
endef

$(addprefix pnr-,$(filter-out $(PNR_BLOCKED),$(SYNTH_UNITS)) $(PNR_PARTS)): pnr-%:
	$(call pnr_run,$*,$($*_SYN_TOP),$(SYNTH_DIR)/$*/$($*_SYN_TOP).v,$(or $($*_SYN_PORTS),unit),$(if $($*_SYN_PARTS),KKP_PARTS='$($*_SYN_PARTS)'),$(if $($*_SYN_PARTS),POST_SYNTH_TCL=$(CURDIR)/tools/pnr_keep_modules.tcl) $(PNR_STAGE),$($*_SYN_PARAMS))

# A block: through GDS, then its outline, pins and timing models
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	$(call pnr_run,$*,$(call part_module,$*),$(SYNTH_DIR)/$*/$(call part_module,$*).v,part,KKP_BLOCK=1,$(PNR_STAGE) generate_abstract,$($(call part_module,$*)_SYN_PARAMS))
	@for f in $(call part_module,$*).lef $(call part_module,$*)_WC.lib $(call part_module,$*)_BC.lib 6_final.gds; do \
	  test -s $(call block_folder,$*)/$$f || { echo "layout $*: no $$f of the block: FAILED"; exit 1; }; done

# The top of a unit laid out by blocks, from its netlist with the boxes'
# parameters checked and taken off
$(foreach u,$(PNR_BLOCKED),$(eval pnr-$(u): $(addprefix pnr-$(u).,$($(u)_SYN_PARTS))))
$(addprefix pnr-,$(PNR_BLOCKED)): pnr-%:
	@mkdir -p $(SYNTH_DIR)/$*.top
	@awk -v expect='$(foreach m,$($*_SYN_PARTS),$(m):$(subst $(space),$(comma),$(sort $($(m)_SYN_PARAMS))))' \
	  -f $(CURDIR)/syn/kkp_part_params.awk $(SYNTH_DIR)/$*.top/$($*_SYN_TOP).v > $(SYNTH_DIR)/$*.top/top.v || \
	  { echo "layout $*: blocks built with other parameters than their instances: FAILED"; exit 1; }
	$(call pnr_run,$*,$($*_SYN_TOP),$(SYNTH_DIR)/$*.top/top.v,unit,KKP_BLOCK_DIRS='$(foreach b,$(addprefix $*.,$($*_SYN_PARTS)),$(call block_folder,$(b)))' KKP_BLOCK_NAMES='$($*_SYN_PARTS)',$(PNR_STAGE),$($*_SYN_PARAMS))

# Every unit: synthesis, layout through GDS, and the table of results
pnr:
	@rc=0; \
	  $(MAKE) -k -j$(PNR_JOBS) $(addprefix synth-,$(PNR_SYNTH)) || rc=1; \
	  $(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || rc=1; \
	  python3 syn/pnr_table.py --check $(SYNTH_DIR) $(PNR_ROWS) > $(SYNTH_DIR)/pnr_table.txt || rc=1; \
	  cat $(SYNTH_DIR)/pnr_table.txt; exit $$rc

pnr-table:
	@python3 syn/pnr_table.py $(SYNTH_DIR) $(PNR_ROWS)
