===================================
Kokopu-RDC Microarchitecture
===================================

.. sectnum::

Units
=====

The block is built from eleven units under ``kkp_top``. Every unit runs on ``clk``
with the synchronized ``rst_n``. The control unit also takes ``rst_n`` before its
synchronizer (``arst_n``), so that the APB bridge sees a reset of ``clk`` as it
asserts. The common library (``kkp_ram_*``, ``kkp_cdc_*``,
``kkp_rst_sync``, ``kkp_fifo``) is not counted as a unit.

The units and their module names are listed in the following table.

====================== ============ =============================================
Unit                   Module       Instances
====================== ============ =============================================
Front end              kkp_fe       One per reader
Timing recovery        kkp_itr      One (both readers), with ``kkp_gbox``
Equalizer              kkp_eq       One
Loop detector          kkp_ldet     One
Sync-mark detector     kkp_smd      One
Soft detector          kkp_sdet     Streaming instance (iterative instance later)
Sector buffer          kkp_sbuf     One
LDPC decoder           kkp_ldpc     One
Write path             kkp_wr       One
Servo demodulator      kkp_servo    One
Control                kkp_ctrl     One
====================== ============ =============================================

Read-path streams
=================

No read-path stream has a ready. Markers travel with the samples, so no unit behind
the front end looks at a gate. ``sof`` marks the cycle that carries the first sample
or baud of a fragment (in lane 0), ``eof`` the cycle that carries its last, and
``sof_cmd`` is high with ``sof`` when the fragment is the first of its command. Lane
``l`` of reader ``r`` of a per-reader bus is at ``[(r*LANES + l)*W +: W]``.

Front-end stream
----------------

``kkp_fe`` drives the following signals per reader. The prefix is ``fe_``.

============ ================= ================================================
Signal       Width             Content
============ ================= ================================================
fe_vld       1                 Samples valid (follows ``adc_vld``)
fe_smp       LANES*10          Corrected samples, signed
fe_era       LANES             Asperity flag per sample
fe_sof       1                 Fragment start marker
fe_sof_cmd   1                 First fragment of a command
fe_eof       1                 Fragment end marker
============ ================= ================================================

Baud stream
-----------

``kkp_itr`` drives one partial group per cycle to the equalizer and loop detector.
Bauds are packed from lane 0. Both readers' samples of one baud are in the same lane
and cycle. ``bd_smp`` and the markers leave registers, and lanes at and above
``bd_cnt`` carry zero.

============ ======================= ==========================================
Signal       Width                   Content
============ ======================= ==========================================
bd_cnt       4                       Bauds in this cycle, 0 to LANES
bd_smp       READERS*LANES*10        Baud samples, signed
bd_era       LANES                   Erasure flag per baud
bd_sof       1                       Fragment start (first baud in lane 0)
bd_sof_cmd   1                       First fragment of a command
bd_eof       1                       Fragment end (last baud in lane bd_cnt-1)
============ ======================= ==========================================

Equalized stream
----------------

``kkp_eq`` drives the equalized samples of each partial group with the prefix
``eq_`` (``eq_cnt``, ``eq_smp`` of LANES*8 bits, ``eq_era``, ``eq_sof``,
``eq_sof_cmd``, ``eq_eof``) and the target in force as ``eq_tgt`` (three signed
8-bit taps, g0 in the low byte, LSB 1/32). ``eq_tgt`` changes only between cycles
and is the value the loop detector and the soft detector use.

Decision stream
---------------

``kkp_ldet`` drives partial groups in which each lane pairs a baud's equalized
sample with its decision. Its cycle-to-cycle counts and markers are those of the
equalized stream a fixed number of cycles earlier, while the bauds themselves lag by
D bauds. The prefix is ``ld_``.

============ ======================= ==========================================
Signal       Width                   Content
============ ======================= ==========================================
ld_cnt       4                       Bauds in this cycle
ld_smp       LANES*8                 Equalized sample of the decided baud
ld_dec       LANES                   NRZ decision (1 for +1)
ld_ideal     LANES*8                 Target-filtered decision, saturated
ld_yg        LANES*3*16              Sample times g0, g1, g2, signed, LSB 1/32
ld_era       LANES                   Erasure flag
ld_sof       1                       Fragment start
ld_sof_cmd   1                       First fragment of a command
ld_eof       1                       Fragment end
============ ======================= ==========================================

Packed stream
-------------

