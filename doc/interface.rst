=====================================
Kokopu-RDC Interface Specification
=====================================

.. sectnum::

Overview
========

Kokopu-RDC is a dual-reader hard-disk read channel. Samples of one or two readers
enter from the ADC port, are resampled to the baud rate, equalized, detected and
decoded, and leave as 64-bit user data beats on ``m_rdata`` with one status word per
sector on ``m_stat``. Firmware programs the block over APB4 and the disk formatter
issues 64-bit command words on ``s_cmd``. Write data enters on ``s_wdata`` and
leaves as NRZ words on ``m_nrz``. Servo wedges are reported on ``m_servo``.

Two builds are shipped from one source. They are selected by the parameters of
``kkp_top`` and by the file lists ``rtl/kkp_large.f`` and ``rtl/kkp_small.f``.

The build parameters are listed in the following table.

========== ===== ===== ==================================================
Parameter  Small Large Meaning
========== ===== ===== ==================================================
READERS    1     2     Readers, each with its own ADC lanes
LANES      4     8     ADC samples per reader per cycle
SLOTS      2     4     Sectors held in the sector buffer
========== ===== ===== ==================================================

Clocks and resets
=================

``clk`` runs the ADC port, the gates, every stream port and all logic except the
APB half of the register bridge. It is 333.33 MHz (3.0 ns) in the reference flow.
``pclk`` runs the APB port and is asynchronous to ``clk``. ``rst_n`` and
``presetn`` are active-low asynchronous resets, each released synchronously to its
own clock inside the block.

Registers, the zone table, the command queues and the statistics are all in the
``clk`` domain. Each APB access is carried to the ``clk`` domain by a request and
acknowledge handshake and completes there, and ``pready`` stays low until the
answer is back. The access phase of a register other than ``ZONE_CMD`` takes
about two ``pclk`` cycles plus ten ``clk`` cycles (12 cycles when the two clocks
are equal), and the zone-table accesses take longer (see `Zone table access`_).
The bridge assumes that ``pclk`` is no faster than ``clk``.

Reset of clk alone
------------------

A reset of ``clk`` alone returns every register to its reset value, clears the
valid bits of the zone table (the entries themselves are kept, but every entry
reads as not valid until it is written again), and drops every queued and active
command, every descriptor and every status word not yet taken, and empties the
averaging store and its staging region. No status word is
sent for a dropped command. While ``rst_n`` is low the block accepts nothing:
``s_cmd_tready``, ``m_stat_tvalid``, ``m_rdata_tvalid``, ``s_wdata_tready``,
``m_nrz_valid`` and ``m_servo_tvalid`` are low and the gates are ignored. A
servo wedge in flight and the servo output queue are dropped, so a wedge whose PES
word has left before the reset has no RRO word, and the first word on ``m_servo``
after the reset is a PES word. A gate that is high when ``rst_n`` is released
counts as a rise that no command expects.

An APB access made while the ``clk`` side is in reset completes with ``pslverr``
high, ``prdata`` zero and no effect. The ``clk`` side is ready again at most three
``clk`` cycles plus six ``pclk`` cycles after ``rst_n`` is released. An access
that starts before the ``clk`` side is ready completes in the same way, so an
access that starts within that bound may complete either way, and an access that
starts after it completes normally.

An access whose ``pready`` has not risen when ``rst_n`` falls completes with
``pslverr`` high and ``prdata`` zero. The reset removes its effect on the
registers, and a ``ZONE_CMD`` write cut in this way leaves its entry whole, with
either its old or its new contents, and not valid like every other entry. What
the access caused at another port before the reset stays. An abort, for
example, may already have sent status words or data beats.

``s_cmd_tready`` rises within four ``clk`` cycles after ``rst_n`` is released. A
command word offered from the first cycle waits for it and is not lost.

Reset of pclk alone
-------------------

A reset of ``pclk`` alone resets only the APB half of the bridge. The channel
keeps running, with its registers, commands, gates and statuses untouched. An
access in flight when ``presetn`` falls is completed on the ``clk`` side at most
once, and its answer is dropped. While ``presetn`` is low ``pready`` is low.

After ``presetn`` is released the bridge waits eight ``pclk`` cycles, and then for
any access still completing on the ``clk`` side, before it starts the next access.
An access that starts in the first cycle after the reset is therefore taken
normally, with ``pready`` held low a few cycles longer.

Ports
=====

All ports except the APB port are synchronous to ``clk``. Buses of samples are
packed with lane 0 (the earliest sample) in the least significant bits and reader 0
below reader 1. Sample ``l`` of reader ``r`` is at bits
``[(r*LANES + l)*8 +: 8]`` of ``adc_smp``.

The ports of ``kkp_top`` are listed in the following table.

==================== ====== ================ =====================================================
Port                 Dir    Width            Description
==================== ====== ================ =====================================================
clk                  in     1                Channel clock
rst_n                in     1                Channel reset, active low, asynchronous assertion
pclk                 in     1                APB clock
presetn              in     1                APB reset, active low, asynchronous assertion
paddr                in     12               APB4 address (byte)
psel                 in     1                APB4 select
penable              in     1                APB4 enable
pwrite               in     1                APB4 write
pwdata               in     32               APB4 write data
pstrb                in     4                APB4 byte strobes
pprot                in     3                APB4 protection (ignored)
prdata               out    32               APB4 read data
pready               out    1                APB4 ready
pslverr              out    1                APB4 error
adc_vld              in     1                ADC samples valid (high in every cycle of operation)
adc_smp              in     READERS*LANES*8  ADC samples, signed two's complement
rd_gate              in     1                Read gate, one assertion per fragment
wr_gate              in     1                Write gate, one assertion per fragment
servo_gate           in     1                Servo gate, one assertion per wedge
s_cmd_tvalid         in     1                Command stream valid
s_cmd_tready         out    1                Command stream ready
s_cmd_tdata          in     64               Command word
m_stat_tvalid        out    1                Status stream valid
m_stat_tready        in     1                Status stream ready
m_stat_tdata         out    64               Status word
m_stat_tuser         out    8                Averaging status of a read sector
m_rdata_tvalid       out    1                Read data valid
m_rdata_tready       in     1                Read data ready
m_rdata_tdata        out    64               Read data beat
m_rdata_tlast        out    1                Last beat of a sector
s_wdata_tvalid       in     1                Write data valid
s_wdata_tready       out    1                Write data ready
s_wdata_tdata        in     64               Write data beat
s_wdata_tlast        in     1                Last beat of a sector
m_nrz_valid          out    1                NRZ word valid
m_nrz_ready          in     1                NRZ word ready (write serializer)
m_nrz_data           out    8                NRZ bits, bit 0 first on the medium
m_nrz_pcomp          out    16               Precompensation code per bit, 2 bits each, bit 0's code in [1:0]
m_servo_tvalid       out    1                Servo result valid
m_servo_tready       in     1                Servo result ready
m_servo_tdata        out    64               Servo result word
m_servo_tlast        out    1                Last word of a wedge
irq                  out    1                Interrupt, active high, level
==================== ====== ================ =====================================================

