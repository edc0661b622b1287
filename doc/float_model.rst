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
modulo a power of two. It reads the same ADC samples as
the bit-true model for the same seed, so the two differ only in arithmetic, and the
fixed-point implementation loss is the difference of their SNRs at a sector
failure rate of 1e-2.

The model is in ``dv/float/kkp_float.py``. Its stages are listed in the following
table.

======================= ======================================================
Stage                   Floating-point model
======================= ======================================================
Front end               DC and gain loaded from the preamble estimate and held
                        for the fragment (the DC, gain and baseline loops are off
                        at the nominal settings)
Acquisition             Six 32-sample DFT windows at the preamble frequency with
                        the window mean removed, the same preamble-run rules,
                        frequency from the run averaged over both readers and
                        zero-phase start from reader 0's last window, with exact
                        angles and magnitudes
Timing recovery         NCO in samples, six-tap Lanczos interpolator
                        ``sinc(v) sinc(v/3)`` at the exact phase, normalized to
                        unit DC gain, Mueller-Muller detector and
                        proportional-integral loop with the LOOP_GAIN shifts as
                        powers of two, a loop delay of 10 cycles and the
                        tracking gains from three cycles after the SM1 decision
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

Sample source
=============

Both models take their samples from the C model's own write path and channel. The
driver ``dv/float/loss_driver.c`` builds a large-build model with the public
functions of ``dv/model/kkp_model.h``, feeds it the read-chain registers of the
top-level back-to-back tests, the nominal zone (ratio 0.9375, target gpr3, frozen
seed taps) and one read command of 32 sectors, and steps it to the end. It writes
each sector's status word, its written frame and the ADC samples of its read gate.
With ``packed=1`` it also writes the packed equalized samples and decisions of the
bit-true chain. The block registers the read gate once before the front end, so
the floating-point model starts a fragment with the ADC cycle after the gate
rises, which puts its preamble windows on the same samples as the bit-true
estimator's. Its data path uses reader 0 alone, because the nominal zone gives
reader 1 no taps, and reader 1 serves only the frequency estimate.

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
  and decoder on a separate set of sectors, then by their unsatisfied checks and
  bit errors. The LLR scale is then ``c / 2^R`` per natural-log unit.

The trained pattern entries are listed in the following table. The residual
deviations lie between 10.7 and 11.8 sample codes, so ``K`` is 0, and entry 8
holds 0x60 (``K = 0``, ``R = 6``), which gives 3.8 LLR codes per natural-log
unit.

======= ========== ===== ===== =====
Entry   NP_DATA    P1    P2    B
======= ========== ===== ===== =====
0       0x19F00A   10    -16   25
1       0x01EA02   2     -22   1
2       0x01ED00   0     -19   1
3       0x07E7FF   -1    -25   7
4       0x0BE7FF   -1    -25   11
5       0x00ECFF   -1    -20   0
6       0x00EA00   0     -22   0
7       0x15EF08   8     -17   21
======= ========== ===== ===== =====

The fit used 254 sectors at 24 dB and the choice of ``R`` 244 other sectors at
22.5 dB (the 12 sectors of that set whose bit-true front end slipped were left
out). The detectors on that set's bit-true packed samples, each followed by the
bit-true decoder with four local iterations where a decoder is named, gave the
results in the following table (``make sdet-table``).

================================================ =========== ================ =============
Detector                                         Bit errors  Sectors failed   Unsat checks
================================================ =========== ================ =============
Bit-true, reset table (``K = 0``, ``R = 3``)     37,939      116              1,956
Bit-true, trained table with ``R = 3``           24,389      27               444
Bit-true, trained table with ``R = 5``           24,391      6                29
Bit-true, trained table (``R = 6``)              24,426      0                0
Floating-point, trained predictor                22,829
Floating-point, no predictor                     37,921
================================================ =========== ================ =============

