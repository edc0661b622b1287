======================
Kokopu-RDC Test Plan
======================

.. sectnum::

Channel and SNR
===============

Every top-level test runs sectors written by the C reference model's write path
through the team's channel model. The channel sums transition responses at the
zone's user density, with transition jitter, additive white electronic noise, a
frequency offset, a down-track skew for the second reader (with its own noise),
asperity bursts, DC and MR asymmetry, and ADC quantization to 8 bits. The nominal
medium is perpendicular: each transition is an arctangent step whose slope is a
Lorentzian with PW50 equal to the user density (``media=perp``). The longitudinal
medium, a Lorentzian pulse per transition, is selected with ``media=long`` and is
the read-back of the servo wedges and of the timing-recovery unit testbench.

Note that at the same SNR the 2T preamble of the perpendicular medium carries 0.265
of the isolated peak against 0.653 for Lorentzian pulses, about 7.8 dB less, so
the timing-recovery unit tests see an easier preamble than the top-level tests and
the slip run.

The SNR is defined as ``20 log10(Vpk / sigma)``, where ``Vpk`` is the peak of an
isolated transition response and ``sigma`` is the rms of the electronic noise in a
bandwidth of half the channel bit rate. Jitter is given separately, as the rms
transition shift in percent of a bit period.

The nominal channel settings are listed in the following table.

====================== ==================== =====================================
Setting                Nominal              Range used in tests
====================== ==================== =====================================
User density (PW50/T)  2.0                  1.6 to 2.4
SNR                    24 dB                14 to 30 dB
Jitter                 2% of a bit period   0 to 5%
Frequency offset       0                    -0.5% to +0.5%
Reader skew            0.25 bit             0 to 2 bits
ADC full scale         2.0 Vpk              fixed
Asperity amplitude     6 Vpk                3 to 8 Vpk
Asperity length        up to 512 bits       fixed per test
====================== ==================== =====================================

Targets
=======

Each target of the requirements is measured by the test named in the following
table. A test prints every measured figure with its limit, and the figures in the
README come from these lines.

=================================== ================================== ====================================
Target                              Limit                              Measured by
=================================== ================================== ====================================
Timing loop latency                 14 cycles (0.5, 0.9375, 0.99)      itr_latency_large, itr_latency_small
                                                                       itr_eq_latency_single_small,
                                                                       itr_eq_latency_single_pos_small,
                                                                       itr_eq_latency_single_large,
                                                                       itr_eq_latency_single_pos_large,
                                                                       itr_eq_latency_diff_neg_small,
                                                                       itr_eq_latency_diff_pos_small,
                                                                       itr_eq_latency_diff_neg_large,
                                                                       itr_eq_latency_diff_pos_large,
                                                                       itr_eq_latency_run_small,
                                                                       itr_eq_latency_run_large
PES latency                         48 cycles after last burst sample  tb_servo_latency_large,
                                                                       tb_servo_latency_small,
                                                                       tb_servo_rro_latency_large and
                                                                       tb_servo_rro_latency_small (RRO
                                                                       fields on), and every servo word
                                                                       of the other tests
RRO word latency (specification)    48 cycles after the RRO field's    tb_servo_rro_latency_large,
                                    last sample                        tb_servo_rro_latency_small,
                                                                       servo_rro_large, servo_rro_small
Zone-table access (specification)   ZONE_CMD read back 4 and write 28  ctrl_zone_time, as APB access phases
                                    clk cycles, other registers 2      against an ordinary register's
Acquisition                         lock in 128 bits, rms error < 4%   itr_acq_pos, itr_acq_neg,
                                    at +0.5% and -0.5%                 itr_acq_pos_small,
                                                                       itr_acq_neg_small, itr_eq_acq_*,
                                                                       itr_eq_ta_leads(_small),
                                                                       itr_eq_warm(_small), model_timing
                                                                       itr_ta_reader0, itr_eq_ta_reader0,
                                                                       itr_perp_* (nominal medium)
No lost or repeated baud            none at ratio 0.99, +-0.5%         itr_slip, itr_slip_small,
                                                                       itr_slip_long,
                                                                       itr_slip_small_long
No timing slip at the nominal SNR   none in 1,152 sectors a build,     make slip (outside CI),
                                    read 32 at a time and singly       itr_slip_model (64 sectors)
Slips at sector failure 1e-2        fewer than one in ten failures     make slip (sweep)
Sector release                      3 sector times, in order, no stall tb_sched_release32_large_long,
                                    with one sector in ten at its full tb_sched_release32_small_long
                                    budget                             (32 sectors), tb_sched_release_large,
                                                                       tb_sched_release_small (8 sectors)
Fixed-point loss                    0.3 dB at sector failure 1e-2      make loss (outside CI), and
                                                                       float_selftest and float_hard
                                                                       for the floating-point model
                                                                       itself
LDPC local iteration                under 300 cycles                   ldpc_dec
=================================== ================================== ====================================

The ports of ``kkp_ctrl`` do not show when an APB access starts on the ``clk``
side, so ctrl_zone_time times the APB access phase instead. Its span is the
number of ``clk`` edges that sample ``psel`` and ``penable`` high, with ``pclk``
driven from ``clk`` in phase, inverted and at half rate. The crossing then takes
the same number of cycles in every access, and the clk-side times of the
Kokopu-RDC Interface Specification (section "Zone table access") give the
expected spans. A ``ZONE_CMD`` read back must take exactly 2 cycles more than an
ordinary register and a ``ZONE_CMD`` write 26 more. The ordinary accesses are a
write and a read of SKEW, a write of ZONE_W3 and a read of ZONE_CMD, and their
spans must be equal. In each clock setting eight entries are written and read
back, at the steps 4,236,671, 8,388,608, 6,000,000 and 5,000,000 and at the
invalid steps 4,236,670, 8,388,609 and 16,777,215, with one entry whose valid bit
is clear and one whose budget is zero. Every read back is compared with the
entry written, with bit 31 of ZONE_W0 as its validity. The span of an ordinary
access is printed but not checked, because the specification gives the crossing
only approximately.

Timing recovery on the nominal medium
=====================================

The timing-recovery unit testbench reads back either Lorentzian pulses or, with
``+perp``, the test plan's nominal perpendicular medium: arctangent transitions
at a user density of 2.0 whose isolated transition peaks at 64 ADC LSB, noise
for 24 dB, 2% jitter, a preamble target of 48 at the front end (the FE_CFG
reset value) and the equalizer seeded by least squares for the nominal target
gpr3 (1, 1.25, 0.375) with the loop detector in the loop. Asperities on that
medium have the reference model's shape at the nominal 6 Vpk, and the
asperity threshold is the TA_THR reset value. The rms timing error of every
test is taken over 512 bits after the preamble against the specification's
4% of a bit. The tests are listed in the following table.

======================================== ========================================================
Test                                     Cases
======================================== ========================================================
itr_perp_acq_pos, _neg, _zero (_small)   Cold start at ratios 0.9375, 0.5 and 0.99 at +0.5%,
                                         -0.5% and 0
itr_perp_warm (_small)                   32-fragment reads, every fragment after the first warm,
                                         every ratio at +0.5% and -0.5%, no slip
itr_perp_ta (_small)                     Reader 1 flagged (large build), asperity over the first
                                         64 preamble bits at gate leads of 30 and 0 bits
itr_perp_ta_reader0                      Reader 0 flagged over the whole preamble, +-0.5%
itr_perp_ta_leads (_small)               Asperity over the first 64 preamble bits at gate leads of
                                         16 to 64 bits, +0.5% and -0.5%
======================================== ========================================================

The tests ``itr_model_large`` and ``itr_model_small`` compare the timing-recovery
unit's front-end and baud streams with the bit-true model, and
``itr_model_ta_large`` and ``itr_model_ta_small`` do the same with windows 4 to 6
flagged, where the estimator takes a reader's gain and DC from its strongest
clean window.

The tests ``itr_cut_same_*`` and ``itr_cut_other_*`` cut a fragment's read gate
at preamble bits 8, 64 and 127, with the gate rising 32 bits before the
preamble, and raise the next fragment's gate 4 to 160 cycles after the fall at
the same step (ratios 0.9375 and 0.5), or 32 to 160 cycles after it at the other
step, with the zone dispatched at the fall and the source recorded at the next
zone's rate from there. Offsets of +0.5% and -0.5% alternate. In each case the
cut fragment must take the nominal loads of its own step at the NCO and at both
front-end load points, and the next one must take the loads that the chapter
gives for its own samples, be resampled at its own step from its first block to
its last and lock on its preamble without a slip (rms below 10% in each case and
below 4% over all cases). A test fails when a gap misses its request by more
than two cycles, when either fragment is not taken, or when no cut fragment's
windows were abandoned by the next ``sof`` or none finished with the gate low
(the same-step tests need both).

``itr_cut_warm_*`` read a long fragment, a cut fragment and a third one of one
command. The testbench follows the warm-start rule of the chapter from its own
sync pulses and decision-stream starts, and the warm starts must fall in exactly
the fragments it gives, the cut fragment among them. The test fails when no cut
fragment ended before its own first decisions. ``itr_cut_run_*`` read forty
fragments whose gate is high for one cycle and low for four, then a fragment at
the same step. Every run fragment must take nominal loads and the last one its
estimate, and the load queue must have held at least ``(DLY + 6) / 5``
fragments. The ``*_model_*`` variants of these tests run with open loops and
compare every front-end and baud stream with the bit-true model.

``itr_cut_skew_*`` read six one-cycle fragments, a fragment cut at preamble bit
8 and a fragment at the same step, with SKEW at 255 (ratios 0.5 and 0.75) and
at -256 (ratios 0.5 and 0.9375) and the source's reader 1 lagging by as much.
Every fragment must give exactly one ``bd_sof``, no ``bd_eof`` may come without
one, every fragment's ``ld_sof`` must reach the unit, the count of fragments
taken must be zero at the end, and the loads must be those of
``itr_cut_run_*``. The large-build test fails when no nominal load had reader
0's first baud past the first block. ``itr_reset_queue_*`` reset clk in the
first cycle in which an estimate is in stage A13 and the load queue holds four
fragments or more, then read eight one-cycle fragments and a fragment at the
same step. Exactly nine fragments and one estimate must follow the reset, with
the loads of the chapter. ``itr_flags_late_*`` read two estimated fragments at
ratio 0.99 whose finish cycles are as close as the gate rules allow (29 and 33
cycles in the large build, 53 and 61 in the small one, at ``Gb`` of 0 and 31).
An asperity just past the first fragment's window 10 flags that window through
the guard alone, and one in the second fragment flags its guaranteed windows.
Both estimates must equal the chapter's, and the tests fail when the finish
cycles are not that close or, with ``Gb`` of 31, when the first fragment's
window 10 is flagged other than by the guard.

The latency tests ``itr_eq_latency_single_*`` place a sample step on and
ahead of the blocks at ratio 0.5 that hold the fewest bauds, ``floor(LANES *
ratio * (1 + offset))``, which is a single baud in the small build at -0.5%.
Each fails when no run has such a block inside its latency span.

