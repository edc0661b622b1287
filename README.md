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
- Feed-forward acquisition from single-bin DFTs over a run of preamble windows,
  a 64-phase polyphase interpolator per reader with down-track skew, and a
  Mueller-Muller second-order loop on partial groups with a counted end of the
  acquisition gains. The gearbox sits behind the loop.
- 12-tap FIR per reader, summed, with LMS on the taps and on a three-tap target
  (accumulators with ten fraction bits), loaded from each command's own zone
  entry.
- Four-state feed-forward loop detector with a decision delay of 5 bauds.
- Sync-mark detector with SM1 and SM2 correlation at up to two bit errors.
- 16-state data-dependent noise-predictive max-log-MAP with eight sliding-window
  engines, giving 6-bit LLRs, in a streaming and an iterative instance. The reset
  table is trained for the nominal channel.
- Sector buffer with slots for two-fragment sectors and a scheduler that runs
  global iterations up to the zone's budget, by deadline, with early stop,
  preemption of younger decoder passes, forced termination when the buffer fills,
  and in-order release of 512 beats and a status word per sector.
- Layered normalized min-sum decoder for the 10 x 96 quasi-cyclic code with
  Z = 384, one circulant per cycle, syndrome stop, descrambling and CRC check.
- Write path with CRC-32 seeded by the LBA, scrambler, LDPC encoder, framer with
  both sync marks and splits, and pattern-dependent precompensation.
