# =============================================================================
# tests.mk : sector buffer unit tests
# =============================================================================

# large build
TESTS += sbuf_map_large
sbuf_map_large_F    := dv/sbuf/sbuf_large.f
sbuf_map_large_TOP  := tb_kkp_sbuf
sbuf_map_large_DUT  := kkp_sbuf
sbuf_map_large_ARGS := +scenario=map +cycles=400000
sbuf_map_large_SEED := 1

# The release queue is filled past the eight-command premise of its bound
TESTS += sbuf_ctl_large
sbuf_ctl_large_F    := dv/sbuf/sbuf_large.f
sbuf_ctl_large_TOP  := tb_kkp_sbuf
sbuf_ctl_large_DUT  := kkp_sbuf
sbuf_ctl_large_ARGS := +scenario=ctl +cycles=400000 +sbuf_oq_fill
sbuf_ctl_large_SEED := 1

TESTS += sbuf_rand_large
sbuf_rand_large_F    := dv/sbuf/sbuf_large.f
sbuf_rand_large_TOP  := tb_kkp_sbuf
sbuf_rand_large_DUT  := kkp_sbuf
sbuf_rand_large_ARGS := +scenario=rand +cycles=400000
sbuf_rand_large_SEED := 1

TESTS += sbuf_reset_large
sbuf_reset_large_F    := dv/sbuf/sbuf_large.f
sbuf_reset_large_TOP  := tb_kkp_sbuf
sbuf_reset_large_DUT  := kkp_sbuf
sbuf_reset_large_ARGS := +scenario=reset +cycles=400000
sbuf_reset_large_SEED := 1

# small build
TESTS += sbuf_map_small
sbuf_map_small_F    := dv/sbuf/sbuf_small.f
sbuf_map_small_TOP  := tb_kkp_sbuf
sbuf_map_small_DUT  := kkp_sbuf
sbuf_map_small_ARGS := +scenario=map +cycles=400000
sbuf_map_small_SEED := 1

TESTS += sbuf_ctl_small
sbuf_ctl_small_F    := dv/sbuf/sbuf_small.f
sbuf_ctl_small_TOP  := tb_kkp_sbuf
sbuf_ctl_small_DUT  := kkp_sbuf
sbuf_ctl_small_ARGS := +scenario=ctl +cycles=400000 +sbuf_oq_fill
sbuf_ctl_small_SEED := 1

TESTS += sbuf_rand_small
sbuf_rand_small_F    := dv/sbuf/sbuf_small.f
sbuf_rand_small_TOP  := tb_kkp_sbuf
sbuf_rand_small_DUT  := kkp_sbuf
sbuf_rand_small_ARGS := +scenario=rand +cycles=400000
sbuf_rand_small_SEED := 1

TESTS += sbuf_reset_small
sbuf_reset_small_F    := dv/sbuf/sbuf_small.f
sbuf_reset_small_TOP  := tb_kkp_sbuf
sbuf_reset_small_DUT  := kkp_sbuf
sbuf_reset_small_ARGS := +scenario=reset +cycles=400000
sbuf_reset_small_SEED := 1

# scheduler: budgets, deadlines, preemption and forced termination
TESTS += sbuf_sched_large
sbuf_sched_large_F    := dv/sbuf/sbuf_large.f
sbuf_sched_large_TOP  := tb_kkp_sbuf
sbuf_sched_large_DUT  := kkp_sbuf
sbuf_sched_large_ARGS := +scenario=sched +cycles=1500000
sbuf_sched_large_SEED := 1

TESTS += sbuf_sched_small
sbuf_sched_small_F    := dv/sbuf/sbuf_small.f
sbuf_sched_small_TOP  := tb_kkp_sbuf
sbuf_sched_small_DUT  := kkp_sbuf
sbuf_sched_small_ARGS := +scenario=sched +cycles=3000000
sbuf_sched_small_SEED := 1

# scheduler, a second seed
TESTS += sbuf_sched_s4_large
sbuf_sched_s4_large_F    := dv/sbuf/sbuf_large.f
sbuf_sched_s4_large_TOP  := tb_kkp_sbuf
sbuf_sched_s4_large_DUT  := kkp_sbuf
sbuf_sched_s4_large_ARGS := +scenario=sched +cycles=1500000
sbuf_sched_s4_large_SEED := 4

TESTS += sbuf_sched_s4_small
sbuf_sched_s4_small_F    := dv/sbuf/sbuf_small.f
sbuf_sched_s4_small_TOP  := tb_kkp_sbuf
sbuf_sched_s4_small_DUT  := kkp_sbuf
sbuf_sched_s4_small_ARGS := +scenario=sched +cycles=3000000
sbuf_sched_s4_small_SEED := 4

# averaging store: keep, avg and write events
TESTS += sbuf_avg_large
sbuf_avg_large_F    := dv/sbuf/sbuf_large.f
sbuf_avg_large_TOP  := tb_kkp_sbuf
sbuf_avg_large_DUT  := kkp_sbuf
sbuf_avg_large_ARGS := +scenario=avg +cycles=1500000
sbuf_avg_large_SEED := 1

TESTS += sbuf_avg_small
sbuf_avg_small_F    := dv/sbuf/sbuf_small.f
sbuf_avg_small_TOP  := tb_kkp_sbuf
sbuf_avg_small_DUT  := kkp_sbuf
sbuf_avg_small_ARGS := +scenario=avg +cycles=3000000
sbuf_avg_small_SEED := 1

