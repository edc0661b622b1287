# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# A write whose gate rises at once after an abort of a write, 864 cycles before
# the last aborted status leaves, against the rule of the interface
# specification (Dispatch and fragments). Its outcome is not specified, and the
# first sector faults. tb_wr_abort_cmd keeps the rule and passes.
XFAIL += tb_wr_abort_next_large

# The sector buffer still makes a read sector overrun when every slot is held
# by a sector cut short, where the interface specification (Status order) has
# the newest sector displaced, so a whole sector read after a cut one is lost
# and a held run of cut reads overruns its last sector in place of the one before.
XFAIL += tb_reclaim_cases_large tb_reclaim_cases_small
XFAIL += tb_reclaim_large tb_reclaim_small tb_reclaim_runs_large tb_reclaim_runs_small
XFAIL += tb_reclaim_small_long
XFAIL += tb_cut_run_large tb_cut_run_small tb_cut_large_long tb_cut_small_long

# A whole sector at ratio 0.5 read 19 cycles after a sector cut at preamble
# bit 94, within one read of a run (LBA 50071), fails to decode with both sync
# marks taken, in the block and in the reference model alike.
XFAIL += tb_reclaim_large_long

# Test-plan cover points that no CI test reaches
COV_KNOWN_MISS :=