Sector format
=============

Recorded sector
---------------

A sector is recorded as one fragment, or as two when a servo wedge splits it. Every
fragment is laid out as follows, in recording order.

=============== ========== ====================================================
Field           Bits       Content
=============== ========== ====================================================
Preamble        128        NRZ pattern 1100 repeated (the 2T pattern)
SM1             32         0x80F5B4A3, most significant bit first
Data, part A    1024       Codeword bits (fewer only if the fragment holds fewer)
SM2             32         0x548C1BE0, most significant bit first
Data, part B    rest       Remaining codeword bits of the fragment
Postamble       16         NRZ pattern 1100 repeated
=============== ========== ====================================================

SM2 is placed after the fragment's first 1,024 data bits (distance G = 1,024). An
unsplit sector has 36,864 data bits and is 37,072 bits long. The read gate of a
fragment rises no more than 64 bit times before its first preamble bit and falls
no earlier than its last postamble bit.

Codeword and information layout
-------------------------------

The codeword has 36,864 bits in 96 columns of 384. Codeword bit ``n`` is in column
``n / 384`` at row ``n % 384`` and is recorded in order of ``n``. Bits 0 to 33,023
(columns 0 to 85) are information and bits 33,024 to 36,863 (columns 86 to 95) are
parity. Information bit ``i`` is, before scrambling:

* user bit ``i`` for ``i`` below 32,768, where user bit ``i`` is bit ``i % 64`` of
  user beat ``i / 64`` (beat 0 first),
* bit ``31 - (i - 32768)`` of the CRC for ``i`` from 32,768 to 32,799,
* zero for ``i`` from 32,800 to 33,023.

The CRC is CRC-32 with polynomial 0x04C11DB7, processed one user bit at a time in
the order of ``i`` without reflection, with the register set to the bitwise
complement of the sector's LBA (low 32 bits) before the first bit and no final
inversion. In the register's update the incoming bit is exclusive-ORed into bit 31
before the shift.

Every information bit is exclusive-ORed with the scrambler sequence ``s[i]``, where
``s[i] = s[i-18] XOR s[i-23]`` and ``s[-1]`` to ``s[-23]`` are all ones. The parity
bits are not scrambled. A read sector that reaches the formatter is descrambled, so
the formatter always sees user bits.

Split sectors
-------------

A command field ``split=S@B`` breaks sector ``S`` after ``B`` bytes of its data:
codeword bits 0 to ``8B - 1`` are recorded in the first fragment and the rest in the
second. Each fragment has its own preamble, SM1, SM2 and postamble. Legal values of
``B`` are 256 to 4,352 inclusive. Any other value makes the command illegal.

Commands
========

Command words
-------------

The formatter sends commands on ``s_cmd`` as 64-bit words. A read or a write is two
words and a servo command is one. Reserved bits must be zero and are ignored.

The first word of every command is laid out as follows.

========= ============= ===========================================================
Bits      Field         Meaning
========= ============= ===========================================================
63:60     op            1 read, 2 write, 3 servo; other values are illegal opcodes
59:54     zone          Zone entry (read and write)
53:45     count         Sectors, 1 to 256 (read and write)
44        split         The command carries a split sector
43:36     split_sector  Index within the command of the sector that is split
35:23     split_bytes   Split offset B in bytes
22        keep          Keep the sector's LLRs in the averaging store (read only)
21        avg           Combine the sector with the averaging store (read only)
59:44     wedge         Wedge number (servo only)
========= ============= ===========================================================

The second word of a read or write holds the LBA of its first sector in bits 47:0.
Sector ``k`` of the command has LBA ``lba + k``.

A read or write is illegal when its zone entry is not valid (see `Zone table`_),
when count is zero or above 256, or when split is set and either split_sector is
not below count or split_bytes is outside 256 to 4,352, and a read is illegal
when keep or avg is set and count is not 1. In a write, keep and avg are
reserved. An illegal command is
still dispatched in turn and takes exactly its fragments (count, plus one when
split is set and count is not zero). Its samples or write data are discarded, no
NRZ is driven, and each of its sectors reports failed with the illegal-command
flag.

In the C model and the testbench, commands are written as text, one per line:

``zone 14 ratio=0.9375 target=gpr3 budget=3``
  Loads zone entry 14 through the register port.
``read zone=14 count=32 split=9@1874``
  Reads 32 sectors from zone 14; sector 9 is split after 1,874 bytes.
``read zone=14 count=1 avg keep``
  Reads one sector, combined with the averaging store and kept in it (see
  `Soft averaging`_). Either word may be given alone.
``write zone=14 count=32 split=9@1874``
  Writes 32 sectors.
``servo wedge=417``
  Demodulates one servo wedge.
``stats read``
  Reads the statistics registers.

