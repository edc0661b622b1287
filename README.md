# Kokopu-RDC

Kokopu-RDC is a 2.5 Gb/s dual-reader hard-disk read channel in Verilog-2005. Samples
of one or two readers are corrected in the front end, resampled to the baud rate by
interpolated timing recovery, equalized, detected by a streaming 16-state soft
detector and decoded by global iterations of an iterative soft detector and a
layered QC-LDPC decoder, then released in command order to the disk formatter
within three sector times. Firmware can retry a failing sector with soft
averaging, which adds the streaming LLRs of up to eight kept reads of the sector
to those of the retry. A servo demodulator turns each servo wedge into a PES
and track-ID word, followed by a word of repeatable-runout values where the
wedges carry them. The write path encodes formatter data into precompensated NRZ
words. Firmware programs the block over APB4, and the formatter sends 64-bit
commands on an AXI4-Stream.

```
 adc_smp ─┬─► FE ──► ITR ──► EQ ──► LDET ──► gearbox ──┬──► SDET streaming ──► SBUF ──► m_rdata, m_stat
          │   ▲ delay ▲ interpolator │       │         └──► SMD sync marks ──►  │ scheduler
          │   │ line  └─ timing loop ◄┼──────┘                                 ├──► SDET iterative
          │   └─────── gain loop ◄────┘                                        └──► LDPC decoder
          └─► SERVO (reader 0) ──► m_servo
 APB, s_cmd ──► CTRL (registers, zone table, command queues, gates, statistics)
 s_wdata ──► WR (CRC, scrambler, encoder, framer, precompensation) ──► m_nrz
```

## Builds

| Build | Readers | Samples per cycle | Buffer slots | Channel rate at 333 MHz | File list |
|---|---|---|---|---|---|
| Large | 2 | 8 | 4 | 2.5 Gb/s | `rtl/kkp_large.f` |
| Small | 1 | 4 | 2 | 1.25 Gb/s | `rtl/kkp_small.f` |

## Features

- Per-reader front end with an acquisition delay line, DC, quadratic MR asymmetry,
  gain and baseline correction, and thermal-asperity flags with guard spans.
- Feed-forward acquisition from single-bin DFTs over every clean window of the
  preamble run, with a weighted least-squares frequency slope, an end-window
  outlier rule and a clamped load, and a warm start from the previous fragment of
  the same command. A 64-phase polyphase interpolator per reader with down-track
  skew, and a Mueller-Muller second-order loop on partial groups. The gearbox sits
  behind the loop.
- 12-tap FIR per reader, summed, with LMS on the taps and on a three-tap target
  (accumulators with ten fraction bits), loaded from each command's own zone
  entry.
- Four-state feed-forward loop detector with a decision delay of 5 bauds.
- Sync-mark detector with SM1 and SM2 correlation at up to two bit errors.
- 16-state data-dependent noise-predictive max-log-MAP with eight sliding-window
  engines, giving 6-bit LLRs, in a streaming and an iterative instance. The reset
  table is trained for the nominal channel.
- Sector buffer with slots for two-fragment sectors and a scheduler that runs
  global iterations up to the zone's budget, by deadlines kept in whole cycles,
  with early stop,
  preemption of younger decoder passes, forced termination when the buffer fills,
  the slot of a sector whose read gate was cut short handed to the next capture,
  and in-order release of 512 beats and a status word per sector.
- Soft averaging of retries: reads with keep copy their streaming LLRs to a
  staging region and add them to an averaging store of 384 x 96 sums when they
  fail, and reads with avg decode the sum with their own LLRs, scaled back by a
  shift chosen by the number of reads, with the decoder's extrinsics rescaled
  for the iterative detector. A rewrite of the stored sector empties the store,
  and the status of each such sector comes on `m_stat_tuser`.
- Layered normalized min-sum decoder for the 10 x 96 quasi-cyclic code with
  Z = 384, one circulant per cycle, syndrome stop, descrambling and CRC check.
- Write path with CRC-32 seeded by the LBA, scrambler, LDPC encoder, framer with
  both sync marks and splits, and pattern-dependent precompensation.
- Servo demodulator on reader 0 ahead of the delay line: address mark at the
  largest correlation within one symbol of the first threshold crossing, soft Gray-coded track ID with a confidence, four bursts by single-bin
  DFT and a PES in 1/4,096 track. With the repeatable-runout fields enabled,
  an RRO mark search after burst D and a second word per wedge with the read
  and write corrections, their parities and a confidence, framed by
  `m_servo_tlast`.
- Control unit with the APB4 bridge, 64-entry zone table, command and servo
  queues, fragment counting with splits, illegal-command handling, abort and
  timeout, in-order status and statistics.

## Documents

The ports, registers, commands and sector format are in `doc/interface.rst`. The
unit streams are in `doc/microarchitecture.rst`, and each unit's bit-true
arithmetic is in `doc/numerics/`. The floating-point model and the loss
measurement are in `doc/float_model.rst`. The test plan is `doc/testplan.rst` and
the design review record is `doc/design_review.rst`. Firmware uses
`sw/include/kkp_regs.h`.

## Running

```
make lint          # Verilator -Wall and slang on both builds
make test          # unit and top-level tests (CI set)
make elab          # synthesis reads each build and refuses latches, loops, bad nets
make mutants       # one-line RTL faults, each against the test that catches it
make coverage      # line, branch and cover-point coverage of the top-level tests
make formal        # scheduler and release: bounded proof (depth 24), cover, release index bounds
make test-long     # longer regressions, outside CI
make formal-prove  # unbounded proof of the same properties, outside CI
make slip          # timing slips and cold-start rms error of the bit-true model, outside CI
make avg-sfr       # sector failure rate of averaged retries in the bit-true model, outside CI
make loss          # implementation loss against the floating-point model, outside CI
make loss-stages   # the loss attributed stage by stage, outside CI
make synth         # synthesis and timing of both builds, outside CI
make pnr           # synthesis and layout of every unit, then the layout table, outside CI
make equiv         # each routed unit netlist against its RTL, outside CI
make gl-large      # block netlist: short read and write, and reset from X, outside CI
```

`.ci/run` runs `make ci`, which is lint, test, elab, mutants, coverage and
formal. The tools behind these targets, their versions and the step each one
runs are in `tools/README.rst`. Synthesis and layout are described in
`syn/README.rst`, and equivalence and netlist simulation in `syn/signoff.rst`.

## Release

