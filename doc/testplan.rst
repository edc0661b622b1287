======================
Kokopu-RDC Test Plan
======================

.. sectnum::

Channel and SNR
===============

Every top-level test runs sectors written by the C reference model's write path
through the team's channel model. The channel sums Lorentzian transition responses
at the zone's user density, with transition jitter, additive white electronic
noise, a frequency offset, a down-track skew for the second reader (with its own
noise), asperity bursts, DC and MR asymmetry, and ADC quantization to 8 bits.

The SNR is defined as ``20 log10(Vpk / sigma)``, where ``Vpk`` is the peak of an
isolated transition response and ``sigma`` is the rms of the electronic noise in a
bandwidth of half the channel bit rate. Jitter is given separately, as the rms
transition shift in percent of a bit period.

The nominal channel settings are listed in the following table.

====================== ==================== =====================================
Setting                Nominal              Range used in tests
====================== ==================== =====================================
User density (PW50/T)  2.0                  1.6 to 2.4
SNR                    24 dB                14 to 30 dB
Jitter                 2% of a bit period   0 to 5%
Frequency offset       0                    -0.5% to +0.5%
Reader skew            0.25 bit             0 to 2 bits
ADC full scale         2.0 Vpk              fixed
Asperity amplitude     6 Vpk                3 to 8 Vpk
Asperity length        up to 512 bits       fixed per test
====================== ==================== =====================================

Targets
=======

Each target of the requirements is measured by the test named in the following
table. A test prints every measured figure with its limit, and the figures in the
README come from these lines.

=================================== ================================== ====================================
Target                              Limit                              Measured by
=================================== ================================== ====================================
Timing loop latency                 14 cycles (0.5, 0.9375, 0.99)      itr_latency_large, itr_latency_small
PES latency                         48 cycles after last burst sample  Not built (servo)
Acquisition                         lock in 128 bits, rms error < 4%   itr_acq_pos, itr_acq_neg,
                                    at +0.5% and -0.5%                 itr_acq_pos_small,
                                                                       itr_acq_neg_small, model_timing
No lost or repeated baud            none at ratio 0.99, +-0.5%         itr_slip, itr_slip_small,
                                                                       itr_slip_long
Sector release                      3 sector times, in order, no stall tb_b2b32_large_long and
                                                                       tb_b2b32_small_long with global
                                                                       iteration 1 only; the full load
                                                                       needs the scheduler
Fixed-point loss                    0.3 dB at sector failure 1e-2      Not built (floating-point model)
LDPC local iteration                under 300 cycles                   ldpc_dec
=================================== ================================== ====================================

Cover points
============

The cover points below are measured by the top-level and unit tests.

* Every command field at its limits (count 1 and 256, split at 256 and 4,352 bytes).
* An illegal read and an illegal write followed by legal commands.
* Abort and timeout in the middle of a command.
* The read and write queue at its limit with a servo command behind it.
* A zone-table write during a command.
* SM1 found, SM1 lost with SM2 found, both lost.
* An asperity over SM1, and over the first half of the preamble.
* The read gate falling in the middle of a sector.
* Partial groups of every count from 0 to LANES at the equalizer and gearbox.
* Each reset alone in mid-traffic, and an access in the first cycle after it ends.

Cases for parts not built
=========================

The following cases stand in the plan for the write path, the servo demodulator
and the scheduler, which are specified but not yet built.

* A 32-sector write whose gate for sector 10 never comes: the timeout aborts it,
  the block takes and discards all 512 beats of every aborted sector (beats already
  taken count) before the aborted status, and the next write records only its own
  data.
* A younger sector whose decoder pass is in its extrinsic write-out when an older
  sector becomes ready: the write-out completes, the pass counts, and the younger
  sector's next pass reads the extrinsics as priors, never as channel LLRs.
* PES latency from the last burst sample at the ADC port to m_servo in each build,
  with the servo demodulator fed ahead of the front end's delay line.
