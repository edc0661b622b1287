# Kokopu-RDC

Kokopu-RDC is a 2.5 Gb/s dual-reader hard-disk read channel in Verilog-2005. Samples
of one or two readers are corrected in the front end, resampled to the baud rate by
interpolated timing recovery, equalized, detected by a streaming 16-state soft
detector and decoded by a layered QC-LDPC decoder, then released in command order to
the disk formatter. Firmware programs the block over APB4, and the formatter sends
64-bit commands on an AXI4-Stream.

```
 adc_smp ─► FE (per reader) ─► ITR interpolator ─► EQ ─► LDET ─► gearbox ─┬─► SDET (streaming) ─► SBUF slots ─► LDPC
              ▲   delay line       ▲ NCO              │      │             └─► SMD (sync marks) ─►   │   ▲        │
              │                    └── timing loop ◄──┼──────┘                                       │   └────────┘
              └──────────── gain loop ◄───────────────┘                                  m_rdata ◄───┘
 APB, s_cmd ─► CTRL (registers, zone table, queues, gates, status order) ─► m_stat, irq
```

## Builds

| Build | Readers | Samples per cycle | Buffer slots | Channel rate at 333 MHz | File list |
|---|---|---|---|---|---|
| Large | 2 | 8 | 4 | 2.5 Gb/s | `rtl/kkp_large.f` |
| Small | 1 | 4 | 2 | 1.25 Gb/s | `rtl/kkp_small.f` |

## Documents

The interface, register map, commands and sector format are in `doc/interface.rst`.
The unit streams are in `doc/microarchitecture.rst`, and each unit's bit-true
arithmetic is in `doc/numerics/`. The test plan is `doc/testplan.rst`, and the
design review record is `doc/design_review.rst`. Firmware uses
`sw/include/kkp_regs.h`.

## Running

```
make lint     # lint of both builds
make test     # unit and top-level tests
make elab     # synthesis reads the design and checks for latches, loops and bad nets
make mutants  # mutants of the units whose tests pass
```

`.ci/run` runs `make ci`, which is all four. The tools behind these targets, their
versions and which step each runs are described in `tools/README.rst`.