The ID register reads 0x4B4B0102, release 1.2 in its major and minor fields, and
the register header gives the same number. Release 1.2 adds soft averaging of
retries to release 1.1: the keep and avg fields of a read command, the averaging
store and staging region in the sector buffer, the combination on the decoder's
load path with the rescaled extrinsics of an averaged sector, the registers
`AVG_STAT` and `AVG_LBA`, the `CTRL.AVG_CLR` action and the `m_stat_tuser`
output (Kokopu-RDC Interface Specification, section Soft averaging). A read
without keep or avg behaves as in release 1.1 at every port, apart from a zero
`m_stat_tuser`. A `ZONE_CMD` write completes 24 `clk` cycles later than in
release 1.1, because the ratio of the entry's step is formed there and kept with
the entry, and the first NRZ word of a write fragment comes in the third cycle
of its gate whichever cycle its descriptor arrives in. After a reset of `clk`
alone the `clk` side is ready for APB accesses within three `clk` plus six
`pclk` cycles, and release 1.1 gave eight `clk` plus three `pclk`. A read may
follow a read gate cut short, in its preamble or in its data, at every spacing
that the formatter rules allow. Timing recovery, the equalizer, the soft
detector and the sector buffer keep the state of each fragment in flight, and
when every buffer slot is held, the newest sector gives its slot to the next
capture if its first read gate rose less than `T - floor(T/64)` cycles before
(a gate cut short). That sector is then reported as an overrun sector
(Kokopu-RDC Interface Specification, Status order). The pull-in of forced
termination leaves the oldest sector `floor(T/64) + 16` cycles less than in
release 1.2. Inside the block the decoder's load data now arrives three
cycles after the grant in place of two, which lengthens each decoder pass by one
cycle and a pass with an extrinsic write-out by two, so a sector of three global
iterations at 2.5 Gb/s now ends its third pass 130 cycles before its deadline
(135 before). Release 1.1 added the repeatable-runout fields of the servo
demodulator and the timing-recovery changes described in the figures below.

The sign-off runs on the RTL as it stands are CI (`.ci/run`), both block
syntheses (`synth-large`, `synth-small`), the gate-level test and reset runs of
both block netlists (`gl-large`, `gl-small`), and the synthesis, layout and
equivalence of sbuf, the unit whose RTL changed for the slot reclaim (figures
below). The top changed only in one wire, the read gate into sbuf. itr, eq,
sdet (its engine) and ctrl were laid out and proved on the RTL as it stands
for reads after a cut preamble and for the APB access cut by a reset of `clk`,
wr and ldpc on the RTL of release 1.2 and the other units on that of release
1.1 or 1.0, and their RTL is unchanged since. The unbounded scheduler proof (`formal-prove`) ran for 60 minutes on the
scheduler with slot reclaim without an answer, so only the bounded proof holds
for it. The loop stages of the block netlists (`synth-loops`) and the loss
run (`make loss`) were not made again. No loop's RTL changed. The misses listed
under the known issues are those of release 1.1, with the soft-averaging items
and later findings added. None of the known issues is a data corruption or a
hang.

## Measured results

