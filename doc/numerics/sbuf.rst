==========================================
Kokopu-RDC Sector Buffer (kkp_sbuf)
==========================================

.. sectnum::

Design
======

The sector buffer holds every read sector from the start of its capture to the end
of its release. Each sector takes one slot, which holds its equalized samples, its
channel LLRs at their codeword positions, the decoder's descrambled information
bits and a descriptor. The capture side takes the packed stream, the LLR stream and
the sync events without ever holding them off. A job server runs the LDPC decoder
on captured sectors, and the release side sends each sector to the formatter as 512
beats of 64 bits followed by one status word, in command order.

A scheduler runs global iterations on every captured sector up to its zone's
budget. Global iteration 1 is the streaming soft detector's LLRs followed by a
decoder pass, and every later one is a pass of the iterative soft detector
(through ``kkp_sbuf_itd``) followed by a decoder pass. The decoder serves the
oldest ready sector and abandons a younger sector's pass for it. The iterative
detector serves the oldest sector only. Every pass must fit before the sector's
deadline, which is counted in cycles from the sector's last sample.

The build parameters are listed in the following table.

========== ===== ===== ==========================================================
Parameter  Small Large Meaning
========== ===== ===== ==========================================================
LANES      4     8     Bauds per packed group and LLRs per LLR-stream cycle
SLOTS      2     4     Sectors held at once
========== ===== ===== ==========================================================

Every signal is synchronous to ``clk``. ``rst_n`` is the synchronized active-low
reset, and the units that drive the packed stream, the LLR stream and the sync
events are reset with the sector buffer. While it is low every queue is empty,
every slot is free, and ``ctl_fd_rdy``, ``dj_start``, ``dj_abort``, ``dl_gnt``,
``dl_vld``, ``dw_rdy``, ``dx_rdy``, ``it_pk_vld``, ``m_rdata_tvalid`` and
``sb_stat_vld`` are low.
``ctl_fd_rdy`` stays low in the first cycle after reset, so a descriptor presented
then is taken one cycle later. Slot RAM contents are not reset. They are never read
before they are written, apart from the LLR columns of section 5.4.

Ports
=====

The ports of ``kkp_sbuf`` are listed in the following table. Lane ``l`` of a lane
bus is at ``[l*W +: W]``, lane 0 first.

================== ====== ============== ===================================================
Port               Dir    Width          Use
================== ====== ============== ===================================================
clk                in     1              Clock
rst_n              in     1              Reset, active low
pk_vld             in     1              Packed group valid
pk_cnt             in     4              Bauds in the group (LANES except a fragment's last)
pk_smp             in     LANES*8        Equalized samples, signed
pk_era             in     LANES          Erasure flags
pk_sof             in     1              First group of a fragment
pk_eof             in     1              Last group of a fragment
eq_tgt             in     24             Target in force (g0 in the low byte)
sm_align           in     1              Alignment of the current fragment known
sm_align_idx       in     16             Baud index of the fragment's data bit 0
sm_align_rec       in     1              Alignment taken from SM2
sm_fail            in     1              Both marks missed
sd_vld             in     1              LLR group valid
sd_cnt             in     4              LLRs in the group
sd_llr             in     LANES*6        LLRs, signed, positive favours 1
sd_sof             in     1              First LLR group of a fragment
sd_eof             in     1              Last LLR group of a fragment
ctl_rd_gate        in     1              Read gate as driven to the read path
ctl_fd_vld         in     1              Descriptor valid
ctl_fd_rdy         out    1              Descriptor ready
ctl_fd_data        in     80             Descriptor
ctl_zone           in     256            Zone entry of the active command, step in bits 23:0
cfg_dec_cfg        in     32             Decoder configuration register
dj_start           out    1              Start a decoder pass (pulse)
dj_slot            out    2              Slot of the pass
dj_lba             out    32             LBA of the sector
dj_iters           out    4              Local iterations of the pass
dj_final           out    1              Final pass, no extrinsic write-out
dj_shift           out    3              Shift ``s`` of a combining pass, 0 otherwise
dj_abort           out    1              End the pass at once (pulse)
dj_done            in     1              Pass complete (pulse)
dj_ok              in     1              Syndrome satisfied
dj_crc_ok          in     1              CRC passed
dj_unsat           in     12             Unsatisfied checks of the pass's hard decisions
dl_req             in     1              LLR column read request
dl_col             in     7              Column, 0 to 95
dl_own             in     1              Request for the slot's own column (write-out)
dl_gnt             out    1              Request granted
dl_vld             out    1              Column data valid
dl_data            out    2304           Column, row ``r`` at ``[6r +: 6]``
dw_vld             in     1              Decoded column valid
dw_col             in     7              Column, 0 to 85
dw_data            in     384            Descrambled bits, row ``r`` at bit ``r``
dw_rdy             out    1              Decoded column accepted
dx_vld             in     1              Extrinsic column valid
dx_col             in     7              Column, 0 to 95
dx_data            in     2304           Extrinsic LLRs, row ``r`` at ``[6r +: 6]``
dx_rdy             out    1              Extrinsic column accepted
m_rdata_tvalid     out    1              Read data valid
m_rdata_tready     in     1              Read data ready
m_rdata_tdata      out    64             Read data beat
m_rdata_tlast      out    1              Last beat of a sector
sb_stat_vld        out    1              Status word valid
sb_stat_rdy        in     1              Status word ready
sb_stat_data       out    64             Status word
sb_stat_user       out    8              Status user bits, valid with ``sb_stat_vld``
av_clr             in     1              Clear the averaging store (pulse)
av_reads           out    4              Reads in the averaging store
av_lba             out    48             LBA of the averaging store
av_clr_pend        out    1              Store clear pending
it_pk_vld          out    1              Iterative detector input group valid
it_pk_cnt          out    4              Bauds in the group
it_pk_smp          out    LANES*8        Stored equalized samples
it_pk_era          out    LANES          Stored erasure flags
it_pk_sof          out    1              First group of a fragment
it_pk_eof          out    1              Last group of a fragment
it_tgt             out    24             Target snapshot of the sector
it_prior           out    LANES*6        Prior LLRs (decoder extrinsics)
it_sd_vld          in     1              Iterative detector LLR group valid
it_sd_cnt          in     4              LLRs in the group
it_sd_llr          in     LANES*6        Channel LLRs of the iterative pass
it_sd_sof          in     1              First LLR group of a fragment
it_sd_eof          in     1              Last LLR group of a fragment
================== ====== ============== ===================================================

The ``it_*`` ports connect the second soft-detector instance and are driven by
``kkp_sbuf_itd`` (section "Iterative detector feed").

The sector buffer reads one field of the decoder configuration register
(``cfg_dec_cfg``), given in the following table. The other bits belong to the
decoder.

====== ============= =================================================================
Bits   Field         Use
====== ============= =================================================================
3:0    iters         Local iterations of a decoder pass, driven on ``dj_iters``
====== ============= =================================================================

Slots
=====

Regions
-------

Each slot has three RAM regions and a descriptor held in registers. Each region of
each slot is its own RAM, so the clients of different slots never meet. The regions
are listed in the following table.

========= ================ ============= ================== ===========================
Region    Word             Words         RAM                Clients
========= ================ ============= ================== ===========================
Samples   2*LANES bauds    2,344 / 4,688 one port           Sample capture writes
LLR       one column       96            one port           LLR capture and decoder
Decoded   one column       87            one port           Decoder and capture write,
                                                            release reads
========= ================ ============= ================== ===========================

A samples word is 18*LANES bits (144 in the large build, 72 in the small), and the
region has 2,344 words in the large build and 4,688 in the small, which is 37,504
bauds in both. Baud ``j`` of a word holds its sample at ``[9j +: 8]`` and its erasure flag
at bit ``9j + 8``. An LLR word is 2,304 bits and a decoded word 384 bits. Words 0
to 85 of the decoded region hold the information columns, and word 86 holds the
descriptor word of section 4.

Samples region size
-------------------

The samples region holds both fragments of a split sector. A fragment with ``n``
data bits is stored from its first packed baud up to a cap of ``n + 304`` bauds.
The cap is the fragment's recorded length (``n`` plus 128 preamble, 32 SM1, 32 SM2
and 16 postamble bits, 208 in all) plus 64 bauds for the read gate's lead ahead
of the preamble and 32 bauds for timing-recovery drift. Both fragments together
therefore need at most 36,864 + 2 * 304 = 37,472 bauds, and the word rounding of
the second fragment's start adds less than one word, so 37,504 bauds always
suffice. An unsplit sector needs 37,168.

Sample capture
==============

Every fragment that owns a slot stores its packed groups by baud index, which
counts packed bauds from 0 at ``pk_sof``. The group whose first baud has index
``b`` goes to word ``base + b / (2*LANES)``, in the lower half when
``(b / LANES)`` is even and the upper half otherwise. The base of the first fragment
is word 0. The base of the second fragment is the first word after the first
fragment's cap, ``ceil((8B + 304) / (2*LANES))`` for a split after ``B`` bytes, so
it does not depend on how long the first fragment really was. Groups whose first
baud is at or beyond the cap are dropped.

A word is written when its upper half arrives. A word whose lower half is the
fragment's last group, or whose upper half would start at or beyond the cap, is
written with its upper half zero. Lanes at and above ``pk_cnt`` of a fragment's
last group are written as zero. A packed group presented in cycle ``t`` is written
to the RAM at the end of cycle ``t + 2``.

The iterative detector also needs each fragment's alignment and the sector's
target, which is ``eq_tgt`` in the cycle of the first fragment's ``pk_sof``. They
are written as the descriptor word, word 86 of the decoded region, in the cycle in
which the sector's capture ends (section 7). Its layout is given in the following
table.

========= ============ ============================================================
Bits      Field        Content
========= ============ ============================================================
23:0      target       ``eq_tgt`` at the first fragment's ``pk_sof``
39:24     align0       ``sm_align_idx`` of the first fragment, 0 after ``sm_fail``
55:40     align1       ``sm_align_idx`` of the second fragment, 0 after ``sm_fail``
                       and for an unsplit or closed sector
383:56    (zero)
========= ============ ============================================================

LLR capture
===========

Codeword positions
------------------

