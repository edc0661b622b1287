# =============================================================================
# tests.mk : top-level tests on the reference model
# =============================================================================

# Model sources as the model's own fragment lists them
TB_MODEL_C  = $(or $(MODEL_SRC),$(sort $(wildcard dv/model/kkp_*.c)))
TB_CASES   := dv/tests/cases
TB_SMALL_G := -G READERS=1 -G LANES=4 -G SLOTS=2

# tb_test NAME, BUILD (large or small), CASE, SEED, EXTRA PLUSARGS
define tb_test
TESTS += $(1)
$(1)_F    := dv/tb/tb_$(2).f
$(1)_TOP  := tb_kkp_top
$(1)_DUT  := kkp_top
$(1)_C     = $$(TB_MODEL_C)
$(1)_ARGS := $(if $(filter small,$(2)),$$(TB_SMALL_G)) +setup=$$(TB_CASES)/tb_setup.cmd +case=$$(TB_CASES)/$(3).cmd +tbseed=$(4) $(5)
$(1)_SEED := $(4)
endef

# -----------------------------------------------------------------------------
# Sectors at the nominal channel
# -----------------------------------------------------------------------------
$(eval $(call tb_test,tb_single_large,large,tb_single,1))
$(eval $(call tb_test,tb_single_small,small,tb_single,2))
$(eval $(call tb_test,tb_b2b4_large,large,tb_b2b4,3))
$(eval $(call tb_test,tb_b2b4_small,small,tb_b2b4,4))
$(eval $(call tb_test,tb_b2b32_large_long,large,tb_b2b32,5,+stall=200000 +release_check))
$(eval $(call tb_test,tb_b2b32_small_long,small,tb_b2b32,6,+stall=200000 +release_check))
$(eval $(call tb_test,tb_rand_seed1_large,large,tb_rand_seed1,11))
$(eval $(call tb_test,tb_rand_seed2_small,small,tb_rand_seed2,12))
$(eval $(call tb_test,tb_rand_seed3_large,large,tb_rand_seed3,13,+bp_rdata=50 +bp_stat=30))

# At high SNR every user bit written comes back
$(eval $(call tb_test,tb_highsnr_large,large,tb_highsnr,14,+writeback))
$(eval $(call tb_test,tb_highsnr_small,small,tb_highsnr,15,+writeback))

# -----------------------------------------------------------------------------
# Split sectors, impairments and illegal commands
# -----------------------------------------------------------------------------
$(eval $(call tb_test,tb_split_large,large,tb_split,21))
$(eval $(call tb_test,tb_split_small,small,tb_split,22))
$(eval $(call tb_test,tb_split9_large,large,tb_split9,28))
$(eval $(call tb_test,tb_split32_large_long,large,tb_split32,23,+stall=200000 +release_check))
$(eval $(call tb_test,tb_split32_small_long,small,tb_split32,29,+stall=200000 +release_check))
$(eval $(call tb_test,tb_rgate_drop_large,large,tb_rgate_drop,24))
$(eval $(call tb_test,tb_rgate_drop_small,small,tb_rgate_drop,35))
# A read gate that falls in the preamble, then a read at another step soon after
$(eval $(call tb_test,tb_rgate_drop_pre_large,large,tb_rgate_drop_pre,445,+need_take=1))
$(eval $(call tb_test,tb_rgate_drop_pre_small,small,tb_rgate_drop_pre,446,+need_take=1))
# Reads cut in their preambles, each followed by a read placed to the cycle
# after the fall, and runs of cut reads and one-cycle fragments
$(eval $(call tb_test,tb_cut_pre_large,large,tb_cut_pre,447))
$(eval $(call tb_test,tb_cut_pre_small,small,tb_cut_pre,448))
$(eval $(call tb_test,tb_cut_run_large,large,tb_cut_run,449))
$(eval $(call tb_test,tb_cut_run_small,small,tb_cut_run,450))
# One-cycle and bit-8 cuts at both SKEW extremes and ratios 0.5 and 0.75,
# each run followed by a read at the least gap to the same and to the other
# zone (large build only, the small build has one reader)
$(eval $(call tb_test,tb_cut_skew_large,large,tb_cut_skew,453,+need_skew_block=6))
$(eval $(call tb_test,tb_cut_large_long,large,tb_cut_long,451,+max_cycles=4000000))
$(eval $(call tb_test,tb_cut_small_long,small,tb_cut_long,452,+max_cycles=6000000))
tb_cut_large_long_TIMEOUT := 3600
tb_cut_small_long_TIMEOUT := 3600
# Whole sectors read right after sectors cut short, each sector's outcome
# held to the slot account of the ports, with m_rdata and m_stat always
# ready: the directed cases, then episodes of a whole sector, one to SLOTS + 1
# cut sectors and a whole sector, and runs of 2 to 16 sectors cut by chance
TB_SLOT := +bp_rdata=100 +bp_stat=100 +stall=30000
$(eval $(call tb_test,tb_reclaim_cases_large,large,tb_reclaim_cases_large,471,$(TB_SLOT) +slot_need=1))
$(eval $(call tb_test,tb_reclaim_cases_small,small,tb_reclaim_cases_small,472,$(TB_SLOT) +slot_need=4))
$(eval $(call tb_test,tb_reclaim_large,large,tb_reclaim_large,473,$(TB_SLOT) +slot_need=4 +slot_bands))
$(eval $(call tb_test,tb_reclaim_small,small,tb_reclaim_small,474,$(TB_SLOT) +slot_need=4 +slot_bands))
$(eval $(call tb_test,tb_reclaim_runs_large,large,tb_reclaim_runs_large,475,$(TB_SLOT) +slot_need=4))
$(eval $(call tb_test,tb_reclaim_runs_small,small,tb_reclaim_runs_small,476,$(TB_SLOT) +slot_need=4))
$(eval $(call tb_test,tb_reclaim_large_long,large,tb_reclaim_long_large,477,$(TB_SLOT) +slot_need=20 +slot_bands +max_cycles=6000000))
$(eval $(call tb_test,tb_reclaim_small_long,small,tb_reclaim_long_small,478,$(TB_SLOT) +slot_need=20 +slot_bands +max_cycles=12000000))
tb_reclaim_large_long_TIMEOUT := 3600
tb_reclaim_small_long_TIMEOUT := 3600
$(eval $(call tb_test,tb_asperity_sm1_large,large,tb_asperity_sm1,25))
$(eval $(call tb_test,tb_asperity_sm1_small,small,tb_asperity_sm1,36))
$(eval $(call tb_test,tb_illegal_read_large,large,tb_illegal_read,26))
$(eval $(call tb_test,tb_illegal_read_small,small,tb_illegal_read,27))

# -----------------------------------------------------------------------------
# Reset of one clock domain in mid-traffic
# -----------------------------------------------------------------------------
# The clk reset falls in the second sector's capture, with the first still
# being decoded or released; the pclk reset falls at the same point.
$(eval $(call tb_test,tb_rst_clk_large,large,tb_rst_traffic,31,+rst_clk_at=6300 +case2=$(TB_CASES)/tb_rst_after.cmd +need_reset_gate=1 +need_reset_older=1))
$(eval $(call tb_test,tb_rst_clk_small,small,tb_rst_traffic,32,+rst_clk_at=11500 +case2=$(TB_CASES)/tb_rst_after.cmd +need_reset_gate=1 +need_reset_older=1))
$(eval $(call tb_test,tb_rst_pclk_large,large,tb_rst_traffic,33,+rst_pclk_at=6300 +need_reset_gate=1 +need_reset_older=1))
$(eval $(call tb_test,tb_rst_pclk_small,small,tb_rst_traffic,34,+rst_pclk_at=11500 +need_reset_gate=1 +need_reset_older=1))

