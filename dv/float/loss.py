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
BOOTSTRAP_DRAWS = 2000
BOOTSTRAP_SEED = 1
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
    children = os.times()
    sectors = runs.run_driver(driver, out, snr, seed, SECTORS_PER_RUN, budget=budget,
                              lba=seed * SECTORS_PER_RUN, np_table=np_table)
    after = os.times()
    fixed_time = (after.children_user + after.children_system
                  - children.children_user - children.children_system)
    os.remove(out)

    cfg = kf.Config(budget=budget, predictor=float_table)
    started = time.process_time()
    records = []
    for index, (sector, result) in enumerate(zip(sectors, kf.read_command(sectors, cfg))):
        word = sector["word"]
        truth = runs.user_truth(sector["frame"])
        fixed_ok = runs.status_ok(word)
        fixed_class = ""
        if not fixed_ok:
            fixed_class = runs.failure_class(not runs.status_sync_failed(word),
                                             runs.released_bits(sector["beats"]), truth)

        float_ok = bool(result["ok"])
        float_wrong = float_ok and bool(np.any(result["info"][:kf.USER_BITS] != truth))
        float_class = ""
        if not float_ok:
            float_class = runs.failure_class(result["sync"], result["info"], truth)
        records.append(dict(snr=snr, seed=seed, index=index,
                            fixed_fail=not fixed_ok, fixed_class=fixed_class,
                            fixed_iterations=runs.status_iterations(word),
                            fixed_forced=runs.status_forced(word),
                            float_fail=not float_ok, float_class=float_class,
                            float_iterations=result["iterations"], float_wrong=float_wrong))
    float_time = time.process_time() - started
    return snr, records, fixed_time, float_time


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