``kkp_gbox`` packs the decision stream into full groups, at most one per cycle. The
last group of a fragment is flushed with ``pk_cnt`` below LANES. The prefix is
``pk_`` (``pk_vld``, ``pk_cnt``, ``pk_smp``, ``pk_dec``, ``pk_era``, ``pk_sof``,
``pk_sof_cmd``, ``pk_eof``), with the widths of the decision stream. The baud index
of a fragment counts packed bauds from 0 at ``pk_sof``.

Sync events
-----------

``kkp_smd`` reports each fragment's outcome with the prefix ``sm_``.

============== ====== ========================================================
Signal         Width  Content
============== ====== ========================================================
sm_pre         1      Preamble found (pulse)
sm_track       1      Switch timing and gain loops to tracking (pulse)
sm_align       1      Data alignment known (pulse)
sm_align_idx   16     Baud index of the fragment's data bit 0
sm_align_rec   1      Alignment taken from SM2
sm_fail        1      Both marks missed (pulse)
============== ====== ========================================================

``sm_track`` is raised once per fragment, when SM1 is found or its window closes.
``sm_align`` or ``sm_fail`` is raised exactly once per fragment that reaches its
preamble search, and ``sm_fail`` also for a fragment whose preamble is never found.

Timing recovery takes three of these signals back. ``sm_track`` switches the
timing and gain loops to their tracking gains, and ``sm_align`` marks a fragment
that found a sync mark, whose loop frequency at ``fe_eof`` then starts the next
fragment of the same command warm. The loops are armed from ``ld_sof`` to
``ld_eof`` of the decision stream, so the last bauds of a fragment are tracked
while the next fragment is already in the front end's delay line (Kokopu-RDC
Numerics: Timing Recovery, sections on the warm start and the bauds taken).

LLR stream
----------

The streaming ``kkp_sdet`` drives one 6-bit LLR per lane with the prefix ``sd_``
(``sd_vld``, ``sd_cnt``, ``sd_llr`` of LANES*6 bits, ``sd_sof``, ``sd_eof``), a
fixed number of cycles behind the packed stream and with its counts and markers. A
positive LLR favours a 1.

Control interfaces
==================

Fragment descriptors
--------------------

``kkp_ctrl`` gates the read path with ``ctl_rd_gate``, which is ``rd_gate``
delayed by one register and held low outside fragments of the active read command.
``ctl_rd_cmd_first`` is high with it during the first fragment of a command. The
zone entry of the active command is driven on ``ctl_zone`` (256 bits) from its
dispatch until the next dispatch, and its ratio ``floor(2^46 / step)`` on
``ctl_ratio`` (24 bits, LSB 2^-24) with it. The ratio is formed when firmware
writes the entry and is stored beside it, so the read path has both in the cycle
after the dispatch. A command whose entry is not valid leaves both as they were,
and the default entry held after a reset of ``clk`` comes with a ratio of 2^23.

With each rise of ``ctl_rd_gate``, and for every read sector that will have no
fragment, ``kkp_ctrl`` pushes an 80-bit descriptor to ``kkp_sbuf`` (``ctl_fd_vld``,
``ctl_fd_rdy``, ``ctl_fd_data``). The descriptors stay in command order. Their
fields are listed in the following table.

========= ============ ============================================================
Bits      Field        Meaning
========= ============ ============================================================
31:0      lba          Low 32 bits of the sector's LBA
44:32     split_bytes  Split offset B of this sector
45        split        The sector has two fragments
46        second       This descriptor is the second fragment
47        discard      Samples of this fragment arrive and are discarded
48        nocap        No samples arrive (status-only sector)
49        illegal      Report the sector with the illegal-command flag
50        aborted      Report the sector with the aborted flag
54:51     budget       Global-iteration budget of the zone
55        cmd_first    First fragment of a command
56        keep         The command's keep field
57        avg          The command's avg field
58        wevent       Write event (below), no sector
63:59     reserved     Written as zero and ignored
79:64     lba_high     Bits 47:32 of the sector's LBA
========= ============ ============================================================

The LBA of sector ``k`` is the command's 48-bit LBA plus ``k``, carried into
``lba_high``. The keep and avg bits are those of the command, also on the
descriptors of an illegal or aborted sector, and are zero for a write.

At the rise of ``ctl_wr_gate`` for the first fragment of each sector of a legal
write, ``kkp_ctrl`` also pushes a write event on this port. It has ``wevent``
set, the sector's LBA in bits 31:0 and 79:64, and every other bit zero.
``kkp_sbuf`` takes it with no slot, no release entry and no fragment, and uses it
only to order the emptying of the averaging store after a rewrite (Kokopu-RDC
Numerics: Sector Buffer). An illegal write sends no write event, and neither does
a write sector aborted before its first gate.

