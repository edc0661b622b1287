==========================================
Kokopu-RDC Numerics: Loop Detector
==========================================

.. sectnum::

Design
======

``kkp_ldet`` makes one hard decision per baud of the equalized stream for the
timing, gain and LMS loops and, through the gearbox, for the sync-mark detector.
It is a four-state Viterbi detector matched to the target on ``eq_tgt``. No
state is carried from one baud's decision to the next. Each baud is decided on
its own window of twelve stored bauds (six warm-up bauds, the baud itself and
five look-ahead bauds), which is evaluated feed-forward with a forward and a
backward pass, pipelined over the unit's three cycles. The decision delay is
D = 5 bauds, and with the equalizer's three precursor bauds the decisions lag
the baud stream by eight bauds. The branch metric is the absolute error, which
needs no multiplier in the recursion.

The notation is that of the Kokopu-RDC Numerics: Equalizer, section 1. A
symbol ``a`` is +1 or -1 and a decision bit is 1 for +1.

Ports
=====

The unit's ports are listed in the following table.

=============== ====== ======================= =============================================
Port            Dir    Width                   Content
=============== ====== ======================= =============================================
clk             in     1                       Channel clock
rst_n           in     1                       Synchronized reset, active low
eq_cnt          in     4                       Bauds in the cycle
eq_smp          in     LANES*8                 Equalized samples
eq_era          in     LANES                   Erasure flags
eq_sof          in     1                       Fragment start
eq_sof_cmd      in     1                       First fragment of a command
eq_eof          in     1                       Fragment end
eq_tgt          in     24                      Target, g0 in [7:0], g1 in [15:8], g2 in [23:16]
ld_cnt          out    4                       Bauds in the cycle
ld_smp          out    LANES*8                 Equalized sample of the decided baud
ld_dec          out    LANES                   Decision (1 for +1)
ld_ideal        out    LANES*8                 Target-filtered decision, saturated
ld_yg           out    LANES*3*16              Sample times g0, g1 and g2
ld_era          out    LANES                   Erasure flag of the decided baud
ld_sof          out    1                       Fragment start
ld_sof_cmd      out    1                       First fragment of a command
ld_eof          out    1                       Fragment end
=============== ====== ======================= =============================================

Stream alignment and latency
============================

Equalized bauds are numbered in arrival order from reset, as in the
Kokopu-RDC Numerics: Equalizer, section 3. The decision stream in cycle ``t+3``
repeats the count and markers of the equalized stream in cycle ``t``. Lane
``i < eq_cnt`` of the equalized stream in cycle ``t`` carries baud ``q+i``, and
lane ``i`` of the decision stream in cycle ``t+3`` carries baud ``q+i-5``. Lanes
at and above ``ld_cnt`` are undefined. Equalized samples and flags of bauds
before the first after reset are 0.

The unit's fixed latencies are listed in the following table.

========================================= ===============================
Path                                      Latency
========================================= ===============================
Equalized stream to decision stream       3 cycles
Equalized baud to its decision            3 cycles and 5 bauds
Baud stream to decision                   5 cycles (4 with one reader) and 8 bauds
========================================= ===============================

Every quantity of the lanes leaving in cycle ``t+3`` is computed with the
target ``g0``, ``g1``, ``g2`` on ``eq_tgt`` in cycle ``t``, for every baud of
their windows.

Branch metric
=============

The state after baud ``k`` is the pair ``(a[k], a[k-1])``. The branch from
state ``(a[k-1], a[k-2])`` on symbol ``a[k]`` has the ideal value and metric:

.. code-block:: text

   I(a[k], a[k-1], a[k-2]) = g0*a[k] + g1*a[k-1] + g2*a[k-2]      10 bits, exact
   m[k]                    = |y[k] - I|                            10 bits, unsigned

where ``y[k]`` is the equalized sample code of baud ``k``. When the erasure flag
of baud ``k`` is set, every branch metric of baud ``k`` is 0.

Decision
========

The decision of baud ``n`` uses the bauds ``n-6`` to ``n+5``. The forward
metric starts at zero before baud ``n-6`` and runs up to baud ``n``:

.. code-block:: text

   F[n-7](s) = 0                                            for every state s
   F[k](a, b) = min over c of ( F[k-1](b, c) + m[k](a, b, c) )    k = n-6 .. n

The backward metric starts at zero after baud ``n+5``:

.. code-block:: text

   B[n+5](s) = 0                                            for every state s
   B[k](a, b) = min over c of ( m[k+1](c, a, b) + B[k+1](c, a) )  k = n+4 .. n

The decision is:

.. code-block:: text

   T1 = min over b of ( F[n](+1, b) + B[n](+1, b) )
   T0 = min over b of ( F[n](-1, b) + B[n](-1, b) )
   a[n] = +1 if T1 < T0, otherwise -1

so a tie decides -1. The metrics are exact (``F`` and ``B`` fit 13 bits
unsigned), which makes the decision independent of how the minima are
computed. ``a[n]`` is the bit of the best path through the window, as a
traceback from the best state at ``n+5`` would give, with the tie rule above.

Outputs per decided baud
========================

Lane ``i`` of the decision stream carries the following values for its baud
``n``.

=========== =========================================================================
Signal      Value
=========== =========================================================================
ld_dec      1 when ``a[n]`` is +1
ld_smp      ``y[n]``
ld_era      the erasure flag of baud ``n``
ld_ideal    ``sat_8(g0*a[n] + g1*a[n-1] + g2*a[n-2])`` with the decisions of bauds
            ``n-1`` and ``n-2`` as output on the decision stream (lower lanes of
            the cycle or the last lanes of earlier cycles, -1 before the first
            after reset)
ld_yg       ``y[n]*g0``, ``y[n]*g1``, ``y[n]*g2`` at ``[(3i+j)*16 +: 16]``, the
            exact 16-bit product of the codes, so that its LSB is 1/32 of a
            sample code
=========== =========================================================================
