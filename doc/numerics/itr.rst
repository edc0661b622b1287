==========================================
Kokopu-RDC Numerics: Timing Recovery
==========================================

.. sectnum::

Design
======

``kkp_itr`` resamples the front-end samples of both readers to the baud rate. An
NCO holds the position of the next baud instant, and a 64-phase polyphase
interpolator per reader forms the baud samples. At each fragment start an
acquisition estimator measures the undelayed preamble on the front end's raw tap
and loads the NCO's phase and frequency and the front end's gain and DC, all of
which take effect on the fragment's first sample. The loop then tracks with a
Mueller-Muller detector on the decision stream and a proportional-integral filter
that updates the NCO once per cycle. ``kkp_gbox`` packs the decision stream into
full groups behind the equalizer and loop detector.

The notation is that of the Kokopu-RDC Numerics: Front End chapter (``>>>``,
``sat_N``, ``clamp``, register transfers at one edge). Positions are in samples
with LSB 2^-22 unless a section says otherwise. Sample ``n`` of a fragment is
counted from 0 at lane 0 of the cycle that carries ``sof``, on the raw tap and on
the delayed stream alike, because the delay line moves whole cycles.

Registers used
==============

The register fields read by timing recovery are listed in the following table.
The step comes from the zone entry of the active command (``ctl_zone[23:0]``,
LSB 2^-22, see the Kokopu-RDC Interface Specification, section on the zone
table).

=========== ======= ======== ================================================================
Register    Bits    Name     Meaning
=========== ======= ======== ================================================================
LOOP_GAIN   4:0     kp_acq   Proportional shift before tracking, 0 turns the term off
LOOP_GAIN   9:5     ki_acq   Integral shift before tracking, 0 turns the term off
LOOP_GAIN   14:10   kp_trk   Proportional shift in tracking, 0 turns the term off
LOOP_GAIN   19:15   ki_trk   Integral shift in tracking, 0 turns the term off
LOOP_GAIN   31:28   acq_len  Acquisition gains for ``32 * acq_len`` bauds, 0 until ``sm_track``
SKEW        8:0     skew     Reader 1 lag behind reader 0, signed, LSB 1/64 baud (large build)
FE_CFG      24:16   pref     Preamble amplitude target at ``fe_smp``, used for the gain load
=========== ======= ======== ================================================================

The gain loop's shifts (LOOP_GAIN bits 27:20), the asperity fields and the other
FE_CFG fields are given in the front-end chapter. SKEW is ignored in the small
build. SKEW must be changed only outside fragments. The step may change from the
fall of a fragment's gate on, while the fragment's last samples are still in the
delay line, because the NCO keeps the step the fragment started with (section on
the NCO).

Ratio
=====

The estimator needs the ratio ``1/step``. A sequential divider computes

``ratio = floor(2^46 / step)``   (24 bits, LSB 2^-24)

and restarts whenever the step changes, and after a reset. Its result is valid
26 cycles after the change. A fragment whose raw tap ``sof`` comes while the ratio is not valid gets
no acquisition loads, so the step must settle at least 26 cycles before the read
gate rises. A checker asserts it.

Acquisition estimator
=====================

DFT basis
---------

The estimator works on reader ``r``'s raw tap samples ``x_r[n]`` (8-bit signed)
from the fragment start. The basis phase of sample ``n``, in turns with LSB
2^-24, and its table index are

* ``inc = ratio >> 2``, the preamble frequency (a quarter of the baud rate),
* ``phi[n] = (n * inc) mod 2^24``,
* ``idx[n] = ((phi[n] + 2^17) >> 18) mod 64``.

The basis tables hold ``C[k] = round(127 cos(2 pi k / 64))`` and
``S[k] = round(127 sin(2 pi k / 64))`` for ``k`` from 0 to 63.

Windows
-------