The descriptor carries no sector time. The sector buffer forms it in whole cycles
from the zone entry on ``ctl_zone``, as the Kokopu-RDC Numerics: Sector Buffer
chapter gives it.

Read status
-----------

``kkp_sbuf`` hands each read sector's status word to ``kkp_ctrl`` after its last
data beat (``sb_stat_vld``, ``sb_stat_rdy``, ``sb_stat_data``), and ``kkp_ctrl``
merges them with write statuses onto ``m_stat`` in command order. The 8-bit user
field ``sb_stat_user`` is valid with ``sb_stat_vld`` and travels with its status
word to ``m_stat_tuser``, which is zero with every write status.

Descriptor queues
-----------------

Each descriptor port has a four-entry queue in ``kkp_ctrl``. A descriptor pushed
at a gate rise must find room in it, so ``kkp_sbuf`` and ``kkp_wr`` each take a
descriptor before four more fragments of their kind have started, and a bound
assertion checks it. Write events count as read fragments in this rule. Reads
and writes are never dispatched together, so the read port is pushed at most once
in a cycle. Abort descriptors wait for room. A descriptor with
``nocap`` and ``second`` set closes a split sector whose first fragment was taken
before an abort, and that sector is reported aborted.

Write descriptors and statuses
------------------------------

``kkp_ctrl`` gates the write path with ``ctl_wr_gate`` and ``ctl_wr_cmd_first``,
formed from ``wr_gate`` as the read gate is formed from ``rd_gate``. With each
rise of ``ctl_wr_gate``, and for every write sector that will have no fragment,
it pushes a descriptor to ``kkp_wr`` (``ctl_wd_vld``, ``ctl_wd_rdy``,
``ctl_wd_data``) with the fields and order of the read descriptors. With
``discard`` set, the fragment's write data are taken from ``s_wdata`` and
dropped, and no NRZ is driven. With ``nocap`` set, no write gate comes for the
sector, and the write path takes the sector's remaining beats of its 512 from
``s_wdata``, drops them and drives no NRZ. ``kkp_wr`` hands each write sector's
status word (kind 2) back on ``wr_stat_vld``, ``wr_stat_rdy`` and
``wr_stat_data``, in sector order, only after all 512 beats of the sector have
been taken.

Servo commands
--------------

``ctl_sv_gate`` is ``servo_gate`` delayed by one register and held low for a
wedge that has no servo command waiting at the gate's rise. ``ctl_sv_cmd_vld``
rises in the same cycle as ``ctl_sv_gate``, with the wedge number on
``ctl_sv_cmd_wedge`` (16 bits), and is held until ``ctl_sv_cmd_rdy``. The servo
demodulator must take it before the next servo gate rises, or that wedge is
ignored as a gate edge with no command.

``kkp_servo`` times each wedge from the handshake of ``ctl_sv_cmd_vld`` and
``ctl_sv_cmd_rdy`` and does not read ``ctl_sv_gate``. It reads ``ctl_sv_level``,
which is ``servo_gate`` delayed by one register and not qualified by a command,
only to end an RRO field at the gate's fall. Its ready is a register, high while
no wedge's samples are being taken and at most one earlier wedge has words held
or reserved behind them, so a command is normally taken in the cycle it is
offered.

Equalizer statistics
--------------------

``kkp_eq`` pulses ``eq_mse_vld`` for one cycle once per sector, with the mean
squared error of the sector's last fragment on ``eq_mse`` (16 bits, unsigned,
scaled as its numerics chapter states). ``kkp_ctrl`` turns it into the SNR margin
of the statistics registers.

Registers to units
------------------

``kkp_ctrl`` drives each configuration register to the units as a whole 32-bit
value named ``cfg_`` and the register's name (``cfg_ta_thr``, ``cfg_sm_win`` and so
on). The fields inside are defined by the unit that uses them, in its numerics
chapter. Each is a register that takes a new value in the cycle after the APB
write completes on the ``clk`` side. The soft detector's table is written through
``cfg_np_wr``, ``cfg_np_idx`` and ``cfg_np_data``.

A write of one to ``CTRL.AVG_CLR`` gives a one-cycle pulse on ``av_clr`` to
``kkp_sbuf``. The sector buffer returns the averaging store's state as registers
(``av_reads`` of 4 bits, ``av_lba`` of 48 bits and ``av_clr_pend``), which
``AVG_STAT`` and ``AVG_LBA`` read as they stand at the access.