Status words
------------

Every read or write sector yields one status word on ``m_stat``, in command order
across reads and writes. A read sector also yields 512 beats on ``m_rdata`` (the
last with ``tlast``), failed or not, and its status word leaves after its last beat.
The data beats of a sector that failed without a decoder pass are zero.

The status word is laid out as follows.

========= ============= ===========================================================
Bits      Field         Meaning
========= ============= ===========================================================
63:60     kind          1 read sector, 2 write sector
59        ok            Sector good
57:48     flags         See the following table
47:44     iterations    Global iterations used (0 when none ran)
43:32     unsat         Unsatisfied parity checks of the released result
31:0      lba           Low 32 bits of the sector's LBA
========= ============= ===========================================================

The flags are listed in the following table.

==== ============== ================================================================
Bit  Flag           Set when
==== ============== ================================================================
0    recovered      SM1 was missed and the data was aligned from SM2
1    truncated      The fragment's last data bit was never detected (the read gate
                    fell early, or bauds were lost)
2    forced         The scheduler ended the sector before its budget was used
3    overrun        The sector had no buffer slot for its capture, or gave its slot
                    to a later sector (see `Status order`_)
4    sync_fail      Both sync marks were missed in a fragment
5    miscorrection  The syndrome was satisfied but the CRC failed
6    illegal        The command was illegal
7    aborted        The sector was ended by a firmware abort or the timeout
8    write_fault    The write gate fell early or write data arrived too late
==== ============== ================================================================

Each status word carries the sector's averaging status on ``m_stat_tuser``, valid
with ``m_stat_tvalid``. It is zero for write sectors and for read sectors with
neither keep nor avg set, and laid out as follows (see `Soft averaging`_).

==== ======== =====================================================================
Bits Field    Meaning
==== ======== =====================================================================
3:0  reads    Reads combined in the sector's decoder passes: 0 when no pass started, 1
              when the store was not used, and 1 + ``c`` when it was used with
              ``c`` reads in it
4    used     The decoder passes combined the store with this read
5    updated  A keep sweep added this read to the store
6    full     The store already held eight reads of this LBA and was left unchanged
7    busy     Not kept, because the staging region held an older keep sector that
              had not been swept
==== ======== =====================================================================

A read sector's status word is taken within three sector times of the last cycle
in which the read gate of the sector's last fragment is high, when
``m_rdata_tready`` and ``m_stat_tready`` stay high and the zone's ratio is at most
0.9375 (2.5 Gb/s in the large build, 1.25 Gb/s in the small build). Above that
ratio the scheduler's deadline still applies, but the bound is not promised. The
sector time is the number of whole ``clk`` cycles that an unsplit sector of 37,072
bauds takes at its zone's step ``s``, ``floor(37,072 * s / 2^(22 + log2 LANES))``,
which is 4,942 cycles at ratio 0.9375 in the large build. Each overrun sector
released ahead of a sector takes 513 cycles of ``m_rdata`` and ``m_stat`` (512
beats and the status word), which the bound does not include, so a long run of
read gates cut short can delay the sectors behind it past the bound.

The scheduler starts a global iteration only when its worst-case length fits
before that bound less the release time and an allowance for the read path's
latency, and ends the sector otherwise with its last result and the forced flag.
While every buffer slot is busy, the oldest sector's bound is pulled in to
``T - floor(T/64) - 536`` cycles after the newest sector's capture starts, where
``T`` is the newest sector's sector time, so that its slot is free before the next
whole sector's capture starts unless status words ahead of it are still
waiting. The
worst-case lengths and the allowance are given in the Kokopu-RDC Sector Buffer,
sections "Deadlines" and "Pass lengths".

Servo result words
------------------

Each servo command yields a PES word on ``m_servo``, and a second word, the RRO
word, when the repeatable-runout fields are enabled for that command
(``SV_RRO.ENABLE`` as sampled when the demodulator takes the command at its servo
gate). ``m_servo_tlast`` is high on the last word of each wedge, which is the PES
word with the fields disabled and the RRO word with them enabled. Bit 7 of every
word is its type, 0 for a PES word and 1 for an RRO word.

The PES word is laid out as follows.

========= ============= ===========================================================
Bits      Field         Meaning
========= ============= ===========================================================
63:48     wedge         Wedge number from the command
47:32     track         Track ID after Gray decoding
31:16     pes           Position error, signed, LSB 1/4096 track
15:8      confidence    Weakest Gray-dibit magnitude
7:0       flags         Bit 0 mark missing, bit 1 low confidence, bits 6:2 zero,
                        bit 7 type (0)
========= ============= ===========================================================

The RRO word is laid out as follows.

========= ============= ===========================================================
Bits      Field         Meaning
========= ============= ===========================================================
63:48     wedge         Wedge number from the command
47:32     rro_read      Read correction, signed, LSB 1/4096 track
31:16     rro_write     Write correction, signed, LSB 1/4096 track
15:8      confidence    Weakest dibit magnitude of the RRO values
7:0       flags         Bit 0 RRO mark missing, bit 1 low confidence, bit 2 read
                        value parity error, bit 3 write value parity error, bits
                        6:4 zero, bit 7 type (1)
========= ============= ===========================================================

Command acceptance
------------------

Every word offered on ``s_cmd`` is taken in order. The first word of a read or a
write is held until its second word arrives, and the command then joins the read
and write queue. A servo command joins the servo queue. A first word whose op is
not 1, 2 or 3 is taken as a one-word command and dropped. It is counted in
``ERR_CMD`` and sets ``IRQ_STAT.CMD``. No status word is sent for it.