The figures below were measured by the make target named with each one, on fixed
seeds, at the test plan's nominal channel (24 dB with 2% jitter) unless the row
says otherwise. The limits are the requirements'. Figures were measured on the
RTL as it stands unless the row names an earlier state.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Timing loop latency, large build, ratio 0.5 / 0.9375 / 0.99 | 14 cycles | 11 / 10 / 10 | `test-itr_latency_large` |
| Timing loop latency, small build, ratio 0.5 / 0.9375 / 0.99, without / with the equalizer | 14 cycles | 13 / 10 / 10 and 13 / 10 / 10 | `test-itr_latency_small`, `test-itr_eq_latency_small` |
| Acquisition rms timing error on the nominal perpendicular medium, unit testbench at its own gains (5 and 11, or 4 and 10 at ratio 0.5, without a schedule), cold start, large build with the equalizer, ratio 0.9375 / 0.5 / 0.99 at +0.5%, -0.5% and 0 | 4% of a bit | 4.4%, 5.9%, 3.7% / 1.5%, 5.7%, 5.9% / 10.1%, 6.2%, 19.6% (missed) | `test-itr_perp_acq_pos`, `test-itr_perp_acq_neg`, `test-itr_perp_acq_zero` |
| Same, small build | 4% of a bit | 4.1%, 4.1%, 3.8% / 3.3%, 2.9%, 7.7% / 1.1%, 8.3%, 3.3% (missed) | `test-itr_perp_acq_pos_small`, `test-itr_perp_acq_neg_small`, `test-itr_perp_acq_zero_small` |
| Same, both builds, at the timing gains and schedule of the LOOP_GAIN reset value (4 and 10 for 480 bauds, then 6 and 13), large / small | 4% of a bit | 2.8%, 6.4%, 4.7% / 1.5%, 5.7%, 5.9% / 8.0%, 4.7%, 13.6% and 4.0%, 3.6%, 3.6% / 3.3%, 2.9%, 7.7% / 2.3%, 5.3%, 5.7% (missed) | the six `test-itr_perp_acq_*` targets, each with `+kp_acq=4 +ki_acq=10 +kp_trk=6 +ki_trk=13 +acq_len=15` added to its `_ARGS` |
| Same medium, warm starts in 32-fragment reads, every ratio at +-0.5%, large / small | 4% of a bit, no slip | 3.3% to 4.1%, no slip / 3.6% to 8.4%, one slip at ratio 0.5 and -0.5% (missed) | `test-itr_perp_warm`, `test-itr_perp_warm_small` |
| Same, warm starts at the reset value's gains and schedule, large / small | 4% of a bit, no slip | 3.0% to 5.0% / 3.5% to 4.4%, no slip (missed) | `test-itr_perp_warm`, `test-itr_perp_warm_small`, with the same plusargs added |
| Same medium, one reader flagged over the preamble, large build, reader 0 flagged at +-0.5% / reader 1 flagged | 4% of a bit | 6.4%, 8.2% / 10.7% (missed) | `test-itr_perp_ta_reader0`, `test-itr_perp_ta` |
| Same medium, asperity of 6 Vpk over the first 64 preamble bits, gate leads of 16 to 64 bits at +-0.5%, large / small | 4% of a bit | 7.9% at a lead of 64 bits and +0.5%, else 27.9% to 31.3% / 13.6% at 32 bits and -0.5%, else 27.8% to 35.3% (missed, no lock) | `test-itr_perp_ta_leads`, `test-itr_perp_ta_leads_small` |
| Acquisition rms timing error, Lorentzian source, cold start, large build with the equalizer, offset 0 and +-0.5%, ratios 0.5, 0.9375 and 0.99 | 4% of a bit | 1.1% to 3.7% | `test-itr_eq_acq_zero`, `test-itr_eq_acq_pos`, `test-itr_eq_acq_neg` |
| Same, small build, ratios 0.5 and 0.9375 | 4% of a bit | 1.3% to 2.0% | `test-itr_eq_acq_zero_small`, `test-itr_eq_acq_pos_small`, `test-itr_eq_acq_neg_small` |
| Same, small build, ratio 0.99, offset 0 / +0.5% / -0.5% | 4% of a bit | 3.0% / 5.4% / 5.0% (missed) | same |
| Same, small build without the equalizer, ratio 0.99, and ratio 0.5 at -0.5% | 4% of a bit | 5.9% to 8.5%, and 5.9% (missed) | `test-itr_acq_zero_small`, `test-itr_acq_pos_small`, `test-itr_acq_neg_small` |
| Acquisition rms timing error, Lorentzian source, warm starts in a 32-sector read, large / small | 4% of a bit | 1.2% to 2.3%, no slip | `test-itr_eq_warm`, `test-itr_eq_warm_small` |
| Acquisition rms timing error, Lorentzian source, asperity over the first 64 preamble bits, gate leads of 16 to 64 bits at +-0.5%, large / small | 4% of a bit | 1.6% to 3.6% / 1.8% to 3.3% | `test-itr_eq_ta_leads`, `test-itr_eq_ta_leads_small` |
| Acquisition rms timing error, reader 0 flagged over the preamble and reader 1 leading, +0.5% / -0.5%, without / with the equalizer | 4% of a bit | 4.52% / 2.53% and 4.23% / 1.71% (missed at +0.5%) | `test-itr_ta_reader0`, `test-itr_eq_ta_reader0` |
| Timing loop latency, small build with the equalizer, ratio 0.5 at -0.5%, through blocks of a single baud | 14 cycles | 14 cycles worst over 51 runs, 42 of them through a single-baud block | `test-itr_eq_latency_single_small` |
| Timing loop latency with the equalizer at ratio 0.5 through the blocks with the fewest bauds, small build at +0.5% (2 bauds), large build at -0.5% / +0.5% (3 / 4 bauds) | 14 cycles | 13, 12 / 12 cycles | `test-itr_eq_latency_single_pos_small`, `test-itr_eq_latency_single_large`, `test-itr_eq_latency_single_pos_large` |
| Timing loop latency with the equalizer at ratio 0.5 by difference, from the cycle in which a stepped sample inside a block with the fewest bauds is on `fe_smp` to the first cycle in which the two NCO positions differ, small build at -0.5% / +0.5% (1 / 2 bauds, 52 runs each), large build at -0.5% / +0.5% (3 / 4 bauds, 56 runs each) | 14 cycles | small 14 / 14 cycles, none over, large 12 / 13 cycles | `test-itr_eq_latency_diff_neg_small`, `test-itr_eq_latency_diff_pos_small`, `test-itr_eq_latency_diff_neg_large`, `test-itr_eq_latency_diff_pos_large` |
| Same, with the source bits from 8 bauds before to 3 after the stepped sample's first baud set equal (zero Mueller-Muller weights), -0.5%, small build (52 runs) / large build (64 runs) | 14 cycles | 16 cycles, 15 of 52 runs over (missed) / 13 cycles | `test-itr_eq_latency_run_small`, `test-itr_eq_latency_run_large` |
| Timing slips, bit-true model on the block's channel at the reset gains (LOOP_GAIN 0xF0069944), reads of 32 sectors, ratios 0.5, 0.9375 and 0.99 at offset 0 and +-0.5%, 1,152 sectors a build | none | large none, small 1 of 384 at ratio 0.5 (missed) | `slip` |
| Timing slips, same run, single-sector reads (every sector a cold start), 1,152 sectors a build | none | large 1 of 384 at ratio 0.5, small 7 of 384 at ratio 0.5 (missed) | same |
| Cold-start rms timing error over the 512 bits after the preamble, same run, single-sector reads, ratio 0.5 / 0.9375 / 0.99 | 4% of a bit | large 7.5% to 8.2% / 5.5% to 6.1% / 6.1% to 7.2%, small 9.0% to 9.2% / 5.2% to 6.3% / 5.0% to 5.4% (missed) | same |
| Warm-start rms timing error, same window, reads of 32 sectors | 4% of a bit | 3.4% to 5.3% (missed in part) | same |
| Lost or repeated bauds in the RTL at ratio 0.99, +0.5% and -0.5%, one sector each | none | none | `test-itr_slip`, `test-itr_slip_small` |
| LDPC local iteration | under 300 cycles | 279 cycles | `test-ldpc_dec` |
| Sector release, 32 back-to-back sectors, one in ten at its full budget, large build at 2.5 Gb/s | 3 sector times | 2.95 sector times worst, in order, no overrun | `test-tb_sched_release32_large_long` |
| Same, small build at 1.25 Gb/s | 3 sector times | 0.27 sector times worst | `test-tb_sched_release32_small_long` |
| Same, 8 sectors with two hard ones, large / small | 3 sector times | 2.95 / 0.27 sector times | `test-tb_sched_release_large`, `test-tb_sched_release_small` |
| PES latency, large / small build | 48 cycles | 33 / 33 cycles | `test-tb_servo_latency_large`, `test-tb_servo_latency_small` |
| PES latency with the RRO fields on, large / small build (the latency table gives 33) | 48 cycles | 33 / 33 cycles | `test-tb_servo_rro_latency_large`, `test-tb_servo_rro_latency_small` |
| RRO word latency from the RRO field's last sample, large / small build (the latency table gives 11) | 48 cycles (specification) | 11 / 11 cycles | `test-tb_servo_rro_latency_large`, `test-tb_servo_rro_latency_small` |
| Fixed-point loss at sector failure rate 1e-2, zone budget of 3, LOOP_GAIN 0xF0069944 | 0.3 dB | 0.22 dB, two-sigma interval 0.16 to 0.28 dB, 11,360 sectors at each of 20.5 and 21.0 dB (met) | `loss` (six runs on disjoint seeds, `LOSS_SECTORS=4480 LOSS_SEED=41001` and five more, reported with `LOSS_SECTORS=0 LOSS_INCLUDE=...`, see the floating-point chapter) |
| Same, budget of 1 | 0.3 dB | 0.27 dB, two-sigma interval 0.23 to 0.32 dB, 12,480 sectors at each of 21.25 and 21.75 dB (not resolved) | `loss` (`LOSS_BUDGET=1 LOSS_SNRS="21.25 21.75"`, `LOSS_SECTORS=3520 LOSS_SEED=42001` and `LOSS_SECTORS=8960 LOSS_SEED=48001`, reported with `LOSS_SECTORS=0 LOSS_INCLUDE=...`) |

