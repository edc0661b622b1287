==========================================
Kokopu-RDC Numerics: Servo Demodulator
==========================================

.. sectnum::

Design
======

``kkp_servo`` demodulates one servo wedge per servo command. It takes reader 0's
ADC samples at the ADC port, ahead of the front end's delay line, and applies a
DC removal and a gain of its own. It correlates every sample offset inside a
search window against the servo address mark (SAM), decides the Gray-coded
track ID from soft dibit values, measures the four position bursts A to D by
single-bin DFTs, and forms a signed PES from the burst amplitudes. The result
word leaves on ``m_servo``.

The demodulator handles one wedge at a time up to the burst amplitudes. The
amplitude, PES and division stages behind it are pipelined and hold at most two
results, together with a two-entry output queue.

Every value below is an integer. ``>>>`` is an arithmetic shift right (rounding
towards minus infinity), ``sat_N(v)`` clamps ``v`` to the range of an ``N``-bit
signed number, ``min`` and ``|v|`` have their usual meaning, and ``a / b`` of two
non-negative integers is the quotient rounded down. Sample ``n`` of a wedge is
counted from sample 0, which is defined in `Commands and wedge start`_. Every
sample index below is a wedge sample index.

Wedge format
============

Cells and symbols
-----------------

The servo writer records the wedge in cells of two ADC samples at the build's
sample rate, each holding one NRZ level (``+`` or ``-``). Four cells form a
symbol of eight samples. Symbol 1 is written ``+ + - -`` and symbol 0 is written
``- - + +``. The readback convention is that of the data channel: a transition
from ``-`` to ``+`` gives a positive pulse. A ``+ -`` transition in the middle of
symbol 1 therefore reads back as a negative pulse at its centre.

Fields
------

The fields of a wedge are listed in the following table, in recording order.
Lengths are in samples. The values are the nominal format for which the
registers reset.

============== ============= ==================================================
Field          Length        Content
============== ============= ==================================================
Lead           32            Before the preamble, after the servo gate rises
Preamble       288           36 symbols 1 (a period of 8 samples)
SAM            128           16 symbols, SV_SAM.PATTERN bit 15 first
Gray code      16 per bit    GRAY_BITS dibits, most significant bit first
Pad            16            Erased (no transition)
Burst A        BLEN          Burst pattern on stripes A
Gap            BSP - BLEN    Erased
Burst B        BLEN          Burst pattern on stripes B
Gap            BSP - BLEN    Erased
Burst C        BLEN          Burst pattern on stripes C
Gap            BSP - BLEN    Erased
Burst D        BLEN          Burst pattern on stripes D
============== ============= ==================================================

The nominal mark pattern is 0x46F8. It has eight ones, so its correlation with
the preamble is zero, and no offset of a whole number of symbols against the
preamble, the mark itself and any Gray field reaches more than 6 of the peak of
16. In the nominal format the mark's last cell ends at sample 447, Gray bit ``i``
is written on samples 448 + 16 ``i`` to 463 + 16 ``i``, and the bursts on
samples 720, 800, 880 and 960 with 64 samples each, up to sample 1,023. The
mark position found (see `Mark search`_) is 447 or a sample either side,
depending on the sampling phase, and the burst windows move with it.

A Gray bit is written as a dibit of two symbols: a one is symbol 1 then symbol
0, and a zero is symbol 0 then symbol 1. The Gray code of track ``t`` is
``t ^ (t >> 1)`` over GRAY_BITS bits.

Bursts
------

A burst is written with NRZ levels of period ``P`` samples (SV_FMT.PERIOD), the
first ``P/2`` samples ``+`` and the next ``P/2`` samples ``-``, starting at the
burst's first sample and repeated over BLEN samples. Where a stripe is absent
the medium is erased.

Each burst is written on stripes one track pitch wide that repeat every two
tracks. With ``y`` the radial position in tracks and track ``t`` centred on
``y = t``, the stripes are listed in the following table.

===== ===================================== =========================
Burst Written where                         Centre of a stripe
===== ===================================== =========================
A     ``y mod 2`` in [0, 1)                 0.5, 2.5, ...
B     ``y mod 2`` in [1, 2)                 -0.5, 1.5, ...
C     ``(y + 0.5) mod 2`` in [0, 1)         0, 2, ...
D     ``(y + 0.5) mod 2`` in [1, 2)         1, 3, ...
===== ===================================== =========================

The reader is ``w`` tracks wide (1.0 nominal) and centred on ``y_r``. The
readback amplitude of a burst is the full burst amplitude times the length of
``[y_r - w/2, y_r + w/2]`` that lies on the burst's stripes, divided by ``w``.
On track ``t`` with ``x = y_r - t`` and ``w = 1``, the PES of this chapter is
``x`` for ``|x|`` up to 0.75, so it stays linear when the reader is past the
track edge and the Gray code gives the neighbouring track.

Arithmetic
==========

Input, DC and gain
------------------

``x[n]`` is reader 0's ADC sample (8-bit signed). The DC is taken from the
first 64 samples of the wedge:

