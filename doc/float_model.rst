=============================================
Kokopu-RDC Floating-Point Model and Loss
=============================================

.. sectnum::

Design
======

The floating-point model is a NumPy model of the read chain from the ADC samples
to the decoded sector. It follows the stages, windows, loop gains and iteration
limits of the numerics chapters and replaces every fixed-point operation by its
real-valued counterpart, so no value is rounded, saturated, clamped or kept
modulo a power of two. It reads the same ADC samples as the bit-true model for
the same seed, so the two differ only in arithmetic, and the fixed-point
implementation loss is the difference of their SNRs at a sector failure rate of
1e-2.

The model is in ``dv/float/kkp_float.py``. Its stages are listed in the following
table.

======================= ======================================================
Stage                   Floating-point model
======================= ======================================================
Front end               DC and gain loaded from the preamble estimate and held
                        for the fragment (the DC, gain and baseline loops are off
                        at the nominal settings)
Acquisition             Eleven 32-sample DFT windows on a 16-bit grid at the
                        preamble frequency with the window mean removed, gain
                        and DC from windows 4 and 6, the window set grown from
                        windows 4 to 6 by the same magnitude and angle rules, one
                        phase slope fitted over both readers with magnitude
                        weights, the end window dropped that departs by more than
                        1/64 turn from the line fitted without it, the load
                        first order in the slope and held within 1/128 of the
                        step, zero phase from reader 0's fitted line at the
                        highest guaranteed window of the set, with exact
                        angles, magnitudes and fit
Timing recovery         NCO in samples, six-tap Lanczos interpolator
                        ``sinc(v) sinc(v/3)`` at the exact phase, normalized to
                        unit DC gain, Mueller-Muller detector and
                        proportional-integral loop with the LOOP_GAIN shifts as
                        powers of two and a loop delay of 10 cycles, the
                        acquisition gains for ``32 * acq_len`` bauds from baud
                        136, or until three cycles after the SM1 decision when
                        ``acq_len`` is 0
Equalizer               12-tap FIR with the zone seed taps as real numbers, cursor
                        at tap 3, target (1, 1.25, 0.375), adaptation frozen
Loop detector           Four-state windowed Viterbi with six warm-up and five
                        look-ahead bauds and the absolute-error metric
Sync-mark detector      Same preamble run, SM1 and SM2 windows and error
                        threshold on the loop detector's decisions
Soft detector           16-state max-log-MAP with a two-tap noise predictor and
                        a noise deviation per pattern, metric in natural-log
                        units, 32-baud windows with 32-baud warm-ups
LDPC decoder            Layered normalized min-sum with factor 0.75, four local
                        iterations, the clean-layer stop rule, CRC check
Global iterations       Decoder extrinsic (APP less channel LLR) as the
                        detector's prior, then a decoder pass on the detector's
                        extrinsic output, up to the zone budget
======================= ======================================================

The soft detector's branch metric is ``w^2 / (2 s_p^2) + ln(s_p / s_min)``, where
``w`` is the predictor-whitened error of the branch and ``s_p`` the residual
deviation of its pattern, so its LLRs are in natural-log units. The decoder is
invariant to the scale of its input, but the prior of a later global iteration is
not, and this metric keeps the two in the same units.

The timing loop places the bauds of ten blocks at a time. A block's loop update
uses the errors of the block ten cycles earlier, so every baud of such a chunk is
known before any of them is decided, and the result is the same as block by
block.

A later sector of a command starts from the loop integrator at the end of the
sector before when that sector found a sync mark. The integrator moves a quarter
of the way from that value to the sector's own estimate two blocks after the
block that holds the centre of the phase window, and the blocks before it run at
the estimate's step.

Sample source
=============