Of the latency figures through the sparsest blocks, those of the difference
tests (`itr_eq_latency_diff_*`) follow the requirements' definition. Their count
starts in the cycle in which the stepped sample itself enters the interpolator
on `fe_smp`, and a run counts only when that sample's own block holds the fewest
bauds. `itr_eq_latency_single_*` also end at the first difference of the two
NCO positions, but they count from the first differing sample on `fe_smp`, step
samples from 24 samples ahead of a sparse block to 8 after its start, at other
loop gains and noise, and take a run as reaching its case when a sparse block
lies anywhere inside the counted span.

Other figures, without a limit of the requirements, are given in the following
table.

| Figure | Measured | Make target |
|---|---|---|
| Reads of 256 sectors back to back, large / small build | 256 of 256 / 254 of 256 ok, worst release 0.35 / 0.27 sector times, every stream compared (before the timing-recovery and scheduler changes) | `test-tb_read256_large_long`, `test-tb_read256_small_long` |
| Read path lag from the last sample to the last packed group, large / small | 116 / 164 cycles (deadline allowance 144 / 192) | `test-tb_sched_release_large`, `test-tb_sched_release_small` |
| Servo marks placed off the window maximum at 50 ADC LSB rms noise, large / small | 0 of 579 / 0 of 591 | `test-servo_lowsnr_large`, `test-servo_lowsnr_small` |
| RRO values decided otherwise than recorded at 50 ADC LSB rms noise (readback 65 to 80), 12-bit values, 600 wedges, large / small | read 257 and write 254 values wrong in 513 decoded fields, 151 fields with a wrong value under a holding parity / read 246 and write 271 in 511, 151 (74 / 73 RRO marks and 13 / 16 servo marks missed) | `test-servo_rro_lowsnr_large`, `test-servo_rro_lowsnr_small` |
| PES error against the true position, sweep over a full track, worst / rms, large and small build (before the mark-window change; the test holds 0.1 track) | 0.051 / 0.018 and 0.033 / 0.015 track | `test-tb_servo_sweep_large`, `test-tb_servo_sweep_small` |
| Write of 256 sectors, every NRZ word and precompensation code compared with the model, large / small | 1,186,330 words each, no mismatch, in 1,271,628 / 2,540,516 cycles (the testbench now reads the averaging registers at the end) | `test-tb_wr256_large_long`, `test-tb_wr256_small_long` |
| Latest first write-data beat after the write gate, serializer ready from the gate's fourth edge / in every cycle | 17 cycles (18 faults) / 17 cycles (18 faults) | `test-tb_wr_lead_large`, `test-tb_wr_late_large` / `test-tb_wr_lead_e0_large`, `test-tb_wr_late_e0_large` |
| Sector failure rate of retries with soft averaging, bit-true model on the nominal medium with 2% jitter, budget 3, each sector read up to eight times with independent noise, every read kept and the retries averaged, 1,000 sectors a point: failed after 1 / 2 / 4 / 8 reads | 18.0 dB: 1,000 / 738 / 324 / 89; 19.0 dB: 1,000 / 326 / 68 / 4 (of these, 33 and 1 lost both sync marks on their eighth read) | `avg-sfr` |
| Extrinsic columns of averaged sectors compared bit for bit with the model, stores of one, three and eight reads, three global iterations | 576 columns a build, no mismatch | `test-tb_avg_sa2_large`, `test-tb_avg_sa2_small` |
| Longest iterative soft-detector pass against its budgeted length, large / small build | 4,857 of 4,892 / 9,444 of 9,648 cycles | `test-sbuf_sched_large`, `test-sbuf_sched_s4_small` |
| Line and branch coverage of the RTL by the top-level tests (Verilator's line blocks and branches, bound checkers left out) | 95.6% of 2,049 blocks, 97.4% of 2,006 branches (limit 90%), 113 of 113 cover points, over 260 top-level runs | `coverage` |
| Scheduler, store order and release properties at two slots, with free keep and avg fields on the descriptors and a reduced store model | bounded to depth 24 in three tasks and covered, including a sweep, a combining pass, slot reclaims in back-to-back cycles and orphaned passes (CI); unbounded proof stopped after 60 minutes without an answer on the RTL as it stands (it passed in 21 minutes 53 seconds before slot reclaim) | `formal`, `formal-prove` |
| Release beat select and column fetch within their arrays, release alone at full size | proved unbounded in about a second (CI) | `formal-sbuf-bound` |
| Mutants, 46 one-line faults: 30 drawn across the eleven units, 4 from the servo demodulator's RRO lines, 8 from the averaging lines of sbuf, ldpc and ctrl and 4 from the slot-reclaim lines of sbuf (M46 runs `ctrl_apb`, the test that writes `CTRL.ERR_CLR`, M01 also `ctrl_regs`, M48 and M49 also `sbuf_ctl_small`, and M48 `sbuf_stray_small`) | 41 killed by their tests, 3 proved equivalent, 2 waived (`dv/mutants/waivers.tsv`, M38 and M44, whose equivalence proof did not finish) | `mutants` |
| CI in a fresh clone with an empty HOME, on eight cores | passed in 61 minutes, 469 tests passing and the 26 known failures listed below | `.ci/run` (`make ci`) |

The slip run's sweep below the nominal SNR (`slip`, ratio 0.9375 at +0.5%, reads of
32 sectors, at the reset gains) counts the sectors that slipped against every
failed sector, as the following table gives. Every slipped sector also failed.
From 21 dB down to 18 dB slips are about one in ten of the failures or fewer,
except in the small build at 20 dB, where 4 of 29 failures were slips. At 21 dB,
near a sector failure rate of 1e-2 (1.2% in the large build and 2.6% in the
small one), 1 of 9 and 2 of 20 failures were slips. At 22 dB too few sectors
failed to count (2 of 768 in each build).

