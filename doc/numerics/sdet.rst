==========================================
Kokopu-RDC Numerics: Soft Detector
==========================================

.. sectnum::

Design
======

``kkp_sdet`` is a 16-state data-dependent noise-predictive max-log-MAP detector.
It turns the packed stream of equalized samples into one 6-bit extrinsic LLR per
baud, a fixed number of cycles later and with the packed stream's counts and
markers. The branch metric combines the three-tap target, a two-tap noise
predictor and a bias chosen by the three newest bits of the branch, and the
prior LLR of the bit. The streaming instance ties its prior input to zero. The
iterative instance receives the decoder's extrinsic LLRs there.

Each fragment is cut into windows of 32 bauds. Eight engines take the windows
round-robin. An engine runs four recursions at one trellis step per cycle: a
backward warm-up over the 32 bauds after the window, the backward recursion
over the window, a forward warm-up over the 32 bauds before the window, and the
forward recursion over the window, which forms the LLRs. Each recursion spends
32 cycles on a window, and a new window can enter an engine every 32 cycles, so
the eight engines sustain eight bauds per cycle. The detector has no adaptive
loop, and its table changes only through the table port.

All arithmetic is on two's-complement integers. In this chapter ``x >> s`` is an
arithmetic right shift (floor of the division by ``2^s``), ``clamp(v, m)``
limits ``v`` to the range ``-m`` to ``m``, and ``round_s(v)`` is ``v`` for
``s = 0`` and ``(v + 2^(s-1)) >> s`` otherwise (round half up).

Ports
=====

The unit's ports are listed in the following table. The packed and LLR streams
are those of the Kokopu-RDC Microarchitecture, section "Read-path streams".
Lane ``l`` of a bus is at ``[l*w +: w]`` for an element of ``w`` bits.

=============== ====== ============ ===================================================
Port            Dir    Width        Content
=============== ====== ============ ===================================================
clk             in     1            Channel clock
rst_n           in     1            Synchronized reset, active low
pk_vld          in     1            Packed group valid
pk_cnt          in     4            Bauds in the group, 1 to LANES
pk_smp          in     LANES*8      Equalized samples, signed, LSB 1/32 of the target unit
pk_era          in     LANES        Erasure flag per baud
pk_sof          in     1            First group of a fragment
pk_eof          in     1            Last group of a fragment
eq_tgt          in     24           Target g0, g1, g2 (g0 in bits 7:0), signed, LSB 1/32
sd_prior        in     LANES*6      Prior LLR per baud, signed, with the packed group
cfg_np_wr       in     1            Table write strobe
cfg_np_idx      in     32           Table index (bits 3:0 used)
cfg_np_data     in     32           Table entry
sd_vld          out    1            LLR group valid
sd_cnt          out    4            LLRs in the group
sd_llr          out    LANES*6      Extrinsic LLRs, signed, positive favours 1
sd_sof          out    1            First LLR group of a fragment
sd_eof          out    1            Last LLR group of a fragment
=============== ====== ============ ===================================================

The parameter ``LANES`` is 4 in the small build and 8 in the large build. The
prior input is sampled in every cycle with ``pk_vld`` high and is ignored
otherwise. A group is taken when ``pk_vld`` is high and either ``pk_sof`` is high
or a fragment is open. A group outside a fragment is ignored and gives no LLR
group. A ``pk_sof`` group inside an open fragment starts a new fragment, and the
LLRs of the open fragment's last two windows are then undefined.

Table
=====

The detector holds nine entries, which firmware loads through the NP_IDX and
NP_DATA registers. Entries 0 to 7 hold the noise predictor and bias of pattern
``p``, and entry 8 holds the two scaling shifts. A cycle with ``cfg_np_wr`` high
writes ``cfg_np_data`` to entry ``cfg_np_idx[3:0]``. Indices 9 to 15 and bits
31:4 of the index are ignored.

The fields of a pattern entry are listed in the following table.

======= ====== ================================================================
Bits    Field  Meaning
======= ====== ================================================================
7:0     P1     First predictor tap, signed, LSB 1/64
15:8    P2     Second predictor tap, signed, LSB 1/64
23:16   B      Bias, unsigned, in metric units
======= ====== ================================================================

The fields of entry 8 are listed in the following table.

======= ====== ================================================================
Bits    Field  Meaning
======= ====== ================================================================
2:0     K      Error shift, 0 to 7
6:4     R      LLR shift, 0 to 7
======= ====== ================================================================

