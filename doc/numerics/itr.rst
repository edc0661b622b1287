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
Mueller-Muller detector on the decision stream and a proportional-integral
filter that updates the NCO once per cycle. ``kkp_gbox`` packs the decision
stream into full groups behind the equalizer and loop detector.

The notation is that of the Kokopu-RDC Numerics: Front End chapter (``>>>``,
``sat_N``, ``clamp``, register transfers at one edge). Positions are in samples
with LSB 2^-22 unless a section says otherwise. Sample ``n`` of a fragment is
counted from 0 at lane 0 of the cycle that carries ``sof``, on the raw tap and
on the delayed stream alike, because the delay line moves whole cycles.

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
FE_CFG fields are given in the front-end chapter. Firmware sets the timing
fields of LOOP_GAIN by read-modify-write, so that a recommended setting of those
fields leaves the gain loop's shifts as they are. SKEW is ignored in the small
build. SKEW must be changed only outside fragments. The step may change from the
fall of a fragment's gate on, while the fragment's last samples are still in the
delay line, because the NCO keeps the step the fragment started with (section on
the NCO).

Ratio
=====

The estimator needs the ratio ``1/step``. The control unit computes

``ratio = floor(2^46 / step)``   (24 bits, LSB 2^-24)

when firmware writes a zone entry, keeps it with the entry and drives it on
``ctl_ratio`` together with the entry on ``ctl_zone``, so both change only at a
dispatch. After a reset the port holds the default entry's step of 2^23 with a
ratio of 2^23. The window starts and the basis increment are registered twice
from ``step`` and ``ratio``, so both must hold from two cycles before the raw
tap's ``sof``. A dispatch comes at least five cycles before that ``sof`` when
the formatter keeps the timing rules of the Kokopu-RDC Interface Specification
(section "Dispatch and fragments"). Checkers assert that the two values hold and
that ``ratio`` belongs to ``step``.

A fragment takes ``step`` and ``ratio`` as they stand in the cycle of the raw
tap's ``sof`` and keeps them with its entry of the load queue (section on the
load queue). Its window starts, basis increment, loads and NCO step use these
values, whatever the port does later, because the control unit can change the
step once the gate has fallen while the fragment's estimate or its loads are
still pending. The window starts and the basis increment are therefore held
from the raw tap's ``sof`` for as long as the raw tap's gate stays high, since a
command of another step can be dispatched a few cycles before the fall reaches
the raw tap, and they follow the port again once it is low. Every ``step`` and
``ratio`` of the estimator's sections below is the fragment's own.

Acquisition estimator
=====================

DFT basis
---------

The estimator works on reader ``r``'s raw tap samples ``x_r[n]`` (8-bit signed)
from the fragment start. The basis phase of sample ``n``, in turns with LSB
2^-24, and its table index are

* ``inc = ratio >> 2``, the preamble frequency (a quarter of the baud rate),
* ``phi[n] = (n * inc) mod 2^24``,
* ``idx[n] = ((phi[n] + 2^15) >> 16) mod 256``.

The basis tables hold ``C[k] = round(127 cos(2 pi k / 256))`` and
``S[k] = round(127 sin(2 pi k / 256))`` for ``k`` from 0 to 255. An index of 8
bits keeps the bias from rounding ties below 1/1024 turn. At ratios that are odd
multiples of 1/32, every other sample's phase lies next to a tie, and an index
of 6 bits biased the angle by 1/256 turn (1.6% of a bit).

Windows
-------

The estimator measures eleven overlapping windows of 32 samples on a grid of
16 bits. Window ``k`` (0 to 10) of reader ``r`` holds samples ``W_r,k`` to
``W_r,k + 31``, with

* ``W_k = ceil(16 * k * step) = (16 * k * step + 2^22 - 1) >> 22``,
* ``Wd = (skew * step + 2^27) >>> 28``, the skew in whole samples (-8 to 8),
* ``W_0,k = W_k`` and ``W_1,k = W_k + Wd``.

Reader 1's windows are moved by the skew so that both readers' copies of a
window hold the same bits. Without the move, a skew of +4 bauds at a gate lead
of 64 bits puts 4 bits from before the preamble into reader 1's window 4. The
small build has ``Wd = 0``. When ``W_1,0`` is negative, reader 1's window 0 is
flagged, because samples before the fragment start are not summed. Windows 4, 5
and 6 lie inside bits 64 to 127 of their reader, which are preamble bits
wherever the preamble starts within the 64 bits the read gate may lead it by.
They are the guaranteed windows. The others join the fit when they turn out to
hold preamble (section on the window set).

Per reader and window the estimator sums

* ``I = sum of x[n] * C[idx[n]]`` and ``Q = - sum of x[n] * S[idx[n]]``,
* ``Sx = sum of x[n]``,
* ``Cs = sum of C[idx[n]]`` and ``Ss = sum of S[idx[n]]``,

with ``n`` running over the reader's own window, so the basis sums are kept per
reader. The basis phase ``phi[n]`` is that of the sample index from the
fragment start for both readers, so reader 1's angles carry its skew in their
intercept and not in the common slope.

It then takes the window mean out of the bin, because a DC offset leaks into a
32-sample DFT at up to a tenth of the preamble's magnitude:

* ``I' = I - ((Sx * Cs) >>> 5)`` and ``Q' = Q + ((Sx * Ss) >>> 5)``, 21-bit
  signed.

The preamble is real, so its image at the negative frequency also falls into the
bin, by ``|sin(16 pi ratio)| / (32 |sin(pi ratio / 2)|)`` of its magnitude. That
is zero where ``16 * ratio`` is a whole number, among the tested ratios at 0.5
and 0.9375, and reaches 0.042 near the odd multiples of 1/32 (0.53125, 0.59375
and so on). Windows lie 16 bits, four preamble periods, apart, so every window
carries nearly the same angle error, up to 2.7% of a bit, and the fit keeps it.
On clean preambles at ratios 0.53125, 0.59375 and 0.96875 the position load lies
1.4% to 3.4% of a baud from a bit centre (``make test-model_acq_image``, a known
issue). Removing the image through double-angle basis sums, ``G * conj(Z)`` over
``127 * 32``, brought these cases within 0.1% of a baud, but it moved the
ratio-0.99 cases of the unit tests the wrong way (``make
test-itr_eq_acq_zero_small`` from 3.1% to 4.6% rms), so it was taken out.

Window ``k`` is flagged for reader ``r`` when any of its samples carries an
erasure flag, that is when reader ``r``'s extended flag ``ext[m]`` on the raw
tap is 1 for some ``m`` from ``W_r,k + Gb`` to ``W_r,k + 31 + Gb``. A flagged
window is not used. A window's sums of both readers are read out together, in
the cycle after the later reader's copy ends, and the estimate starts once every
window's vector and every flag window of both readers is in.

Vector magnitude and angle
--------------------------

Each window's ``(I', Q')`` goes through a vectoring CORDIC with 23-bit signed
``(X, Y)`` and a 16-bit angle ``A`` in turns. It starts with ``X = I'``,
``Y = Q'`` and ``A = 0`` when ``I' >= 0``, and with ``X = -I'``,
``Y = -Q'`` and ``A = 2^15`` otherwise. Then
for ``i`` from 0 to 13, with ``X`` and ``Y`` read before the step,

* when ``Y >= 0``: ``X += Y >>> i``, ``Y -= X >>> i``, ``A += T[i]``,
* when ``Y < 0``: ``X -= Y >>> i``, ``Y += X >>> i``, ``A -= T[i]``,

