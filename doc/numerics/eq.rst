==========================================
Kokopu-RDC Numerics: Equalizer
==========================================

.. sectnum::

Design
======

``kkp_eq`` equalizes the baud stream of one or two readers to the three-tap
target. Each reader has a 12-tap FIR whose cursor is tap 3, and in the large
build the two FIR outputs are summed before rounding. LMS adapts the taps and
the target taps g1 and g2 once per cycle from the decision stream of
``kkp_ldet``. The unit also forms the error power of each fragment for the
channel-quality statistics.

All arithmetic is on two's-complement integers. In this chapter ``x >> s`` is
an arithmetic right shift (floor of the division by ``2^s``), ``sat_N(v)``
clamps ``v`` to the range of an N-bit signed value, and ``round_s(v)`` is
``v`` for ``s = 0`` and ``(v + 2^(s-1)) >> s`` otherwise (round half up).

The baud, equalized-sample and target codes are tied as follows. An equalized
sample code has LSB 1/32 of the target's unit, the same as a target tap code, so
an ideal sample is ``g0*a[n] + g1*a[n-1] + g2*a[n-2]`` in code units, where
``a`` is +1 or -1. A baud code passes to the equalized code with gain one when
the cursor tap is 1.0 and every other tap is 0.

Ports
=====

The unit's ports are listed in the following table. The streams are those of
the Kokopu-RDC Microarchitecture, section "Read-path streams".

================ ====== ======================= =============================================
Port             Dir    Width                   Content
================ ====== ======================= =============================================
clk              in     1                       Channel clock
rst_n            in     1                       Synchronized reset, active low
bd_cnt           in     4                       Bauds in the cycle, 0 to LANES
bd_smp           in     READERS*LANES*10        Baud samples
bd_era           in     LANES                   Erasure flag per baud
bd_sof           in     1                       Fragment start
bd_sof_cmd       in     1                       First fragment of a command
bd_eof           in     1                       Fragment end
ctl_zone         in     256                     Zone entry of the active command
ctl_rd_gate      in     1                       Read gate, as driven to the front end
ctl_rd_cmd_first in     1                       First fragment of a command, with the gate
cfg_lms_gain     in     32                      LMS_GAIN register
ld_cnt           in     4                       Decision stream count
ld_smp           in     LANES*8                 Equalized sample of each decided baud
ld_dec           in     LANES                   Decisions
ld_era           in     LANES                   Erasure flags of the decided bauds
ld_sof           in     1                       Decision stream fragment start
ld_eof           in     1                       Decision stream fragment end
eq_cnt           out    4                       Equalized stream count
eq_smp           out    LANES*8                 Equalized samples
eq_era           out    LANES                   Erasure flags
eq_sof           out    1                       Fragment start
eq_sof_cmd       out    1                       First fragment of a command
eq_eof           out    1                       Fragment end
eq_tgt           out    24                      Target in force, g0 in [7:0], g1 in [15:8], g2 in [23:16]
eq_mse_vld       out    1                       Error power of a fragment valid (pulse)
eq_mse           out    16                      Error power
================ ====== ======================= =============================================

Baud numbering and stream alignment
====================================

Bauds are numbered in arrival order on the baud stream, counting every baud of
every cycle from reset, whatever the fragment. Lane ``i`` of a cycle with
``bd_cnt = c`` carries baud ``m + i`` for ``i < c``, where ``m`` is the number
of bauds received before the cycle. Lanes at and above the count carry no baud.

The equalized stream repeats the baud stream's count and markers exactly ``F``
cycles later, where ``F`` is the FIR's stage count: 2 with two readers and 1
with one reader, whose 12-term sum fits in the cycle of its products. The
equalized samples lag by the three precursor bauds: lane ``i`` of the equalized
stream in cycle ``t+F`` carries the equalized sample ``y[m+i-3]`` of baud
``m+i-3``, where ``m+i`` is the baud carried by lane ``i`` of the baud stream in
cycle ``t``. ``eq_era`` carries the erasure flag of baud
``m+i-3`` in the same lane. The first three equalized samples of a fragment
therefore belong to the bauds before its first baud, and the last three bauds of
a fragment leave with the next fragment. Lanes of the equalized stream at and
above ``eq_cnt`` are undefined.

The decision stream from ``kkp_ldet`` repeats the equalized stream's counts and
markers three cycles later, with its bauds lagging a further five. Lane ``i``
of the decision stream in cycle ``t+F+3`` therefore carries baud ``m+i-8``. The
LMS delays the baud stream by the same ``F+3`` cycles for its tap inputs.

Fixed latencies
===============

The unit's fixed latencies are listed in the following table.

===================================================== ===========================
Path                                                  Latency
===================================================== ===========================
Baud stream to equalized stream (counts and markers)  F cycles (2, or 1 with one reader)
Baud to its equalized sample                          F cycles and 3 bauds
Decision stream cycle c to the tap and target update  applied at the end of c+2
Command entry push at gate cycle t                    held from the end of t
Command load at baud cycle t                          applied at the end of t
Decision stream ``ld_eof`` in cycle c to eq_mse_vld   high in cycle c+3
Target snapshot at ``bd_sof`` in cycle t              eq_tgt changes in cycle t+F
===================================================== ===========================