Bits not listed are ignored. After reset the table holds the values in the
following table, which were trained on the nominal channel of the test plan
(density 2.0, 2% jitter, 24 dB, target gpr3) by ``make sdet-table``. Each
pattern's predictor is a least-squares fit of its noise on the noise of the two
bauds before, and its bias grows with the log of its residual deviation. R is the
shift that fails the fewest sectors at 21 dB, near the sector failure rate of
1e-2, with the decoder's four local iterations. With these values the detector
gives about 5% more bit errors at 21 dB than a floating-point detector with the
same predictors on the same samples, against 50% more for a table without
predictors at R = 3. Firmware loads another table for another channel.

======= ============ ====== ====== ======
Entry   NP_DATA      P1     P2     B
======= ============ ====== ====== ======
0       0x19F00A     10     -16    25
1       0x01EA02     2      -22    1
2       0x01ED00     0      -19    1
3       0x07E7FE     -2     -25    7
4       0x0BE7FF     -1     -25    11
5       0x00ECFF     -1     -20    0
6       0x00EA01     1      -22    0
7       0x15EF08     8      -17    21
8       0x000070     K = 0, R = 7
======= ============ ====== ====== ======

One natural-log unit is ``2 s^2`` metric units for a residual deviation ``s``
in sample codes, and an LLR code is ``2^R`` metric units. With the trained
deviations of about 11 codes at 24 dB, R = 7 gives 1.9 LLR codes per
natural-log unit there and about 3.8 at 21 dB, where the noise power is about twice as
large. R = 6 gives twice these scales, and near the 1e-2 failure rate the clamp
at 31 then cuts so many channel LLRs and priors that 91 of 255 sectors at 21 dB
fail after one decoder pass, against 18 at R = 7 (``make sdet-table``).

Where the noise deviation exceeds about 16 sample codes, K should be at least 1,
because the error clamp at 63 units otherwise cuts into the noise, and R should
grow with the noise power to keep the LLRs out of saturation.

The table and ``eq_tgt`` are latched in the cycle that carries ``pk_sof``, and
the latched values serve the whole fragment, however many fragments are in
flight. A write in that same cycle applies from the next fragment.

Trellis and branch metric
=========================

Bauds of a fragment are numbered ``n = 0`` to ``N-1`` from the first baud of
the ``pk_sof`` group, in lane order. ``y[n]`` is the sample, ``b[n]`` the NRZ
bit (1 for +1) and ``a[n] = 2*b[n] - 1``.

The state after baud ``n`` is ``s = b[n] + 2*b[n-1] + 4*b[n-2] + 8*b[n-3]``. The
branch into baud ``n`` carries the index
``j = b[n] + 2*b[n-1] + 4*b[n-2] + 8*b[n-3] + 16*b[n-4]``. It leaves state
``j >> 1`` and enters state ``j mod 16``. Its pattern is ``p = j mod 8``.

From the bits of branch ``j`` and the target ``g0``, ``g1``, ``g2`` latched for
the fragment, the ideal samples are

::

   d0 = g0*a[n]   + g1*a[n-1] + g2*a[n-2]
   d1 = g0*a[n-1] + g1*a[n-2] + g2*a[n-3]
   d2 = g0*a[n-2] + g1*a[n-3] + g2*a[n-4]

and the whitened error and its scaled value are

::

   E = 64*(y[n] - d0) - P1[p]*(y[n-1] - d1) - P2[p]*(y[n-2] - d2)
   e = clamp(round_(6+K)(E), 63)

Baud ``n`` is clean when bauds ``n``, ``n-1`` and ``n-2`` all belong to the
fragment and none of them is erased. The branch metric is

::

   gamma[n][j] = e*e + B[p] + c(j mod 2)      when baud n is clean
   gamma[n][j] = c(j mod 2)                   otherwise

where ``c`` is the prior cost of the bit. With ``lam`` the prior LLR of baud
``n``, ``c(0) = lam * 2^R`` and ``c(1) = 0`` when ``lam >= 0``, and ``c(0) = 0``
and ``c(1) = -lam * 2^R`` when ``lam < 0``. The prior value -32 is used as it
is. For a position outside the fragment (``n < 0`` or ``n >= N``) every branch
metric is zero, prior included.

Windows and recursions
======================

Window ``k`` holds bauds ``32k`` to ``32k+31`` of the fragment (fewer in the
last window). Its LLRs come from its own forward and backward recursions, and
nothing carries over between windows.

The forward recursion starts with all 16 state metrics zero before baud
``32k-32`` and runs up to baud ``32k+31``:

::

   alpha[32k-33][s] = 0
   alpha[m][s] = min over j with (j mod 16) = s of  alpha[m-1][j >> 1] + gamma[m][j]

The backward recursion starts with all metrics zero after baud ``32k+63`` and
runs down to baud ``32k``:

::

   beta[32k+63][s] = 0
   beta[m-1][s] = min over j with (j >> 1) = s of  gamma[m][j] + beta[m][j mod 16]

