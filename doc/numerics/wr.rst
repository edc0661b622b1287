======================================
Kokopu-RDC Numerics: Write Path
======================================

.. sectnum::

Design
======

``kkp_wr`` turns the formatter's user data into the NRZ words of the write
serializer. It is the same in both builds. Each 64-bit beat of ``s_wdata`` passes
the CRC and the scrambler in one cycle and is stored, scrambled, in a codeword
buffer. The encoder assembles the stored words into 384-bit information columns
and accumulates each column, rotated by the code table, into ten parity
accumulators while the beats stream in. After the sector's last information word
it forms the ten parity columns by the dual-diagonal recursion and appends them
to the same buffer, so the buffer holds every sector as its 36,864 codeword bits
in recording order. The framer reads the buffer, adds the preamble, the two sync
marks and the postamble, breaks a split sector into its two fragments, and
hands eight NRZ bits per transfer, each with its precompensation code, to the
serializer.

The information is therefore stored, and parity is computed as the columns
stream, not after them. The formatter delivers up to 64 bits per cycle and the
serializer takes at most 8, so the buffer also lets the formatter run ahead of
the medium by more than one sector and keeps the serializer fed from the first
data bit of each fragment.

The data flow is shown below.

::

  s_wdata -> CRC, scrambler -> codeword buffer (1,024 x 64) -> framer -> precomp -> m_nrz
                 |                    ^
                 +-> column assembly -+- rotator -> 10 parity accumulators -> parity recursion
  ctl_wd descriptors -> framer -> status queue -> wr_stat
  ctl_wr_gate ---------> framer (fragment start, gate fall, underrun)

Ports
=====

The unit's ports are listed in the following table. Every port is synchronous to
``clk``, and ``rst_n`` is the synchronized active-low reset.

================= ====== ====== =========================================================
Port              Dir    Width  Content
================= ====== ====== =========================================================
clk               in     1      Channel clock
rst_n             in     1      Synchronized reset, active low
ctl_wr_gate       in     1      Write gate of the active write command, one per fragment
ctl_wr_cmd_first  in     1      First fragment of a command (not used)
ctl_wd_vld        in     1      Write descriptor valid
ctl_wd_rdy        out    1      Write descriptor taken
ctl_wd_data       in     64     Write descriptor, fields of section 7.1
wr_stat_vld       out    1      Sector status valid
wr_stat_rdy       in     1      Sector status taken
wr_stat_data      out    64     Sector status word, section 7.3
cfg_pcomp         in     32     PCOMP register, section 6.2
s_wdata_tvalid    in     1      Write data valid
s_wdata_tready    out    1      Write data ready
s_wdata_tdata     in     64     User beat, user bit 64k + j at bit j of beat k
s_wdata_tlast     in     1      Last beat of a sector (checked, not used)
m_nrz_valid       out    1      NRZ word valid
m_nrz_ready       in     1      NRZ word taken by the serializer
m_nrz_data        out    8      NRZ bits, bit 0 first on the medium
m_nrz_pcomp       out    16     Precompensation code of bit k at [2k+1:2k]
================= ====== ====== =========================================================

Information, CRC and scrambler
==============================

The information bits, the CRC-32 and the scrambler sequence are those of the
Kokopu-RDC Interface Specification, section "Codeword and information layout".
A sector has 512 user beats, and its 33,024 information bits are stored as 516
scrambled 64-bit words: words 0 to 511 hold the user beats, word 512 holds the
CRC (CRC bit ``31 - j`` at bit ``j``) and 32 zero bits, and words 513 to 515 are
zero, each before scrambling. Information bit ``i`` is bit ``i mod 64`` of word
``i / 64``.

The register of the CRC is seeded with the complement of the LBA, which is only
known from the sector's descriptor, while the beats may arrive before it. The
CRC is linear, so the unit runs the data through a CRC register that starts at
zero, 64 bits per cycle, and in parallel advances the seed through 32,768 zero
bits, 256 bits per cycle for 128 cycles once the descriptor is taken. Word 512
takes the sum of both. The result is bit for bit the CRC of the specification.

The scrambler advances 64 steps per cycle from a 23-bit state, and the word of
the scrambler bits ``s[64w]`` to ``s[64w + 63]`` is exclusive-ORed into word
``w``. Both the CRC and the scrambler restart with every sector.

Encoder
=======

Code and shift convention
-------------------------