The latency tests ``itr_eq_latency_diff_*`` count the latency as the
requirements define it, at ratio 0.5 with -0.5% and +0.5% on the nominal channel
and with the equalizer and loop detector in the loop. Two chains read the same
samples, except that the phase of one chain's source is stepped by 0.2 bit from
one sample on. The count runs from the cycle in which that sample is on
``fe_smp`` to the first cycle in which the two NCO positions ``P`` differ. A
probe run without the step finds the blocks with the fewest bauds, which must
hold ``floor(LANES * ratio * (1 + offset))``, and the step is placed on every
lane of 13 such blocks in the small build and 7 in the large one. A run reaches its case when the chains first differ on ``fe_smp`` in the
stepped sample's cycle and at no earlier lane, when that block's ``bd_cnt`` two
cycles later is the fewest, when no later stage differs before that cycle, and
when the two positions come to differ. A test fails when a run misses its case,
when fewer than 50 runs are made, or when a count exceeds 14. Each run prints
the first differing cycle of ``bd_*``, ``eq_*``, ``ld_*``, the first used
Mueller-Muller term, ``e_mm`` and ``P``. The testbench computes the terms from
the decision stream by the timing-recovery chapter, and their sum must equal
``e_mm`` after every decision cycle.

The latency tests ``itr_eq_latency_run_*`` make the same count at -0.5% with the
source bits from 8 bauds before to 3 after the stepped sample's first baud set
equal, so that the first changed bauds meet zero Mueller-Muller weights. A
random-data run finds, for each lane of 16 blocks that hold one baud more than
the fewest and lie ahead of a block with the fewest, the first baud that the
step changes, and the lanes whose first baud is the last of its block are kept.
Each is run with the bits set to +1 and to -1, after a run without the step
confirms that the set bits leave the block where it was. A run reaches its case
when the stepped block and the block behind it are the aimed ones and no stage
differs before the stepped sample's cycle. A test fails when a run misses its
block, when the count of any run exceeds 14, or when fewer than 8 runs have all 12
decisions of the unstepped chain equal to the set bits.

Review findings of the lead-reader change
=========================================

Each finding has a test on the Lorentzian source, which fails when its case is
not reached. The expected loads are computed by the testbench from the
driven samples and its own asperity flags, by the estimator rules that fix the
finding. The tests are listed in the following table.

============== ======== ===============================================================
Test           Finding  Case and outcome checked
============== ======== ===============================================================
itr_find_tr14  TR-14    Reader 0 flagged over windows 0 to 5, reader 1 clean, gate lead
                        0, +-0.5%: reader 1 leads, a frequency is loaded, rms below 4%
itr_find_tr15  TR-15    Both readers flagged over windows 2 to 7, reader 0 also over 8
                        to 10, gate lead 64 bits: reader 1, whose set by magnitude is
                        the larger, leads with a pair load from windows 9 and 10, with
                        the expected frequency and position, rms below 4%
itr_find_tr16  TR-16    Skew of 255/64 baud, gate lead 64 bits, ratios 0.5 and 0.9375:
                        reader 1's gain and DC loads from its windows moved by the skew
itr_find_tr17  TR-17    Reader 0 flagged over windows 1 to 5, reader 1 clean: reader 1
                        leads, and each reader's gain and DC come from its own windows
itr_find_tr21  TR-21    16 cold fragments at ratio 0.99 and +-0.5% in each build: every
(_small)                position load is that of the reciprocal after one Newton step,
                        and in at least one the table's reciprocal alone would move it
                        by more than 0.1% of a sample
============== ======== ===============================================================

The load checker of the other timing-recovery tests follows the estimator's
rules as the timing-recovery chapter gives them. The finding cases also apply
the first lead-reader rules, to show that their case is one where the two differ.

Timing slips of the bit-true model
==================================

``make slip`` runs the bit-true model alone (``dv/model/model_slip.c``, driven
by ``dv/itr/slip.py``) at the nominal channel in both builds, at ratios 0.5,
0.9375 and 0.99 with offsets of 0, +0.5% and -0.5%. Each case reads 128 sectors
in commands of 32, and 128 more as single-sector reads, each of which starts
cold. Ratio 0.99 is run at step 4,236,686 (ratio 0.989996), 15 LSB above the
lowest legal step. A sector reported illegal stops the run.

Each baud instant of reader 0 is placed on the written frame through the
channel's true position of its ADC samples. A sector has slipped when, from bit
16 on, a baud falls in any bit other than the one after the previous baud's bit,
that is when a baud was lost or repeated. The rms error against the bit centres
is taken over the 512 bits after the preamble, as in the acquisition tests,
separately for cold and warm starts, and over the rest of the sector as the
tracking error. Slipped sectors are left out of the rms figures. The acquisition
target applies to the cold-start figure.

The run fails on any slipped sector at the nominal SNR. It first maps one
sector one bit late from bit 20,000 on and fails unless exactly that sector is
reported slipped. A sweep at ratio 0.9375 and +0.5% then decodes every sector at
22, 21, 20, 18, 16 and 14 dB and prints the failed and slipped sectors of each
point (``SLIP_SWEEP`` gives each point as SNR:SECTORS). The CI test
``itr_slip_model`` runs the same self-check and 64 sectors of each build at
ratios 0.9375 and 0.99 with +0.5%.

Write path, loopback, statistics and zone load
==============================================

The top-level write tests compare every NRZ word, every precompensation code and
every status word with the reference model. Each NRZ word is attributed to the
write fragment whose gate it was taken in, so that a fragment ending with a write
fault is compared up to its last word. The serializer model is ready when the
medium wants a word and, in the tests that set it, also takes up to four words
ahead at random. Loopback tests read back the fragments that the block wrote:
the channel model plays the block's own NRZ words, with each precompensation code
applied as a transition shift, and every legal sector must return every user
bit. Each test runs in both builds (suffixes ``_large`` and ``_small``). The tests
are listed in the following table.

=================== ============================================================ ===========================
Test                Stimulus                                                     Checked against
=================== ============================================================ ===========================
tb_wr_32            32 sectors with split=9@1874 and a precompensation table     Model, every word
                    with every code, formatter beats in 60% of cycles,
                    serializer ahead at random
tb_wr_lead          First beat of sector 3 taken 17 cycles after its gate, the   Model, sector written
                    latest lead allowed, serializer ready in every cycle from
                    the fourth cycle of the gate
tb_wr_late          As tb_wr_lead, one cycle later                               Sector 3 write_fault
tb_wr_lead_e0       One sector of zone 4 with PCOMP at reset, command taken 31   Model, every word in a row
                    cycles (61 in the small build) before its gate, serializer
                    ready in every cycle, first beat taken 17 cycles after E0
tb_wr_late_e0       As tb_wr_lead_e0, first beat 18 cycles after E0              write_fault
tb_wr_lead_e0_cmd4  As tb_wr_lead_e0, command taken four cycles before its gate  As tb_wr_lead_e0
tb_wr_lead_e0_gate  As tb_wr_lead_e0, command taken 531 cycles (1,060) before    As tb_wr_lead_e0
                    its gate, serializer ready only from the cycle after E0
tb_wr_illegal       Illegal writes (split offset, invalid zone, split sector     Model and the rules for
                    beyond the count) between legal ones, with read-back         illegal commands
tb_wr_abort         Gates stop after the first part of a split sector, then      Model, aborted flags,
                    CTRL.ABORT, the next write after the aborted statuses, and   read-back
                    read-back of every written sector
tb_wr_abort_next    As tb_wr_abort, next write sent at once against the          Known failure, shows the
                    formatter rule (large build only)                            fault
tb_wr_timeout       Gates stop after two sectors, the next-fragment timeout      Model, aborted flags,
                    ends the write, then a new write and its read-back           read-back
tb_wr_mixed         Reads and writes interleaved, one read of a written sector   Model, status order
tb_wr_rst_clk       Reset of clk in the second sector's fragment, a command      Model, write-back
                    word in the first cycle after it, an illegal write, a new
                    write and its read-back
tb_wr_rst_pclk      Reset of pclk in the second sector's fragment, an APB        Model, write-back
                    access in the first cycle after it, read-back of four
                    sectors
tb_loop_split       Four sectors with split=2@1874 written and read back at      Every user bit
                    30 dB with 0.04-bit precompensation shifts
tb_loop_32          32 sectors with split=9@1874 written and read back as        Every user bit
                    tb_loop_split (``_long``, outside CI)
tb_stats            Illegal, good, recovered, sync-failed and decode-failed      Model, every statistics
                    reads, CTRL.STAT_CLEAR and STAT_SNAP while sectors are       register
                    being read, a full statistics read at the end
tb_stats_sm2        As tb_stats at 26 dB, where the warm sector whose first      Model, and the recovered
                    sync mark the asperity wipes out must be recovered from SM2  flag of that sector
                    (small build)
tb_zone_short       A one-fragment read whose gate falls 72 bits after it        Model, every stream
                    rises, with a read of another zone queued behind it
=================== ============================================================ ===========================

The ``_e0`` tests measure their case at the ports. E0 is the first rising
``clk`` edge that samples ``wr_gate`` high for the sector, and the command counts
as taken N cycles before its gate when the edge that takes its second word is
E0 - N. Each test fails unless its first beat is taken at exactly the edge that
it names, the other 511 beats are offered in the cycles that follow without a
gap, and ``m_nrz_ready`` is high at every edge from the command to the gate's
fall (for ``tb_wr_lead_e0_gate``, low up to E0 and high at every edge after it).
Where the sector must be written, its 4,634 NRZ words must also be taken in
consecutive cycles.

The statistics tests hold ``m_stat`` while they write ``STAT_SNAP`` or
``CTRL.STAT_CLEAR``, so that the model counts exactly the status words that passed
before the write. Sectors with more than one global iteration are counted from
the model's status words.

Global iterations and scheduling
================================

The reference model runs every legal read sector through its global-iteration
loop once the sector's capture is complete: decoder pass, iterative soft-detector
pass with the decoder's extrinsic LLRs as priors, decoder pass, until the syndrome
is satisfied or the zone's budget is used. It keeps the status word and the 512
data beats after every pass count ``k`` from 0 to the end of that unforced run, and
the iterative detector's LLRs of every pass.

How many passes a sector gets depends on the schedule, so the scoreboard takes the
count ``k`` from the status word the block reports and compares every field and
every data beat with the model's result for that ``k``. A separate rule checker,
written from the sector-buffer chapter's scheduler section, then holds the count
to the rules listed in the following table.

==================================================== ==========================================
Rule                                                 Check
==================================================== ==========================================
Budget used unless the sector converged earlier      Without the forced flag, ``k`` equals the
                                                     unforced run's count
Fewer passes only with the forced flag               With the forced flag, ``k`` is below that
                                                     count and below the budget
Forced only with a full buffer or a missed deadline  A forced sector shared the buffer with
                                                     every slot busy, or is released no earlier
                                                     than its deadline less ``L_it`` and the
                                                     longest decoder pass
Release in order, each sector once                   LBA order, 512 beats with tlast on the last
Release bound                                        Last read-gate fall to status word, in
                                                     sector times, at most 3 (``+release_check``),
                                                     with no overrun flag
==================================================== ==========================================

The iterative instance's LLR stream (``it_sd_*``) is collected fragment by
fragment and compared, LLR by LLR, with the next expected pass of every
unreleased sector. Every fragment must match one, and the number of matched
fragments must cover the passes that the status words report. The instance's
input (``it_pk_*``, ``it_tgt`` and ``it_prior``, seen at the detector's own
ports) is compared in the same way, baud by baud: the stored sample, the
erasure flag and the prior of every baud, the target word of every group, a
count of ``LANES`` in every group but the last, and zero lanes above the count.
The model gives each pass's input from the sector's stored fragments and the
extrinsic LLRs of the decoder pass before it. A fragment cut by ``it_abort`` is
a prefix of its pass followed by one closing baud of zero. A sector forced
before its first pass is released with 512 data beats of zero, iterations zero
and the forced flag, in its turn.

The channel model makes chosen sectors hard with a local noise burst (``burst
sector=K start=N len=N snr=DB``). A burst of 4,000 bits at 12 dB over the data of
a sector at the nominal channel makes it fail every pass, so it needs its full
budget.