with ``A`` taken modulo 2^16 and ``T = 8192, 4836, 2555, 1297, 651, 326, 163,
81, 41, 20, 10, 5, 3, 1``. The magnitude of window ``k`` of reader ``r`` is
``M_r,k = X`` and its angle ``theta_r,k = A``.

Lead reader
-----------

One reader leads the estimate: its windows form the window set, and its fitted
line gives the phase. For reader ``r``, ``G_r`` is the number of its guaranteed
windows (4, 5 and 6) that are not flagged for it, and ``P_r`` is the size of the
set that the reader would form as the lead with one guaranteed window or none:

* ``Mref_r`` is ``M_r,g`` when exactly one guaranteed window ``g`` is
  unflagged for reader ``r`` and has ``M_r,g >= 64``, and the largest
  ``M_r,k`` over the windows unflagged for reader ``r`` otherwise,
* ``P_r`` counts the windows ``k`` unflagged for reader ``r`` with
  ``M_r,k >= 64`` and ``M_r,k >= Mref_r - (Mref_r >> 4)``.

Reader 1 leads when

* ``G_1 > G_0``, or
* ``G_1 = G_0 <= 1`` and ``P_1 > P_0``,

and reader 0 leads otherwise, ties included. The small build has reader 0 alone.
The first condition gives the lead to the reader whose set has the wider
guaranteed base, so a reader with one clean guaranteed window never leads over
one with two or three, which would leave a one-window set and no frequency load.
The second covers asperities over both readers' guaranteed windows, where the
set is formed by magnitude alone (section on the window set), and gives the lead
to the reader whose set would hold more windows, so a reader that can give a
pair load is not passed over for one that cannot. ``Mref_r`` and ``P_r`` are the
window-set rule of the next sections with one member of ``B`` or none, and
``P_r`` is used only in that case. The rule takes three cycles after the last
window's vector and the last flag window are in.

Below, the subscript ``lead`` names the lead reader and ``other`` the other
reader. In the small build reader 0 leads and there is no other reader. Every
per-reader load goes to the reader whose windows produced it. ``lead`` is 1 when
reader 1 leads. It is one of the fragment's loads, and it is 0 in the nominal
loads. When reader 1 leads, the position load
``acq_pos`` is a position on reader 1's samples, so the NCO adds that reader's
skew offset to it (section on the NCO).

With an asperity over the whole of reader 0's preamble and reader 1 clean,
reader 1 leads and every load is made (``make test-itr_ta_reader0`` and
``make test-itr_eq_ta_reader0``, ratio 0.9375, which fail when reader 1 does not
lead or a load is missing). The rms timing error over 512 bits from the 160th
bit after the preamble start is 4.52% of a bit at +0.5% and 2.53% at -0.5%, and
4.23% and 1.71% with the equalizer in the loop, so the +0.5% case misses the 4%
target.

Gain and DC loads
-----------------

Each reader's gain and DC come from its own guaranteed windows, whichever
reader leads. For reader ``r`` a window is clean when reader ``r``'s copy of it
is not flagged. ``Mr`` is ``(M_r,4 + M_r,6) >> 1`` when windows 4 and 6 are
both clean, the clean one's magnitude when one of them is, and ``M_r,5`` when
only window 5 is clean. Then

* ``e`` is the position of ``Mr``'s leading one and ``j`` the six bits below it
  (``j = (Mr >> (e - 6)) & 63``),
* ``R[j] = round(2^15 / (1 + (j + 0.5) / 64))``,
* ``acq_gain = min(65535, (pref * R[j] * 13385) >> (e + 7))``, LSB 2^-12.

The gain load is valid when one of windows 4, 5 and 6 is clean, ``pref`` is not
zero and ``Mr >= 64``. With ``Sx4``, ``Sx5`` and ``Sx6`` the reader's window
sums, ``acq_dc`` is ``Sx4 + Sx6`` when windows 4 and 6 are both clean and twice
the sum of the window that gave ``Mr`` otherwise, with LSB 2^-6. It is valid
when one of windows 4, 5 and 6 is clean.

A reader with all three flagged takes its gain and DC from the lead reader's
reference window ``kr`` (section on the window set) when ``B`` is empty,
``S_lead`` holds two or more windows before the outlier rule, and the reader's
own copy of ``kr`` is clean. ``Mr`` is then ``M_r,kr`` and ``acq_dc`` is ``2 *
Sx_r,kr``, and the gain and both valid bits follow as above. Two windows of
nearly the same magnitude are taken as preamble here as they are for the
frequency load, while a lone window can hold data or run past the preamble's
end. Otherwise a reader with all three flagged gets no gain or DC load, and its
previous values stand until its own loops pull them in. Those values belong to
another fragment. With an asperity over the first 64 preamble bits, a gate lead
of 56 bits and -0.5%, they left the small build at 5.58% rms, against 3.34%
with the reference window (``make test-itr_eq_ta_leads_small``).

A window holds ``8 * ratio`` preamble periods, a whole number only at ratios
that are multiples of 1/8, so ``Sx`` also carries part of the preamble, and the
DC load can be off by a few percent of the preamble amplitude (up to 7% at ratio
0.55). The baseline loop removes the residue from the loop's first baud on. The
gain maps a preamble of amplitude ``Mr / 3346`` ADC LSB to ``pref`` at
``fe_smp``.

Window set
----------

The lead reader's set ``S_lead`` holds the windows that measure preamble. ``B``
is the set of guaranteed windows (4, 5 and 6) that are unflagged for the lead
reader and have ``M_lead,k >= 64``, and ``lo`` and ``hi`` are its lowest and
highest members. The reference magnitude ``Mref`` is the smallest ``M_lead,k``
over ``B``, or the largest ``M_lead,k`` over all unflagged windows when ``B`` is
empty. In that case the window that gives ``Mref``, the lowest one on a tie, is
the reference window ``kr``. Every member of ``B`` is in ``S_lead``. Another
window ``k`` that is unflagged for the lead reader joins ``S_lead`` as follows.

* ``B`` has two or more members: ``M_lead,k >= Mref - (Mref >> 2)`` and the
  16-bit signed value of ``theta_lead,k - theta_lead,lo - (k - lo) * d`` lies
  from -4096 to 4096, with the advance per grid step ``d = wrap16(theta_lead,hi
  - theta_lead,lo) >>> (hi - lo - 1)``.
* ``B`` has one member or none: ``M_lead,k >= Mref - (Mref >> 4)``, because the
  angle cannot be checked and a window lying partly outside the preamble can
  pass the lower threshold.

Windows with ``M_lead,k < 64`` never join. ``wrap16`` is the 16-bit signed value
of its argument taken modulo 2^16. The other reader's set ``S_other`` (large
build) is ``S_lead`` less the windows flagged for the other reader.

Phase-slope fit
---------------

Each reader with two or more windows in its set contributes to a least-squares
fit of window angle against window position, with a common slope and its own
intercept. For reader ``r`` the anchor ``a_r`` is the lowest window of ``S_r``,
and for each window ``k`` of ``S_r``

* ``x_k = W_k - W_a`` (samples, 10-bit signed),
* ``psi_r,k = wrap16(theta_r,k - theta_r,a)``,
* ``w_r,k = min(255, M_r,k >> sh)``, with ``sh = max(0, e_ref - 7)`` and
  ``e_ref`` the position of ``Mref``'s leading one.

