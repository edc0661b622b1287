# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# A write whose gate rises at once after an abort of a write, 864 cycles before
# the last aborted status leaves, against the rule of the interface
# specification (Dispatch and fragments). Its outcome is not specified, and the
# first sector faults. tb_wr_abort_cmd keeps the rule and passes.
XFAIL += tb_wr_abort_next_large

# Test-plan cover points that no CI test reaches
COV_KNOWN_MISS :=