The scheduler tests are listed in the following table. Each runs in both builds
(``_large`` and ``_small``) unless the table says otherwise, and tests ending in
``_long`` are outside CI. Where the small build needs another stimulus, its case
file carries the suffix ``_small``.

============================== ======================================================================
Test                           Case
============================== ======================================================================
tb_sched_release               8 back-to-back sectors, sectors 4 and 5 hard, release bound held and
                               every release time printed
tb_sched_release32 (_long)     32 back-to-back sectors at 2.5 Gb/s (large) and 1.25 Gb/s (small),
                               sectors 5, 15 and 25 hard
tb_sched_younger               Sector 0 hard while sectors 1 to 3 are ready and converge at once.
                               Small build: sector 1 16,000 bits behind and its gate dropped at
                               bit 12,000, so that its first pass runs beside sector 0's
                               iterative pass, and sectors 2 and 3 converge at once
tb_sched_abort                 Sectors 8,000 bits apart, so that hard sector 0 is ready again
                               before younger sector 1's first pass writes out. That pass must be
                               abandoned at least once (``+need_abort=1``) and its restart
                               matches the model bit for bit. Small build: sectors 16,000 bits
                               apart and sector 1's gate dropped at bit 20,000
tb_sched_preempt_wo            Sectors 2,500 bits apart, so that hard sector 0 is ready again as
                               younger sector 1's first pass starts its write-out (a milder burst
                               keeps that pass from stopping early). The preemption
                               must be held off at least once (``+need_preempt_wo=1``), and the
                               bit-true compare of the later passes shows that the younger
                               sector's next pass read channel LLRs. Small build: as
                               tb_sched_abort, with the gate dropped at bit 18,500
tb_sched_forced0               Large build only. Fifteen local iterations and budget 2: hard
                               sector 1's first pass is abandoned for hard sector 0's final pass,
                               which then holds the decoder until sector 1's first pass no longer
                               fits (its gate falls 470 bits early to widen the margin). Sector 1
                               must be forced before its first pass (``+need_forced0=1``), with
                               512 zero beats, iterations zero and the forced flag
tb_sched_split                 Sector 6 split by a servo wedge while hard sectors 4 and 5 iterate.
                               Small build: the split after 500 bytes, while sector 5's first
                               pass runs
tb_sched_fill                  Eight failing sectors in a row fill the buffer: forced termination,
                               in-order release, no overrun and no hang
tb_sched_rgate                 Read gate drop in sector 2 while hard sectors 0 and 1 iterate. Small
                               build: the drop at bit 4,000, while sector 1's first pass runs
tb_sched_rst                   Reset of clk in a cycle with a decoder pass and an iterative pass both
                               running (``+rst_need_passes=2``), then a command in the first cycle
                               after it. Small build: the stimulus of tb_sched_abort, with the
                               reset during sector 1's first pass and sector 0's iterative pass
tb_sched_early                 High SNR: every sector reports exactly one global iteration
============================== ======================================================================

In the small build the two slots make every back-to-back sector but the last of
a command take the last free slot, which pulls the older sector's deadline in to
one sector time less the release time. That leaves less than ``L_it`` plus a
decoder pass after the first pass, so a sector followed at the normal gap by
another gets no second global iteration. The small-build variants of
tb_sched_abort, tb_sched_preempt_wo and tb_sched_rst therefore place sector 1
about 16,000 bits behind sector 0, so that it is allocated after sector 0's
iterative pass has started and the pulled-in deadline still fits sector 0's
second decoder pass, and drop sector 1's read gate early, so that its capture
ends just before sector 0's iterative pass does. A sector forced before its
first pass cannot arise in the small build: a pulled-in deadline there is at
least 8,841 cycles (at ratio 0.99), which fits the longest first pass (5,015
cycles), and with two slots a sector waits at most for one pass of the other
sector, far less than its own deadline.

The model's own self-test (``model_iter``) checks at a marginal SNR (20.5 dB) that
the global iterations converge more sectors than one pass, that the per-count
results and detector passes are identical in two runs, and that a burst sector
takes its whole budget.

Resets and commands at their limits
===================================

These tests reach the cases of the requirements' reset rule and the cover
points that need a command, a ratio or a formatter at its limit. Each runs in
both builds (suffixes ``_large`` and ``_small``), compares every stream, status
word and data beat with the reference model, and fails when its case was not
reached. The tests are listed in the following table.

========================= ====================================================== ====================================
Test                      Stimulus                                               Checks beyond the model
========================= ====================================================== ====================================
tb_rst_pclk_first         Reset of pclk alone in the second sector of a read,    ID read normally, ``pready`` low
                          with a write of IRQ_EN in flight. An APB read of ID    during the reset, channel registers
                          is driven in the first pclk cycle after the release    as before, IRQ_EN old or written
tb_wr_rst_pclk_first      As tb_rst_pclk_first, in the second sector of a write, As tb_rst_pclk_first, write-back
                          with read-back of four sectors
tb_rst_clk_ports          Reset of clk alone in the second sector of a write.    The six offers made in that cycle,
                          In the first cycle after it a command word, a write    and every stream port idle during
                          beat and all four readies are offered                  the reset
tb_overrun                ``m_rdata`` and ``m_stat`` held from the start, so     Overrun flag of every sector
                          that sectors SLOTS and SLOTS + 1 of a read find no     against the slot rule, at least two
                          free slot, then a read of two sectors                  overruns, no hang
tb_overrun_stat           ``m_stat`` alone held from the start, so that sectors  As tb_overrun
                          SLOTS + 2 and SLOTS + 3 of a read find no free slot,
                          then a read of two sectors
tb_six_bauds              Three sectors at ratio 0.76                            A cycle with six bauds (three in
                                                                                 the small build) at the equalizer
                                                                                 and at the gearbox input
tb_count256               A read of 256 sectors whose gates stop after three,    A command of 256 taken, 253 aborted
                          then CTRL.ABORT and a read of two sectors              sectors in order with zero beats
tb_read256 (``_long``)    A read of 256 sectors back to back                     A command of 256 taken, release
                                                                                 bound
tb_zone_busy              Zone 14 written in the first sector of a read of zone  A write met an active read of its
                          14 while a second read of zone 14 waits in the queue,  zone, and a queued command of it
                          then a third read
tb_reg_reset              Registers, counters and statistics moved away from     Every register against the register
                          their reset values, then a reset of clk alone in the   table after power-up and after the
                          second sector of a write, then a read of two sectors   clk reset, every writable register
                                                                                 but NP_DATA away before it
tb_gate_pair              With no command, rd_gate and wr_gate first sampled     ERR_GATE and IRQ_STAT.GATE after
                          high at one edge four times 40 cycles apart, each      each batch, every meeting of rises
                          falling 6 to 15 cycles later, then twice with          seen at the ports
                          servo_gate as well
tb_gate_meet_rd           wr_gate rising with a read's first fragment gate,      As tb_gate_pair
                          wr_gate and servo_gate with its second, then
                          servo_gate with rd_gate and with wr_gate, no command
tb_gate_meet_wr           rd_gate rising with a write's first fragment gate,     As tb_gate_pair
                          rd_gate and servo_gate with its second
tb_zone_take              Reads of one zone 5 sector (ratio 0.9375) taken 4, 5,  Each spacing met at the ports, the
                          8, 12, 16, 20, 24, 25, 26, 32 and 40 cycles before     32-cycle rule kept, every read ok
                          their first gate, each after a write of zone 6 (ratio  with flags 0 and every user bit
                          0.5) aborted before its gate, read back from the
                          block's NRZ without noise
tb_zone_take_rst          The same spacings, each read the first command after   As tb_zone_take
                          a reset of clk, with the sector from the model's own
                          write path
tb_zone_take_load         Reads taken 4 cycles before their first gate, each     As tb_zone_take, and each read taken
                          3 cycles after a zone write that moves its zone from   within 16 cycles of the zone write
                          ratio 0.5 to 0.9375, at the three disk speeds
tb_rgate_drop_pre         A read whose gate falls 64 bits into its preamble,     The read's spacing met at the ports,
                          aborted, then a read at another step taken 4 cycles    the second read ok with flags 0
                          before its gate and at least 32 after the fall
tb_apb_cut                No traffic. A TIMEOUT write, an ID read, a ZONE_CMD    ``pslverr`` high and ``prdata`` zero
                          write and a ZONE_CMD load, each cut by a reset of clk  for every cut access. After each
                          in every clk cycle from its setup phase to the last    reset TIMEOUT and the zone staging
                          before ``pready``, held 2 to 12 cycles. ``pclk`` and   read zero and the entry reads not
                          ``clk`` both at 3.0 ns, at a fixed phase per build     valid, then an access of the same
                                                                                 kind completes normally
tb_apb_cut_slow           As tb_apb_cut, with ``pclk`` at 12 ns                  As tb_apb_cut
========================= ====================================================== ====================================

The slot rule is that of the interface specification (section "Status order").
A capturing sector takes a slot when its first descriptor is accepted (the
capture start) and frees it when its status word enters the two-word queue
ahead of ``m_stat``. tb_overrun holds ``m_rdata`` and ``m_stat``, so that no
slot is freed. tb_overrun_stat holds ``m_stat`` alone, so that two status
words wait in the queue and the sectors behind them keep their slots. An
overrun sector is expected to report failed with the overrun flag alone, no
iteration, unsat zero and 512 zero beats.

In tb_zone_busy the active read must keep the entry it read at dispatch, and
the queued read and the later one must run on the new entry. The two entries
differ in target and budget. Every sector converges in one pass, so only the
target shows, in the equalizer stream. The model gives a queued command the
new entry when its case line says so (``queued=1``), and the testbench checks
that the command was queued when the write completed. Run with the old entry
predicted for the queued read, the test fails on the equalizer stream.

The expected register values of tb_reg_reset are typed from the register table
of the interface specification. The tb_gate tests count every stray rise as the
interface specification (section "Dispatch and fragments") does, also when
several meet at one edge, and a rise that meets the active command's own gate
must leave that command's fragment as the model predicts it. The control unit
test ``ctrl_regs`` reads every register and configuration output against the
register table after power-up and after a clk reset in a read fragment, and
checks the register header's reset values against the same table.
``ctrl_gates`` runs the same meetings of stray gates at the unit's ports and
then brings ``ERR_GATE`` [15:0] to 0xFFFE, where two more pairs must leave it
at 0xFFFF. ``ctrl_timeout_edge`` lets the next-fragment timeout fire in the
cycle before a split sector's gate, which still takes its fragment, and takes
the next read's second word at the edge of the timeout, where it is aborted
with the active read, or one edge later, where it runs normally.

The tb_zone_take tests hold both formatter rules of the interface specification
(section "Dispatch and fragments") while the zone step changes. Every read
follows a command at another step, or a reset of clk after which the zone port
holds the default entry, and its first read gate rises 4 to 40 cycles after the
read is taken. The spacing is counted from the edge that takes the read's second
command word to the first edge that samples ``rd_gate`` high, and the reference
model places the gate with the take field of its read line. Each test runs at
one disk speed, given by its suffix: ``_slow`` (-0.5%), ``_nominal`` (0) or
``_fast`` (+0.5%). A reset test is one case file in parts separated by
``reset clk`` lines. Each part runs as an episode of its own after the reset,
with the register settings loaded again.

In tb_zone_take_load the testbench leaves out its validity read after each zone
write (``zone_unchecked``) and sends the read at once, so that the read path
must take the ratio that the zone write formed.

In the pclk tests ``pready`` is checked during the reset under traffic.
The power-up reset before the first pclk edge is checked by pready_powerup
(section "Corner cases at the ports").