The reader's moments are

* ``S0 = sum of w``, ``S1 = sum of w * x``, ``S2 = sum of w * x^2``,
* ``T0 = sum of w * psi``, ``T1 = sum of w * x * psi``,
* ``N_r = S0 * T1 - S1 * T0`` and ``D_r = S0 * S2 - S1^2``,

and the fit takes ``N = N_lead + N_other`` and ``D = D_lead + D_other`` over the
contributing readers. The fit has a slope when ``D > 0``. The slope is formed
without a divider through the reciprocal table of the gain load: for ``v > 0``,
``rcp(v)`` is ``R[j]`` with ``e`` the position of ``v``'s leading one and ``j =
((v << 6) >> e) & 63``, so that ``1 / v`` is ``R[j] * 2^-(e + 15)`` within 0.8%.
Then

* ``bq = sat_32((N * rcp(D)) >>> e_D)``, the slope in turns per sample with LSB
  2^-31.

Outlier rule
------------

A window that lies partly outside the preamble, or next to an asperity, sits at
an end of the set, because a window inside the set cannot be partial and flagged
windows have left it. When the lead reader's set holds three or more windows,
the fit is therefore also made without its lowest window and without its highest
window. Each of the three fits removes the window's terms from the moments of
every reader whose set holds it, and a reader keeps contributing only while two
of its windows remain. For the end window ``e`` and the lead reader's moments
without it, the window's departure from the line fitted without it is

``dep_e = S0 * psi_lead,e - T0 - ((bq_e * (S0 * x_e - S1)) >>> 15)``

which is ``S0`` times the departure in 2^-16 turn, with ``bq_e`` the slope of
that fit. The end window is an outlier when ``|dep_e| > S0 << 10``, that is when
it departs from the line of the other windows by more than 1/64 turn. Ranking
the ends by their departure from the other windows' line, and not by their
residual from a line they helped to fit, keeps a clean window from being
dropped in place of a bad end window that pulls the line towards itself. When
both ends are outliers, the one with the larger departure is dropped (compared
as ``|dep_lo| * S0_hi`` against ``|dep_hi| * S0_lo``, the lowest window on a
tie). The fit without the dropped window then stands, as ``bq2``, and the
dropped window leaves the set. When neither end is an outlier, ``bq2 = bq``. At
most one window is dropped, and the anchor keeps its angle as the reference of
``psi`` when it is the window dropped.

Frequency load
--------------

The slope gives the frequency term in samples per baud, with LSB 2^-32:

* ``Q = (step * step) >> 22``, the square of the step (LSB 2^-22),
* ``f = -((bq2 * Q) >>> 19)``,
* ``integ_est = clamp(f, -(step << 3), step << 3)``.

The clamp holds the load within 1/128 of the step, which is the legal offset of
0.5% with a margin of 0.28%, so an estimate that a flagged or noisy window has
spoiled can never move the loop's start outside its pull-in range. The estimate
is valid when the fit has a slope, and ``integ_est = 0`` otherwise. The
first-order form of ``1 / (ratio + 4 * slope)`` leaves an error below 0.5% of
the offset.

A frequency load therefore needs two windows in the set. With the read gate
leading the preamble by 56 or 64 bits and an asperity over the first 64 preamble
bits, every guaranteed window is flagged, and windows 8 and 9, or 9 and 10,
which lie in the last 56 clean preamble bits, give a load from a single pair
16 bits apart.

On the nominal perpendicular medium the same case gets no such pair. The test
plan's 6 Vpk asperity holds the ADC at full scale over its whole span and stops
at its end, and with the guard of 16 and 8 samples (TA_GUARD) the first window
clear of it starts about 20 samples after that end. About 48 samples of the 64
clean preamble bits remain, which hold one whole window of the 16-bit grid. The
next window runs a few samples into the data, whose swing on this medium is 3.8
times the preamble's, so it fails the magnitude rule of a set with one member of
``B`` or none, and no frequency is loaded. Where it passes, the pair misses the
offset by up to the clamp. A looser rule for such sets (``Mref - (Mref >> 2)``
with an angle test against the window of ``Mref``) was tried in the bit-true
model on the unit testbench's source and left the loop unlocked as well. The
frequency bound of the section on the error budget scales with the preamble
length to the power -1.5, so 45 clean bits allow no better than about 0.0025 of
the bit rate for one reader, half the legal offset, which the loop at the
testbench's gains does not pull in (``make test-itr_perp_ta_leads``, ``make
test-itr_perp_ta_leads_small``, a known issue).

Third harmonic near ratio one
-----------------------------

The preamble's third harmonic, at three quarters of the baud rate, folds to
``1 - ratio * (1 + offset)`` of the sample rate above the fundamental, which is
0.005 to 0.015 at ratio 0.99 and an offset of 0.5% either way. Separating the
fold from the fundamental by a window null needs a window of at least
``1 / 0.005 = 200`` samples, longer than the preamble, and resampling to bauds
before the DFT does not help because the fold is already present in the raw
samples. Each window's angle therefore carries a ripple of the harmonic's
relative amplitude (about 0.043 rad at the nominal user density of 2.0) with a
period of 67 to 200 samples. The ripple stays below the outlier threshold of
1/64 turn (0.098 rad), so the outlier rule never acts on it. The fit over the
whole run spans up to 128 bits of window starts, which reduces the bias against
a pair of windows but does not remove it. A single pair 16 bits apart, the case
of an asperity over the first half of the preamble, can carry a bias of up to
0.15% of the step at ratio 0.99. The loop pulls in the rest, and the
acquisition tests measure the result at ratio 0.99 and both offsets.

The fold also biases the position load. Its period of 67 to 200 samples is
longer than a window and, at an offset near 0.5%, longer than the whole span of
windows, so neighbouring windows carry nearly the same angle error and the fit
keeps it. An angle error of 0.043 rad is 0.0068 turn of the preamble's 4-bit
period, so the grid at the phase window can lie up to 2.7% of a bit off at
ratio 0.99. The loop removes this error in tracking, and the acquisition tests
at ratio 0.99 include it.

The fold is not what keeps the small build at ratio 0.99 from the acquisition
target on the nominal perpendicular medium, where the harmonic lies about 34 dB
under the fundamental. Cold starts there miss the target by as much with the
preamble played as its fundamental alone (``make slip`` with the
fundamental-only preamble of the channel model), and the frequency load's
residual, which the loop pulls in slowly, is the largest term of their error.

Zero-phase load
---------------

The phase window ``p`` is the highest guaranteed window (4, 5 or 6) of
``S_lead`` after the outlier rule, or the highest window of ``S_lead`` when it
holds no guaranteed window, and there is none when ``S_lead`` is empty. A
guaranteed window lies inside the preamble for every gate lead, while a window
at the top of the set can run a few bits past the preamble's end and still pass
the magnitude, angle and outlier tests, which would place the grid by a window
that the following bits have moved. A guaranteed window also lies nearer the
loop's first baud (136) and the set's centre than the top window does, so the
slope's error moves the grid less there. The angle is taken from the lead
reader's fitted line rather than from the window alone, because the angle of a
single 32-sample window is noisy at the nominal SNR:

* ``g = T0 + ((bq2 * (S0 * x_p - S1)) >>> 15)`` with the lead reader's moments
  after the outlier rule,
* ``R0 = rcp(S0)``, with ``e_S`` the position of ``S0``'s leading one,
* ``m = (S0 * R0) >> e_S`` and ``R1 = (R0 * (2^16 - m)) >> 15``,
* ``theta = (theta_lead,a + ((g * R1) >>> (e_S + 15))) mod 2^16``.