The code and its encoding order are those of the Kokopu-RDC LDPC Decoder
chapter, sections "Base matrix", "Shift convention" and "Encoding". A block with
shift ``s`` connects check row ``m`` to bit ``(m + s) mod 384`` of its column,
so ``P^s x`` has element ``m`` equal to ``x[(m + s) mod 384]``, which rotates
the column towards lower element indices. The encoder takes each information
column's three blocks from ``KKP_LDPC_COLTAB`` of the generated code table, in
row order.

Parity accumulators
-------------------

Six consecutive stored words form information column ``c`` (codeword bits
``384c`` to ``384c + 383``, word ``6c + k`` at elements ``64k`` to
``64k + 63``). When a column is complete it is rotated by each of its three
shifts, one per cycle, and added into the accumulator ``lambda_r`` of the
block's row. The rotator is a barrel of nine fixed rotations (256 to 1, each
modulo 384), split after the fifth into two register stages. A column is
complete at most once every six cycles, so one rotator serves all three blocks
and the accumulators hold ``lambda_0`` to ``lambda_9`` five cycles after
column 85 is complete.

Parity recursion
----------------

Parity follows the chapter's order, one column per six cycles while its words
are written to the buffer:

1. ``p_0`` is the sum of ``lambda_0`` to ``lambda_9``.
2. ``p_1 = lambda_0 + P^a p_0`` with ``a = 311``, a fixed rotation.
3. ``p_(j+1) = lambda_j + p_j`` for ``j`` = 1 to 8, with ``p_0`` added for
   ``j`` = 5.

The recursion relies on the dual-diagonal blocks being identities and on the
shift of parity column 86 in row 5 being 0, as the chapter states. The bound
checker verifies both in the generated table at the start of simulation. The 60
parity words follow the 516 information words in the buffer, so each sector
takes 576 words. The formatter is held off during the 4 CRC and pad words and
the parity, about 70 cycles per sector.

Codeword buffer
===============

The buffer is a one-read one-write RAM of 1,024 words of 64 bits behind the
common wrapper, used as a ring. The encoder writes the words of every sector in
order and the framer reads them in order, so the formatter can run up to about
1.7 sectors ahead of the serializer. The pointers count words with two bits
beyond the address, and the fill level (write pointer less read pointer) is
signed, because the framer may skip the rest of a dropped sector before the
encoder has written it (section 7.1). The level lies between -576 and 1,024.

``s_wdata_tready`` is a register. It is high in a cycle when, in the cycle
before, the encoder was taking user beats of a sector, fewer than 512 of them
had been taken counting that cycle's, and the level was below 1,020. It is
therefore low while the encoder writes the CRC, pad and parity words of a sector
and, at word 512, while the seed of that sector's CRC is still being advanced.
The seed starts when the framer takes the sector's first descriptor, so a
formatter that runs ahead is held at the end of the sector until 128 cycles
after that descriptor. The LBAs wait in a two-entry queue, because the framer
can take the descriptor of the next sector while the encoder still works on the
previous one.

Beats are counted, and a sector is 512 beats whatever ``s_wdata_tlast`` says.
The bound checker asserts that ``tlast`` comes exactly on each sector's last
beat.

Framer and precompensation
==========================

Fragment layout
---------------

Each fragment is written in the layout of the Kokopu-RDC Interface
Specification, section "Recorded sector". Every field is a whole number of
bytes, so the framer works a byte at a time and each NRZ word is one byte of the
fragment. The fields are listed in the following table, where ``n`` is the
number of codeword bytes of the fragment.

=============== ============ ===================================================
Field           Words        Content
=============== ============ ===================================================
Preamble        16           0x33 (bits 1, 1, 0, 0 from bit 0)
SM1             4            0x80F5B4A3, most significant bit first
Data, part A    128          Codeword bytes 0 to 127 of the fragment
SM2             4            0x548C1BE0, most significant bit first
Data, part B    ``n`` - 128  Remaining codeword bytes of the fragment
Postamble       2            0x33
=============== ============ ===================================================

An unsplit sector has ``n`` = 4,608 and 4,634 words. A split sector with
``split_bytes`` = B has ``n`` = B in its first fragment, which carries codeword
bytes 0 to B - 1, and ``n`` = 4,608 - B in its second. B is taken from the
descriptor and is between 256 and 4,352 in a legal command, so both fragments
have at least 128 data bytes. NRZ bit ``k`` of a word is bit ``8w + k`` of the
fragment, and a codeword byte ``b`` carries codeword bits ``8b`` to ``8b + 7``
with bit ``8b`` first.