In the tb_apb_cut tests each kind of access first runs undisturbed, and the
``clk`` edges from the ``pclk`` edge that drives its setup phase to the rise of
``pready`` give its offsets. Offset 0 is 1 ps after the setup phase is driven,
and offset k is 500 ps after the k-th ``clk`` edge. The last offset is the last
one that still falls before ``pready`` rises. ``rst_n`` is released at a falling
``clk`` edge, and the checks start three ``clk`` and six ``pclk`` cycles later,
when the interface specification (section "Reset of clk alone") has the ``clk``
side ready again. Every cut is followed by an undisturbed access of its kind,
which must complete without ``pslverr`` and with the expected data, and whose
length also extends the offsets. A cut ZONE_CMD write may leave the entry as it
was or as written, but only whole, and a load after the reset must show it not
valid. The phase of ``pclk`` is set by ``+pclk_phase`` (the delay in ps before
its first half period) and its period by ``+pclk_period``.

Reads after a cut preamble
==========================

A read whose gate falls inside its preamble ends long before the read path has
finished with it, and the formatter rules of the interface specification
(section "Dispatch and fragments") let the next read's gate rise four cycles
after the fall, or 32 cycles after it when the zone step changes. These tests
place each read to the cycle after such a fall. They run in both builds, except
tb_cut_skew, which needs the second reader. They compare every stream, status
word and data beat with the reference model, and fail when any checker fires.
The tests are listed in the following table.

========================= ====================================================== ====================================
Test                      Stimulus                                               Checks beyond the model
========================= ====================================================== ====================================
tb_cut_pre                16 pairs of a read of zone 5 (ratio 0.9375) cut at     Every cut sector failed with
                          preamble bit c, then a read of zone 5 or zone 6        sync_fail, iterations 0 and 512
                          (ratio 0.5) g cycles after the fall and taken t        zero beats, every next sector ok
                          cycles before its gate, then a read of three sectors   with flags 0 and every user bit,
                          each cut in its preamble and a read of zone 6          every read placed to the cycle,
                                                                                 every corner below reached
tb_cut_run                Three reads cut in their preambles and three reads     As tb_cut_pre, and in a run past
                          whose gates are high for one cycle, each gate four     the slots every sector displaced
                          cycles after the last fell and followed by a read      by the next failed with the
                          four cycles later, then eight one-cycle reads five     overrun flag alone. In the large
                          cycles apart                                           build a read four cycles after
                                                                                 each run of three returned whole
tb_cut (``_long``)        128 pairs, at ratios 0.9375 and 0.99 against 0.5,      As tb_cut_pre and tb_cut_run
                          two reads of four cut sectors, and runs of three and
                          six cut reads and of three and eight one-cycle reads
tb_cut_skew (large)       SKEW at 255, then at -256, with reader 1 on the        As tb_cut_pre and tb_cut_run, and
                          medium later by the same skew and both readers         fails unless six one-cycle
                          weighted alike in the equalizer seed. At each skew     fragments were read at SKEW 255
                          and for zone 6 (ratio 0.5) and zone 8 (ratio 0.75),    and ratio 0.5
                          three one-cycle reads and a read cut at preamble bit
                          8, each run followed by a read of the same zone 4
                          cycles after its fall and of the other zone 32
                          cycles after it
========================= ====================================================== ====================================

A case line that begins with ``cut`` is expanded by the testbench into the
reads it names, with every choice drawn from the test's seed. The forms are
listed in the following table.

====================================== ===================================================================
Line                                   Reads
====================================== ===================================================================
``cut pairs=N zone=A other=B lba=L``   N pairs of a read of zone A cut in its preamble and a read of zone
                                       A or zone B
``cut sectors=N zone=A other=B lba=L`` One read of N sectors of zone A, each cut in its preamble, and a
                                       read of zone B
``cut run=N zone=A lba=L``             N reads of zone A cut in their preambles, each gate four cycles
                                       after the last fell, and a read of zone A
``cut short=N zone=A lba=L``           The same with gates high for one cycle, at the nominal disk speed
====================================== ===================================================================

A run line may also give ``next=B``, and the read after the run is then of zone
B, placed 32 cycles after the last fall when its step differs and four cycles
after it otherwise. ``bit=C`` on a ``run`` line cuts every read of the run at
preamble bit C. A ``reg`` line of a cut case is written only when every read
before it has reported its status, so that a write of SKEW falls outside
fragments (Kokopu-RDC Numerics: Timing Recovery, section "Registers used").

The cut falls at preamble bit c of 8 to 127. The gap g is counted from the
first edge that samples the last gate low to the first edge that samples the
next gate high, and is 4 to 160 cycles at the same step and 32 to 160 after a
change of step. The take t is counted from the edge that takes the second
command word to the same edge, and is 4 to 10 cycles. Each pair runs at a disk
speed offset of -0.5% to +0.5%. The first five pairs of a line are fixed, so
that every corner in the table below is reached, and a test fails when one of
them was not. A read may be taken before the cut gate falls, because the
testbench predicts the fall from the model's track position, up to four cycles
more before its gate than its gate comes after the fall. A read after an uncut
sector is placed from the fall seen at the ports and needs a gap at least three
cycles above its take. The model starts to play such a read in the cycle after
the last high cycle of the read ahead, so the testbench gives the model the take
counted from there.

The corners that the pairs of a test must reach are listed in the following
table.

============================== ======================================================
Corner                         Reached when
============================== ======================================================
Cut at bit 8, at bit 127       The pair's cut read fell at that preamble bit
Same step, gap 4 and gap 160   A read of zone A placed that gap after the fall
Other step, gap 32 and gap 160 A read of zone B placed that gap after the fall
Take 4 and take 10             A next read taken that many cycles before its gate
Offset -0.5% and +0.5%         The pair ran at that disk speed
Taken before the fall          A next read whose take is above its gap
============================== ======================================================

Each pair and each run starts when every earlier status word has been taken,
so that a cut sector and the read after it find a slot in the small build too.
A run of more reads than the buffer has slots for holds ``m_rdata`` and
``m_stat`` from its first command until 1,000 cycles after its last fall. No
slot is freed before every capture of the run has started, and each capture past
the slots takes the slot of the newest sector, whose gate rose a few cycles
before (Kokopu-RDC Interface Specification, section "Status order"). The sectors
from the SLOTS-th to the one before the run's last therefore report the overrun
flag, and the model is told so.
In the small build every run is held, and the read after it follows the
release. A run across commands is kept within the eight reads that may be
outstanding. A run of short fragments within one command is not placed,
because the model lays out the sectors of a command at their own track
positions, a sector apart.

The other units that keep state for each fragment are tested alone with runs
of short fragments. sdet_short_l8 and sdet_short_l4 send fragments of one to
eight groups, each ``pk_sof`` four or more cycles after the previous
``pk_eof``, with table writes and target changes between them, and compare
every LLR with the reference. They fail unless more than two fragments were in
flight at once, and the small build's test also fails unless a window number
came back within LAT. eq_burst_large and eq_burst_small raise first gates five
cycles apart and fail unless the command queue was filled to its depth.
sbuf_burst_large and sbuf_burst_small send 72 one-group fragments five cycles
apart with the read path's descriptor timing, then short commands with aborts,
and fail unless 50 (large) or 63 (small) fragments and more than 16 release
entries were held at once. sbuf_close_large and sbuf_close_small send eight
commands back to back, each ending in a split sector whose close follows its
first fragment by one cycle, with the next gate five cycles later, then random
commands with closes and aborts. They fail unless 57 (large) or 71 (small)
fragments and closes, eight of them closes, were held at once.

sdet_handover_l8 and sdet_handover_l4 follow long fragments at the minimum gap,
either at once or after seven single groups, with fragments whose table, R and
target differ from those of every fragment whose window precedes one of theirs
on an engine. They compare every LLR with the reference and fail unless a
window of another set started on an engine 32 cycles after a window of 25 or
more bauds, unless every such pair had two sets, and unless every rewrite of
the bauds-after store kept the margin given in the Kokopu-RDC Numerics: Soft
Detector, section "Schedule".

Slot reclaim in directed reads
==============================

A read whose capture starts with every slot allocated takes the slot of the
newest sector when that sector started fewer than ``T - floor(T/64)`` cycles
earlier (Kokopu-RDC Interface Specification, section "Status order"). These
tests decide from the ports alone which sectors must report the overrun flag.
The testbench's slot account (``+reclaim_account``) holds a slot from the gate rise of a
legal read sector's first fragment until its status word enters the two-word
status queue, which it places at the later of the last data beat's handshake
and the ``m_stat`` handshake that leaves room. The capture may start up to 32
cycles after the gate rise and the entry up to 16 cycles after its handshake,
so a sector whose outcome turns on a free inside these spans is left open, and
a test fails when more captures are open than it allows (none by default).
Each sector that the account makes overrun, and each open one released with the
overrun flag, is given to the reference model, which then expects the overrun
status word, 512 zero beats and zero ``m_stat_tuser``. The account also fails
every overrun flag that it does not give and every one that it gives but is
missing. A keep or avg sector whose outcome is known before the run is marked
with an ``overrun`` line of the case instead, so that the model's averaging
store follows it. With ``+reclaim_hold=A/B/..`` the formatter holds ``m_rdata`` until 400
cycles (``+reclaim_hold_after``) after the gate rise of read sector ``A - 1``,
and again from the release of sector ``A - 1`` until after the rise of sector
``B - 1``, so that every slot is allocated. The tests are listed in the
following table.

============================= ================================================== =====================================
Test                          Stimulus                                           Checks beyond the model
============================= ================================================== =====================================
tb_reclaim_split              A split sector whose second fragment is cut, the   The cut sector overrun with zero
                              next gate eight steps after the fall, with every   iterations and user bits, the whole
                              other slot held                                    sectors ok, one sure reclaim
tb_reclaim_split_first        A split sector whose first fragment is cut, with   The split sector not overrun, the
                              its second after the wedge                         next sector overrun, no reclaim
tb_reclaim_split_both         A split sector whose fragments are both cut, each  As tb_reclaim_split
                              next gate eight steps after the fall
tb_reclaim_abort              A read aborted by firmware after a cut sector,     The cut sector displaced, the
                              and a read taken eight cycles before its gate      aborted ones aborted, the new read
                                                                                 ok
tb_reclaim_keep               A cut keep read displaced by a whole read, then    The displaced read adds nothing to
                              an avg retry of its LBA                            the store, so the retry reports one
                                                                                 read, and AVG_STAT and AVG_LBA
tb_reclaim_avg                A cut avg read displaced by a whole read           As tb_reclaim_split
tb_reclaim_keep_final         A keep read cut in its preamble, so final once     The keep sector not overrun, the
                              captured, and a read 2,000 cycles after the fall   new one overrun
tb_reclaim_avg_write          A cut avg read, a cut write of its LBA and a read  The avg sector not overrun, the new
                              right after, with the serializer always ready      one overrun
tb_reclaim_keep_keep          A cut keep read displaced by a keep read that      The new keep sector owns the staging
                              fails under a noise burst, then an avg retry of    region and is swept, and the retry
                              the new one                                        combines two reads
tb_reclaim_decode (small)     Five groups at ratio 0.5 of a sector waiting for   Whole sectors ok, five sure
                              ``m_rdata``, one cut 4,200 bits in while it is     reclaims
                              decoded, and a whole sector 1,000 to 4,000 cycles
                              after the fall
tb_reclaim_run48              One read of 48 sectors, all cut but the 25th and   Order, no hang, both whole sectors
                              the last                                           ok, eight sure reclaims
tb_reclaim_fast               Eight sectors 0.5% fast, the first at its full     No overrun flag, and a capture that
                              budget, ``m_rdata`` and ``m_stat`` always ready    finds a slot freed after the one
                                                                                 before took the last