The estimator divides the first 192 bits of the fragment into six slots of 32
bits and measures one window of 32 samples at the start of each. Window ``k``
(0 to 5) holds samples ``W_k`` to ``W_k + 31``, with

``W_k = ceil(32 * k * step) = (32 * k * step + 2^22 - 1) >> 22``.

A seventh window, window 6, starts half a slot after window 3, at
``W_6 = (112 * step + 2^22 - 1) >> 22``. It is used only when an asperity leaves
window 3 as the one clean window of the guaranteed pair (section on the preamble
run).

Windows 2 and 3 lie inside bits 64 to 127, which are preamble bits wherever the
preamble starts within the 64 bits the read gate may lead it by. The other
windows join them when they turn out to hold preamble too (section on the
preamble run).

Per reader and window the estimator sums

* ``I = sum of x[n] * C[idx[n]]`` and ``Q = - sum of x[n] * S[idx[n]]``,
* ``Sx = sum of x[n]``,
* ``Cs = sum of C[idx[n]]`` and ``Ss = sum of S[idx[n]]``.

It then takes the window mean out of the bin, because a DC offset leaks into a
32-sample DFT at up to a tenth of the preamble's magnitude:

* ``I' = I - ((Sx * Cs) >>> 5)`` and ``Q' = Q + ((Sx * Ss) >>> 5)``, 21-bit
  signed.

Window ``k`` is flagged for reader ``r`` when any of its samples carries an
erasure flag, that is when reader ``r``'s extended flag ``ext[m]`` on the raw tap
is 1 for some ``m`` from ``W_k + Gb`` to ``W_k + 31 + Gb``. A flagged window is
not used.

Vector magnitude and angle
--------------------------

Each window's ``(I', Q')`` goes through a vectoring CORDIC with 23-bit signed
``(X, Y)`` and a 16-bit angle ``A`` in turns. It starts with ``X = I', Y = Q',
A = 0`` when ``I' >= 0``, and with ``X = -I', Y = -Q', A = 2^15`` otherwise. Then
for ``i`` from 0 to 13, with ``X`` and ``Y`` read before the step,

* when ``Y >= 0``: ``X += Y >>> i``, ``Y -= X >>> i``, ``A += T[i]``,
* when ``Y < 0``: ``X -= Y >>> i``, ``Y += X >>> i``, ``A -= T[i]``,

with ``A`` taken modulo 2^16 and ``T = 8192, 4836, 2555, 1297, 651, 326, 163, 81,
41, 20, 10, 5, 3, 1``. The magnitude of window ``k`` of reader ``r`` is
``M_r,k = X`` and its angle ``theta_r,k = A``.

Gain and DC loads
-----------------

Windows 2 and 3 give the gain and DC. For reader ``r``, window 2 or 3 is clean
when neither reader 0's nor reader ``r``'s copy of it is flagged, and ``Mr`` is
the mean of the clean ones' magnitudes (``(M2 + M3) >> 1``, or the one that is
clean). Then

* ``e`` is the position of ``Mr``'s leading one and ``j`` the six bits below it
  (``j = (Mr >> (e - 6)) & 63``),
* ``R[j] = round(2^15 / (1 + (j + 0.5) / 64))``,
* ``acq_gain = min(65535, (pref * R[j] * 13385) >> (e + 7))``, LSB 2^-12.

The gain load is valid when window 2 or 3 is clean, ``pref`` is not zero and
``Mr >= 64``. With ``Sx2`` and ``Sx3`` the window sums, ``acq_dc`` is
``Sx2 + Sx3`` when both are clean and twice the clean one's sum otherwise, with
LSB 2^-6. It is valid when window 2 or 3 is clean. The gain maps a preamble of
amplitude ``Mr / 3346`` ADC LSB to ``pref`` at ``fe_smp``.

Preamble run
------------

