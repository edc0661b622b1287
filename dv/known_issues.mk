# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# A write whose gate rises at once after an abort of a write, 864 cycles before
# the last aborted status leaves, against the rule of the interface
# specification (Dispatch and fragments). Its outcome is not specified, and the
# first sector faults. tb_wr_abort_cmd keeps the rule and passes.
XFAIL += tb_wr_abort_next_large

# A read whose capture starts with every slot held takes the slot of a
# newest sector cut short (Kokopu-RDC Interface Specification, Status order).
# The sector buffer reports the new sector as overrun and decodes the cut one.
XFAIL += tb_reclaim_split_large tb_reclaim_split_small
XFAIL += tb_reclaim_abort_large tb_reclaim_abort_small

# A keep or avg read cut short and followed at once by a whole read is
# decoded where it must be displaced, and the keep read enters the store, so
# the avg retry of its LBA combines a read that must not be there.
XFAIL += tb_reclaim_keep_large tb_reclaim_keep_small
XFAIL += tb_reclaim_avg_large tb_reclaim_avg_small

# A cut sector decoding, runs of cut sectors, a held formatter and reads after
# a clk reset: wherever every slot is held and the newest sector is cut short,
# the new sector is reported as overrun in place of the cut one.
XFAIL += tb_reclaim_decode_small tb_reclaim_run48_large tb_reclaim_run48_small
XFAIL += tb_reclaim_formatter_large tb_reclaim_formatter_small
XFAIL += tb_reclaim_rst1_small tb_reclaim_rst6_small tb_reclaim_rst16_small

# Test-plan cover points that no CI test reaches
COV_KNOWN_MISS :=