A read or write is outstanding from the cycle its second word is taken until its
last status word has left on ``m_stat``. A read or write of count zero has no status
word, and is outstanding until it has been dispatched and the last status word of
every earlier command has been merged. At most eight reads and writes (QDEPTH,
reported in ``BUILD``) may be outstanding. Within that limit, and while fewer than
four servo commands wait for their servo gates, ``s_cmd_tready`` is never low. The
second word of a ninth outstanding read or write is held off, at most until the
last status word of the oldest command has left on ``m_stat``, and every first
word is held off while four servo commands wait. Nothing is lost in either case. A formatter that keeps within the
limit can therefore issue a servo command at any time and have it taken at once,
however long the reads and writes ahead of it take.

Dispatch and fragments
----------------------

Reads and writes are dispatched one at a time, in order. A command is dispatched
when the previous one has ended, and it then reads its zone entry from the zone
table and decides whether it is legal (see `Illegal commands`_). A legal command
drives its zone entry on the read path's zone port from dispatch until the next
dispatch. A command ends when all of its fragments have been taken and the gate
of its last fragment has fallen. A command of count zero ends at once.

Each rise of ``rd_gate`` or ``wr_gate`` while the active command expects a
fragment of that kind takes the next fragment of the command. A command has
count fragments, plus one when split is set. Sector ``k`` is one fragment, except
the split sector, which is two fragments in a row (its first and second part).
The split sector is sector ``split_sector``, or the last sector when
``split_sector`` is not below count (which makes the command illegal). The gate
is passed to the read or write path one ``clk`` cycle later and held until the
input gate falls.

The formatter must keep these timing rules, which let the dispatch finish before
the next gate.

* A read or write command is taken on ``s_cmd`` at least four ``clk`` cycles
  before its first gate rises.
* A gate is low for at least four consecutive ``clk`` cycles between two
  fragments, also between fragments of consecutive commands.
* A servo command is taken at least two ``clk`` cycles before its servo gate
  rises.
* When a read command uses a zone whose step differs from the previous
  command's, its first read gate rises at least 32 ``clk`` cycles after the
  previous command's last gate falls. The timing-recovery estimator takes the
  new step and its ratio from the zone entry at dispatch (Kokopu-RDC Numerics:
  Timing Recovery, section "Ratio"), and a read that keeps these rules is
  acquired on its own preamble.
* The first beat of a write sector is taken on ``s_wdata`` no later than 17
  ``clk`` cycles after the first rising edge at which ``wr_gate`` is sampled high
  for the sector's first fragment, and the sector's other beats are offered in
  the cycles that follow without a gap. A formatter that leaves
  ``s_wdata_tvalid`` low between the sector's beats must offer the first beat
  earlier by that number of cycles. The write path then keeps up with a
  serializer that takes a word in every cycle. A first beat taken one cycle
  later ends the sector with a write fault.
* After an abort of a write command, the next write gate rises only after the
  last aborted write status has left on ``m_stat``.

A rise of ``rd_gate`` or ``wr_gate`` that no command expects is ignored for the
whole of that assertion. This is the case with no active command, with an active
command of the other kind or with all its fragments taken, during an abort, and
while the gate of the other kind is still passed. The edge is counted in
``ERR_GATE`` and sets ``IRQ_STAT.GATE``. A rise of ``servo_gate`` with no servo
command waiting is handled in the same way.

Illegal commands
----------------

A read or write is illegal when, at its dispatch, its zone entry is not valid,
its count is zero or above 256, or split is set and either split_sector is not
below count or split_bytes lies outside 256 to 4,352, or it is a read with keep
or avg set and count not 1. Its illegality is decided
at dispatch, so a zone-table write made while the command waits in the queue
counts. An illegal command is counted in ``ERR_CMD`` and sets ``IRQ_STAT.CMD``.

An illegal command is dispatched in turn and takes exactly its fragments (count,
plus one when split is set and count is not zero, also for a count above 256). Its
gates are passed as for a legal command, its samples and write data arrive and are
discarded, and no NRZ is driven. Each of its sectors reports failed with the
illegal flag, with iterations and unsat zero. An illegal command whose zone entry
is not valid leaves the read path's zone port at the previous command's entry, so
the read path never runs on an illegal step. After a reset of ``clk`` that port
holds a default entry with step 8,388,608, budget 1 and every other field zero.

Abort and timeout
-----------------

Firmware aborts the reads and writes by writing one to ``CTRL.ABORT``. The
next-fragment timeout does the same when ``TIMEOUT`` is not zero and the active
command has waited ``TIMEOUT`` consecutive ``clk`` cycles for its next fragment.
The wait is counted from dispatch and from the fall of each fragment's gate, and
restarts at each fragment. When the path has room for it, the first aborted
descriptor of a timeout is offered at the rising ``clk`` edge that comes
``TIMEOUT`` + 3 edges after the first edge at which the gate is sampled low. A
gate first sampled high at edge ``TIMEOUT`` after that first low edge (or after
dispatch) takes its fragment, and no timeout fires. A gate first sampled high at
the next edge still takes its fragment, and the timeout aborts the sectors after
it. The timeout takes effect at edge ``TIMEOUT`` after the first low edge (or
after dispatch) when no gate is sampled high there. It aborts the reads and
writes whose second command word was taken at that edge or earlier, and a read or
write taken at a later edge runs normally. The timeout is counted in
``ERR_ABORT`` and sets ``IRQ_STAT.TIMEOUT``.

An abort fails every sector that has not yet been started, of the active command
and of every read and write queued at that moment, in command order. A sector has
been started when the gate of its first fragment has risen. A sector whose
fragment is being taken when the abort comes completes normally. A split sector
whose first fragment was taken and whose second was not reports aborted. Each
aborted sector reports failed with the aborted flag (and the illegal flag too if
its command was illegal), with iterations and unsat zero, and yields its 512 data
beats of zero on ``m_rdata`` if it is a read sector. The aborted sectors are
counted in ``ERR_ABORT``. When the last of them has been handed to the read and
write paths, ``IRQ_STAT.ABORT`` is set. An abort is in progress until
``IRQ_STAT.ABORT`` is set, and the formatter raises its next gate only after
that. Commands taken after the abort are not affected, and run normally once the
aborted ones have been handed over.

