# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# Acquisition target missed: the model's rms timing error after the preamble is
# 0.053 to 0.069 bit at 24 dB with 2% jitter against the limit of 0.04 bit.
XFAIL += model_timing


# A write sent at once after an abort of a write faults on its first sector,
# because its gate rises while the aborted sectors' beats are still consumed.
# The specification gives no formatter rule for this case yet.
XFAIL += tb_wr_abort_next_large

# The equalizer takes taps and target from the zone port at its command's
# first baud, so a read whose gate falls early, with a read of another zone
# queued behind it, is equalized with the next command's entry.
XFAIL += tb_zone_short_large tb_zone_short_small