FIR and reader sum
==================

Each reader ``r`` holds 12 tap accumulators ``W[r][k]`` of 26 bits, signed,
LSB ``2^-24``. The tap is ``w[r][k] = W[r][k] >> 10`` (16 bits, LSB ``2^-14``).
The FIR uses the coefficient ``h[r][k] = w[r][k] >> 4`` (12 bits, LSB
``2^-10``), except in a cycle with ``bd_sof`` and ``bd_sof_cmd`` both high,
where it uses the zone seed directly, ``h[r][k] = seed[r][k] * 16``.

The equalized sample of baud ``n`` is computed in the cycle in which baud
``n+3`` arrives, with the coefficients ``h`` of that cycle:

.. code-block:: text

   acc[n] = sum over r < READERS, k = 0..11 of h[r][k] * x[r][n + 3 - k]
   y[n]   = sat_8((acc[n] + 512) >> 10)

where ``x[r][j]`` is reader ``r``'s 10-bit baud code of baud ``j``. Taps 0 to 2
act on precursor bauds and tap 3 is the cursor. The sum is exact (27 bits suffice)
and is rounded and saturated once, after the reader sum. Baud codes of bauds
before the first after reset are 0.

Widths are summarized in the following table.

======================== ======= ==================
Quantity                 Bits    LSB
======================== ======= ==================
Baud sample x            10      input code
Tap accumulator W        26      2^-24
Tap w                    16      2^-14
FIR coefficient h        12      2^-10
Product h*x              22      2^-10 sample code
Sum acc                  27      2^-10 sample code
Equalized sample y       8       sample code (1/32)
======================== ======= ==================

Target
======

The live target holds g0 as an 8-bit code and g1 and g2 as 26-bit accumulators
``V1``, ``V2`` (signed, LSB ``2^-23``). With ``v1 = V1 >> 10`` and
``v2 = V2 >> 10`` (16 bits, LSB ``2^-13``), its codes are ``g0``,
``g1 = v1 >> 8`` and ``g2 = v2 >> 8``. The constraint is that g0 never adapts. It keeps the
value loaded from the zone entry, which also fixes the scale of the equalized
sample.

``eq_tgt`` is a snapshot of the live target. In a cycle ``t`` with ``bd_sof``
high, the snapshot takes the command entry's g0, g1 and g2 (section on the
command load) when ``bd_sof_cmd`` is high, and the live codes of cycle ``t``
otherwise, and ``eq_tgt`` shows it from cycle ``t+F``, the cycle of ``eq_sof``. ``eq_tgt`` is constant between
fragment starts, so every unit and the sector descriptor see one target per
fragment. Units behind the gearbox, which see a fragment later than the
equalizer, take the value shown with the fragment's ``eq_sof`` and hold it. The
live target is used only inside the LMS.

Command load and carry-over
===========================

The unit takes a command's taps and target from the zone entry that was on
``ctl_zone`` when the command's first read gate rose, because the control unit
may dispatch the next command, and change ``ctl_zone``, while the first
command's samples are still in the front end's delay line.

A cycle in which ``ctl_rd_gate`` is high, ``ctl_rd_gate`` was low in the
previous cycle and ``ctl_rd_cmd_first`` is high pushes the command entry of that
cycle's ``ctl_zone`` into the command queue at the end of the cycle. The
previous gate is taken as low in the first cycle after reset. The entry holds:

* ``seed[0][k] = ctl_zone[64+8k +: 8]`` and, in the large build,
  ``seed[1][k] = ctl_zone[160+8k +: 8]``, for ``k`` from 0 to 11,
* ``g0 = ctl_zone[39:32]``, ``g1 = ctl_zone[47:40]`` and
  ``g2 = ctl_zone[55:48]``,
* the freeze bit, ``ctl_zone[28]``.

A cycle ``t`` with ``bd_sof`` and ``bd_sof_cmd`` high pops the oldest entry and
loads from it, at the end of cycle ``t``:

* ``W[r][k] = seed[r][k] * 2^18`` for every reader and tap,
* ``g0``, ``V1 = g1 * 2^18`` and ``V2 = g2 * 2^18``,
* the freeze bit.

The FIR coefficients of the cycle with ``bd_sof`` and ``bd_sof_cmd`` (section on
the FIR) are the popped entry's seeds. A push and a pop in the same cycle are
both made, the pop taking the entry that was oldest before the push. The queue
is empty after reset. A pop from an empty queue loads an all-zero entry. A push
finds room only when fewer than ``Q`` entries are held at the start of its
cycle, whether or not an entry is popped in that cycle, and is dropped
otherwise. Both are errors that the unit's checker asserts.