# -----------------------------------------------------------------------------
# Servo wedges
# -----------------------------------------------------------------------------
# Every servo word is compared with the model, and each one whose mark was
# found must leave within 48 cycles of its last burst sample. The sweep also
# holds the PES to 0.1 track of the true position at the nominal channel.
$(eval $(call tb_test,tb_servo_sweep_large,large,tb_servo_sweep,41,+servo_min=30 +servo_low=4 +servo_sure=16 +pes_error=0.1))
$(eval $(call tb_test,tb_servo_sweep_small,small,tb_servo_sweep,42,+servo_min=30 +servo_low=4 +servo_sure=16 +pes_error=0.1))
$(eval $(call tb_test,tb_servo_nomark_large,large,tb_servo_nomark,43,+servo_min=5 +servo_missing=1 +servo_sure=3))
$(eval $(call tb_test,tb_servo_nomark_small,small,tb_servo_nomark,44,+servo_min=5 +servo_missing=1 +servo_sure=3))
$(eval $(call tb_test,tb_servo_lowconf_large,large,tb_servo_lowconf,45,+servo_min=8 +servo_low=4 +servo_sure=3))
$(eval $(call tb_test,tb_servo_lowconf_small,small,tb_servo_lowconf,46,+servo_min=8 +servo_low=4 +servo_sure=3))
$(eval $(call tb_test,tb_servo_bp_large,large,tb_servo_bp,47,+servo_min=20 +bp_servo=30))
$(eval $(call tb_test,tb_servo_bp_small,small,tb_servo_bp,48,+servo_min=20 +bp_servo=30))
$(eval $(call tb_test,tb_servo_dr7_large,large,tb_servo_dr7,49,+servo_min=1 +servo_take=2 +servo_inside=1 +need_servo_behind=8))
$(eval $(call tb_test,tb_servo_dr7_small,small,tb_servo_dr7,50,+servo_min=1 +servo_take=2 +servo_inside=1 +need_servo_behind=8))
$(eval $(call tb_test,tb_servo_split_large,large,tb_servo_split,51,+servo_min=5 +servo_inside=4 +bp_servo=60))
$(eval $(call tb_test,tb_servo_split_small,small,tb_servo_split,52,+servo_min=5 +servo_inside=4 +bp_servo=60))
$(eval $(call tb_test,tb_servo_format_large,large,tb_servo_format,63,+servo_min=6 +servo_missing=2 +servo_sure=3))
$(eval $(call tb_test,tb_servo_format_small,small,tb_servo_format,64,+servo_min=6 +servo_missing=2 +servo_sure=3))
$(eval $(call tb_test,tb_servo_zone_large,large,tb_servo_zone,65,+servo_min=6 +servo_sure=6 +pes_error=0.1))
$(eval $(call tb_test,tb_servo_zone_small,small,tb_servo_zone,66,+servo_min=6 +servo_sure=6 +pes_error=0.1))
$(eval $(call tb_test,tb_servo_write_large,large,tb_servo_write,61,+servo_min=3 +servo_inside=3))
$(eval $(call tb_test,tb_servo_write_small,small,tb_servo_write,62,+servo_min=3 +servo_inside=3))
$(eval $(call tb_test,tb_servo_b2b32_large_long,large,tb_servo_b2b32,53,+servo_min=32 +servo_inside=32 +stall=200000))
$(eval $(call tb_test,tb_servo_b2b32_small_long,small,tb_servo_b2b32,54,+servo_min=32 +servo_inside=32 +stall=200000))
$(eval $(call tb_test,tb_servo_latency_large,large,tb_servo_latency,55,+servo_min=7))
$(eval $(call tb_test,tb_servo_latency_small,small,tb_servo_latency,56,+servo_min=7))

# m_servo held until the third gate has found two results waiting, so that
# its command is taken late, and servo gates with no command waiting, each
# followed by a check of ERR_GATE and IRQ_STAT.GATE
$(eval $(call tb_test,tb_servo_late_large,large,tb_servo_late,67,+servo_min=4 +servo_hold=3 +servo_late=1 +check_gate_errors))
$(eval $(call tb_test,tb_servo_late_small,small,tb_servo_late,68,+servo_min=4 +servo_hold=3 +servo_late=1 +check_gate_errors))
$(eval $(call tb_test,tb_servo_late2_large,large,tb_servo_late2,71,+servo_min=4 +servo_hold=4 +servo_late=2 +check_gate_errors +gate_ignored=1 +servo_extra_gate))
$(eval $(call tb_test,tb_servo_late2_small,small,tb_servo_late2,72,+servo_min=4 +servo_hold=4 +servo_late=2 +check_gate_errors +gate_ignored=1 +servo_extra_gate))
$(eval $(call tb_test,tb_servo_stray_large,large,tb_servo_stray,69,+servo_min=1 +stray_servo_at=100 +check_gate_errors))
$(eval $(call tb_test,tb_servo_stray_small,small,tb_servo_stray,70,+servo_min=1 +stray_servo_at=100 +check_gate_errors))

# The clk reset falls 40 cycles into the first wedge, in its preamble and
# mark, and the next episode offers a servo command in the first cycle after
$(eval $(call tb_test,tb_servo_rst_large,large,tb_servo_rst,57,+rst_clk_at=1000000000 +rst_clk_wedge=40 +case2=$(TB_CASES)/tb_servo_rst_after.cmd +servo_min=2 +need_servo_cut=1))
$(eval $(call tb_test,tb_servo_rst_small,small,tb_servo_rst,58,+rst_clk_at=1000000000 +rst_clk_wedge=40 +case2=$(TB_CASES)/tb_servo_rst_after.cmd +servo_min=2 +need_servo_cut=1))

# The clk reset falls after burst D and before the word is due, in the PES
# pipeline (burst D ends near cycle 128 of the wedge in the large build and
# 256 in the small one)
$(eval $(call tb_test,tb_servo_rst_pipe_large,large,tb_servo_rst,59,+rst_clk_at=1000000000 +rst_clk_wedge=145 +case2=$(TB_CASES)/tb_servo_rst_after.cmd +servo_min=2 +need_servo_cut=1 +need_servo_after_d=1))
$(eval $(call tb_test,tb_servo_rst_pipe_small,small,tb_servo_rst,60,+rst_clk_at=1000000000 +rst_clk_wedge=275 +case2=$(TB_CASES)/tb_servo_rst_after.cmd +servo_min=2 +need_servo_cut=1 +need_servo_after_d=1))

# -----------------------------------------------------------------------------
# Write path at the top level
# -----------------------------------------------------------------------------
# Every NRZ word, precompensation code and status word against the model,
# with the formatter offering beats in 60% of cycles and the serializer
# taking words ahead of the medium at random.
$(eval $(call tb_test,tb_wr_32_large,large,tb_wr_32,41,+bp_wdata=60 +bp_nrz=50))
$(eval $(call tb_test,tb_wr_32_small,small,tb_wr_32,42,+bp_wdata=60 +bp_nrz=50))

# Write data at the latest lead the specification allows, and one cycle
# later, with a serializer that takes a word in every cycle of the gate
$(eval $(call tb_test,tb_wr_lead_large,large,tb_wr_lead,45,+nrz_full +late_lead=-17))
$(eval $(call tb_test,tb_wr_lead_small,small,tb_wr_lead,46,+nrz_full +late_lead=-17))
$(eval $(call tb_test,tb_wr_late_large,large,tb_wr_late,47,+nrz_full +late_lead=-18))
$(eval $(call tb_test,tb_wr_late_small,small,tb_wr_late,48,+nrz_full +late_lead=-18))