Both models take their samples from the C model's own write path and channel.
The driver ``dv/float/loss_driver.c`` builds a large-build model with the public
functions of ``dv/model/kkp_model.h``, feeds it the read-chain registers of the
top-level back-to-back tests, the floating-point model's LOOP_GAIN word (its
``loop_gain``, by default the recommended 0xF0069944, which holds the
acquisition gains 4 and 10 for 480 bauds and then tracks with 6 and 13), the
nominal zone (ratio 0.9375, target gpr3, frozen seed taps, the global-iteration
budget of the run) and one read command of 32 sectors, and steps it to the end.
It writes each sector's status word, its released data beats, its written frame
and the ADC samples of its read gate, so the floating-point model reads exactly
the channel output that the bit-true model read and no channel runs twice. With
``packed=1`` it also writes the packed equalized samples and decisions of the
bit-true chain. The block registers the read gate once before the front end, so
the floating-point model starts a fragment with the ADC cycle after the gate
rises, which puts its preamble windows on the same samples as the bit-true
estimator's. Its data path uses reader 0 alone, because the nominal zone gives
reader 1 no taps, and reader 1 serves only the frequency fit. The floating-point
model reads the 32 sectors of a run in order, so every sector after the first
starts warm from the one before, as in the block.

The channel of every run is the nominal channel of the Kokopu-RDC Test Plan
(density 2.0, jitter 2%, no frequency offset, no asperity), with the SNR of the
point and a seed that sets both the noise and the user data.

Soft-detector table
===================

The table is trained on the nominal channel by ``make sdet-table``, which runs
``dv/float/train_sdet.py`` and writes ``dv/float/sdet_table.json``. For every
sector the written frame is aligned to the decisions of the chain, and the
noise of each baud is the equalized sample less its ideal value. Per pattern
``p`` (the three newest bits), a least-squares fit of the noise on the noise of
the two bauds before gives the predictor taps, and the rms residual gives the
deviation ``s_p``. The floating-point model is fitted on its own equalized
samples, and the register table on the bit-true chain's packed samples.

The register table is formed from the bit-true fit as follows:

* ``P1 = round(64 p1)`` and ``P2 = round(64 p2)``,
* ``K`` is the smallest shift that keeps the largest deviation at or below 16
  sample codes after the shift,
* with ``c = 2 mean(s_p^2) / 4^K`` (deviations in sample codes), the bias is
  ``B = round(c ln(s_p / s_min))``, which makes the metric ``c`` times the
  floating-point one,
* ``R`` is chosen from 3 to 7 by the sector failures of the bit-true detector
  and decoder (one pass of four local iterations) on a separate set of sectors
  at 21 dB, near the failure rate of 1e-2, then by their unsatisfied checks and
  bit errors. The LLR scale is then ``c / 2^R`` per natural-log unit.

The trained pattern entries are listed in the following table. The residual
deviations lie between 10.6 and 11.8 sample codes, so ``K`` is 0, and entry 8
holds 0x70 (``K = 0``, ``R = 7``), which gives 1.9 LLR codes per natural-log
unit at the training noise.

======= ========== ===== ===== =====
Entry   NP_DATA    P1    P2    B
======= ========== ===== ===== =====
0       0x19F00A   10    -16   25
1       0x01EA02   2     -22   1
2       0x01ED00   0     -19   1
3       0x07E7FE   -2    -25   7
4       0x0BE7FF   -1    -25   11
5       0x00ECFF   -1    -20   0
6       0x00EA01   1     -22   0
7       0x15EF08   8     -17   21
======= ========== ===== ===== =====

The fit used 256 sectors at 24 dB and the choice of ``R`` 255 other sectors at
21 dB (the one sector of that set whose bit-true front end slipped was left
out). The detectors on that set's bit-true packed samples, each followed by the
bit-true decoder with four local iterations where a decoder is named, gave the
results in the following table (``make sdet-table``).

================================================ =========== ================ =============
Detector                                         Bit errors  Sectors failed   Unsat checks
================================================ =========== ================ =============
Bit-true, no predictors (``K = 0``, ``R = 3``)   139,715     255              109,464
Bit-true, trained table with ``R = 3``           97,810      255              60,937
Bit-true, trained table with ``R = 4``           97,879      255              45,088
Bit-true, trained table with ``R = 5``           97,876      239              19,375
Bit-true, trained table with ``R = 6``           97,961      91               3,699
Bit-true, trained table (``R = 7``)              98,244      18               1,375
Floating-point, trained predictor                93,136
Floating-point, no predictor                     139,428
================================================ =========== ================ =============

