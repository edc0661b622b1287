# Kokopu-RDC

Kokopu-RDC is a 2.5 Gb/s dual-reader hard-disk read channel in Verilog-2005. Samples
of one or two readers are corrected in the front end, resampled to the baud rate by
interpolated timing recovery, equalized, detected by a streaming 16-state soft
detector and decoded by global iterations of an iterative soft detector and a
layered QC-LDPC decoder, then released in command order to the disk formatter
within three sector times. A servo demodulator turns each servo wedge into a PES
and track-ID word. The write path encodes formatter data into precompensated NRZ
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
  and in-order release of 512 beats and a status word per sector.
- Layered normalized min-sum decoder for the 10 x 96 quasi-cyclic code with
  Z = 384, one circulant per cycle, syndrome stop, descrambling and CRC check.
- Write path with CRC-32 seeded by the LBA, scrambler, LDPC encoder, framer with
  both sync marks and splits, and pattern-dependent precompensation.
- Servo demodulator on reader 0 ahead of the delay line: address mark at the
  largest correlation within one symbol of the first threshold crossing, soft Gray-coded track ID with a confidence, four bursts by single-bin
  DFT and a PES in 1/4,096 track.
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
make formal        # scheduler and release: bounded proof (depth 24) and cover
make test-long     # longer regressions, outside CI
make formal-prove  # unbounded proof of the same properties, outside CI
make slip          # timing slips and cold-start rms error of the bit-true model, outside CI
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

The ID register reads 0x4B4B0100, release 1.0 in its major and minor fields, and
the register header gives the same number. The sign-off runs were made on the RTL
as it stands: CI (`make ci`), both block syntheses, the gate-level test and
reset runs of both block netlists, every unit's layout (three at a reduced
size), the equivalence of every routed netlist but itr's and sbuf's, and the loss
run. The release is not signed off clean. The sector buffer has no layout that
meets timing, the routed itr has no equivalence answer, sdet and ldpc are laid
out only in reduced forms, the cold-start acquisition misses its target and slips
on the block's channel, and the loss limit is met at the zone budget of 3 but
not resolved at a budget of 1. These misses are
listed below with their best figures. None of the known issues is a data
corruption or a hang.

## Measured results