Because positions outside the fragment have zero branch metrics, window 0
starts its forward recursion at baud 0 with uniform metrics, and the last
windows start their backward recursion at baud ``N-1`` with uniform metrics.
The warm-up spans are therefore 32 bauds wherever the fragment allows, and
shorter at its edges. The start state of a fragment is unknown, and so is the
state after its end.

LLR output
==========

For a baud ``n`` of window ``k`` the a-posteriori difference is

::

   T[j]  = alpha[n-1][j >> 1] + gamma[n][j] + beta[n][j mod 16]
   L     = min over even j of T[j]  -  min over odd j of T[j]
   X     = L - lam * 2^R
   llr   = clamp(round_R(X), 31)

``X`` is the extrinsic part, because the prior cost of baud ``n`` enters every
even or every odd branch of that step equally. The LLR of an erased baud is
zero. LLRs of lanes at or above ``sd_cnt`` are zero. A positive LLR favours a 1.

Widths
======

The ranges below follow from the formulas, and no intermediate value of the
detector saturates except ``e`` and the output. The metric widths are listed in
the following table.

===================== ====== ===================================================
Quantity              Bits   Range or rule
===================== ====== ===================================================
y[n]                  8      -128 to 127
d0, d1, d2            10     -384 to 384
E                     19     signed
e                     7      -63 to 63
e*e                   12     0 to 3,969
Prior cost            13     0 to 4,096
gamma                 14     0 to 8,320
alpha, beta           17     modulo 2^17
T (normalized)        18     signed
L                     19     signed
X                     19     signed
llr                   6      -31 to 31
===================== ====== ===================================================

State metrics are kept modulo ``2^17`` and compared through the sign of their
17-bit difference. Because every state reaches every other in four steps, the
metrics of one step lie within ``4 * 8,320 = 33,280`` of each other, and two
candidates of a compare lie within 41,600, below ``2^16``. For the LLR the
forward and backward metrics are taken relative to their state 0 before they
are added. The result is exactly that of unbounded integer arithmetic, so a
reference model may use plain 64-bit integers without normalization.

Engines and timing
==================

Schedule
--------

Windows are numbered across fragments from 0 after reset, and window ``w``
goes to engine ``w mod 8``. Each engine takes its number as an input tied at its
instance, not as a parameter, so the eight engines are one design and one
layout serves them all. The first window of a fragment takes the number
after the last window of the previous fragment. Window ``k`` of a fragment is dispatched in
the cycle whose group completes baud ``32k+63``, or in the ``pk_eof`` cycle if
the fragment ends first, so up to two windows are dispatched in one cycle.
An engine starts a window two cycles after its dispatch, or 32 cycles after its
previous start if that is later.

An engine copies the set of the window's fragment (table, shifts and the 32
branch constants formed from the target) in the second to fourth cycles after
the dispatch, and the copy moves with the window from its queue through the
three recursions. A fragment's windows are dispatched between its ``pk_sof``
and ``pk_eof`` cycles, and the next ``pk_sof`` comes at least four cycles after
``pk_eof``, so the fragment's set is still the latest one while it is copied.

With the engine's start in cycle ``t``, its four recursions run as listed in the
following table. Each reads its bauds four cycles ahead of its add-compare-select
step, to form the branch metrics in a pipeline.

=================== ================================ ==============================
Recursion           Bauds, in step order             Cycles of its reads
=================== ================================ ==============================
Backward warm-up    32k+63 down to 32k+32            t to t+31
Backward            32k+31 down to 32k               t+32 to t+63
Forward warm-up     32k-32 up to 32k-1               t+32 to t+63
Forward with LLRs   32k up to 32k+31                 t+64 to t+95
=================== ================================ ==============================

The backward recursion stores its metrics in a RAM of two window halves, and
the forward recursion reads them back in rising order, so the LLRs leave each
engine in baud order. The LLR of baud ``32k+i`` can be read from the engine's
output buffer ``73+i`` cycles after the start.

The branch metrics of a step are formed in four pipeline stages, which read
P1, P2 and K in the second stage, the branch constants and R in the third and
the bias in the fourth. When a recursion hands its window on, each field group
of its copy is replaced one, two or three cycles later, at the stage that reads
it, so the last step of a window and the first step of the next use their own
sets. The LLR stage reads no field of a copy. R and the prior of a step travel
with its branch metrics, and its LLR is formed eight cycles after its read.
The last LLRs of a window are therefore scaled with its own R, although the
next window on the engine, which may belong to another fragment, has then
begun its forward recursion.

