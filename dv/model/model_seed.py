#!/usr/bin/env python3
# =============================================================================
# model_seed.py : least-squares equalizer seed for the channel model
# =============================================================================
"""Prints a 12-tap equalizer seed (tap 3 the cursor) that maps noiseless baud
samples of the model's arctangent channel, taken at the bit centres and scaled
so that the 2T preamble reads +-AMPLITUDE, to a three-tap target in sample
codes (32 per target unit).

usage: model_seed.py DENSITY AMPLITUDE G0,G1,G2
"""
import sys

import numpy as np


def readback(bits, density):
    levels = np.where(bits > 0, 1.0, -1.0)
    before = np.concatenate([[-1.0], levels[:-1]])
    steps = (levels - before) / 2
    t = np.arange(len(bits)) + 0.5
    signal = np.full(len(bits), -1.0)
    for k in np.nonzero(steps)[0]:
        signal += steps[k] * (1 + 2 / np.pi * np.arctan((t - k) / (density / 2)))
    return levels, signal


def main():
    density = float(sys.argv[1])
    amplitude = float(sys.argv[2])
    target = 32 * np.array([float(v) for v in sys.argv[3].split(",")])

    preamble = np.array([1, 1, 0, 0] * 64)
    _, pre_signal = readback(preamble, density)
    scale = amplitude / np.mean(np.abs(pre_signal[64:192]))

    rng = np.random.default_rng(1)
    levels, signal = readback(rng.integers(0, 2, 20000), density)
    x = signal * scale
    rows = [[x[n + 3 - k] for k in range(12)] for n in range(20, len(x) - 20)]
    want = [target[0] * levels[n] + target[1] * levels[n - 1] + target[2] * levels[n - 2]
            for n in range(20, len(x) - 20)]
    taps, _, _, _ = np.linalg.lstsq(np.array(rows), np.array(want), rcond=None)
    print(",".join("%.4f" % tap for tap in taps))


if __name__ == "__main__":
    main()