An aborted write sector is consumed in full. The formatter supplies all 512
beats of every aborted write sector on ``s_wdata`` (beats already taken count),
the write path discards them and drives no NRZ for them, and only then is that
sector's aborted status sent. A write sector whose data has not started yet
therefore still needs its 512 beats.

An abort with no active or queued read or write does nothing. A second abort
during an abort takes in the commands queued by then.

Status order
------------

Status words leave on ``m_stat`` in command order across reads and writes. The
read path hands each read sector's status after its last data beat, the write
path hands each write sector's status when the sector is complete, and the
statuses of one command leave before those of the next. ``m_stat`` never waits
for a later command. A command of count zero has no status word.

Status words wait for ``m_stat`` in a queue of two words. A read sector holds a
buffer slot from the start of its capture until its status word enters that
queue, which happens once its last data beat has been taken on ``m_rdata``, every
earlier status word has entered the queue and fewer than two words are waiting. A
slot freed in one cycle can take a capture that starts in the next. A read
sector's capture starts in the cycle in which the read gate of its first
fragment rises, delayed by the read path by a fixed number of cycles.

A read sector whose capture starts while every slot is allocated takes the slot
of the newest read sector that holds one, if the first read gate of that sector
rose fewer than ``T - floor(T/64)`` cycles before the new sector's first read
gate, where ``T`` is the newest sector's own sector time (see `Status words`_).
The newest sector is then displaced. A sector whose
read gate stays high from its preamble to its last data bit spans at least 0.99
of its sector time at a disk speed within 0.5% of nominal, so only a sector whose
read gate was cut short, or a split sector whose fragments are both short, is
displaced. The slot is not taken, and the new sector is reported with the
overrun flag, when the newest sector is a keep sector that is final (its
decoding has ended), or a keep or avg sector whose LBA a later write has marked
for emptying the averaging store (see `Soft averaging`_), or when its first read
gate rose at least ``T - floor(T/64)`` cycles earlier. A formatter that
holds ``m_rdata``, or holds ``m_stat`` with two words waiting, therefore keeps
slots allocated and causes overrun sectors.

An overrun sector, displaced or not, keeps its place in the status order. It
releases 512 zero beats and a status word with the overrun flag, the illegal and
aborted flags of its command (aborted also when an abort closed it between its
fragments), zero iterations, zero unsat and zero ``m_stat_tuser``. A displaced sector's own sync failure, truncation,
recovery, decoder results and averaging status are not reported, and a keep
sector that is displaced adds nothing to the averaging store.

Soft averaging
--------------

Firmware retries a failed sector by reading it again on a later revolution. With
soft averaging the channel LLRs of up to eight earlier reads of one sector are
combined with those of the current read, so a sector that fails on every single
read can still converge. Only the LLRs of the streaming soft detector are ever
kept, at codeword positions, so erased, missing and truncated positions count as
zero and a split sector or an SM2 recovery needs no special handling.

The block holds one averaging store and one staging region beside the slots of the
sector buffer. The store holds, at each of the 36,864 codeword positions, the sum
of the kept reads' LLRs, together with the 48-bit LBA of the sector and the number
``c`` of reads in the sum (0 when the store is empty, at most 8). The staging
region holds one keep sector's streaming LLRs until they are added to the store.
The store and the staging region change neither the slot count, the forced
termination nor the release bound. They decide only whether a newest keep or
avg sector can be displaced (see `Status order`_).

A read command of count 1 may carry keep, avg or both.

* **keep.** When the sector's capture starts, it takes the staging region if the
  region is free, and its streaming LLRs are copied there as they are captured.
  If an older keep sector still holds the region, the sector is not kept and
  reports busy, unless the sector displaced that older one, whose region it then
  takes. When the sector is final, its store step is made in command order
  among the keep sectors, once every older avg sector is final. A kept sector that
  failed, with at least one fragment aligned, is added to the store by a sweep
  (updated): a store that held another LBA is emptied first, and the store then
  takes the sector's LBA and one more read. A store that already holds eight
  reads of the LBA is left unchanged (full). A keep sector that converges, kept
  or not, empties a store that holds its LBA. The staging region is free once the
  step has ended. A sweep takes about 200 ``clk`` cycles and does not wait for
  the sector's release, so a formatter that holds off ``m_rdata`` delays no
  decoding.
* **avg.** At the sector's first decoder pass, the store is used if it holds
  reads of the sector's LBA. Every decoder pass of the sector then starts from
  the sum of the store and the sector's own channel LLRs, scaled back to six bits
  by a right shift chosen by the number of reads combined (Kokopu-RDC Sector
  Buffer, section "Soft averaging"). Otherwise the sector is decoded alone, as a
  read without avg, and reports reads 1 with used clear. The first pass of an avg
  sector waits until every older keep sector's step has ended and every older
  rewrite of a kept LBA has emptied the store, so the combination always holds
  every earlier kept read. That wait lasts at most the older sector's deadline
  and one sweep. A sector that the wait holds past its own deadline is ended by
  the scheduler's usual rules, with the forced flag.

A write sector of a legal write command empties the store when the store holds
its LBA, in command order after every older keep or avg sector of that LBA is
final and swept, whether the write succeeds or faults. An avg read of the
rewritten sector therefore never combines data recorded before the rewrite.

Firmware empties the store by writing one to ``CTRL.AVG_CLR``. The clear is held
while a sweep runs or while an avg sector that has combined the store is not
final, and ``AVG_STAT.CLR_PEND`` reads high while it is held. It takes effect in
the first cycle in which both have ended. A reset of ``clk`` empties the store,
frees the staging region and drops a held clear. ``AVG_STAT`` and ``AVG_LBA``
give the number of reads in the store and its LBA, which is meaningful only
while the number is not zero.

Servo commands
--------------

Servo commands are served in order, one per servo gate. At the rise of
``servo_gate`` with a servo command waiting, the gate is passed to the servo
demodulator one ``clk`` cycle later together with the command's wedge number.
Servo commands wait neither for reads and writes nor for their status words.

