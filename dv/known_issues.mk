# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# A write whose gate rises at once after an abort of a write, 864 cycles before
# the last aborted status leaves, against the rule of the interface
# specification (Dispatch and fragments). Its outcome is not specified, and the
# first sector faults. tb_wr_abort_cmd keeps the rule and passes.
XFAIL += tb_wr_abort_next_large

# A whole sector at ratio 0.5 read 19 cycles after a sector cut at preamble
# bit 94 (LBA 50071) fails in the block and in the reference model alike. Its
# preamble frequency estimate takes window 1, at the preamble's leading edge,
# and drops window 8 as the outlier, so the loop starts 0.2% off frequency
# with no warm start (the cut sector had no sync mark) and slips at bit 669.
XFAIL += tb_reclaim_large_long

# Test-plan cover points that no CI test reaches
COV_KNOWN_MISS :=