Precompensation
---------------

NRZ data are the write current levels: a bit is 1 for one polarity and 0 for the
other, and the medium is at level 0 before a fragment's first bit and after its
last. Bit ``n`` carries a transition when its level differs from that of bit
``n - 1`` (level 0 for the first bit). The code of a bit without a transition is
0. The code of a bit with a transition is ``table[2 x P + N]``, where ``P`` is 1
when bit ``n - 1`` carries a transition and ``N`` is 1 when bit ``n + 1``
carries one. Bit ``n - 1`` of the first bit carries none, and the bit after the
last carries a transition when the last bit is 1, because the medium returns to
level 0.

The table is sampled from ``cfg_pcomp`` when a fragment's descriptor is taken and
holds for the whole fragment. The PCOMP register is proposed at address 0x064,
next to FE_CFG and in the same manner: read and write, passed whole to the unit
as ``cfg_pcomp``, with the fields listed in the following table.

====== ======== ========= =====================================================
Bits   Field    Reset     Code of a transition
====== ======== ========= =====================================================
1:0    code0    0         No transition on either neighbour
3:2    code1    0         Transition on the bit after only
5:4    code2    1         Transition on the bit before only
7:6    code3    2         Transitions on both neighbours
31:8   reserved 0         No effect
====== ======== ========= =====================================================

The register resets to 0x00000090, which gives the table 0, 0, 1, 2.

Descriptors, gate and status
============================

Descriptors
-----------

The write descriptor has the fields of the read descriptor of the Kokopu-RDC
Microarchitecture, section "Fragment descriptors". The write path uses the
fields listed in the following table and ignores budget and cmd_first.

========= ============ ============================================================
Bits      Field        Use
========= ============ ============================================================
31:0      lba          CRC seed and status LBA, taken from a sector's first descriptor
44:32     split_bytes  B of a split sector
45        split        The sector has two fragments
46        second       The descriptor is the sector's second fragment
47        discard      The fragment's gate comes, no NRZ is driven
48        nocap        No gate comes for the fragment
49        illegal      Status with the illegal flag
50        aborted      Status with the aborted flag
========= ============ ============================================================

The framer takes one descriptor at a time, when it has finished the previous
one. A descriptor without discard or nocap, whose sector has not faulted, is
framed. Any other descriptor drives no NRZ. The framer then empties its small
word queue and moves the read pointer past the rest of the sector's 576 words,
whether or not the encoder has written them yet, provided the pointer is not
already ahead of the writes. A second dropped sector therefore waits until the
encoder has reached the first one.

A sector's status is queued when its last descriptor (one without split, or
with second) has been finished. It leaves on ``wr_stat`` only after the encoder
has completed the sector, so it always follows the sector's 512th beat, and the
statuses keep sector order. A split sector whose first fragment was written and
which is then aborted gets a descriptor with nocap and second, and it reports
aborted.

Write gate timing
-----------------

The write gate starts each fragment. The framer takes a framed fragment's
descriptor in the first or second cycle in which ``ctl_wr_gate`` is high. In
either case the fragment starts at the end of the second cycle, and
``m_nrz_valid`` rises with its first word in the third cycle in which
``ctl_wr_gate`` is high (the fourth in which ``wr_gate`` is high at the top).
Each following word is valid in the cycle after the previous one is taken, as
long as the buffer holds the data. The serializer paces the fragment with
``m_nrz_ready``.

A fragment ends with a write fault in these cases:

* ``ctl_wr_gate`` falls before the fragment's last word has been taken,
* ``m_nrz_ready`` is high and ``m_nrz_valid`` low in a cycle from the third
  cycle of ``ctl_wr_gate`` high until the last word has been taken (the data
  arrived too late for the serializer),
* the framer cannot take the descriptor in the first two cycles of the gate,
  because it is still busy with an earlier descriptor or the status queue is
  full.

After a fault ``m_nrz_valid`` falls in the next cycle without a transfer, no
further NRZ is driven for the sector (also not for the second fragment of a
split sector), and the rest of its words are dropped. A word transferred in the
cycle the fault is seen is counted as written. The sector reports write_fault.

A beat taken on ``s_wdata`` reaches the framer's word queue three cycles
later. The first codeword byte is word 20 of a fragment, and word 19, the last
byte of SM1, is also held until that byte is in the queue, because the
precompensation code of its last bit depends on the first data bit. The first
beat of a sector must therefore be taken no later than 17 cycles after the edge
at which ``ctl_wr_gate`` rises for the sector's first fragment. With a first
beat taken one cycle later and a serializer that takes a word in every cycle,
``m_nrz_valid`` is low after word 18 and the fragment faults. The encoder
holds the formatter off for about 70 cycles after the last beat of each sector,
so the last beat of the sector before must come at least that much earlier.