The queue depth ``Q`` is given in the following table. The ``bd_sof`` of a
command's first fragment comes ``DLY + 13`` cycles after its gate rises, where
``DLY`` is the front end's delay line (Kokopu-RDC Numerics: Front End), or in a
later cycle of the same fragment when timing recovery places its first baud
beyond the first block. First gates rise at least five cycles apart, and a
fragment whose ``bd_sof`` is late holds off the next gate by at least as long,
so at most ``floor((DLY + 13) / 5) + 1`` entries are held at once, counting the
cycle of a push and a pop.

======== ===== ============= =====
Build    DLY   ``DLY + 13``  Q
======== ===== ============= =====
Small    144   157           32
Large    96    109           22
======== ===== ============= =====

The oldest entry is kept in a register and the others in a FIFO behind it,
whose 21 entries of 217 bits the large build places in register-file macros.

Any LMS update that would apply at the end of cycle ``t`` is replaced by the
load. Gradients from the decision stream cycles ``t-1`` to ``t+F+2`` are
discarded, because they carry bauds of the previous command. At other fragment
starts nothing is loaded, so taps and target carry over from sector to sector
within a command. After reset every tap accumulator, g0, V1, V2 and the freeze bit
are 0.

LMS
===

Eligible bauds
--------------

Eligibility is decided per lane of the decision stream. A position counter
``pos`` counts the lanes of the decision stream since the last ``ld_sof``: in
the cycle of ``ld_sof`` lane ``i`` has ``pos = i``, and every later lane has
the position of the previous lane plus one (the counter saturates at 16, so
only ``pos >= 16`` matters). Lane ``i`` of cycle ``c``, carrying baud ``n``,
is measured when ``i < ld_cnt``, ``pos >= 16`` and its ``ld_era`` flag is
clear. Because the decision stream lags its markers by eight bauds, the
condition ``pos >= 16`` keeps every baud of the FIR window and the decision
history inside the fragment. A measured lane is adapted on unless the freeze
bit is set or its gradient is discarded by a command load.

Error
-----

The error of a measured baud uses the live target codes of cycle ``c`` and the
decisions ``a[n]``, ``a[n-1]`` and ``a[n-2]`` (``ld_dec`` 1 for +1, 0 for -1)
of the decision stream, where the two earlier decisions come from the lower
lanes of the cycle or from the last lanes of earlier cycles. Decisions before
the first after reset are -1.

.. code-block:: text

   e[n] = ld_smp[n] - (g0*a[n] + g1*a[n-1] + g2*a[n-2])      11 bits, exact

Gradients and update
--------------------

For the adapted lanes of decision cycle ``c`` (none, if no lane is adapted):

.. code-block:: text

   G[r][k] = sum over adapted lanes of e[n] * x[r][n + 3 - k]       k = 0..11
   H[j]    = sum over adapted lanes of e[n] * a[n - j]              j = 1, 2

and at the end of cycle ``c+2``, unless the freeze bit is set then:

.. code-block:: text

   W[r][k] = sat_26(W[r][k] - round_sc(G[r][k] * 2^10))
   V[j]    = sat_26(V[j] + round_sg(H[j] * 2^10))

with the step shifts ``sc`` and ``sg`` from LMS_GAIN. The accumulators keep ten
bits below the tap and target LSBs, so for step shifts up to 10 every nonzero
gradient moves them and the residue carries over to later cycles. A larger
shift ``s`` drops a gradient below ``2^(s-11)``. The FIR uses the new taps
for the bauds arriving from cycle ``c+3``, and the error uses the new target
codes from decision cycle ``c+3``. The updates are made every cycle. A cycle
without adapted lanes adds zero.

The LMS_GAIN fields are listed in the following table.

======= ====== ===================================================================
Bits    Field  Meaning
======= ====== ===================================================================
4:0     sc     Tap step, ``mu = 2^-sc`` on the gradient in the units above, 0 to 10
12:8    sg     Target step, ``mu = 2^-sg``, 0 to 10
======= ====== ===================================================================

The other bits are ignored.

Error power
===========

The error power of a fragment is measured over a window of the first 2,048
measured bauds after its ``ld_sof``, whether the freeze bit is set or not.
With ``S`` the sum of ``e[n]^2`` over the window:

.. code-block:: text

   eq_mse = min(65535, S >> 7)

which is the mean squared error over a full window with four fraction bits (LSB
1/16 of a squared sample code). ``eq_mse_vld`` is high for one cycle, in cycle
``c+3`` for the ``ld_eof`` of cycle ``c``. A fragment with fewer than 2,048
measured bauds reports its partial sum scaled the same way. The sum restarts
at each ``ld_sof`` (lanes of the ``ld_sof`` cycle itself have ``pos < 16``).

Application notes
=================

The hold over erased bauds covers the measured baud only. The error of a baud
also depends on the bauds ``n-8`` to ``n+3`` in its FIR window, so the front
end's guard spans must extend the flags at least three bauds before and eight
bauds after any damaged sample, or the damaged samples reach the taps through
their neighbours.

The target adapts with a time constant of about ``2^(sg+8) / n`` cycles at
``n`` adapted lanes per cycle, so at the largest supported shift (10) it needs
several sectors to settle. Shifts of 11 and above are accepted but lose small
gradients.