``R1`` is ``R0`` after one Newton step, and it gives ``1 / S0`` as
``R1 * 2^-(e_S + 15)`` within 0.008% for every ``S0`` below 2^12, against 0.78%
for ``R0``. The table's error would otherwise scale the angle that the fitted
line adds to the anchor's, which at ratio 0.99 and an offset of 0.5% moves the
start phase by up to 0.6% of a bit. The slope keeps ``rcp(D)``, because an error
of 0.78% in the frequency load is 0.004% of the step, which the loop removes.

For the phase window with first sample ``W = W_lead,p`` and the angle ``theta``,
with ``Sc = W + 16``:

* ``psi = (theta + (phi[Sc] >> 8)) mod 2^16``, the preamble phase at the centre,
* ``u = (2^15 - 4 * psi) mod 2^16``, the baud fraction (LSB 2^-16) at which the
  preamble's bit centres fall after the centre,
* ``K = (Sc * ratio + u * 2^8) >> 24``,
* ``p = Sc * 2^22 + (((u - K * 2^16) * S_load) >>> 16)``, and ``p0 = p +
  S_load`` when ``p < 0``, else ``p0 = p``,
* ``acq_pos = (p0 + 3 * 2^22) mod 2^27``,

with ``S_load = max(step + (integ_est >>> 10), 2^22 + 2^14)``. With no phase
window ``acq_pos = 3 * 2^22``. The bit centres of a 2T preamble sit half a baud,
an eighth of its period, on either side of its zero crossings, which gives the
factor 4 and the offset of half a baud. The estimator also gives the phase
window's centre ``Sc`` (0 with no phase window) for the warm start.

Warm start
----------

Within a command the offset of the track changes slowly, and the loop's
integrator at the end of a fragment holds a frequency averaged over thousands
of bauds. The NCO keeps it as a warm value, and blends it into the next
fragment's frequency once the position load has been used:

* at the edge that ends a cycle with ``fe_eof``, ``warm <= integ`` and
  ``warm_ok <=`` 1 when the fragment's own ``ld_sof`` has come, in that cycle
  or before, and ``sm_align`` is high in that cycle or was high in a cycle after
  the ``ld_sof``, else 0,
* the fragment's count ``c`` is 0 in the cycle with ``fe_sof`` and rises by one
  per cycle after it,
* a warm start applies to a fragment whose ``fe_sof`` comes without
  ``fe_sof_cmd`` while ``warm_ok`` is set, at the edge that ends the cycle with
  ``c = Sc >> log2(LANES)``: ``integ <= warm + ((integ_est - warm) >>> 2)`` when
  the estimate is valid, and ``integ <= warm`` otherwise.

The position load places the bit grid at the phase window with the step
``S_load``, so the NCO keeps that step until the phase window's centre has
reached ``fe_smp``, and the better frequency takes over from there without a
phase jump. The first fragment of a command starts cold, from ``integ_est``, and
so does a fragment after one that found no sync mark. The acquisition target is
measured on cold starts. ``integ_est``, its valid bit and ``Sc`` are latched at
``fe_sof_next`` with the other loads. ``warm`` and ``warm_ok`` reset
to 0.

A fragment cut short can end on ``fe_smp`` before its first decisions reach the
loops. Its own ``ld_sof`` has come by its ``fe_eof`` exactly when the count of
``new`` (section on the NCO) is zero after that edge, and otherwise it gives
``warm_ok <= 0``, so a later fragment never starts warm from a sync mark of an
earlier one.

Tracking gains
--------------

The loop gains are LOOP_GAIN fields. The error ``e_mm`` sums the terms of every
baud taken in a decision cycle, and the NCO moves in samples, so the loop's gain
per cycle grows with ``LANES * ratio^2``. It is 7.8 times higher in the large
build at ratio 0.99 than in the small build at ratio 0.5, while the loop latency
of 10 to 13 cycles spans 26 to 79 bauds. The large build at the top ratio
therefore sets the stability limit, and the small build at ratio 0.5 sets the
pull-in time.

The gains were chosen in the bit-true model on the nominal perpendicular medium
at 24 dB with 2% jitter, over every legal ratio and offset of both builds, in
reads of 32 sectors (one cold start and 31 warm starts each) and in single-sector
reads (cold starts). Each set was run with ``make slip SLIP_LOOP_GAIN=<value>
SLIP_SWEEP= SLIP_ARGS=--load``, with the sector counts given below the table.
The sets compared are listed in the following table (``kp`` and ``ki`` for
acquisition, then tracking, and ``acq_len``). The rms figures are in bits, over
the 512 bits after the preamble for cold and warm starts and over the rest of
the sector for tracking, and give the lowest and highest of the 18 cases.

============ ================= ============= ============ ============= ===========
LOOP_GAIN    Gains             Cold rms      Warm rms     Tracking rms  Slips
============ ================= ============= ============ ============= ===========
0x00061544   4, 10, 5, 12, 0   0.064-0.140   0.031-0.062  0.020-0.024   30 of 2,304
0x00050D23   3, 9, 3, 10, 0    (not run)     0.041-0.071  0.036-0.068   384 of 1,152
0x80069544   4, 10, 5, 13, 8   0.051-0.110   0.032-0.060  0.018-0.022   6 of 1,440
0xF0069544   4, 10, 5, 13, 15  0.051-0.094   0.034-0.056  0.018-0.023   3 of 1,440
0xF0069944   4, 10, 6, 13, 15  0.051-0.094   0.034-0.056  0.016-0.020   3 of 1,440
============ ================= ============= ============ ============= ===========

The first set was run with 64 sectors a case in each kind of read, the second
with 64 sectors a case in reads of 32 only, and the others with 32 sectors a
case in reads of 32 and 48 in single-sector reads. With the second set every
sector of the large build at ratios 0.9375 and 0.99 slipped, because a
proportional shift of 3 is unstable there. The warm and tracking ranges of that
set leave those cases out.

No single pair gives both the pull-in after the load and a low jitter. The
recommended value is therefore a gain schedule, LOOP_GAIN 0xF0069944:
acquisition gains of 4 and 10 for ``32 * 15 = 480`` bauds after baud 136, then
tracking gains of 6 and 13. The acquisition pair is the highest that is stable
at the top ratio of the large build, and the tracking pair has a third to a half
of its jitter. The schedule applies to warm starts as well, and it costs them up
to 0.013 bit rms in the large build at ratio 0.99. The gain
loop's shifts (bits 27:20) stay 0, as in the earlier recommended value. The
unit tests keep their own gains (5 and 11 in both states) where a case says so.

With the detector gain measured at 24 dB (section on the error budget), the
linear loop model is stable in every build and ratio for a proportional shift
``kp`` of 4 with ``ki`` of at least 10, ``kp`` of 5 with ``ki`` of at least 10,
``kp`` of 6 with ``ki`` of at least 11 and ``kp`` of 7 with ``ki`` of at least
12. A ``kp`` of 3 or less is unstable in the large build at ratios 0.9375 and
0.99. These pairs stay stable when the detector gain falls to a tenth, as it
does at low SNR, so the loop loses lock below the nominal SNR by slips on noise
and not by instability. At the lowest SNR of the sweep, 14 dB, none of the three sets
run holds lock. At ratio 0.9375 and +0.5% in reads of 32 (64 sectors a build), the slips
in the large and small builds are listed in the following table. They were run as ``model_slip
build=<build> ratio=0.9375 offset=0.005 snr=<snr> sectors=64 decode=0
loop_gain=<value>``, with the program that ``make slip`` builds.

