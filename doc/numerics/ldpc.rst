======================================
Kokopu-RDC LDPC Decoder (kkp_ldpc)
======================================

.. sectnum::

Design
======

The decoder corrects one sector per pass. It loads the sector's 96 channel LLR
columns from the sector buffer, runs layered normalized min-sum over the ten block
rows of the code, one circulant per cycle with all 384 check rows of a block row in
parallel, and stops as soon as an on-the-fly syndrome rule proves that the hard
decisions form a codeword. It then writes the descrambled information columns back
with a CRC-32 verdict. A pass that is not stopped runs all its local iterations,
also writes extrinsic LLRs for the iterative soft detector (unless it is the
sector's final pass) and counts the unsatisfied checks of its final hard decisions.
It has converged when that count is zero and failed otherwise.

Each APP column is stored rotated by the shift of the last layer that wrote it, and
a register per column holds that rotation. A read rotates the column by the
difference between the reading layer's shift and the stored rotation, so one
two-stage rotator serves every read and the write-back needs none. The stores are
listed in the following table. All of them are one-read one-write RAMs behind the
common wrapper.

===================== ============ ======= =============================================
Store                 Word (bits)  Words   Content
===================== ============ ======= =============================================
APP                   3,072        96      One column of 384 APPs
Variable-message FIFO 3,456        64      v and the hard decision of each row of an edge
Check-message signs   384          279     Sign of each edge's check messages
Check-message minima  5,760        10      N1, N2 and idx of each row of a layer
===================== ============ ======= =============================================

Code
====

Base matrix
-----------

The code is quasi-cyclic with circulant size Z = 384. Its parity-check matrix H has
10 block rows and 96 block columns. Each block is either zero or a circulant
permutation matrix given by its shift s (0 to 383). The codeword has 36,864 bits,
column ``c`` holding codeword bits ``384c`` to ``384c + 383``. Columns 0 to 85 are
information and columns 86 to 95 are parity.

The structure rules are listed in the following table.

==================== ==============================================================
Rule                 Value
==================== ==============================================================
Information columns  0 to 85, weight 3
Parity column 86     Weight 3, shifts a, 0, a in block rows 0, 5, 9
Parity column 86+j   j = 1 to 9, shift 0 in block rows j-1 and j
Adjacent rows        No information column in two cyclically adjacent block rows
                     (rows 9 and 0 count as adjacent)
4-cycles             None
Row degrees          27 to 29 (28, 27, 28, 27, 28, 27, 28, 28, 29, 29 for rows 0 to 9)
Circulants           279
Shift a              311
==================== ==============================================================

The shifts are a generated constant table. The generator
(``rtl/ldpc/gen/kkp_ldpc_gen.py``, fixed seed) builds the matrix, fixes the edge
order of every block row, checks every rule above and the decoder hazards of
section 4.4, and writes the same table twice: ``rtl/ldpc/kkp_ldpc_tab.vh`` for the
RTL and ``dv/model/kkp_ldpc_code.h`` for the C model. ``kkp_ldpc_base[r][c]`` in
the C header is the shift of block (r, c), or -1 for a zero block. The RTL table
holds the edges in decoding order (``KKP_LDPC_EDGES``) and, for the encoder, each
column's blocks in row order (``KKP_LDPC_COLTAB``).

Shift convention
----------------

A block with shift s connects check row ``m`` of its block row to bit
``(m + s) mod 384`` of its column. For a column vector ``x`` of 384 bits or values,
``P^s x`` is the vector whose element ``m`` is ``x[(m + s) mod 384]``, so the check
rows of block row r compute ``sum over c of P^s(r,c) x_c`` (modulo 2). The shift
therefore rotates a column towards lower element indices.

Encoding
--------

The information columns ``u_0`` to ``u_85`` are the scrambled information bits of
the Kokopu-RDC Interface Specification, "Codeword and information layout", and are
recorded unchanged as codeword columns 0 to 85. With ``lambda_r`` the sum over the
information columns of ``P^s(r,c) u_c`` and ``p_j`` the codeword column 86+j, the
parity columns follow in this order:

1. ``p_0`` is the sum of ``lambda_0`` to ``lambda_9``.
2. ``p_1 = lambda_0 + P^a p_0``.
3. ``p_(j+1) = lambda_j + p_j`` for j = 1 to 8, with ``p_0`` added as well for j = 5.

Block row 9 is then satisfied without being used.

Edge order
----------

The decoder processes block rows as layers in the order 0 to 9, and within each
layer the edges (non-zero blocks) in the generated order, which is listed in
``kkp_ldpc_edge_col`` and ``kkp_ldpc_edge_shift`` of the C header with
``kkp_ldpc_layer_start`` marking each layer's first edge. An edge's position ``e``
in its layer counts from 0. The order places the parity column shared with the next
layer first and the one shared with the previous layer last, and orders information
columns shared with the layer two ahead before those shared with the layer two
behind. The arithmetic of a layer does not depend on the order of its edges, so a
model may process them in any order.

Numbers
=======

Channel LLRs
------------

A channel LLR is 6 bits, signed two's complement (-32 to 31), and a positive value
favours a 1. LLR ``r`` of a column is at ``dl_data[6r +: 6]`` and belongs to
codeword bit ``384c + r``. A zero LLR is an erasure.

Quantities
----------

The decoder's quantities are listed in the following table. Every clamp is to the
symmetric range shown.

================= ======== ================= ===========================================
Quantity          Bits     Range             Meaning
================= ======== ================= ===========================================
APP               8 signed -127 to 127       A posteriori LLR of a codeword bit (-32 to
                                             31 straight after the load)
s                 3        0 to 4            Extrinsic scaling shift of the pass
v                 8 signed -127 to 127       Variable-to-check message
m                 5        0 to 31           ``min(|v|, 31)``
min1, min2        5        0 to 31           Smallest and second smallest m of a row
idx               5        0 to 28           Edge position of min1
N1, N2            5        0 to 23           Normalized min1 and min2
check message     6 signed -23 to 23         Check-to-variable message
ext               6 signed -31 to 31         Extrinsic LLR
================= ======== ================= ===========================================

The hard decision of a value ``x`` is ``h(x) = 1`` when ``x >= 0`` and 0 otherwise.
The same test on a variable message gives its vote ``q(v)``. A zero APP therefore
decides 1, and a fully erased sector never satisfies the syndrome, because rows of
odd degree fail on the all-ones word.

Normalization
-------------

The normalization factor is 3/4 with rounding half up:
``N(x) = floor((3x + 2) / 4)``, which maps 0 to 31 onto 0 to 23.

Layer update
============

Load
----

At the start of a pass every APP is set to the value that the load of its column
returns, sign-extended. That value is the slot's channel LLR or, in a pass that
combines stored reads, their combination (Kokopu-RDC Numerics: Sector Buffer,
section "Combination"). The decoder treats every 6-bit word alike. The layer
states of section 4.3 hold nothing from earlier passes.

Edge processing
---------------

Layer ``l`` has degree ``d`` and edges ``e = 0`` to ``d-1``, edge ``e`` joining
column ``c_e`` with shift ``s_e``. The rows ``m = 0`` to 383 of the layer are
independent. For each row and each edge in order:

1. The aligned APP is ``a_e = APP[c_e][(m + s_e) mod 384]``.
2. The old check message ``r_e`` is 0 in the first local iteration of the pass.
   Later it is ``N2`` when ``e`` equals the stored ``idx`` and ``N1`` otherwise,
   negated when the stored sign of the edge is set. All three come from this layer's
   state of the previous local iteration.
3. ``v_e = clamp(a_e - r_e)``, ``m_e = min(|v_e|, 31)``, ``q_e = q(v_e)`` and
   ``h_e = h(a_e)``.

After the layer's last edge, min finding runs over the edges in order from
``min1 = min2 = 31`` and ``idx = 0``. An edge with ``m_e < min1`` moves min1 to
min2 and becomes min1 with ``idx = e``, and otherwise an edge with ``m_e < min2``
becomes min2. The row also forms the parity ``P`` of all ``q_e`` and the parity
``S`` of all ``h_e``.

Write-back
----------

Each edge then receives the new message. Its magnitude is ``N(min2)`` for
``e = idx`` and ``N(min1)`` otherwise. It is positive when ``P XOR q_e`` is 1 (the
other edges' votes have odd parity, so they favour a 1) and negative when it is 0.
The new APP is ``APP[c_e][(m + s_e) mod 384] = clamp(v_e + message)``. The layer
state stored for the next local iteration is ``N1 = N(min1)``, ``N2 = N(min2)``,
``idx`` and, for every edge, the sign of its new message (set when negative). A
zero message is stored with its sign as computed.

Within a layer every edge's ``v_e`` is formed from the APP before the layer's
write-back. Every layer sees every earlier layer's write-back, so the result is that
of strictly sequential layered decoding.

Pipeline hazards
----------------

The pipeline overlaps layers, and a column can be read by one layer while an earlier
layer has still to write it. The generator places edges so that, for the real
pipeline depth and the write slip of section 8.3, every write of a column lands
before the next read of it, and it fails when this does not hold. The decoder
asserts in its checker that no APP read hits a column with a write pending.

Stop rule
=========

Clean layers
------------

Two flags are formed for each layer processed, counted across local iterations:

* ``S_flag`` is set when ``S`` is 1 in any row, that is when any check of the layer
  fails on the hard decisions of the aligned APPs it read.
* ``C_flag`` is set when any write-back of the layer changes a hard decision, that is
  when ``h`` of the new APP differs from ``h_e`` of the value it replaces.

A layer is clean when both flags are clear. A count ``K`` starts at 0 with the pass,
becomes ``K + 1`` after a clean layer and 0 after any other. When ``K`` reaches 10,
the pass stops after that layer and has converged. The layers counted read every
column after the last change of its hard decision, so every check was evaluated on
the final hard decisions and a stop is taken only on a codeword.

Local iterations
----------------

A local iteration is one pass over layers 0 to 9. A pass runs at most ``dj_iters``
local iterations (a value of 0 runs one). The iterations used are the number of the
local iteration that holds the stopping layer, counted from 1, so a stop after
layer 0 of the second local iteration reports 2. A pass that reaches the end of its
last local iteration without a stop reports ``dj_iters`` (1 for 0). It has converged
when its final hard decisions satisfy every check (section 6.2) and failed
otherwise. Such a pass can end on a codeword, because the rule needs ten clean
layers after the last change of a hard decision.

Pass results
============

Hard decisions, descrambling and CRC
------------------------------------

The final hard decisions are ``h`` of the APPs after the stopping layer's write-back,
or after the last layer of a pass that was not stopped. Information bit ``i`` (0 to
33,023) is the hard decision of codeword bit ``i`` exclusive-ORed with the scrambler
bit ``s[i]`` of the Kokopu-RDC Interface Specification, "Codeword and information
layout", and column ``c`` of them is written as ``dw_data`` with bit ``r`` the
information bit ``384c + r``.

The CRC is computed as the same section describes over information bits 0 to
32,767, with the register set to the complement of ``dj_lba``, and compared with
the received CRC, whose bit ``31 - j`` is information bit ``32,768 + j``.
``dj_crc_ok`` is set when they are equal. The 224 pad bits are not checked.

Unsatisfied checks
------------------

The unsatisfied-check count of a pass that was not stopped is the number of the
3,840 checks that fail on the final hard decisions. A stopped pass reports 0. A
pass that was not stopped has converged when its count is 0, so a failed pass
always reports at least one unsatisfied check.

Extrinsic LLRs
--------------

After a pass with ``dj_final`` low that was not stopped, the decoder writes an
extrinsic LLR for every codeword bit:

``ext = clamp((APP << s) - L)`` to -31 to 31,

with the final APP, the pass's ``dj_shift`` as s and L the slot's own channel LLR
of the same bit, in the layout of ``dl_data``. L is read again during the
write-out by requests with ``dl_own`` high, so it is the slot's own LLR even when
the load of a combining pass returned another value. The loads of such a pass
carry the sum of the combined reads divided by 2^s, and the shift restores the
scale of the sum before the read's own LLR is taken off. With s = 0 the rule is
``clamp(APP - L)``. The write-out comes ahead of the unsatisfied-check count, so
it is also made for a pass that turns out to have converged. Those LLRs are never
read, because a converged sector is final.

The decoder saturates ``APP << s`` to -64 to 63 before it subtracts L. Any value
beyond that range gives the same clamped result, because L lies in -32 to 31, so
the subtractor is no wider than without the shift.

Result fields
-------------

The pass result is given with ``dj_done`` in the fields listed in the following
table.

=============== ====== ==========================================================
Field           Bits   Value
=============== ====== ==========================================================
dj_ok           1      The syndrome is satisfied: the stop rule stopped the pass,
                       or its final hard decisions satisfy every check, section 5.2
dj_crc_ok       1      The CRC of the decoded information matches, section 6.1
dj_unsat        12     Unsatisfied checks, section 6.2 (0 when dj_ok is set)
dj_iters_used   4      Local iterations used, section 5.2
=============== ====== ==========================================================

Job interface
=============

Ports
-----

The ports of ``kkp_ldpc`` are listed in the following table. Every port is
synchronous to ``clk``, and ``rst_n`` is the synchronized active-low reset.

=============== ====== ====== ============================================================
Port            Dir    Width  Use
=============== ====== ====== ============================================================
dj_start        in     1      Start a pass (one cycle)
dj_slot         in     2      Slot of the pass (not used by the decoder)
dj_lba          in     32     LBA of the sector, low 32 bits
dj_iters        in     4      Maximum local iterations
dj_final        in     1      Final pass, no extrinsic write-out
dj_shift        in     3      Extrinsic scaling shift s, 0 to 4 (section 6.3, asserted)
dj_abort        in     1      End the running pass at once
dj_done         out    1      Pass complete, result valid (one cycle)
dj_ok           out    1      Result field, section 6.4
dj_crc_ok       out    1      Result field
dj_unsat        out    12     Result field
dj_iters_used   out    4      Result field
dl_req          out    1      LLR column request
dl_col          out    7      Requested column
dl_own          out    1      Valid with dl_req: high for a write-out re-read of the
                              slot's own column, low for a load
dl_gnt          in     1      Ready: a request is taken with dl_req
dl_vld          in     1      Requested column returned
dl_data         in     2304   Channel LLRs, row ``r`` at ``[6r +: 6]``
dw_vld          out    1      Decoded information column valid
dw_col          out    7      Column, 0 to 85
dw_data         out    384    Information bits, row ``r`` at bit ``r``
dw_rdy          in     1      Decoded column taken
dx_vld          out    1      Extrinsic column valid
dx_col          out    7      Column, 0 to 95
dx_data         out    2304   Extrinsic LLRs, row ``r`` at ``[6r +: 6]``
dx_rdy          in     1      Extrinsic column taken
=============== ====== ====== ============================================================

Start and end
-------------

A pass starts in a cycle with ``dj_start`` high while no pass is running, and the
arguments are taken in that cycle. A pass runs from the cycle after its start up to
its ``dj_done``, which is high for one cycle with the result fields valid. A start is
also taken in the cycle of ``dj_done``, and together with ``dj_abort``. A start
while a pass runs without an abort is an error (asserted).

LLR column reads
----------------

``dl_req``, ``dl_col`` and ``dl_own`` are held until taken in a cycle with
``dl_gnt`` high. The decoder requests columns 0 to 95 in order at the start of a
pass with ``dl_own`` low (the loads), and again after a pass with ``dj_final`` low
that was not stopped with ``dl_own`` high, to form the extrinsic LLRs. The sector
buffer returns each taken request's column with ``dl_vld`` exactly three cycles
after its grant. The decoder itself needs only that returns come in request order,
one or more cycles after the grant, and it accepts a return in every cycle.
During the load the number of requests outstanding is not limited. During the
extrinsic write-out the decoder holds at most 16 columns between request and
``dx`` handshake, which covers the loop from grant to ``dx`` handshake, so the
return latency does not slow the write-out.

Write-out
---------

Decoded columns leave on ``dw`` in order 0 to 85, and extrinsic columns on ``dx`` in
order 0 to 95, each held until its ready is high. A stopped pass and a final pass
write only ``dw``. A pass with ``dj_final`` low that was not stopped writes both,
the two streams interleaved and each in its own order. The unsatisfied-check sweep
of a pass that was not stopped follows the write-out, and ``dj_done`` comes after
the last handshake on either stream.

Abort
-----

``dj_abort`` in a cycle of a running pass ends it in that cycle, without
``dj_done``. Handshakes on ``dl``, ``dw`` and ``dx`` in that cycle take effect, and
none follows until a new pass. Every request taken before or in the abort cycle
still owes its return, and the decoder drops those returns ahead of any for a new
pass. An abort during the write-out leaves the columns already handed over in the
sector buffer, so extrinsic LLRs may already have replaced channel LLRs. An abort in
a cycle without a running pass, including the cycle of ``dj_done``, has no effect.

Cycle counts
============

Load time
---------

The first request is raised in the cycle after ``dj_start``. Each returned column is
written to the APP store in the cycle after its ``dl_vld``, and the first read of
layer 0 is issued 4 cycles after the last column's ``dl_vld``. With a request taken
in every cycle and data returned three cycles after its grant, the first read comes
103 cycles after the ``dj_start`` cycle. Each further cycle of return latency adds
one cycle.

Local iteration
---------------

One edge read is issued in every cycle, so a local iteration takes 279 cycles, and
the next iteration's reads follow without a gap.

Layer pipeline
--------------

The fixed pipeline delays are listed in the following table. ``R`` is the cycle in
which an edge's APP read is issued.

================================================ ==========================
Step                                             Cycle
================================================ ==========================
Check-message store read                         R + 2
Variable message formed, written to the FIFO     R + 3, R + 4
Min finding of the edge                          R + 4
Earliest write-back start of a layer             last read of the layer + 5
APP write of an edge                             its FIFO read + 2
================================================ ==========================

A layer's write-back starts at the later of its earliest start and the cycle after
the previous layer's last FIFO read, so when the degree falls from one layer to the
next the writes slip by up to 2 cycles and the single write port is never asked
twice. In a pass that runs all its local iterations, the last APP write comes 35
cycles after the last read.

Pass end
--------

The cycles from the last APP write of a pass to its ``dj_done`` are listed in the
following table, for a sector buffer that grants every request, returns data three
cycles after the grant and holds both ready signals high.

================================================ ==========================
Step                                             Cycles
================================================ ==========================
Last APP write to the first ``dw`` handshake     8
Last APP write to the first ``dx`` handshake     12
Decoded columns, one per cycle                   86
Extrinsic columns, one per cycle                 96
Last ``dx`` handshake to the sweep start         2
Sweep start to ``dj_done``                       288 (279 reads and 9)
Last handshake of a stopped pass to dj_done      2
================================================ ==========================

A stopped pass thus ends 95 cycles after its stopping layer's last write, and a
pass that was not stopped, with extrinsic write-out, 397 cycles after its last
write. A slower sector buffer lengthens only the write-out.

Against a return latency of two cycles, the third cycle lengthens the load by one
cycle (102 to 103 from ``dj_start`` to the first read) and delays the first ``dx``
handshake by one cycle (11 to 12 after the last APP write). A pass with extrinsic
write-out is therefore two cycles longer and any other pass one cycle longer. The
decoded columns, the rate of the extrinsic columns, the drain and the sweep do not
change.

Write-out rate
--------------

The cycles from the first to the last ``dx`` handshake of a pass's 96 extrinsic
columns under the port rules of the sector buffer are listed in the following
table. The figures are the same at a return latency of two and of three cycles.

=========================================================== ==========
Port rule                                                   Cycles
=========================================================== ==========
Every grant and ready high                                  96
Slot port alone: each ``dx`` write takes the next cycle     186
Port round of four cycles shared with the detector feed     381 (95 x 4 + 1)
=========================================================== ==========

Every figure of this section is measured by ``make test-ldpc_dec``. The test
fails when the load time or a step of the pass-end table differs from these
figures, when the extrinsic columns of the round take more than 381 cycles, or
when either port rule gives a slower write-out at three cycles than at two.

Register fields
===============

The decoder uses the fields of the DEC_CFG register (``cfg_dec_cfg``) listed in
the following table. The sector buffer drives the iters field on ``dj_iters``. The
register resets to 4 local iterations per pass.

====== ============= ==================================================
Bits   Field         Use
====== ============= ==================================================
3:0    iters         Maximum local iterations of a pass (0 runs one)
31:4   reserved      No effect on the decoder
====== ============= ==================================================