# The same lead with a serializer ready in every cycle, before the gate too,
# and the command taken about 30 cycles (60 in the small build) ahead of the
# gate, then four cycles ahead, and a serializer ready only from the cycle
# after the gate is seen high with the command taken long before. Each holds
# the command, the first beat, the beats after it and the serializer to the
# intended edges at the ports.
TB_E0 := +lead_ports +late_lead=-17 +nrz_keep
$(eval $(call tb_test,tb_wr_lead_e0_large,large,tb_wr_lead_e0,81,$(TB_E0) +nrz_always))
$(eval $(call tb_test,tb_wr_lead_e0_small,small,tb_wr_lead_e0,82,$(TB_E0) +nrz_always))
$(eval $(call tb_test,tb_wr_late_e0_large,large,tb_wr_late_e0,83,+lead_ports +late_lead=-18 +nrz_always))
$(eval $(call tb_test,tb_wr_late_e0_small,small,tb_wr_late_e0,84,+lead_ports +late_lead=-18 +nrz_always))
$(eval $(call tb_test,tb_wr_lead_e0_cmd4_large,large,tb_wr_lead_e0_cmd4_large,85,$(TB_E0) +nrz_always +cmd_lead=4))
$(eval $(call tb_test,tb_wr_lead_e0_cmd4_small,small,tb_wr_lead_e0_cmd4_small,86,$(TB_E0) +nrz_always +cmd_lead=4))
$(eval $(call tb_test,tb_wr_lead_e0_gate_large,large,tb_wr_lead_e0_gate,87,$(TB_E0) +nrz_gate))
$(eval $(call tb_test,tb_wr_lead_e0_gate_small,small,tb_wr_lead_e0_gate,88,$(TB_E0) +nrz_gate))

# Abort and timeout in the middle of a write, illegal writes, and reads and
# writes interleaved
$(eval $(call tb_test,tb_wr_abort_large,large,tb_wr_abort,49,+writeback +loopback=4 +bp_wdata=80 +bp_nrz=50))
$(eval $(call tb_test,tb_wr_abort_small,small,tb_wr_abort,50,+writeback +loopback=4 +bp_wdata=80 +bp_nrz=50))
$(eval $(call tb_test,tb_wr_abort_next_large,large,tb_wr_abort_next,57,+writeback +loopback=2 +bp_wdata=80 +bp_nrz=50))
$(eval $(call tb_test,tb_wr_timeout_large,large,tb_wr_timeout,51,+writeback +loopback=2))
$(eval $(call tb_test,tb_wr_timeout_small,small,tb_wr_timeout,52,+writeback +loopback=2))
$(eval $(call tb_test,tb_wr_illegal_large,large,tb_wr_illegal,53,+writeback +loopback=5 +bp_wdata=50))
$(eval $(call tb_test,tb_wr_illegal_small,small,tb_wr_illegal,54,+writeback +loopback=5 +bp_wdata=50))
$(eval $(call tb_test,tb_wr_mixed_large,large,tb_wr_mixed,55,+loopback=1 +bp_wdata=70 +bp_nrz=50))
$(eval $(call tb_test,tb_wr_mixed_small,small,tb_wr_mixed,56,+loopback=1 +bp_wdata=70 +bp_nrz=50))

# A reset of clk and a reset of pclk in the second sector of a write, each
# followed by an access in the first cycle after it
$(eval $(call tb_test,tb_wr_rst_clk_large,large,tb_wr_rst,58,+writeback +loopback=2 +rst_clk_at=7000 +case2=$(TB_CASES)/tb_wr_rst_after.cmd +need_reset_gate=1))
$(eval $(call tb_test,tb_wr_rst_clk_small,small,tb_wr_rst,59,+writeback +loopback=2 +rst_clk_at=14000 +case2=$(TB_CASES)/tb_wr_rst_after.cmd +need_reset_gate=1))
$(eval $(call tb_test,tb_wr_rst_pclk_large,large,tb_wr_rst,60,+writeback +loopback=4 +rst_pclk_at=7000 +need_reset_gate=1))
$(eval $(call tb_test,tb_wr_rst_pclk_small,small,tb_wr_rst,61,+writeback +loopback=4 +rst_pclk_at=14000 +need_reset_gate=1))

# Loopback at high SNR: the block's NRZ words go through the channel model
# and every user bit must come back
$(eval $(call tb_test,tb_loop_split_large,large,tb_loop_split,43,+writeback +loopback=5 +bp_wdata=70 +bp_nrz=40))
$(eval $(call tb_test,tb_loop_split_small,small,tb_loop_split,44,+writeback +loopback=5 +bp_wdata=70 +bp_nrz=40))
$(eval $(call tb_test,tb_loop_32_large_long,large,tb_loop_32,66,+writeback +loopback=33 +bp_wdata=70 +bp_nrz=40 +stall=200000))
$(eval $(call tb_test,tb_loop_32_small_long,small,tb_loop_32,67,+writeback +loopback=33 +bp_wdata=70 +bp_nrz=40 +stall=200000))
tb_loop_32_large_long_TIMEOUT := 3600
tb_loop_32_small_long_TIMEOUT := 3600

# -----------------------------------------------------------------------------
# Statistics
# -----------------------------------------------------------------------------
$(eval $(call tb_test,tb_stats_large,large,tb_stats,62,+bp_stat=60))
$(eval $(call tb_test,tb_stats_small,small,tb_stats,63,+bp_stat=60))
# The warm small-build sector recovered from SM2 within its threshold
$(eval $(call tb_test,tb_stats_sm2_small,small,tb_stats_sm2,63,+bp_stat=60))

# -----------------------------------------------------------------------------
# Zone load
# -----------------------------------------------------------------------------
# A read whose gate falls early, with a read of another zone queued behind it
$(eval $(call tb_test,tb_zone_short_large,large,tb_zone_short,64))
$(eval $(call tb_test,tb_zone_short_small,small,tb_zone_short,65))
# The same with the next zone at another step, which the control unit may load
# while the first fragment's estimate is still in computation
$(eval $(call tb_test,tb_zone_short_step_large,large,tb_zone_short_step,66))
$(eval $(call tb_test,tb_zone_short_step_small,small,tb_zone_short_step,67))

# Reads taken 4 to 40 cycles before their first gate, each after a command at
# another step, read back from the block's NRZ, at each disk speed
$(eval $(call tb_test,tb_zone_take_slow_large,large,tb_zone_take_slow,431,+writeback +loopback=11 +need_take=11))
$(eval $(call tb_test,tb_zone_take_slow_small,small,tb_zone_take_slow,432,+writeback +loopback=11 +need_take=11))
$(eval $(call tb_test,tb_zone_take_nominal_large,large,tb_zone_take_nominal,433,+writeback +loopback=11 +need_take=11))
$(eval $(call tb_test,tb_zone_take_nominal_small,small,tb_zone_take_nominal,434,+writeback +loopback=11 +need_take=11))
$(eval $(call tb_test,tb_zone_take_fast_large,large,tb_zone_take_fast,435,+writeback +loopback=11 +need_take=11))
$(eval $(call tb_test,tb_zone_take_fast_small,small,tb_zone_take_fast,436,+writeback +loopback=11 +need_take=11))
# Reads taken 4 cycles before their gate at once after a zone write that
# changes the step of their entry
$(eval $(call tb_test,tb_zone_take_load_large,large,tb_zone_take_load,443,+writeback +loopback=3 +need_take=3 +need_take_load=3 +cmd_gap=0 +zone_unchecked))
$(eval $(call tb_test,tb_zone_take_load_small,small,tb_zone_take_load,444,+writeback +loopback=3 +need_take=3 +need_take_load=3 +cmd_gap=0 +zone_unchecked))
# The same, each read the first command after a reset of clk
$(eval $(call tb_test,tb_zone_take_rst_slow_large,large,tb_zone_take_rst_slow,437,+writeback +need_take=11))
$(eval $(call tb_test,tb_zone_take_rst_slow_small,small,tb_zone_take_rst_slow,438,+writeback +need_take=11))
$(eval $(call tb_test,tb_zone_take_rst_nominal_large,large,tb_zone_take_rst_nominal,439,+writeback +need_take=11))
$(eval $(call tb_test,tb_zone_take_rst_nominal_small,small,tb_zone_take_rst_nominal,440,+writeback +need_take=11))
$(eval $(call tb_test,tb_zone_take_rst_fast_large,large,tb_zone_take_rst_fast,441,+writeback +need_take=11))
$(eval $(call tb_test,tb_zone_take_rst_fast_small,small,tb_zone_take_rst_fast,442,+writeback +need_take=11))