tb_reclaim_formatter          Sixteen sectors, seven of them cut, with           Every overrun flag as the account
                              ``m_rdata`` ready in one cycle of ten              gives it, at least one reclaim and
                                                                                 one overrun with none
tb_reclaim_rst1, _rst6,       A clk reset 1, 6 or 16 cycles after the gate rise  The reset reached, then an illegal
_rst16                        of a sure reclaim in tb_reclaim_split              read and a cut read checked by the
                                                                                 account
============================= ================================================== =====================================

Slot reclaim at the sector buffer
=================================

The sector-buffer unit testbench (``tb_kkp_sbuf``) keeps its own reference of
slots, ages, deadlines, pull-ins and releases, written from the Kokopu-RDC
Sector Buffer, section "Slot reclaim". Every scenario of the testbench checks
each reclaim against it, and the short reads of sbuf_map_small, sbuf_ctl_small,
sbuf_burst and sbuf_close reclaim slots too. A displaced sector must be released
with the overrun flag, the illegal and aborted flags of its first descriptor,
zero beats, zero iterations, zero unsat and zero user bits. An orphaned decoder
or iterative pass must end within four cycles of the allocation, and no column
of it may be taken from the allocation cycle on. The test fails on a capture
write of a displaced sector after the reclaim, and on a decoder or iterative
start on the slot in the cycle after its allocation. A pass chosen in the
reclaim cycle must be orphaned too, and an orphaned decoder pass gets no column
grant. The testbench shows every fragment's read gate as a one-cycle rise on
``ctl_rd_gate`` in the cycle its descriptor is offered, or at its planned cycle
when descriptors queue, and the reference times the age of the newest sector
between first gates.

sbuf_reclaim_large, sbuf_reclaim_small and their second seeds
(sbuf_reclaim_s2_large, sbuf_reclaim_s2_small) run the episodes listed in the
following table, apart from its last row. Each episode starts with every slot
free, holds ``m_rdata`` and fills all slots but one with sectors that are final
at once, so the episode's newest sector takes the last slot. The last row is
run by sbuf_stray_large and sbuf_stray_small, twice for each of its four
cases. Each test counts its cases and fails when one was not reached.

=================== =========================================================== ===============================
Case                Stimulus                                                    Checked
=================== =========================================================== ===============================
Queued              New descriptor 6 cycles after the newest sector's, whose    The new sector's flags,
                    ``pk_sof`` follows 40 cycles later (SM2 recovery)           alignment, target and stored
                                                                                lengths (iterative pass)
Samples             New descriptor 30 cycles into the newest sector's packed    As above (old one truncated)
                    stream
LLRs                New descriptor between the newest sector's last packed      As above (old one sync_fail)
                    group and its last LLR group
Ready               Newest sector captured and waiting behind an older          Displaced sector's status
                    sector's long decoder pass
Load                New descriptor during the first 90 column loads of the      ``dj_abort``, no later start
                    newest sector's pass                                        on the slot
Write-out           New descriptor after 3 ``dw`` and ``dx`` handshakes of the  Orphan aborted, no column
                    newest sector's pass, its iterative pass beside it          taken. The new sector, cut
                                                                                short, loads zero past its cut
                                                                                and releases its own data
Iterative           New descriptor 100 cycles into the newest sector's          ``it_abort``, no iterative
                    iterative pass, its decoder pass ended                      column taken
Done at allocation  The newest sector's final pass gives ``dj_done`` in the     Its result is dropped, and no
                    allocation cycle of the reclaim                             ``dj_abort`` follows that cycle
Chain               70 one-group sectors five cycles apart with the read        Each takes the slot of the one
                    path's descriptor timing, then a whole sector               before. No descriptor waits
                                                                                more than one cycle, statuses
                                                                                in order
Final keep          New descriptor 10 cycles into the newest keep sector's      New sector overrun
                    sweep, and 20 cycles after the capture end of a newest
                    keep sector with a sync failure
Write mark          Write event of the newest keep sector's LBA, and of the     New sector overrun
                    newest avg sector's, new descriptor 5 cycles later
Keep over keep      Newest keep sector owning the staging region displaced in   Newcomer owns the region and
                    its LLR capture by a keep sector                            sweeps its own LLRs. An avg
                                                                                read combines exactly those
Plain over keep     The same owner displaced by a plain sector, then a keep     Keep sector owns the freed
                    sector 30 cycles later takes that one's slot                region, sweep and avg read
Age limit           New gate and descriptor ``T_n - floor(T_n/64) - 1`` and     Reclaim, then overrun
                    ``T_n - floor(T_n/64)`` cycles after the newest sector's,
                    at steps 4,600,000 and 6,000,000, the new sector at the
                    other step
Pull-in margin      Oldest sector in its iterative pass when a whole sector     Next sector takes the oldest
                    takes the last slot, next sector ``ceil(0.9946 T) + 4``     sector's freed slot, which is
                    and ``T - floor(T/64)`` cycles after the whole one, with    released by ``a + T -
                    ``m_rdata`` free                                            floor(T/64) - 10``
Stray fragment      Second fragment (split set, nocap clear) with no split      Dropped. No status word for
                    pending. The last split sector was released and its slot    it, and every other sector's
                    taken by a whole sector that still captures or is decoded,  samples, LLR columns,
                    with every other slot held, or the split sector was         descriptor word and status as
                    overrun, or it still captures in its own slot. A split      without it
                    sector follows
=================== =========================================================== ===============================

The chain needs the displaced sectors' release entries to merge, because 70
separate entries would fill the release queue of 64 and hold the descriptors.

Slot reclaim after cut reads
============================

A sector whose read gate is cut short leaves its slot held long after its
capture has ended. These tests read a whole sector right after such sectors,
with ``m_rdata_tready`` and ``m_stat_tready`` high in every cycle, and hold
every read sector's outcome to the slot rule of the interface specification
(section "Status order"). They run in both builds and compare every stream,
status word and data beat with the reference model. The tests are listed in the
following table.

========================= ====================================================== ====================================
Test                      Stimulus                                               Checks beyond the model
========================= ====================================================== ====================================
tb_reclaim_cases          The small build's directed cases: reads of one sector  Every sector as the slot account
                          taken at once 58 cycles ahead of a whole sector, a     gives it, a displaced or overrun
                          sector cut at preamble bit 38 with its gate 45 bits    sector with the overrun flag
                          ahead of the preamble and a whole sector 21 cycles     alone and zero beats, a whole
                          after that fall. A sector cut at data bit 1,140 and a  sector ok with every user bit, a
                          whole sector 112 cycles after it. Three sectors cut    sector cut in its preamble with
                          in their preambles, then a whole sector. At ratio      sync_fail and zero beats, one cut
                          0.5, a cut sector and a whole sector 1,000 cycles      in its data truncated. Fails
                          later. The large build's case: one read of five        unless sectors were displaced and
                          sectors, a whole sector, three cut in their preambles  whole sectors followed cut ones
                          and a whole sector 17 cycles after the last fall
tb_reclaim                Ten episodes of a whole sector, one to SLOTS + 1       As tb_reclaim_cases, and fails
                          sectors cut at preamble bits 8 to 127 or at data bits  unless a whole sector was ok after
                          300 to 3,300, and a whole sector, at the top ratio     a cut one at both ratios, in each
                          (0.9375 large, 0.99 small) and at 0.5                  command form and in each gap band
tb_reclaim_runs           Four runs of 2 to 16 sectors, each but the last cut    As tb_reclaim_cases
                          with a chance of 0.8
tb_reclaim (``_long``)    60 episodes and 30 runs                                As tb_reclaim
========================= ====================================================== ====================================

A case line ``cut reclaim=N``, ``cut runs=N`` or ``cut sequence=FORM`` is
expanded by the testbench. The first two draw at zone A (the top ratio) and
zone B (ratio 0.5) from ``zone=A other=B``. Each gap is 4 to 160 cycles after the
last fall, 32 to 160 after a change of step, and is drawn from one of three
bands (4 to 15, 16 to 63 and 64 to 160). The disk speed of an episode is within
0.5% of nominal. The three command forms are listed in the following table.

========= ==========================================================================
Form      Commands
========= ==========================================================================
each      One read a sector, each taken 4 to 10 cycles before its gate
once      One read a sector, every command word sent at once
one       One read for the episode, each cut moving the next gate up to its gap
========= ==========================================================================

A directed line gives ``plan=S,S,...``, where S is ``whole``, ``preB`` or
``dataB`` followed by ``@G`` for its gap, ``/T`` for its take and ``:Z`` for its
zone, and ``take`` and ``offset`` (in thousandths of a percent) for the first
read and the disk speed. In the form of one read, a sector after a whole sector
keeps the gap of the track.

The slot account is kept from the ports. A sector holds a slot from its capture
start until its status word enters the status queue. The capture starts a fixed
number of cycles after the first edge that samples the sector's gate high, and
with ``m_stat_tready`` high the word enters a fixed number of cycles before the
edge that takes it. The specification gives neither number, so the account
keeps every sum of the two from 1 to 400 cycles as a candidate, each with an
account of its own, and drops the candidates that a status word contradicts.
The test fails when a status word fits none of them, and the log gives the range
left. The age of the newest sector is counted between gate rises, in which the
delay cancels, and a capture within eight cycles of the age limit fails the
test, because the stimulus keeps clear of it. A sector that the account makes
overrun or displaced is marked in the model, which then expects the overrun word
and zero beats. The cases counted are listed in the following table.

======================== ===========================================================
Case                     Counted when
======================== ===========================================================
Displaced                A sector reported overrun that every candidate displaces
Overrun with no reclaim  A sector reported overrun that found every slot held and the
                         newest too old
Whole after a cut        A whole sector ok after a cut sector, by gap band, ratio and
                         form
======================== ===========================================================

Zone-table writes at the control unit
=====================================

A zone-table write holds its APB access while the ratio of the entry's step is
formed, 28 ``clk`` cycles on the ``clk`` side, so a reset of ``clk`` or a
dispatch can meet it. The control unit testbench drives these meetings at the
unit's ports. Every timed access starts at one phase of ``clk`` against
``pclk``, so that an offset in ``clk`` cycles names the same cycle of the access
in every run. The expected ratio is the testbench's own floor(2^46 / step). The
tests are listed in the following table.

========================= ====================================================== ====================================
Test                      Stimulus                                               Checks
========================= ====================================================== ====================================
ctrl_zone_rst             A ZONE_CMD write (operation 0) with a reset of clk     Reset asserted with ``pready`` low
                          asserted in one cycle of the access, one run for each  in every run, ``pslverr`` high,
                          cycle from the setup edge to the last with ``pready``  every entry not valid, the entry
                          low. Then another value written to the entry, read     read back whole (old or new), then
                          back with operation 1 and read by a command            the value, validity, ``ctl_zone``
                                                                                 and ``ctl_ratio``
ctrl_zone_race            A ZONE_CMD write to an entry while a read of it waits  Old or new entry with its own ratio,
                          behind a read whose gate falls from 6 cycles before    never mixed, old before the access
                          the setup edge to 5 cycles after ``pready``, one run   and new after ``pready``, never old
                          for each cycle                                         after new, both seen, port steady
                                                                                 while the read is active
ctrl_zone_rst_read        An entry written and read by a command, a reset of     Default entry (step 8,388,608,
                          clk, a read of two sectors naming the entry, then the  budget 1) and ratio 2^23 during the
                          entry written again and read                           illegal read, illegal statuses,
                                                                                 ERR_CMD, IRQ_STAT.CMD, entry kept
                                                                                 but not valid, then the new entry
                                                                                 and its ratio