TESTS += sbuf_avg_reset_large
sbuf_avg_reset_large_F    := dv/sbuf/sbuf_large.f
sbuf_avg_reset_large_TOP  := tb_kkp_sbuf
sbuf_avg_reset_large_DUT  := kkp_sbuf
sbuf_avg_reset_large_ARGS := +scenario=avg_reset +cycles=400000
sbuf_avg_reset_large_SEED := 1

TESTS += sbuf_avg_reset_small
sbuf_avg_reset_small_F    := dv/sbuf/sbuf_small.f
sbuf_avg_reset_small_TOP  := tb_kkp_sbuf
sbuf_avg_reset_small_DUT  := kkp_sbuf
sbuf_avg_reset_small_ARGS := +scenario=avg_reset +cycles=800000
sbuf_avg_reset_small_SEED := 1

# runs of fragments cut in their preambles, five cycles apart
TESTS += sbuf_burst_large
sbuf_burst_large_F    := dv/sbuf/sbuf_large.f
sbuf_burst_large_TOP  := tb_kkp_sbuf
sbuf_burst_large_DUT  := kkp_sbuf
sbuf_burst_large_ARGS := +scenario=burst +cycles=400000
sbuf_burst_large_SEED := 1

TESTS += sbuf_burst_small
sbuf_burst_small_F    := dv/sbuf/sbuf_small.f
sbuf_burst_small_TOP  := tb_kkp_sbuf
sbuf_burst_small_DUT  := kkp_sbuf
sbuf_burst_small_ARGS := +scenario=burst +cycles=400000
sbuf_burst_small_SEED := 1

# the same runs with closed split sectors, one for each outstanding command
TESTS += sbuf_close_large
sbuf_close_large_F    := dv/sbuf/sbuf_large.f
sbuf_close_large_TOP  := tb_kkp_sbuf
sbuf_close_large_DUT  := kkp_sbuf
sbuf_close_large_ARGS := +scenario=close +cycles=400000
sbuf_close_large_SEED := 1

TESTS += sbuf_close_small
sbuf_close_small_F    := dv/sbuf/sbuf_small.f
sbuf_close_small_TOP  := tb_kkp_sbuf
sbuf_close_small_DUT  := kkp_sbuf
sbuf_close_small_ARGS := +scenario=close +cycles=400000
sbuf_close_small_SEED := 1

# iterative detector feed
include dv/sbuf/itd_tests.mk

# averaging store, staging and combine
include dv/sbuf/store_tests.mk

# store order
include dv/sbuf/order_tests.mk

# slot reclaim: every stage of the displaced sector, chains, keep and avg
# sectors, the age limit and the pull-in margin
TESTS += sbuf_reclaim_large
sbuf_reclaim_large_F    := dv/sbuf/sbuf_large.f
sbuf_reclaim_large_TOP  := tb_kkp_sbuf
sbuf_reclaim_large_DUT  := kkp_sbuf
sbuf_reclaim_large_ARGS := +scenario=reclaim +cycles=1500000
sbuf_reclaim_large_SEED := 1

TESTS += sbuf_reclaim_small
sbuf_reclaim_small_F    := dv/sbuf/sbuf_small.f
sbuf_reclaim_small_TOP  := tb_kkp_sbuf
sbuf_reclaim_small_DUT  := kkp_sbuf
sbuf_reclaim_small_ARGS := +scenario=reclaim +cycles=3000000
sbuf_reclaim_small_SEED := 1

TESTS += sbuf_reclaim_s2_large
sbuf_reclaim_s2_large_F    := dv/sbuf/sbuf_large.f
sbuf_reclaim_s2_large_TOP  := tb_kkp_sbuf
sbuf_reclaim_s2_large_DUT  := kkp_sbuf
sbuf_reclaim_s2_large_ARGS := +scenario=reclaim +cycles=1500000
sbuf_reclaim_s2_large_SEED := 2

TESTS += sbuf_reclaim_s2_small
sbuf_reclaim_s2_small_F    := dv/sbuf/sbuf_small.f
sbuf_reclaim_s2_small_TOP  := tb_kkp_sbuf
sbuf_reclaim_s2_small_DUT  := kkp_sbuf
sbuf_reclaim_s2_small_ARGS := +scenario=reclaim +cycles=3000000
sbuf_reclaim_s2_small_SEED := 2

# second fragments with no split pending, after a split sector whose slot
# another sector holds and after an overrun split sector
TESTS += sbuf_stray_large
sbuf_stray_large_F    := dv/sbuf/sbuf_large.f
sbuf_stray_large_TOP  := tb_kkp_sbuf
sbuf_stray_large_DUT  := kkp_sbuf
sbuf_stray_large_ARGS := +scenario=stray +cycles=400000
sbuf_stray_large_SEED := 1

TESTS += sbuf_stray_small
sbuf_stray_small_F    := dv/sbuf/sbuf_small.f
sbuf_stray_small_TOP  := tb_kkp_sbuf
sbuf_stray_small_DUT  := kkp_sbuf
sbuf_stray_small_ARGS := +scenario=stray +cycles=800000
sbuf_stray_small_SEED := 1
