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
single-bin DFTs, and forms a signed PES from the burst amplitudes. With the
repeatable-runout (RRO) fields enabled, it then finds the RRO mark in a window
after burst D and decides two RRO values from the dibits behind it. The PES word,
and with the fields enabled the RRO word, leave on ``m_servo``.

The demodulator takes one wedge's samples at a time. The amplitude, PES and
division stages behind it and the RRO decision stages are pipelined, and the
words of at most two wedges are held in them and in a four-word output queue.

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
Pad            16            Erased, with the RRO fields only
RRO mark       64            8 symbols, SV_RMARK.PATTERN bit 7 first
RRO values     32 (B + 1)    Read value, its parity, write value, its parity,
                             each bit a dibit of 16 samples
============== ============= ==================================================

The nominal mark pattern is 0x46F8. It has eight ones, so its correlation with
the preamble is zero, and no offset of a whole number of symbols against the
preamble, the mark itself and any Gray field reaches more than 6 of the peak of
16. In the nominal format the mark's last cell ends at sample 447, Gray bit ``i``
is written on samples 448 + 16 ``i`` to 463 + 16 ``i``, and the bursts on
samples 720, 800, 880 and 960 with 64 samples each, up to sample 1,023. The
mark position found (see `Mark search`_) is 447 or a sample either side,
depending on the sampling phase, and the burst windows move with it.

A wedge with the RRO fields continues after burst D. In the nominal format the pad
is on samples 1,024 to 1,039, the RRO mark's last cell ends at sample 1,103
(``p`` + 656), and with ``B`` = 12 bits a value the RRO dibits are on samples
1,104 to 1,519. The RRO fields are written only on drives that use them, and a
wedge without them has erased medium or the next field after burst D.

A Gray bit is written as a dibit of two symbols: a one is symbol 1 then symbol
0, and a zero is symbol 0 then symbol 1. The Gray code of track ``t`` is
``t ^ (t >> 1)`` over GRAY_BITS bits.

The RRO dibits are written in the same way, a one as symbol 1 then symbol 0. The
read value's ``B`` bits come first, most significant bit first, then its parity
bit, then the write value's ``B`` bits and its parity bit. Each value is a ``B``-bit
two's complement number in the PES's unit (1/4,096 track), and its parity bit
makes the number of ones among the value's bits and the parity bit even.

The nominal RRO mark pattern is 0xE4. Its aperiodic autocorrelation sidelobes
are at most 2 of the peak of 8, and the pad ahead of it is erased, so the
correlation rises on the mark alone.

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

RRO field
---------

The RRO field is decoded only when ``SV_RRO.ENABLE`` was set when the command was
taken and the servo mark was found at ``p``. ``B`` is SV_RRO.BITS, taken as 1 when
it is 0 and as 16 when it is above 16. With ``v_j`` = +1 when bit ``7 - j`` of
SV_RMARK.PATTERN is one and -1 when it is zero, the RRO mark correlation at sample
``n`` is

``r[n] = sum over j = 0..7 of v_j * s[n - 8 (7 - j)]``

a 17-bit signed value. Sample ``n`` is an RRO crossing when
``p + RS <= n <= p + RE`` (SV_RWIN.START and SV_RWIN.END) and ``r[n] >= RTHR``
(SV_RRO.THRESHOLD, unsigned). The first RRO crossing ``f_r`` is the smallest. The
RRO mark position ``q`` is the sample from ``f_r`` to ``f_r + 7`` with the largest
``r[n]``, the earliest of them when several are equal. When no sample from
``p + RS`` to ``p + RE`` is an RRO crossing, the RRO mark is missing.

For ``i`` from 0 to ``2 B + 1`` the soft value of RRO bit ``i`` is
``h_i = d[q + 16 (i + 1)]`` and the bit ``u_i`` is one when ``h_i > 0``. The last
sample of the RRO field is ``q + 32 (B + 1)``. The read value is bits ``u_0`` (most
significant) to ``u_{B-1}`` as a ``B``-bit two's complement number, sign-extended to
16 bits, and ``u_B`` is its parity bit. The write value is bits ``u_{B+1}`` to
``u_{2B}`` in the same way, and ``u_{2B+1}`` is its parity bit. A value's parity
error flag is set when its ``B`` bits and its parity bit hold an odd number of
ones. The decided value is reported whether its parity holds or not. The
confidence is

``conf_r = min(255, (min over i of |h_i|) >> 4)``

over all ``2 B + 2`` dibits, and the RRO low-confidence flag is set when
``conf_r < CONF_THR`` (SV_FMT.CONF_THR).

The RRO field ends early when ``servo_gate`` is low, in a cycle after the wedge's
start, no later than the cycle that carries sample ``q + 32 (B + 1)``, or sample
``p + RE`` when no RRO crossing has been found. The RRO word is then the
mark-missing word below, whatever crossings or dibits came before the fall.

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
6:2       reserved      0                             0
7         type          0                             0
========= ============= ============================= =========================