========================= ====================================================== ====================================

ctrl_zone_rst first times a zone write and a read-back against a plain register.
They must take 26 and 2 ``clk`` cycles more, within one ``pclk`` and one ``clk``
period of crossing jitter. The interface specification keeps the entries over a
reset of ``clk`` and does not say whether an interrupted write leaves the old or
the new content behind the cleared valid bit, so either is accepted, but only
whole. Each reset falls 2 time units after a ``clk`` edge, where no ``pclk``
edge falls, so that it is never in the time step of the edge that raises
``pready``. The access is then pending for 46 ``clk`` cycles after its setup
edge, and the resets in the last 10 of them come after the ``clk`` side has
stored the entry, while its answer crosses back to ``pclk``.

ctrl_zone_race places a dispatch and the write's completion in one cycle
somewhere in its sweep. A dispatch ordered first keeps the old entry, so the
test accepts a single change from old to new at any offset, but no new entry
before the access starts or earlier than 24 cycles after its setup edge (28
``clk`` cycles less the four in which the dispatch may follow the fall).

APB handshake at a reset of clk
===============================

The clock-crossing handshake of the APB bridge is tested alone by
``common_cdc``, with source and destination periods of 34 and 12 time units.
Every completion is checked against the times of the destination resets. A
completion without an error must have no reset between its take and the edge
that registers it, and a request that failed must not have started after the
last reset before its failure. The reset cases are listed in the following
table.

========================= ====================================================== ====================================
Case                      Stimulus                                               Checks
========================= ====================================================== ====================================
Reset in a handshake      A destination reset 2 time units after each            The request fails, in every cycle.
                          destination edge from the take to the completion,      Each cycle reached, and the request
                          held 1 to 5 cycles, with the consumer answering at     in the synchronizer, executing and
                          once and after 3 cycles                                acknowledged each reached
Request after a short     A reset of 4, 16 or 40 time units at each of the 17    No failed request starts. A request
reset                     destination phases, then a request issued 0 to 9       taken later than 3 destination plus
                          source cycles after the release                        6 source cycles after the release
                                                                                 completes. A completion and a
                                                                                 request sent and then failed are
                                                                                 both reached
========================= ====================================================== ====================================

Cover points
============

The cover points below are cover properties on the block's ports and stream
wires (``dv/cov/kkp_cover.sv``), counted by ``make coverage`` over every top-level
test of the CI set.

* Every command field at its limits (count 1 and 256, split at 256 and 4,352 bytes).
* An illegal read and an illegal write followed by legal commands.
* Abort and timeout in the middle of a command.
* The read and write queue at its limit with a servo command behind it.
* A zone-table write during a command.
* SM1 found, SM1 lost with SM2 found, both lost.
* An asperity over SM1, and over the first half of the preamble.
* The read gate falling in the middle of a sector.
* Partial groups of every count from 0 to LANES at the equalizer and gearbox.
* Each reset alone in mid-traffic, and an access in the first cycle after it ends.
* A servo wedge between two sectors of a read and inside the split of a sector,
  with earlier sectors still being decoded.
* A servo word held on ``m_servo`` by ``m_servo_tready``.
* A servo wedge whose address mark is missing, and one with a low-confidence
  track ID.
* A reset of ``clk`` inside a servo wedge, and a servo command in the first cycle
  after it.
* A PES word with ``tlast`` and one followed by its RRO word, RRO words at the
  extremes of 12 bits, with each parity flag and with low confidence.
* The mark-missing RRO word after a missing servo mark, after a gate that fell
  before the field's end, and after a full gate with no RRO crossing.
* A servo gate that finds both words of the wedge before it held, and RRO
  words with reads or writes outstanding.
* SV_RRO writes during a wedge: ENABLE cleared with an RRO word due, ENABLE
  set during a wedge, and BITS changed during a wedge.
* A reset of ``clk`` between the PES and RRO words, and a PES word first after
  a reset.
* Read sectors released after each global-iteration count from 0 to the budget,
  with and without the forced flag.
* A decoder pass abandoned for an older sector, and a preemption held off by a
  write-out.
* A reset of clk with a decoder pass and an iterative pass running.

Servo wedges
============

The channel model records a servo wedge in the format of the servo registers as
the case leaves them, with the data channel's density, noise, jitter, frequency
offset, DC and asymmetry. The preamble and the address mark are written across
tracks, the Gray code of each track on its own band, and each burst on its
stripes. The reader is one track wide by default and reads every band in
proportion to its overlap, so a reader between two tracks sees both Gray codes.
The wedge is read back as Lorentzian pulses, which is the readback that the
numerics chapter's symbol values assume. A servo command plays its wedge in the
next wedge window of a running read or write once it has been taken, or on its
own when no window comes first. A read or write has a window inside every split
sector and, with the channel field ``wedges``, after every given number of
sectors.

The RRO fields are recorded after burst D only on request, and the same fields
are written on every track. The fields of a servo line that record them, or
that end the wedge early, are listed in the following table. Registers are
those that the case has left when the line is fed.

=============================== ==================================================
Field                           Effect on the recorded wedge
=============================== ==================================================
``rro=R,W``                     The pad, the RRO mark of SV_RMARK, then the read
                                value R and the write value W as SV_RRO.BITS
                                dibits each, followed by its even-parity dibit. R
                                and W must fit that many bits as two's complement
                                numbers. Without this field the medium after burst
                                D is erased.
``rro_parity=read|write|both``  The wrong parity dibit for the read value, the
                                write value or both.
``rro_mark=erased``             The RRO mark is left erased.
``drop=N``                      ``servo_gate`` falls in the cycle that carries
                                wedge sample N (64 or more), before its normal
                                fall.
=============================== ==================================================

For example, ``servo wedge=417 track=12 rro=120,-35 rro_parity=write`` reads
track 12 with a read correction of 120 and a write correction of -35, and the
write value's parity error flag set. With SV_RRO.ENABLE set, the model
predicts the RRO word after the PES word, with ``m_servo_tlast`` on the RRO
word, and its outcome (values decided, RRO mark missing, gate fall or servo
mark missing) and due cycle.

The model's own test (model_rro) plays wedges in both builds and compares
every PES and RRO word and due cycle with the servo unit testbench's
reference, which decodes the same samples and gate on its own. It also checks
the decoded values against the recorded ones over the full range of 12 bits,
and of 1, 5 and 16 bits, a parity error in each value and in both, an erased
RRO mark, no RRO field, gate falls before, inside and after the RRO field, a
missing servo mark, register changes between commands, weak dibits at a fifth
of the amplitude, and wedges at 8 dB SNR, where some words must have low
confidence or a wrong value. Each case counts that it was reached.

Every servo word is compared in full with the model's bit-true prediction. The
testbench also checks each word's timing against the numerics chapter. A word
whose mark was found must be offered on ``m_servo`` exactly 33 cycles after the
cycle in which the last sample of burst D was on ``adc_smp``, and a word whose
mark is missing 26 cycles after sample WE, unless an earlier word still waits
there. The PES latency of every word with a mark is printed and must not
exceed 48 cycles. The PES error is the word's PES less the reader's true
position from the centre of the track it reports, in tracks.

The servo tests are listed in the following table. Each runs in both builds.

========================= ================================================= =====================================
Test                      Stimulus                                          Checks beyond the model's words
========================= ================================================= =====================================
tb_servo_sweep            30 wedges from -0.75 to +0.75 track off centre,   PES error within 0.1 track, printed
                          on an even and an odd track ID, at reset values   with its worst and rms values, at
                                                                            least 4 low-confidence and 16
                                                                            confident words
tb_servo_nomark           A wedge recorded without its mark among good      Mark-missing word and its timing, no
                          wedges, and one with its mark 40 samples late     hang, the next wedges confident
tb_servo_lowconf          Readers on track, between two tracks, and under   At least 4 low-confidence and 3
                          an asperity over the Gray field, with the gain    confident words
                          and the mark threshold doubled and CONF_THR 12
tb_servo_bp               20 wedges with ``m_servo_tready`` high in 30% of  Words held without change, and never
                          cycles                                            two results held at a servo gate
tb_servo_dr7              A servo command behind eight outstanding reads    Taken within two cycles and served in
                                                                            the next wedge window of the read
tb_servo_split            A 4-sector read with wedges between its sectors   Four wedges between read fragments,
                          and inside the split of sector 2                  read sectors as the model predicts
tb_servo_format           Another wedge format through the servo            At least 2 mark-missing and 3
                          registers: 12 Gray bits, burst period 8, bursts   confident words
                          of 40 every 48 samples, a narrower search window,
                          one mark before the window and one not recorded
tb_servo_zone             Wedges read at ratio 0.5 and at ratio 0.99, whose Six confident words, PES error within
                          pulses differ in width by two in samples          0.1 track
tb_servo_write            A 3-sector write with wedges between its sectors  Three wedges between write fragments,
                          and inside the split of sector 1                  NRZ words as the model predicts
tb_servo_b2b32 (long)     A 32-sector read with a wedge after every sector  32 wedges between read fragments
                          and inside the split of sector 9
tb_servo_rst              A reset of ``clk`` 40 cycles into a wedge, then   No word of the cut wedge, the next
                          a servo command in the first cycle after it       command's word as predicted
tb_servo_rst_pipe         As tb_servo_rst, with the reset between the end   As tb_servo_rst
                          of burst D and the word
tb_servo_latency          Marks from 60 samples early to 60 samples late,   Worst PES latency printed against
                          and the disk 0.5% fast and slow                   the limit of 48 cycles
tb_servo_late             Three wedges with ``m_servo_tready`` low until    The third gate finds two results held
                          400 cycles after the third gate, then a fourth    (``+servo_late=1``), its word carries
                          wedge                                             its wedge number, and a missing mark
                                                                            leaves track, PES and confidence
                                                                            zero. ERR_GATE and IRQ_STAT.GATE
                                                                            stay clear, the fourth word as
                                                                            predicted
tb_servo_late2            Four wedges with ``m_servo_tready`` low until     Gates 3 and 4 find two results held
                          400 cycles after the fourth gate. The fourth      (``+servo_late=2``), ERR_GATE reads
                          gate comes while the third command still waits,   0x00010000, IRQ_STAT.GATE set, words
                          and the testbench raises one more gate for the    3 and 4 carry their wedge numbers
                          fourth command at the end
tb_servo_stray            Servo gates with no servo command waiting, one    ERR_GATE reads 0x00020000 and
                          ahead of a 2-sector read and one at the end,      IRQ_STAT.GATE is set. Read sectors
                          and a servo command after the read                and the servo word as predicted
========================= ================================================= =====================================

The model assumes that the demodulator is ready at every servo gate, which holds
while at most one earlier wedge has words not yet taken and the gate comes no
earlier than the cycle in which the numerics chapter puts the demodulator's
ready after the wedge before it. The testbench fails a test that breaks either
rule, because the wedge would then start later than the model's, except in
tb_servo_late. There the command of a gate that finds two results held is taken
late, when the first of them leaves, and its wedge is counted from then. The model cannot predict that word, so only its wedge
field is compared, together with the rule that a missing mark leaves track,
PES and confidence zero. The 48-cycle PES latency applies to a word that was
not held behind an earlier one. The model's own test (model_servo) checks the
prediction against the recorded position and track without the block: the PES
within 0.02 track of the true position with the noise off, and the burst
amplitudes of a synthetic wedge against the chapter's formula in real
arithmetic.