Except where a test holds a sector's data back on purpose, the unit tests raise
a sector's first gate only once its first 64 beats have been taken. After an
illegal or aborted sector they also wait for its status, so that the framer is
free when the gate rises.

Status word
-----------

Each write sector yields one status word, in sector order, laid out as the
Kokopu-RDC Interface Specification, section "Status words", gives it. Its fields
are listed in the following table.

========= ============= ===========================================================
Bits      Field         Value
========= ============= ===========================================================
63:60     kind          2
59        ok            Set when none of the three flags below is set
54        illegal       A descriptor of the sector had illegal
55        aborted       A descriptor of the sector had aborted
56        write_fault   A fragment of the sector faulted
47:32     iterations,   0
          unsat
31:0      lba           From the sector's first descriptor
========= ============= ===========================================================

Statuses wait in a four-entry queue for ``wr_stat_rdy``, and the framer takes
no descriptor while the queue is full.

Timing
======

Every stage is registered for the 3.0 ns clock. The longest register paths
are the seed advance (256 CRC steps folded into one 32-bit linear map), the
64-bit CRC and scrambler steps, and the two rotator stages of five and four
2:1 levels. ``s_wdata_tready``, ``m_nrz_*`` and ``wr_stat_data`` come from
registers. ``wr_stat_vld`` and ``ctl_wd_rdy`` pass a few gates after their
registers.

Synthesis of ``kkp_wr`` alone with the project's unit settings (ASAP7, slow
corner, RAM wrapper mapped to register-file macros, ``make synth-wr``) gave the
figures listed in the following table. The unit's layout (``make pnr-wr``) met
setup and hold at both corners with 42,792 cells.

================================= ==========================================
Figure                            Value
================================= ==========================================
Cells                             38,722, of them 6,841 registers
Area                              7,845 um2
Worst register-to-register slack  596 ps (encoder pointer to a column)
Worst slack, ports included       228 ps (``wr_stat_data`` to its port budget)
================================= ==========================================

Reset
=====

A reset returns the encoder, the buffer pointers, the framer and the status
queue to their reset state and drops every beat, descriptor and status held.
``ctl_wd_rdy``, ``s_wdata_tready``, ``m_nrz_valid`` and ``wr_stat_vld`` are low
while ``rst_n`` is low and in the first cycle after it rises, and a descriptor or
beat offered in that cycle waits and is taken in the next one. The
precompensation table of a fragment that is being written is lost with it.

Verification
============

The unit tests drive descriptors, gates, write data and the serializer, and
compare every NRZ word, every precompensation code and every status word with
the project's reference model. The model encodes each sector from the same user
data and LBA and frames and precompensates it with the table of the command,
which is drawn at random for every command. The model has no notion of a write
fault or an abort, so for those sectors the testbench takes the model's NRZ
words as the expected prefix and forms the status by the rules of section 7.
The tests are listed in the following table, with the results of their last
run in both simulators.

================= ============================================================ ======
Test              Stimulus                                                     Result
================= ============================================================ ======
wr_basic          8 sectors, random LBAs, splits at 256, 1,874, 4,352 and a    pass
                  random offset, serializer ready 80%, formatter gaps 30%
wr_full_rate      As wr_basic, serializer ready in every cycle, no gaps        pass
wr_slow           As wr_basic, serializer ready 35%, formatter gaps 75%        pass
wr_errors         An illegal command with a split sector, an abort that cuts   pass
                  a split sector and a whole sector, write gates that fall
                  early in an unsplit and a split sector, withheld data, a
                  gate that rises while two aborted sectors wait for data
wr_reset          Reset in the second sector, then a descriptor, a gate and    pass
                  data offered in the first cycle after it, two sectors
wr_lead           First beat taken 17 cycles after the gate rises (written)    pass
                  and 18 cycles after (write fault, 19 words), each with the
                  descriptor offered in the first and in the second gate
                  cycle, serializer ready in every gate cycle, no gaps
wr_basic_long     wr_basic eight times over, another seed (outside CI)         pass
wr_errors_long    wr_errors eight times over, another seed (outside CI)        pass
================= ============================================================ ======

The model and this chapter agree on every case compared.
