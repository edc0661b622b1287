==========================================
Kokopu-RDC Numerics: Front End
==========================================

.. sectnum::

Design
======

``kkp_fe`` is instantiated once per reader. It registers the reader's ADC lanes,
detects thermal asperities on the undelayed samples, delays the samples by a
fixed number of cycles so that the acquisition estimator of timing recovery can
measure the preamble before it reaches the corrections, and then removes DC,
corrects MR asymmetry, applies the digital gain and removes baseline wander. The
undelayed samples and the asperity flags are also handed to the acquisition
estimator through a tap (the raw tap).

Every value below is an integer. ``>>>`` is an arithmetic shift right (rounding
towards minus infinity), ``sat_N(v)`` clamps ``v`` to the range of an ``N``-bit
signed number and ``clamp(v, lo, hi)`` to ``[lo, hi]``. Register transfers are
written as ``r <= f(...)``, all of which happen at the same clock edge, with the
right-hand side read before the edge. Lane ``l`` of a cycle holds sample number
``LANES*t + l`` of the stream when ``t`` counts cycles.

The ADC valid ``adc_vld`` is carried along with the samples as ``fe_vld``. The
pipeline advances in every cycle whether or not it is high, because the ADC is
valid in every cycle of operation.

Pipeline
========

The pipeline stages are listed in the following table. A stage's register holds
values for the same samples in all of its fields. The latency of a stage is
counted from the cycle in which the samples are on ``adc_smp``.

======== ================================================= ==================
Stage    Content                                           Registered after
======== ================================================= ==================
R        ADC lanes, gate, first-fragment bit               1 cycle
T1       Moving sums for the asperity detector             2 cycles
T2       Threshold compare                                 3 cycles
A        Extended flags; raw tap to the estimator          4 cycles
D        Delay line output (``DLY`` cycles after A)        4 + DLY cycles
F1       DC removal                                        5 + DLY cycles
F2       Square for asymmetry correction                   6 + DLY cycles
F3       Asymmetry term                                    7 + DLY cycles
F4       Asymmetry subtraction                             8 + DLY cycles
F5       Gain multiply                                     9 + DLY cycles
F6       Gain scaling, baseline subtraction                10 + DLY cycles
F7       Output rounding (``fe_*``)                        11 + DLY cycles
======== ================================================= ==================

The delay line length depends on the build, as shown in the following table. It
covers the estimator's windows at the lowest ratio (0.5), where the last one
(window 10) ends 352 samples after the fragment start, the widest guard before a flag
(31 samples) and the estimator's computation, so every estimate is ready when the
fragment's first sample reaches F1. The samples are held in a RAM behind the
common wrapper, and the flags and markers in registers.