``m_servo_tlast`` is high with the PES word when the command's latched
SV_RRO.ENABLE is clear. Otherwise the RRO word follows, with ``m_servo_tlast``
high, and its fields are filled as listed in the following table. The RRO word is
the mark-missing word when the servo mark is missing, when the RRO mark is
missing, and when the gate ends the RRO field early.

========= ============= ============================= =========================
Bits      Field         RRO mark found                Mark-missing word
========= ============= ============================= =========================
63:48     wedge         From the command              From the command
47:32     rro_read      Read value                    0
31:16     rro_write     Write value                   0
15:8      confidence    ``conf_r``                    0
0         mark missing  0                             1
1         low conf.     ``conf_r < CONF_THR``         0
2         read parity   Read value's parity error     0
3         write parity  Write value's parity error    0
6:4       reserved      0                             0
7         type          1                             1
========= ============= ============================= =========================

Timing
======

Commands and wedge start
------------------------

``ctl_sv_cmd_rdy`` is high when no wedge's samples are being taken and at most
one earlier wedge has words held or reserved between the amplitude and RRO
stages and ``m_servo``. Each command reserves one word, or two when its latched
SV_RRO.ENABLE is set, and the output queue holds four words, so no word is ever
written to a full queue. With the fields disabled this is release 1.0's rule of
fewer than two results held. A wedge starts in the cycle of the ``ctl_sv_cmd_vld`` and
``ctl_sv_cmd_rdy`` handshake, and sample 0 is lane 0 of the ADC cycle before the
handshake cycle. When the demodulator is ready, that is the cycle in which
``servo_gate`` rose at the block's port. The PES part of the wedge runs on
the sample count alone and ends when the mark is missing or when burst D has been
accumulated. With the fields enabled and the mark found, the wedge's samples are
taken on until the RRO field ends (its last sample, the end of the RRO window with
no crossing, or the gate's fall). The demodulator reads the gate, delayed by one
cycle in the control unit, only for the RRO field.

A command that is not taken at the gate's rise is taken when the demodulator
becomes ready, and its wedge starts then, so it normally ends with the mark
missing. Every command yields exactly one PES word, and one RRO word after it when
its latched enable is set, in command order.

Latency
-------

The latencies are listed in the following table. ``T`` is the cycle in which the
named sample is on ``adc_smp``, and the result word is on ``m_servo`` with
``m_servo_tvalid`` high from cycle ``T`` + latency when no earlier word is
waiting there. The latencies are the same in both builds.

===================== ============================ ===========
Result                Named sample                 Latency
===================== ============================ ===========
PES, mark found       Last sample of burst D       33
PES, mark missing     Sample WE                    26
RRO, field decoded    Sample ``q + 32 (B + 1)``    11
RRO, no RRO crossing  Sample ``p + RE``            11
RRO, gate fall        The gate's first low cycle   11
===================== ============================ ===========

The RRO word of a wedge whose servo mark is missing, and an RRO word whose own
latency would place it before its PES word, is on ``m_servo`` in the cycle after
the PES word is taken. For the gate fall the latency counts from the first cycle,
after the wedge's start, in which ``servo_gate`` is low at the block's port.
With the fields disabled, ``ctl_sv_cmd_rdy`` rises again 16 cycles after the
cycle that carries the last sample of burst D, or 9 cycles after the cycle that
carries sample WE when the mark is missing, when no more than one earlier wedge
holds words. With the fields enabled, it rises 9 cycles after the cycle that
carries the RRO field's last sample, the RRO window's last sample or the gate's
first low cycle, but not before the cycle given for the fields disabled.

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
queue, so no result of a wedge in flight is sent. A wedge whose PES word left
before the reset ends without its RRO word and without ``m_servo_tlast``, and the
first word after the reset is a PES word. ``ctl_sv_cmd_rdy`` and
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
SV_RRO      0       ENABLE      0            RRO fields decoded and the RRO word sent
SV_RRO      12:8    BITS        12           ``B``, bits per value, 0 taken as 1, above 16 as 16
SV_RRO      31:16   THRESHOLD   1200         RRO correlation threshold ``RTHR``, unsigned
SV_RWIN     11:0    START       640          ``RS``, at least BOFF + 3 BSP + BLEN + 63
SV_RWIN     27:16   END         672          ``RE``, at least RS
SV_RMARK    7:0     PATTERN     0xE4         RRO mark pattern, bit 7 recorded first
=========== ======= =========== ============ ==================================================

A field outside its stated range gives an unspecified PES, track, RRO values and
confidence, but still exactly one PES word per command and one RRO word when the
latched enable is set. The RRO threshold's reset value suits an RRO mark read back
at the amplitude named below, for which its correlation peaks near 2,350. The reset threshold
and confidence limit suit a preamble read back at about 72 ADC LSB peak, for
which the mark correlation peaks near 4,700 and a dibit on track centre gives a
confidence near 16.