Each servo command yields its words on ``m_servo`` in command order, with the
wedge number from the command: the PES word alone, or the PES word and then the
RRO word when ``SV_RRO.ENABLE`` was set when the command was taken. The words of
one wedge are never separated by a word of another wedge. The demodulator takes
reader 0's samples at ``adc_smp``, and the wedge's sample 0 is lane 0 of the cycle
in which ``servo_gate`` rose. The search windows, the field offsets and the burst
lengths are counted in samples from sample 0, as the Kokopu-RDC Numerics: Servo
Demodulator gives them, in both builds alike. The mark is placed at the largest
mark correlation among the first sample of the search window at which the
correlation reaches the threshold and the seven samples after it, and the Gray
field and the bursts are read at fixed offsets from there. A wedge whose mark is
not found by the end of its search window yields a PES word with the mark-missing
flag set and track, PES and confidence zero.

With the fields enabled, the RRO mark is searched for in its own window after
burst D, placed by the same rule, and the two RRO values are decided from the
dibits that follow it. The RRO word has both values and its confidence zero and
the RRO mark-missing flag set in each of these cases:

* The servo mark is missing. The RRO word then follows the PES word at once.
* No RRO mark crossing lies in the RRO window.
* ``servo_gate`` is low, after the wedge's start, in a cycle no later than the one
  that carries the last sample of the RRO field (or of the RRO window when no
  crossing is found). The samples from that cycle on are not used for the RRO
  field. The bursts and the PES do not depend on the gate, as in release 1.0.
  The wedge starts in the cycle in which the demodulator takes the command, which
  is the cycle after the gate's rise when the command is taken at once, so the
  earliest cycle that can end the field is the second cycle after the rise.

The PES word is on ``m_servo`` 33 ``clk`` cycles after the cycle in which the last
sample of burst D is on ``adc_smp``, or 26 cycles after the cycle that carries the
last sample of the search window when the mark is missing, whether the fields are
enabled or not. The RRO word's latencies are given in the numerics chapter's
section "Latency" and are at most 48 cycles. Each latency holds when no earlier
word is waiting. A word is held until ``m_servo_tready``.

The demodulator takes a new command while no wedge's samples are being taken and
at most one earlier wedge has words held or reserved in its result stages and
output queue. The queue holds four words, and a taken command reserves one or two
words by its latched enable, so with the fields enabled at most two words are held
or reserved when a command is taken, and with the fields disabled the rule is that
of release 1.0. A wedge's samples are taken up to the last sample of burst D, or
the last sample of the search window when the mark is missing, and with the fields
enabled and the mark found up to the end of the RRO field, the end of the RRO
window when no RRO crossing is found, or the gate's fall, whichever ends the RRO
field. A command passed at a gate while the demodulator takes none waits and is
taken late. Its wedge is then counted from the cycle before it is taken, so it
normally ends with the mark missing. A further rise of ``servo_gate`` while that
command still waits is ignored and counted in ``ERR_GATE``, and its command stays
queued for the next gate.

The servo error cases are listed in the following table.

====================================== =============================================================
Case                                   Outcome
====================================== =============================================================
Servo mark not found                   PES word with the mark-missing flag, then with the fields
                                       enabled the RRO word with the RRO mark-missing flag at once
RRO mark not found                     RRO word with zero values and the RRO mark-missing flag
Servo gate ends inside the RRO field   The same RRO word, sent after the gate's fall
Parity error in an RRO value           The decided value with its parity-error flag
Servo gate with no command waiting     Ignored, counted in ``ERR_GATE``
====================================== =============================================================

Concurrent requests
-------------------

The outcome of requests that meet on one resource is given in the following
table.

====================================== =============================================================
Case                                   Outcome
====================================== =============================================================
Zone-table write during a command      The active and earlier commands keep the entry they read at
                                       dispatch. Commands dispatched after the write completes on the
                                       ``clk`` side read the new entry. A write and a dispatch in the
                                       same cycle are ordered dispatch first.
Register write during a read           Takes effect on the unit's configuration input in the cycle
                                       after the write completes. Commands and gates are not held.
                                       A unit that needs a steady value within a fragment samples it
                                       at the fragment start, as its own numerics chapter states.
APB access while ``clk`` is in reset   Completes with ``pslverr`` and no effect.
Reads and writes beyond the limit      ``s_cmd`` holds off the second word without loss.
Gate edge with no command              Ignored for the whole assertion, counted in ``ERR_GATE``,
                                       ``IRQ_STAT.GATE`` set.
Servo register write during a wedge    The wedge keeps the servo and RRO fields latched when its
                                       command was taken, including ``SV_RRO.ENABLE``, so its word
                                       count and ``m_servo_tlast`` follow the latched enable. The
                                       write applies from the next command taken.
Reset of ``clk`` between a wedge's     The RRO word is dropped, so the wedge ends after its PES word
words                                  without ``m_servo_tlast``. The first word after the reset is
                                       a PES word.
Reset of ``clk`` alone                 As described in `Reset of clk alone`_.
Reset of ``pclk`` alone                As described in `Reset of pclk alone`_.
Abort of a write command               Every not-yet-started write sector is consumed in full (512
                                       beats) before its aborted status is sent.
Abort and timeout in one cycle         One abort.
Abort during a gate                    The sector of that fragment completes normally.
Two keep sectors                       The younger is kept only if the older's store step has ended
                                       when the younger's capture starts, or if the younger
                                       displaced the older. Otherwise it reports busy.
                                       Store steps are made in command order.
Keep sweep and firmware clear          The clear is held until the sweep ends and then empties the
                                       store, including the read just added.
Avg sector and firmware clear          A clear written after the sector's first pass started, or in
                                       that cycle, is held until the sector is final. Every pass of
                                       the sector uses the same combination.
