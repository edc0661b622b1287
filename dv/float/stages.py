#!/usr/bin/env python3
# =============================================================================
# stages.py : sector failures with one stage at a time in floating point
# =============================================================================

import argparse
import json
import math
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kkp_float as kf  # noqa: E402
import runs  # noqa: E402
from loss import SECTORS_PER_RUN, TABLE_FILE  # noqa: E402

CHAINS = [
    ("bit-true model (status word)", "status"),
    ("bit-true front, detector and decoder", "fixed"),
    ("bit-true front and detector, float decoder", "float_dec"),
    ("bit-true front, float detector and decoder", "float_det"),
    ("float front and detector, bit-true decoder", "float_front"),
    ("floating-point model", "float"),
]

# Agreement of the first decisions with the frame that counts as aligned
ALIGNED = 0.9

_LIB = None


def lib(path):
    global _LIB
    if _LIB is None:
        _LIB = runs.ModelLib(path)
    return _LIB


def positions(start):
    q = np.arange(kf.CW_BITS)
    return start + runs.DATA_START + np.where(q < kf.SM2_GAP, q, q + kf.MARK_BITS)


def good(result, truth):
    return bool(result["ok"] and result["crc_ok"] and np.array_equal(result["info"], truth))


def run(task):
    driver, lib_path, work, snr, seed, entries, predictor, llr_per_nat, iters = task
    model = lib(lib_path)
    out = os.path.join(work, f"stages_{snr:.2f}_{seed}.bin")
    sectors = runs.run_driver(driver, out, snr, seed, SECTORS_PER_RUN, packed=True,
                              np_table=entries, lba=seed * SECTORS_PER_RUN)
    os.remove(out)
    cfg = kf.Config(budget=1, predictor=predictor)
    fails = {key: 0 for _, key in CHAINS}
    for sector in sectors:
        frame = sector["frame"]
        truth = runs.codeword(frame)[:kf.INFO_BITS] ^ kf.code().scramble
        lba = sector["lba"]
        fails["status"] += not runs.status_ok(sector["word"])

        # Bit-true front end, aligned on the written frame. A front end that
        # slipped has no alignment and fails every chain that uses it.
        start, agreement = runs.frame_offset(sector["pk_dec"], frame)
        where = positions(start)
        if agreement < ALIGNED or where[-1] >= len(sector["pk_smp"]):
            for key in ("fixed", "float_dec", "float_det"):
                fails[key] += 1
        else:
            fixed_llr = model.soft_detect(sector["pk_smp"], entries)[where]
            fails["fixed"] += not good(model.decode(fixed_llr, lba, iters), truth)
            fails["float_dec"] += not good(kf.ldpc_decode(fixed_llr.astype(np.float64), lba,
                                                          iters), truth)
            y = sector["pk_smp"].astype(np.float64) / 32.0
            float_llr = kf.soft_detect(y, np.zeros(len(y)), cfg)[where]
            fails["float_det"] += not good(kf.ldpc_decode(float_llr, lba, iters), truth)

        # Floating-point front end
        result = kf.read_sector(sector["adc"], lba, cfg)
        fails["float"] += not (result["ok"] and np.array_equal(result["info"], truth))
        if result["llr"] is None:
            fails["float_front"] += 1
        else:
            quantized = np.clip(np.round(result["llr"] * llr_per_nat), -31, 31)
            fails["float_front"] += not good(model.decode(quantized, lba, iters), truth)
    return snr, len(sectors), fails


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--driver", required=True)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--snr", type=float, nargs="+", default=[23.0, 23.5])
    parser.add_argument("--sectors", type=int, default=256)
    parser.add_argument("--jobs", type=int, default=0)
    parser.add_argument("--seed", type=int, default=7001)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    jobs = args.jobs or os.cpu_count()

    with open(TABLE_FILE) as handle:
        trained = json.load(handle)
    entries = [int(v, 16) for v in trained["entries"]]
    fit = trained["float_predictor"]
    predictor = (fit["p1"], fit["p2"], fit["sigma"])
    llr_per_nat = next(s["llr_per_nat"] for s in trained["sweep"] if s["r"] == trained["r"])

    count = max(1, math.ceil(args.sectors / SECTORS_PER_RUN))
    tasks = [(args.driver, args.lib, args.work, snr, args.seed + i, entries, predictor,
              llr_per_nat, 4) for snr in args.snr for i in range(count)]
    with multiprocessing.Pool(jobs) as pool:
        results = pool.map(run, tasks, chunksize=1)

    print("Sector failures, global iteration 1, four local iterations, trained table")
    header = f"{'Chain':<46}" + "".join(f"{snr:>10.2f}" for snr in args.snr)
    print(header)
    totals = {snr: sum(r[1] for r in results if r[0] == snr) for snr in args.snr}
    print(f"{'Sectors':<46}" + "".join(f"{totals[snr]:>10d}" for snr in args.snr))
    for name, key in CHAINS:
        counts = [sum(r[2][key] for r in results if r[0] == snr) for snr in args.snr]
        print(f"{name:<46}" + "".join(f"{c:>10d}" for c in counts))
    return 0


if __name__ == "__main__":
    sys.exit(main())
