# =============================================================================
# known_issues.mk : tests that fail today, each with its reason
# =============================================================================

# A write whose gate rises at once after an abort of a write, 864 cycles before
# the last aborted status leaves, against the rule of the interface
# specification (Dispatch and fragments). Its outcome is not specified, and the
# first sector faults. tb_wr_abort_cmd keeps the rule and passes.
XFAIL += tb_wr_abort_next_large

# The warm sector of the small build with an asperity over preamble bits 96 to
# 159 expects recovery from SM2, but in this noise realization SM2 is decided
# with four errors, over the threshold of two, so the sector fails sync as the
# specification says. The timing loop stays locked. The case's stimulus must
# be changed to one that reaches SM2 within the threshold. The sector failed
# sync with the seeds 211, 221, 223, 227, 229, 233, 239 and 241 at 24 dB, with
# the asperity at preamble bits 112 to 159 and 124 to 159, and at 128 to 159
# with 4 Vpk, and is recovered at 25, 26, 27 and 30 dB. tb_stats_sm2_small
# takes the case at 26 dB.
XFAIL += tb_stats_small

# The control unit testbench instantiates kkp_ctrl without the block's reset
# values, so the configuration and servo registers read zero after power-up
# and after a clk reset, where the register table of the interface
# specification (Registers) gives non-zero values.
XFAIL += ctrl_regs

# rd_gate and wr_gate rising at the same clk edge with no command are counted
# once in ERR_GATE [15:0], where the interface specification (Dispatch and
# fragments) counts each edge. Four such pairs read 4 for 8, and two with
# servo_gate as well read 2 for 4. The servo half counts right.
XFAIL += tb_gate_pair_large tb_gate_pair_small

# Test-plan cover points that no CI test reaches
COV_KNOWN_MISS :=