============ =========== =========== =========== ===========
LOOP_GAIN    14 dB       16 dB       18 dB       20 dB
============ =========== =========== =========== ===========
0x00061544   63, 63      23, 31      1, 6        0, 0
0x00069944   58, 61      33, 34      10, 11      0, 0
0xF0069944   59, 60      21, 25      8, 6        0, 0
============ =========== =========== =========== ===========

The third set has the recommended tracking pair without the schedule, which
shows that the acquisition gains also lower the slips at 16 and 18 dB.

Error budget
------------

The acquisition target is measured on cold starts as the rms timing error over
the 512 bits after the preamble. That error is the sum of the residual of the
estimator's phase and frequency loads, as the loop pulls them in, and the loop's
own jitter. The figures below are from ``make itr-budget SLIP_LOOP_GAIN=0xF0069944
SLIP_COLD=64`` (64 cold starts a case) on the nominal medium at 24 dB.

The Cramer-Rao bounds of a 128-bit 2T preamble are those of a sinusoid in white
noise. The preamble's fundamental has an amplitude of ``(4/pi) exp(-pi D / 4)``
of the isolated transition (0.265 at the density ``D`` of 2.0), and the noise
per bit is 24 dB under the transition. Quantization adds a twelfth of an ADC LSB
squared, and the 2% transition jitter adds ``0.02 / sqrt(64)`` bit to the phase.
The phase bound is given at the preamble's centre and extrapolated to its end,
where the data begins, and the frequency bound as a fraction of the bit rate.
The two readers of the large build have independent noise and common jitter.
The bounds are listed in the following table.

======== ============ ============ ============
Readers  Centre (bit) End (bit)    Frequency
======== ============ ============ ============
1        0.0192       0.0381       0.000515
2        0.0137       0.0270       0.000364
======== ============ ============ ============

The channel model plays the fundamental 2.4% higher than this amplitude (0.271),
because it truncates the arctangent tails 64 bits from each sample, which adds
a small square wave at the preamble's period.

The load error is measured through the model on every cold start, from a line
fitted to the bauds that the loop has not yet moved (baud index below 128). The
loop model is a per-cycle linear model of the NCO (``prop``, ``iupd`` and the
measured latency of the section on latency) with the detector gain and noise
measured per ratio as the slope and spread of the Mueller-Muller term against
the true timing error of the same baud. The loop starts at bit 104 of the
preamble (baud 136 after a gate lead of 32 bits), uses the acquisition gains up
to bit 170, about where the sync mark is found, or for ``32 * acq_len`` bauds,
and the tracking gains after. The tracking jitter and the loop's noise bandwidth ``BnT`` per baud,
with the tracking gains 6 and 13, are listed in the following table. The
measured tracking rms is from the 0xF0069944 row of the table of gains.

====== ======= ============== ============ ========== ======= ==============
Build  Ratio   Detector gain  Term sigma   Jitter     BnT     Measured
====== ======= ============== ============ ========== ======= ==============
small  0.5     2898           1153         0.0168     0.00090 0.017-0.020
small  0.9375  2786           840          0.0153     0.00129 0.016
small  0.99    2772           820          0.0155     0.00137 0.016-0.017
large  0.5     2765           1138         0.0178     0.00093 0.019
large  0.9375  2767           844          0.0166     0.00148 0.017-0.018
large  0.99    2755           829          0.0168     0.00157 0.018-0.020
====== ======= ============== ============ ========== ======= ==============

The detector's noise is 3 dB higher at ratio 0.5 because the channel model's
noise is white up to half the sample rate and the interpolator passes what lies
above half the baud rate.

The cold-start error is decomposed into the loop model's phase, frequency and
noise terms in the following table, for the worst offset of each build and
ratio. The load errors are given as multiples of the bound.

====== ======= ======= =========== ============= ======= ======= ======= ======= ========
Build  Ratio   Offset  Phase load  Frequency     Phase   Freq.   Noise   Model   Measured
====== ======= ======= =========== ============= ======= ======= ======= ======= ========
small  0.5     0.0%    1.54        1.54          0.024   0.075   0.027   0.082   0.091
small  0.9375  0.0%    1.88        1.98          0.027   0.059   0.030   0.067   0.068
small  0.99    +0.5%   1.38        1.36          0.021   0.040   0.032   0.052   0.056
large  0.5     -0.5%   1.99        1.88          0.026   0.073   0.029   0.081   0.082
large  0.9375  +0.5%   1.88        1.78          0.030   0.048   0.038   0.063   0.062
large  0.99    0.0%    1.91        2.37          0.033   0.065   0.040   0.077   0.078
====== ======= ======= =========== ============= ======= ======= ======= ======= ========

Over all 18 cases the estimator's phase load lies at 1.2 to 2.0 times its bound
and its frequency load at 1.3 to 2.4 times, above twice the bound only for the
frequency of the large build at ratio 0.99 without an offset. The frequency
load's residual is the largest term in every case. The loop model follows the
measured rms within 10% in every case.

The same model, with the acquisition gains chosen per case and the loads and
latency changed by hand, gives 5.6% to 7.6%
at the worst offset with the present estimator and latency, 4.3% to 4.8% with
loads at the bound, 4.7% to 5.6% with half the latency, and 3.7% to 4.4% with
both. The 4% target is therefore out of reach of the gains alone. It needs loads
near the bound and a shorter loop, and at ratio 0.5 in the small build it is
marginal even then.

Removing the preamble's harmonics from the source (``channel preamble=
fundamental``, which plays every preamble as its fundamental) leaves the small
build at ratio 0.99 where it was. With the recommended gains of the time
(0x00061544) and 256 single-sector reads a case, the cold rms is 0.087, 0.086
and 0.087 at +0.5%, 0 and -0.5% with the pattern, and 0.096, 0.078 and 0.086
without its harmonics, and the frequency load's rms is 0.071%, 0.079% and 0.081%
against 0.080%, 0.070% and 0.080%. The run is ``make slip SLIP_SWEEP=
SLIP_ARGS="--only small:0.99:0.005 small:0.99:0.0 small:0.99:-0.005 --load
--preamble fundamental"`` with ``SLIP_COLD=256``, and the same without the last
option. The miss at ratio 0.99 is the frequency load's residual seen at every
ratio, and not the folded third harmonic.


Timing of the loads
-------------------

The finish cycle of a fragment is the raw tap cycle that carries its sample

``F = max(W_0,10, W_1,10) + 31 + Gb``

counted from the fragment's ``sof``, which is the cycle ``F >> log2(LANES)``
after the ``sof`` cycle. The last sample of window 10 and of its flag window of
both readers are in by then. The small build has ``W_1,10 = W_0,10``.

The estimate of a fragment is made only when the raw tap's gate
(``fe_raw_gate``) is high in the fragment's finish cycle. Otherwise the
fragment's loads are the nominal loads of its own step. A raw tap ``sof`` that
comes before a fragment's finish cycle, or in it, abandons that fragment's
windows, so its loads are nominal, and it starts the new fragment's windows.
The nominal loads are listed in the following table.