The run of preamble windows grows from the guaranteed windows that are clean for
reader 0. A window ``k`` that is tested is accepted when reader 0's copy is
unflagged, ``M_0,k >= Mthr`` and the 16-bit signed value of
``theta_0,k - (theta_0,b + (k - b) * d)`` (all modulo 2^16) lies from -4096 to
4096, with ``Mthr = Mref - (Mref >> 2)``. A window that is tested on its
magnitude alone must reach ``Mstr = Mref - (Mref >> 4)`` instead, because its
angle is not checked and a window that lies partly outside the preamble can pass
``Mthr``. ``Mref``, the base window ``b``, the slot advance ``d`` and the run
are set by the case, as listed below.

* Windows 2 and 3 both clean: ``Mref = min(M_0,2, M_0,3)``, ``b = 2`` and
  ``d = theta_0,3 - theta_0,2``. ``first`` is 0 when windows 1 and 0 are both
  accepted, 1 when only window 1 is, else 2. ``last`` is 5 when windows 4 and 5
  are both accepted, 4 when only window 4 is, else 3.
* Only window 3 clean: ``Mref = M_0,3``, ``b = 3`` and
  ``d = theta_0,4 - theta_0,3``. ``first`` is 3. ``last`` is 4 when reader 0's
  window 4 is unflagged with ``M_0,4 >= Mstr``, and 5 when window 5 is then
  accepted too. Otherwise ``last`` is 6 when reader 0's window 6 is unflagged
  with ``M_0,6 >= Mstr``, and the run is then windows 3 and 6 alone. Else
  ``last`` is 3.
* Only window 2 clean: ``Mref = M_0,2``, ``b = 2`` and
  ``d = theta_0,2 - theta_0,1``. ``last`` is 2. ``first`` is 1 when reader 0's
  window 1 is unflagged with ``M_0,1 >= Mstr``, and 0 when window 0 is then
  accepted too, else 2.

Frequency load
--------------

When the run holds at least two windows (``last > first``), every reader whose
windows of the run are all unflagged gives
``d_r = theta_r,last - theta_r,first`` as a 16-bit signed number. The windows of
the run are ``first`` to ``last``, or windows 3 and 6 when ``last`` is 6.
``dtheta`` is ``d_0``, or ``(d_0 + d_1) >>> 1`` when reader 1 qualifies too
(large build). The nominal spacing ``B`` of the run is ``32 * m`` bauds with
``m = last - first`` (1 to 5), and 16 bauds for windows 3 and 6. With
``inv = 65536, 32768, 21845, 16384, 13107`` for ``m`` from 1 to 5, ``inv = 131072``
for windows 3 and 6, and ``D = W_last - W_first``:

* ``f0 = (-(dtheta * step * inv)) >>> 25``, the frequency term for a spacing of
  exactly ``B`` bauds (LSB 2^-32),
* ``E = B * step - D * 2^22``, the spacing's departure from it (LSB 2^-22),
* ``c = 65536 + (((E * ratio) >>> 35) * inv >>> 16)``, the correction in Q16,
* ``integ_load = clamp((f0 * c) >>> 16, -2^27, 2^27 - 1)``.

Otherwise ``integ_load = 0``. The loaded step is
``S_load = max(step + (integ_load >>> 10), 2^22 + 2^14)``.

A frequency load therefore needs two unflagged windows inside the preamble:
windows 2 and 3, window 1 with window 2, or window 3 with window 4 or window 6.
An asperity over the first half of the preamble leaves window 3 clean when the
flagged span, guard included, ends before bit 96 of the fragment. Window 6 then
gives the frequency when the preamble reaches bit 143, that is when the read gate
leads the preamble by at least 16 bits, so the 48 preamble bits from fragment
bit 96 to bit 143 must be unflagged. Window 4 takes over from window 6 when the
gate leads by 32 bits or more. A flagged span that reaches into window 3 as well
as window 2 leaves no load of any kind, and the loop starts from the zone's step.
Windows 3 and 6 are only 16 bauds apart, so this frequency load is coarse and
the loop must pull in the rest.