# -----------------------------------------------------------------------------
# Global iterations and the scheduler
# -----------------------------------------------------------------------------
# Release bound with hard sectors: 8 sectors in CI, 32 with one in ten hard
# outside it. Every sector's release time is printed in sector times.
$(eval $(call tb_test,tb_sched_release_large,large,tb_sched_release,41,+release_check +release_print))
$(eval $(call tb_test,tb_sched_release_small,small,tb_sched_release,42,+release_check +release_print))
$(eval $(call tb_test,tb_sched_release32_large_long,large,tb_sched_release32,43,+stall=200000 +release_check +release_print))
$(eval $(call tb_test,tb_sched_release32_small_long,small,tb_sched_release32,44,+stall=200000 +release_check +release_print))

# Every test below fails unless its case was reached (the need_* counts). The
# small build's two slots pull an older sector's deadline in whenever a
# younger one is captured, so its variants place the younger sector 16,000
# bits behind or drop its gate early, with case files of their own.

# A younger sector ready while an older one still iterates
$(eval $(call tb_test,tb_sched_younger_large,large,tb_sched_younger,45,+release_check +need_beside=1))
$(eval $(call tb_test,tb_sched_younger_small,small,tb_sched_younger_small,46,+release_check +need_beside=1 +sched_trace))

# A younger decoder pass abandoned for an older sector and restarted from its
# slot
$(eval $(call tb_test,tb_sched_abort_large,large,tb_sched_abort,59,+need_abort=1 +sched_trace))
$(eval $(call tb_test,tb_sched_abort_small,small,tb_sched_abort_small,60,+need_abort=1 +sched_trace))

# A preemption due during a write-out is held off, and the younger sector's
# next pass reads channel LLRs (bit-true compare of every later pass)
$(eval $(call tb_test,tb_sched_preempt_wo_large,large,tb_sched_preempt_wo,47,+need_preempt_wo=1 +sched_trace))
$(eval $(call tb_test,tb_sched_preempt_wo_small,small,tb_sched_preempt_wo_small,48,+need_preempt_wo=1 +sched_trace))

# Split read with hard sectors iterating at the split
$(eval $(call tb_test,tb_sched_split_large,large,tb_sched_split,49,+release_check +need_split_busy=1))
$(eval $(call tb_test,tb_sched_split_small,small,tb_sched_split_small,50,+release_check +need_split_busy=1))

# A run of failing sectors fills the buffer
$(eval $(call tb_test,tb_sched_fill_large,large,tb_sched_fill,51,+release_check +release_print +need_fill=1))
$(eval $(call tb_test,tb_sched_fill_small,small,tb_sched_fill,52,+release_check +release_print +need_fill=1))

# Read gate drop while earlier sectors iterate, and a clk reset with a
# decoder pass and an iterative pass running, then an access in the first
# cycle after it. The small build's reset test shares the abort stimulus.
$(eval $(call tb_test,tb_sched_rgate_large,large,tb_sched_rgate,53,+need_drop_busy=1))
$(eval $(call tb_test,tb_sched_rgate_small,small,tb_sched_rgate_small,54,+need_drop_busy=1 +sched_trace))
$(eval $(call tb_test,tb_sched_rst_large,large,tb_sched_rst,55,+rst_clk_at=3000 +rst_need_passes=2 +case2=$(TB_CASES)/tb_rst_after.cmd))
$(eval $(call tb_test,tb_sched_rst_small,small,tb_sched_abort_small,56,+rst_clk_at=20700 +rst_need_passes=2 +sched_trace +case2=$(TB_CASES)/tb_rst_after.cmd))

# A sector forced before its first decoder pass releases 512 zero beats and a
# failed status with the forced flag, in order. The small build's pulled-in
# deadline (at least 8,824 cycles) always fits a first pass, so the case is
# large-build only.
$(eval $(call tb_test,tb_sched_forced0_large,large,tb_sched_forced0,61,+need_forced0=1 +sched_trace +release_print))

# Early stop: sectors that converge at the first pass report one iteration
$(eval $(call tb_test,tb_sched_early_large,large,tb_sched_early,57))
$(eval $(call tb_test,tb_sched_early_small,small,tb_sched_early,58))

# -----------------------------------------------------------------------------
# Testbench build in Verilator, for coverage
# -----------------------------------------------------------------------------
# The RTL is linted on its own, so warnings here do not stop the build.
TB_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_kkp_top -j 4 \
               -O2 -CFLAGS -O2

# The model is C and is built apart, because Verilator compiles listed .c
# files as C++.
TB_VL_MODEL_O = $(patsubst dv/model/%.c,$(BUILD)/tb/verilator/model/%.o,$(TB_MODEL_C))

$(BUILD)/tb/verilator/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	$(CC) -std=gnu11 -O2 -fPIC -Idv/model -c $< -o $@

$(BUILD)/tb/verilator/model/libkkp_model.a: $(TB_VL_MODEL_O)
	rm -f $@ && ar rcs $@ $^

tb-verilate-%: $(BUILD)/tb/verilator/model/libkkp_model.a
	@mkdir -p $(BUILD)/tb/verilator/$*
	$(VERILATOR) $(TB_VL_FLAGS) $(if $(filter small,$*),-GREADERS=1 -GLANES=4 -GSLOTS=2) \
	  -Mdir $(BUILD)/tb/verilator/$* -F dv/tb/tb_$*.f $(abspath $<) -LDFLAGS -lm -o tb_kkp_top \
	  > $(BUILD)/tb/verilator/$*/build.log 2>&1 || (tail -40 $(BUILD)/tb/verilator/$*/build.log; exit 1)
	@echo "tb-verilate $*: built $(BUILD)/tb/verilator/$*/tb_kkp_top"

# A registered test run on the Verilator build of its file list, with the
# same pass rule as the simulator's. Verilator stops at the first $error
# unless its error limit is raised.
tb-vl-test-%:
	@$(MAKE) --no-print-directory tb-verilate-$(patsubst dv/tb/tb_%.f,%,$($*_F)) > /dev/null
	@mkdir -p $(BUILD)/tb/verilator/run/$*
	@cd $(BUILD)/tb/verilator/run/$* && rm -f result && \
	  timeout $(or $($*_TIMEOUT),900) $(CURDIR)/$(BUILD)/tb/verilator/$(patsubst dv/tb/tb_%.f,%,$($*_F))/tb_kkp_top \
	    +verilator+error+limit+1000000000 +verilator+seed+$($*_SEED) \
	    +srcdir=$(CURDIR) $(filter +%,$($*_ARGS)) > sim.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' sim.log; then echo PASS > result; \
	  elif [ $$rc -eq 124 ]; then echo TIMEOUT > result; else echo FAIL > result; fi; \
	  echo "$* (Verilator): $$(cat result)"

# -----------------------------------------------------------------------------
# Accesses in the first cycle after a reset
# -----------------------------------------------------------------------------
# A reset of pclk alone in the second sector of a read and of a write, with
# an APB read driven in the first pclk cycle after the release and the
# channel registers read back after it
$(eval $(call tb_test,tb_rst_pclk_first_large,large,tb_rst_traffic,71,+rst_pclk_at=7500 +pclk_first))
$(eval $(call tb_test,tb_rst_pclk_first_small,small,tb_rst_traffic,72,+rst_pclk_at=15000 +pclk_first))
$(eval $(call tb_test,tb_wr_rst_pclk_first_large,large,tb_wr_rst,73,+writeback +loopback=4 +rst_pclk_at=7000 +pclk_first))
$(eval $(call tb_test,tb_wr_rst_pclk_first_small,small,tb_wr_rst,74,+writeback +loopback=4 +rst_pclk_at=14000 +pclk_first))

# A reset of clk alone in the second sector of a write, then a command word,
# a write beat and every ready offered in the first cycle after it
$(eval $(call tb_test,tb_rst_clk_ports_large,large,tb_wr_rst,75,+writeback +loopback=2 +rst_clk_at=7000 +rst_ports +case2=$(TB_CASES)/tb_wr_rst_after.cmd))
$(eval $(call tb_test,tb_rst_clk_ports_small,small,tb_wr_rst,76,+writeback +loopback=2 +rst_clk_at=14000 +rst_ports +case2=$(TB_CASES)/tb_wr_rst_after.cmd))