The unit tests servo_lowsnr_large and servo_lowsnr_small play 600 wedges at
50 ADC LSB of noise rms with a readback amplitude of 65 to 80, and compare the
mark position of every wedge with the largest correlation after the first
crossing, which the unit testbench's wedge generator computes on its own. Each
fails unless some wedge had its first local maximum at or above the threshold
elsewhere, the case that a search for the first local maximum gets wrong. Run
against the earlier first-local-maximum search, servo_lowsnr_large misplaced 3
marks and servo_lowsnr_small 4, and both failed.

Repeatable-runout fields
------------------------

With the RRO fields enabled every servo word is compared with the model,
together with its ``m_servo_tlast``. The testbench also frames the words on
its own. It takes SV_RRO.ENABLE from the APB writes at the port, as the
command latches it when its gate rises (a write that changes ENABLE and whose
span from its setup phase to ``pready`` meets the take fails the test), and
expects one word with ``tlast`` or two words with ``tlast`` on the second. Bit 7
of each word must give its type, the reserved bits must be zero, and a wedge
may end without ``tlast`` only across a reset of ``clk``, after which the first
word must be a PES word. The RRO word is timed from its named sample by the numerics
chapter's latency table (``dv/servo/kkp_tb_servo_lat.svh``), or in the cycle
after its PES word is taken when that is later, and its latency after the
field's last sample must not exceed 48 cycles. The model's own due cycle for
the RRO word is printed where it differs from the table, and is not used.
The RRO tests are listed in the following table. Each runs in both builds.

========================= ================================================= =====================================
Test                      Stimulus                                          Checks beyond the model's words
========================= ================================================= =====================================
tb_servo_rro_sweep        Off-track sweep over two tracks with RRO values   Every value as recorded, both
                          across the 12-bit range and its extremes, then    extremes of 12 bits decided in each
                          fields of 16 bits and of one bit                  value, PES error within 0.1 track
tb_servo_rro_off          RRO fields recorded with SV_RRO.ENABLE clear, at  One word per wedge with ``tlast``,
                          the reset value and with the other fields         each at the release 1.0 latency
                          changed
tb_servo_rro_odd          A wedge without its servo mark, and gates that    RRO words after a missing mark (2),
                          fall in the RRO window, among the dibits and at   after a gate fall (3), and decoded
                          the last dibit, each followed by ordinary wedges  words right after them (4)
tb_servo_rro_errors       Parity errors in the read value, the write value  Both parity flags (2 each) and
                          and both, an erased RRO mark, and a wedge with no words without an RRO crossing (3),
                          RRO field                                         values as recorded
tb_servo_rro_lowconf      Sixteen wedges at 9 dB SNR, then three at 24 dB   At least three RRO words with the
                                                                            low-confidence flag
tb_servo_rro_bp           24 wedges back to back, with a consumer that      A gate that finds both words of the
                          takes one word and then holds the next for a      wedge before it held, four times;
                          random time, but never holds the words of a       every word as recorded
                          wedge once a newer one is taken
tb_servo_rro_read         A 4-sector read with RRO wedges between its       Four wedges between read fragments,
                          sectors and inside a split, ``m_servo_tready``    values as recorded
                          high in 60% of cycles
tb_servo_rro_write        A 3-sector write with RRO wedges between its      Three wedges between write
                          sectors and inside a split                        fragments, values as recorded
tb_servo_rro_latency      Marks from 60 samples early to 60 samples late,   Worst PES latency with the fields
                          the disk 0.5% fast and slow, fields of 12, 1 and  on and worst RRO word latency,
                          16 bits, SV_RWIN at its reset value               printed against the table and 48
tb_servo_rro_regs         SV_RRO writes of an ENABLE clear, an ENABLE set   Each kind of write in each of the
                          and a BITS change placed before a command is      four phases, placed from the port
                          taken, in the PES part, in the RRO field before   (``+rro_phases``)
                          the PES word and between the PES and RRO words
tb_servo_rro_rst_pes      A reset of ``clk`` after burst D of the first     The reset before the PES word
                          wedge, then a servo command and an APB access in  (``+rro_gap=0``), a PES word first
                          the first cycle after it                          after it
tb_servo_rro_rst_mid      As tb_servo_rro_rst_pes, with the reset between   The reset between the words
                          the PES and RRO words                             (``+rro_gap=1``)
tb_servo_rro_rst_end      As tb_servo_rro_rst_pes, with the reset after the The reset after the RRO word
                          RRO word and before the next gate                 (``+rro_gap=2``)
========================= ================================================= =====================================

The writes of tb_servo_rro_regs are timed by waits after each command, one
case file for each build. A write is placed only when its whole span, from its
setup phase to one cycle after ``pready``, lies inside the phase, so a test
whose waits drift fails as not reached. At a 0.5% speed offset the RRO values
of tb_servo_rro_latency are decided wrong, with low confidence, because the
field lies more than 1,000 samples behind the servo mark, so that test does not
hold the values to the recorded ones.

The unit testbench drives the demodulator's gate level and the three RRO
registers directly and decides both words with its own reference, whose RRO
part the model's test (model_rro) also checks. Every word is compared in full,
with its type bit and ``tlast``, and every word taken without backpressure must
be offered in exactly the cycle that the latency table gives. A word whose
reference needs samples after it, as a gate fall does, is judged once they are
in. The unit tests are listed in the following table. Each runs in both builds.

========================= ================================================= =====================================
Test                      Stimulus                                          Checks beyond the reference's words
========================= ================================================= =====================================
servo_rro                 The extremes of every field length from 1 to 16,  Values and parity flags as recorded,
                          and 0 and 20, then 144 wedges of every kind:      each case counted: both parity
                          random values, a parity error in either value or  flags, low confidence, no crossing,
                          both, an erased RRO mark, no servo mark, the gate missing servo mark, gate falls in
                          falling at random in the field, in the cycle of   the cycle of the last sample and the
                          its last sample or the one after, and early in    one after, inside the field and in
                          the window, weak dibits, another wedge format,    the window, and the latency of each
                          the RRO mark reversed or inverted, and the        kind of RRO word timed
                          fields off, half of them with random
                          backpressure
servo_rro_regs            SV_RRO.ENABLE cleared and set, and BITS changed,  Each kind of write in each phase,
                          before the command is taken, in the PES part, in  placed from the cycles of the words
                          the RRO field and after the PES word, twice
servo_rro_spacing         60 commands, each waiting on the port, so that    Ready rises in the cycle the chapter
                          each wedge starts as soon as ready rises, and a   gives after the last wedge when no
                          consumer that takes one word at a time            older wedge holds words, never with
                                                                            two wedges holding words; counts of
                                                                            commands at that cycle, after a wait,
                                                                            and with both words of the last wedge
                                                                            held
servo_rro_reset           A reset of ``clk`` before the PES word, between   Each gap twice, the command taken at
                          the words and after the RRO word, with a command  the second edge, and its PES word
                          offered from the release                          first
servo_rro_lowsnr          600 wedges at the noise of servo_lowsnr (50 ADC   RRO words with low confidence
                          LSB rms, amplitude 65 to 80), 12-bit values       reached, value errors against the
                                                                            recorded values printed
========================= ================================================= =====================================

Cases that a test must reach
============================

A test aimed at a race or a corner case counts the times its case occurs and
fails when the count is below the one it is given. The counts are plusargs of
the testbench, and each is listed in the following table.

========================== ==================================================== ==============================
Plusarg                    Case counted                                         Tests
========================== ==================================================== ==============================
``need_abort``             A decoder pass abandoned for an older sector         tb_sched_abort
``need_preempt_wo``        An iterative pass that ends during a younger         tb_sched_preempt_wo
                           sector's write-out, followed by a pass of another
                           slot
``rst_need_passes``        The clk reset waits for a cycle with a decoder and   tb_sched_rst
                           an iterative pass running, and fails without one
``need_forced0``           A read status with the forced flag and iterations    tb_sched_forced0
                           zero
``need_fill``              A forced sector that shared the buffer with every    tb_sched_fill
                           slot allocated
``need_drop_busy``         A truncated sector whose read gate fell while a      tb_sched_rgate
                           decoder or iterative pass ran
``need_split_busy``        A split sector whose first part's read gate fell     tb_sched_split
                           while a decoder or iterative pass ran
``need_beside``            A decoder pass started while an iterative pass ran   tb_sched_younger
``need_reset_gate``        A reset of either clock with a read or write gate    tb_rst_clk, tb_rst_pclk,
                           high, after an earlier fragment                      tb_wr_rst_clk,
                                                                                tb_wr_rst_pclk
``need_reset_older``       Such a reset before the status word of that earlier  tb_rst_clk, tb_rst_pclk
                           fragment's sector has been taken
``apb_cut``                A reset of clk falling with the access in flight at  tb_apb_cut, tb_apb_cut_slow
                           every offset of each access kind (a flag)
``need_servo_cut``         A clk reset after a servo gate whose word has not    tb_servo_rst,
                           been offered                                         tb_servo_rst_pipe
``servo_late``             A servo gate that finds two results held             tb_servo_late,
                                                                                tb_servo_late2
``need_servo_behind``      A servo command taken with that many reads and       tb_servo_dr7
                           writes outstanding (8, the limit)
``rro_decoded``,           RRO words with the values decided, without an RRO    tb_servo_rro_*
``rro_nomark``,            crossing, after a gate fall and after a missing
``rro_gate``,              servo mark
``rro_missing``
``rro_parity``             RRO words with each parity flag                      tb_servo_rro_errors
``rro_low``                RRO words with the low-confidence flag               tb_servo_rro_lowconf
``rro_after``              Decoded RRO words right after a missing mark or a    tb_servo_rro_odd
                           gate fall
``rro_full``               Servo gates with both words of the wedge before      tb_servo_rro_bp
                           held
``rro_gap``                A clk reset in the given gap of a wedge with the     tb_servo_rro_rst_*
                           fields on, and a PES word first after it
``rro_phases``             Each kind of SV_RRO write in each phase of a wedge   tb_servo_rro_regs
                           (a flag)
``rro_extremes``           Both extremes of 12 bits decided in each value (a    tb_servo_rro_sweep
                           flag)
``pes_only``               PES words with the fields off offered in the cycle   tb_servo_rro_off
                           the table gives
========================== ==================================================== ==============================

The occupancy behind ``need_fill`` counts a slot as free from its sector's last
data beat, which is never later than the block frees it, so a sector is counted
only when the buffer was surely full. The abort and timeout tests of the write
path (tb_wr_abort, tb_wr_timeout) reach their case by construction: the model
expects the aborted flag on the sectors whose gates never come, so a missed
abort fails the status compare.

tb_servo_rst_pipe and tb_servo_rst_burst also check, from the model, that
the reset falls after burst D (``need_servo_after_d``, section "Corner cases
at the ports"). The scheduler unit tests of both builds (sbuf_sched_large,
sbuf_sched_small and their second seeds, sbuf_sched_s4_large and
sbuf_sched_s4_small) fail unless a decoder pass was abandoned. The small
build's random sectors abandoned no pass on either seed, because an
allocation beside a busy slot pulls the older sector's deadline in, so its
scenario ends with a pair of sectors timed for the case. The younger sector
arrives 2,500 cycles into the older one's
iterative pass, which leaves the pulled-in deadline room for the older
sector's final pass, and is cut short at 23,100 bits so that its first pass
starts about 300 cycles before that iterative pass ends. The unit test
sbuf_reset fails unless its reset falls with sector 2 presented and an
earlier sector not yet released.

A pass whose deadline stays where it was at its start has presented all its
groups by that deadline, because ``L_it`` covers the detector's latency. A
fragment is therefore cut at the iterative detector's input in two cases. A
younger sector's allocation pulls the deadline in during the pass, which
tb_it_cut reaches, or the decoder pass beside whose write-out the iterative
pass began converges, which tb_conv_wo reaches.