Each engine keeps the bauds of its windows in three register arrays (the
window, the 32 bauds before it and the 32 bauds after it, each with the two
bauds ahead of it for the predictor history) and its LLRs in a fourth. The
backward metrics go through the one-read one-write RAM wrapper. The storage of
one engine is listed in the following table.

=================== ============================== ================= =========
Store               Content                        Words x bits      Kind
=================== ============================== ================= =========
Window bauds        4 windows of 32 and 2 bauds    128 x 15, 8 x 15  registers
Bauds before        4 windows of 32 and 2 bauds    128 x 15, 8 x 15  registers
Bauds after         2 windows of 32 and 2 bauds    64 x 15, 4 x 15   registers
Backward metrics    2 windows of 32 steps          64 x 272          RAM
LLRs                4 windows of 32 LLRs           128 x 6           registers
Window sets         Queued window and 3 recursions 4 x 806           registers
=================== ============================== ================= =========

A stored baud holds its sample, its erasure flag and its prior. The two bauds
before a fragment's first baud are stored as erased.

The window bauds, the bauds before and the LLRs are kept for four windows,
indexed by bits 4:3 of the window number, so window ``w+32`` takes their
entries of window ``w``. The bauds after are kept for two windows, indexed by
bit 3, so window ``w+16`` takes those of window ``w``. Neither meets a window
still in use. An engine starts window ``w`` no later than one cycle after the
first group of window ``w+2``, and windows enter at most one every four cycles.

* The backward warm-up of window ``w`` reads the bauds after for the last time
  no later than 32 cycles after the first group of window ``w+2``. Window
  ``w+16`` first writes them with its own last group, which holds the two bauds
  ahead of its bauds after, at least 60 cycles after that first group. The
  margin is therefore at least 28 cycles, and the large build reaches exactly
  28 with fragments at full rate.
* The recursions read the other stores for 96 cycles from the start. Window
  ``w+32`` enters at least 120 cycles after the first group of window ``w+2``
  and writes its first LLR more than 190 cycles after the last group of window
  ``w``, whose LLRs have left by then. In the small build, window ``w+32`` can
  enter while LLRs of window ``w`` still wait for the output stage.

Latency
-------

The LLR group of a packed group leaves exactly LAT cycles after it: the packed
group in cycle ``u`` gives ``sd_vld``, ``sd_cnt``, ``sd_sof`` and ``sd_eof`` equal
to ``pk_vld``, ``pk_cnt``, ``pk_sof`` and ``pk_eof`` of cycle ``u``, in cycle
``u + LAT``, with the LLRs of its bauds. The latency is listed in the following
table.

======= ====== ===========================================================
LANES   LAT    Latest engine start after the window's first group
======= ====== ===========================================================
8       128    26 cycles
4       148    50 cycles
======= ====== ===========================================================

Stream conditions
-----------------

The fixed latency holds when every engine starts within the bound of the table
above. The packed stream meets it when it keeps to the following conditions.
A full-length fragment at a legal ratio, where a group arrives about every
other cycle or faster, keeps the first two. Every fragment, one cut short by the
read gate included, must keep the third.

* every group of a fragment carries ``LANES`` bauds, except the ``pk_eof``
  group, which carries 1 to ``LANES``,
* groups of a fragment are at most three cycles apart,
* every fragment ends with a ``pk_eof`` group, the next ``pk_sof`` group comes
  at least four cycles after it, and no group arrives outside a fragment.

The number of fragments in flight is not limited. A fragment may be a single
group, and a ``pk_sof`` group may come four cycles after every ``pk_eof``.
Windows then enter at most one every four cycles, which the eight engines
sustain.

The iterative instance takes its packed stream from the sector buffer's
iterative detector feed (Kokopu-RDC Sector Buffer, section "Iterative detector
feed"). The feed keeps these conditions as long as its column reads are granted
in time, and it presents stored fragments of any length, so a sector cut short by
the read gate is detected again over the bauds that were stored. Both instances
are written through the same table port, so they hold the same table.

The checkers bound to the unit assert each condition and the following
invariants:

* no window is dispatched to an engine whose queue of one is full,
* no ``pk_sof`` group arrives in the three cycles after a dispatch, while the
  engine copies the set,
* no window store is written over a dispatched window before the recursion
  that reads it has ended,
* every branch-metric stage of every recursion reads the set that its window
  copied, and every LLR is scaled with the R of its window,
* no window ``w`` is dispatched before the last LLR of window ``w-32`` has
  been formed,
* every LLR group has been written by its engine before the output stage
  reads it, and no LLR of a window's bauds is written over before the output
  stage has taken it.

Reset
-----

A reset returns the table to its reset contents and drops every group in
flight, so no LLR group leaves for a group that entered before the reset. A
group or a table write in the first cycle after the reset is taken.