Decoder job interface
---------------------

``kkp_sbuf`` runs ``kkp_ldpc`` as a job server. One pass at a time is started with
``dj_start`` and its arguments (``dj_slot``, ``dj_lba``, ``dj_iters``,
``dj_final``), and ``dj_abort`` ends a pass in any cycle. The decoder loads the 96
LLR columns through a request port (``dl_req``, ``dl_col``, ``dl_gnt``), whose data
returns in order (``dl_vld``, ``dl_data`` of 2,304 bits). It writes descrambled
information columns (``dw_vld``, ``dw_col``, ``dw_data`` of 384 bits, ``dw_rdy``)
and, after a non-final failed pass, extrinsic LLR columns (``dx_vld``, ``dx_col``,
``dx_data`` of 2,304 bits, ``dx_rdy``). The pass ends with ``dj_done`` and its
result (``dj_ok`` when the syndrome was satisfied, ``dj_crc_ok``, ``dj_unsat``,
``dj_iters_used``).

Servo demodulator input
=======================

The servo demodulator takes reader 0's samples at the ADC port, ahead of the
front end's acquisition delay line, and applies DC removal and gain of its own.
The delay line exists for the read path's acquisition estimator and would
otherwise add its whole length to the PES latency, which is measured from the
last burst sample at the ADC port to the result word on ``m_servo``.

The unit runs as one wedge pipeline at the sample rate followed by a shared
result pipeline. Every cycle the wedge pipeline forms, for each lane, the symbol
soft value, the dibit soft value and the mark correlation, so the mark search
tests every sample offset without a search loop. The mark position then selects
the Gray dibits from a short delay line of dibit values and opens the burst
windows, in which each lane's sample is multiplied by a cosine and a sine from a
32-entry table and summed into one accumulator pair. Each finished burst enters
an eight-step CORDIC, and the fourth burst's amplitude starts the PES stages,
whose normalization is a restoring division of 13 stages. A missing mark enters
the same stages, so PES words leave in command order.

With the RRO fields enabled (``kkp_servo_rro``), the same wedge pipeline also
forms the RRO mark correlation of every lane from the symbol values, and a
second instance of the mark search places the RRO mark in its window. The RRO
dibits are then selected from the dibit delay line as the Gray dibits are, and
shifted into the read and write values with their parities and the weakest
magnitude. The servo gate level is delayed so that it reaches the end-of-field
logic together with the decisions of the same row. The field therefore ends in
one stage for all of its causes (last dibit, RRO window passed, gate low or
servo mark missing), and the word leaves at the same latency for each.

``kkp_servo_outq`` merges the two word streams into the four-word output queue.
An RRO word that is finished before its PES word, as after an early gate fall or
a missing servo mark, waits in a two-entry holding queue and enters the output
queue in the cycle after its PES word. Each command reserves one word, or two
with the fields enabled, and a command is taken only while at most one earlier
wedge holds words, so the output queue never overflows and the words of two
wedges never interleave.

The PES budget of each build is given in the following table. The burst DFTs
accumulate one group of samples per cycle, so the stages after the last sample
do not depend on the lane count.

=========================================== ============= =============
Stage after the last burst sample           Large build   Small build
=========================================== ============= =============
ADC port register                           1             1
DC removal and gain                         2             2
Burst products, lane sum and accumulation   3             3
Magnitude (absolute values, CORDIC)         9             9
Differences, sum and numerator              2             2
Division (operands and 13 quotient bits)    14            14
PES and result word                         1             1
Output queue register                       1             1
Total, against the limit of 48              33            33
=========================================== ============= =============

The total is measured in both builds by the unit tests ``test-servo_large`` and
``test-servo_small``, which check the cycle of every result word taken without
backpressure.

The RRO word's budget is given in the following table, counted from the cycle
that carries the RRO field's last sample. The same count applies from the last
sample of the RRO window and from the gate's first low cycle.

=========================================== ============= =============
Stage after the named cycle                 Large build   Small build
=========================================== ============= =============
ADC port register                           1             1
DC removal and gain                         2             2
Symbol, dibit and dibit delay               4             4
Dibit select                                1             1
Value and parity update                     1             1
RRO word into the holding queue             1             1
Output queue register                       1             1
Total, against the limit of 48              11            11
=========================================== ============= =============

The unit alone meets the 3.0 ns clock at the slow corner in
synthesis (``make synth-servo``: 32,333 cells, 5,450 um2, worst slack 216 ps at the
result port and 295 ps between registers, on the RRO mark search).