The bit errors hardly depend on ``R``, but the sector failures do, because a
smaller shift saturates more LLRs at plus or minus 31. An earlier table chose
``R = 6`` at 22.5 dB, where ``R = 6`` and ``R = 7`` both decoded every sector,
and that choice cost most of the fixed-point loss measured with it. With the
trained table the bit-true detector makes 5% more bit errors than the
floating-point detector, against 50% more without predictors. The loss is
measured with the trained table, loaded through NP_IDX and NP_DATA by the
driver. ``LOSS_TABLE=reset`` loads nothing and runs the block's reset table,
which holds the same values.

Loss measurement
================

``make loss`` runs ``dv/float/loss.py``. At each SNR point it runs the driver over
runs of 32 sectors with the global-iteration budget ``LOSS_BUDGET`` in the zone
entry, and passes every sector's samples through the floating-point model with the
same budget. Every point uses the same seeds, so a written sector (seed and
index) is met at every point by both models. A sector fails in the bit-true
model when its status word is not ok, and in the floating-point model when it is
not aligned, does not converge or fails its CRC. A floating-point sector that
passes with wrong data is counted and fails the run.

A failed sector is counted in one of three classes, shown in the following
table.

=================== ===========================================================
Class               Rule
=================== ===========================================================
Sync mark           Bit-true status word with the sync-failure flag, or no
                    alignment in the floating-point model
Slip                Released data (bit-true) or decoded data (floating point)
                    with more than 25% wrong bits in a segment of 2,048 user
                    bits, which a timing slip or a wrong alignment leaves
Detector or decoder Every other failure
=================== ===========================================================

The SNR at a failure rate of 1e-2 is found for each model by a least-squares fit
of ``log10`` of the failure rate against SNR over the points with at least one
failure, weighted by the failure count. The loss is the bit-true SNR less the
floating-point SNR. Its standard deviation comes from 2,000 resamples of the
written sectors with replacement, each of which keeps a sector's outcomes in both
models and at every point together, so the interval takes the pairing of the two
models into account. A resample gives a crossing only as a run of its own would,
within 0.5 dB of the sweep, because a nearly flat fit of a resample with few
failures would otherwise swamp the deviation. The run passes when the upper end
of the two-standard-deviation interval is at most 0.3 dB, fails when the loss itself
exceeds 0.3 dB, and otherwise reports the limit as not resolved and returns an
error. It also fails when either model has fewer than two points with failures,
when a crossing lies more than 0.5 dB outside the sweep, or when fewer than 90%
of the resamples give both crossings. The run prints the processor time per
sector of each model. A run saves its sector outcomes in its work folder, and
``LOSS_INCLUDE`` adds such earlier runs of the same budget and table to a new
run's report, so that runs on other seeds add up to one measurement.

The make variables of the run are listed in the following table.

============== ========================== ==========================================
Variable       Default                    Meaning
============== ========================== ==========================================
LOSS_SNRS      20.5 21.0                  SNR points in dB
LOSS_SECTORS   3520                       Sectors per point, in runs of 32
LOSS_BUDGET    3                          Global-iteration budget of both models
LOSS_TABLE     trained                    Bit-true table: ``trained`` or ``reset``
LOSS_JOBS      0                          Processes, 0 for one per core
LOSS_SEED      5001                       Seed of the first run of 32 sectors
LOSS_INCLUDE   (none)                     Work folders of earlier runs to add
STAGES_SNRS    21.0                       SNR points of ``make loss-stages``
STAGES_SECTORS 256                        Sectors per point of ``make loss-stages``
STAGES_SEED    7001                       First seed of ``make loss-stages``
============== ========================== ==========================================

Runs
====

The runs of the loss measurement on the current models are listed in the
following table. Both models ran LOOP_GAIN 0xF0069944, the bit-true model the
trained table (``R = 7``). Each processor time is per sector and per model,
measured by ``loss.py`` (the driver process for the bit-true model) on a shared
machine. Runs on disjoint seed ranges were reported together with
``LOSS_SECTORS=0`` and ``LOSS_INCLUDE`` naming their work folders, and
``loss.py`` refuses runs that share a sector.