The figures below were measured by the make target named with each one, on fixed
seeds, at the test plan's nominal channel (24 dB with 2% jitter) unless the row
says otherwise. The limits are the requirements'. Figures were measured on the
RTL as it stands unless the row names an earlier state.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Timing loop latency, large build, ratio 0.5 / 0.9375 / 0.99 | 14 cycles | 12 / 10 / 10 | `test-itr_latency_large` |
| Timing loop latency, small build, ratio 0.5 / 0.9375 / 0.99, without / with the equalizer | 14 cycles | 13 / 11 / 12 and 14 / 11 / 12 | `test-itr_latency_small`, `test-itr_eq_latency_small` |
| Acquisition rms timing error, cold start, large build with the equalizer, offset 0 and +-0.5%, ratios 0.5, 0.9375 and 0.99 | 4% of a bit | 1.1% to 3.7% | `test-itr_eq_acq_zero`, `test-itr_eq_acq_pos`, `test-itr_eq_acq_neg` |
| Same, small build, ratios 0.5 and 0.9375 | 4% of a bit | 1.3% to 2.0% | `test-itr_eq_acq_zero_small`, `test-itr_eq_acq_pos_small`, `test-itr_eq_acq_neg_small` |
| Same, small build, ratio 0.99, offset 0 / +0.5% / -0.5% | 4% of a bit | 3.1% / 5.6% / 5.0% (missed) | same |
| Same, small build without the equalizer, ratio 0.99, and ratio 0.5 at -0.5% | 4% of a bit | 6.7% to 8.3%, and 6.6% (missed) | `test-itr_acq_zero_small`, `test-itr_acq_pos_small`, `test-itr_acq_neg_small` |
| Acquisition rms timing error, warm starts in a 32-sector read, large / small | 4% of a bit | 1.3% to 2.8%, no slip | `test-itr_eq_warm`, `test-itr_eq_warm_small` |
| Acquisition rms timing error, reader 0 flagged over the preamble and reader 1 leading, +0.5% / -0.5%, without / with the equalizer | 4% of a bit | 4.55% / 2.65% and 4.26% / 1.81% (missed at +0.5%) | `test-itr_ta_reader0`, `test-itr_eq_ta_reader0` |
| Timing loop latency, small build with the equalizer, ratio 0.5 at -0.5%, through blocks of a single baud | 14 cycles | 12 to 16 cycles over 51 runs (missed) | `test-itr_eq_latency_single_small` |
| Timing slips, bit-true model on the block's channel, reads of 32 sectors, ratios 0.5, 0.9375 and 0.99 at offset 0 and +-0.5%, 1,152 sectors a build | none | large none, small 3 of 384 at ratio 0.5 (missed) | `slip` |
| Timing slips, same run, single-sector reads (every sector a cold start), 1,152 sectors a build | none | large 17 of 384 at ratio 0.5 and 2 of 384 at 0.99, small 39 of 384 at 0.5 and 3 of 384 at 0.9375 (missed) | same |
| Cold-start rms timing error over the 512 bits after the preamble, same run, single-sector reads, ratio 0.5 / 0.9375 / 0.99 | 4% of a bit | large 11.0% to 11.4% / 6.7% to 7.7% / 7.2% to 7.9%, small 11.8% to 13.8% / 8.5% to 9.7% / 8.0% to 8.7% (missed) | same |
| Warm-start rms timing error, same window, reads of 32 sectors | 4% of a bit | 3.4% to 6.4% (missed in part) | same |
| Lost or repeated bauds in the RTL at ratio 0.99, +0.5% and -0.5%, one sector each | none | none | `test-itr_slip`, `test-itr_slip_small` |
| LDPC local iteration | under 300 cycles | 279 cycles | `test-ldpc_dec` |
| Sector release, 32 back-to-back sectors, one in ten at its full budget, large build at 2.5 Gb/s | 3 sector times | 2.95 sector times worst, in order, no overrun | `test-tb_sched_release32_large_long` |
| Same, small build at 1.25 Gb/s | 3 sector times | 0.27 sector times worst | `test-tb_sched_release32_small_long` |
| Same, 8 sectors with two hard ones, large / small | 3 sector times | 2.95 / 0.27 sector times | `test-tb_sched_release_large`, `test-tb_sched_release_small` |
| PES latency, large / small build | 48 cycles | 33 / 33 cycles | `test-tb_servo_latency_large`, `test-tb_servo_latency_small` |
| Fixed-point loss at sector failure rate 1e-2, zone budget of 3, LOOP_GAIN 0xF0069944 | 0.3 dB | 0.22 dB, two-sigma interval 0.16 to 0.28 dB, 11,360 sectors at each of 20.5 and 21.0 dB (met) | `loss` (six runs on disjoint seeds, `LOSS_SECTORS=4480 LOSS_SEED=41001` and five more, reported with `LOSS_SECTORS=0 LOSS_INCLUDE=...`, see the floating-point chapter) |
| Same, budget of 1 | 0.3 dB | 0.27 dB, two-sigma interval 0.20 to 0.35 dB, 3,520 sectors at each of 21.25 and 21.75 dB (not resolved) | `loss` (`LOSS_BUDGET=1 LOSS_SNRS="21.25 21.75" LOSS_SECTORS=3520 LOSS_SEED=42001`) |

Other figures, without a limit of the requirements, are given in the following
table.