# An ordinary write (TIMEOUT) and read (ID), a ZONE_CMD write and a ZONE_CMD
# load, each cut by a reset of clk in every clk cycle from its setup phase to
# the last before pready, with pclk at 3.0 ns and at 12 ns
$(eval $(call tb_test,tb_apb_cut_large,large,tb_apb_cut,171,+apb_cut +pclk_period=3000 +pclk_phase=1234))
$(eval $(call tb_test,tb_apb_cut_small,small,tb_apb_cut,172,+apb_cut +pclk_period=3000 +pclk_phase=2611))
$(eval $(call tb_test,tb_apb_cut_slow_large,large,tb_apb_cut,173,+apb_cut +pclk_period=12000 +pclk_phase=4321))
$(eval $(call tb_test,tb_apb_cut_slow_small,small,tb_apb_cut,174,+apb_cut +pclk_period=12000 +pclk_phase=777))

# -----------------------------------------------------------------------------
# Cover points of the test plan at their limits
# -----------------------------------------------------------------------------
# The formatter holds m_rdata and m_stat until the middle of the last overrun
# sector's capture, and each overrun must agree with the slot rule
$(eval $(call tb_test,tb_overrun_large,large,tb_overrun_large,77,+hold_until=27000 +need_overrun=2))
$(eval $(call tb_test,tb_overrun_small,small,tb_overrun_small,78,+hold_until=33000 +need_overrun=2))

# m_stat alone held: two status words wait in the queue, and the slots of
# the sectors behind them stay allocated
$(eval $(call tb_test,tb_overrun_stat_large,large,tb_overrun_stat_large,87,+hold_until=37000 +hold_stat_only +need_overrun=2))
$(eval $(call tb_test,tb_overrun_stat_small,small,tb_overrun_stat_small,88,+hold_until=52000 +hold_stat_only +need_overrun=2))

# Ratio 0.76, so that six bauds arrive in a cycle in the large build (three
# in the small one), every stream compared
$(eval $(call tb_test,tb_six_bauds_large,large,tb_six_bauds,79,+need_bauds=6))
$(eval $(call tb_test,tb_six_bauds_small,small,tb_six_bauds,80,+need_bauds=3))

# A read of 256 sectors: aborted after three sectors in CI, whole outside it
$(eval $(call tb_test,tb_count256_large,large,tb_count256,81,+need_count=256 +bp_rdata=100))
$(eval $(call tb_test,tb_count256_small,small,tb_count256,82,+need_count=256 +bp_rdata=100))
$(eval $(call tb_test,tb_read256_large_long,large,tb_read256,83,+need_count=256 +release_check +max_cycles=2000000))
$(eval $(call tb_test,tb_read256_small_long,small,tb_read256,84,+need_count=256 +release_check +max_cycles=3000000))
tb_read256_large_long_TIMEOUT := 3600
tb_read256_small_long_TIMEOUT := 5400

# Zone 14 written while a read of zone 14 is active and another waits in
# the queue
$(eval $(call tb_test,tb_zone_busy_large,large,tb_zone_busy,85,+need_zone_busy=1 +need_zone_queued=1))
$(eval $(call tb_test,tb_zone_busy_small,small,tb_zone_busy,86,+need_zone_busy=1 +need_zone_queued=1))

# -----------------------------------------------------------------------------
# Case of the netlist simulation, on the RTL
# -----------------------------------------------------------------------------
$(eval $(call tb_test,tb_gl_short_large,large,gl_short,7))
$(eval $(call tb_test,tb_gl_short_small,small,gl_short,7))

# -----------------------------------------------------------------------------
# Corner cases at the ports: zone, overrun, long write, power-up, cut passes
# -----------------------------------------------------------------------------
# A write of 256 sectors with its last sector split at 4,352 bytes, every NRZ
# word and precompensation code compared (outside CI)
$(eval $(call tb_test,tb_wr256_large_long,large,tb_wr256,91,+bp_wdata=70 +bp_nrz=50 +need_count=256 +max_cycles=2000000))
$(eval $(call tb_test,tb_wr256_small_long,small,tb_wr256,92,+bp_wdata=70 +bp_nrz=50 +need_count=256 +max_cycles=3200000))
tb_wr256_large_long_TIMEOUT := 3600
tb_wr256_small_long_TIMEOUT := 5400

# The clk reset falls one cycle after burst D of the first wedge, as the
# model places it, and before its word is due
$(eval $(call tb_test,tb_servo_rst_burst_large,large,tb_servo_rst,93,+rst_clk_at=1000000000 +rst_clk_wedge=130 +case2=$(TB_CASES)/tb_servo_rst_after.cmd +servo_min=2 +need_servo_cut=1 +need_servo_after_d=1))
$(eval $(call tb_test,tb_servo_rst_burst_small,small,tb_servo_rst,94,+rst_clk_at=1000000000 +rst_clk_wedge=245 +case2=$(TB_CASES)/tb_servo_rst_after.cmd +servo_min=2 +need_servo_cut=1 +need_servo_after_d=1))

# pready low from the fall of the power-up reset to the first pclk edge, from
# a random initial state with pready high. The coverage build starts from a
# zero state, which never reaches the case, so these names leave out the tb_
# prefix that selects the coverage runs.
$(eval $(call tb_test,pready_powerup_large,large,tb_pready_powerup,1,+pready_powerup))
$(eval $(call tb_test,pready_powerup_small,small,tb_pready_powerup,3,+pready_powerup))

# The next write command taken at once after an abort of a write, its first
# gate after the last aborted status, and read-back of every written sector
$(eval $(call tb_test,tb_wr_abort_cmd_large,large,tb_wr_abort_cmd,97,+writeback +loopback=4 +bp_wdata=80 +bp_nrz=50 +need_abort_rule))
$(eval $(call tb_test,tb_wr_abort_cmd_small,small,tb_wr_abort_cmd,98,+writeback +loopback=4 +bp_wdata=80 +bp_nrz=50 +need_abort_rule))

# Releases held until the first part of a split sector found no free slot,
# then resumed, so that a slot is free again at its second part
$(eval $(call tb_test,tb_overrun_split_large,large,tb_overrun_split_large,99,+hold_until=21000 +need_overrun=1 +need_split_overrun=1))
$(eval $(call tb_test,tb_overrun_split_small,small,tb_overrun_split_small,100,+hold_until=22000 +need_overrun=1 +need_split_overrun=1))

# A zone-table write that makes a queued read illegal at its dispatch,
# with ERR_CMD and IRQ_STAT.CMD read at the end
$(eval $(call tb_test,tb_zone_illegal_large,large,tb_zone_illegal,101,+need_zone_queued=1 +expect_err_cmd=1))
$(eval $(call tb_test,tb_zone_illegal_small,small,tb_zone_illegal,102,+need_zone_queued=1 +expect_err_cmd=1))

# The same for a queued write, which still takes its fragments and beats,
# with read-back of the legal sectors
$(eval $(call tb_test,tb_zone_illegal_wr_large,large,tb_zone_illegal_wr,105,+need_queued_write=1 +expect_err_cmd=1 +writeback +loopback=3 +bp_wdata=80))
$(eval $(call tb_test,tb_zone_illegal_wr_small,small,tb_zone_illegal_wr,106,+need_queued_write=1 +expect_err_cmd=1 +writeback +loopback=3 +bp_wdata=80))

# An iterative pass cut at the detector's input by a deadline pulled in when
# a younger sector takes the last free slot, and the cut sector released
# with the result of its last decoder pass and the forced flag
$(eval $(call tb_test,tb_it_cut_large,large,tb_it_cut_large,104,+need_it_cut=1 +sched_trace))
$(eval $(call tb_test,tb_it_cut_small,small,tb_it_cut_small,103,+need_it_cut=1 +sched_trace))

# A decoder pass that converges after its extrinsic write-out, which cuts the
# iterative pass begun beside it
$(eval $(call tb_test,tb_conv_wo_large,large,tb_conv_wo,107,+need_conv_wo=1 +sched_trace))
$(eval $(call tb_test,tb_conv_wo_small,small,tb_conv_wo,108,+need_conv_wo=1 +sched_trace))

