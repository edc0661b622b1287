#!/usr/bin/env python3
# =============================================================================
# slip.py : timing slips of the bit-true model over many sectors
# =============================================================================
"""Runs model_slip over the nominal cases and an SNR sweep below them."""
import argparse
import concurrent.futures
import re
import subprocess
import sys

NOMINAL_SNR = 24.0
RATIOS = (0.5, 0.9375, 0.99)
OFFSETS = (0.0, 0.005, -0.005)
FIELDS = re.compile(r"(\w+)=([-+\w.%]+)")


def run(binary, build, ratio, offset, snr, sectors, decode, loop_gain, seed):
    args = [binary, f"build={build}", f"ratio={ratio}", f"offset={offset}", f"snr={snr}",
            f"sectors={sectors}", f"decode={1 if decode else 0}", f"loop_gain={loop_gain}",
            f"seed={seed}"]
    done = subprocess.run(args, capture_output=True, text=True)
    lines = [line for line in done.stdout.splitlines() if line.startswith("SLIP ")]
    if done.returncode != 0 or len(lines) != 1:
        raise RuntimeError(f"{' '.join(args)} failed: {done.stderr.strip()}")
    return dict(FIELDS.findall(lines[0]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--builds", nargs="+", default=["large", "small"])
    parser.add_argument("--sectors", type=int, default=128)
    parser.add_argument("--cases", choices=["all", "one"], default="all")
    parser.add_argument("--sweep", type=float, nargs="*", default=[])
    parser.add_argument("--sweep-sectors", type=int, default=256)
    parser.add_argument("--loop-gain", default="0x61544")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    opt = parser.parse_args()

    if opt.cases == "all":
        cases = [(b, r, o) for b in opt.builds for r in RATIOS for o in OFFSETS]
    else:
        cases = [(b, 0.9375, 0.005) for b in opt.builds]
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(opt.jobs) as pool:
        jobs = [pool.submit(run, opt.binary, b, r, o, NOMINAL_SNR, opt.sectors, False,
                            opt.loop_gain, opt.seed) for b, r, o in cases]
        print(f"Nominal channel, {NOMINAL_SNR} dB with 2% jitter, {opt.sectors} sectors a case")
        print(f"{'build':6} {'ratio':>7} {'offset':>8} {'slipped':>8} {'cold rms':>9} "
              f"{'warm rms':>9}")
        for (build, ratio, offset), job in zip(cases, jobs):
            res = job.result()
            slipped = int(res["slipped"])
            failures += slipped
            print(f"{build:6} {ratio:7.4f} {offset * 100:+7.1f}% {slipped:8d} "
                  f"{float(res['cold_rms']):9.4f} {float(res['warm_rms']):9.4f}")

        if opt.sweep:
            points = [(b, snr) for b in opt.builds for snr in opt.sweep]
            jobs = [pool.submit(run, opt.binary, b, 0.9375, 0.005, snr, opt.sweep_sectors, True,
                                opt.loop_gain, opt.seed) for b, snr in points]
            print(f"Sweep at ratio 0.9375 and +0.5%, {opt.sweep_sectors} sectors a point")
            print(f"{'build':6} {'snr':>5} {'failed':>7} {'slipped':>8} {'slipped and failed':>19}")
            for (build, snr), job in zip(points, jobs):
                res = job.result()
                print(f"{build:6} {snr:5.1f} {int(res['failed']):7d} {int(res['slipped']):8d} "
                      f"{int(res['failed_slipped']):19d}")
    if failures:
        print(f"FAIL: {failures} sectors slipped at the nominal SNR")
        return 1
    print("PASS: no sector slipped at the nominal SNR")
    return 0


if __name__ == "__main__":
    sys.exit(main())