=================================== =================================
Load                                Nominal value
=================================== =================================
``acq_pos``                         ``3 * 2^22``
``integ_est``                       0, not valid
``S_load``                          ``step``
``mul_k``                           ``k * step``
``Sc``                              0
``lead``                            reader 0
``acq_gain``, ``acq_dc``            not valid, for both readers
=================================== =================================

An estimated fragment's values reach its estimate through two copies. In the
finish cycle its window starts, step and ratio are taken into a staging copy,
and three cycles later its final window flags, which then hold the last sample
of every flag window. The last window vector comes 12 cycles after the end of
window 10 and the finish cycle at most 8 cycles after it, so the flags are in
at least one cycle before the last vector (exactly one in the small build at
ratio 0.99 with ``Gb`` of 31). In the cycle after the last vector, the staging
copy moves into the estimate's copy together with the magnitudes, angles and
window sums of both readers, and the estimate reads that copy alone. The next
fragment's finish cycle never comes while a fragment waits for its last
vector, so its staging copy is taken in the cycle of the move or later. The
lead reader is registered three cycles after the move, and the estimate then
takes 25 cycles (stages A1 to A25: the window set, the moments, the three fits
of five stages each side by side, the outlier test, the frequency and the
position). The flags are last read in stage A4 and the other values in stage
A21, so an estimate reads its copy for at most 28 cycles. The last windows of
two estimated fragments end at least 29 cycles apart (a gate low for 4 cycles
and the 24 cycles from a ``sof`` to the end of window 10 at ratio 0.99), and so
do their moves, so a copy is never replaced while an estimate still reads it.
Checkers assert that the flags come before the last vector, that a finish
never meets a fragment waiting for its vectors, and that no estimate is in its
stages at a move.

Load queue
==========

Every fragment's loads are kept in arrival order from its raw tap ``sof`` until
the fragment has used them. The queue holds for each fragment its step and
whether an estimate was made, and four result slots hold the estimated loads.
A fragment that has an estimate still in computation shows its nominal loads
until the estimate is complete.

The loads are used at three points, each of which takes the oldest fragment
that has not yet passed it. The use points are listed in the following table,
in cycles after the fragment's raw tap ``sof``.

====================== ===================== ============================================
Use                    Cycle                 Loads
====================== ===================== ============================================
DC of the front end    ``DLY``               ``acq_dc`` and its valid bit, both readers
Gain of the front end  ``DLY + 4``           ``acq_gain`` and its valid bit, both readers
NCO                    ``DLY + 6``           ``acq_pos``, ``integ_est``, ``S_load``,
                       (``fe_sof_next``)     ``mul_k``, ``Sc``, ``lead``
====================== ===================== ============================================

The front end therefore applies the gain and DC of the fragment whose first
sample it is, and a clear valid bit leaves its previous value standing. The NCO
takes the fragment's position, integrator and step loads at that fragment's
``fe_sof_next``. The queue holds 32 fragments. Raw tap ``sof`` cycles are at
least 5 cycles apart and a fragment stays ``DLY + 6`` cycles, so at most 21
(large build) and 31 (small build) fragments are in the queue. A run of
one-cycle fragments five cycles apart filled it to 21 and 30 (``make
test-itr_cut_run_large`` and ``make test-itr_cut_run_small``). An estimate holds
its result slot from its finish cycle until its ``fe_sof_next``, which is at most
78 cycles (large) and 102 cycles (small), so with finish cycles 29 or more cycles
apart at most three slots are held. Checkers assert that the queue and the slots
never overflow, that every estimate is complete in the cycle in which its DC is
used, that each use point takes the result of an estimate finished after the
fragment's own raw tap ``sof`` or else nominal loads, and that the step the NCO
takes for a fragment is the step captured at its raw tap ``sof``.

A reset empties the queue and the result slots and drops an estimate in
computation. The queue's pointers, its estimate bits, the slots' completion
bits, the count of fragments taken and the valid bits of the estimator's
stages reset, and the first fragment after the reset takes its own loads. The
entries and the estimator's copies hold data only and are not reset, because
each is written before it is read. ``make test-itr_reset_queue_large`` resets
the unit with up to nine fragments in the queue and an estimate in stage A13.

Between fragments the NCO's ``Sr``, ``L`` and ``S_load``, and through ``S`` the
skew offsets, are those of the next fragment to be taken: the oldest fragment
whose raw tap ``sof`` has come and whose ``fe_sof_next`` has not. With no such
fragment they hold. ``itr_acq_rdy`` is high when there is such a fragment and
its loads are complete.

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
Sr        24          2^-22        Step of the next fragment to be taken
Sf        24          2^-22        Zone step of the fragment on ``fe_smp``
mul_k     28          2^-22        ``k * S`` for ``k`` from 1 to LANES
e_mm      24 signed   ld_yg LSB    Timing error of the previous decision cycle
L         27          2^-22        Position load, ``acq_pos + b_lead``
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
* ``n`` is the number of ``k`` with ``pos_k < LANES * 2^22`` (a prefix, since
  the positions rise),
* ``prop = (e_mm * 2^8) >>> kp`` when ``kp`` is not 0, else 0; and ``iupd =
  (e_mm * 2^16) >>> ki`` when ``ki`` is not 0, else 0, both 0 while ``new`` is
  set,

and at the edge:

* ``P <= clamp(Pu + mu_n - LANES * 2^22 + prop, 0, 2^27 - 1)``,
* ``integ <= integ_est`` with ``fe_sof_next``, the warm value of the section on
  the warm start with ``fe_sof`` when it applies, else
  ``clamp(integ + iupd, -2^27, 2^27 - 1)``,
* ``S <= S_load`` with ``fe_sof_next`` and in every cycle outside a fragment on
  ``fe_smp``, else ``max(Sf + (integ >>> 10), 2^22 + 2^14)``,
* ``mul_k <= k * S_load`` with ``fe_sof_next``, else ``k * S``,
* ``L <= acq_pos + b_lead``, with ``b_lead`` equal to ``b1`` when reader 1 leads
  the estimate and to ``b0`` otherwise, except that nominal loads with
  ``acq_pos + b0 >= LANES * 2^22`` give ``L <= acq_pos``,
* ``Sr <=`` the step of the next fragment to be taken (section on the load
  queue), held while there is none,
* ``Sf <= Sr`` with ``fe_sof_next`` and in every cycle outside a fragment on
  ``fe_smp``, else held (held from the cycle with ``fe_sof`` to the one with
  ``fe_eof``).

