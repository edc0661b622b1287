# Kokopu-RDC

Kokopu-RDC is a 2.5 Gb/s dual-reader hard-disk read channel in Verilog-2005. Samples
of one or two readers are corrected in the front end, resampled to the baud rate by
interpolated timing recovery, equalized, detected by a streaming 16-state soft
detector and decoded by a layered QC-LDPC decoder, then released in command order to
the disk formatter. The write path encodes formatter data into precompensated NRZ
words. Firmware programs the block over APB4, and the formatter sends 64-bit
commands on an AXI4-Stream.

```
 adc_smp ──► FE ──► ITR ──► EQ ──► LDET ──► gearbox ──┬──► SDET ──► SBUF ◄──► LDPC ──► m_rdata
 (per reader) ▲ delay  ▲ interpolator  │        │     └──► SMD ────►  ▲
              │ line   └─ timing loop ◄┼────────┘   sync marks         │
              └──────── gain loop ◄────┘                            m_stat ◄── CTRL ◄── APB, s_cmd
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
- Feed-forward acquisition from single-bin DFTs over the preamble, a 64-phase
  polyphase interpolator per reader with down-track skew, and a Mueller-Muller
  second-order loop on partial groups. The gearbox sits behind the loop.
- 12-tap FIR per reader, summed, with LMS on the taps and on a three-tap target.
- Four-state feed-forward loop detector with a decision delay of 5 bauds.
- Sync-mark detector with SM1 and SM2 correlation at up to two bit errors.
- 16-state data-dependent noise-predictive max-log-MAP with eight sliding-window
  engines, giving 6-bit LLRs.
- Sector buffer with slots for two-fragment sectors, in-order release of 512 beats
  and a status word per sector.
- Layered normalized min-sum decoder for the 10 x 96 quasi-cyclic code with
  Z = 384, one circulant per cycle, syndrome stop, descrambling and CRC check.
- Write path with CRC-32 seeded by the LBA, scrambler, LDPC encoder, framer with
  both sync marks and splits, and pattern-dependent precompensation.
- Control unit with the APB4 bridge, 64-entry zone table, command queues, fragment
  counting with splits, illegal-command handling, abort and timeout, in-order
  status and statistics.

## Documents

The ports, registers, commands and sector format are in `doc/interface.rst`. The
unit streams are in `doc/microarchitecture.rst`, and each unit's bit-true
arithmetic is in `doc/numerics/`. The test plan is `doc/testplan.rst` and the design
review record is `doc/design_review.rst`. Firmware uses `sw/include/kkp_regs.h`.

## Running

```
make lint       # Verilator -Wall and slang on both builds
make test       # unit and top-level tests (CI set)
make elab       # synthesis reads each build and refuses latches, loops, bad nets
make mutants    # one-line RTL faults of the units whose tests pass
make test-long  # longer regressions, outside CI
make synth      # synthesis and timing of both builds, outside CI
```

`.ci/run` runs `make ci`, which is lint, test, elab and mutants. The tools behind
these targets, their versions and the step each one runs are in `tools/README.rst`.

## Measured results

The figures below were measured by the make target named with each one, on fixed
seeds, at the test plan's nominal channel unless the row says otherwise. The limits
are the requirements'.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Timing loop latency, large build, ratio 0.5 / 0.9375 / 0.99 | 14 cycles | 11 / 10 / 10 | `test-itr_latency_large` |
| Timing loop latency, small build, ratio 0.5 / 0.9375 / 0.99 | 14 cycles | 14 / 11 / 12 | `test-itr_latency_small` |
| Acquisition rms timing error, large build, +0.5% and -0.5%, three ratios | 4% of a bit | 0.7% to 3.6% | `test-itr_acq_pos`, `test-itr_acq_neg` |
| Acquisition rms timing error, small build, ratio 0.5 and 0.9375 | 4% of a bit | 2.3% to 3.3% | `test-itr_acq_pos_small`, `test-itr_acq_neg_small` |
| Acquisition rms timing error, small build, ratio 0.99 | 4% of a bit | 4.7% (missed) | `test-itr_acq_pos_small`, `test-itr_acq_neg_small` |
| Lost or repeated bauds at ratio 0.99, +0.5% and -0.5%, one sector each | none | none | `test-itr_slip`, `test-itr_slip_small` |
| Lost or repeated bauds at ratio 0.99, +0.5% and -0.5%, 390,000 bits each, large build | none | none | `test-itr_slip_long` |
| LDPC local iteration | under 300 cycles | 279 cycles | `test-ldpc_dec` |
| Sector release, back-to-back reads, global iteration 1 only | 3 sector times | 0.14 to 0.52 sector times | `test-tb_b2b4_large`, `test-tb_b2b4_small` |
| Sector release, 32-sector reads with and without a split, global iteration 1 only | 3 sector times | 0.27 to 0.52 sector times | `test-long` (`tb_b2b32_*_long`, `tb_split32_*_long`) |
| Sector release with one sector in ten at its full budget | 3 sector times | not measured (scheduler not built) | none |
| PES latency | 48 cycles | not measured (servo demodulator not built) | none |
| Fixed-point loss at sector failure rate 1e-2 | 0.3 dB | not measured (floating-point model not built) | none |

Synthesis at 333.33 MHz (3.0 ns) at the ASAP7 slow corner, before layout, is
summarized in the following table. `syn/README.rst` gives the method, the
constraints and every path.

| Design | Cells | Area (um2) | Worst setup slack | Make target |
|---|---|---|---|---|
| Each unit alone (fe, itr, gbox, eq, ldet, smd, sdet, sbuf, ldpc, ctrl, wr) | 992 to 836,662 | 154 to 125,561 | +57 to +326 ps | `synth-UNIT` |
| Whole block, large build | 1,355,897 | 368,008 | +119 ps | `synth` |
| Whole block, small build | 1,145,180 | 279,818 | +94 ps | `synth` |

Every stage of the timing, gain and LMS loops closes at 3.0 ns in both block
builds (`synth-loops`, which also needs the unit runs). Synthesis pads paths
toward 85% of the clock, so these arrival times are not compared with the
per-stage delay estimates of the timing-recovery chapter.

The sync-mark detector was taken through the stock layout flow to GDS with
positive setup and hold slack at both corners and no DRC violation (`pnr-smd`).

The top-level tests compare every unit-boundary stream of the read path (front
end, baud, equalized, decision, packed, sync events and streaming LLRs) with the
bit-true model, record by record, and every status word and data beat in command
order.

## Known issues

Tests that fail today are listed in `dv/known_issues.mk` and in the `XFAIL` lines of
the unit test fragments. `make test` runs them and reports them as known issues
without failing.

- **Acquisition target missed at ratio 0.99 in the small build.** The rms timing
  error after the preamble is 4.7% of a bit against 4% (`itr_acq_pos_small`,
  `itr_acq_neg_small`, `itr_eq_acq_pos_small`, `itr_eq_acq_neg_small`). The
  preamble's third harmonic falls close to the fundamental at this ratio and biases
  the frequency estimate by about 10%. Two estimator designs were tried; 4.7% is
  the best figure.
- **Acquisition target missed at the nominal channel with jitter.** With the test
  plan's 2% transition jitter at 24 dB, the bit-true model, which matches the
  design on every tested stream, gives 5.3% to 6.9% rms timing error after the
  preamble at 0 and +-0.5% offset (`model_timing`). Without jitter at 30 dB it
  gives 3.0%. The timing-recovery testbench's own source has no jitter and meets
  the target in the large build.
- **Sector failures at the nominal channel.** With global iteration 1 only, 1 to 3
  sectors of 32 fail at 24 dB, in the design and the model alike
  (`tb_b2b32_*_long`, `tb_split32_*_long`).
- **Global iterations 2 and later are not built.** The iterative soft-detector
  instance, deadlines, preemption and forced termination of the scheduler are
  specified in the sector-buffer chapter but not built, so the release bound with
  one sector in ten at its full budget is not measured. The scheduler's formal
  proof is not written.
- **Servo demodulator not built.** Servo commands are queued and never taken, and
  `m_servo` stays idle. The PES latency is not measured.
- **No floating-point model.** The 0.3 dB implementation-loss bound is not
  measured.
- **Coverage and formal targets are not in CI yet.**
- **Layout and equivalence not run for the block.** Only the sync-mark detector
  has been laid out, and no netlist has been checked for equivalence. The block's
  timing is before layout.
- **Mutant share of the servo demodulator not drawn.** The table holds 28 of the
  30 rows, because the servo demodulator is not built.
- **Frequency estimate after an asperity over the preamble start.** With the read
  gate leading the preamble by 56 or 64 bits and an asperity over preamble bits 0
  to 63, no window pair is clean, the nominal step stands, and a 0.5% offset is
  not pulled in. Leads of 16 to 48 bits are covered (`itr_ta_offset`).
- **Slip check shorter than a 32-sector read.** The ratio-0.99 slip check runs
  390,000 bits (about 10.5 sectors) at each offset, because the timing-recovery
  testbench's source holds at most 400,000 bits.
- **Soft-detector latency.** The streaming detector's tail is 128 cycles in the
  large build against 120 in the architecture's release budget.
- **Soft-detector reset table.** The reset values of the detector's shift fields
  give about 20% more bit errors than floating point at 8 dB; firmware is
  expected to program them.
- **Equalizer adaptation dead zone.** Each cycle's gradient is rounded to the tap
  LSB, so target adaptation with a step shift of 8 or more does not move.
- **Equalizer zone load on a very short command.** The equalizer loads taps and
  target from the zone port at its command's first baud. A one-fragment command
  whose gate falls within about one delay-line length of its rise, followed at
  once by a command of another zone, would load the next command's entry. Not
  tested.
- **Write path needs data ahead of the gate.** The formatter must supply a
  sector's first beats before its write gate rises, or the sector ends with a
  write fault.