The reset table's ``R = 3`` gives about 30 LLR codes per natural-log unit at this
noise, so nearly every LLR saturates. With the trained table the bit-true detector
makes 7% more bit errors than the floating-point detector, against 66% more with
the reset table. The loss is measured with the trained table, loaded through
NP_IDX and NP_DATA by the driver, and ``LOSS_TABLE=reset`` measures it with the
reset table instead.

Loss measurement
================

``make loss`` runs ``dv/float/loss.py``. At each SNR point it runs the driver over
runs of 32 sectors with the global-iteration budget ``LOSS_BUDGET`` in the zone
entry, and passes every sector's samples through the floating-point model with the
same budget. A sector fails in the bit-true model when its status word is not ok,
and in the floating-point model when it is not aligned, does not converge or fails
its CRC. A floating-point sector that passes with wrong data is counted and fails
the run. The SNR at a failure rate of 1e-2 is found for each model by a
least-squares fit of ``log10`` of the failure rate against SNR over the points with
at least one failure, weighted by the failure count. The run fails when either
model has fewer than two such points, when the crossing lies more than 0.5 dB
outside the sweep, or when the loss exceeds 0.3 dB.

The make variables of the run are listed in the following table.

============== ========================== ==========================================
Variable       Default                    Meaning
============== ========================== ==========================================
LOSS_SNRS      22.0 23.0 24.0 25.0 26.0   SNR points in dB
LOSS_SECTORS   512                        Sectors per point, in runs of 32
LOSS_BUDGET    1                          Global-iteration budget of both models
LOSS_TABLE     trained                    Bit-true table: ``trained`` or ``reset``
LOSS_JOBS      0                          Processes, 0 for one per core
LOSS_SEED      5001                       Seed of the first run of 32 sectors
============== ========================== ==========================================

The measured run is listed in the following table. It used four SNR points of
256 sectors each (``make loss LOSS_SNRS="22.0 23.0 24.0 25.0" LOSS_SECTORS=256``),
a budget of 1 and the trained table, and took 17 minutes with three processes on
a shared machine. Both models together take about 1.8 s of processor time per
sector, so the default run of 2,560 sectors needs about 80 processor-minutes. No
floating-point sector passed with wrong data.

========== ========= ===================== ===========================
SNR (dB)   Sectors   Bit-true failures     Floating-point failures
========== ========= ===================== ===========================
22.0       256       17                    17
23.0       256       11                    9
24.0       256       5                     4
25.0       256       1                     1
========== ========= ===================== ===========================

The fitted SNR at a failure rate of 1e-2 is 24.88 dB for the bit-true model and
24.47 dB for the floating-point model, so the measured loss is 0.41 dB and the
run fails against the limit of 0.3 dB. The two models differ by three failed
sectors of 1,024, which is well inside the counting error of these points.

A second run on other sectors (``make loss LOSS_SNRS="23.0 24.0 25.0"
LOSS_SECTORS=256 LOSS_SEED=6001``) gave the results in the following table and
a loss of 0.63 dB (bit-true 23.78 dB, floating point 23.14 dB), fitted from two
points per model.

========== ========= ===================== ===========================
SNR (dB)   Sectors   Bit-true failures     Floating-point failures
========== ========= ===================== ===========================
23.0       256       6                     3
24.0       256       2                     1
25.0       256       0                     0
========== ========= ===================== ===========================

Over both runs the bit-true model failed 42 sectors and the floating-point
model 35, a difference of less than one standard deviation of the sum. The
failure rate falls by only about 0.4 decades per decibel near the crossing, so a
difference of 0.3 dB is a change of about 35% in the failure rate there. Telling
it apart at two standard deviations needs about 35 failures per model at each of
two points near the crossing, which is about 3,500 sectors per point. The run of
this size has not been made.