====================================================== ====== ============== ======= ============ ============================
Command                                                Budget Seeds          Sectors Processor    Loss and two-standard-
                                                                             a point time (s)     deviation interval
                                                                                     bit-true /
                                                                                     float
====================================================== ====== ============== ======= ============ ============================
make loss LOSS_SECTORS=4480 LOSS_SEED=41001            3      41001-41140    4,480   0.29 / 0.35  0.23 dB, 0.13 to 0.33 dB,
                                                                                                  not resolved
The runs above and five more, LOSS_SECTORS=1920        3      41001-41140,   11,360  0.29 / 0.34  0.22 dB, 0.16 to 0.28 dB,
LOSS_SEED=43001, LOSS_SECTORS=3520                            43001-43060,                        passed
LOSS_SEED=44001 (stopped after seed 44089),                   44001-44089,
LOSS_SECTORS=1280 LOSS_SEED=45001,                            45001-45040,
LOSS_SECTORS=320 LOSS_SEED=46001 and                          46001-46010,
LOSS_SECTORS=512 LOSS_SEED=47001                              47001-47016
make loss LOSS_BUDGET=1 LOSS_SNRS="21.25 21.75"        1      42001-42110    3,520   0.19 / 0.33  0.27 dB, 0.20 to 0.35 dB,
LOSS_SECTORS=3520 LOSS_SEED=42001                                                                 not resolved
The same with LOSS_SECTORS=8960 LOSS_SEED=48001        1      48001-48280    8,960   0.19 / 0.32  0.28 dB, 0.22 to 0.33 dB,
                                                                                                  not resolved
Both budget-1 runs above together                      1      42001-42110,   12,480  0.19 / 0.32  0.27 dB, 0.23 to 0.32 dB,
                                                              48001-48280                         not resolved
====================================================== ====== ============== ======= ============ ============================

The failures per point of these runs, split into slips, sync-mark failures and
detector or decoder failures, are listed in the following table. The column
"Both" counts sectors that failed in both models, and the last two columns count
sectors that used more than one global iteration.

====== ======== ======= ======================= ======================= ====== ========== ==========
Budget SNR (dB) Sectors Bit-true failures       Floating-point failures Both   Bit-true   Float
                        (slip / sync / decode)  (slip / sync / decode)         above 1    above 1
====== ======== ======= ======================= ======================= ====== ========== ==========
3      20.5     4,480   224 (4 / 73 / 147)      120 (4 / 67 / 49)       107    2,261      1,404
3      21.0     4,480   64 (0 / 30 / 34)        36 (0 / 29 / 7)         31     432        189
3      20.5     11,360  628 (26 / 182 / 420)    297 (10 / 160 / 127)    272    5,804      3,573
3      21.0     11,360  175 (3 / 91 / 81)       102 (2 / 83 / 17)       92     1,104      513
1      21.25    3,520   168 (0 / 15 / 153)      71 (0 / 13 / 58)        66     0          0
1      21.75    3,520   30 (0 / 6 / 24)         10 (0 / 7 / 3)          7      0          0
1      21.25    12,480  613 (10 / 74 / 529)     283 (6 / 64 / 213)      270    0          0
1      21.75    12,480  140 (5 / 31 / 104)      60 (4 / 30 / 26)        57     0          0
====== ======== ======= ======================= ======================= ====== ========== ==========

No floating-point sector passed with wrong data, and no bit-true sector carried
the scheduler's forced flag.

With 11,360 sectors a point at the zone budget of 3, the fitted SNR at a failure
rate of 1e-2 is 21.17 dB for the bit-true model and 20.95 dB for the
floating-point model, so the loss is 0.22 dB, with a two-standard-deviation
interval of 0.16 to 0.28 dB, and ``make loss`` reports the limit of 0.3 dB as
met. Both models failed at least 102 sectors at each point. The first 4,480
sectors alone gave 0.23 dB with an interval reaching 0.33 dB. The run from seed
44001 was stopped after seed 44089, and its work folder still names the seeds
it was started with. The report of the six folders took its SNR points from
``LOSS_SNRS="20.5 21.0"``, the default.