The LLR stream carries one LLR per baud, with baud indices counted from 0 at
``sd_sof`` exactly as the packed stream counts from ``pk_sof``. A fragment's LLRs
are placed only once its sync outcome is known. Let ``A`` be its
``sm_align_idx``, ``n`` its number of data bits and ``p`` the codeword position of
its data bit 0. These are ``n = 36,864`` and ``p = 0`` for an unsplit sector, and
``n = 8B``, ``p = 0`` and ``n = 36,864 - 8B``, ``p = 8B`` for the first and second
fragments of a sector split after ``B`` bytes.

The LLR of baud ``b`` has data offset ``d = b - A`` and is placed as follows.

================================ ===================================================
Data offset                      Placement
================================ ===================================================
``d < 0``                        Dropped (preamble and SM1)
``0 <= d < 1,024``               Codeword position ``p + d``
``1,024 <= d < 1,056``           Dropped (SM2)
``1,056 <= d < n + 32``          Codeword position ``p + d - 32``
``d >= n + 32``                  Dropped (postamble and beyond)
================================ ===================================================

Codeword position ``q`` is LLR row ``q mod 384`` of LLR column ``q / 384``, at bits
``[6*(q mod 384) +: 6]`` of the column word. The value is written exactly as it
arrives on ``sd_llr``. Erased bits arrive from the soft detector as zero LLRs and
are stored as such, so the LLR capture does not look at the erasure flags.

Alignment timing
----------------

The sync events of a fragment arrive on ``sm_*`` in the fragment's order, exactly
one of ``sm_align`` and ``sm_fail`` per fragment. An LLR presented in cycle ``u``
is placed only if its fragment's ``sm_align`` was presented in cycle ``u`` or
earlier. The LLRs of a fragment's first group (the one with ``sd_sof``) are never
placed, which loses nothing because a fragment's data starts after its preamble and
SM1. LLRs that arrive before the alignment is known are never placed, so their
positions keep the value zero (section 5.4). With SM1 found this normally loses
nothing, because the LLR stream lags the packed stream by more than the sync-mark
detector's latency. With SM1 lost and SM2 found (``sm_align_rec`` high) the LLRs of
the data bits before SM2 and those of the bauds that passed while SM2 was being
found are zero, and the sector carries the recovered flag.

The sync outcome of a fragment must be presented before the first LLR group of the
next fragment. A violation is reported by the checker, and the earlier fragment is
then completed as a sync failure.

Column assembly
---------------

Positions are filled in rising order within a sector, so the capture assembles one
column at a time in a 2,304-bit register, cleared whenever a new column starts. The
column is written to the slot's LLR RAM when the first LLR of a later column
arrives, or at the end of the sector's capture. A column that is written has zeros
in every row that no LLR reached. The register carries over from the first
fragment of a split sector to its second, so the column that holds the split point
is written once, with the rows of both fragments. A column written to the slot of
the staging region's owner is written to the staging region in the same cycle
(section "Soft averaging").

Written columns and zero columns
--------------------------------

Each slot keeps one flag per LLR column, cleared when the slot is allocated and set
when the column is written by the capture or by an extrinsic write (section 8.3).
A decoder read of a column whose flag is clear returns all zeros. In this way the
columns never reached by the capture, for example after a truncation or a late
alignment, hold zero LLRs without being written. The flags are read with the
7-bit column index of the request and are padded with clear flags to 128, so a
column past 95 would also return zeros. The bound checker asserts that every read
index is below 96 (a_col_flag_index).

Fragment outcomes
-----------------

The outcomes of a fragment are listed in the following table.

========================================== ====================================================
Case                                       Effect on the sector
========================================== ====================================================
``sm_align`` with ``sm_align_rec`` low     LLRs placed by the rule of section 5.2
``sm_align`` with ``sm_align_rec`` high    As above, and the recovered flag
Aligned, but the LLR of the fragment's     The truncated flag. The missing positions stay
last data bit (``d = n + 31``) never       zero and the sector is decoded normally
placed
``sm_fail``                                The sync_fail flag. The sector is not decoded
========================================== ====================================================

A fragment is complete when its ``sd_eof`` group and its sync outcome have both
arrived. A read gate that falls mid-fragment ends the fragment's streams early, so
the truncated flag follows from the rule above.

A sector with the sync_fail flag in either fragment is final without a decoder
pass, and its data beats are zero.

Descriptors and slot allocation
===============================

Descriptor intake
-----------------

Descriptors arrive on ``ctl_fd_*`` in command order, one for each fragment and one
for each sector that has no fragment, and one write event for the first fragment
of each write sector. The fields used are lba, split_bytes, split, second,
discard, nocap, illegal, aborted, budget, keep (bit 56), avg (bit 57), wevent (bit
58) and the LBA bits 47:32 (bits 79:64). Descriptors enter a queue of two
entries, and ``ctl_fd_rdy`` is a register that is high while that queue has room
for one more. The intake takes the head of the queue one cycle after its handshake
at the earliest, and one descriptor per cycle unless a queue it needs is full. The
kind of each descriptor and the action taken on it are listed in the following
table.

============================================ ====================================================
Descriptor                                   Action
============================================ ====================================================
First fragment, not discard                  Allocate the lowest free slot, queue a capture and
                                             a release entry. With no free slot, reclaim the
                                             newest sector's slot (section "Slot reclaim"), or
                                             else the sector is an overrun sector
First fragment, discard                      Queue a dropped fragment and a slotless release
                                             entry
nocap, second clear                          Queue a slotless release entry
Second fragment                              Queue the fragment for the sector of the first
                                             fragment (dropped if that one was)
Second fragment with nocap                   Close the split sector without its second fragment
Second fragment with no split pending        Queue a dropped fragment
Write event                                  Pass the 48-bit LBA to the store order. No slot,
                                             fragment or release entry
============================================ ====================================================

An overrun sector is not captured. Its fragments are dropped and it is released
with the overrun flag, as is a sector displaced by a reclaim. The illegal and aborted bits of a descriptor are copied into
the sector's flags. A sector with the illegal, aborted or overrun flag is never
decoded and its data beats are zero.

