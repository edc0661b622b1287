# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# A write sent at once after an abort of a write, against the formatter rule,
# faults on its first sector: its gate rises while the aborted sectors' beats
# are still being consumed.
XFAIL += tb_wr_abort_next_large

# Since the least-squares acquisition, the warm sector of the small build with
# an asperity over preamble bits 96 to 159 fails sync where SM2 should recover
# it. The model and the RTL agree, and the cause is not yet found.
XFAIL += tb_stats_small

# Test-plan cover points that no CI test reaches
COV_KNOWN_MISS :=
