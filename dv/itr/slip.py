#!/usr/bin/env python3
# =============================================================================
# slip.py : timing slips of the bit-true model over many sectors
# =============================================================================
"""Runs model_slip over the nominal cases and an SNR sweep below them."""
import argparse
import concurrent.futures
import math
import re
import subprocess
import sys

NOMINAL_SNR = 24.0
RATIOS = (0.5, 0.9375, 0.99)
OFFSETS = (0.0, 0.005, -0.005)
CI_CASES = ((0.9375, 0.005), (0.99, 0.005))
SWEEP_CASE = (0.9375, 0.005)
ACQ_LIMIT = 0.04
CHUNK = 256
SHIFT_SECTOR = 5
FIELDS = re.compile(r"(\w+)=([-+\w.%]+)")
COUNTS = ("sectors", "slipped", "failed", "failed_slipped", "cold_sectors", "cold_bauds",
          "warm_bauds", "track_bauds", "load_sectors")
LOAD_SUMS = ("load_centre", "load_centre2", "load_end", "load_end2", "load_slope", "load_slope2",
             "load_cross")
GAIN_FIELDS = (("kp_acq", 0), ("ki_acq", 5), ("kp_trk", 10), ("ki_trk", 15), ("kg_acq", 20),
               ("kg_trk", 24), ("acq_len", 28))


def run(opt, build, ratio, offset, snr, sectors, decode, seed, count=32, shift=None):
    args = [opt.binary, f"build={build}", f"ratio={ratio}", f"offset={offset}", f"snr={snr}",
            f"sectors={sectors}", f"count={count}", f"decode={1 if decode else 0}",
            f"loop_gain={opt.loop_gain}", f"seed={seed}", f"preamble={opt.preamble}"]
    if shift is not None:
        args.append(f"shift={shift}")
    done = subprocess.run(args, capture_output=True, text=True)
    lines = [line for line in done.stdout.splitlines() if line.startswith("SLIP ")]
    if done.returncode != 0 or len(lines) != 1:
        raise RuntimeError(f"{' '.join(args)} failed: {done.stderr.strip()}")
    return dict(FIELDS.findall(lines[0]))


def chunks(sectors, count):
    """Splits a case into runs of at most CHUNK sectors, whole commands each."""
    size = max(count, CHUNK - CHUNK % count)
    parts = []
    while sectors > 0:
        parts.append(min(size, sectors))
        sectors -= parts[-1]
    return parts


def submit(pool, opt, build, ratio, offset, snr, sectors, decode, count=32):
    return [pool.submit(run, opt, build, ratio, offset, snr, part, decode, opt.seed + k, count)
            for k, part in enumerate(chunks(sectors, count))]


def merge(results):
    total = {key: sum(int(res[key]) for res in results) for key in COUNTS}
    for name in ("cold", "warm", "track"):
        bauds = total[f"{name}_bauds"]
        sum2 = sum(float(res[f"{name}_rms"]) ** 2 * int(res[f"{name}_bauds"]) for res in results)
        total[f"{name}_rms"] = math.sqrt(sum2 / bauds) if bauds else None
        if name != "track":
            total[f"{name}_worst"] = (max(float(res[f"{name}_worst"]) for res in results)
                                      if bauds else None)
    for key in LOAD_SUMS:
        total[key] = sum(float(res[key]) for res in results)
    total["ratio"] = float(results[0]["ratio"])
    return total


def figure(value):
    return f"{value:.4f}" if value is not None else "-"


def acquisition_row(build, ratio, offset, res):
    over = res["cold_rms"] is not None and res["cold_rms"] >= ACQ_LIMIT
    return (f"{build:6} {ratio:7.4f} {offset * 100:+7.1f}% {res['sectors']:8d} "
            f"{res['slipped']:8d} {figure(res['cold_rms']):>9} {res['cold_sectors']:6d} "
            f"{figure(res['cold_worst']):>9} {figure(res['warm_rms']):>9} "
            f"{figure(res['warm_worst']):>9} {figure(res['track_rms']):>9}"
            f"{'  over limit' if over else ''}")


def acquisition_table(title, cases, jobs):
    print(title)
    print(f"{'build':6} {'ratio':>7} {'offset':>8} {'sectors':>8} {'slipped':>8} "
          f"{'cold rms':>9} {'cold':>6} {'worst':>9} {'warm rms':>9} {'worst':>9} "
          f"{'track rms':>9}")
    slipped = 0
    for (build, ratio, offset), parts in zip(cases, jobs):
        res = merge([job.result() for job in parts])
        slipped += res["slipped"]
        print(acquisition_row(build, ratio, offset, res))
    return slipped


def load_table(cases, jobs):
    """Cold starts' load error, from the bauds the loop has not yet moved."""
    print("Load error of cold starts, in bits at the preamble's centre and end, and the "
          "frequency error as a fraction of the bit rate (mean and rms)")
    print(f"{'build':6} {'ratio':>7} {'offset':>8} {'loads':>6} {'centre':>8} {'rms':>8} "
          f"{'end':>8} {'rms':>8} {'freq':>10} {'rms':>10}")
    for (build, ratio, offset), parts in zip(cases, jobs):
        res = merge([job.result() for job in parts])
        count = res["load_sectors"]
        if not count:
            print(f"{build:6} {ratio:7.4f} {offset * 100:+7.1f}%      0")
            continue
        row = []
        for name in ("centre", "end", "slope"):
            mean = res[f"load_{name}"] / count
            row += [mean, math.sqrt(res[f"load_{name}2"] / count)]
        print(f"{build:6} {ratio:7.4f} {offset * 100:+7.1f}% {count:6d} {row[0]:+8.4f} "
              f"{row[1]:8.4f} {row[2]:+8.4f} {row[3]:8.4f} {row[4]:+10.6f} {row[5]:10.6f}")