| SNR | Large: failed of run / slipped | Small: failed of run / slipped |
|---|---|---|
| 22 dB | 2 of 768 / 0 | 2 of 768 / 0 |
| 21 dB | 9 of 768 / 1 | 20 of 768 / 2 |
| 20 dB | 28 of 128 / 1 | 29 of 128 / 4 |
| 18 dB | 64 of 64 / 4 | 64 of 64 / 6 |
| 16 dB | 64 of 64 / 27 | 64 of 64 / 25 |
| 14 dB | 64 of 64 / 60 | 64 of 64 / 60 |

Synthesis at 333.33 MHz (3.0 ns) at the ASAP7 slow corner, before layout, is
summarized in the following table. `syn/README.rst` gives the method, the
constraints and every path.

| Design | Cells | Area (um2) | Worst setup slack | Make target |
|---|---|---|---|---|
| Each unit alone (fe, itr, gbox, eq, ldet, smd, sdet, sbuf, itd, ldpc, ctrl, wr, servo) | 992 to 875,353 | 154 to 258,214 | +71 to +326 ps | `synth-UNIT` |
| itr built by parts, eq, sdet, sbuf with the averaging store and slot reclaim, ctrl (in the row above) | 195,955 / 115,474 / 875,353 / 252,665 / 24,639 | 27,431 / 17,781 / 129,032 / 258,214 / 5,407 | +71 / +134 / +158 / +129 / +148 ps | `synth-itr`, `synth-eq`, `synth-sdet`, `synth-sbuf`, `synth-ctrl` |
| ldpc with the scaled extrinsics, wr (in the row above) | 294,468 / 38,722 | 91,587 / 7,845 | +231 / +228 ps | `synth-ldpc`, `synth-wr` |
| Whole block, large build | 2,626,932 | 662,347 | +61 ps | `synth-large` |
| Whole block, small build | 2,258,815 | 524,682 | +80 ps | `synth-small` |

In the large build the worst path runs inside the acquisition estimator, from
its window sets into the moments (`u_itr.u_est.u_set.set_a3` to `t0_a6`, 61
cells), and in the small build inside the front end's asymmetry correction
(`g_fe[0].u_fe.u_corr.x2_f4` to `p_f5`, 50 cells). The large build gives no
warning, and the small build one, on a read past the end of the equalizer's
31-entry command FIFO that its wrapping read pointer never makes. The block syntheses took 659 s and 503 s of synthesis time on eight
threads in the last run of `make synth`, with the same cells and slacks as before
the soft detector's engines took their number as an input.