Near the top of the ratio range the frequency load carries a bias that no choice
of window length or spacing removes. The preamble's third harmonic, at three
quarters of the baud rate, folds to within ``1 - ratio * (1 + offset)`` of the
fundamental in the sampled stream, which is 0.005 to 0.015 of the sample rate at
ratio 0.99 and an offset of 0.5% either way. A 32-sample window cannot separate
the two, and the fold's phase against the fundamental moves with the sampling
phase of the window, by less than a turn over the whole preamble. Each window's
angle therefore carries a ripple of up to the harmonic's amplitude relative to the
fundamental (about 0.04 rad at the nominal user density of 2.0), and the
frequency load from windows 64 bauds apart can be off by up to about 15% of the
offset at ratio 0.99 and +0.5%. At ratio 0.9375 the fold lies about 0.06 of the
sample rate away, near the null of a 32-sample window, and the bias stays below
2%.

Zero-phase load
---------------

The phase window of reader 0 is ``last`` when window 2 or window 3 is clean,
else there is none. The latest window is preferred because the error of the frequency
load grows with the distance from the phase window to the data. Its angle is
replaced by the mean of the run's angles, each moved to the phase window along
reader 0's phase advance, because the angle of a single 32-sample window is
noisy at the nominal SNR. With ``m = last - first``, when ``m >= 1`` and the run
is not windows 3 and 6:

* ``d_0 = theta_0,last - theta_0,first`` as a 16-bit signed number,
* ``ds = (d_0 * inv) >>> 16``, with ``inv`` from the frequency load's table for
  ``m`` (the advance per slot, 16-bit signed),
* ``e_k = theta_0,k + (last - k) * ds - theta_0,last`` as a 16-bit signed number,
  for ``k`` from ``first`` to ``last``,
* ``esum`` is the sum of the ``e_k`` (19-bit signed),
* ``theta = (theta_0,last + ((esum * invn) >>> 16)) mod 2^16``, with
  ``invn = 32768, 21845, 16384, 13107, 10923`` for ``m`` from 1 to 5.

Otherwise ``theta = theta_0,last``. The average uses reader 0 alone, also when
reader 1 joins the frequency load. For the phase window with first sample ``W``
and the angle ``theta``, with ``Sc = W + 16``:

* ``psi = (theta + (phi[Sc] >> 8)) mod 2^16``, the preamble phase at the centre,
* ``u = (2^15 - 4 * psi) mod 2^16``, the baud fraction (LSB 2^-16) at which the
  preamble's bit centres fall after the centre,
* ``K = (Sc * ratio + u * 2^8) >> 24``,
* ``p = Sc * 2^22 + (((u - K * 2^16) * S_load) >>> 16)``, and ``p0 = p + S_load``
  when ``p < 0``, else ``p0 = p``,
* ``acq_pos = (p0 + 3 * 2^22) mod 2^27``.

With no phase window ``acq_pos = 3 * 2^22``. The bit centres of a 2T preamble sit
at a quarter period on either side of its zero crossings, which gives the factor
4 and the offset of half a baud.

Timing of the loads
-------------------

