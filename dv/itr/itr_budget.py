#!/usr/bin/env python3
# =============================================================================
# itr_budget.py : timing-recovery error budget on the nominal medium
# =============================================================================
"""Bounds, load errors, detector gain and a linear loop model of the cold start."""
import argparse
import concurrent.futures
import math
import re
import subprocess
import sys

import numpy as np

# -----------------------------------------------------------------------------
# Nominal channel and loop
# -----------------------------------------------------------------------------
DENSITY = 2.0
SNR_DB = 24.0
JITTER = 0.02
PRE_BITS = 128
ADC_LSB = 1.0 / 64.0
RATIOS = (0.5, 0.9375, 0.99)
OFFSETS = (0.0, 0.005, -0.005)
LANES = {"small": 4, "large": 8}
READERS = {"small": 1, "large": 2}
# Loop latency in cycles from the loop-latency tests, by build and ratio
LATENCY = {("small", 0.5): 13, ("small", 0.9375): 11, ("small", 0.99): 12,
           ("large", 0.5): 12, ("large", 0.9375): 10, ("large", 0.99): 10}
LOOP_START = 104.0
SM_TRACK = 170.0
WINDOW = (128.0, 640.0)
GAIN_SHIFTS = (0, 5, 10, 15, 28)
FIELDS = re.compile(r"(\w+)=([-+\w.%]+)")


# -----------------------------------------------------------------------------
# Cramer-Rao bounds of a sinusoid in white noise
# -----------------------------------------------------------------------------
def bounds(readers):
    """Timing bound at the preamble's centre and end (bits) and frequency (fraction)."""
    amplitude = 4.0 / math.pi * math.exp(-math.pi * DENSITY / 4.0)
    sigma2 = 10.0 ** (-SNR_DB / 10.0) + ADC_LSB ** 2 / 12.0
    eta = readers * amplitude ** 2 / (2.0 * sigma2)
    turns = 4.0 / (2.0 * math.pi)
    phase = math.sqrt(1.0 / (eta * PRE_BITS)) * turns
    freq = math.sqrt(12.0 / (eta * PRE_BITS * (PRE_BITS ** 2 - 1))) * turns
    phase = math.hypot(phase, JITTER / math.sqrt(PRE_BITS / 2))
    end = math.hypot(phase, freq * PRE_BITS / 2)
    return amplitude, phase, end, freq


# -----------------------------------------------------------------------------
# Linear loop: per cycle, error sum, proportional and integral paths
# -----------------------------------------------------------------------------
def loop(build, ratio, gains, kd, sigma, start=LOOP_START, window=WINDOW):
    """Responses to a unit phase and frequency load, and the noise variance."""
    kp_acq, ki_acq, kp_trk, ki_trk, acq_len = gains
    per_cycle = LANES[build] * ratio
    delay = LATENCY[(build, ratio)]
    cycles = int((window[1] - start) / per_cycle) + 2
    pos = start + per_cycle * np.arange(cycles + 1)
    switch = SM_TRACK if acq_len == 0 else start + 32 * acq_len
    kp = np.where(pos < switch, kp_acq, kp_trk)
    ki = np.where(pos < switch, ki_acq, ki_trk)
    prop = kd * per_cycle * ratio * 2.0 ** (-14 - kp)
    integ = kd * per_cycle ** 2 * ratio * 2.0 ** (-16 - ki)
    size = delay + 2
    state = np.zeros((size, 2))
    state[0] = (1.0, start - WINDOW[0])
    cov = np.zeros((size, size))
    noise = sigma ** 2 / (kd ** 2 * per_cycle)
    inside = (pos >= window[0]) & (pos < window[1])
    phase, freq, var = [], [], []
    for cycle in range(cycles):
        if inside[cycle]:
            phase.append(state[0, 0])
            freq.append(state[0, 1])
            var.append(cov[0, 0])
        step = np.zeros((size, size))
        step[0, 0] = 1.0
        step[0, 1] = -1.0
        step[0, size - 1] = -prop[cycle]
        step[1, 1] = 1.0
        step[1, size - 1] = integ[cycle]
        step[2, 0] = 1.0
        for k in range(3, size):
            step[k, k - 1] = 1.0
        state = step @ state
        state[0, 1] += per_cycle
        cov = step @ cov @ step.T
        cov[2, 2] += noise
        if not np.isfinite(cov[0, 0]) or cov[0, 0] > 1.0:
            return None
    phase, freq = np.array(phase), np.array(freq)
    return (np.mean(phase ** 2), np.mean(freq ** 2), np.mean(phase * freq), np.mean(var))


def steady(build, ratio, kp, ki, kd, sigma):
    """Tracking jitter and noise bandwidth per baud far from the load."""
    res = loop(build, ratio, (kp, ki, kp, ki, 1), kd, sigma, window=(20000.0, 20600.0))
    if res is None:
        return None, None
    return math.sqrt(res[3]), res[3] * kd ** 2 / (2.0 * sigma ** 2)


# -----------------------------------------------------------------------------
# Model runs
# -----------------------------------------------------------------------------
def run(binary, *args):
    done = subprocess.run([binary, *args], capture_output=True, text=True)
    if done.returncode != 0:
        raise RuntimeError(f"{binary} {' '.join(args)} failed: {done.stderr.strip()}")
    return done.stdout


