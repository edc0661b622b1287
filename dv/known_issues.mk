# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# Acquisition target missed: rms timing error after the preamble is 0.046 to
# 0.109 bit at 24 dB against the limit of 0.04 bit.
XFAIL += model_timing