An allocation passes the sector's keep and avg bits and its 48-bit LBA to the store
order, which takes the staging decision in the same cycle (section "Soft
averaging"). A write event is taken only while the store order can hold it, and
waits at the head of the descriptor queue otherwise.

A split sector waits for its second fragment. When any descriptor other than a
second fragment arrives instead, the intake first closes the pending split sector,
taking no descriptor for one cycle. A closed sector is never decoded and is
reported failed with the aborted flag, together with the flags of its first
fragment.

Queues
------

The sector buffer keeps three queues, listed in the following table.

============= ======= =================================================================
Queue         Entries Content
============= ======= =================================================================
Fragment      128     Fragments and closes, in descriptor order
Sync outcome  32      Outcomes from ``sm_*`` not yet taken by the LLR capture
Release       64      Sectors in command order, slotted or slotless
============= ======= =================================================================

A fragment queue entry holds the fragment's slot and the slot's allocation tag
(section "Slot reclaim"), its kind and its split point. It is read twice. The sample capture takes it at the
fragment's ``pk_sof`` and the LLR capture at its ``sd_sof``, and the entry is freed
when the LLR capture completes the fragment. Closes are passed by both without
waiting for a stream. A fragment's descriptor must be accepted before its
``pk_sof``. A ``pk_sof`` or ``sd_sof`` that finds no fragment waiting is a protocol
error reported by the checker, after which the mapping of fragments to sectors is
not defined.

A slotless release entry stands for a run of sectors with consecutive LBAs and
equal flags. A new slotless sector joins the last entry when that entry is
slotless, has the same flags, ends just before the new LBA, holds fewer than 511
sectors, and is not the entry being released. Slotted sectors take one entry each,
so the release queue holds every slotted sector plus at least 60 runs. When it is
full, descriptors that need a release entry wait in the descriptor queue.

The depths cover every sequence that the Kokopu-RDC Interface Specification
(sections "Dispatch and fragments" and "Abort and timeout") allows, in which
read gates can rise five cycles apart and a fragment cut in its preamble is a
single packed group. The bounds are listed in the following table. A
fragment's descriptor is taken in the cycle in which its gate reaches the read
path on ``ctl_rd_gate``. The fragment's last LLR group follows ``S = DLY + 18 +
F + LAT`` cycles later for a single group (244 cycles in the large build and
311 in the small), where ``DLY`` is the front end's delay line, ``F`` the
equalizer's FIR stages and ``LAT`` the soft detector's latency, and its entry
is freed in the cycle after that group.

A close also takes a fragment queue entry, and it is freed one cycle after the
fragment ahead of it. An abort taken in the cycle before the gate of a split
sector's first fragment closes that sector with a descriptor one cycle after
the fragment's own, and the next command's first gate can still rise five
cycles after that fragment's gate. Every close that is held belongs to another
outstanding command, so at most eight are held, and the newest of them follows
the newest fragment. The fragment queue therefore holds at most
``1 + floor(S/5)`` fragments beside eight closes.

A sync outcome is pushed at the earliest two cycles after the fragment's first
packed group and taken one cycle after its last LLR group. A release entry is
needed per slotted sector and per run, and runs are broken only by a slotted
sector, a command boundary, a change from the overrun or illegal flags to the
aborted flag within a command, the entry being released and the 511-sector
limit. At most eight commands are outstanding, so at most ``2*SLOTS + 18``
entries are needed without reclaims. A displaced sector's entry joins the run
ahead of it by the same rule or stays a run of its own, and it stays one only
behind a slotted sector, a command boundary, a flag change, the head of the
queue or a full run. Reclaims therefore add at most ``SLOTS + 17`` entries, and
at most ``3*SLOTS + 35`` are needed.

============= =============== =============== ======================================
Queue         Large build     Small build     Limit
============= =============== =============== ======================================
Fragment      57              71              Gates five cycles apart, and one close
                                              per outstanding command
Sync outcome  26              30              Groups five cycles apart
Release       47              41              Eight outstanding commands
============= =============== =============== ======================================

No descriptor waits for the fragment queue under these rules, and the checker
asserts it, because the control unit's descriptor queue holds only four. The
checker also asserts that no more than eight closes are held.

Slot life
---------

A slot is allocated when the descriptor of its sector's first fragment is accepted,
which is the capture start, and is freed in the cycle its status word is taken,
unless a later sector reclaims it first. A slot freed in cycle ``t`` can be
allocated from cycle ``t + 1``. Allocation clears the slot's descriptor, flags,
column flags, scheduler state and store-order state.

Slot reclaim
------------

A read gate that is cut short ends a sector's capture long before its sector
time, and the next sector's capture can start a few cycles later, before any slot
has been released. The newest sector then gives its slot to the new one. When the
descriptor of a first fragment that is not discard finds no free slot, the
intake reclaims the slot of the newest sector, which is the slot allocated last,
if all of the following hold, and makes the new sector an overrun sector
otherwise:

* the first read gate of the newest sector rose fewer than ``T_n -
  floor(T_n/64)`` cycles before the new sector's first read gate, where ``T_n``
  is the newest sector's own sector time (section "Deadlines"),
* the newest sector is not a keep sector in state FINAL, and
* the newest sector holds no mark of a write event (section "Soft averaging").

The gate times are taken from ``ctl_rd_gate``, which the sector buffer watches.
Every rise of it belongs to exactly one descriptor of a fragment (``nocap`` and
``wevent`` clear), in order, so the intake keeps the cycle of each rise in a
queue of eight entries until its descriptor is accepted, and a descriptor that
waits in the control unit's or its own descriptor queue is timed from its gate.
A write event presented to the store order in the cycle of the reclaim, whose
mark is set only in the next cycle, pins the newest sector when it would mark
it. A keep sector's store step is decided only in state FINAL, so a step of the
newest sector is never under way at a reclaim. In the allocation cycle ``a`` the
store order makes no decision for the reclaimed slot and no write event marks
it.

The newest sector is then displaced. An unsplit sector whose gate is high from its
preamble to its last data bit spans at least 37,056 of 37,072 bauds, which is
0.9946 of its sector time at a disk speed 0.5% above nominal and more than
``63/64`` of it, and the next gate rises at least four cycles after its fall, so a
whole sector is never displaced. The reclaim is made in the cycle in which the
new sector's descriptor is accepted, and the allocation follows in the next
cycle (``a``) as for a free slot. The rules of section
"Forced termination" then apply with the oldest slot other than the reclaimed
one.

The displaced sector is released as an overrun sector with the illegal and
aborted flags of its first fragment's descriptor, and with the aborted flag
when the intake closed it before its second fragment. Its release entry becomes a
slotless entry of one sector in the cycle of the reclaim, or, when the entry
ahead of it is a slotless run that the sector could join as a new slotless
sector (section "Queues") and it is the last entry, it joins that run and the new
sector's entry takes its place.

Each slot has a 7-bit allocation tag, stepped at every allocation of the slot,
and every fragment queue entry carries the tag of its sector's allocation. A
fragment whose tag is no longer its slot's is stale. Its sample writes, LLR
column writes, staging writes, target, length, outcome and capture-end events
are dropped from the cycle after the reclaim on, so nothing of the displaced
sector reaches the slot's regions, flags or state. A tag returns to a value only
after 128 allocations of the slot, and a fragment leaves the queue within
``S + 1`` cycles of its descriptor (section "Queues"), during which at most
``1 + floor(S/5)`` allocations are made.

A pass on the reclaimed slot is orphaned. A decoder pass running in cycle ``a``,
including one whose ``dj_start`` is in cycle ``a`` because it was chosen in the
cycle of the reclaim, is ended with ``dj_abort``, in its write-out too, and an
iterative pass with ``it_abort``, both at the earliest cycle that the decoder
and the feed accept. ``dw_rdy``, ``dx_rdy`` and ``iw_rdy`` stay low from cycle
``a`` until the orphaned pass has ended, so none of its columns is taken, and
its ``dj_done``, ``it_done`` or abort changes nothing of the new sector. Neither
the decoder nor the feed chooses the slot in cycle ``a``, whose state still
shows the displaced sector, so no pass starts on it in cycle ``a + 1``.
``dl_gnt`` and ``ir_gnt`` are low for an orphaned pass too, so it reads nothing of
the slot. A ``dj_done`` of an orphaned pass that meets its ``dj_abort`` is
dropped. When the
displaced sector owned the staging region, the new sector takes the region if it
is a keep sector, and the region is freed otherwise.

Sector completion
=================

A sector's capture ends when the last LLR group of its last fragment has passed the
column assembly and its last column is written. The sector is then final if it
carries sync_fail, illegal or aborted, and otherwise joins the decoder queue. A
final sector without a decoder pass releases zero data beats.

When the ``sd_eof`` group of a sector's last fragment is presented in cycle ``u``
and the fragment's outcome is already known, the sector is final or in the decoder
queue at the end of cycle ``u + 5``, or ``u + 6`` when that group ends in the first
rows of a new column. Joining the decoder queue is the step to state DRDY of
section "Scheduler", which also gives the service order.

Decoder job protocol
====================

Pass start
----------

A pass is started with a one-cycle ``dj_start`` and its arguments, which are held
until the pass ends. ``dj_slot`` is the slot, ``dj_lba`` the sector's LBA,
``dj_iters`` the iters field of ``cfg_dec_cfg`` as it stood two cycles before the
start, and
``dj_final`` is high when the pass is the sector's last by budget (section
"Scheduler", "Global iterations"). The decoder must accept a new pass in any
cycle after the one that ended the previous pass with ``dj_done`` or
``dj_abort``. The sector buffer raises the next ``dj_start`` two cycles after
``dj_done`` or ``dj_abort`` at the earliest.

Column loads
------------

The decoder requests LLR columns of the pass's slot with ``dl_req`` and ``dl_col``.
A request is taken in a cycle with ``dl_req`` and ``dl_gnt`` high, and its column
is presented on ``dl_data`` with ``dl_vld`` three cycles later, in request order.
``dl_own`` qualifies the request. It is low for the loads at the start of a pass,
which return the combination of section "Soft averaging" when ``dj_shift`` is not
zero, and high for the write-out re-reads, which always return the slot's own
column.

``dl_gnt`` does not depend on ``dl_req``. It is low outside a pass, in the cycle
after an extrinsic column is taken, in the cycle after an iterative column is
taken for the same slot, and in the cycles of the port round that are not its own
(section "Port sharing"), and for an orphaned pass (section "Slot reclaim"). Data
of a request granted in the cycle of ``dj_abort``
or later is still presented and must be dropped by the decoder.

During an extrinsic write-out the decoder reads every column again, and reads and
writes of one LLR region then alternate on its single port. The write of an
extrinsic column taken in cycle ``t`` is made in cycle ``t + 1``, in which no read
is granted, and a read granted before a column's extrinsic handshake returns its
channel LLRs.

Decoded and extrinsic columns
-----------------------------

A decoded column is taken in a cycle with ``dw_vld`` and ``dw_rdy`` and written to
the pass's decoded region at the end of the next cycle. An extrinsic column is
taken with ``dx_vld`` and ``dx_rdy`` and written to the pass's LLR region at the
end of the next cycle, and its column flag is set. Both ready signals are high
during a pass and low outside one and in the cycle of ``dj_abort``. While the
iterative detector shares the slot, ``dx_rdy`` is high only in the cycle before
the extrinsic write's turn of the port round.

Pass end
--------

``dj_done`` ends a pass, with ``dj_ok``, ``dj_crc_ok`` and ``dj_unsat`` valid in
the same cycle, and must come no earlier than the cycle of the pass's last decoded
or extrinsic handshake. The result is stored with the sector, which then counts one
global iteration and holds a releasable result. ``dj_abort`` ends a pass without a
result and leaves the slot's LLR columns as they were.

The write-out of a pass starts in the first cycle of the pass with ``dw_vld`` or
``dx_vld`` high. ``dj_abort`` is a register, raised only when neither signal has
been high in any earlier cycle of the pass, or for an orphaned pass (section
"Slot reclaim"). A column that the decoder first offers in the cycle of
``dj_abort`` is not taken, because ``dw_rdy`` and ``dx_rdy`` are low in that
cycle, and the decoder flushes it. An aborted pass therefore never hands a column
to the slot, and an orphaned pass hands none after the reclaim.

Scheduler
=========

Slot states
-----------

The scheduler keeps a state for every slot, listed in the following table. With
it each slot holds the sector's passes (decoder passes that ended with
``dj_done``), its budget, its sector time, its deadline counter and its forced
flag.

===== ======= ======================================================================
Code  State   Meaning
===== ======= ======================================================================
0     FREE    Slot not allocated
1     CAPT    Allocated, capture not ended
2     DRDY    Waiting for a decoder pass
3     DRUN    Decoder pass running
4     IRDY    Waiting for an iterative-detector pass
5     IRUN    Iterative-detector pass running
6     FINAL   Result fixed, waiting for release
===== ======= ======================================================================

Slots are ordered by age. A slot allocated earlier holds an older sector, and
because slots are allocated in descriptor order, the oldest sector is also the
first in command order. The order is kept as an age matrix of one bit per pair of
slots, written at allocation.

Global iterations
-----------------

A sector whose capture ends (section "Sector completion") goes from CAPT to FINAL
when it carries sync_fail, illegal or aborted, and to DRDY otherwise. A decoder
pass takes it from DRDY to DRUN. ``dj_final`` is high on a pass when the passes
count plus one is at least the budget (a budget of 0 counts as 1).