| Figure | Measured | Make target |
|---|---|---|
| Reads of 256 sectors back to back, large / small build | 256 of 256 / 254 of 256 ok, worst release 0.35 / 0.27 sector times, every stream compared (before the timing-recovery and scheduler changes) | `test-tb_read256_large_long`, `test-tb_read256_small_long` |
| Read path lag from the last sample to the last packed group, large / small | 116 / 164 cycles (deadline allowance 144 / 192) | `test-tb_sched_release_large`, `test-tb_sched_release_small` |
| Servo marks placed off the window maximum at 50 ADC LSB rms noise, large / small | 0 of 579 / 0 of 591 | `test-servo_lowsnr_large`, `test-servo_lowsnr_small` |
| PES error against the true position, sweep over a full track, worst / rms, large and small build (before the mark-window change; the test holds 0.1 track) | 0.051 / 0.018 and 0.033 / 0.015 track | `test-tb_servo_sweep_large`, `test-tb_servo_sweep_small` |
| Write of 256 sectors, every NRZ word and precompensation code compared with the model, large / small | 1,186,330 words each, no mismatch, in 1,271,576 / 2,540,463 cycles | `test-tb_wr256_large_long`, `test-tb_wr256_small_long` |
| Latest first write-data beat after the write gate | 17 cycles (18 faults) | `test-tb_wr_lead_large`, `test-tb_wr_late_large` |
| Longest iterative soft-detector pass against its budgeted length, large / small build | 4,857 of 4,892 / 9,444 of 9,648 cycles | `test-sbuf_sched_large`, `test-sbuf_sched_s4_small` |
| Line and branch coverage of the RTL by the top-level tests (Verilator's line blocks and branches, bound checkers left out) | 93.4% of 1,469 blocks, 95.8% of 1,690 branches (limit 90%), 49 of 49 cover points, over 124 top-level runs | `coverage` |
| Scheduler and release properties at two slots | bounded to depth 24 and covered (CI), and proved unbounded in 41 minutes | `formal`, `formal-prove` |
| Mutants, 30 one-line faults across the eleven units | 27 killed by their tests, 3 proved equivalent, none waived | `mutants` |

The slip run's sweep below the nominal SNR (`slip`, ratio 0.9375 at +0.5%, reads of
32 sectors) counts the sectors that slipped against every failed sector, as the
following table gives. Every slipped sector also failed. In the large build slips
stay below one in ten of the failures from 22 dB down to 18 dB. In the small build
they do at 20 and 18 dB, but not at 21 dB, near a sector failure rate of 1e-2,
where 7 of 35 failures were slips. At 22 dB too few sectors failed to count (1 and
2 of 768).

| SNR | Large: failed of run / slipped | Small: failed of run / slipped |
|---|---|---|
| 22 dB | 1 of 768 / 0 | 2 of 768 / 0 |
| 21 dB | 38 of 1,536 / 3 | 35 of 1,536 / 7 |
| 20 dB | 60 of 128 / 0 | 52 of 128 / 4 |
| 18 dB | 64 of 64 / 1 | 64 of 64 / 6 |
| 16 dB | 64 of 64 / 23 | 64 of 64 / 31 |
| 14 dB | 64 of 64 / 63 | 64 of 64 / 63 |

Synthesis at 333.33 MHz (3.0 ns) at the ASAP7 slow corner, before layout, is
summarized in the following table. `syn/README.rst` gives the method, the
constraints and every path.

| Design | Cells | Area (um2) | Worst setup slack | Make target |
|---|---|---|---|---|
| Each unit alone (fe, itr, gbox, eq, ldet, smd, sdet, sbuf, itd, ldpc, ctrl, wr, servo) | 992 to 836,662 | 154 to 196,253 | +133 to +326 ps | `synth-UNIT` |
| Whole block, large build | 2,378,642 | 577,333 | +84 ps | `synth-large` |
| Whole block, small build | 2,055,687 | 444,308 | +24 ps | `synth-small` |