# -----------------------------------------------------------------------------
# Servo wedges with repeatable-runout fields
# -----------------------------------------------------------------------------
# Every word is compared with the model, with its tlast, and framed by the
# SV_RRO.ENABLE that its command latched, as the APB writes at the port give
# it. Decoded values must be the recorded ones where +rro_exact is set.
$(eval $(call tb_test,tb_servo_rro_sweep_large,large,tb_servo_rro_sweep,121,+servo_min=28 +rro_decoded=28 +rro_exact +rro_extremes +pes_error=0.1 +servo_sure=12))
$(eval $(call tb_test,tb_servo_rro_sweep_small,small,tb_servo_rro_sweep,122,+servo_min=28 +rro_decoded=28 +rro_exact +rro_extremes +pes_error=0.1 +servo_sure=12))
$(eval $(call tb_test,tb_servo_rro_off_large,large,tb_servo_rro_off,123,+servo_min=13 +pes_only=10 +servo_missing=1))
$(eval $(call tb_test,tb_servo_rro_off_small,small,tb_servo_rro_off,124,+servo_min=13 +pes_only=10 +servo_missing=1))

# A missing servo mark and gate falls inside the RRO field, each followed by
# ordinary wedges
$(eval $(call tb_test,tb_servo_rro_odd_large,large,tb_servo_rro_odd,125,+servo_min=12 +rro_missing=2 +rro_gate=3 +rro_after=4 +rro_exact))
$(eval $(call tb_test,tb_servo_rro_odd_small,small,tb_servo_rro_odd,126,+servo_min=12 +rro_missing=2 +rro_gate=3 +rro_after=4 +rro_exact))

# Parity errors in each value and in both, an erased RRO mark and no field
$(eval $(call tb_test,tb_servo_rro_errors_large,large,tb_servo_rro_errors,127,+servo_min=13 +rro_parity=2 +rro_nomark=3 +rro_exact))
$(eval $(call tb_test,tb_servo_rro_errors_small,small,tb_servo_rro_errors,128,+servo_min=13 +rro_parity=2 +rro_nomark=3 +rro_exact))

# RRO fields at 9 dB, some with the low-confidence flag
$(eval $(call tb_test,tb_servo_rro_lowconf_large,large,tb_servo_rro_lowconf,129,+servo_min=19 +rro_low=3))
$(eval $(call tb_test,tb_servo_rro_lowconf_small,small,tb_servo_rro_lowconf,130,+servo_min=19 +rro_low=3))

# One word taken at a time, held for a random time up to about a wedge, so
# that a gate finds both words of the wedge before it held and four words
# are held or reserved, with no word lost and the framing kept
$(eval $(call tb_test,tb_servo_rro_bp_large,large,tb_servo_rro_bp,131,+servo_min=24 +rro_decoded=24 +servo_one=200 +rro_full=4 +rro_exact))
$(eval $(call tb_test,tb_servo_rro_bp_small,small,tb_servo_rro_bp,132,+servo_min=24 +rro_decoded=24 +servo_one=400 +rro_full=4 +rro_exact))

# Servo commands with the RRO fields on while a read and a write run
$(eval $(call tb_test,tb_servo_rro_read_large,large,tb_servo_rro_read,133,+servo_min=5 +servo_inside=4 +rro_decoded=5 +rro_exact +bp_servo=60))
$(eval $(call tb_test,tb_servo_rro_read_small,small,tb_servo_rro_read,134,+servo_min=5 +servo_inside=4 +rro_decoded=5 +rro_exact +bp_servo=60))
$(eval $(call tb_test,tb_servo_rro_write_large,large,tb_servo_rro_write,135,+servo_min=3 +servo_inside=3 +rro_decoded=3 +rro_exact))
$(eval $(call tb_test,tb_servo_rro_write_small,small,tb_servo_rro_write,136,+servo_min=3 +servo_inside=3 +rro_decoded=3 +rro_exact))

# PES latency with the RRO fields on, and the RRO word's latency from the
# field's last sample, against the latency table and the limit of 48 cycles
$(eval $(call tb_test,tb_servo_rro_latency_large,large,tb_servo_rro_latency,137,+servo_min=11 +rro_decoded=11))
$(eval $(call tb_test,tb_servo_rro_latency_small,small,tb_servo_rro_latency,138,+servo_min=11 +rro_decoded=11))

# SV_RRO writes landing in each phase of a wedge; the words follow the
# latched copy, and every phase is reached by every kind of write
$(eval $(call tb_test,tb_servo_rro_regs_large,large,tb_servo_rro_regs,139,+servo_min=14 +rro_phases +cmd_gap=0))
$(eval $(call tb_test,tb_servo_rro_regs_small,small,tb_servo_rro_regs_small,140,+servo_min=14 +rro_phases +cmd_gap=0))

# A clk reset before the PES word, between the PES and RRO words, and after
# the RRO word of the first wedge, then a servo command and an APB access in
# the first cycle after it. The first word after the reset must be a PES
# word. Burst D ends 126 cycles (254 in the small build) after the command
# is taken, the PES word follows 33 cycles later and the RRO word of 12 bits
# 74 cycles after burst D (136 in the small build).
$(eval $(call tb_test,tb_servo_rro_rst_pes_large,large,tb_servo_rro_rst,141,+rst_clk_at=1000000000 +rst_clk_wedge=140 +case2=$(TB_CASES)/tb_servo_rro_rst_after.cmd +servo_min=3 +rro_gap=0))
$(eval $(call tb_test,tb_servo_rro_rst_pes_small,small,tb_servo_rro_rst,142,+rst_clk_at=1000000000 +rst_clk_wedge=270 +case2=$(TB_CASES)/tb_servo_rro_rst_after.cmd +servo_min=3 +rro_gap=0))
$(eval $(call tb_test,tb_servo_rro_rst_mid_large,large,tb_servo_rro_rst,143,+rst_clk_at=1000000000 +rst_clk_wedge=180 +case2=$(TB_CASES)/tb_servo_rro_rst_after.cmd +servo_min=3 +rro_gap=1))
$(eval $(call tb_test,tb_servo_rro_rst_mid_small,small,tb_servo_rro_rst,144,+rst_clk_at=1000000000 +rst_clk_wedge=340 +case2=$(TB_CASES)/tb_servo_rro_rst_after.cmd +servo_min=3 +rro_gap=1))
$(eval $(call tb_test,tb_servo_rro_rst_end_large,large,tb_servo_rro_rst,145,+rst_clk_at=1000000000 +rst_clk_wedge=215 +case2=$(TB_CASES)/tb_servo_rro_rst_after.cmd +servo_min=3 +rro_gap=2))
$(eval $(call tb_test,tb_servo_rro_rst_end_small,small,tb_servo_rro_rst,146,+rst_clk_at=1000000000 +rst_clk_wedge=410 +case2=$(TB_CASES)/tb_servo_rro_rst_after.cmd +servo_min=3 +rro_gap=2))

# -----------------------------------------------------------------------------
# Soft averaging of retries
# -----------------------------------------------------------------------------
# Every decoder load, write-out re-read and extrinsic column, every store
# column a sweep writes, every m_stat_tuser and the AVG_STAT and AVG_LBA
# registers are compared with the model, and every test below fails unless
# its case was reached (the need_* counts).

# A sector that fails single reads, recovered by keep, then avg with keep,
# at the fourth read
$(eval $(call tb_test,tb_avg_retry_large,large,tb_avg_retry,401,+need_avg_used=3 +need_updated=3 +need_sweeps=3))
$(eval $(call tb_test,tb_avg_retry_small,small,tb_avg_retry,402,+need_avg_used=3 +need_updated=3 +need_sweeps=3))