def loss_spread(snrs, fixed, floating):
    """Standard deviation of the loss over paired resamples of the sectors.

    fixed and floating hold one row of failure flags per SNR point, and column
    j is the same written sector (seed and index) at every point, so a resample
    keeps both models and all points of a sector together.
    """
    total = fixed.shape[1]
    rng = np.random.default_rng(BOOTSTRAP_SEED)
    weights = rng.multinomial(total, np.full(total, 1.0 / total), size=BOOTSTRAP_DRAWS)
    fixed_counts = weights @ fixed.T.astype(np.int64)
    float_counts = weights @ floating.T.astype(np.int64)
    losses = []
    for draw in range(BOOTSTRAP_DRAWS):
        # A resample whose fit is nearly flat puts its crossing far outside the
        # sweep and alone would swamp the deviation, so it counts as giving no
        # crossing, as it would in a run of its own.
        fixed_snr, _ = snr_at_rate([(snr, total, int(c))
                                    for snr, c in zip(snrs, fixed_counts[draw])])
        float_snr, _ = snr_at_rate([(snr, total, int(c))
                                    for snr, c in zip(snrs, float_counts[draw])])
        if fixed_snr is not None and float_snr is not None:
            losses.append(fixed_snr - float_snr)
    if len(losses) < BOOTSTRAP_DRAWS * 0.9:
        return None, len(losses)
    return float(np.std(losses)), len(losses)


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def split(rows, model):
    failed = [r for r in rows if r[f"{model}_fail"]]
    return (len(failed), sum(r[f"{model}_class"] == "slip" for r in failed),
            sum(r[f"{model}_class"] == "sync" for r in failed),
            sum(r[f"{model}_class"] == "decode" for r in failed))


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
    parser.add_argument("--include", nargs="*", default=[],
                        help="work folders of earlier runs to report with this one")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    jobs = args.jobs or os.cpu_count()
    np_table, float_table = load_tables(args.table)

    count = math.ceil(args.sectors / SECTORS_PER_RUN)
    tasks = [(args.driver, args.work, snr, args.seed + i, args.budget, np_table,
              float_table) for i in range(count) for snr in args.snr]
    started = time.time()
    records = []
    fixed_time = float_time = 0.0
    seeds = [f"{args.seed} to {args.seed + count - 1}"] if count else []
    for folder in args.include:
        with open(os.path.join(folder, "sectors.json")) as handle:
            earlier = json.load(handle)
        if earlier["budget"] != args.budget or earlier["table"] != args.table:
            raise SystemExit(f"loss: {folder} ran another budget or table")
        records.extend(r for r in earlier["records"] if r["snr"] in args.snr)
        fixed_time += earlier["fixed_time"]
        float_time += earlier["float_time"]
        seeds.append(earlier["seeds"])
    if not records and not tasks:
        raise SystemExit("loss: no sectors to report")
    # The outcomes so far are saved after every run, so a run that is stopped
    # early can still be reported with LOSS_INCLUDE.
    own, own_fixed, own_float = [], 0.0, 0.0
    with multiprocessing.Pool(jobs) as pool:
        for done, (snr, rows, fixed_cpu, float_cpu) in \
                enumerate(pool.imap_unordered(run, tasks), 1):
            own.extend(rows)
            own_fixed += fixed_cpu
            own_float += float_cpu
            print(f"run {done} of {len(tasks)}: {snr:.2f} dB, "
                  f"{sum(r['fixed_fail'] for r in rows)} bit-true and "
                  f"{sum(r['float_fail'] for r in rows)} floating-point failures",
                  flush=True)
            with open(os.path.join(args.work, "sectors.json"), "w") as handle:
                json.dump(dict(budget=args.budget, table=args.table, seeds=seeds[0],
                               fixed_time=own_fixed, float_time=own_float, records=own),
                          handle)
    elapsed = time.time() - started
    records.extend(own)
    fixed_time += own_fixed
    float_time += own_float

    # Runs on overlapping seed ranges repeat sectors, which would count twice
    seen = set()
    for r in records:
        sector = (r["seed"], r["index"], r["snr"])
        if sector in seen:
            raise SystemExit(f"loss: sector {sector[1]} of seed {sector[0]} at {sector[2]} dB "
                             "appears in more than one run")
        seen.add(sector)

    # Keep the written sectors that every point has, so the models stay paired
    key = lambda r: (r["seed"], r["index"])
    present = {}
    for r in records:
        present.setdefault(key(r), set()).add(r["snr"])
    processed = len(records)
    complete = [r for r in records if len(present[key(r)]) == len(args.snr)]
    if len(complete) < len(records):
        print(f"{len(records) - len(complete)} sectors left out that not every point has")
    records = complete
    if not records:
        raise SystemExit("loss: no sector was run at every point")

    # Failures per point, split into slips, sync-mark failures and decoding
    print(f"Global-iteration budget {args.budget}, bit-true soft-detector table "
          f"{args.table}, seeds {', '.join(seeds)}, {jobs} processes, {elapsed:.0f} s")
    print(f"Processor time per sector: bit-true model {fixed_time / processed:.2f} s, "
          f"floating-point model {float_time / processed:.2f} s")
    print("Failures as total (slip / sync mark / detector or decoder), and sectors "
          "using more than one global iteration")
    print(f"{'SNR (dB)':>9} {'Sectors':>8} {'Bit-true':>20} {'Float':>20} {'Both':>5} "
          f"{'Wrong':>6} {'Fixed >1':>9} {'Float >1':>9}")
    fixed_points, float_points = [], []
    fixed_rows, float_rows = [], []
    for snr in args.snr:
        rows = sorted((r for r in records if r["snr"] == snr), key=key)
        fixed, floating = split(rows, "fixed"), split(rows, "float")
        both = sum(r["fixed_fail"] and r["float_fail"] for r in rows)
        wrong = sum(r["float_wrong"] for r in rows)
        fixed_later = sum(r["fixed_iterations"] > 1 for r in rows)
        float_later = sum(r["float_iterations"] > 1 for r in rows)
        fixed_points.append((snr, len(rows), fixed[0]))
        float_points.append((snr, len(rows), floating[0]))
        fixed_rows.append([r["fixed_fail"] for r in rows])
        float_rows.append([r["float_fail"] for r in rows])
        text = [f"{f[0]} ({f[1]} / {f[2]} / {f[3]})" for f in (fixed, floating)]
        print(f"{snr:9.2f} {len(rows):8d} {text[0]:>20} {text[1]:>20} {both:5d} "
              f"{wrong:6d} {fixed_later:9d} {float_later:9d}")
    wrong_total = sum(r["float_wrong"] for r in records)
    flagged = [r for r in records if "fixed_forced" in r]
    print(f"Bit-true failures with the scheduler's forced flag: "
          f"{sum(r['fixed_fail'] and r['fixed_forced'] for r in flagged)} "
          f"(of {len(flagged)} sectors whose runs recorded the flag)")

    # A budget the bit-true model does not run would compare unequal chains
    most = max(r["fixed_iterations"] for r in records)
    fixed_total = sum(r["fixed_fail"] for r in records)
    if args.budget > 1 and fixed_total and most < 2:
        print(f"LOSS NOT MEASURED: the bit-true model ran one global iteration at most "
              f"with a budget of {args.budget}")
        return 1

    # Loss at the target rate and its spread
    fixed_snr, fixed_why = snr_at_rate(fixed_points)
    float_snr, float_why = snr_at_rate(float_points)
    if fixed_snr is None or float_snr is None:
        print(f"LOSS NOT MEASURED: bit-true: {fixed_why or 'ok'}, float: {float_why or 'ok'}")
        return 1
    loss = fixed_snr - float_snr
    print(f"SNR at sector failure rate 1e-2: bit-true {fixed_snr:.2f} dB, "
          f"floating point {float_snr:.2f} dB")
    spread, valid = loss_spread(args.snr, np.array(fixed_rows), np.array(float_rows))
    if spread is None:
        print(f"Implementation loss {loss:.2f} dB against the limit of {LOSS_LIMIT_DB} dB")
        print(f"LOSS NOT RESOLVED: only {valid} of {BOOTSTRAP_DRAWS} resamples give both "
              f"crossings")
        return 1
    low, high = loss - 2.0 * spread, loss + 2.0 * spread
    print(f"Implementation loss {loss:.2f} dB, two-standard-deviation interval "
          f"{low:.2f} to {high:.2f} dB ({valid} of {BOOTSTRAP_DRAWS} paired resamples), "
          f"against the limit of {LOSS_LIMIT_DB} dB")
    if wrong_total:
        print(f"LOSS FAILED: {wrong_total} sectors passed the float CRC with wrong data")
        return 1
    if loss < 0:
        print("Note: the floating-point model fails more sectors than the bit-true model")
    if loss > LOSS_LIMIT_DB:
        print("LOSS FAILED" + ("" if low > LOSS_LIMIT_DB else
                               " (the interval reaches below the limit)"))
        return 1
    if high > LOSS_LIMIT_DB:
        print("LOSS NOT RESOLVED: the interval reaches above the limit")
        return 1
    print("LOSS PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