``dc = (x[0] + x[1] + ... + x[63] + 32) >>> 6``

and the corrected sample is

``z[n] = sat_10(((x[n] - dc) * GAIN + 8) >>> 4)``

with GAIN from SV_FMT (unsigned, LSB 1/16). ``dc`` is applied from sample
64 + 2 LANES onwards. The samples before it are corrected otherwise, but no
later step uses a sample below 96, because SV_WIN.START is at least 223.

Symbols
-------

The soft value of the symbol whose last sample is ``n`` is

``s[n] = z[n-7] + z[n-6] - z[n-5] - z[n-4] - z[n-3] - z[n-2] + z[n-1] + z[n]``

a 13-bit signed value, positive for symbol 1. The soft value of the dibit whose
last sample is ``n`` is

``d[n] = s[n-8] - s[n]``

a 14-bit signed value, positive for a Gray one.

Mark search
-----------

With ``w_j`` = +1 when bit ``15 - j`` of SV_SAM.PATTERN is one and -1 when it is
zero, the mark correlation at sample ``n`` is

``c[n] = sum over j = 0..15 of w_j * s[n - 8 (15 - j)]``

an 18-bit signed value. Sample ``n`` is a crossing when ``WS <= n <= WE``
(SV_WIN.START and SV_WIN.END) and ``c[n] >= THR`` (SV_SAM.THRESHOLD, unsigned).
The first crossing ``f`` is the smallest. The mark position ``p`` is the sample
from ``f`` to ``f + 7`` with the largest ``c[n]``, the earliest of them when
several are equal, and it is the sample index of the mark's last sample. The
window runs past WE when ``f`` is near it. When no sample from WS to WE is a
crossing, the mark is missing (see `Mark missing`_).

The window is one symbol long, so it holds the rising edge and the peak of the
correlation's main lobe. Noise on the rising edge therefore cannot place the mark
early, as a search for the first local maximum would. A first crossing on the
whole-symbol sidelobe ahead of the mark, which needs noise well above the
nominal channel, leaves the peak just outside the window, and the mark is then
placed one sample early.

Gray code and confidence
------------------------

``G`` is SV_FMT.GRAY_BITS, taken as 16 when it is above 16. For ``i`` from 0 to
``G - 1`` the soft value of Gray bit ``i`` is ``g_i = d[p + 16 (i + 1)]`` and the
bit is one when ``g_i > 0``. The bits form the Gray word ``gw``, the first of
them (``i`` = 0) in its most significant bit ``G - 1``. The track ID is the
binary value

``track = gw ^ (gw >> 1) ^ (gw >> 2) ^ ... ^ (gw >> 15)``

zero-extended to 16 bits. The confidence is

``conf = min(255, (min over i of |g_i|) >> 4)``

and the low-confidence flag is set when ``conf < CONF_THR`` (SV_FMT.CONF_THR).
With ``G = 0`` the track ID is 0 and ``conf`` is 255.

Burst DFTs
----------

Burst ``k`` (0 for A to 3 for D) starts at sample ``b_k = p + BOFF + k * BSP``
and holds samples ``b_k + j`` for ``j`` from 0 to ``BLEN - 1`` (SV_BURST fields).
The period field selects ``P`` and the table step ``e``:

============ ======== ========
PERIOD       ``P``    ``e``
============ ======== ========
0            8        4
1            16       2
2 and 3      32       1
============ ======== ========

The coefficients are ``cs[m] = round(127 cos(2 pi m / 32))`` for ``m`` from 0 to
31, given by the following table for ``m`` from 0 to 8, together with
``cs[16 - m] = -cs[m]`` and ``cs[32 - m] = cs[m]``.

===== === === === === === === === === ===
m     0   1   2   3   4   5   6   7   8
===== === === === === === === === === ===
cs[m] 127 125 117 106 90  71  49  25  0
===== === === === === === === === === ===

The sine is ``sn[m] = cs[(m + 24) mod 32]``. With ``m_j = (e j) mod 32``:

``I_k = sum over j of z[b_k + j] * cs[m_j]``

``Q_k = sum over j of z[b_k + j] * sn[m_j]``

Both are 25-bit signed.

Amplitude
---------

The amplitude of each burst is the modulus of ``(I_k, Q_k)`` by eight CORDIC
vectoring steps. With ``X_0 = |I_k|`` and ``Y_0 = |Q_k|``, for ``i`` from 0 to
7:

* when ``Y_i >= 0``: ``X_{i+1} = X_i + (Y_i >>> i)`` and ``Y_{i+1} = Y_i - (X_i >>> i)``,
* otherwise: ``X_{i+1} = X_i - (Y_i >>> i)`` and ``Y_{i+1} = Y_i + (X_i >>> i)``.

The amplitude ``a_k = X_8`` is 26-bit unsigned. The CORDIC gain of about 1.647
is the same for all bursts and cancels in the PES.

PES
---