Nearly all failures of both models at these SNRs are timing-loop slips: at
22.5 dB the bit-true detector and decoder failed none of the 244 sectors whose
front end held lock (section 3), while 12 of 256 slipped. The slipping sectors
that were examined had a frequency estimate from windows 2 and 3 alone
(Kokopu-RDC Numerics: Timing Recovery, section on the preamble run) and slipped
within the first 1,500 bauds. On the two traced sectors that held lock in both
models, the floating-point baud instants stayed within 0.05 sample of the
bit-true ones over the whole sector (``loss_driver`` with ``trace=FILE``). The
tracking gains must switch three cycles after the SM1 decision, as the gearbox
and the sync-mark detector delay ``sm_track``. Switching them at the decision
itself made the floating-point model fail 26 sectors of 256 at 22 dB against
the bit-true model's 17.

The two runs above were made before the timing-recovery chapter's run-averaged
zero phase and counted gain shift, which change the bit-true model's slips, and
have not been repeated since.

With the zone budget of 3 both models run global iterations. ``loss.py`` refuses
a run with ``LOSS_BUDGET`` above 1 in which no bit-true sector reports more than
one global iteration. A short run (``make loss LOSS_BUDGET=3 LOSS_SNRS="20.5 21.5
22.5" LOSS_SECTORS=128``, 4 minutes on six processes) gave the results in the
following table.

========== ========= ===================== ===========================
SNR (dB)   Sectors   Bit-true failures     Floating-point failures
========== ========= ===================== ===========================
20.5       128       19                    20
21.5       128       3                     10
22.5       128       2                     6
========== ========= ===================== ===========================

The floating-point model fails more sectors than the bit-true model once global
iterations run, and its crossing of 1e-2 lies outside the sweep, so the run
reports the loss as not measured. Its global iterations are therefore not yet a
valid reference, and the loss at the zone budget is not known.

Stage attribution
=================

``make loss-stages`` runs ``dv/float/stages.py``, which passes the same sectors
through chains that mix the two models, one stage at a time. The bit-true front
end's packed samples are aligned on the written frame for these chains, and the
bit-true detector and decoder are the C model's own functions, called through a
shared library built from ``dv/model``.

The sector failures at 22 dB over 256 sectors (two runs of ``stages.py`` with
128 sectors each, seeds from 7001 and from 7101, summed) are listed in the
following table. Every chain used a budget of 1, four local iterations and the
trained table.

================================================ =================
Chain                                            Failures of 256
================================================ =================
Bit-true model (status word)                     19
Bit-true front end, detector and decoder         18
Bit-true front end and detector, float decoder   17
Bit-true front end, float detector and decoder   18
Float front end and detector, bit-true decoder   19
Floating-point model                             17
================================================ =================

No stage changes the failure count by more than one sector of 256 when it is
swapped into floating point, so none of them shows a loss that this number of
sectors can resolve. The floating-point decoder saves one sector against the
bit-true decoder on the bit-true detector's LLRs.

Self-test
=========

``float_selftest`` runs in ``make test``. It checks the parsed code and the
scrambler and CRC on a written sector, the decoder on a noisy codeword and on an
erased sector, the loop detector and soft detector on ideal and lightly noisy
samples, the acquisition estimate on a synthetic preamble with a 0.3% frequency
offset, and the global iterations on a synthetic fragment that one pass of one
local iteration cannot decode. It then runs the whole model with a budget of 3
on four sectors at 30 dB, which must all decode to the written data.

Limits
======

The model covers the configuration of the loss measurement and no more. It has no
asperity detection, erasures, MR asymmetry correction, DC, gain or baseline
loop, LMS adaptation, second reader in the data path or split sector. It applies
both loop terms 10 cycles after the block whose decisions formed them, where the
timing-recovery chapter applies the integral term to the step one or two cycles
later than the proportional term. The alignment in the stage attribution uses
the written frame, so sync-mark failures of the bit-true front end count only in
the bit-true model's own status.

The floating-point predictor in ``sdet_table.json`` was fitted before the model
took its fragment start a cycle after the gate, its frequency from both readers
and its tracking gains three cycles after the SM1 decision, and the loss and
stage runs above used that predictor. Those changes move the equalized samples
of a locked sector very little,
and the register table is fitted on the bit-true samples alone, but a new
``make sdet-table`` run will give slightly different floating-point values.
