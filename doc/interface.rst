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
59:44     wedge         Wedge number (servo only)
========= ============= ===========================================================

The second word of a read or write holds the LBA of its first sector in bits 47:0.
Sector ``k`` of the command has LBA ``lba + k``.

A read or write is illegal when its zone entry is not valid (see `Zone table`_),
when count is zero or above 256, or when split is set and either split_sector is
not below count or split_bytes is outside 256 to 4,352. An illegal command is
still dispatched in turn and takes exactly its fragments (count, plus one when
split is set). Its samples or write data are discarded, no NRZ is driven, and each
of its sectors reports failed with the illegal-command flag.

In the C model and the testbench, commands are written as text, one per line:

``zone 14 ratio=0.9375 target=gpr3 budget=3``
  Loads zone entry 14 through the register port.
``read zone=14 count=32 split=9@1874``
  Reads 32 sectors from zone 14; sector 9 is split after 1,874 bytes.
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
1    truncated      The read gate fell before the end of the fragment
2    forced         The scheduler ended the sector before its budget was used
3    overrun        No slot was free when the sector's capture started
4    sync_fail      Both sync marks were missed in a fragment
5    miscorrection  The syndrome was satisfied but the CRC failed
6    illegal        The command was illegal
7    aborted        The sector was ended by a firmware abort or the timeout
8    write_fault    The write gate fell early or write data arrived too late
==== ============== ================================================================

Servo result word
-----------------

Each servo command yields one word on ``m_servo``, laid out as follows.

========= ============= ===========================================================
Bits      Field         Meaning
========= ============= ===========================================================
63:48     wedge         Wedge number from the command
47:32     track         Track ID after Gray decoding
31:16     pes           Position error, signed, LSB 1/4096 track
15:8      confidence    Weakest Gray-dibit magnitude
7:0       flags         Bit 0 mark missing, bit 1 low confidence
========= ============= ===========================================================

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

An entry is valid only if its valid bit is set, its step lies between 4,236,686
(ratio 0.99) and 8,388,608 (ratio 0.5) inclusive, and its budget is not zero. A
command naming an entry that is not valid is illegal.