Every stage of the timing, gain and LMS loops closes at 3.0 ns in both block
netlists of release 1.1, whose loop RTL is unchanged (`synth-loop-top-large`, `synth-loop-top-small`, summarized by
`synth-loops`): the worst timing-recovery stage (the integrator and step of the
large build) arrives at 2,661 ps, and the worst stage of any loop (the loop
detector's decisions and outputs of the large build) at 2,741 ps. In the small
build the FIR's products and sum form one stage, which arrives at 2,606 ps. In
the unit netlists every timing-recovery stage arrives by 2,783 ps and every
stage of eq and ldet by 2,689 ps.
Synthesis pads paths toward 85% of the clock, so these arrival times are not
compared with the per-stage delay estimates of the timing-recovery chapter.

The block is far past 40,000 cells, so it is laid out unit by unit (`make pnr`,
`pnr-UNIT`), each unit alone at the large build's parameters, by the stock flow
for ASAP7 through GDS at 3.0 ns, and timed at the WC and BC corners. `make pnr`
synthesizes the netlists that the layouts start from, lays out every unit, and
fails when any layout misses setup or hold at either corner, leaves a router DRC
violation or an unrouted net, stops at its one-hour limit, or lacks a report.
The units are listed in the following table (`make pnr-table`, slacks in ps,
run time on eight threads with two layouts at once, while the CI suite and the
gate-level runs shared the machine). A unit's port delays are
counted from the clock at one of its own flip-flops, so that a path through a
port sees the clock tree's latency at both ends, as it will between two units
inside the block's tree (`syn/README.rst`, Port clock).

| Unit | Cells | Area (um2) | Utilization | WC setup / hold | BC setup / hold | DRC | Unrouted | Run time (s) |
|---|---|---|---|---|---|---|---|---|
| fe (`pnr-fe`) | 14,377 | 2,388 | 53% | +222 / +8 | +319 / +4 | 0 | 0 | 108 |
| itr, built by parts (`pnr-itr`) | 208,820 | 28,418 | 52% | +56 / +21 | +326 / +7 | 0 | 0 | 678 |
| gbox (`pnr-gbox`) | 1,243 | 173 | 57% | +162 / +20 | +287 / +16 | 0 | 0 | 82 |
| eq (`pnr-eq`) | 134,701 | 19,227 | 54% | +223 / +12 | +320 / +8 | 0 | 0 | 800 |
| ldet (`pnr-ldet`) | 47,451 | 6,211 | 52% | +81 / +29 | +316 / +7 | 0 | 0 | 500 |
| smd (`pnr-smd`) | 3,418 | 414 | 53% | +174 / +45 | +292 / +26 | 0 | 0 | 201 |
| sdet's engine, laid out once as a block (`pnr-sdet.kkp_sdet_engine`) | 115,871 | 16,959 | 53% | +553 / +35 | +764 / +7 | 0 | 0 | 2,138 |
| sdet's top with its eight engines placed as that block (`pnr-sdet`) | 53,842 | 274,258 | 50% | +221 / +38 | +327 / +13 | 0 | 0 | 306 |
| sbuf, whole at SLOTS=4, with the averaging store and slot reclaim (`pnr-sbuf`) | 428,911 | 283,650 | 53% | +48 / +23 | +202 / +23 | 0 | 0 | 2,938 |
| itd (`pnr-itd`) | 49,831 | 6,757 | 55% | +180 / +17 | +284 / +12 | 0 | 0 | 186 |
| ctrl (`pnr-ctrl`) | 28,204 | 5,742 | 53% | +107 / +15 | +228 / +11 | 0 | 0 | 139 |
| wr (`pnr-wr`) | 42,792 | 8,205 | 52% | +164 / +41 | +269 / +10 | 0 | 0 | 218 |
| servo (`pnr-servo`) | 35,199 | 5,674 | 52% | +146 / +25 | +265 / +7 | 0 | 0 | 134 |
| ldpc, the whole decoder at a quarter of the lift, Z=96 (`pnr-ldpc-z96`) | 106,453 | 30,068 | 53% | +41 / +31 | +198 / +6 | 0 | 0 | 255 |

Every row above comes from one run of `make pnr` in a clean checkout of the RTL
and scripts as they stand, after `make synth` in the same checkout. Every unit
met setup and hold at both corners with every net routed and no DRC violation.
The hold repair added 22 to 2,740 buffers a unit (95,802 in sbuf, whose layout
keeps a hold margin of 50 ps, below). The run took 4,663 s after `make synth`, which took 1,408 s. Its layouts
leave 11 GB on disk, because each layout that meets drops the databases of its
earlier steps, but a layout holds all of them while it runs (14 GB in sbuf). In
the same checkout `make synth` reached 17.8 GB of resident memory in
`synth-large` on eight threads.

The soft detector is laid out by blocks (`syn/README.rst`, Units laid out by
blocks). Its eight engines are one design, each taking its number as an input
tied at its instance, so the engine is laid out once, alone, routed up to M6
with the part budget, and written as a block (outline and pins, a timing model
at each corner, and its GDS). The top of sdet, which holds the window
dispatch, the parameter sets and the LLR output stage, is then laid out with
the eight engines placed as copies of that block, its M7 power straps joined to
the block's M6 supply pins. The top's timing reaches into each engine through
the block's timing model at both corners, so every path between the top and an
engine is timed in the top's layout, and every path inside an engine in the
block's. The cells of the top's row count each engine as one cell, and its area
holds the eight blocks. The unit as a whole holds 980,802 cells after layout.

ldpc could not be laid out whole within the one-hour limit (281,564 cells and
522 macros, stopped in global route's timing repair), so it is laid out at a
reduced size, as the requirements allow past 40,000 cells: the whole decoder,
its column output stage and FIFOs included, at a lift of Z=96 in place of 384
(161 macros), the lift being a parameter of its top. The sector buffer is laid
out whole at four slots (1,204 macros, of which 72 hold the averaging store and
staging region). Its hold paths into the iterative detector feed and the load
data missed by up to 15 ps in a trial layout with the new RAMs, so its layout
keeps a hold margin of 50 ps (`syn/config.mk`), which brings the hold buffers to
95,802.

The routed netlists were checked against the RTL by equivalence (`eq-UNIT`,
`make equiv` for all). sdet, whose RTL and layout are new, was proved on the
routed netlists of the run above: the engine block's against the engine's RTL,
and the top's against the RTL of sdet with the engine a black box on both
sides, its eight copies compared at their pins (`eq-sdet`, 95 s). The other
units were proved on the routed netlists of earlier runs of the same RTL and
layout settings, which gave the same cells and slacks as the run above, and were
not proved again on it. fe, gbox, eq, ldet, smd, sbuf, itd, ctrl, wr, servo and
ldpc at Z=96 passed, each with the netlist bound to every value that an unknown
of the RTL could take, which shows that every power-up of the netlist behaves as
some power-up of the RTL. ctrl has two clocks, so glitches and crossings between
them are not checked there. itr is synthesized and laid out in parts (its
estimator, NCO and loop error modules, and its top) and proved part by part,
each with the other parts as black boxes (`eq-itr`, 318 s in all). The times of
the earlier checks are in `syn/signoff.rst`.

The synthesized netlist of the whole block passed the short read and write case
(`gl_short`, several sectors, a split and a write, compared with the model) in
22,831 cycles in the large build and 42,915 in the small one, the same counts as
the RTL with the same testbench (`gl-test-large` 1,615 s, `gl-test-small`
2,305 s, on a machine shared with the layouts). Started from X, both netlists
left reset with every valid, ready, interrupt and gate output known from the
first cycle after the clk reset (`gl-reset-large` 105 s, `gl-reset-small`
153 s). These are the netlists of the synthesis table above, from the last run
of `make synth`, simulated without delays. The block netlists were not checked for equivalence, only the units'.

The top-level tests compare every unit-boundary stream of the read path (front
end, baud, equalized, decision, packed, sync events, streaming LLRs, and the
iterative detector's input samples, erasures, target and priors and its LLRs of
every pass) with the bit-true model, record by record, every status word and data
beat in command order against the model's result for the global iterations
reported, every NRZ word and precompensation code, and every servo word.

## Known issues

Tests that fail today are listed in `dv/known_issues.mk` and in the `XFAIL` lines of
the unit test fragments. `make test` runs them and reports them as known issues
without failing.

- **Acquisition target missed in the small build near ratio one.** At 24 dB with
  2% jitter the small build gives 5.4% and 5.0% rms timing error at ratio 0.99
  with +0.5% and -0.5% offset with the equalizer in the loop
  (`itr_eq_acq_pos_small`, `itr_eq_acq_neg_small`), and 5.9% to 8.5% at ratio
  0.99 and 5.9% at ratio 0.5 with -0.5% without it (`itr_acq_*_small`). The
  cause is the frequency load's remainder, which the loop pulls in too slowly,
  and not the preamble's aliased third harmonic: without the harmonic in the
  source the miss stays (timing-recovery chapter, Error budget). This is the
  third acquisition design (the least-squares estimate over every clean
  window), and these are its best figures.
- **Flagged reader over the preamble.** With reader 1 flagged over the preamble
  the rms error is 4.1% (`itr_ta`, `itr_eq_ta`). With reader 0 flagged, reader 1
  now leads the estimate and every load is made, but +0.5% gives 4.52% (4.23%
  with the equalizer) against 2.53% (1.71%) at -0.5% (`itr_ta_reader0`,
  `itr_eq_ta_reader0`), and the cause is not found. The loop takes no baud while
  either reader is flagged.
- **Both readers flagged over the guaranteed windows.** With both readers
  flagged over windows 4 to 6, the pair load now comes from reader 1's windows
  9 and 10 (finding TR-15), but a pair 16 bits apart leaves about 31% of the
  offset, and the rms is 12.6% at +0.5% and 4.19% at -0.5% (`itr_find_tr15`).
  The other lead-reader findings (TR-14, TR-16, TR-17 and TR-21) are fixed and
  their tests pass.
- **Acquisition on the nominal perpendicular medium in the RTL.** The unit
  testbench's perpendicular source (the test plan's nominal medium at 24 dB
  with 2% jitter, the nominal target and preamble amplitude) misses 4% rms in
  most cold and warm cases of both builds, at the testbench's own gains and at
  the timing gains and schedule of the LOOP_GAIN reset value. With a 6 Vpk
  asperity over the first 64 preamble bits the estimator makes no frequency
  load in most cases (or a wrong one), and the loop does not lock
  (`itr_perp_*`, figures in the table above and in `dv/itr/tests.mk`). The
  clean preamble left after the asperity and its guard holds a single whole
  estimator window, and the next one runs into the data, whose swing on this
  medium is 3.8 times the preamble's. Even a load at the frequency bound of
  those 45 bits would leave about half the legal offset, so a change of the
  window rules cannot close the case (timing-recovery chapter, Frequency
  load).
- **Cold-start acquisition on the block's channel.** The Lorentzian acquisition
  tests of the timing-recovery unit meet 4% with a 2T preamble about 7.8 dB
  stronger than that of the block's nominal perpendicular medium at the same
  SNR, and the unit tests on the nominal medium miss it (above). Through the
  bit-true model on that medium at the reset gains (LOOP_GAIN 0xF0069944,
  `make slip`), single-sector reads give 5.0% to 9.2% rms over the 512 bits
  after the preamble and slip 1 of 384 sectors in the large build and 7 of 384
  in the small one, all at ratio 0.5. Warm starts in reads of 32 give 3.4% to
  5.3%, and 1 of 384 sectors slipped (small build, ratio 0.5), so `make slip`
  fails. The timing-recovery chapter (Error budget) finds the frequency load's
  residual to be the largest term of the cold-start error and the 4% target out
  of reach of the gains alone, because it needs loads near the bound and a
  shorter loop. The estimator's frequency load lies at 1.3 to 2.4 times its
  Cramér-Rao bound, above twice the bound in one case (2.37 times, large build
  at ratio 0.99 without an offset, `make itr-budget`), and it was not improved.
  The loop gain is not scaled for the ratio and the build, which the chapter
  names as a further improvement. At 21 dB, near a sector failure rate of 1e-2, 1 of the large
  build's 9 failures and 2 of the small build's 20 were slips. The acquisition
  design is the third one, and these are its best figures.
- **Data-dependent loop latency.** The timing loop's path takes at most 13
  cycles in the small build and 12 in the large one at ratio 0.5, and the
  difference tests give at most 14 (`itr_eq_latency_diff_*`). A changed baud
  whose Mueller-Muller weights are zero (equal bits two bauds apart under the
  1 - D^2 target) moves the phase only through later bauds, so a run of 12 equal
  bits around a stepped sample in the small build's sparsest blocks would move
  the phase after 15 cycles (timing-recovery chapter, loop latency). With such
  a run placed, the phase first moves after up to 16 cycles in the small build
  (15 of 52 runs over 14, `itr_eq_latency_run_small`) and 13 in the large one
  (`itr_eq_latency_run_large`, 64 runs).
- **Error power after a command load.** When a command's last fragment is a
  split tail short enough to lie within the error-power window and the next
  command follows at once, the first F+2 decision cycles after the next
  command's load (4 in the large build, 3 in the small) still carry the old
  fragment's bauds, and their error is taken with the new command's target
  (finding FR-2). Only the SNR margin of that fragment is affected, and no test
  reaches the case.
- **DC load bias.** The acquisition's DC estimate is biased by up to 4.65% of the
  preamble amplitude at ratio 0.9375, and the DC loop removes the rest in
  tracking (finding TR-10).
- **Acquisition estimator near odd multiples of 1/32 of the ratio.** At ratios
  such as 0.53125, 0.59375 and 0.96875 the preamble's image leaks into every
  window's bin, and on clean preambles the position load lies 1.4% to 3.4% of a
  baud from a bit centre against the case's limit of 1% (`model_acq_image`,
  finding R5-1). A correction through double-angle basis sums met the limit but
  moved the ratio-0.99 unit cases the wrong way, so it was taken out. The loop
  removes the offset in tracking, and no RTL test runs at these ratios.
