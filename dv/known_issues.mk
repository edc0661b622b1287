# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# A write whose gate rises at once after an abort of a write, 864 cycles before
# the last aborted status leaves, against the rule of the interface
# specification (Dispatch and fragments). Its outcome is not specified, and the
# first sector faults. tb_wr_abort_cmd keeps the rule and passes.
XFAIL += tb_wr_abort_next_large

# A read gate that falls 64 bits into the preamble, followed by a read at
# another step taken four cycles before its gate and 47 (large) or 32 (small)
# cycles after the fall: the next fragment starts while the estimator still
# holds the cut fragment's step for its loads, so its window grid and basis
# increment start on that step (a_zone_own fires), the soft detector's
# checker finds the fragments closer than its latency, and every stream from
# the front end on differs from the model. The large build fails the second
# read with 293 unsatisfied checks. With the same step for both reads the
# streams still differ and the soft detector's checker fires, though the
# second read returns its sector, so the zone step is not the only cause.
XFAIL += tb_rgate_drop_pre_large tb_rgate_drop_pre_small

# Reads placed to the cycle after a read gate cut in its preamble. The soft
# detector's checker finds fragment starts closer than its latency, the
# timing-recovery checkers fire (a_zone_own, a_est_in_time) and every stream
# from the front end on differs from the model. In tb_cut_pre_large the read
# of zone 6 taken ten cycles before its gate, 32 cycles after a cut at bit 127,
# fails with 483 unsatisfied checks. In tb_cut_run the equalizer's command
# queue overflows in both builds, and in the large build the sector buffer's
# sync-outcome queue overflows and the read four cycles after each run of
# three fails with sync_fail. A status word then never comes, so the watchdog
# ends the run. The model's streams rest on the same assumption that a
# fragment outlasts its processing, so they differ as well.
XFAIL += tb_cut_pre_large tb_cut_pre_small tb_cut_run_large tb_cut_run_small
XFAIL += tb_cut_large_long tb_cut_small_long

# A ZONE_CMD write (operation 0) with a reset of clk asserted 37 to 47 clk
# cycles after its setup edge, while pready is still low, completes with
# pslverr low. The interface specification (Reset of clk alone) has every
# access in flight when rst_n falls complete with pslverr. From cycle 33 on
# the entry reads back with the written value, so these resets come after the
# clk side has stored it, while its answer crosses back to pclk. Resets in
# cycles 1 to 36 complete with pslverr, and every entry reads not valid after
# each reset.
XFAIL += ctrl_zone_rst

# Test-plan cover points that no CI test reaches
COV_KNOWN_MISS :=