Keep sweep and avg load                They never overlap. An avg sector waits for every older
                                       keep sector's step, and a keep sector's step waits for every
                                       older avg sector to be final.
Write of the store's LBA and older     The store is emptied after every older keep or avg sector of
keep or avg sectors of it              that LBA is final and its step has ended. Younger avg sectors
                                       wait for it.
Reset of ``clk`` during a sweep or an  The store is empty and the staging region free after the
avg sector's decode                    reset. An access right after the reset sees ``AVG_STAT`` zero.
====================================== =============================================================

Zone table
==========

The zone table has 64 entries of 256 bits. Firmware writes an entry by loading the
eight staging registers ZONE_W0 to ZONE_W7 and then writing ZONE_CMD. A command
latches its zone entry when it is dispatched, so a zone-table write affects only
commands dispatched after it.

The zone entry is laid out as follows.

========= ============= ===========================================================
Bits      Field         Meaning
========= ============= ===========================================================
23:0      step          NCO step, samples per baud (1/ratio), unsigned, LSB 2^-22
27:24     budget        Global-iteration budget, 1 to 15
28        freeze        Equalizer tap and target adaptation stopped
31        valid         Entry valid
39:32     g0            Target tap 0, signed, LSB 1/32
47:40     g1            Target tap 1
55:48     g2            Target tap 2
159:64    seed0         Reader 0 equalizer seed, tap k at [64+8k +: 8], signed, LSB 1/64
255:160   seed1         Reader 1 equalizer seed, tap k at [160+8k +: 8]
========= ============= ===========================================================

An entry is valid only if its valid bit is set, its step lies between 4,236,671
(ratio 0.99, 2^22 / 0.99 rounded up) and 8,388,608 (ratio 0.5) inclusive, and its
budget is not zero. A command naming an entry that is not valid is illegal. The
step of a ratio must be rounded to nearest or up, because a step truncated from
ratio 0.99 (4,236,670) is not valid.

Registers
=========

Register map
------------

Registers are 32 bits wide at word-aligned byte addresses, and the two low address
bits are ignored. Writes honour ``pstrb`` byte by byte: a byte not strobed keeps
its value, except in ``CTRL``, ``IRQ_STAT`` and ``ZONE_CMD``, where it writes
zeros. ``pprot`` is ignored. A read or write of an address not in the map
completes with ``pslverr`` high, ``prdata`` zero and no effect. A write to a
read-only register is ignored without an error. Bits not listed read as zero.

The registers are listed in the following table. Access RW is read and write, RO
is read-only, W1C is write one to clear and WO reads as zero.

======= ============ ====== ============= ==========================================================
Address Name         Access Reset         Content
======= ============ ====== ============= ==========================================================
0x000   ID           RO     0x4B4B0102    [31:16] block code 0x4B4B, [15:8] major and [7:0] minor release
0x004   BUILD        RO     build         [7:0] READERS, [15:8] LANES, [23:16] SLOTS, [31:24] QDEPTH
0x008   CTRL         WO     0             Actions, see below
0x00C   STATUS       RO     0             Queue and command state, see below
0x010   IRQ_STAT     W1C    0             Interrupt causes, see below
0x014   IRQ_EN       RW     0             Interrupt enables, bits as IRQ_STAT
0x018   TIMEOUT      RW     0             Next-fragment timeout in ``clk`` cycles, 0 is off
0x01C   ERR_GATE     RO     0             [15:0] read and write gate edges with no command,
                                          [31:16] servo gate edges with no command
0x020   ERR_CMD      RO     0             [15:0] illegal reads and writes, [31:16] illegal opcodes
0x024   ERR_ABORT    RO     0             [15:0] aborted sectors, [31:16] timeouts
0x028   SNR_THR      RW     0             [15:0] SNR threshold, signed, LSB 1/16 dB
0x030   AVG_STAT     RO     0             [3:0] reads in the averaging store, [8] CLR_PEND,
                                          [31:16] bits 47:32 of the store's LBA
0x034   AVG_LBA      RO     0             Bits 31:0 of the store's LBA
0x040   TA_THR       RW     0x000002BC    Front end, asperity threshold
0x044   TA_GUARD     RW     0x00001020    Front end, asperity guard spans
0x048   SM_CFG       RW     0x00002002    Sync-mark detector
0x04C   SM_WIN       RW     0x0A028096    Sync-mark search windows
0x050   LOOP_GAIN    RW     0xF0069944    Timing and gain loops
0x054   LMS_GAIN     RW     0             Equalizer adaptation
0x058   SKEW         RW     0             Down-track reader skew
0x05C   DEC_CFG      RW     0x00000004    Decoder and scheduler
0x060   FE_CFG       RW     0x00300000    Front-end corrections
0x064   PCOMP        RW     0x00000090    Write precompensation table
0x068   NP_IDX       RW     0             Soft-detector table index
0x06C   NP_DATA      RW     0             Soft-detector table data, a write stores the entry
0x070   SV_SAM       RW     0x096046F8    Servo mark pattern and correlation threshold
0x074   SV_WIN       RW     0x01FF017F    Servo mark search window
0x078   SV_FMT       RW     0x10040110    Servo Gray bits, burst period, confidence limit, gain
0x07C   SV_BURST     RW     0x05040111    Servo burst offset, length and spacing
0x090   SV_RRO       RW     0x04B00C00    Servo RRO enable, bits per value and mark threshold
0x094   SV_RWIN      RW     0x02A00280    Servo RRO mark search window
0x098   SV_RMARK     RW     0x000000E4    Servo RRO mark pattern
0x080   ZONE_CMD     RW     0             [5:0] entry, [8] operation (0 write, 1 read back)
0x084   ZONE_VLD0    RO     0             Entries 0 to 31 valid, bit n for entry n
0x088   ZONE_VLD1    RO     0             Entries 32 to 63 valid, bit n for entry 32 + n
0x0A0   ZONE_W0..W7  RW     0             Zone entry staging, W0 at 0x0A0 to W7 at 0x0BC
0x0C0   STAT_SNAP    WO     0             A write of any value takes a statistics snapshot
0x0C4   STAT_OK      RO     0             Read sectors reported ok
0x0C8   STAT_FAIL    RO     0             Read sectors reported failed
0x0CC   STAT_SNR     RO     0x7FFF0000    [15:0] latest SNR margin, [31:16] lowest since clear
0x0D0   STAT_HIST    RO     0             16 words at 0x0D0 to 0x10C, word n counts read sectors
                                          that used n global iterations
