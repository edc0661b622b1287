# =============================================================================
# flow_rules.mk : rules added to the stock flow's Makefile for a unit's layout
# =============================================================================

# The floorplan and global-route steps write their constraints beside their
# databases (2_1_floorplan.sdc, 5_1_grt.sdc), and the copies of the later
# steps depend on those files, but the flow's Makefile names no step that makes
# them. Read alone, it stops at "No rule to make target" on a clean folder. The
# two lines below say which step writes each file, as the flow's Makefile does
# for 1_synth.sdc and 4_cts.sdc. Read after the flow's Makefile, which sets
# RESULTS_DIR.
$(RESULTS_DIR)/2_1_floorplan.sdc: $(RESULTS_DIR)/2_1_floorplan.odb
$(RESULTS_DIR)/5_1_grt.sdc: $(RESULTS_DIR)/5_1_grt.odb
