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
```

`.ci/run` runs `make ci`, which is lint, test, elab and mutants. The tools behind
these targets, their versions and the step each one runs are in `tools/README.rst`.