Every stage of the timing, gain and LMS loops closes at 3.0 ns in both block
netlists (`synth-loop-top-large`, `synth-loop-top-small`): the worst
timing-recovery stage (the NCO position) arrives at 2,676 ps, and the worst stage
of any loop (the loop detector's decision) at 2,749 ps.
Synthesis pads paths toward 85% of the clock, so these arrival times are not
compared with the per-stage delay estimates of the timing-recovery chapter.

The block is far past 40,000 cells, so it is laid out unit by unit (`make pnr`,
`pnr-UNIT`), each unit alone at the large build's parameters, by the stock flow
for ASAP7 through GDS at 3.0 ns, and timed at the WC and BC corners. The units
that were laid out are listed in the following table (`make pnr-table`, slacks
in ps, run time on three threads of a shared machine).

| Unit | Cells | Area (um2) | Utilization | WC setup / hold | BC setup / hold | DRC | Unrouted | Run time (s) |
|---|---|---|---|---|---|---|---|---|
| fe | 15,228 | 2,459 | 54% | +90 / +35 | +242 / +4 | 0 | 0 | 229 |
| itr | 194,231 | 25,496 | 55% | +34 / +34 | +182 / +5 | 0 | 0 | 2,248 |
| gbox | 1,243 | 173 | 57% | +162 / +20 | +287 / +16 | 0 | 0 | 84 |
| eq | 147,876 | 20,024 | 58% | +10 / +36 | +192 / +6 | 0 | 0 | 745 |
| ldet | 49,196 | 6,351 | 53% | +77 / +34 | +224 / +5 | 0 | 0 | 800 |
| smd | 3,418 | 414 | 53% | +174 / +45 | +292 / +26 | 0 | 0 | 109 |
| itd | 76,886 | 8,939 | 73% | +38 / +46 | +194 / +14 | 0 | 0 | 907 |
| ctrl | 20,855 | 4,616 | 54% | +9 / +21 | +168 / +11 | 0 | 0 | 671 |
| wr | 42,199 | 8,260 | 53% | +42 / +45 | +193 / +12 | 0 | 0 | 854 |
| servo | 30,042 | 4,806 | 54% | +61 / +35 | +202 / +5 | 0 | 0 | 289 |
| sdet, one of its eight engines (`pnr-sdet-engine`) | 121,283 | 16,815 | 56% | +518 / +29 | +751 / +2 | 0 | 0 | 652 |
| ldpc, its core at a quarter of the lift, Z=96 (`pnr-ldpc-core`) | 90,176 | 25,784 | 55% | +721 / +39 | +1,034 / +6 | 0 | 0 | 553 |
| sbuf at SLOTS=2 (`pnr-sbuf-slots2`) | 218,137 | 118,986 | 55% | -489 / +12 | -123 / -2 | 0 | 0 | 3,180 |

Every row above is of the RTL as it stands. itr, ctrl and wr were laid out on it, and
the other units were laid out just before the RTL was frozen, with their synthesis
on the RTL as it stands giving the same netlists byte for byte. Every unit above met
setup and hold at both corners with every net routed and no DRC violation.

Three units could not be laid out whole within about an hour on this machine, so
each is laid out at a reduced size of its own RTL, set by a parameter
(`syn/README.rst` gives the details). sdet (824,331 cells) was ended by the
out-of-memory killer in global placement after 2,131 s, and its reduced form is
one of its eight engines (`kkp_sdet_engine`, ENGINE=0), because the engines stay
eight for every LANES. ldpc (281,564 cells, 522 macros) stopped at the one-hour
limit in global route's timing repair, and its reduced form is its core
(`kkp_ldpc_core`) at Z=96, because its top's only parameter sets an unused port
width. sbuf (138,343 cells, 1,132 macros) was stopped after 2,364 s in the hold
repair after the clock tree, and its reduced form is SLOTS=2. The reduced sdet
and ldpc met every goal. sbuf at SLOTS=2 routes with no DRC violation but misses
setup by 489 ps at WC and hold by 2 ps at BC, at outputs whose registers see
381 to 678 ps of clock-tree latency against a port budget measured from the ideal
clock.

The routed netlists were checked against the RTL as it stands by equivalence
(`eq-UNIT`, `make equiv` for all). fe, gbox, eq, ldet, smd, itd, ctrl, wr and
servo passed, each with the netlist bound to every value that an unknown of the
RTL could take, which shows that every power-up of the netlist behaves as some
power-up of the RTL. ctrl has two clocks, so glitches and crossings between them
are not checked there. itr ended without an answer twice (2,400 s each, once with
unknowns free and once as don't-care, 16,144 compare points left open), which
counts as a failure. The reduced forms of sdet (its engine) and ldpc (its core)
passed (`eq-sdet-engine`, `eq-ldpc-core`). sbuf at SLOTS=2 was not checked.
`make equiv` therefore fails.

The synthesized netlist of the whole block passed the short read and write case
(`gl_short`, several sectors, a split and a write, compared with the model) in
22,743 cycles in the large build and 42,824 in the small one, the same counts as
the RTL (`gl-test-large` 566 s, `gl-test-small` 653 s). Started from X, both
netlists left reset with every valid, ready, interrupt and gate output known from
the first cycle after the clk reset (`gl-reset-large` 106 s, `gl-reset-small`
65 s). The block netlists were not checked for equivalence, only the units'.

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
  2% jitter the small build gives 5.6% and 5.0% rms timing error at ratio 0.99
  with +0.5% and -0.5% offset with the equalizer in the loop
  (`itr_eq_acq_pos_small`, `itr_eq_acq_neg_small`), and 6.7% to 8.3% at ratio
  0.99 and 6.6% at ratio 0.5 with -0.5% without it (`itr_acq_*_small`). The
  preamble's aliased third harmonic cannot be separated from the fundamental
  within 128 bits at ratio 0.99. This is the third acquisition design (the
  least-squares estimate over every clean window), and these are its best
  figures.
- **Flagged reader over the preamble.** With reader 1 flagged over the preamble
  the rms error is 4.1% (`itr_ta`, `itr_eq_ta`). With reader 0 flagged, reader 1
  now leads the estimate and every load is made, but +0.5% gives 4.55% (4.26%
  with the equalizer) against 2.65% at -0.5% (`itr_ta_reader0`,
  `itr_eq_ta_reader0`), and the cause is not found. The loop takes no baud while
  either reader is flagged. The review of the lead-reader rule found cases that
  it still gets wrong and that are not tested (findings TR-14 to TR-17 and TR-21
  of the design review record): reader 0 leading with a single clean window,
  both readers flagged over the guaranteed windows, reader 1's windows placed
  for reader 0 at large skew, no gain or DC load for reader 0 when reader 1
  leads, and a start-phase error of up to 0.6% of a bit from the reciprocal.
- **Asperity at a gate lead of 56 bits, small build, -0.5% offset.** 5.6% rms
  (`itr_eq_ta_leads_small`). Leads of 16 to 64 bits pass in the large build.
- **Cold-start acquisition on the block's channel.** The acquisition tests of
  the timing-recovery unit meet 4% with their own read-back source, Lorentzian
  pulses whose 2T preamble is about 7.8 dB stronger than that of the block's
  nominal perpendicular medium at the same SNR. Through the bit-true model on
  that medium (`make slip`), single-sector reads give 6.7% to 13.8% rms over the
  512 bits after the preamble, and slip up to 39 of 384 sectors (small build,
  ratio 0.5), so `make slip` fails. The frequency load leaves up to 0.28% of the
  step, and the recommended tracking gains (LOOP_GAIN 0x00061544) pull the phase
  back only over about 1,000 bits. Lower gains measured in the same run are
  better but still miss (0x00050D23: 5.7% and no slip in the large build, 6.8%
  and 1 slip of 128 in the small build at ratio 0.5 and +0.5%). They are not yet
  the recommended setting, because they have not been run over every ratio and
  through the RTL. At 21 dB, near a sector failure rate of 1e-2, 7 of the small
  build's 35 failures were slips. The acquisition design is the third one, and
  these are its best figures.
- **Statistics case of the small build.** The warm sector with an asperity
  over preamble bits 96 to 159 fails sync where the case expects recovery from
  SM2 (`tb_stats_small`). The timing loop stays locked, but SM2 is decided with
  four errors in this noise realization, over the threshold of two, so the
  failure is the specified result. The case's stimulus must be changed.
- **Timing loop latency through single-baud blocks.** In the small build at
  ratio 0.5 with -0.5% a block can hold a single baud, and the loop then takes
  up to 16 cycles against the limit of 14 (`itr_eq_latency_single_small`, 15 or
  16 cycles in 4 of 51 runs, findings TR-3 and TR-19). The added cycles lie
  outside the timing-recovery unit's fixed stages. The large build's case at
  that offset (13 cycles) is within the limit but not tested.
- **DC load bias.** The acquisition's DC estimate is biased by up to 4.65% of the
  preamble amplitude at ratio 0.9375, and the DC loop removes the rest in
  tracking (finding TR-10).
- **Implementation loss at budget 1 not resolved.** At the zone budget of 3
  `make loss` gives 0.22 dB with a two-standard-deviation interval of 0.16 to
  0.28 dB over 11,360 sectors a point, within the limit. At a budget of 1 it
  gives 0.27 dB with an interval of 0.20 to 0.35 dB over 3,520 sectors a point,
  where the floating-point model failed only 10 sectors at 21.75 dB. At both
  budgets the excess lies in detector and decoder failures (81 against 17 at
  21.0 dB and budget 3), and `make loss-stages` was not run on the current
  models. The floating-point model has no asperities, DC, gain or baseline
  loops, LMS, skew, split sectors, scheduler, servo or write path.
- **Release margin at 2.5 Gb/s.** A sector that needs three global iterations is
  released at 2.95 of 3 sector times. Its third pass ends 135 cycles before the
  deadline, or 65 cycles if both iterative passes run at their worst-case
  length.
- **Small build: one global iteration in back-to-back reads.** With two slots,
  each new sector pulls the older sector's deadline in to one sector time less the
  release time, which is less than an iterative pass, so a hard sector followed at
  the normal gap is released after one pass with the forced flag (Kokopu-RDC
  Architecture, section 6.3, expects about one sector time of decoding). The
  small-build abort, preemption, reset, split, gate-drop and younger-sector tests
  therefore use a 16,000-bit gap or an early gate drop to reach their case. A
  sector forced before its first pass cannot arise in the small build and is
  tested in the large build only (`tb_sched_forced0_large`).
- **Not tested.** A queued write made illegal by a zone write, because the
  model does not support it, and a converged decoder pass that ends during its
  write-out. The small build's scheduler unit tests (`sbuf_sched_small`,
  `sbuf_sched_s4_small`) abandon no decoder pass, which only
  `tb_sched_abort_small` covers. The power-up test of `pready` is reached only
  from a random initial state, so it runs outside the coverage runs.
- **Iterative detector feed bounds.** The feed needs a column read granted within
  32 cycles and a column write taken within 16 cycles, or its detector input has
  a gap and that fragment's LLRs are undefined. The sector buffer's port round
  keeps within both, and the feed's checkers report a violation.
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
- **Formal proof at reduced size.** The proof uses two slots and 4 beats a
  sector. CI runs the bounded check (depth 24) and the cover task, and the
  unbounded proof runs outside CI (`formal-prove`, about 41 minutes).
- **Layout not complete.** sdet and ldpc are laid out only in their reduced
  forms (one engine, and the core at a quarter of the lift), so the column output
  stage and FIFOs of ldpc and seven of sdet's engines have no layout. The sector
  buffer has no layout that meets timing, whole or at SLOTS=2 (setup -489 ps at
  WC, hold -2 ps at BC, `pnr-sbuf-slots2`): the unit port budget measures port
  delays from the ideal clock, while its registers see 381 to 822 ps of
  clock-tree latency. Referring port delays to the clock at the unit's registers
  would change the constraints of every unit and needs every unit laid out again,
  which was not done.
- **Hold buffers at unit ports.** The unit budget's minimum input delay is
  measured from the ideal clock, so ports that feed registers directly take hold
  buffers (itd grows from 42,404 to 76,886 cells).
- **Equivalence not complete.** The routed itr ended without an answer twice
  (2,400 s each), which counts as a failure, and sbuf at SLOTS=2 was not checked.
  sdet and ldpc were checked only in their reduced forms. `make equiv` therefore
  fails. ctrl's two clocks are not checked for glitches or crossings.
- **Memory of the block synthesis.** `synth-large` takes about 15 GB, and the
  out-of-memory killer ended three attempts on a shared machine of 23 GB.
- **Reads past an array end in the sector buffer.** Synthesis warns that two
  reads can pass the end of their arrays: `sl_colv` in `kkp_sbuf.v`, whose
  column comes from the `dl_col` port unbounded inside the unit, and `cb_data`
  in `kkp_sbuf_rel.v`, whose index wraps at 5 in the RTL. No test has shown
  such an index.
- **Unused descriptor field.** The command descriptor still carries the rounded
  sector time (bits 63:56), which the sector buffer no longer reads.
- **Soft-detector table.** The reset table (LLR shift 7) suits the nominal
  channel of the test plan, and firmware loads another for another channel.
- **Nominal medium.** The requirements name Lorentzian transitions. The block's
  top-level tests, the slip run and the loss run use the perpendicular medium, an
  arctangent step whose slope is a Lorentzian with PW50 equal to the user density
  (`media=perp`). The longitudinal medium (`media=long`, a Lorentzian pulse per
  transition) is in the model but no target was measured on it at the top level.