Slips are rare in both models (26 and 10 at 20.5 dB), and the sync-mark failures
are nearly the same in both (91 and 83 at 21.0 dB), so they alone set a floor of
about 0.8% near the crossing. The loss lies in the detector and decoder failures,
420 against 127 at 20.5 dB and 81 against 17 at 21.0 dB, and the bit-true model
needs a second global iteration on 51% of the sectors at 20.5 dB against 31%.

At a budget of 1, with 12,480 sectors a point, the loss is 0.27 dB (bit-true
21.79 dB, floating point 21.51 dB), with an interval of 0.23 to 0.32 dB, so the
estimate lies within the limit but the interval reaches above it, and the limit
is not resolved at this budget. Both models failed at least 60 sectors at each
point. The bit-true crossing lies just above the higher point, so its SNR is
extrapolated. As at the budget of 3, the excess is in the detector and decoder
failures (529 against 213 at 21.25 dB).

The soft-detector table and the floating-point predictor were fitted before
the current timing recovery and gains, and were not fitted again for these runs.

The runs in the following table were made on earlier models, and they no longer
measure the block. The first used the current estimator with the earlier
LOOP_GAIN 0x00069523, whose tracking gains started three cycles after the SM1
decision. The others used the timing recovery before its latest changes of the
lead reader, basis index, phase window and phase reciprocal, and the last three
also an earlier floating-point acquisition that did not follow the block's. Their
intervals came from the same resampling, except that those with ``R = 6`` had no
0.5 dB rule.

=========================================== ====== ============== ======= ============================
Run                                         Budget Seeds          Sectors Loss and two-standard-
                                                                  a point deviation interval
=========================================== ====== ============== ======= ============================
Earlier gains, ``R = 7``, 20.5, 21.0 and    3      30001-30020    640     0.30 dB, 0.06 to 0.53 dB
21.5 dB
Earlier timing recovery, ``R = 7``, 20.5    3      21001-21075,   2,880   0.19 dB, 0.06 to 0.33 dB
and 21.0 dB                                        21081-21095
Same, 21.0 and 21.5 dB                      1      22001-22020    640     0.19 dB, no interval
Same, ``R = 6``, 20.5 and 21.0 dB           3      11001-11315    2,016   0.20 dB, 0.03 to 0.37 dB
                                                   in four ranges
Same, ``R = 6``, 21.5 and 22.0 dB           1      12001-12020    640     0.52 dB, 0.13 to 0.91 dB
Earlier acquisition, 22.0 to 25.0 dB        1      5001-5008      256     0.41 dB, no interval
Same, 23.0 to 25.0 dB                       1      6001-6008      256     0.63 dB, no interval
Same, 20.5 to 22.5 dB                       3      5001-5004      128     not measured
=========================================== ====== ============== ======= ============================

With the earlier table (``R = 6``) nearly all of the extra bit-true failures were
detector or decoder failures (146 against 24 at 20.5 dB and budget 3), which
section 6 attributes to the LLR format between the detector and the decoder.

Stage attribution
=================

``make loss-stages`` runs ``dv/float/stages.py``, which passes the same sectors
through chains that mix the two models, one stage at a time, each with the
global iterations of ``LOSS_BUDGET``. The bit-true front end's packed samples are
aligned on the written frame for these chains, and the bit-true detector and
decoder are the C model's own functions, called through a shared library built
from ``dv/model``. LLRs and priors cross from one model to the other in
bit-true codes, rounded and clamped to plus or minus 31, at the scale of the
trained table's ``R``.

The sector failures are listed in the following table. Every column used the
earlier table with ``R = 6`` (3.8 codes per natural-log unit) and an earlier
timing recovery, and ``make loss-stages`` was not run on the current models. The
first column is from ``make loss-stages LOSS_BUDGET=1 STAGES_SNRS=21.0
STAGES_SECTORS=32 STAGES_SEED=7201``. The other two used a still earlier
bit-true timing recovery, with seeds from 7101 and from 7001, so
their bit-true front end slipped more often, and the chain of LLRs in bit-true
codes did not exist yet.