The raw tap's ``sof`` resets the loads to their nominal values: both valid bits
clear, ``acq_pos = 3 * 2^22``, ``integ_load = 0``, ``S_load = step`` and the
multiples ``k * step``. When the estimate is complete (within the cycles given in
the front-end chapter's delay-line table), the computed values replace them, and
they are held until the next ``sof``. The front end applies gain and DC to the
fragment's first sample, and the NCO applies the position, integrator and step
to the block that carries ``fe_sof``.

NCO
===

State
-----

The NCO registers are listed in the following table.

========= =========== ============ ==============================================
Register  Width       LSB          Meaning
========= =========== ============ ==============================================
P         27          2^-22        Position of the next baud in the next block
integ     28 signed   2^-32        Loop integrator (frequency term)
S         25          2^-22        Step in force
Sr        24          2^-22        Zone step at the raw tap's latest ``sof``
Sf        24          2^-22        Zone step of the fragment on ``fe_smp``
mul_k     28          2^-22        ``k * S`` for ``k`` from 1 to LANES
e_mm      24 signed   ld_yg LSB    Timing error of the previous decision cycle
L         27          2^-22        Position load, ``acq_pos + b0``
========= =========== ============ ==============================================

Position ``p`` in a block stands for the instant ``p - 3`` samples after the
block's lane 0, so a baud at ``p`` can be formed from samples already received.

Per cycle
---------

In each cycle the NCO computes the bauds of the block that reaches ``fe_smp`` in
the next cycle. With ``Pu`` and ``mu_k`` equal to ``L`` and ``k * S_load`` in a
cycle with ``fe_sof_next`` high and to ``P`` and ``mul_k`` otherwise
(``mu_0 = 0``):

* ``pos_k = Pu + mu_k`` for ``k`` from 0 to LANES - 1,
* ``n`` is the number of ``k`` with ``pos_k < LANES * 2^22`` (a prefix, since the
  positions rise),
* ``prop = (e_mm * 2^8) >>> kp`` when ``kp`` is not 0, else 0; and
  ``iupd = (e_mm * 2^16) >>> ki`` when ``ki`` is not 0, else 0,

and at the edge:

* ``P <= clamp(Pu + mu_n - LANES * 2^22 + prop, 0, 2^27 - 1)``,
* ``integ <= integ_load`` with ``fe_sof_next``, else
  ``clamp(integ + iupd, -2^27, 2^27 - 1)``,
* ``S <= S_load`` with ``fe_sof_next``, else
  ``max(Sf + (integ >>> 10), 2^22 + 2^14)``,
* ``mul_k <= k * S_load`` with ``fe_sof_next``, else ``k * S``,
* ``L <= acq_pos + b0``,
* ``Sr <= step`` with the raw tap's ``sof``, else held,
* ``Sf <= Sr`` with ``fe_sof_next`` and in every cycle outside a fragment on
  ``fe_smp``, else held (held from the cycle with ``fe_sof`` to the one with
  ``fe_eof``).

``prop`` and ``iupd`` are zero in the cycle with ``fe_sof_next``. ``kp`` and
``ki`` are the tracking fields when ``trk`` is set and the acquisition fields
otherwise. ``trk`` is cleared by the raw tap's ``sof``. When ``acq_len`` is 0 it
is set by ``sm_track``. Otherwise ``sm_track`` is ignored, and ``trk`` is set at
the edge that ends a decision cycle in which the loops are armed and the baud
index after the cycle's last valid lane (the index the next baud would get) is
at least ``136 + 32 * acq_len``. The clear takes precedence. The gain loop's
shifts follow the same ``trk`` (``itr_trk``).
The floor on ``S`` keeps it above one sample per baud, so a block never needs
more than LANES bauds. ``P``, ``integ``, ``S``, ``mul_k``, ``e_mm``, ``L``,
``Sr``, ``Sf`` and ``trk`` reset to ``3 * 2^22``, 0, ``2^22 + 2^14``,
``k * 2^22``, 0, ``3 * 2^22``, ``2^23``, ``2^23`` and 0.

``step`` is the zone step as it stands, which the control unit changes when it
dispatches the next command, as early as the cycle after the gate of the active
command's last fragment falls. The fragment's last samples are then still in the
delay line. ``Sr`` keeps the step the fragment's acquisition loads were computed
with, like the loads themselves until the next ``sof``, and ``Sf`` takes it on at
the fragment's first block, so every block of a fragment, its tail included, is
resampled at that fragment's step, and so are the skew offsets, which follow
``S``. Between fragments ``Sf`` follows ``Sr``, so the skew offsets of a
fragment's first block and of its position load already use its step. Only the
ratio divider and the estimator read ``step`` directly.

Interpolator
============

Coefficients
------------

Each reader has a 6-tap, 64-phase polyphase interpolator. The coefficient of tap
``t`` (0 to 5) in phase ``f`` (0 to 63) is the Lanczos kernel
``h(v) = sinc(v) sinc(v / 3)`` at ``v = t - 2 - f / 64``, scaled by 256 and
rounded to a 10-bit signed integer (LSB 2^-8). The rounding residue of each phase
is added to its largest tap, so that every phase sums to exactly 256. The table is
a generated constant table, and its generator is committed beside it.

Sample select and filter
------------------------

For a baud at position ``pos`` and a reader with skew offset ``b`` (in 2^-22),
with ``q = pos + 2^15 - b``:

* ``i = (q >>> 22) - 3`` is the index of the sample just before the instant,
  counted from lane 0 of the block, negative into earlier blocks,
* ``f = (q >> 16) & 63`` is the phase,
* ``acc = sum over t of c[f][t] * s[i - 2 + t]`` with ``s`` the reader's
  ``fe_smp`` samples (a sample after the block's last one, reached only with a
  zero coefficient, counts as zero),
* ``bd = sat_10((acc + 128) >>> 8)``.

The baud's erasure flag is the OR over the readers of ``fe_era`` of samples ``i``
and ``i + 1``.

Skew
----

The large build offsets reader 1's instants by ``d = (skew * S) >>> 6`` samples,
with ``S`` the NCO's step register, which follows ``Sf`` (section on the NCO).
The later reader takes the NCO position and the earlier reader is moved back by
``d`` samples, so both readers form a baud in the same cycle and lane. The offsets are registers: at every edge ``b0 <= d`` and
``b1 <= 0`` when ``d >= 0``, and ``b0 <= 0`` and ``b1 <= -d`` otherwise, with
``d`` from the value of ``S`` before the edge. The interpolator keeps 16 samples
of history per reader, which covers the widest skew (4 bauds at ratio 0.5) with
the filter's reach. In the small build ``b0 = 0``.

Baud stream
-----------

A block's bauds leave on ``bd_*`` two cycles after the block was on ``fe_smp``,
packed from lane 0 with ``bd_cnt = n`` while the block is inside a fragment, and
with ``bd_cnt = 0`` outside. ``bd_sof`` marks the first cycle of a fragment with
``bd_cnt`` above zero. ``bd_eof`` goes with the block that carried ``fe_eof``,
even when that block yields no baud, and then the fragment's last baud was the
last one before it. Lanes at and above ``bd_cnt`` carry zero.

Loop errors
===========

Bauds taken
-----------

Timing recovery takes its errors from the decision stream (``ld_*``), whose
valid lanes form a sequence of bauds ``m``. A baud index restarts at 0 at lane 0
of the cycle with ``ld_sof``. The loops are armed from that cycle until the raw
tap's next ``sof``. A baud is taken when the loops are armed, its index is at
least 136, its lane is below ``ld_cnt`` and ``ld_era`` is clear. The first 136
bauds cover the guaranteed preamble and the decision delay's old bauds. The
acquisition loads already hold for the preamble, and the Mueller-Muller error on
the 2T pattern is offset by the equalizer's phase at the preamble frequency, so
the loops start where the data can begin. The offset is that of the equalizer
and loop detector themselves: with both units in the loop (taps seeded by a
least-squares design and frozen), taking bauds from index 16 moves the sampling
phase by about 0.1 bit over the preamble at ratio 0.9375.

Mueller-Muller error
--------------------

With ``a_m = +1`` when ``ld_dec`` is 1 and -1 otherwise, and ``yg_m,j`` the
``ld_yg`` product of baud ``m`` with tap ``j``, the detector's term of baud ``m``
is

``z_m = sum over j of ( a_(m-1-j) * yg_m,j  -  a_(m-j) * yg_(m-1),j )``

which is ``y_m x_(m-1) - y_(m-1) x_m`` with ``x`` the target-filtered decisions. A
term is used when baud ``m`` is taken and baud ``m - 1`` carries no erasure flag.
The history of the previous cycles' last bauds carries over between cycles. It
holds the last three decisions, the last baud's products and its erasure flag,
and resets to decisions of -1, zero products and a set flag. The error is
``e_mm <= sum of the cycle's used terms`` (24-bit signed, which cannot overflow)
at the edge that follows the decision cycle.

Gain and baseline errors
------------------------

With ``y_m = ld_smp`` and ``x_m = ld_ideal``,

* ``itr_gerr <= sat_12(sum over taken bauds of (y_m - x_m) * sgn(x_m))``,
* ``itr_berr <= sat_12(sum over taken bauds of (y_m - x_m))``,

where ``sgn`` is -1, 0 or +1. The front end applies them at the next edge.

Latency
=======

The NCO register ``P`` moves at the edge that ends the cycle after a decision
cycle. The loop latency is counted from the cycle in which a sample is on
``fe_smp`` to the cycle in which ``P`` shows the change. The equalizer's FIR has
its cursor at tap 3 and the loop detector looks 5 bauds ahead, and the bauds for
both arrive at the partial-group rate. A sample in the last lanes of a block can
be first used by a baud of the next block, which costs one more cycle. The delays
of the unit's own stages are from the netlist timing of the large build after
synthesis at the slow ASAP7 corner, before layout, where every path of the unit
met the 3.0 ns clock (worst register-to-register slack 283 ps, ``make synth-itr``). The MM and NCO
figures exclude the 0.4 ns allowed for their inputs. The measured figures are from the loop-latency tests,
which step the sampling phase of one of two otherwise identical channels and
compare the two NCOs.

The small build (LANES 4) is shown in the following table.

=============================================== ======= ====== ====== ======
Stage                                           Delay   0.5    0.9375 0.99
=============================================== ======= ====== ====== ======
Interpolator sample select and multiply         2.6 ns  1      1      1
Interpolator sum and rounding                   < 2.6   1      1      1
First use in the next block                             1      1      1
Equalizer history insert, FIR and reader sum    (eq)    2      2      2
Arrival of 8 bauds (2, 3.75, 3.96 per cycle)            4      3      3
Loop detector                                   (ld)    3      3      3
MM select and sum                               2.3 ns  1      1      1
Loop filter and NCO                             2.3 ns  1      1      1
Worst case (limit 14)                                   14     13     13
Measured                                                14     11     12
=============================================== ======= ====== ====== ======

The large build (LANES 8) is shown in the following table.

=============================================== ======= ====== ====== ======
Stage                                           Delay   0.5    0.9375 0.99
=============================================== ======= ====== ====== ======
Interpolator sample select and multiply         2.6 ns  1      1      1
Interpolator sum and rounding                   < 2.6   1      1      1
First use in the next block                             1      1      1
Equalizer history insert, FIR and reader sum    (eq)    2      2      2
Arrival of 8 bauds (4, 7.5, 7.92 per cycle)             2      2      2
Loop detector                                   (ld)    3      3      3
MM select and sum                               2.3 ns  1      1      1
Loop filter and NCO                             2.3 ns  1      1      1
Worst case (limit 14)                                   12     12     12
Measured                                                12     10     10
=============================================== ======= ====== ====== ======

The fixed latencies of the unit are listed in the following table.

================================================ ==========================
Path                                             Cycles
================================================ ==========================
``fe_smp`` to ``bd_*``                           2
``ld_*`` to ``e_mm``, ``itr_gerr``, ``itr_berr`` 1
``e_mm`` to ``P``, ``integ``                     1
``ld_*`` to ``pk_*``                             1
================================================ ==========================

Gearbox
=======

``kkp_gbox`` holds fewer than LANES bauds between cycles. In each cycle it appends
the decision stream's ``ld_cnt`` bauds (sample, decision, erasure flag) to the
held ones. When LANES or more are held it sends the oldest LANES as one group
with ``pk_cnt = LANES``. At ``ld_eof`` the rest of the fragment is flushed as a
last group with ``pk_cnt`` below LANES and ``pk_eof``, in the same cycle when no
full group leaves in it and in the next cycle otherwise. When the full group of
the ``ld_eof`` cycle holds the fragment's last baud, that group carries
``pk_eof`` and no further group follows. A fragment whose bauds ended exactly on
a full group sent before the ``ld_eof`` cycle gets an empty last group
(``pk_cnt = 0``) with ``pk_eof``. ``pk_sof`` and ``pk_sof_cmd`` mark the
group whose lane 0 is the baud of lane 0 of the ``ld_sof`` cycle, and any bauds
held at ``ld_sof`` are dropped. The next ``ld_sof`` must come at least two cycles
after ``ld_eof``. Lanes at and above ``pk_cnt`` carry zero.

Ports
=====

Timing recovery
---------------

The ports of ``kkp_itr`` are listed in the following table. It has the
parameters ``READERS`` and ``LANES``. Buses per reader carry reader 0 in the low
bits. The front-end markers are taken from reader 0's ``kkp_fe``.

================ ====== ===================== ==============================================
Port             Dir    Width                 Description
================ ====== ===================== ==============================================
clk              in     1                     Channel clock
rst_n            in     1                     Reset, active low
ctl_zone         in     256                   Zone entry of the active command
cfg_loop_gain    in     32                    LOOP_GAIN
cfg_skew         in     32                    SKEW
cfg_fe_cfg       in     32                    FE_CFG
fe_smp           in     READERS*LANES*10      Front-end samples
fe_era           in     READERS*LANES         Erasure flags
fe_sof           in     1                     Fragment start
fe_sof_cmd       in     1                     First fragment of a command
fe_eof           in     1                     Fragment end
fe_sof_next      in     1                     ``fe_sof`` in the next cycle
fe_raw_smp       in     READERS*LANES*8       Raw tap samples
fe_raw_ext       in     READERS*LANES         Raw tap extended flags
fe_raw_sof       in     1                     Raw tap fragment start
cfg_ta_guard     in     32                    TA_GUARD (``Gb`` for the window flags)
ld_cnt           in     4                     Decision stream (Kokopu-RDC Microarchitecture)
ld_smp           in     LANES*8
ld_dec           in     LANES
ld_ideal         in     LANES*8
ld_yg            in     LANES*48
ld_era           in     LANES
ld_sof           in     1
sm_track         in     1                     Switch to tracking
bd_cnt           out    4                     Baud stream
bd_smp           out    READERS*LANES*10
bd_era           out    LANES
bd_sof           out    1
bd_sof_cmd       out    1
bd_eof           out    1
itr_acq_dc       out    READERS*14            DC load per reader
itr_acq_dc_ok    out    READERS               DC load valid
itr_acq_gain     out    READERS*16            Gain load per reader
itr_acq_gain_ok  out    READERS               Gain load valid
itr_acq_rdy      out    1                     Loads of the latest fragment ready
itr_gerr         out    12                    Gain loop error
itr_berr         out    12                    Baseline loop error
itr_trk          out    1                     Tracking
================ ====== ===================== ==============================================

Gearbox
-------

``kkp_gbox`` has the parameter ``LANES``, takes ``clk``, ``rst_n`` and the
decision stream's ``ld_cnt``, ``ld_smp``, ``ld_dec``, ``ld_era``, ``ld_sof``,
``ld_sof_cmd`` and ``ld_eof``, and drives the packed stream of the Kokopu-RDC
Microarchitecture (``pk_vld``, ``pk_cnt``, ``pk_smp``, ``pk_dec``, ``pk_era``,
``pk_sof``, ``pk_sof_cmd``, ``pk_eof``).