# Avg with an empty store and with another LBA in it, keep of converging
# sectors, and two keep reads back to back with the staging region busy
$(eval $(call tb_test,tb_avg_store_large,large,tb_avg_store,403,+need_updated=2 +need_busy=1 +need_sweeps=2))
$(eval $(call tb_test,tb_avg_store_small,small,tb_avg_store,404,+need_updated=2 +need_busy=1 +need_sweeps=2))

# Eight kept reads, a ninth that finds the store full, and an avg read of
# nine reads
$(eval $(call tb_test,tb_avg_full_large,large,tb_avg_full,405,+need_updated=8 +need_store_full=1 +need_sweeps=8 +need_comb_reads=120))
$(eval $(call tb_test,tb_avg_full_small,small,tb_avg_full,406,+need_updated=8 +need_store_full=1 +need_sweeps=8 +need_comb_reads=120))

# Design review SA-1: a rewrite empties the store, so an avg read at high SNR
# returns the new data
$(eval $(call tb_test,tb_avg_sa1_large,large,tb_avg_sa1,407,+need_updated=3 +need_empty=1 +loopback=1))
$(eval $(call tb_test,tb_avg_sa1_small,small,tb_avg_sa1,408,+need_updated=3 +need_empty=1 +loopback=1))

# SA-2: avg sectors of three global iterations on stores of one, three and
# eight reads, every extrinsic column of their write-outs compared
$(eval $(call tb_test,tb_avg_sa2_large,large,tb_avg_sa2,409,+need_comb_reads=10A +need_avg_iters=3 +need_avg_long=3 +need_avg_ext=576))
$(eval $(call tb_test,tb_avg_sa2_small,small,tb_avg_sa2,410,+need_comb_reads=10A +need_avg_iters=3 +need_avg_long=3 +need_avg_ext=576))

# SA-3: four kept reads, one of them forced by a full buffer, the store
# compared after each sweep
$(eval $(call tb_test,tb_avg_sa3_large,large,tb_avg_sa3,411,+need_updated=4 +need_sweeps=4 +need_keep_forced=1))
$(eval $(call tb_test,tb_avg_sa3_small,small,tb_avg_sa3,412,+need_updated=4 +need_sweeps=4 +need_keep_forced=1))

# SA-4 (large build): keep K, avg A and normal N1 with m_rdata held for
# 5,000 cycles from K's first beat, A combining while it is held
$(eval $(call tb_test,tb_avg_sa4_large,large,tb_avg_sa4,413,+stall_sector=0 +stall_cycles=5000 +need_stall_avg=1 +need_avg_used=1))

# SA-5: a clear in mid-sweep, a second one merged with it, a clear between
# two passes of an avg sector, and one with the store idle
$(eval $(call tb_test,tb_avg_sa5_large,large,tb_avg_sa5,414,+clr_in_sweep=40 +clr_waits=SNAN +need_clr_sweep=1 +need_clr_avg=1 +need_clr_pend=1 +need_clr_merged=1 +need_avg_used=1))
$(eval $(call tb_test,tb_avg_sa5_small,small,tb_avg_sa5,415,+clr_in_sweep=40 +clr_waits=SNAN +need_clr_sweep=1 +need_clr_avg=1 +need_clr_pend=1 +need_clr_merged=1 +need_avg_used=1))

# Sync failure, SM2 recovery, an asperity, a split and a read-gate drop on
# keep and avg sectors; an abort and reads of count 2 with keep or avg
$(eval $(call tb_test,tb_avg_impair_large,large,tb_avg_impair,416,+need_updated=5 +need_avg_used=3 +need_swept_nopass=1))
$(eval $(call tb_test,tb_avg_impair_small,small,tb_avg_impair,417,+need_updated=5 +need_avg_used=3 +need_swept_nopass=1))
$(eval $(call tb_test,tb_avg_abort_large,large,tb_avg_abort,418,+need_updated=2 +need_avg_used=1 +expect_err_cmd=3))
$(eval $(call tb_test,tb_avg_abort_small,small,tb_avg_abort,419,+need_updated=2 +need_avg_used=1 +expect_err_cmd=3))

# Aborts before the first gate of keep, avg and avg keep reads of a kept
# sector, one read active and three queued
$(eval $(call tb_test,tb_avg_abort_kept_large,large,tb_avg_abort_kept,426,+need_updated=2 +need_avg_used=1 +need_abort_keep=3 +need_abort_avg=2))
$(eval $(call tb_test,tb_avg_abort_kept_small,small,tb_avg_abort_kept,427,+need_updated=2 +need_avg_used=1 +need_abort_keep=3 +need_abort_avg=2))

# A clk reset in mid-sweep and in a combining decoder pass, each followed by
# a command word in the first cycle after it
$(eval $(call tb_test,tb_avg_rst_sweep_large,large,tb_avg_rst,420,+rst_clk_at=1000000000 +rst_in_sweep=60 +case2=$(TB_CASES)/tb_avg_rst_after.cmd +need_rst_sweep=1 +need_cmd_first=1))
$(eval $(call tb_test,tb_avg_rst_sweep_small,small,tb_avg_rst,421,+rst_clk_at=1000000000 +rst_in_sweep=60 +case2=$(TB_CASES)/tb_avg_rst_after.cmd +need_rst_sweep=1 +need_cmd_first=1))
$(eval $(call tb_test,tb_avg_rst_avg_large,large,tb_avg_rst,422,+rst_clk_at=1000000000 +rst_in_avg=200 +case2=$(TB_CASES)/tb_avg_rst_after.cmd +need_rst_avg=1 +need_cmd_first=1))
$(eval $(call tb_test,tb_avg_rst_avg_small,small,tb_avg_rst,423,+rst_clk_at=1000000000 +rst_in_avg=200 +case2=$(TB_CASES)/tb_avg_rst_after.cmd +need_rst_avg=1 +need_cmd_first=1))

# A normal 32-sector read between a kept read and its retry (outside CI)
$(eval $(call tb_test,tb_avg_b2b32_large_long,large,tb_avg_b2b32,424,+need_avg_used=1 +stall=200000))
$(eval $(call tb_test,tb_avg_b2b32_small_long,small,tb_avg_b2b32,425,+need_avg_used=1 +stall=200000))

# -----------------------------------------------------------------------------
# Stray gate rises in one cycle
# -----------------------------------------------------------------------------
# rd_gate and wr_gate first sampled high at the same edge with no command,
# four times 40 cycles apart, each falling 6 to 15 cycles later, then twice
# with servo_gate as well: ERR_GATE [15:0] must grow by eight and then by
# four, [31:16] by two, and IRQ_STAT.GATE be set each time. Every test below
# fails unless the ports showed each planned meeting of rises.
$(eval $(call tb_test,tb_gate_pair_large,large,tb_gate_pair,151,+stray_idle=rw:4/rws:2))
$(eval $(call tb_test,tb_gate_pair_small,small,tb_gate_pair,152,+stray_idle=rw:4/rws:2))

# wr_gate, then wr_gate and servo_gate, rising with a read's gates, then
# servo_gate meeting a stray rd_gate or wr_gate with no command
$(eval $(call tb_test,tb_gate_meet_rd_large,large,tb_gate_meet_rd,153,+stray_on_rd=w:1/ws:1 +stray_idle=rs:2/ws:2))
$(eval $(call tb_test,tb_gate_meet_rd_small,small,tb_gate_meet_rd,154,+stray_on_rd=w:1/ws:1 +stray_idle=rs:2/ws:2))

# rd_gate, then rd_gate and servo_gate, rising with a write's gates
$(eval $(call tb_test,tb_gate_meet_wr_large,large,tb_gate_meet_wr,155,+stray_on_wr=r:1/rs:1))
$(eval $(call tb_test,tb_gate_meet_wr_small,small,tb_gate_meet_wr,156,+stray_on_wr=r:1/rs:1))