A pass with ``dj_final`` low that is not stopped writes the extrinsic LLRs of
every column on ``dx`` and then runs its unsatisfied-check sweep. From the first
``dx`` handshake of such a pass the sector may get its iterative pass, which then
runs beside the rest of the decoder pass on the same slot (section "Port
sharing"). When the decoder pass ends with ``dj_done`` the passes count goes up
by one and the sector becomes

* FINAL when ``dj_ok`` is high (converged, ok or miscorrected by its CRC). An
  iterative pass still running on the sector is ended with ``it_abort``,
* FINAL when the passes count has reached the budget,
* DRDY when its iterative pass has already ended with ``it_done``,
* IRUN when its iterative pass is still running,
* IRDY otherwise.

An iterative pass started from IRDY takes the sector to IRUN, and ``it_done`` in
IRUN returns it to DRDY for the next decoder pass. The iterative pass reads the
decoder's extrinsic LLRs as priors and leaves the pass's channel LLRs in every LLR
column, so the next decoder pass starts from the slot exactly as the first one
did. The status word's iterations field is the passes count.

Deadlines
---------

Time is counted in clock cycles. The sector time ``T`` is the number of whole
cycles that an unsplit sector of 37,072 bauds takes at the zone's step ``s``
(``ctl_zone`` bits 23:0, samples per baud in units of 2^-22):

    ``T = floor(37,072 * s / 2^(22 + log2 LANES))``

The product is formed by shifts and adds from ``ctl_zone`` and registered, and
each allocation takes the registered value. ``ctl_zone`` changes only when a
command is dispatched, which is at least two cycles before the descriptor of its
first fragment is taken, so every sector of a command gets its command's ``T``.
The bound checker asserts that the registered value is current at every
allocation. At ratio 0.9375 (step 4,473,924) ``T`` is 4,942 cycles in the large
build and 9,885 in the small build.

A sector's deadline is

    ``deadline = e + 3 + 3 * T - 520 - P``

where ``e`` is the cycle of the ``pk_eof`` group of the sector's last fragment
(the second fragment of a split sector), 520 is the release time (section
"Pass lengths") and ``P`` is the path allowance. The slot keeps the cycles left
to its deadline in a down-counter, loaded in cycle ``e + 3`` and decremented by
one in every later cycle until it reaches zero. Before it is loaded the counter
does not run, unless a pull-in started it (section "Forced termination"), and a
load never raises a running counter. A sector whose capture ends without a ``pk_eof`` of its last
fragment has its counter loaded in the cycle after its capture ends. In the
following, ``left(t)`` is the counter's value in cycle ``t``, which is the
deadline less ``t`` and never below zero.

The last packed group trails the sector's last ADC sample by the front end's
delay line and stages, timing recovery, the equalizer and the gearbox. ``P``
covers that lag, so that a sector held to its deadline is still released within
three sector times of its last sample. It is the delay line's
``2*192/LANES + 48`` cycles (``KKP_DLY_SAMPLES`` and ``KKP_DLY_EXTRA`` of
``kkp_defs.vh``, which the front end uses too) plus 48, which is 144 in the large
build and 192 in the small build. The lag from the read gate's fall to the last
packed group is 116 cycles in the large build and 164 in the small build
(``make test-tb_sched_release_large``, ``make test-tb_sched_release_small``), and
the top-level testbench fails a release test in which it comes within eight
cycles of ``P``.

Pass lengths
------------

The worst-case length of a pass runs from its start cycle (``dj_start`` or
``it_start``) to the cycle of its end (``dj_done`` or ``it_done``). The lengths
are derived in one include file (``kkp_sbuf_pass.vh``) from the decoder's cycle
counts, the build's ``LANES`` and the iters field of ``cfg_dec_cfg``. ``I`` is
``dj_iters``, with 1 for 0. The decoder's counts assume column data two cycles
after the grant, and the sector buffer returns it after three because of the
combine stage. The load therefore takes one cycle more, and so does the first
re-read of an extrinsic write-out, whose later columns overlap in the decoder's
pipeline. The terms are listed in the following table.

=========================================================== ===============
Term                                                        Cycles
=========================================================== ===============
Load, ``dj_start`` to the first edge read                   103
Local iterations                                            ``279 I``
Drain, last edge read to the last APP write                 35
Last APP write to the first ``dx`` handshake                12
Extrinsic write-out, 95 more columns at one per port round  380
Wait for the first column's turn of the port round          3
Last APP write to the first ``dw`` handshake                8
Decoded columns after the first                             85
Last handshake to ``dj_done``, sweep included               290
Iterative pass set-up (split sector)                        19
Iterative pass groups and skip, ``(37,504 + 384) / LANES``  4,736 / 9,472
Soft-detector latency ``LAT``                               128 / 148
Three waits for the iterative pass's turn of the port round 9
=========================================================== ===============

The lengths and the release time are given in the following table.

================================ ================ ================
Length                           Large build      Small build
================================ ================ ================
``L_dec``, ``dj_final`` low      279 I + 823      279 I + 823
``L_fin``, ``dj_final`` high     279 I + 521      279 I + 521
``L_it``, iterative pass         4,892            9,648
Release time                     520              520
================================ ================ ================

At the default of four local iterations ``L_dec`` is 1,939 and ``L_fin`` is 1,637.
``L_it`` covers the largest sector that a slot holds and the feed's latencies of
section "Iterative detector feed". The release time covers 512 beats, the status
word and the four cycles from a sector becoming final at the head of the release
queue to its first beat. The bound checker asserts that no decoder pass ends later
than its length after its start, and that no iterative pass does.

Start rules
-----------

A decoder pass of a sector starts in cycle ``t`` only if ``left(t)`` is at least
``L_fin`` when the pass will have ``dj_final`` high, and at least ``L_dec``
otherwise. An iterative pass starts in cycle ``t`` only if ``left(t)`` is at least
``L_it``. The decoder pass that follows it is checked on its own when it is due. A
sector in DRDY or IRDY whose next pass no longer fits becomes FINAL with the
forced flag. This happens within five cycles of the cycle in which ``left``
first falls below the required length (three, and two more when a pull-in that
lowers the slot's counter meets it in that time). A pull-in that leaves the
counter as it was does not delay it.

When ``left`` reaches zero while a pass of the sector runs, an iterative pass is
ended with ``it_abort``, and a decoder pass with ``dj_abort`` unless its write-out
has started. The sector then becomes FINAL with the forced flag and releases the
result of its last completed decoder pass. A decoder pass whose write-out has
started always runs to ``dj_done``, and the sector is then handled as above.

The forced flag is set only when the scheduler makes a sector final while it has
budget left and has not converged. A sector made final before its first decoder
pass releases zero data beats and the status of a failed sector. A sector made
final after a pass releases that pass's result, ok or failed by its checks.

Decoder service
---------------

Each slot has a registered fit flag, computed from ``left`` and the length of the
pass that the slot waits for. A slot that enters DRDY or IRDY at the end of cycle
``x`` has its first fit flag in cycle ``x + 2``, and the scheduler acts on a
waiting slot only from then on.

The decoder serves the oldest sector in DRDY whose pass fits. When a sector enters
DRDY at the end of cycle ``x``, with the decoder idle and no older sector
waiting, ``dj_start`` for it is raised in cycle ``x + 3``, and the slot is in
DRUN from the same cycle.

When a sector older than the one in the decoder is in DRDY with a pass that fits,
and the running pass has shown no ``dw_vld`` or ``dx_vld``, the running pass is
abandoned. The older sector is first seen in cycle ``x + 2`` when it entered DRDY
at the end of cycle ``x``, and ``dj_abort`` is raised in cycle ``x + 3`` if
neither signal was high up to cycle ``x + 2`` (section "Decoder job
protocol"). The abandoned sector returns to DRDY with its
passes count unchanged, and its next pass starts again from the slot's LLRs,
which an unfinished pass has not changed. The older sector's ``dj_start``
follows two cycles after ``dj_abort``.

Iterative detector service
--------------------------

The iterative detector serves only the oldest sector that has a global iteration
left. A sector has one left in CAPT when its budget is above 1, in DRDY or DRUN
when its passes count plus one is below its budget, and always in IRDY and IRUN.
That sector waits for the detector in IRDY, and in DRUN from the cycle after the
first ``dx`` handshake of its pass. When the detector is idle and the pass fits,
``it_start`` is raised with the sector's descriptor fields three cycles after the
sector began to wait: in cycle ``x + 3`` for a sector that entered IRDY at the end
of cycle ``x``, or for a first ``dx`` handshake in cycle ``x``. If the oldest
sector with a global iteration left is not waiting, the detector waits, so a
younger sector's pass never delays an older one.

Port sharing
------------

While the iterative detector works on the slot of a decoder pass in its
write-out, four clients meet on the slot's one-port LLR RAM. The port then runs a
fixed round of four cycles, listed in the following table, and every grant and
ready is formed from registers. A write taken in one cycle is made in the next,
so its ready is high in the cycle before its turn. Outside this case each client
has the port as in section "Decoder job protocol".

===== ===================================================================
Cycle Use of the port
===== ===================================================================
0     Extrinsic column write (``dx_rdy`` high in cycle 3)
1     Decoder column read (``dl_gnt``)
2     Iterative column write (``iw_rdy`` high in cycle 1)
3     Prior column read (``ir_gnt``)
===== ===================================================================

The feed reads the priors of a column only after the decoder has written that
column's extrinsic LLRs in the current pass. The sector buffer counts the
extrinsic columns written in the pass (the decoder writes them in rising order)
and grants a prior read only while the column after the last one granted is below
that count. The feed asks for columns in rising order, at most one beyond the last
one granted, so the bound holds for every request. The decoder re-reads column
``c`` before its ``dx`` write of ``c``, and the feed writes ``c`` only after it
has read it, so the decoder never reads the feed's channel LLRs within a pass.

Forced termination
------------------

When an allocation leaves every slot busy, by taking the last free slot or by a
reclaim, the oldest other busy slot has its deadline pulled in. If the
allocation is made in cycle ``a`` (the cycle after the descriptor is accepted),
the slot's counter is set in cycle ``a + 1`` to the smaller of its own next value
and ``T_c - floor(T_c/64) - 536``, where ``T_c`` is the sector time of the
capturing sector. A counter that was not yet running starts then, and the load
at the end of its sector's capture (section "Deadlines") then also takes the
smaller of the loaded deadline and the counter's next value, so a pull-in is
never undone. The start rules and the running-pass rule above then apply to the
new deadline.

The pulled-in sector is final by cycle ``a + 6 + T_c - floor(T_c/64) - 536``,
unless a decoder pass of it is in its write-out at the new deadline, and its
release then takes at most 520 cycles, so its slot is free by cycle
``a + T_c - floor(T_c/64) - 10`` when it is at the head of the release queue. The
next descriptor of a first fragment is accepted no earlier than cycle
``a - 1 + T_c - floor(T_c/64)`` unless the capturing sector spans fewer cycles,
and it then reclaims the capturing sector's slot (section "Slot reclaim"). The
next sector therefore finds a slot unless release entries ahead of the
pulled-in sector are still waiting, or a decoder pass was in its write-out.

Store order
-----------

The store order (``kkp_sbuf_order``) runs beside the scheduler and decides,
for every keep and avg sector, when it may use the averaging store. It keeps
the slots in command order with an age matrix written at allocation, as the
scheduler does, and holds the per-slot fields listed in the following table.

=================== ==========================================================
Field               Content
=================== ==========================================================
keep, avg           Descriptor bits at allocation
kept                The sector owns the staging region
busy                Keep sector not kept, because the region had an owner
aligned             A fragment outcome arrived without ``fe_fail`` and
                    ``fe_close``
step                Keep sectors only: pending from allocation, running from
                    the decision for a sweep to ``sw_done``, then ended
mark                Empty-after mark of a write event, not yet applied
used, reads, shift  Combination fixed at the first ``dj_start``
updated, full       ``sw_updated`` and ``sw_full`` at the end of the sweep
=================== ==========================================================

A keep sector allocated in cycle ``a`` owns the staging region when no sector
owned it in cycle ``a``. It holds the region from cycle ``a + 1``, in which
``sg_own`` and ``sg_slot`` show it and ``sg_clr`` is high for one cycle.
Otherwise the sector is not kept and its busy bit is set. The region is free
from the cycle after its owner's step has ended.

A slot has store work while its keep step has not ended or it carries a mark.
The store takes one request at a time, and the store order presents one only
after a quiet cycle, in which ``sw_busy``, ``sw_done``, ``sw_start`` and
``em_req`` are low and neither ``sw_done`` nor ``em_req`` was high in the cycle
before, so the store's count has settled. In a quiet cycle the first item of the
following table that applies is taken, and its request is presented in the
next cycle.

======== ============================== =========================================
Priority Item                           Request
======== ============================== =========================================
1        Held empty                     ``em_req`` with the held LBA
2        Write event in this cycle that ``em_req`` with its LBA
         marks no slot
3        Step of the oldest slot with   ``sw_start`` when failed (ok clear),
         store work, once it is final   kept and aligned. ``em_req`` with its
         and every older avg sector is  LBA when ok. None otherwise
         final
3        Mark of the oldest slot with   ``em_req`` with its LBA
         store work, once its step has
         ended (keep) or it is final
         (avg without keep)
======== ============================== =========================================

A step ends at its decision when it starts no sweep, and in the cycle of
``sw_done`` otherwise. Younger slots wait behind the oldest slot with store
work, so steps, sweeps and marked empties follow command order. A write event
that arrives in a cycle that is not quiet, and marks no slot, is held, and
``we_rdy`` is low while an empty is held and in the first cycle after reset.

A write event for LBA ``X`` marks every slot of LBA ``X`` whose store work is
still to come, which is a keep slot whose step has not ended and an avg slot
without keep that is not final. A slot allocated in the event's cycle counts as
older than the event. A slot that is done with the store takes no mark,
because an empty placed before or after it leaves the same store, and a slot
that the release has seen done can then never take a mark later. An empty of
another LBA commutes with every step, so an unmarked empty is applied at once.

``avg_wait`` of a slot is high while the slot holds an avg sector that has not
started a decoder pass and an older slot has store work, an empty is held, or
the cycle is not quiet. The scheduler keeps such a slot in DRDY but does not
count it as ready, so it neither takes the decoder nor preempts a younger
sector's pass. Its fit flag and deadline counter run as usual, and a slot that
waits until its pass no longer fits becomes FINAL with the forced flag
(section "Start rules").

The scheduler takes ``dj_shift`` from ``slot_shift`` in the cycle in which it
takes a pass, one cycle before ``dj_start``. Before a slot's first pass that is
the shift of the store's count ``c`` in that cycle when the store holds the
sector's LBA with ``c`` at least 1, and 0 otherwise. The first ``dj_start``
fixes used, reads (``c + 1`` when used, 1 otherwise) and the shift from the
same cycle, and every later pass of the slot, including a restart after
``dj_abort``, takes the fixed shift. ``av_hold`` is high while a slot that
started with used set is not final, and in the cycle of such a slot's first
``dj_start``. A firmware clear that applies in the cycle in which the scheduler
takes a first pass leaves that pass combined. This is safe because a clear
changes only the count, and no sweep can run before the sector is final.

``slot_user`` holds the user bits of the status word (Kokopu-RDC Interface
Specification, ``m_stat_tuser``). Reads is 0 until the first ``dj_start``, so a
sector whose only pass was abandoned still reports that pass's reads and used.
The bits are zero for a sector without keep or avg. ``slot_step_done`` is high
when the slot's step has ended, or it has none, and the slot carries no mark.
The release sends a slot's status word only then, so no store work leaves with
its slot.

The latencies are listed in the following table.

============================================== ===========================================
From                                           To
============================================== ===========================================
Allocation in cycle ``a``                      ``sg_own``, ``sg_slot`` and ``sg_clr`` in
                                               cycle ``a + 1``
Decision or applied write event in quiet cycle ``sw_start`` or ``em_req`` in cycle
``q``                                          ``q + 1``, next request in ``q + 4`` at
                                               the earliest
``sw_done`` in cycle ``d``                     Step ended, region free and
                                               ``slot_step_done`` high from ``d + 1``,
                                               next request in ``d + 3`` at the earliest
Write event in cycle ``w``                     Marks from cycle ``w + 1``
============================================== ===========================================

The bound checker asserts that sweeps start in the command order of their
sectors and only for the staging owner, that an avg sector's first pass never
starts while an older keep step, an older mark, a held empty or a sweep is
outstanding, that no request meets a running sweep, that ``sw_start`` and
``em_req`` never come together, that the staging owner is a kept slot, and that
no slot is released with store work.

Rules
-----

The rules of the scheduler are listed in the following table.

==== ======================================================================= =====
Rule Statement                                                               Built
==== ======================================================================= =====
S1   Sectors become ready in capture order, and the decoder serves the       yes
     oldest ready sector whose pass fits
S2   Every decodable sector gets at least one decoder pass unless its        yes
     deadline or a forced termination comes first
S3   ``dj_final`` is high exactly on the pass that is the sector's last by   yes
     budget
S4   A pass's write-out is interrupted only by a reclaim of its slot.        yes
     Otherwise, once ``dw_vld`` or ``dx_vld`` of a pass has been high, the
     pass runs to ``dj_done``
S5   ``dj_abort`` is raised before a pass's write-out starts, for a          yes
     preemption or a deadline, or for a reclaim of the pass's slot at any
     time. No column is taken in its cycle
S6   Global iterations run up to the budget: decoder pass, then, unless      yes
     ``dj_ok`` or the budget is used, an iterative pass (from the first
     ``dx`` handshake), then a decoder pass after both have ended
S7   The iterative detector serves only the oldest sector with a global      yes
     iteration left
S8   A pass starts only if its worst-case length fits before the deadline,   yes
     and a sector whose next pass does not fit is final with its last
     result and the forced flag
S9   A younger sector's decoder pass is abandoned with ``dj_abort`` when an  yes
     older sector is ready, and restarts later from its slot
S10  An allocation that leaves every slot busy pulls the oldest other        yes
     sector's deadline in to ``T_c - floor(T_c/64) - 536`` cycles
S11  A capture start with no free slot reclaims the newest sector's slot     yes
     when that sector's first gate rose fewer than ``T_n - floor(T_n/64)``
     cycles before, it is not a final keep sector and it holds no write
     mark, and makes an overrun sector otherwise
S18  Nothing of a displaced sector reaches its former slot after the         yes
     reclaim, and the displaced sector is released as an overrun sector
S12  Release in command order, each sector exactly once                      yes
S13  Keep steps and marked empties run one at a time in command order, and   yes
     a sweep only for the staging owner, failed and aligned, once every
     older avg sector is final
S14  An avg sector's first decoder pass waits for every older keep step and  yes
     marked empty, a held empty and a running sweep, and the fit and
     deadline rules still end it
S15  Every decoder pass of a sector has the shift fixed at its first start   yes
S16  A write event empties the store after every older keep or avg sector    yes
     of its LBA is done with the store
S17  No slot is released before its step has ended and its mark applied      yes
==== ======================================================================= =====

Release budget
--------------

The release bound at 2.5 Gb/s (ratio 0.9375, ``T`` = 4,942 in the large build) for a
sector that runs three global iterations with four local iterations per pass is
given in the following table. The decoder steps are the cycle counts of the
decoder chapter, and the iterative pass is the longest one measured by
``make test-sbuf_sched_large`` (the testbench reports it). No other sector is in
the way.

================================================ ============
Step after the sector's last sample              Cycles
================================================ ============
Streaming detector tail                          128
Capture end to ``dj_start``                      9
Two decoder passes to their first ``dx``         2,532
(load 103, 4 x 279, drain 35, 12)
Two gaps to ``it_start`` and to ``dj_start``     12
Two iterative passes, measured                   9,714
Last decoder pass, stopped in local iteration 4  1,350
Release                                          520
Total                                            14,265
Three sector times (``3 * 4,942``)               14,826
================================================ ============

The third decoder pass starts 12,395 cycles after the last sample and needs
``L_fin`` = 1,637 cycles, which ends 130 cycles before the deadline (14,162).
With both iterative passes at their worst-case length ``L_it`` the third pass
starts 70 cycles later and still fits, with 60 cycles to spare. The decoder
steps include the combine stage's cycle in each load and first re-read. The
iterative passes do not use the decoder's load path, so the measured figure
stands.

Iterative detector feed
=======================

Pass
----

A pass of the iterative soft detector runs the stored samples of one sector
through the second soft-detector instance, with the decoder's extrinsic LLRs as
priors, and replaces the slot's LLR columns with the channel LLRs it produces.
``kkp_sbuf_itd`` reads the samples region and the LLR region of the pass's slot,
drives the detector's packed stream (``it_pk_*``, ``it_tgt``, ``it_prior``) and
takes its LLR stream (``it_sd_*``). A pass is started by a one-cycle
``it_start`` with its job fields, runs at ``LANES`` bauds per cycle, and ends with
a one-cycle ``it_done`` once all 96 columns hold the pass's channel LLRs.

The job fields are sampled in the cycle of ``it_start`` and are listed in the
following table. The scheduler takes them from the slot's descriptor and from the
fragment lengths reported by the sample capture.

================ ====== ===================================================
Field            Width  Content
================ ====== ===================================================
it_slot          2      Slot of the pass
it_desc_tgt      24     Target word of the descriptor (section "Sample capture")
it_desc_align0   16     ``A0``, baud index of fragment 0's data bit 0
it_desc_align1   16     ``A1``, the same for fragment 1
it_desc_len0     16     ``len0``, bauds stored for fragment 0
it_desc_len1     16     ``len1``, bauds stored for fragment 1, 0 when unsplit
it_desc_split    1      The sector has two fragments
it_desc_bytes    13     Split offset ``B`` in bytes
================ ====== ===================================================

The sample capture reports the stored length of every fragment it stores on
``fl_vld``, ``fl_slot``, ``fl_second`` and ``fl_len``. ``fl_len`` is the number of
bauds from ``pk_sof`` to the end of the ``pk_eof`` group, or the fragment's cap
(``n + 304``) if that is smaller. ``fl_vld`` is a one-cycle pulse in cycle
``t + 2`` for a ``pk_eof`` group presented in cycle ``t``. Dropped fragments are
not reported.

Fragments and groups
--------------------

Fragment 0 is always presented, and fragment 1 follows it when
``it_desc_split`` is high. A fragment with a stored length of zero is skipped. The
geometry of each fragment is listed in the following table, with ``n`` and ``p``
as in section "Codeword positions" and ``L = 2*LANES`` the bauds of one samples word.

=========== ======== ============ ========= ======================================
Fragment    Bauds    ``n``        ``p``     Base word
=========== ======== ============ ========= ======================================
0, unsplit  ``len0`` 36,864       0         0
0, split    ``len0`` ``8B``       0         0
1           ``len1`` 36,864 - 8B  ``8B``    ``ceil((8B + 304) / L)``
=========== ======== ============ ========= ======================================

A fragment of ``m`` bauds is presented as ``G = ceil(m / LANES)`` groups. Group
``g`` carries bauds ``g*LANES`` onward, with ``it_pk_cnt`` equal to ``LANES`` in
every group but the last, which carries ``m - LANES*(G - 1)``. ``it_pk_sof`` is
high on group 0 and ``it_pk_eof`` on group ``G - 1``, both on the same group when
``G`` is 1. Baud ``b`` of the fragment is read from samples word
``base + floor(b / L)``, from lane ``j = b mod L`` of that word: its sample from
bits ``[9j +: 8]`` and its erasure flag from bit ``9j + 8``. Lane ``l`` of a
group carries baud ``g*LANES + l``. Lanes at and above ``it_pk_cnt`` carry a zero
sample, a clear erasure flag and a zero prior. ``it_tgt`` is ``it_desc_tgt`` from
the cycle after ``it_start`` until the next ``it_start``.

Priors
------

The prior of baud ``b`` of a fragment is found by the placement rule of section
"Codeword positions", applied with the fragment's ``A``, ``n`` and ``p``. When the rule gives a
codeword position ``q``, the prior is the 6-bit value at row ``q mod 384`` of
column ``floor(q / 384)`` of the slot's LLR region when the feed reads that
column. ``kkp_sbuf`` grants the read of a column only after the extrinsic write of
that column by the sector's latest decoder pass, so the value is the decoder's
extrinsic LLR, or zero for a column whose flag is clear. Every other baud has a
zero prior. Unlike the LLR capture, the feed knows the
alignment before the first group, so no baud is excluded for the first group or
for a late alignment, and a fragment aligned from SM2 gets the prior of every
position in full.

Every fragment of a sector that is decoded has ``n`` of at least 2,048, so the
boundaries of the rule (``d = 0``, 1,024, 1,056 and ``n + 32``) are at least 32
bauds apart and a group crosses at most one of them. The positions of a fragment
are therefore met in rising order, one per positioned baud, with no gap.

Channel LLRs and column writes
------------------------------

The LLR groups on ``it_sd_*`` belong to the fragments in presentation order. The
baud index of an LLR counts from 0 at ``it_sd_sof``, lane by lane, and lanes at and
above ``it_sd_cnt`` are ignored. The LLR of baud ``b`` is placed by the same rule
and fragment geometry as the prior of baud ``b``, at row ``q mod 384`` of column
``floor(q / 384)``, exactly as it arrives. Erasure flags are not examined. LLRs of
bauds without a position are dropped.

Each column is written once per pass with ``iw_vld``, ``iw_col`` and
``iw_data`` (row ``r`` at ``[6r +: 6]``). Columns that hold a placed LLR are
written first, in rising column order, and hold zero in every row that no LLR of
the pass reached. The column that contains the split point is written once, with
the rows of both fragments. A column is offered for writing in one of these
cases:

* its row 383 has been placed,
* an LLR of a later column has been placed, or fragment 1's ``it_sd_sof`` has
  arrived and fragment 1 starts in a later column,
* the last LLR group of the pass has been placed.

Every column that no LLR reached is then written with all rows zero, in rising
column order. ``it_done`` follows the last of the 96 writes, so the decoder's next
pass reads only channel LLRs.

Column reads
------------

Priors are read with ``ir_req`` and ``ir_col``, one whole column per request.
A fragment reads the columns from ``floor(p / 384)`` to ``floor((p + n - 1) / 384)``
in rising order, each once, and at most two columns ahead of the column whose
priors are being presented. The column that contains the split point is read by
both fragments. A fragment that is truncated (``len`` shorter than its positions)
may read up to two columns that it does not use. Column data still owed to
fragment 0 when fragment 1 starts, or to a pass when ``it_abort`` comes, is dropped
as it returns.
Because the reads of a column come before the presentation of its bauds, and its
write comes after the detector has returned them, every column is read before it
is written, and no column is written twice.

Flow and conditions
-------------------

The feed presents at most one group per cycle. Within a fragment a group is held
back only while its priors have not yet been read. Before the first group of a
fragment the feed waits until at least ``2*LANES`` priors from the fragment's
first position onward are ready, and until ``LAT`` cycles (the soft detector's
latency, 128 in the large build and 148 in the small) have passed since the
previous ``it_pk_sof``. The soft detector's stream conditions then hold, and the
packed stream has no gap inside a fragment, whenever both of the following hold:

* every column request is granted within 32 cycles of the cycle in which
  ``ir_req`` rises for it, or of the fragment's first group if that is later,
* every column write is taken within 16 cycles of the cycle in which ``iw_vld``
  rises for it.

``kkp_sbuf`` meets both. It grants a read and takes a write once in every four
cycles in the round of section "Port sharing", and grants a read in every cycle
without a column write otherwise. A read held back before the first group of a
fragment, for example until the decoder has written the column's extrinsic LLRs,
only delays that group. Under any other grant pattern the column contents and the
order of writes stay as above, but a late grant can make a gap of more than three
cycles in the packed stream, after which the detector's LLRs are not defined. The
bound checker reports such a gap and a write buffer overflow.

Latencies
---------

The latencies are listed in the following table. ``S`` is the number of
``LANES``-baud chunks before fragment 1's first position within its column,
``((8B) mod 384) / LANES``.

=============================================== ==============================================
From                                            To
=============================================== ==============================================
``it_start`` in cycle ``s``, ``ir_gnt`` high    Fragment 0's first group in cycle ``s + 8``
from ``s + 1``
Fragment 0's last group in cycle ``e``,         Fragment 1's first group in cycle ``e + 7 + S``,
``ir_gnt`` high from ``e``                      and no earlier than ``LAT`` cycles after
                                                fragment 0's first group
The pass's last LLR group in cycle ``u``        ``it_done`` in cycle ``u + 5``, or in the cycle
                                                after the last column write is taken if that
                                                is later
Column write offered in cycle ``t``             Next column write offered in cycle ``t + 1`` at
                                                the earliest
=============================================== ==============================================

With every grant given and every write taken at once, a pass therefore lasts
``19 + G0 + G1 + S + LAT`` cycles from ``it_start`` to ``it_done`` for a split
sector and ``13 + G0 + LAT`` for an unsplit one, where ``G0`` and ``G1`` are the
group counts of the fragments, plus one cycle for every zero column. Fragments
stored to their caps (37,472 bauds in all) give at most 4,878 cycles in the large
build and 9,629 in the small build. A short fragment 0 can hold fragment 1 back
for the ``LAT`` spacing, but such a pass stays below these figures. The latencies
of the table are checked on every pass of the unit tests ``itd_full_l8`` and
``itd_full_l4`` (``make test-itd_full_l8``), and the two maxima are computed from
them, not measured.

``it_busy`` is high from the cycle after ``it_start`` to the cycle of ``it_done``.
``it_start`` must only be raised while ``it_busy`` is low.

Abort and reset
---------------

``it_abort`` ends a pass at once. No column request or column write is presented
after the cycle of ``it_abort``, so a write taken in that cycle is the last one of
the pass, and ``it_done`` is not raised. An ``it_abort`` in the cycle of
``it_start`` cancels that pass before anything is read, presented or written. ``it_busy`` is low from the next cycle,
and a new pass can be started then. If a fragment is open at the detector (its
first group presented, its last not), the feed presents one closing group in the
cycle after ``it_abort``: ``it_pk_eof`` high, ``it_pk_cnt`` 1, and a zero sample,
erasure flag and prior. The LLR groups of the aborted pass are dropped as they
return. The next pass's first group keeps the ``LAT`` spacing after the aborted
pass's last ``it_pk_sof``.

A column whose write was taken before the abort holds channel LLRs, and the others
hold extrinsic LLRs, so the scheduler must run the aborted sector's iterative pass
again before its next decoder pass.

During reset ``it_busy``, ``it_done``, ``it_pk_vld``, ``ir_req`` and ``iw_vld`` are
low, and a pass in progress is lost. A pass can be started in the first cycle after
reset.

Release
=======

Data beats
----------

The sector at the head of the release queue is released once it is final. A
slotless entry releases its sectors one after another. Each sector gives 512 beats
on ``m_rdata``, with ``m_rdata_tlast`` on the last, then one status word on
``sb_stat_*``. Beat ``k`` carries information bits ``64k`` to ``64k + 63``, bit
``64k + i`` at bit ``i``, read from decoded column ``k / 6`` at rows
``64*(k mod 6)`` to ``64*(k mod 6) + 63``. Beats of a sector without a decoder
result are zero. Beats leave at one per cycle while ``m_rdata_tready`` is high.

The status word is presented in the cycle after the last beat is taken, or, for a
slotted sector whose store step has not yet ended, in the cycle after it ends.
``sb_stat_user`` is presented with it. When the
next sector is final, its first beat is presented two cycles after the status word
is taken if its beats are zero, and four cycles after if they are read from the
decoded region. A sector that becomes final at the head of the release queue
(``dj_done`` in cycle ``e``) presents its first data beat in cycle ``e + 4``.

Status word
-----------

The status word is laid out as the Kokopu-RDC Interface Specification, section
"Status words", gives it. Its fields are set as follows.

========== ====================================================================
Field      Value
========== ====================================================================
kind       1
ok         A pass ran, ``dj_ok`` and ``dj_crc_ok`` were high, and none of
           sync_fail, illegal, aborted and overrun is set
flags      recovered, truncated, overrun, sync_fail, illegal and aborted as
           above. miscorrection when ``dj_ok`` was high and ``dj_crc_ok`` low
           on the last pass. forced as section "Scheduler", "Start rules" gives
           it. write_fault is 0
iterations The passes count: decoder passes that ended with ``dj_done``
unsat      ``dj_unsat`` of the last pass when a pass ran, 0 otherwise
lba        The sector's LBA
========== ====================================================================

Fixed latencies
===============

The fixed latencies are listed in the following table.

============================================== ===========================================
From                                           To
============================================== ===========================================
Packed group in cycle ``t``                    Samples word written at end of ``t + 2``
LLR group in cycle ``u``                       Placed in the assembly register at end of
                                               ``u + 3``
Last LLR group of a sector in cycle ``u``      Sector final or queued at end of ``u + 5``
                                               (``u + 6`` across a column start)
Column request granted in cycle ``t``          ``dl_vld`` in cycle ``t + 3``
Decoded or extrinsic handshake in cycle ``t``  RAM written at end of ``t + 1``
``dj_done`` in cycle ``e``                     Sector final from cycle ``e + 1``
Last beat taken in cycle ``t``, store step     ``sb_stat_vld`` in cycle ``t + 1``
ended
Status word taken in cycle ``t``               Slot free from cycle ``t + 1``
Descriptor accepted in cycle ``t``             Slot marked busy from cycle ``t + 2``, and
                                               excluded from allocation from ``t + 1``
``pk_eof`` of a sector's last fragment in      Deadline counter loaded in cycle ``e + 3``
cycle ``e``
Sector enters DRDY at end of cycle ``x``,      ``dj_start`` in cycle ``x + 3``
decoder idle, no older sector waiting
Older sector enters DRDY at end of cycle       ``dj_abort`` in cycle ``x + 3``
``x``, younger pass before its write-out
``dj_abort`` in cycle ``a``                    Next ``dj_start`` in cycle ``a + 2`` at the
                                               earliest
``dj_done`` in cycle ``e``, pass not final     Slot in IRDY from cycle ``e + 1``
Sector enters IRDY at end of cycle ``x``, or   ``it_start`` in cycle ``x + 3``
first ``dx`` handshake of its pass in cycle
``x``, detector idle, oldest with an iteration
left
``it_done`` in cycle ``d``                     Slot in DRDY from cycle ``d + 1``
Iterative column request granted in cycle      ``ir_vld`` in cycle ``t + 2``
``t``
Iterative column taken in cycle ``t``          RAM written at end of ``t + 1``
============================================== ===========================================

Soft averaging
==============

Store and staging region
------------------------

The averaging store and the staging region sit beside the slots and outside the
slot pool. Both are one-port RAMs behind ``kkp_ram_sp``, listed in the following
table.

================ ==================== ===== ========================= ============================
Region           Word                 Words Module (RAM instance)     Clients
================ ==================== ===== ========================= ============================
Store            384 sums of 9 bits   96    ``kkp_sbuf_store``        Decoder loads read, sweeps
                                            (``u_store.u_ram``)       read and write
Staging          one LLR column       96    ``kkp_sbuf_stage``        LLR capture writes, sweeps
                                            (``u_stage.u_ram``)       read
================ ==================== ===== ========================= ============================

Row ``r`` of a store word is the signed sum ``S[q]`` at bits ``[9r +: 9]``, for
codeword position ``q = 384k + r`` of column ``k``. The store also holds its
48-bit LBA and the read count ``c`` (0 to 8) in registers, and the staging region
a written flag per column. A clk reset sets ``c`` and the LBA to zero, clears the
written flags, frees the staging region and drops a pending clear. RAM contents
are not reset. A store column is read only while ``c`` is not zero, and a staging
column whose flag is clear reads as zero.

Staging
-------

A keep sector takes the staging region when the descriptor of its first fragment
is accepted and the region is free. The written flags are cleared then. Every
column that the LLR capture then writes to the sector's slot is written to the
staging region in the same cycle, with the same index and data, and sets its
flag. Extrinsic and iterative-detector column writes never reach the staging
region, so it holds the streaming LLRs exactly. A keep sector that finds the
region taken is not kept (tuser busy). An overrun keep sector has no slot and is
not kept, and its busy bit is clear.

Store steps
-----------

Each keep sector has one store step, made in command order among the keep
sectors. The step of a sector starts when the sector is final, every older avg
sector is final, every older store step has ended and no sweep runs. The step is
chosen as follows, with ``X`` the sector's LBA.

=============================================== =============================================
Sector                                          Step
=============================================== =============================================
Kept, failed, a fragment aligned, ``c = 8`` and Full. The store is unchanged
the store's LBA equal to ``X``
Kept, failed, a fragment aligned, otherwise     Sweep. The sector reports updated
Converged (ok set), kept or not                 ``c = 0`` when ``c > 0`` and the LBA is ``X``
Any other                                       None
=============================================== =============================================

A sweep reads each column ``k`` of the staging region and of the store and
writes the store column back, two cycles of the store's port per column, in
column order. With ``E`` true when ``c = 0`` or the store's LBA differs from
``X``, every position becomes

``S'[q] = (E ? 0 : S[q]) + G[q]``

with ``G[q]`` the staging LLR (zero in a column whose flag is clear), as a 9-bit
signed sum. At most eight reads of -32 to 31 are summed, so no saturation is
needed. At the end of the sweep the store takes LBA ``X`` and ``c`` becomes 1 when
``E`` and ``c + 1`` otherwise. The staging region is free once the step has ended,
or at once when the step is none.

Combination
-----------

At the start of an avg sector's first decoder pass the store is used when ``c >
0`` and the store's LBA equals the sector's. With ``n = c + 1`` reads combined
the shift is ``s = ceil(log2 n)``, given in the following table, and ``s = 0``
when the store is not used. The sector's descriptor keeps the used bit, ``n``
and ``s`` for all of its passes, and ``dj_shift`` carries ``s``.

=============== ===== ===== ===== ===== ===== ===== ===== =====
``c``           1     2     3     4     5     6     7     8
=============== ===== ===== ===== ===== ===== ===== ===== =====
``n``           2     3     4     5     6     7     8     9
``s``           1     2     2     3     3     3     3     4
=============== ===== ===== ===== ===== ===== ===== ===== =====

Every load of a pass with ``s > 0`` (a request with ``dl_own`` low) returns, at
each position, with ``L`` the slot's channel LLR (zero in a column whose flag is
clear),

``v = S[q] + L`` (10 bits, signed), ``r = (v + 2^(s-1)) >> s`` (arithmetic shift,
so rounding is half up), and the loaded value is ``r`` clamped to -31 to 31.

A request with ``dl_own`` high, and every request of a pass with ``s = 0``,
returns ``L`` unchanged, as in release 1.0. The decoder's extrinsic write-out
after a non-final pass is ``clamp((APP << s) - L, -31, 31)`` with ``L`` re-read
with ``dl_own`` high (Kokopu-RDC Numerics: LDPC Decoder, section "Extrinsic
LLRs"). The iterative detector is unchanged and replaces ``L`` in the slot, so
the next pass combines the store with this read's newer channel LLRs.

The store is read in the grant cycle ``t`` together with the slot's LLR RAM, and
the combination is one more register stage, so ``dl_vld`` rises in cycle
``t + 3`` for every request, combining or not.

Waits and empties
-----------------

An avg sector's first decoder pass starts only when every older keep sector's
store step has ended, every older empty of a rewritten LBA has been applied and
no sweep runs. The sector stays ready meanwhile and the scheduler serves other
sectors by its usual rules. Its deadline runs as usual, so a sector held past it
is final with the forced flag.

A write sector of a legal write command reaches the sector buffer as a write
event with its LBA ``X``. Every allocated slot whose sector is keep or avg with
LBA ``X`` is then marked. A marked slot applies ``c = 0`` (when ``c > 0`` and the
store's LBA is ``X``) once its own store step has ended, or once it is final for
an avg sector without keep. With no marked slot the empty is applied at once, or
held until the running sweep ends, and a further write event waits in the
descriptor queue while one empty is held. An avg sector's first pass also waits
while an older slot carries a mark that has not been applied or an empty is held.

A firmware clear is pending while a sweep runs, or while an avg sector that used
the store has started a pass and is not final (including the cycle of that
start). It sets ``c = 0`` in the first cycle in which neither holds. A second
clear while one is pending merges with it.

Status
------

``sb_stat_user`` carries each slotted sector's ``m_stat_tuser`` (Kokopu-RDC
Interface Specification, section "Status words") and is zero for slotless
sectors and for sectors without keep or avg. The status word of a keep sector
waits until its store step has ended. Every older sector is final by the time
this sector's release starts, so the step waits at most for one older sweep and
ends well within the 512 data beats while ``m_rdata`` is not held.

Assertions
==========

The bound checkers assert the following:

* every handshake holds its valid and data until taken, and column data returns
  exactly three cycles after its grant,
* the capture never writes past a slot's regions, nor into a slot that is not
  capturing,
* a slot is never allocated twice, and no two clients use one slot RAM in one cycle,
* the decoder never starts on, reads or writes a slot that is still capturing,
* every sector is released exactly once, in descriptor order, with exactly 512
  beats and ``m_rdata_tlast`` on the last,
* ``dj_abort`` is never raised outside a pass, nor during a write-out except
  for an orphaned pass, and no column of an orphaned pass is taken after its
  slot's reclaim,
* a reclaim takes only the newest slot, within its age limit, never a slot whose
  release has begun or one whose sector is at the head of the release queue, and
  no write or event of a stale fragment reaches a slot,
* a decoder pass starts only on a slot in DRDY, an iterative pass only on the
  oldest slot with a global iteration left, and the decoder and the iterative
  detector share a slot only in the write-out of a pass that is not the last,
* no two clients use the LLR port of a slot in one cycle, and a prior column is
  read only after the pass's extrinsic write of that column,
* ``dj_final`` is high exactly when the passes count plus one reaches the budget,
* every pass starts with ``left`` at least its worst-case length, and no pass
  runs longer than that length,
* a sector whose deadline counter has reached zero is final within five cycles,
  unless a decoder pass of it is in its write-out, which runs to ``dj_done``,
* a final sector at the head of the release queue has its status word taken
  within 520 cycles when ``m_rdata_tready`` and ``sb_stat_rdy`` stay high,
* no queue overflows, no descriptor waits for the fragment queue, at most
  eight closes are held in it, every ``pk_sof`` and ``sd_sof`` finds its
  fragment, a fragment's sync outcome arrives before the next fragment's LLRs,
  and a column spill never meets a group of another column,
* an iterative pass never runs for more than three cycles on a final slot, and
  no slot is released while a pass runs on it,
* the store is never read by a load during a sweep, a combined load always
  follows a store read in its grant cycle, and the staging region is never
  written and swept in one cycle,
* a staging write is exactly the capture write of the owner's slot, with the
  same column and data,
* ``dj_shift`` is at most 4 and holds for the whole pass,
* the status word of a slotted sector is presented only after its store step
  has ended, and the user bits of a slotless sector are zero.

Formal proof
============

The scheduler, the store order and the release sequencer are proved together
with SymbiYosys at two slots. The harness instantiates ``kkp_sbuf_sched``,
``kkp_sbuf_order`` and ``kkp_sbuf_rel`` with LANES 4 and runs the release with 4
beats a sector (parameter BEATS), so that whole sector lifetimes fit within the
depth. Stand-ins of the intake, the captures, the decoder and the feed drive
the three modules, and each filters its free inputs by its own state, so that
every input sequence is one that the sector buffer can present.

The intake stand-in keeps a release queue of four entries, slotted and
slotless, in command order. Slotless sectors arrive with free LBAs and any mix
of the overrun, illegal and aborted flags, and they may join the last entry as
section "Queues" allows. A reclaim displaces the newest sector and turns its
entry into a slotless overrun entry, or may join it to the run ahead of it, as
section "Slot reclaim" gives. The age limit of a reclaim is left free. LBAs are
four bits wide, so that equal and adjacent LBAs are common, and a run holds at
most three sectors. The release starts a sector only once its store step is
done, as the sector buffer holds its status word. The averaging store is
reduced to its count, its LBA, its pending clear and its timing: a sweep ends
in any cycle after its start that the free input ``sw_end`` chooses, and a full
store ends the step at once. The keep and avg bits of every descriptor, the
write events and the firmware clear are free. The stand-ins give the sector
buffer's guarantees, listed in the following table.

=============== ==============================================================
Stand-in        Constraint
=============== ==============================================================
Reset           Asserted in the first cycle only
Intake          One descriptor a cycle, and only while the release queue has
                room, so allocations and reclaims can come in back-to-back
                cycles, as for descriptors that waited in a queue. An
                allocation takes a slot that is held by no sector. A reclaim
                takes the slot allocated last, only while every slot is held,
                and only when ``slot_pin`` of that slot was low in the cycle
                before (the cycle in which the descriptor is accepted)
Captures        Each fragment outcome, stored length and capture end carries
                the allocation tag of its fragment. It reaches the scheduler and
                the store order only for a capturing slot whose tag it holds,
                and not in the slot's allocation cycle, so every event of a
                displaced sector from the reclaim on is dropped
Decoder         A pass runs from the cycle after ``dj_start`` to its end, which
                is ``dj_done`` or the cycle of ``dj_abort``. ``dj_abort`` is
                taken in any cycle of a pass, in its write-out too, and nothing
                of the pass is offered after it. ``dw_vld`` and ``dx_vld`` come
                only in a pass, and ``dj_done`` only after a column was offered
                in an earlier cycle. ``dw_rdy`` and ``dx_rdy`` are free, and low
                with ``dj_abort`` and while ``dec_lost`` is high
Feed            ``it_done`` only in a running pass, not in its start or abort
                cycle.
                ``it_abort`` ends a pass in any cycle, its start cycle too.
                ``iw_rdy`` is free, and low with ``it_abort`` and while
                ``it_lost`` is high
Write events    Only while ``we_rdy`` is high
=============== ==============================================================

The properties are immediate assertions in the harness, listed in the
following table. Each is also a concurrent assertion of the harness checker
(``kkp_sbuf_fv_sva``), which ``make test-sbuf_fv_rand`` runs in simulation on
300,000 cycles of random stimulus through the same stand-ins. That test fails
unless a release, a decoder abort, a feed pass beside a decoder pass, a sweep,
a combining pass, a reclaim, a lost decoder pass in its write-out, a lost
iterative pass, a displaced sector's status word, a join of a displaced sector,
a dropped stale event and a slotless run of more than one sector are all
reached.

=========================================================== ==================
Property                                                    Assertion
=========================================================== ==================
Every sector, slotted, displaced or slotless, is released   a_release_order,
once and in order. Each status word belongs to the head     a_release_pop,
entry, a slot is freed only with its status word, and an    a_status_slotted,
entry leaves only with its last status word                 a_status_slotless
A slotted sector's status carries its LBA, flags and the    a_status_slotted
decoder passes of its own allocation. A slotless one
carries its entry's LBA and flags and no result
The scheduler holds a slot exactly from allocation to       a_alloc_free
release
Every sector gives BEATS beats and then one status word     a_beats,
                                                            a_beats_status
``dj_abort`` only in a pass, and in its write-out only for  a_abort_pass
a lost pass
A pass starts only on an idle decoder or feed, and on a     a_dec_start,
held slot whose capture has ended                           a_it_start
The decoder and the feed share a slot only in the           a_share
write-out of a pass that is not the last
No slot is released while a pass runs on it                 a_free_idle
``dj_final`` exactly on the last pass by budget             a_dec_final
The oldest ready sector gets the decoder, the oldest with   a_dec_oldest,
an iteration left gets the feed                             a_it_oldest
A decoder pass starts with ``left`` at least its length     a_dec_fit
The feed stops within three cycles of its sector becoming   a_feed_final
final
Sweeps start in the command order of their keep sectors,    a_sweep_order
one at a time
An avg sector's first pass starts with no older keep step   a_wait_rule
or mark, no held empty and the store quiet in the cycle
before
No store request during a sweep, never a sweep and an       a_port
empty together
The staging owner is a held keep slot                       a_owner_kept
No slot is released with store work                         a_release_done
A pass of a sector without avg has shift 0                  a_plain_shift
A lost pass changes no slot state. The new sector's slot    a_lost_state,
is not final while it captures, and its status counts only  a_status_slotted
its own passes
No ``dw``, ``dx`` or ``iw`` handshake of a lost pass from   a_lost_handshake
the allocation cycle until the pass ends
A lost pass ends within two cycles of the allocation        a_lost_dec_end,
                                                            a_lost_it_end
A reclaim never takes the slot at the release head, so      a_claim_head
never one in release
A reclaim never displaces a keep sector in state FINAL or   a_claim_pin
a sector with a write mark
Progress. A sector is final within five cycles of its       a_deadline,
deadline, and a head entry that is slotless, or final with  a_release_time
its store step ended, has its status word taken within
BEATS + 8 cycles in which ``m_rdata_tready`` and
``sb_stat_rdy`` are high (the release time of section
"Pass lengths" at 4 beats)
=========================================================== ==================

The bounded check runs in three tasks of the same harness and depth, one for
the release, allocation and reclaim properties (bmc), one for the slotted
status word (status) and one for the passes and the store order (pass),
because one task with every property takes about three times as long. The
progress bounds are therefore proved for every trace of up to 24 cycles from
reset. The cover task reaches a release, a decoder abort, a feed pass beside a
decoder pass, a sweep, a combining pass, a combining pass after the sweep of a
decoded sector, a reclaim, a reclaim that loses a decoder pass in its
write-out, one that loses an iterative pass, the join of a displaced sector to
a slotless run, the release of a run of two overrun sectors, the status word of
a sector whose slot lost a pass in its write-out, and the capture end of a
sector after a stale event was dropped, so the bounded check is not vacuous.

The results on the RTL as it stands are given in the following table. The times
were taken with the five tasks of ``make formal`` running side by side, which
took 72 seconds, on a shared machine.

=========== =============================== ======================================
Task        Method                          Result
=========== =============================== ======================================
bmc         Bounded model check, depth 24,  Pass, in 39 seconds
            release and reclaim             (``make formal-sbuf-bmc``)
status      Bounded model check, depth 24,  Pass, in 71 seconds
            slotted status word             (``make formal-sbuf-status``)
pass        Bounded model check, depth 24,  Pass, in 50 seconds
            passes and store order          (``make formal-sbuf-pass``)
cover       Reachability, depth 40          All 13 reached by step 14, in 8
                                            seconds (``make formal-sbuf-cover``)
prove       Unbounded, IC3 (PDR), every     Not finished. Stopped at the
            property                        target's 60-minute limit without a
                                            result (``make formal-sbuf-prove``)
bound       Unbounded, IC3 (PDR), release   Pass, both properties, in about a
            alone at full size              second (``make formal-sbuf-bound``)
=========== =============================== ======================================

The bound task has a harness of its own, in which ``kkp_sbuf_rel`` runs at four
slots and 512 beats a sector with every input free after one cycle of reset. It
proves that the beat select of a column stays within the column's six 64-bit beats
(``sub`` at most 5, checker assertion a_sub_range) and that a fetch never passes
column 85, the last of the decoded data (a_fetch_col_range). The select also
reads a column padded with zeros to eight beats, so it can't leave the column
even where the property fails.

``make formal``, which CI runs, is the three bounded tasks, the cover task and
the bound task. The unbounded task (``make formal-prove``) would prove the
properties in every reachable state of the harness, at two slots and 4 beats a
sector, and runs outside CI. It has not finished within 60 minutes since slot
reclaim joined the harness, so only the bounded result holds.