def cold_case(opt, build, ratio, offset):
    out = run(opt.binary, f"build={build}", f"ratio={ratio}", f"offset={offset}",
              f"snr={SNR_DB}", f"sectors={opt.sectors}", "count=1", "decode=0",
              f"loop_gain={opt.loop_gain}", f"seed={opt.seed}")
    lines = [line for line in out.splitlines() if line.startswith("SLIP ")]
    if len(lines) != 1:
        raise RuntimeError(f"no result for {build} {ratio} {offset}")
    return dict(FIELDS.findall(lines[0]))


def detector_case(opt, build, ratio):
    out = run(opt.binary, f"build={build}", f"ratio={ratio}", "offset=0.005", f"snr={SNR_DB}",
              "sectors=32", "count=32", "decode=0", f"loop_gain={opt.loop_gain}",
              f"seed={opt.seed}", "detector=1")
    for line in out.splitlines():
        if line.startswith("DETECTOR "):
            fields = dict(FIELDS.findall(line))
            return abs(float(fields["gain"])), float(fields["sigma"])
    raise RuntimeError(f"no detector gain for {build} {ratio}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--sectors", type=int, default=64)
    parser.add_argument("--loop-gain", default="0xF0069944")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3)
    opt = parser.parse_args()
    value = int(opt.loop_gain, 0)
    gains = tuple((value >> shift) & 31 for shift in GAIN_SHIFTS[:4]) + ((value >> 28) & 15,)

    print(f"Bounds for a {PRE_BITS}-bit 2T preamble, density {DENSITY}, {SNR_DB} dB, "
          f"jitter {JITTER} (bits and fraction of the bit rate)")
    print(f"{'readers':>7} {'amplitude':>9} {'centre':>8} {'end':>8} {'frequency':>10}")
    for readers in (1, 2):
        amplitude, phase, end, freq = bounds(readers)
        print(f"{readers:7d} {amplitude:9.4f} {phase:8.4f} {end:8.4f} {freq:10.6f}")

    builds = ("small", "large")
    with concurrent.futures.ThreadPoolExecutor(opt.jobs) as pool:
        det = {(b, r): pool.submit(detector_case, opt, b, r) for b in builds for r in RATIOS}
        cold = {(b, r, o): pool.submit(cold_case, opt, b, r, o)
                for b in builds for r in RATIOS for o in OFFSETS}
        det = {key: job.result() for key, job in det.items()}
        cold = {key: job.result() for key, job in cold.items()}

    print(f"\nLoop with LOOP_GAIN {opt.loop_gain} (kp, ki before and in tracking, acq_len: "
          f"{gains}); detector gain and noise per term at +0.5%, tracking jitter and noise "
          f"bandwidth per baud")
    print(f"{'build':6} {'ratio':>7} {'gain':>7} {'sigma':>7} {'jitter':>7} {'BnT':>8}")
    for (build, ratio), (kd, sigma) in det.items():
        jitter, bandwidth = steady(build, ratio, gains[2], gains[3], kd, sigma)
        text = "unstable" if jitter is None else f"{jitter:7.4f} {bandwidth:8.5f}"
        print(f"{build:6} {ratio:7.4f} {kd:7.0f} {sigma:7.0f} {text}")

    print(f"\nCold starts, {opt.sectors} a case: load error against the bound, and the "
          f"measured rms over bits {WINDOW[0]:.0f} to {WINDOW[1]:.0f} against the loop "
          f"model's phase, frequency and noise terms")
    print(f"{'build':6} {'ratio':>7} {'offset':>7} {'end':>7} {'x bnd':>6} {'freq':>9} "
          f"{'x bnd':>6} {'phase':>7} {'freq':>7} {'noise':>7} {'model':>7} {'measured':>8}")
    over = False
    for (build, ratio, offset), res in cold.items():
        count = int(res["load_sectors"])
        _, _, end_bound, freq_bound = bounds(READERS[build])
        if not count:
            print(f"{build:6} {ratio:7.4f} {offset * 100:+6.1f}% no load measured")
            over = True
            continue
        end2 = float(res["load_end2"]) / count
        freq2 = float(res["load_slope2"]) / count
        cross = float(res["load_cross"]) / count
        kd, sigma = det[(build, ratio)]
        terms = loop(build, ratio, gains, kd, sigma)
        end, freq = math.sqrt(end2), math.sqrt(freq2)
        over |= end > 2 * end_bound or freq > 2 * freq_bound
        if terms is None:
            model = "unstable"
        else:
            phase_term, freq_term, cross_term, noise = terms
            total = phase_term * end2 + freq_term * freq2 + 2 * cross_term * cross + noise
            model = (f"{math.sqrt(phase_term * end2):7.4f} {math.sqrt(freq_term * freq2):7.4f} "
                     f"{math.sqrt(noise):7.4f} {math.sqrt(max(total, 0.0)):7.4f}")
        print(f"{build:6} {ratio:7.4f} {offset * 100:+6.1f}% {end:7.4f} {end / end_bound:6.2f} "
              f"{freq:9.6f} {freq / freq_bound:6.2f} {model} {float(res['cold_rms']):8.4f}")
    print("Estimator more than twice the bound in some case" if over else
          "Estimator within twice the bound in every case")
    return 0


if __name__ == "__main__":
    sys.exit(main())