# -----------------------------------------------------------------------------
# Register reset values
# -----------------------------------------------------------------------------
# Every register read against the register table after the power-up reset
# and after a clk reset in the second sector of a write, with every writable
# register but NP_DATA, the error counters and the statistics moved away from
# their reset values before it
$(eval $(call tb_test,tb_reg_reset_large,large,tb_reg_reset,157,+reset_regs +rst_clk_at=21000 +case2=$(TB_CASES)/tb_reg_reset_after.cmd +need_reset_gate=1 +stray_servo_at=9000))
$(eval $(call tb_test,tb_reg_reset_small,small,tb_reg_reset,158,+reset_regs +rst_clk_at=38000 +case2=$(TB_CASES)/tb_reg_reset_after.cmd +need_reset_gate=1 +stray_servo_at=14000))

# -----------------------------------------------------------------------------
# Slot reclaim
# -----------------------------------------------------------------------------
# The testbench's slot account judges every overrun flag from the ports.
# m_rdata is held until 400 cycles after the capture named by reclaim_hold.
RC_ARGS := +reclaim_account +reclaim_hold_after=400
$(eval $(call tb_test,tb_reclaim_split_large,large,tb_reclaim_split_large,901,$(RC_ARGS) +reclaim_hold=5 +need_displace=1))
$(eval $(call tb_test,tb_reclaim_split_small,small,tb_reclaim_split_small,902,$(RC_ARGS) +reclaim_hold=3 +need_displace=1))
$(eval $(call tb_test,tb_reclaim_split_first_large,large,tb_reclaim_split_first_large,903,$(RC_ARGS) +reclaim_hold=5 +need_full_over=1))
$(eval $(call tb_test,tb_reclaim_split_first_small,small,tb_reclaim_split_first_small,904,$(RC_ARGS) +reclaim_hold=3 +need_full_over=1))
# A split sector with both fragments cut
$(eval $(call tb_test,tb_reclaim_split_both_large,large,tb_reclaim_split_both_large,928,$(RC_ARGS) +reclaim_hold=5 +need_displace=1))
$(eval $(call tb_test,tb_reclaim_split_both_small,small,tb_reclaim_split_both_small,929,$(RC_ARGS) +reclaim_hold=3 +need_displace=1))
# A firmware abort in a cut sector, and a read at once after it
$(eval $(call tb_test,tb_reclaim_abort_large,large,tb_reclaim_abort_large,905,$(RC_ARGS) +reclaim_hold=7 +need_displace=1))
$(eval $(call tb_test,tb_reclaim_abort_small,small,tb_reclaim_abort_small,906,$(RC_ARGS) +reclaim_hold=5 +need_displace=1))
# A cut keep read and a cut avg read, each followed at once by a whole read,
# and an avg retry of the displaced keep read's LBA
$(eval $(call tb_test,tb_reclaim_keep_large,large,tb_reclaim_keep_large,907,$(RC_ARGS) +reclaim_hold=5 +need_displace=1))
$(eval $(call tb_test,tb_reclaim_keep_small,small,tb_reclaim_keep_small,908,$(RC_ARGS) +reclaim_hold=3 +need_displace=1))
$(eval $(call tb_test,tb_reclaim_avg_large,large,tb_reclaim_avg_large,909,$(RC_ARGS) +reclaim_hold=5 +need_displace=1))
$(eval $(call tb_test,tb_reclaim_avg_small,small,tb_reclaim_avg_small,910,$(RC_ARGS) +reclaim_hold=3 +need_displace=1))
# A cut keep read displaced by a failing keep read, which takes the staging
# region, and an avg retry of the new one
$(eval $(call tb_test,tb_reclaim_keep_keep_large,large,tb_reclaim_keep_keep_large,926,$(RC_ARGS) +reclaim_hold=5 +need_displace=1))
$(eval $(call tb_test,tb_reclaim_keep_keep_small,small,tb_reclaim_keep_keep_small,927,$(RC_ARGS) +reclaim_hold=3 +need_displace=1))
# A cut avg read marked by a cut write of its LBA keeps its slot
$(eval $(call tb_test,tb_reclaim_avg_write_large,large,tb_reclaim_avg_write_large,930,$(RC_ARGS) +reclaim_hold=5 +need_pinned=1 +nrz_always))
$(eval $(call tb_test,tb_reclaim_avg_write_small,small,tb_reclaim_avg_write_small,931,$(RC_ARGS) +reclaim_hold=3 +need_pinned=1 +nrz_always))
# A keep read that finds no sync mark is final and keeps its slot
$(eval $(call tb_test,tb_reclaim_keep_final_large,large,tb_reclaim_keep_final_large,924,$(RC_ARGS) +reclaim_hold=5 +need_pinned=1))
$(eval $(call tb_test,tb_reclaim_keep_final_small,small,tb_reclaim_keep_final_small,925,$(RC_ARGS) +reclaim_hold=3 +need_pinned=1))
# A data-cut sector in its decoder or iterative pass when the next whole
# sector's capture starts, at gaps of 1,000 to 4,000 cycles
$(eval $(call tb_test,tb_reclaim_decode_small,small,tb_reclaim_decode_small,911,$(RC_ARGS) +reclaim_hold=3/6/9/12/15 +reclaim_hold_after=100 +need_displace=5 +sched_trace +reclaim_trace))
# A read of 48 sectors, all but two cut short. Here and under the held
# formatter, frees fall at random and up to four captures may be left open.
$(eval $(call tb_test,tb_reclaim_run48_large,large,tb_reclaim_run48,912,$(RC_ARGS) +need_displace=8 +reclaim_open_max=4 +reclaim_trace))
$(eval $(call tb_test,tb_reclaim_run48_small,small,tb_reclaim_run48,913,$(RC_ARGS) +need_displace=8 +reclaim_open_max=4 +reclaim_trace))
# A whole sector on a disk 0.5% fast after the one that took the last free
# slot, with the oldest sector at its full budget and the formatter ready
$(eval $(call tb_test,tb_reclaim_fast_large,large,tb_reclaim_fast,914,$(RC_ARGS) +bp_rdata=100 +bp_stat=100 +reclaim_no_overrun +need_late_free=1))
$(eval $(call tb_test,tb_reclaim_fast_small,small,tb_reclaim_fast,915,$(RC_ARGS) +bp_rdata=100 +bp_stat=100 +reclaim_no_overrun +need_late_free=1))
# Cut and whole sectors while the formatter holds m_rdata
$(eval $(call tb_test,tb_reclaim_formatter_large,large,tb_reclaim_formatter,916,$(RC_ARGS) +bp_rdata=10 +need_displace=1 +need_full_over=1 +reclaim_open_max=4))
$(eval $(call tb_test,tb_reclaim_formatter_small,small,tb_reclaim_formatter,917,$(RC_ARGS) +bp_rdata=10 +need_displace=1 +need_full_over=1 +reclaim_open_max=4))
# A clk reset 1, 6 and 16 cycles after the gate rise of a sure reclaim, then
# reads after the reset
RC_RST := +rst_clk_at=1000000000 +case2=$(TB_CASES)/tb_reclaim_rst_after.cmd +need_reset_reclaim=1
$(eval $(call tb_test,tb_reclaim_rst1_large,large,tb_reclaim_split_large,918,$(RC_ARGS) $(RC_RST) +reclaim_hold=5 +reclaim_reset_after=1))
$(eval $(call tb_test,tb_reclaim_rst1_small,small,tb_reclaim_split_small,919,$(RC_ARGS) $(RC_RST) +reclaim_hold=3 +reclaim_reset_after=1))
$(eval $(call tb_test,tb_reclaim_rst6_large,large,tb_reclaim_split_large,920,$(RC_ARGS) $(RC_RST) +reclaim_hold=5 +reclaim_reset_after=6))
$(eval $(call tb_test,tb_reclaim_rst6_small,small,tb_reclaim_split_small,921,$(RC_ARGS) $(RC_RST) +reclaim_hold=3 +reclaim_reset_after=6))
$(eval $(call tb_test,tb_reclaim_rst16_large,large,tb_reclaim_split_large,922,$(RC_ARGS) $(RC_RST) +reclaim_hold=5 +reclaim_reset_after=16))
$(eval $(call tb_test,tb_reclaim_rst16_small,small,tb_reclaim_split_small,923,$(RC_ARGS) $(RC_RST) +reclaim_hold=3 +reclaim_reset_after=16))