======== ===== ===== ==========================================================
Build    LANES DLY   Estimator ready (cycles after the raw tap's ``sof``)
======== ===== ===== ==========================================================
Small    4     144   at most 130 (``make test-itr_eq_acq_zero_small``)
Large    8     96    at most 87 (``make test-itr_acq_zero``)
======== ===== ===== ==========================================================

``DLY`` is ``2*192/LANES + 48``. A checker asserts that no estimate is still
being computed when the front end takes the fragment's DC load.

Gate and markers
================

``ctl_rd_gate`` and ``ctl_rd_cmd_first`` are registered with the samples in R.
A fragment starts in the first cycle whose R gate is high after a cycle in which
it was low (``sof``), and ``sof_cmd`` is ``sof`` and the first-fragment bit. The
fragment's last cycle is the last cycle with the gate high, so ``eof`` of a cycle
is known one cycle later and is attached to the delayed samples at stage D, where
both neighbours are in the delay line. The gate, ``sof``, ``sof_cmd`` and ``eof``
travel with the samples to ``fe_sof``, ``fe_sof_cmd`` and ``fe_eof``.
``fe_sof_next`` is high one cycle before ``fe_sof``.

Thermal-asperity detection
==========================

Low-pass and threshold
----------------------

The detector works on the undelayed ADC samples ``x[n]`` (8-bit signed) of the
continuous stream, inside and outside fragments. The low-passed magnitude of
sample ``n`` is

``lp[n] = | x[n] + x[n-1] + ... + x[n-7] |``

an 11-bit unsigned value. Sample ``n`` is a hit when ``thr`` is not zero and
``lp[n] > thr``, with ``thr`` from TA_THR. Samples before the first cycle after
reset count as zero in the sum.

Guard spans
-----------

A hit flags the samples from ``Gb`` samples before it to ``Ga`` samples after it,
both inclusive, with ``Ga`` and ``Gb`` from TA_GUARD. The erasure flag of sample
``n`` is therefore

``era[n] = 1 if some hit m lies in n - Ga <= m <= n + Gb``

The front end forms it in two steps. At stage A it forms the extended flag
``ext[n]``, which is 1 when some hit lies in ``n - Ga - Gb <= m <= n``, and at
stage D it takes ``era[n] = ext[n + Gb]`` from the flag line, which runs ``Gb``
samples ahead of the delayed samples. The extended flags go to the estimator on
the raw tap. ``Gb`` is at most 31, so the flag of a sample is known before the
sample leaves the delay line.

The flags travel with the samples to ``fe_era``. Guard fields must be changed only
outside fragments.

Registers used
==============

The register fields read by the front end are listed in the following table. The
timing loop's fields of LOOP_GAIN are given in the Kokopu-RDC Numerics: Timing
Recovery chapter.

============ ======= ======= ================================================================
Register     Bits    Name    Meaning
============ ======= ======= ================================================================
TA_THR       10:0    thr     Low-pass threshold, ADC LSB; 0 turns the detector off
TA_GUARD     7:0     Ga      Guard after a hit, samples, 0 to 255
TA_GUARD     12:8    Gb      Guard before a hit, samples, 0 to 31
FE_CFG       7:0     asym    Asymmetry coefficient, signed, LSB 2^-14 per ADC LSB
FE_CFG       11:8    kdc     DC loop shift, 0 holds the loop
FE_CFG       15:12   kbl     Baseline loop shift, 0 holds the loop
FE_CFG       24:16   pref    Preamble amplitude target, fe_smp LSB; 0 keeps the gain at a load
LOOP_GAIN    23:20   kg_acq  Gain loop shift before tracking, 0 holds the loop
LOOP_GAIN    27:24   kg_trk  Gain loop shift in tracking, 0 holds the loop
============ ======= ======= ================================================================

Corrections
===========

Widths
------

The widths of the correction path are listed in the following table.

=========== ========= ============ ==============================================
Value       Width     LSB          Meaning
=========== ========= ============ ==============================================
x           8 signed  1            Delayed ADC sample
dc          22 signed 2^-14        DC loop state
dcq         14 signed 2^-6         DC applied, ``dc >>> 8``
x1          16 signed 2^-6         After DC removal
sq          17        2^0          Square of the integer part of x1
corr        20 signed 2^-6         Asymmetry term
x2          16 signed 2^-6         After asymmetry correction
g           20        2^-16        Gain loop state, unsigned
gq          16        2^-12        Gain applied, ``g >> 4``
x3          14 signed 2^-2 (out)   After gain
bl          16 signed 2^-8 (out)   Baseline loop state
x4          14 signed 2^-2 (out)   After baseline correction
fe_smp      10 signed 1 (out)      Output sample
=========== ========= ============ ==============================================

Equations
---------

Per lane, with ``x`` the stage D sample:

* F1: ``x1 = 64*x - dcq_use``, where ``dcq_use`` is the loaded DC when the stage
  D cycle carries ``sof`` and a DC load is valid, and ``dc >>> 8`` otherwise.
* F2: ``sq = (x1 >>> 6) * (x1 >>> 6)``.
* F3: ``corr = (sq * asym) >>> 8``.
* F4: ``x2 = sat_16(x1 - corr)``.
* F5: ``p = x2 * gq_use`` (32-bit signed), where ``gq_use`` is the loaded gain when
  the F4 cycle carries ``sof`` and a gain load is valid, and ``g >> 4`` otherwise.
* F6: ``x4 = sat_14((p >>> 14) - (bl >>> 6))``.
* F7: ``fe_smp = sat_10((x4 + 2) >>> 2)``.

At gain 1.0 (``g = 2^16``) an ADC step of one LSB is four ``fe_smp`` LSB.

Acquisition loads
-----------------

The estimator hands each reader ``acq_dc`` (14-bit signed, LSB 2^-6) with a valid
bit, and ``acq_gain`` (16-bit, LSB 2^-12) with a valid bit. Both belong to the
fragment whose first cycle reaches F1 (DC) or F5 (gain) next, which the estimator
keeps in its load queue (Kokopu-RDC Numerics: Timing Recovery, section "Load
queue"), so any number of short fragments can be in the delay line. The loads
take effect on the fragment's first cycle at F1 and at F5, so the fragment's first
sample and every later one use them. At the same edges ``dc <= acq_dc << 8`` and ``g <= acq_gain << 4``.
A load whose valid bit is low leaves the previous value in force.

Loops
=====

DC loop
-------

The DC loop drives the mean of the DC-corrected samples to zero. ``dsum`` is the
sum of the F1 values of the lanes that are inside a fragment and whose erasure
flag is clear (0 when no lane qualifies). The registers are

* ``dsum <= sum of qualifying x1`` (20-bit signed),
* ``dc <= acq_dc << 8`` when F1 takes a DC load, else
  ``dc <= sat_22(dc + ((dsum << 8) >>> kdc))`` when ``kdc`` is not 0, else ``dc``.

``dsum`` is taken from the x1 register, so an F1 value updates ``dc`` two edges
after it is formed. A flagged span contributes nothing, so the loop holds across
it. ``dc`` resets to 0.

Gain and baseline loops
-----------------------

The gain and baseline loops are driven by the errors ``gerr`` and ``berr`` that
timing recovery forms from the decision stream (Kokopu-RDC Numerics: Timing
Recovery, section on loop errors). Both readers receive the same errors. The
registers are

* ``g <= acq_gain << 4`` when F5 takes a gain load, else
  ``g <= clamp(g - ((gerr << 8) >>> kg), 0, 2^20 - 1)`` when ``kg`` is not 0,
  else ``g``,
* ``bl <= sat_16(bl + ((berr << 8) >>> kbl))`` when ``kbl`` is not 0, else ``bl``,

where ``kg`` is ``kg_trk`` while timing recovery reports tracking (``itr_trk``)
and ``kg_acq`` otherwise. The errors are registered in timing recovery, so a
decision-stream cycle changes ``g`` and ``bl`` two edges later. ``g`` resets to
``2^16`` (gain 1.0) and ``bl`` to 0. Errors are zero for bauds the decision
stream marks erased, so these loops hold across flagged spans too.

Reset
=====

A reset returns the loop states and the asperity detector to their reset values
and clears every marker in the pipeline, so the front end sees no fragment until
the gate rises again after the reset. The samples held in the delay line and in
the correction stages are not reset, and they leave only outside fragments.

Ports
=====

The ports of ``kkp_fe`` are listed in the following table. ``kkp_fe`` has the
parameter ``LANES``. Ports named ``itr_`` come from ``kkp_itr`` of the same
build, and ``fe_raw_`` go to it.

================ ====== =========== =========================================================
Port             Dir    Width       Description
================ ====== =========== =========================================================
clk              in     1           Channel clock
rst_n            in     1           Reset, active low
adc_vld          in     1           ADC valid
adc_smp          in     LANES*8     This reader's ADC lanes
ctl_rd_gate      in     1           Read gate of the active command
ctl_rd_cmd_first in     1           First fragment of the command
cfg_ta_thr       in     32          TA_THR
cfg_ta_guard     in     32          TA_GUARD
cfg_fe_cfg       in     32          FE_CFG
cfg_loop_gain    in     32          LOOP_GAIN
itr_acq_dc       in     14          DC load, LSB 2^-6
itr_acq_dc_ok    in     1           DC load valid
itr_acq_gain     in     16          Gain load, LSB 2^-12
itr_acq_gain_ok  in     1           Gain load valid
itr_gerr         in     12          Gain loop error
itr_berr         in     12          Baseline loop error
itr_trk          in     1           Timing recovery in tracking
fe_vld           out    1           Samples valid
fe_smp           out    LANES*10    Corrected samples
fe_era           out    LANES       Erasure flag per sample
fe_sof           out    1           Fragment start
fe_sof_cmd       out    1           First fragment of a command
fe_eof           out    1           Fragment end
fe_sof_next      out    1           ``fe_sof`` follows in the next cycle
fe_raw_smp       out    LANES*8     Raw tap: undelayed samples (stage A)
fe_raw_ext       out    LANES       Raw tap: extended flags ``ext``
fe_raw_sof       out    1           Raw tap: fragment start
fe_raw_gate      out    1           Raw tap: gate
================ ====== =========== =========================================================