``prop`` and ``iupd`` are zero in the cycle with ``fe_sof_next``. ``new`` is
high while a count is not zero. The count rises by one at the edge that ends a
cycle with ``fe_sof_next`` and falls by one at the edge that ends a cycle with
``ld_sof`` (both in one cycle leave it as it is), so it holds the fragments
taken by the NCO whose ``ld_sof`` has not yet come. The last fragment's
decisions, which reach the loops after the NCO has been loaded for the next one,
therefore do not move it, however many short fragments are in flight. The
count relies on every fragment yielding at least one baud, and so a ``bd_sof``
and an ``ld_sof``. Nominal loads place the first baud on reader 0's first
sample. In the large build at ratios below 0.8, a skew of 5 samples or more
puts that baud past the fragment's first block, and it is placed on the later
reader's first sample instead (``L = 3 * 2^22``), so that a fragment of one
block still yields a baud (``make test-itr_cut_skew_large`` with one-cycle gates
at skews of 255 and -256). An estimated fragment lasts past its finish cycle,
24 blocks or more, and its position load lies less than two blocks ahead. A
checker asserts that every ``bd_eof`` has a ``bd_sof`` before it or with it.
The count resets to 0.
Outside a fragment ``S`` follows ``S_load``, so that the skew offsets and the
position load of a fragment's first block use the loaded step. ``kp`` and ``ki``
are the tracking fields when ``trk`` is set and the acquisition fields
otherwise. ``trk`` is cleared by ``ld_sof``. When ``acq_len`` is 0 it is set by
``sm_track``. Otherwise ``sm_track`` is ignored, and ``trk`` is set at the edge
that ends a decision cycle in which the loops are armed and the baud index after
the cycle's last valid lane (the index the next baud would get) is at least
``136 + 32 * acq_len``. The clear takes precedence. The gain loop's shifts
follow the same ``trk`` (``itr_trk``). The integrator's range of plus or minus
2^27 is 1/32 sample per baud, 1.6% to 3.1% of the step over the legal ratios
(0.5 to 0.99), which leaves room for the legal offset and the loop's overshoot,
while the load is held to 1/128 of the step. The floor on ``S`` keeps it above
one sample per baud, so a block never needs more than LANES bauds. At ratio 0.99
and +0.5% the step is 1.0051, above the floor of 1.0039. A zone entry with a
ratio outside the legal range is marked invalid by the control unit. ``P``,
``integ``, ``S``, ``mul_k``, ``e_mm``, ``L``, ``Sr``, ``Sf`` and ``trk`` reset
to ``3 * 2^22``, 0, ``2^22 + 2^14``, ``k * 2^22``, 0, ``3 * 2^22``, ``2^23``,
``2^23`` and 0.

``step`` is the zone step as it stands, which the control unit changes when it
dispatches the next command, as early as the cycle after the gate of the active
command's last fragment falls. The fragment's last samples are then still in the
delay line, and several short fragments can be between the raw tap and
``fe_smp``. ``Sr`` is the step that the next fragment to be taken captured at
its raw tap ``sof``, and ``Sf`` takes it on at that fragment's first block, so
every block of a fragment, its tail included, is resampled at that fragment's
step, and so are the skew offsets, which follow ``S``. Between fragments ``Sf``
follows ``Sr``, so the skew offsets of a fragment's first block and of its
position load already use its step. Only the estimator and the load queue read
``step`` directly, in the cycle of the raw tap's ``sof``.

Interpolator
============

Coefficients
------------

Each reader has a 6-tap, 64-phase polyphase interpolator. The coefficient of tap
``t`` (0 to 5) in phase ``f`` (0 to 63) is the Lanczos kernel ``h(v) = sinc(v)
sinc(v / 3)`` at ``v = t - 2 - f / 64``, scaled by 256 and rounded to a 10-bit
signed integer (LSB 2^-8). The rounding residue of each phase is added to its
largest tap, so that every phase sums to exactly 256. The table is a generated
constant table, and its generator is committed beside it.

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

The baud's erasure flag is the OR over the readers of ``fe_era`` of samples
``i`` and ``i + 1``.

Skew
----

The large build offsets reader 1's instants by ``d = (skew * S) >>> 6`` samples,
with ``S`` the NCO's step register, which follows ``Sf`` (section on the NCO).
The later reader takes the NCO position and the earlier reader is moved back by
``d`` samples, so both readers form a baud in the same cycle and lane. The
offsets are registers: at every edge ``b0 <= d`` and ``b1 <= 0`` when ``d >=
0``, and ``b0 <= 0`` and ``b1 <= -d`` otherwise, with ``d`` from the value of
``S`` before the edge. The interpolator keeps 16 samples of history per reader,
which covers the widest skew (4 bauds at ratio 0.5) with the filter's reach. In
the small build ``b0 = 0``.

Baud stream
-----------

A block's bauds leave on ``bd_*`` two cycles after the block was on ``fe_smp``,
packed from lane 0 with ``bd_cnt = n`` while the block is inside a fragment, and
with ``bd_cnt = 0`` outside. ``bd_sof`` marks the first cycle of a fragment with
``bd_cnt`` above zero. ``bd_eof`` goes with the block that carried ``fe_eof``,
even when that block yields no baud, and then the fragment's last baud was the
last one before it. Lanes at and above ``bd_cnt`` carry zero and no erasure. The
lane mask is applied at the interpolators' output registers, so ``bd_smp`` and
``bd_era`` leave registers (``bd_era`` through the OR of the two readers' flags
in the large build).

Loop errors
===========

Bauds taken
-----------

Timing recovery takes its errors from the decision stream (``ld_*``), whose
valid lanes form a sequence of bauds ``m``. A baud index restarts at 0 at lane 0
of the cycle with ``ld_sof``. The loops are armed from that cycle to the one
with ``ld_eof``, so the last bauds of a fragment are tracked even when the next
fragment's gate has already risen. A baud is taken when the loops are armed,
its index is at least 136, its lane is below ``ld_cnt`` and ``ld_era`` is clear.
The first 136 bauds cover the guaranteed preamble and the decision delay's old
bauds. With a gate lead above 8 bits the loops therefore take up to 56 bauds of
the 2T pattern. Starting instead at the end of the preamble that the window set
had found (``16 * max(p, 6) + 40``) was tried in the bit-true model and gave no
gain: 0.0343 against 0.0354 rms on cold starts at 24 dB over 512 sectors, and
one slip less in 512 at 20 dB, while the single-sector check of ``model_timing``
went from 0.0339 to 0.0411, so the fixed start stands. The
acquisition loads already hold for the preamble, and the Mueller-Muller error on
the 2T pattern is offset by the equalizer's phase at the preamble frequency, so
the loops start where the data can begin. The offset is that of the equalizer
and loop detector themselves: with both units in the loop (taps seeded by a
least-squares design and frozen), taking bauds from index 16 moves the sampling
phase by about 0.1 bit over the preamble at ratio 0.9375.

Mueller-Muller error
--------------------

With ``a_m = +1`` when ``ld_dec`` is 1 and -1 otherwise, and ``yg_m,j`` the
``ld_yg`` product of baud ``m`` with tap ``j``, the detector's term of baud
``m`` is

``z_m = sum over j of ( a_(m-1-j) * yg_m,j  -  a_(m-j) * yg_(m-1),j )``

which is ``y_m x_(m-1) - y_(m-1) x_m`` with ``x`` the target-filtered decisions.
A term is used when baud ``m`` is taken and baud ``m - 1`` carries no erasure
flag. The history of the previous cycles' last bauds carries over between
cycles. It holds the last three decisions, the last baud's products and its
erasure flag, and resets to decisions of -1, zero products and a set flag. The
error is ``e_mm <= sum of the cycle's used terms`` (24-bit signed, which cannot
overflow) at the edge that follows the decision cycle.

Gain and baseline errors
------------------------

With ``y_m = ld_smp`` and ``x_m = ld_ideal``,

* ``itr_gerr <= sat_12(sum over taken bauds of (y_m - x_m) * sgn(x_m))``,
* ``itr_berr <= sat_12(sum over taken bauds of (y_m - x_m))``,

where ``sgn`` is -1, 0 or +1, and both are 0 while ``new`` is set (section on
the NCO), so that the last fragment's tail does not move the next fragment's
gain and baseline after their loads. The front end applies them at the next
edge.

Latency
=======