======= ============ ====== ============= ==========================================================

The reset value of LOOP_GAIN is the recommended setting of the timing loop's
gains and schedule (Kokopu-RDC Numerics: Timing Recovery, section on the tracking
gains). Firmware that changes the timing loop's fields writes them by
read-modify-write, which keeps the gain loop's shifts in bits 27:20.

Control and state
-----------------

The bits of ``CTRL`` act in the cycle the write completes on the ``clk`` side and
are listed in the following table.

==== ========== ===================================================================
Bit  Name       Action of a one
==== ========== ===================================================================
0    ABORT      Abort the active and queued reads and writes (`Abort and timeout`_)
1    STAT_CLR   Clear the live statistics (counts, histogram and SNR margins)
2    ERR_CLR    Clear ``ERR_GATE``, ``ERR_CMD`` and ``ERR_ABORT``
3    AVG_CLR    Empty the averaging store, held as `Soft averaging`_ describes
==== ========== ===================================================================

The fields of ``STATUS`` are listed in the following table.

======= =============== ==============================================================
Bits    Field           Meaning
======= =============== ==============================================================
3:0     outstanding     Reads and writes taken whose last status is not yet merged
7:4     queued          Reads and writes waiting for dispatch
10:8    servo           Servo commands waiting for their servo gates
16      active          A read or write is dispatched
17      active_write    The dispatched command is a write
18      aborting        An abort is in progress
======= =============== ==============================================================

Interrupts
----------

``irq`` is high while any bit of ``IRQ_STAT`` is set together with the same bit of
``IRQ_EN``. It is a register and follows a change within two ``clk`` cycles. A
cause arriving in the cycle of a clearing write wins. The causes are listed in the
following table.

==== ========== ===================================================================
Bit  Name       Set when
==== ========== ===================================================================
0    GATE       A read, write or servo gate edge came with no command
1    CMD        An illegal read or write was dispatched, or an illegal opcode taken
2    TIMEOUT    The next-fragment timeout fired
3    ABORT      An abort has handed over the last of its aborted sectors
4    FAIL       A status word with ok clear passed to ``m_stat``
==== ========== ===================================================================

The error counters stop at 0xFFFF and the statistics counters at 0xFFFFFFFF.

Zone table access
-----------------

A write of ``ZONE_CMD`` with operation 0 copies ``ZONE_W0`` to ``ZONE_W7`` into
the entry and decides its validity by the rules of `Zone table`_. A write with
operation 1 loads the entry into ``ZONE_W0`` to ``ZONE_W7``, where bit 31 of
``ZONE_W0`` then reads as the entry's validity and not as its stored valid bit.
In both cases the APB access completes only when the table has been written or
read. On the ``clk`` side a read takes 4 ``clk`` cycles and a write 28, where
other registers take 2, because the ratio of the entry's step is formed before
the entry and its ratio are stored together (Kokopu-RDC Numerics: Timing
Recovery, section "Ratio"). An entry never written since power-up reads back an
undefined value.

Configuration registers
-----------------------

The configuration registers from ``TA_THR`` to ``FE_CFG`` are passed whole to the
units that use them, which define their fields in their numerics chapters. A write
of ``NP_DATA`` stores the value and writes it, at the index held in ``NP_IDX``,
into the soft detector's table in the following cycle. The table cannot be read
back, and ``NP_DATA`` reads the last value written.

The servo registers from ``SV_SAM`` to ``SV_BURST`` and from ``SV_RRO`` to
``SV_RMARK`` are passed whole to the servo demodulator in the same way. Their fields and limits are given in the
Kokopu-RDC Numerics: Servo Demodulator, section "Registers used", and their
reset values suit the nominal servo format of that chapter. The demodulator
samples them when it takes a servo command, so a write affects only the wedges
of later commands.

Statistics
----------

The statistics are kept live and read through a snapshot. A write of
``STAT_SNAP`` copies the live values into ``STAT_OK``, ``STAT_FAIL``,
``STAT_SNR`` and ``STAT_HIST`` at once, and ``CTRL.STAT_CLR`` clears the live
values and leaves the snapshot. Every read status word that passes to ``m_stat``
adds one to ``STAT_OK`` or ``STAT_FAIL`` by its ok bit, and one to the histogram
word selected by its iterations field. Write statuses are not counted.

The SNR margin is taken from the equalizer's mean squared error ``E`` (16 bits,
unsigned) of each read fragment, those of illegal commands included, when the
fragment ends, which can be after its sector's status word has left. Its error
power in dB is found without a divide, and it agrees with 10 log10 ``E`` within
0.45 dB.

* ``L`` is the position of the highest one in ``E``, or 0 when ``E`` is 0 or 1.
* ``F`` is bits 14 to 11 of ``E`` shifted left by 15 - ``L``, that is the four
  bits below the highest one.
* ``Q`` = 16 ``L`` + ``F`` is the base-2 logarithm, LSB 1/16.
* ``D`` = 3 ``Q`` + floor(``Q`` / 64) is the error power, LSB 1/16 dB.
* The margin is ``SNR_THR`` - ``D``, signed 16 bits with LSB 1/16 dB, held at
  -32,768 if it would be lower.

``SNR_THR`` is therefore the signal power in dB less the SNR that the drive
requires. Each new margin replaces the latest one, and the lowest one is kept
since the last clear, which sets it to 0x7FFF (none yet) and the latest to zero.