On a track whose ID is even, ``N = a_0 - a_1`` and ``M = a_2 - a_3``. On an odd
track both are negated, ``N = a_1 - a_0`` and ``M = a_3 - a_2``, because the
stripes alternate from track to track. ``S = a_0 + a_1 + a_2 + a_3`` (28-bit
unsigned). The sign function below is ``sg(v, q) = -q`` when ``v < 0`` and ``q``
otherwise.

* When ``S = 0``, ``pes = 0``.
* When ``|N| <= |M|``: ``q = (8192 |N| + S) / (2 S)`` and ``pes = sg(N, q)``.
* Otherwise: ``q = (8192 |M| + S) / (2 S)`` and ``pes = sg(N, 2048 - sg(M, q))``.

``q`` lies between 0 and 4,096, so ``pes`` lies between -6,144 and 6,144 and
fits the 16-bit field. The quotient is formed by a restoring division of 13
steps, one per pipeline stage, which gives the rounded-down quotient exactly.

Result word
===========

The result word is laid out as in the Kokopu-RDC Interface Specification,
section "Servo result word". Its fields are filled as listed in the following
table.

========= ============= ============================= =========================
Bits      Field         Mark found                    Mark missing
========= ============= ============================= =========================
63:48     wedge         From the command              From the command
47:32     track         ``track``                     0
31:16     pes           ``pes``                       0
15:8      confidence    ``conf``                      0
0         mark missing  0                             1
1         low conf.     ``conf < CONF_THR``           0
7:2       reserved      0                             0
========= ============= ============================= =========================

Timing
======

Commands and wedge start
------------------------

``ctl_sv_cmd_rdy`` is high when no wedge is being demodulated up to its
amplitudes and fewer than two results are held between the amplitude stages and
``m_servo``. A wedge starts in the cycle of the ``ctl_sv_cmd_vld`` and
``ctl_sv_cmd_rdy`` handshake, and sample 0 is lane 0 of the ADC cycle before the
handshake cycle. When the demodulator is ready, that is the cycle in which
``servo_gate`` rose at the block's port. The demodulator does not read the gate
itself. The wedge runs on the sample count alone and ends when the mark is
missing or when burst D has been accumulated.

A command that is not taken at the gate's rise is taken when the demodulator
becomes ready, and its wedge starts then, so it normally ends with the mark
missing. Every command yields exactly one result word, in command order.

Latency
-------

The latencies are listed in the following table. ``T`` is the cycle in which the
named sample is on ``adc_smp``, and the result word is on ``m_servo`` with
``m_servo_tvalid`` high from cycle ``T`` + latency when no earlier word is
waiting there. The latencies are the same in both builds.

===================== ============================ ===========
Result                Named sample                 Latency
===================== ============================ ===========
Mark found            Last sample of burst D       33
Mark missing          Sample WE                    26
===================== ============================ ===========

The word is held with its valid high until ``m_servo_tready``. A word that waits
there delays the next word, and the next command, but it never changes either
word.

Mark missing
------------

When no crossing lies from WS to WE, the wedge ends with the mark-missing
result word. The demodulator is then ready for the next command.

Reset
-----

A reset of ``clk`` clears the wedge in flight, the pipelines and the output
queue, so no result of a wedge in flight is sent. ``ctl_sv_cmd_rdy`` and
``m_servo_tvalid`` are low while the reset is asserted. ``ctl_sv_cmd_rdy`` is
set by the first rising edge of ``clk`` after the release, so a command offered
from the release is taken at the second edge.

Registers used
==============

The register fields read by the demodulator are listed in the following table.
The registers are sampled at the handshake that starts a wedge and held until it
ends, so a write during a wedge takes effect at the next one.

=========== ======= =========== ============ ==================================================
Register    Bits    Field       Reset        Meaning
=========== ======= =========== ============ ==================================================
SV_SAM      15:0    PATTERN     0x46F8       Mark pattern, bit 15 recorded first
SV_SAM      31:16   THRESHOLD   2400         Correlation threshold ``THR``, unsigned
SV_WIN      11:0    START       383          First crossing sample ``WS``, at least 223
SV_WIN      27:16   END         511          Last crossing sample ``WE``
SV_FMT      4:0     GRAY_BITS   16           Gray bits ``G``, above 16 taken as 16
SV_FMT      9:8     PERIOD      1            Burst period, see `Burst DFTs`_
SV_FMT      23:16   CONF_THR    4            Low-confidence threshold
SV_FMT      31:24   GAIN        16           Gain, LSB 1/16
SV_BURST    11:0    OFFSET      273          ``BOFF``, at least 16 G + 16 and at least 64
SV_BURST    19:12   LENGTH      64           ``BLEN``, 1 to 255
SV_BURST    28:20   SPACING     80           ``BSP``, at least BLEN + 8
=========== ======= =========== ============ ==================================================

A field outside its stated range gives an unspecified PES, track and
confidence, but still exactly one result word per command. The reset threshold
and confidence limit suit a preamble read back at about 72 ADC LSB peak, for
which the mark correlation peaks near 4,700 and a dibit on track centre gives a
confidence near 16.
