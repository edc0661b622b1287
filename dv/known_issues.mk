# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# A write sent at once after an abort of a write, against the formatter rule,
# faults on its first sector: its gate rises while the aborted sectors' beats
# are still being consumed.
XFAIL += tb_wr_abort_next_large

# Test-plan cover points that no CI test reaches yet: a command of 256 sectors,
# six bauds in a cycle (a ratio near 0.75), an overrun from a formatter that
# holds releases, an APB access in the first pclk cycle after its reset, and a
# zone-table write while a command is outstanding.
COV_KNOWN_MISS += cov_count_256 cov_eq_count_6 cov_ld_count_6 cov_overrun
COV_KNOWN_MISS += cov_pclk_access_after cov_zone_write_busy