Corner cases at the ports
=========================

The tests below reach cases that the tests above leave out. Each compares
every stream, status word, data beat, NRZ word and servo word with the
reference model, as the other top-level tests do, runs in both builds
(suffixes ``_large`` and ``_small``) and fails when its case was not reached.
The tests are listed in the following table.

========================= ====================================================== ====================================
Test                      Stimulus                                               Checks beyond the model
========================= ====================================================== ====================================
tb_zone_illegal           A read of zone 15 waits behind an active read of       The write met the queued command
                          zone 14 when zone 15 is written with a budget of       (``+need_zone_queued=1``). Both
                          zero, which leaves the entry not valid, then a read    sectors failed with the illegal
                          of zone 14                                             flag, iterations 0 and zero beats,
                                                                                 their discarded fragments' streams
                                                                                 on zone 14's entry, ERR_CMD 1 and
                                                                                 IRQ_STAT.CMD set
                                                                                 (``+expect_err_cmd=1``)
tb_zone_illegal_wr        A write of zone 15, split at 1,874 bytes, waits        The write met the queued write at
                          behind an active write of zone 14 when zone 15 is      the ports
                          written with a budget of zero, then a write of zone    (``+need_queued_write=1``).
                          14 and a read-back of the legal sectors                Both sectors failed with the
                                                                                 illegal flag, its three gates and
                                                                                 1,024 beats taken, no NRZ word,
                                                                                 ERR_CMD 1 and IRQ_STAT.CMD set,
                                                                                 read-back of every legal sector
tb_overrun_split          Releases held from the start until the first part of   The split sector reports the
                          the split sector (sector 4, or 2 in the small build)   overrun flag alone, a slot is free
                          found no free slot, then resumed, with a wedge of      when its second part's descriptor
                          8,000 bits before the second part                      is accepted
                                                                                 (``+need_split_overrun=1``), the
                                                                                 next sector takes a slot, and the
                                                                                 slot rule of tb_overrun holds
tb_wr256 (``_long``)      A write of 256 sectors, the last one split at 4,352    Every NRZ word and code of the 257
                          bytes, with a precompensation table using every code   fragments (1,186,330 words), a
                                                                                 command of 256 taken
tb_wr_abort_cmd           As tb_wr_abort, with the next write command sent at    The command is taken before the
                          once after the abort and its first gate 12,000 bits    last aborted status leaves and its
                          later                                                  first gate rises after it
                                                                                 (``+need_abort_rule``), read-back
tb_servo_rst_burst        A reset of ``clk`` 130 cycles (245 in the small        The reset falls after burst D and
                          build) after the first servo gate, then a servo        before the word is due
                          command in the first cycle after it                    (``+need_servo_after_d=1``)
pready_powerup            Power-up from a random initial state in which the      ``pready`` low at every 250 ps from
                          bridge's ready register is high, with no traffic       the fall of ``presetn`` to the
                                                                                 first pclk edge
tb_it_cut                 Large build: hard sector 0 at ratio 0.5 and budget     A fragment cut at the detector's
                          15, and sector 3 of the next read, at step             input (``+need_it_cut=1``), which
                          4,236,686, takes the last free slot 143 cycles into    the input and LLR monitors match as
                          sector 0's third iterative pass. Small build: hard     a prefix of its pass. Sector 0
                          sector 0, and a read at that step takes the other      released with the forced flag and
                          slot 64 cycles into its first iterative pass           the model's result of its last
                                                                                 decoder pass
tb_conv_wo                Four sectors 16,000 bits apart with one local          An iterative pass cut within 16
                          iteration per decoder pass and a budget of 3, so that  cycles of a converged pass's
                          a sector whose errors its first pass corrects          ``dj_done`` (``+need_conv_wo=1``),
                          converges without a stop after its extrinsic           which the input and LLR monitors
                          write-out                                              match as a prefix of the model's
                                                                                 pass after convergence
========================= ====================================================== ====================================

In tb_zone_illegal and tb_zone_illegal_wr the model makes the queued command
illegal when the zone line with ``queued=1`` leaves the entry not valid. Its
fragments then keep the zone port at the entry of the command before it, and
its sectors are expected failed with the illegal flag. A queued write still
expects its data beats and no NRZ word. The model's own test (model_cmd)
checks these expectations for a read and for a write, and that a command
already illegal, or one of another entry, is refused on such a line.
Predicted with the old entry, the queued read would be decoded and the queued
write would drive NRZ, and each would fail the compare. The queued write is
counted from the gate rises at the ports: the commands ahead of it still had
fragments to start when the zone write completed.

In tb_conv_wo every sector is read alone, so the iterative pass that begins
beside a write-out is on the sector of that pass. All four sectors of each
build reach the case.

In tb_overrun_split the second part's descriptor arrives with every slot free,
so a sector buffer that allocated a slot to it, or decoded the sector, would
fail the status and data compare.

tb_wr_abort_cmd keeps the formatter rule of the interface specification
(section "Dispatch and fragments") that the next write gate rises only after
the last aborted write status has left on ``m_stat``. tb_wr_abort_next breaks
that rule, with its first gate 31 cycles after its command and about 900
cycles before the last aborted status. Every test prints the cycles of the
abort, of the next write command, of the last aborted write status and of the
next write gate.

The model gives a servo wedge only when its play ends, which in the small
build comes after the word is due. At the reset the testbench therefore steps
the cut episode's model on alone until it gives the wedge, and compares the
reset cycle with the cycle of burst D's last sample and the word's due cycle.
Burst D ends 114 cycles (229 in the small build) after the first gate, and the
word is due 33 cycles later.

pready_powerup fails as not reached when the bridge's ready register starts
low, so it runs on seeds whose random state starts with it high (1 in the
large build, 3 in the small build). The port itself is masked by the
synchronized reset, which may start low, so the register is read. The
coverage build starts from a zero state, so these tests carry no ``tb_``
prefix and stay out of the coverage runs.

In tb_it_cut the allocation of the last free slot pulls the iterating
sector's deadline in to the capturing sector's time less the release time,
4,160 cycles in the large build and 8,841 in the small build at step
4,236,686, shorter than the pass's groups after its start.

The counts of these tests are plusargs, listed in the following table.

========================= ==================================================== ==============================
Plusarg                   Case counted                                         Tests
========================= ==================================================== ==============================
``need_split_overrun``    An overrun split sector whose second part's          tb_overrun_split
                          descriptor is accepted with a slot free
``need_abort_rule``       A write command taken after an abort of a write      tb_wr_abort_cmd
                          before the last aborted status, its first gate
                          after it (a flag)
``need_servo_after_d``    A clk reset after a wedge's burst D and before its   tb_servo_rst_burst,
                          word is due                                          tb_servo_rst_pipe
``need_it_cut``           An iterative-pass fragment cut at the detector's     tb_it_cut
                          input
``need_zone_queued``      A zone write that meets a queued command of its      tb_zone_illegal, tb_zone_busy
                          zone
``need_queued_write``     A zone write that meets a queued write of its zone,  tb_zone_illegal_wr
                          seen from the gate rises at the ports
``need_conv_wo``          An iterative pass cut within 16 cycles of the        tb_conv_wo
                          ``dj_done`` of a converged pass that wrote out its
                          extrinsics
``need_take``             A read after a change of the zone step whose gate    tb_zone_take, tb_zone_take_rst,
                          is sampled high exactly the case's take cycles after tb_rgate_drop_pre
                          its second command word, and at least 32 cycles
                          after the last gate fell
``need_take_load``        Such a read whose second command word is taken       tb_zone_take_load
                          within 16 cycles of a completed ``ZONE_CMD`` write
``pready_powerup``        The bridge's ready register high in the initial      pready_powerup
                          state, then ``pready`` checked until the first pclk
                          edge (a flag)
========================= ==================================================== ==============================

Soft averaging
==============

Every top-level test compares the averaging traffic with the model as well as
the streams above. The monitors take each decoder load and each write-out
re-read on ``dl_vld`` (split by ``dl_own``), each extrinsic column on
``dx_vld`` and the ``dj_shift`` of each pass, every store column that a sweep
writes at the store RAM's wrapper (``u_sbuf.u_store.u_ram``) together with the
step's updated and full outcome and the store's count and LBA after it,
``m_stat_tuser`` with every status word, and ``AVG_STAT`` and ``AVG_LBA`` at
each ``avg stat`` line and at the end of the test. The model cannot see the
block's schedule, so the testbench reports the events it depends on (staging
taken or busy, a sector final with its iterations and forced flag, a first pass
started, a sweep started, a clear applied at the fall of the pending bit), and
the model checks each report against the ordering rules before it predicts the
columns that follow. An avg sector is decoded by the model at its first pass
start, on the store as it stands then.

The tests are listed in the following table. Each runs in both builds except
tb_avg_sa4, which the review places in the large build.

========================= ====================================================== =====================================
Test                      Stimulus                                               Counted cases
========================= ====================================================== =====================================
tb_avg_retry              A sector under a noise burst fails single reads and is Three combining passes, three updates
                          retried with keep, then avg and keep, converging at
                          the fourth read, which empties the store
tb_avg_store              Avg with an empty store and with another LBA in it, a  Two updates, one busy, two sweeps
                          converging keep sector and two keep reads back to
                          back
tb_avg_full               Eight failing keep reads, a ninth that finds the store Eight updates, one full step, nine
                          full, avg reads on six and nine reads                  reads combined
tb_avg_sa1                Keep reads of X, a rewrite of X, an avg read of X at   Three updates, one write empty
                          high SNR that returns the new data
tb_avg_sa2                Avg sectors of three global iterations on stores of    576 extrinsic columns compared
                          one, three and eight reads
tb_avg_sa3                Four kept reads, the second ended by forced            Four sweeps, one forced keep sector
                          termination
tb_avg_sa4                Keep K, avg A and normal N1 with ``m_rdata`` held for  A combining while K's release is held
                          5,000 cycles from K's first beat
tb_avg_sa5                Clears in mid-sweep, while pending, between two passes Each clear kind reached
                          of a combining sector and with the store idle
tb_avg_impair             Keep and avg sectors with both marks lost, SM2         Five updates, a sweep without a pass
                          recovery, an asperity, a split and a read-gate drop
tb_avg_abort              An abort behind a kept read, keep and avg reads of     Two updates, three illegal commands
                          count 2, an avg retry after them
tb_avg_abort_kept         Aborts on keep, avg and avg keep reads of a kept       Three aborted keep and two aborted avg
                          sector, active or queued before their first gate,      sectors, two updates
                          then an avg keep retry that must find one read
tb_avg_rst_sweep          A clk reset in a sweep, then a command in the first    Reset in a sweep, first-cycle command
                          cycle after it
tb_avg_rst_avg            A clk reset in a combining pass, then a command in the Reset in a pass, first-cycle command
                          first cycle after it
tb_avg_b2b32 (long)       A normal 32-sector read between a kept read and its    Every normal sector's tuser zero
                          retry
========================= ====================================================== =====================================

The sector buffer's unit testbench runs the same rules at its own ports
(``sbuf_avg``, ``sbuf_avg_reset``), with an independent store model of its own.
The store, staging region and combination stage are tested alone against a
reference in the testbench (``store_directed``, ``store_rand``,
``store_rand_s43``, ``store_reset``), and the store order alone against a
reference of the order rules (``order_mix_s4``, ``order_mix_s2``,
``order_reset_s4``). The decoder's testbench covers ``dj_shift`` from 0 to 4
over load images that differ from the slot's own LLRs, and ``dl_own`` on every
request (``ldpc_dec``). Control's ``ctrl_avg`` covers the command fields, the
write events, the registers and the clear.