- **Implementation loss at budget 1 not resolved.** At the zone budget of 3
  `make loss` gives 0.22 dB with a two-standard-deviation interval of 0.16 to
  0.28 dB over 11,360 sectors a point, within the limit. At a budget of 1 it
  gives 0.27 dB with an interval of 0.23 to 0.32 dB over 12,480 sectors a
  point, so the estimate is within the limit but the interval reaches above
  it. At both
  budgets the excess lies in detector and decoder failures (81 against 17 at
  21.0 dB and budget 3), and `make loss-stages` was not run on the current
  models. The floating-point model has no asperities, DC, gain or baseline
  loops, LMS, skew, split sectors, scheduler, servo or write path.
- **Release margin at 2.5 Gb/s.** A sector that needs three global iterations is
  released at 2.95 of 3 sector times. Its third pass ends 130 cycles before the
  deadline, or 60 cycles if both iterative passes run at their worst-case
  length (135 and 65 in release 1.1, before the combination stage on the
  decoder's load path).
- **Small build: one global iteration in back-to-back reads.** With two slots,
  each new sector pulls the older sector's deadline in to `T - T/64 - 536`
  cycles, which is less than an iterative pass, so a hard sector followed at
  the normal gap is released after one pass with the forced flag (Kokopu-RDC
  Architecture, section 6.3, expects about one sector time of decoding). The
  small-build abort, preemption, reset, split, gate-drop and younger-sector tests
  therefore use a 16,000-bit gap or an early gate drop to reach their case. A
  sector forced before its first pass cannot arise in the small build and is
  tested in the large build only (`tb_sched_forced0_large`).
- **Power-up test outside the coverage runs.** The power-up test of `pready`
  is reached only from a random initial state, so it runs outside the coverage
  runs.
- **Iterative detector feed bounds.** The feed needs a column read granted within
  32 cycles and a column write taken within 16 cycles, or its detector input has
  a gap and that fragment's LLRs are undefined. The sector buffer's port round
  keeps within both, and the feed's checkers report a violation.
- **Acquisition miss after a cut without a sync mark.** In the long random
  reclaim sweep (`tb_reclaim_large_long`, outside CI) one whole sector at ratio
  0.5, read 19 cycles after a sector cut at preamble bit 94, fails to decode in
  the block and in the reference model alike. Its own preamble's frequency
  estimate takes the leading-edge window and drops the good end as an outlier,
  and the cut sector before it found no sync mark, so no warm start softens the
  miss and the loop slips 509 bits after SM1. The same episode passed for 1,000
  other noise seeds in the model. It is the cold-start miss of the estimator's
  window rules (Cold-start acquisition on the block's channel, above), not a
  fault of the slot reclaim.
- **Overrun sectors ahead in the release order.** Each overrun or displaced
  sector releases 512 zero beats and its status word, 513 cycles, which the
  three-sector-time bound does not include (Kokopu-RDC Interface Specification,
  Status words). A long run of gates cut short can therefore delay the sectors
  behind it past the bound, and a pull-in frees its slot in time only when the
  sectors ahead of it have left.
- **Pinned newest sectors.** A newest sector that is a keep sector in state
  FINAL, or a keep or avg sector marked by a later write of its LBA, keeps its
  slot, so a sector whose capture starts behind it with every slot held is
  overrun (`tb_reclaim_keep_final_*`, `tb_reclaim_avg_write_*`).
- **Write data after a write fault.** The top-level port checker requires
  `m_nrz_valid` to stay high until taken, while the write-path chapter lets it
  fall in the cycle after a fault without a transfer. A write cut short while
  the serializer holds `m_nrz_ready` low fires that checker, and the reclaim
  tests of a write run with the serializer always ready (`+nrz_always`). Which
  of the two is changed is open.
- **Edge of a firmware abort.** The Interface Specification gives the edge at
  which a timeout takes effect, but not the edge at which a `CTRL.ABORT` write
  does, so a test cannot predict whether a read whose command word is taken
  near that write is aborted.
- **Write formatter rules.** A sector's first write-data beat must be taken no
  later than 17 cycles after its write gate. After an abort of a write the next
  write gate may rise only after the last aborted status has left (Kokopu-RDC
  Interface Specification, Dispatch and fragments), which `tb_wr_abort_cmd`
  keeps and passes. A gate raised earlier, against that rule, faults its first
  sector (`tb_wr_abort_next_large`).
- **Servo demodulator.** A threshold crossing more than a symbol ahead of the
  correlation peak still places the mark there, because the window after the
  crossing covers one symbol (69 of 579 marks at 50 LSB rms in
  `servo_lowsnr_large`). The PES is linear in track units only for a reader one
  track wide.
- **RRO values at a disk speed offset.** The RRO dibits are read at fixed
  16-sample steps from the RRO mark, so at a speed offset of 0.5% the last
  dibits of a 12-bit field lie about 2 samples off, and some values are decided
  wrongly with the low-confidence flag set (wedges 1405 and 1406 of
  `tb_servo_rro_latency_large` and `_small`, where the block and the model agree
  bit for bit). The numerics chapter gives no speed-offset range for the RRO
  field, and firmware should use an RRO value only with its flags clear.
- **Formal proof at reduced size.** The proof uses two slots and 4 beats a
  sector. CI runs the bounded check (depth 24) and the cover task. The
  unbounded proof (`formal-prove`, outside CI) has not finished within 60
  minutes since slot reclaim joined the harness, so the scheduler with slot
  reclaim is proved only to depth 24.
- **ldpc laid out at a reduced size.** The decoder is laid out and proved
  only at a lift of Z=96, because at its full lift of 384 the layout stopped at
  the one-hour limit in global route's timing repair. Its full lift has no
  layout.
- **Units proved by parts.** itr and sdet are proved part by part, each part
  with the others as black boxes (`eq-itr`, `eq-sdet`). That the eight placed
  engines of sdet are copies of the proved block rests on the layout flow,
  which places the block's own views. ctrl's two clocks are not checked for
  glitches or crossings.
- **Memory and disk of synthesis and layout.** `synth-large` reached 17.8 GB
  of resident memory on eight threads in the last run of `make synth`, on a
  machine of 23 GB. The out-of-memory killer ended three earlier attempts at
  the large build on that machine while other jobs ran. `make pnr` leaves 11 GB of
  layouts and holds up to 14 GB more while sbuf is laid out. An earlier run
  that kept every step's database filled the disk and stopped two layouts.
- **Soft-detector table.** The reset table (LLR shift 7) suits the nominal
  channel of the test plan, and firmware loads another for another channel.
- **Averaged sector behind a failing keep read.** An avg read issued right
  behind a keep read of the same sector waits until the keep sector is final
  and swept (Kokopu-RDC Architecture, section 12.1). When the keep sector uses
  its whole budget, the avg sector starts its passes about one sector time
  before its own deadline (`tb_avg_sa4_large`, whose avg read converges in
  that time), so a retry that needs several global iterations is better issued
  a revolution later.
- **Clear in the cycle a combining pass is taken.** The scheduler takes a
  pass one cycle before `dj_start`, and the avg sector's use of the store and
  its shift are fixed in that cycle. A firmware clear that takes effect in
  exactly that cycle empties the store while the sector still combines the
  sums that it held, so `AVG_STAT` reads zero during that sector's passes
  instead of the clear being held until the sector is final. The decoded data
  are those of a clear written one cycle later. No test reaches the cycle.
- **Status wait of a keep sector.** The release holds a keep sector's status
  word until its store step has ended, but every step ends within the 512
  data beats, so no test reaches the wait, and a mutant that removes it
  survives the tests (an assertion in the release's checker covers it).
- **Reads field after an abandoned pass.** When a keep or avg sector's only
  decoder pass is started, abandoned for an older sector and never restarted
  before the sector is ended, the block reports the reads of the started pass
  in `m_stat_tuser`, as the specification gives it, while the model gives 0.
  No test reaches the case.
- **Split keep sector closed by an abort.** A split keep or avg sector whose
  first fragment was taken before an abort is closed and reported aborted. By
  the specification's rule an aligned first fragment that was kept is then
  swept, but no test aborts between the two fragments of such a sector.
- **Sector buffer top.** `kkp_sbuf.v` holds 648 lines of logic with the
  stale-fragment checks of slot reclaim (624 before them), above the house
  guide of about 600.
- **Independence of the unit references.** The store order's unit testbench
  (`order_*`) and the control testbench check against references written from
  the specification by the engineer who wrote the RTL. The top-level tests use
  the separate bit-true model.
- **Nominal medium.** The requirements name Lorentzian transitions. The block's
  top-level tests, the slip run and the loss run use the perpendicular medium, an
  arctangent step whose slope is a Lorentzian with PW50 equal to the user density
  (`media=perp`). The longitudinal medium (`media=long`, a Lorentzian pulse per
  transition) is in the model but no target was measured on it at the top level.