The NCO register ``P`` moves at the edge that ends the cycle after a decision
cycle. The loop latency is counted from the cycle in which a sample is on
``fe_smp`` to the cycle in which ``P`` shows the change. The equalizer's FIR has
its cursor at tap 3 and the loop detector looks 5 bauds ahead, and the bauds for
both arrive at the partial-group rate. A sample in the last lanes of a block can
be first used by a baud of the next block, which costs one more cycle. The
delays of the unit's own stages are from the netlist timing of the large build
after synthesis at the slow ASAP7 corner, before layout, where every path of the
unit met the 3.0 ns clock (worst slack 70 ps, 195,955 cells, ``make synth-itr``
and ``make synth-loops``). The MM and NCO figures exclude the 0.4 ns allowed for
their inputs. The small build's equalizer has one reader, and its FIR forms the
12 products and their sum in one cycle (2.1 ns without the 0.4 ns of its inputs,
from ``make synth-eq eq_SYN_PARAMS="READERS=1 LANES=4"`` and ``make synth-loops``
at the slow corner), so the equalizer takes one cycle there and two in the large
build. The measured figures are from the loop-latency tests (``make
test-itr_latency_small``, ``make test-itr_latency_large``), which step the
sampling phase of one of two otherwise identical channels and compare the two
NCOs. They were measured at an offset of +0.2%, and the small build's figures at
ratio 0.5 with the equalizer and loop detector in the loop are from ``make
test-itr_eq_latency_small`` (13 cycles).

A block that holds a single baud occurs only in the small build, at ratio 0.5
with a negative offset, where four samples hold 1.99 bauds on average and such
blocks lie about 100 cycles apart at -0.5%. The 8 bauds that the equalizer and
loop detector wait for then take 5 cycles when the changed baud is the last of
its block and 4 when it is the first. A sample that is first used by a baud of
the next block reaches that block's first baud, so the later first use and the
slower arrival never fall on the same sample, and the path stays within 13
cycles. The large build at ratio 0.5 and -0.5% has blocks of three bauds, which
make the arrival take up to 3 cycles, and its path stays within 13.

The Mueller-Muller term of baud ``m`` is ``y_m x_(m-1) - y_(m-1) x_m``, so a
change of ``y_m`` enters the error with the weights ``x_(m-1)`` and ``x_(m+1)``.
On the 1 - D^2 target ``x_m`` is zero whenever ``a_m = a_(m-2)``, and a sample
whose bauds meet only zero weights moves ``P`` only through the later bauds that
the equalizer spreads it to. The latency is therefore the delay of the path, and
a test measures it where every weight is nonzero (a run of the 2T pattern), or
counts to the first cycle in which the changed sample reaches a used term of
nonzero weight and adds the two cycles from ``ld_*`` to ``P``. ``make
test-itr_eq_latency_diff_neg_small`` and ``make
test-itr_eq_latency_diff_pos_small`` count from a stepped sample in a block with
the fewest bauds (1 at -0.5%, 2 at +0.5%) to the first change of ``P`` on random
data, over 52 runs each. The change reached a valid lane of ``ld_*`` at most 11
cycles after ``fe_smp``, a path of at most 13 cycles, and ``P`` first moved
after 11 to 14 cycles at -0.5% and 12 to 14 at +0.5%. In the runs of 14 cycles
the first changed bauds met only zero weights for one or two cycles. ``make
test-itr_eq_latency_single_small`` reaches 14 cycles through single-baud blocks
as well. The path meets the limit with one cycle to spare, but the zero-weight
cycles are set by the data and are not bounded by it. By the zero-weight rule
above, a run of 12 equal bits
around the changed baud, with the changed baud last in its block and a
single-baud block behind it, keeps ``P`` unmoved for two cycles after the
decision stream, so ``P`` first moves 15 cycles after ``fe_smp``. ``make
test-itr_eq_latency_run_small`` places such a run (bits from 8 bauds before to 3
after the first baud, both polarities) in 15 blocks. Over its 52 runs ``P``
first moved after 12 to 16 cycles, and 15 runs were over the limit. In 26 of
the runs the loop detector decided some bits of the run wrong, which leaves
nonzero weights, and the test needs at least 8 runs whose 12 decisions all came
out equal. ``make test-itr_eq_latency_run_large`` gives 11 to 13 cycles over its
64 runs.

The small build (LANES 4) is shown in the following table.

=============================================== ======= ====== ====== ======
Stage                                           Delay   0.5    0.9375 0.99
=============================================== ======= ====== ====== ======
Interpolator sample select and multiply         2.1 ns  1      1      1
Interpolator sum and rounding                   1.6 ns  1      1      1
First use in the next block                             1      1      1
Equalizer history insert and FIR, one reader    2.1 ns  1      1      1
Arrival of 8 bauds (2, 3.75, 3.96 per cycle)            4      3      3
Loop detector                                   (ld)    3      3      3
MM select and sum                               2.2 ns  1      1      1
Loop filter and NCO                             2.3 ns  1      1      1
Worst case (limit 14)                                   13     12     12
Measured                                                13     10     10
=============================================== ======= ====== ====== ======

The large build (LANES 8) is shown in the following table.

=============================================== ======= ====== ====== ======
Stage                                           Delay   0.5    0.9375 0.99
=============================================== ======= ====== ====== ======
Interpolator sample select and multiply         2.1 ns  1      1      1
Interpolator sum and rounding                   1.6 ns  1      1      1
First use in the next block                             1      1      1
Equalizer history insert, FIR and reader sum    (eq)    2      2      2
Arrival of 8 bauds (4, 7.5, 7.92 per cycle)             2      2      2
Loop detector                                   (ld)    3      3      3
MM select and sum                               2.2 ns  1      1      1
Loop filter and NCO                             2.3 ns  1      1      1
Worst case (limit 14)                                   12     12     12
Measured                                                11     10     10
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

``kkp_gbox`` holds fewer than LANES bauds between cycles. In each cycle it
appends the decision stream's ``ld_cnt`` bauds (sample, decision, erasure flag)
to the held ones. When LANES or more are held it sends the oldest LANES as one
group with ``pk_cnt = LANES``. At ``ld_eof`` the rest of the fragment is flushed
as a last group with ``pk_cnt`` below LANES and ``pk_eof``, in the same cycle
when no full group leaves in it and in the next cycle otherwise. When the full
group of the ``ld_eof`` cycle holds the fragment's last baud, that group carries
``pk_eof`` and no further group follows. A fragment whose bauds ended exactly on
a full group sent before the ``ld_eof`` cycle gets an empty last group (``pk_cnt
= 0``) with ``pk_eof``. ``pk_sof`` and ``pk_sof_cmd`` mark the group whose lane
0 is the baud of lane 0 of the ``ld_sof`` cycle, and any bauds held at
``ld_sof`` are dropped. The next ``ld_sof`` must come at least two cycles after
``ld_eof``. Lanes at and above ``pk_cnt`` carry zero.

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
ctl_ratio        in     24                    Ratio of the zone entry (section on the ratio)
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
fe_raw_gate      in     1                     Raw tap gate
cfg_ta_guard     in     32                    TA_GUARD (``Gb`` for the window flags)
ld_cnt           in     4                     Decision stream (Kokopu-RDC Microarchitecture)
ld_smp           in     LANES*8
ld_dec           in     LANES
ld_ideal         in     LANES*8
ld_yg            in     LANES*48
ld_era           in     LANES
ld_sof           in     1
ld_eof           in     1
sm_track         in     1                     Switch to tracking
sm_align         in     1                     Sync mark found (warm start)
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
itr_acq_rdy      out    1                     Loads of the next fragment to be taken ready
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
