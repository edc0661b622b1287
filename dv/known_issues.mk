# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# With the wider preamble-run threshold, an asperity over window 2 and a read
# gate leading the preamble by 8 bits let window 6, a quarter of which lies
# past the preamble, into the run. The step moves and the zero phase is 0.085
# baud from a bit centre against 0.06.
XFAIL += model_acq


# A write sent at once after an abort of a write faults on its first sector,
# because its gate rises while the aborted sectors' beats are still consumed.
# The specification gives no formatter rule for this case yet.
XFAIL += tb_wr_abort_next_large

# The equalizer takes taps and target from the zone port at its command's
# first baud, so a read whose gate falls early, with a read of another zone
# queued behind it, is equalized with the next command's entry.
XFAIL += tb_zone_short_large tb_zone_short_small
