==========================================
Kokopu-RDC Numerics: Sync-Mark Detector
==========================================

.. sectnum::

Design
======

``kkp_smd`` finds the preamble and the sync marks in the packed decision
stream and reports one outcome per fragment to the sector buffer and to the
timing and gain loops. It checks every baud offset of each packed group in
parallel and processes the groups in order, so its results are those of a
detector that takes one baud at a time.

The marks and their spacing are those of the Kokopu-RDC Interface
Specification, section "Recorded sector": SM1 is 0x80F5B4A3 and SM2 0x548C1BE0,
each 32 bits recorded most significant bit first, and SM2 ends 1,056 bauds
after SM1 (1,024 data bits and the mark).

Ports
=====

The unit's ports are listed in the following table.

=============== ====== ======= =====================================================
Port            Dir    Width   Content
=============== ====== ======= =====================================================
clk             in     1       Channel clock
rst_n           in     1       Synchronized reset, active low
pk_vld          in     1       Packed group valid
pk_cnt          in     4       Bauds in the group (LANES, fewer in a fragment's last)
pk_dec          in     LANES   Decisions, lane 0 first
pk_sof          in     1       Fragment start
pk_eof          in     1       Fragment end
cfg_sm_cfg      in     32      SM_CFG register
cfg_sm_win      in     32      SM_WIN register
sm_pre          out    1       Preamble found (pulse)
sm_track        out    1       Switch the loops to tracking (pulse)
sm_align        out    1       Data alignment known (pulse)
sm_align_idx    out    16      Baud index of the fragment's data bit 0
sm_align_rec    out    1       Alignment taken from SM2 (with sm_align)
sm_fail         out    1       Sync failure (pulse)
=============== ====== ======= =====================================================

Registers
=========

The SM_CFG fields are listed in the following table.

======= ====== ======================================================================
Bits    Field  Meaning
======= ====== ======================================================================
1:0     thr    Bit errors accepted in a mark, 0 to 2 (3 acts as 2)
15:8    run    Preamble run length R, 1 to 255 (0 acts as 1)
======= ====== ======================================================================

The SM_WIN fields are listed in the following table.

======= ====== ======================================================================
Bits    Field  Meaning
======= ====== ======================================================================
9:0     pre    Preamble window W0: the preamble must be found at an index below W0
19:10   sm1    SM1 window length W1 in bauds
29:20   sm2    SM2 window length W2 in bauds
======= ====== ======================================================================

Bits not listed are ignored. The fields are read in every cycle, so they must
not change while a fragment is searched.

Baud index and decisions
========================

A group is a cycle with ``pk_vld`` high. The baud index counts the packed bauds
of a fragment from 0 at lane 0 of the group with ``pk_sof``, so lane ``i`` of a
group whose first index is ``b`` has index ``b+i`` for ``i < pk_cnt``. ``d[k]``
is the decision at index ``k``. Decisions before index 0 are the last ones
received before the fragment (0 after reset), and the rules below never depend
on them except where stated.

Rules
=====

Preamble
--------

Index ``k >= 2`` is in pattern when ``d[k] != d[k-2]``, as everywhere in the 2T
pattern. The run at ``k`` is the number of consecutive in-pattern indices ending
at ``k`` (0 when ``k`` is not in pattern, and indices 0 and 1 are never in
pattern). The preamble is found at the first index ``p`` whose run reaches R.
Only ``p < W0`` counts.

Mark correlation
----------------

A mark M ends at index ``e`` with ``E`` bit errors, where ``E`` is the number of
``j`` from 0 to 31 with ``d[e-31+j]`` different from bit ``31-j`` of M. The mark
is matched at ``e`` when ``E <= thr``. The windows are placed from ``p``:

=========== ================================================
Mark        Indices ``e`` searched
=========== ================================================
SM1         ``p+31 <= e < p+31+W1``
SM2         ``p+1087 <= e < p+1087+W2``
=========== ================================================

Because the latest preamble bit that can complete the run is SM1's first bit,
SM1 always ends at or after ``p+31``. SM2 is searched only after the SM1 window
closed without a match, and its window is the SM1 window moved by 1,056 bauds
(so ``W2 = W1`` searches exactly the places where SM1 could have been).

Processing order
----------------

The detector is in one of four phases: idle, preamble search, SM1 search and
SM2 search. Each group is processed as follows, in this order:

1. When ``pk_sof`` is high, the phase becomes preamble search and the group's
   first index is 0. Otherwise the first index is the previous group's first
   index plus its count.
2. Preamble search: if ``p`` is found in the group (with ``p < W0``),
   ``sm_pre`` is raised and the phase becomes SM1 search from the next group.
   Otherwise, if the group's last index is at least ``W0-1``, ``sm_fail`` and
   ``sm_track`` are raised and the phase becomes idle.
3. SM1 search: if SM1 matches at one or more window indices of the group, the
   lowest such ``e`` wins. ``sm_track`` and ``sm_align`` are raised with
   ``sm_align_idx = e+1`` and ``sm_align_rec = 0``, and the phase becomes idle.
   Otherwise, if the group's last index is at least ``p+30+W1``, the window
   has closed: ``sm_track`` is raised and the phase becomes SM2 search from the
   next group.
4. SM2 search: if SM2 matches at one or more window indices of the group, the
   lowest such ``e`` wins. ``sm_align`` is raised with
   ``sm_align_idx = e-1055`` and ``sm_align_rec = 1``, and the phase becomes
   idle. Otherwise, if the group's last index is at least ``p+1086+W2``,
   ``sm_fail`` is raised and the phase becomes idle.
5. When ``pk_eof`` is high and the phase is still a search after the steps
   above, ``sm_fail`` is raised, with ``sm_track`` too if it has not been
   raised for the fragment, and the phase becomes idle.

The indices of one group are searched only in the phase the group starts in,
so a group that finds the preamble or closes the SM1 window searches nothing
else. Groups in the idle phase are ignored. Because the search windows start at
least 31 bauds after ``p``, no mark of the fragment can be lost this way.

Each fragment that starts therefore gets exactly one of ``sm_align`` and
``sm_fail``, and exactly one ``sm_track``. A ``pk_sof`` that arrives while a
fragment is still searched restarts the search and reports nothing for the
earlier fragment. This does not happen with a well-formed packed stream.

Outputs and latency
===================

The events of a group are registered and appear on the outputs for one cycle,
two cycles after the group: the events of a group in cycle ``c`` are high in
cycle ``c+2``. Several events of one group (for example ``sm_track`` with
``sm_align`` or with ``sm_fail``) appear in the same cycle. ``sm_align_idx``
and ``sm_align_rec`` are valid with ``sm_align`` and hold their value until the
next ``sm_align``. All outputs are 0 after reset.
