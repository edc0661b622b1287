# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# A write sent at once after an abort of a write, against the formatter rule,
# faults on its first sector: its gate rises while the aborted sectors' beats
# are still being consumed.
XFAIL += tb_wr_abort_next_large

# Test-plan cover points that no CI test reaches
COV_KNOWN_MISS :=