- Servo demodulator on reader 0 ahead of the delay line: address-mark search in a
  window, soft Gray-coded track ID with a confidence, four bursts by single-bin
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
make lint       # Verilator -Wall and slang on both builds
make test       # unit and top-level tests (CI set)
make elab       # synthesis reads each build and refuses latches, loops, bad nets
make mutants    # one-line RTL faults, each against the test that catches it
make coverage   # line, branch and cover-point coverage of the top-level tests
make formal     # scheduler and release: bounded proof (depth 24) and cover
make test-long  # longer regressions, outside CI
make formal-prove  # unbounded proof of the same properties, outside CI
make loss       # implementation loss against the floating-point model, outside CI
make synth      # synthesis and timing of both builds, outside CI
```

`.ci/run` runs `make ci`, which is lint, test, elab, mutants, coverage and
formal. The tools behind these targets, their versions and the step each one
runs are in `tools/README.rst`.

## Measured results

The figures below were measured by the make target named with each one, on fixed
seeds, at the test plan's nominal channel unless the row says otherwise. The limits
are the requirements'.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Timing loop latency, large build, ratio 0.5 / 0.9375 / 0.99 | 14 cycles | 12 / 10 / 10 | `test-itr_latency_large` |
| Timing loop latency, small build, ratio 0.5 / 0.9375 / 0.99 | 14 cycles | 14 / 11 / 12 | `test-itr_latency_small` |
| Acquisition rms timing error, bit-true model, 24 dB with 2% jitter, offset 0 / +0.5% / -0.5%, ratio 0.9375 | 4% of a bit | 3.1% / 3.2% / 2.4% | `test-model_timing` |
| Acquisition rms timing error, large build, 24 dB with 2% jitter, 0 and +-0.5%, ratios 0.5, 0.9375, 0.99 | 4% of a bit | 1.3% to 3.9% | `test-itr_acq_zero`, `test-itr_acq_pos`, `test-itr_acq_neg` |
| Acquisition rms timing error, small build, same cases, ratios 0.5 and 0.9375 | 4% of a bit | 0.8% to 2.5%, and 6.5% at ratio 0.5 and -0.5% (missed) | `test-itr_acq_zero_small`, `test-itr_acq_pos_small`, `test-itr_acq_neg_small` |
| Acquisition rms timing error, small build, ratio 0.99 | 4% of a bit | 5.2% to 26.8% (missed) | same |
| Lost or repeated bauds at ratio 0.99, +0.5% and -0.5%, one sector each | none | none | `test-itr_slip`, `test-itr_slip_small` |
| Lost or repeated bauds at ratio 0.99, +0.5% and -0.5%, 1,190,000 bits each (a 32-sector read) | none | none | `test-itr_slip_long`, `test-itr_slip_small_long` |
| LDPC local iteration | under 300 cycles | 279 cycles | `test-ldpc_dec` |
| Sector release, 32 back-to-back sectors, one in ten at its full budget, large build at 2.5 Gb/s | 3 sector times | 2.95 sector times worst, in order, no overrun | `test-tb_sched_release32_large_long` |
| Same, small build at 1.25 Gb/s | 3 sector times | 0.27 sector times worst | `test-tb_sched_release32_small_long` |
| Same, 8 sectors with two hard ones, large / small | 3 sector times | 2.95 / 0.27 sector times | `test-tb_sched_release_large`, `test-tb_sched_release_small` |
| PES latency, large / small build | 48 cycles | 33 / 33 cycles | `test-tb_servo_latency_large`, `test-tb_servo_latency_small` |
| Fixed-point loss at sector failure rate 1e-2, global iteration 1 only | 0.3 dB | 0.41 dB and 0.63 dB in two runs of 1,024 and 768 sectors, made before the acquisition redesign (missed as measured, difference within the counting error) | `loss` |

Other figures, without a limit of the requirements, are given in the following
table.

| Figure | Measured | Make target |
|---|---|---|
| PES error against the true position, sweep over a full track, worst / rms, large and small build | 0.051 / 0.018 and 0.033 / 0.015 track | `test-tb_servo_sweep_large`, `test-tb_servo_sweep_small` |
| Latest first write-data beat after the write gate | 17 cycles (18 faults) | `test-tb_wr_lead_large`, `test-tb_wr_late_large` |
| Longest iterative soft-detector pass, large / small build | 4,857 / 9,444 cycles | `test-sbuf_sched_large`, `test-sbuf_sched_s4_small` |
| Line and branch coverage of the RTL by the top-level tests (Verilator's line blocks and branches, bound checkers left out) | 91.2% of 1,400 blocks, 95.0% of 1,658 branches (limit 90%), 43 of 49 cover points | `coverage` |
| Scheduler and release properties at two slots | bounded to depth 24 and covered (CI), and proved unbounded | `formal`, `formal-prove` |
| Mutants, 30 one-line faults across the eleven units | 26 killed by their tests, 4 proved equivalent, none waived | `mutants` |

Synthesis at 333.33 MHz (3.0 ns) at the ASAP7 slow corner, before layout, is
summarized in the following table. `syn/README.rst` gives the method, the
constraints and every path.

| Design | Cells | Area (um2) | Worst setup slack | Make target |
|---|---|---|---|---|
| Each unit alone (fe, itr, gbox, eq, ldet, smd, sdet, sbuf, itd, ldpc, ctrl, wr, servo) | 992 to 836,662 | 154 to 196,207 | +105 to +326 ps | `synth-UNIT` |
| Whole block, large build | 2,298,808 | 564,335 | +121 ps | `synth` |
| Whole block, small build | 2,014,823 | 438,759 | +117 ps | `synth` |

Every stage of the timing, gain and LMS loops closes at 3.0 ns in both block
builds (`synth-loops`, which also needs the unit runs). Synthesis pads paths
toward 85% of the clock, so these arrival times are not compared with the
per-stage delay estimates of the timing-recovery chapter.

The sync-mark detector was taken through the stock layout flow to GDS with
positive setup and hold slack at both corners and no DRC violation (`pnr-smd`).

The top-level tests compare every unit-boundary stream of the read path (front
end, baud, equalized, decision, packed, sync events, streaming LLRs and the
iterative detector's LLRs of every pass) with the bit-true model, record by
record, every status word and data beat in command order against the model's
result for the global iterations reported, every NRZ word and precompensation
code, and every servo word.

## Known issues

Tests that fail today are listed in `dv/known_issues.mk` and in the `XFAIL` lines of
the unit test fragments. `make test` runs them and reports them as known issues
without failing.

- **Acquisition target missed in the small build and in some cases with the
  equalizer in the loop.** At 24 dB with 2% jitter the small build gives 5.2% to
  26.8% rms timing error at ratio 0.99 and 6.5% at ratio 0.5 with -0.5% offset
  (`itr_acq_*_small`). With the equalizer in the loop, the large build gives 4.01%
  at ratio 0.9375 and +0.5%, and the small build 4.8% and 8.4% at ratio 0.99
  (`itr_eq_acq_pos`, `itr_eq_acq_*_small`). Near ratio one the preamble's third
  harmonic biases the frequency load by 10% to 20% of the offset. Two designs
  were tried (the run-averaged estimator with a counted gain shift is the
  second), and these are the best figures. The large build and the bit-true model
  meet the target at ratio 0.9375 (`itr_acq_*`, `model_timing`).
- **Reader 1 flagged over the preamble.** With reader 1's samples flagged, a
  window lying partly outside the preamble joins the estimator's run, and the rms
  error is 4.2% (`itr_ta`, `itr_eq_ta`).
- **Open-loop zone switch in the small build.** The timing-recovery test with the
  loop open slips one baud after a frequency load from a run with a partial last
  window (`itr_zone_switch_small`).
- **Frequency estimate after an asperity over the preamble start.** With the read
  gate leading the preamble by 56 or 64 bits and an asperity over preamble bits 0
  to 63, no window run is clean, the nominal step stands, and a 0.5% offset is
  not pulled in. Leads of 16 to 48 bits are covered (`itr_ta_offset`).
- **Implementation loss not resolved.** `make loss` gives 0.41 dB and 0.63 dB
  against 0.3 dB with global iteration 1 only. The models differ by 7 failed
  sectors of 1,792, inside the counting error, and swapping one stage at a time
  into floating point moves the failures by at most one sector of 256. Most
  failures near 1e-2 are timing slips. With the zone budget of 3 (`make loss
  LOSS_BUDGET=3 LOSS_SNRS="20.5 21.5 22.5" LOSS_SECTORS=128`, 4 minutes on six
  processes), the floating-point model fails more sectors than the bit-true one
  (20, 10 and 6 of 128 against 19, 3 and 2), so its global iterations are not yet
  a valid reference and the loss at the zone budget is not measured. A run large
  enough to resolve 0.3 dB (about 3,500 sectors a point) has not been made. The
  floating-point model has no asperities, DC, gain or baseline loops, LMS or
  split sectors.
- **Thin release margin at 2.5 Gb/s.** A sector that needs three global
  iterations is released at 2.95 of 3 sector times. Its third pass fits only
  because real iterative passes (4,857 cycles) are shorter than the scheduler's
  worst case (4,944). The sector time is carried in units of 128 cycles and
  rounded down, which costs 79 cycles a sector time.
- **Small build: one global iteration in back-to-back reads.** With two slots,
  each new sector pulls the older sector's deadline in to one sector time less the
  release time, which is less than an iterative pass, so a hard sector followed at
  the normal gap is released after one pass with the forced flag (Architecture
  6.3 expects about one sector time of decoding). The small-build variants of
  `tb_sched_abort`, `tb_sched_preempt_wo` and `tb_sched_rst` cannot reach their
  case and check only the passes that run.
- **Not tested.** A sector forced before its first pass. The iterative
  detector's input streams (`it_pk_*`, `it_prior`) at the top level, where only
  its LLR output is compared. A servo command the demodulator cannot take at its
  gate (two results held on `m_servo`), and a servo gate with no command waiting.
- **Iterative detector feed bounds.** The feed needs a column read granted within
  32 cycles and a column write taken within 16 cycles, or its detector input has
  a gap and that fragment's LLRs are undefined. The sector buffer's port round
  keeps within both, and the feed's checkers report a violation.
- **Write formatter rules.** A sector's first write-data beat must be taken no
  later than 17 cycles after its write gate, and after an abort of a write the
  next write gate must wait for the last aborted status. A write sent at once
  after an abort faults on its first sector (`tb_wr_abort_next_large`).
- **Servo demodulator.** The mark decision takes the first local maximum at or
  above the threshold, so at low SNR a ripple on the rising correlation can
  place the mark a sample early, and the burst windows move with it. The PES is
  linear in track units only for a reader one track wide.
- **Cover points not reached.** Six cover points of the test plan are reached by
  no CI test: a command of 256 sectors, six bauds in a cycle (a ratio near 0.75)
  at the equalizer and the gearbox, an overrun, an APB access in the first pclk
  cycle after its reset, and a zone-table write during a command
  (`COV_KNOWN_MISS` in `dv/known_issues.mk`).
- **Formal proof at reduced size.** The proof uses two slots and 4 beats a
  sector. CI runs the bounded check (depth 24) and the cover task; the unbounded
  proof runs outside CI (`formal-prove`, about 33 minutes).
- **Layout and equivalence not run for the block.** Only the sync-mark detector
  has been laid out, and no netlist has been checked for equivalence. The block's
  timing is before layout.
- **Soft-detector table.** The reset table suits the nominal channel of the test
  plan, and firmware loads another for another channel.