================================================ ============ ============ ============
Chain                                            Budget 1     Budget 1     Budget 3
                                                 21.0 dB, 32  21.0 dB, 256 20.5 dB, 256
================================================ ============ ============ ============
Bit-true model (status word)                     16           107          43
Bit-true front end, detector and decoder         16           104          40
Bit-true front end and detector, float decoder   10           78           33
Bit-true front end and decoder, float detector   12           94           37
Bit-true front end, float detector and decoder   1            29           24
Same, LLRs and priors in bit-true codes          8            not run      not run
Float front end and detector, bit-true decoder   13           79           22
Floating-point model                             1            18           14
================================================ ============ ============ ============

Either the detector or the decoder alone in floating point recovers part of the
loss, and both together recover nearly all of it. Passing the floating-point
detector's LLRs and the floating-point decoder's extrinsics through the 6-bit
format alone raises the failures from 1 to 8 of 32 on the same sectors, so the
format between the two units is the largest single cause found. The format's
width is fixed at 6 bits, so the loss is reduced through its scale: ``R = 7``
halves the LLR codes per natural-log unit, and the clamp at 31 then cuts far
fewer LLRs and priors near the 1e-2 failure rate (section 3).

Self-tests
==========

``float_selftest`` runs in ``make test``. It checks the parsed code and the
scrambler and CRC on a written sector, the decoder on a noisy codeword and on an
erased sector, the loop detector and soft detector on ideal and lightly noisy
samples, the acquisition estimate on a synthetic preamble with a 0.3% frequency
offset (with the phase window at window 6 when every window holds preamble), and
the global iterations on a synthetic fragment that one pass of one local
iteration cannot decode. It then reads four sectors at 30 dB as one command with
a budget of 3, which must all decode to the written data, and checks on the
first of them that the tracking gains start in the decision cycle of baud
``136 + 32 * acq_len - 1``, after the SM1 decision, and that with ``acq_len``
cleared they start three cycles after the SM1 decision.

``float_hard`` also runs in ``make test``. It reads three commands of eight
sectors at 21 dB with the zone budget of 3 (seeds 301, 302 and 307). Seven of
their sectors, listed in the test, are recovered by the bit-true model in its
second or third global iteration, and the floating-point model must decode each
of them to the written data. At least two of them must need a later global
iteration of the floating-point model too, so that the set exercises its global
iterations. The set was taken from seeds 301 to 308, in which the bit-true model
recovered nine sectors in its second or third global iteration and the
floating-point model recovered all nine, three of them in its second. The test
takes about 20 s of processor time.

Limits
======

The model covers the configuration of the loss measurement and no more. It has no
asperity detection, erasures, MR asymmetry correction, DC, gain or baseline
loop, LMS adaptation, second reader in the data path, skew or split sector, and
its estimator has no flagged windows, so reader 0 always leads, as in the block
when no window is flagged. It has no sector buffer or scheduler, so
every sector gets its full budget of global iterations and none is forced,
while the bit-true model's scheduler may end a sector early by its deadline.
``make loss`` counts the bit-true failures that carry the forced flag. The
servo, write and host paths are left out, and the written data and channel
output come from the C model. It applies both loop terms 10 cycles after
the block whose decisions formed them, where the timing-recovery chapter applies
the integral term to the step one or two cycles later than the proportional
term. The alignment in the stage attribution uses the written frame, so
sync-mark failures of the bit-true front end count only in the bit-true model's
own status.

The runs with ``R = 6`` used a floating-point predictor fitted before the model
took its fragment start a cycle after the gate, its frequency from both readers,
its tracking gains three cycles after the SM1 decision and the redesigned
acquisition. The current ``sdet_table.json`` was fitted on the models before the
current timing recovery and gains, and its predictor values differ from the
earlier ones by less than 0.01.
