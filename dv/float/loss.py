#!/usr/bin/env python3
# =============================================================================
# loss.py : sector failure rates of both models and the loss
# =============================================================================

import argparse
import json
import math
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kkp_float as kf  # noqa: E402
import runs  # noqa: E402

SECTORS_PER_RUN = 32
TARGET_RATE = 1e-2
LOSS_LIMIT_DB = 0.3
TABLE_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "sdet_table.json")


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
def load_tables(choice):
    """Bit-true register table and the floating-point predictor."""
    with open(TABLE_FILE) as handle:
        trained = json.load(handle)
    predictor = trained["float_predictor"]
    float_table = (predictor["p1"], predictor["p2"], predictor["sigma"])
    if choice == "reset":
        return None, float_table
    if choice == "trained":
        return [int(v, 16) for v in trained["entries"]], float_table
    raise SystemExit(f"loss: unknown table {choice}")


# -----------------------------------------------------------------------------
# One run of sectors through both models
# -----------------------------------------------------------------------------
def run(task):
    driver, work, snr, seed, budget, np_table, float_table = task
    out = os.path.join(work, f"loss_{snr:.2f}_{seed}.bin")
    sectors = runs.run_driver(driver, out, snr, seed, SECTORS_PER_RUN, budget=budget,
                              lba=seed * SECTORS_PER_RUN, np_table=np_table)
    os.remove(out)
    cfg = kf.Config(budget=budget, predictor=float_table)
    fixed_fail = float_fail = float_wrong = fixed_iterations = 0
    for sector in sectors:
        fixed_fail += not runs.status_ok(sector["word"])
        fixed_iterations = max(fixed_iterations, (sector["word"] >> 44) & 0xF)
        result = kf.read_sector(sector["adc"], sector["lba"], cfg)
        float_fail += not result["ok"]
        if result["ok"]:
            truth = runs.codeword(sector["frame"])[:kf.INFO_BITS] ^ kf.code().scramble
            float_wrong += bool(np.any(result["info"] != truth))
    return snr, len(sectors), fixed_fail, float_fail, float_wrong, fixed_iterations


# -----------------------------------------------------------------------------
# SNR at the target rate
# -----------------------------------------------------------------------------
def snr_at_rate(points):
    """Weighted fit of log10(rate) against SNR over points with failures."""
    usable = [(snr, fails / total, fails) for snr, total, fails in points
              if 0 < fails < total]
    if len(usable) < 2:
        return None, "fewer than two points with failures"
    snr = np.array([u[0] for u in usable])
    level = np.log10([u[1] for u in usable])
    weight = np.array([u[2] for u in usable], dtype=np.float64)
    slope, offset = np.polyfit(snr, level, 1, w=np.sqrt(weight))
    if slope >= 0:
        return None, "failure rate does not fall with SNR"
    crossing = (math.log10(TARGET_RATE) - offset) / slope
    low = min(p[0] for p in points) - 0.5
    high = max(p[0] for p in points) + 0.5
    if not low <= crossing <= high:
        return None, f"1e-2 crossing at {crossing:.2f} dB lies outside the sweep"
    return crossing, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--driver", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--snr", type=float, nargs="+", required=True)
    parser.add_argument("--sectors", type=int, default=512)
    parser.add_argument("--budget", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=0)
    parser.add_argument("--table", default="trained")
    parser.add_argument("--seed", type=int, default=5001)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    jobs = args.jobs or os.cpu_count()
    np_table, float_table = load_tables(args.table)

    count = max(1, math.ceil(args.sectors / SECTORS_PER_RUN))
    tasks = [(args.driver, args.work, snr, args.seed + i, args.budget, np_table,
              float_table) for snr in args.snr for i in range(count)]
    started = time.time()
    results = []
    with multiprocessing.Pool(jobs) as pool:
        for result in pool.imap_unordered(run, tasks):
            results.append(result)
            print(f"run {len(results)} of {len(tasks)}: {result[0]:.2f} dB, "
                  f"{result[2]} bit-true and {result[3]} floating-point failures", flush=True)
    elapsed = time.time() - started

    # Sector counts per point
    print(f"Global-iteration budget {args.budget}, bit-true soft-detector table "
          f"{args.table}, {jobs} processes, {elapsed:.0f} s")
    print(f"{'SNR (dB)':>9} {'Sectors':>8} {'Fixed fail':>11} {'Float fail':>11} "
          f"{'Float wrong':>12}")
    fixed_points, float_points = [], []
    wrong_total = 0
    for snr in args.snr:
        rows = [r for r in results if r[0] == snr]
        total = sum(r[1] for r in rows)
        fixed = sum(r[2] for r in rows)
        floating = sum(r[3] for r in rows)
        wrong = sum(r[4] for r in rows)
        wrong_total += wrong
        fixed_points.append((snr, total, fixed))
        float_points.append((snr, total, floating))
        print(f"{snr:9.2f} {total:8d} {fixed:11d} {floating:11d} {wrong:12d}")

    # A budget the bit-true model does not run would compare unequal chains
    most = max(r[5] for r in results)
    fixed_total = sum(r[2] for r in results)
    if args.budget > 1 and fixed_total and most < 2:
        print(f"LOSS NOT MEASURED: the bit-true model ran one global iteration at most "
              f"with a budget of {args.budget}")
        return 1

    # Loss at the target rate
    fixed_snr, fixed_why = snr_at_rate(fixed_points)
    float_snr, float_why = snr_at_rate(float_points)
    if fixed_snr is None or float_snr is None:
        print(f"LOSS NOT MEASURED: bit-true: {fixed_why or 'ok'}, float: {float_why or 'ok'}")
        return 1
    loss = fixed_snr - float_snr
    print(f"SNR at sector failure rate 1e-2: bit-true {fixed_snr:.2f} dB, "
          f"floating point {float_snr:.2f} dB")
    print(f"Implementation loss {loss:.2f} dB against the limit of {LOSS_LIMIT_DB} dB")
    if wrong_total:
        print(f"LOSS FAILED: {wrong_total} sectors passed the float CRC with wrong data")
        return 1
    if loss > LOSS_LIMIT_DB:
        print("LOSS FAILED")
        return 1
    if loss < 0:
        print("Note: the floating-point model fails more sectors than the bit-true model")
    print("LOSS PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