def loop_gain(text):
    """LOOP_GAIN as a number, or as fields such as kp_acq=4,ki_acq=10 over 0."""
    if "=" not in text:
        return int(text, 0)
    value = 0
    shifts = dict(GAIN_FIELDS)
    for item in text.split(","):
        name, _, field = item.partition("=")
        if name not in shifts:
            raise argparse.ArgumentTypeError(f"unknown LOOP_GAIN field {name}")
        value |= int(field, 0) << shifts[name]
    return value


def case(text):
    build, ratio, offset = text.split(":")
    return build, float(ratio), float(offset)


def shift_check(pool, opt):
    """The detector must see the one-bit shift put into one sector's mapping."""
    job = pool.submit(run, opt, opt.builds[0], 0.9375, 0.005, NOMINAL_SNR, 32, False, opt.seed,
                      32, SHIFT_SECTOR)
    res = job.result()
    seen = int(res["slipped"])
    print(f"Self-check: sector {SHIFT_SECTOR} mapped one bit late from bit 20000, "
          f"{seen} sector(s) reported slipped (expected 1)")
    return seen == 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--builds", nargs="+", default=["large", "small"])
    parser.add_argument("--sectors", type=int, default=128)
    parser.add_argument("--cold-sectors", type=int, default=0)
    parser.add_argument("--cases", choices=["all", "ci", "none"], default="all")
    parser.add_argument("--sweep", nargs="*", default=[])
    parser.add_argument("--sweep-sectors", type=int, default=256)
    parser.add_argument("--loop-gain", type=loop_gain, default="0xF0069944",
                        help="a number, or fields such as kp_trk=5,ki_trk=12,acq_len=4")
    parser.add_argument("--preamble", choices=["pattern", "fundamental"], default="pattern",
                        help="fundamental plays every preamble without its harmonics")
    parser.add_argument("--only", type=case, nargs="+", default=[],
                        help="cases as BUILD:RATIO:OFFSET in place of --cases")
    parser.add_argument("--load", action="store_true",
                        help="also tabulate the load error of the cold starts")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--no-shift-check", action="store_true")
    opt = parser.parse_args()

    pairs = {"ci": CI_CASES, "none": [],
             "all": [(r, o) for r in RATIOS for o in OFFSETS]}[opt.cases]
    cases = [(b, r, o) for b in opt.builds for r, o in pairs]
    if opt.only:
        cases = opt.only
    opt.loop_gain = f"0x{opt.loop_gain:x}"
    print(f"LOOP_GAIN {opt.loop_gain} ("
          + ", ".join(f"{name} {(int(opt.loop_gain, 16) >> shift) & (15 if shift >= 20 else 31)}"
                      for name, shift in GAIN_FIELDS)
          + f"), preamble {opt.preamble}")
    points = []
    for item in opt.sweep:
        snr, _, sectors = item.partition(":")
        points += [(b, float(snr), int(sectors) if sectors else opt.sweep_sectors)
                   for b in opt.builds]

    ok = True
    with concurrent.futures.ThreadPoolExecutor(opt.jobs) as pool:
        if not opt.no_shift_check:
            ok = shift_check(pool, opt)
        nominal = [submit(pool, opt, b, r, o, NOMINAL_SNR, opt.sectors, False)
                   for b, r, o in cases]
        cold = [submit(pool, opt, b, r, o, NOMINAL_SNR, opt.cold_sectors, False, 1)
                for b, r, o in cases] if opt.cold_sectors else []
        sweep = [submit(pool, opt, b, SWEEP_CASE[0], SWEEP_CASE[1], snr, sectors, True)
                 for b, snr, sectors in points]

        slipped = 0
        if cases:
            slipped = acquisition_table(
                f"Nominal perpendicular medium, {NOMINAL_SNR} dB with 2% jitter, reads of 32 sectors, "
                f"{opt.sectors} sectors a case, rms in bits over the 512 bits after the "
                f"preamble (cold and warm starts) and over the rest of the sector (tracking), "
                f"limit {ACQ_LIMIT} on cold starts", cases, nominal)
        if cold:
            slipped += acquisition_table(
                f"Single-sector reads, every one a cold start, {opt.cold_sectors} a case",
                cases, cold)
            if opt.load:
                load_table(cases, cold)

        if sweep:
            print(f"Sweep at ratio {SWEEP_CASE[0]} and {SWEEP_CASE[1] * 100:+.1f}%, "
                  f"reads of 32 sectors")
            print(f"{'build':6} {'snr':>5} {'sectors':>8} {'failed':>7} {'rate':>7} "
                  f"{'slipped':>8} {'slipped and failed':>19} {'slipped per failure':>20}")
            for (build, snr, sectors), parts in zip(points, sweep):
                res = merge([job.result() for job in parts])
                share = (f"{res['slipped'] / res['failed']:.3f}" if res["failed"] else "-")
                rate = res["failed"] / res["sectors"]
                print(f"{build:6} {snr:5.1f} {res['sectors']:8d} {res['failed']:7d} {rate:7.4f} "
                      f"{res['slipped']:8d} {res['failed_slipped']:19d} {share:>20}")

    if not ok:
        print("FAIL: the slip detector missed the shifted sector")
        return 1
    if not cases:
        print("Sweep only: no case at the nominal SNR was run")
        return 0
    if slipped:
        print(f"FAIL: {slipped} sectors slipped at the nominal SNR")
        return 1
    print("PASS: no sector slipped at the nominal SNR")
    return 0


if __name__ == "__main__":
    sys.exit(main())
