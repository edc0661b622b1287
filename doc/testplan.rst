======================
Kokopu-RDC Test Plan
======================

.. sectnum::

Channel and SNR
===============

Every top-level test runs sectors written by the C reference model's write path
through the team's channel model. The channel sums Lorentzian transition responses
at the zone's user density, with transition jitter, additive white electronic
noise, a frequency offset, a down-track skew for the second reader (with its own
noise), asperity bursts, DC and MR asymmetry, and ADC quantization to 8 bits.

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
PES latency                         48 cycles after last burst sample  Not built (servo)
Acquisition                         lock in 128 bits, rms error < 4%   itr_acq_pos, itr_acq_neg,
                                    at +0.5% and -0.5%                 itr_acq_pos_small,
                                                                       itr_acq_neg_small, model_timing
No lost or repeated baud            none at ratio 0.99, +-0.5%         itr_slip, itr_slip_small,
                                                                       itr_slip_long
Sector release                      3 sector times, in order, no stall tb_sched_release32_large_long,
                                    with one sector in ten at its full tb_sched_release32_small_long
                                    budget                             (32 sectors), tb_sched_release_large,
                                                                       tb_sched_release_small (8 sectors)
Fixed-point loss                    0.3 dB at sector failure 1e-2      Not built (floating-point model)
LDPC local iteration                under 300 cycles                   ldpc_dec
=================================== ================================== ====================================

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
fragments must cover the passes that the status words report. A sector forced
before its first pass is released with zero beats and the forced flag.

The channel model makes chosen sectors hard with a local noise burst (``burst
sector=K start=N len=N snr=DB``). A burst of 4,000 bits at 12 dB over the data of
a sector at the nominal channel makes it fail every pass, so it needs its full
budget.

The scheduler tests are listed in the following table. Each runs in both builds
(``_large`` and ``_small``), and tests ending in ``_long`` are outside CI.

============================== ======================================================================
Test                           Case
============================== ======================================================================
tb_sched_release               8 back-to-back sectors, sectors 4 and 5 hard, release bound held and
                               every release time printed
tb_sched_release32 (_long)     32 back-to-back sectors at 2.5 Gb/s (large) and 1.25 Gb/s (small),
                               sectors 5, 15 and 25 hard
tb_sched_younger               Sector 0 hard while sectors 1 to 3 are ready and converge at once
tb_sched_abort                 Sectors 8,000 bits apart, so that hard sector 0 is ready again
                               before younger sector 1's first pass writes out. That pass must be
                               abandoned at least once (``+need_abort=1``, large build) and its
                               restart matches the model bit for bit
tb_sched_preempt_wo            Sectors 3,000 bits apart, so that hard sector 0 is ready again as
                               younger sector 1's first pass starts its write-out. The preemption
                               must be held off at least once (``+need_preempt_wo=1``, large
                               build), and the bit-true compare of the later passes shows that
                               the younger sector's next pass read channel LLRs
tb_sched_split                 Sector 6 split by a servo wedge while hard sectors 4 and 5 iterate
tb_sched_fill                  Eight failing sectors in a row fill the buffer: forced termination,
                               in-order release, no overrun and no hang
tb_sched_rgate                 Read gate drop in sector 2 while hard sectors 0 and 1 iterate
tb_sched_rst                   Reset of clk in a cycle with a decoder pass and an iterative pass both
                               running (``+rst_need_passes=2``, large build) or either running
                               (small build), then a command in the first cycle after it
tb_sched_early                 High SNR: every sector reports exactly one global iteration
============================== ======================================================================

In the small build the two slots make every back-to-back sector but the last of
a command take the last free slot, which pulls the older sector's deadline in to
one sector time less the release time. That leaves less than ``L_it`` plus a
decoder pass after the first pass, so a sector followed at the normal gap by
another gets no second global iteration (the last sector of a read, or one cut
short by the read gate, can get one), and a decoder pass of one sector never runs
beside an iterative pass of another. The small-build variants of tb_sched_abort,
tb_sched_preempt_wo and tb_sched_rst therefore cannot reach their case and check
the passes that run.

The model's own self-test (``model_iter``) checks at a marginal SNR (22.5 dB) that
the global iterations converge more sectors than one pass, that the per-count
results and detector passes are identical in two runs, and that a burst sector
takes its whole budget.

Cover points
============

The cover points below are measured by the top-level and unit tests.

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
* Read sectors released after each global-iteration count from 0 to the budget,
  with and without the forced flag.
* A decoder pass abandoned for an older sector, and a preemption held off by a
  write-out.
* A reset of clk with a decoder pass and an iterative pass running.

Cases for parts not built
=========================

The following cases stand in the plan for the write path and the servo
demodulator, which are specified but not yet built.

* A 32-sector write whose gate for sector 10 never comes: the timeout aborts it,
  the block takes and discards all 512 beats of every aborted sector (beats already
  taken count) before the aborted status, and the next write records only its own
  data.
* PES latency from the last burst sample at the ADC port to m_servo in each build,
  with the servo demodulator fed ahead of the front end's delay line.
