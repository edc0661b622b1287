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
    ("bit-true front and decoder, float detector", "float_det_only"),
    ("bit-true front, float detector and decoder", "float_det"),
    ("same, LLRs and priors passed in bit-true codes", "float_codes"),
    ("float front and detector, bit-true decoder", "float_front"),
    ("floating-point model", "float"),
]

# Agreement of the first decisions with the frame that counts as aligned
ALIGNED = 0.9

# Bit-true LLR and extrinsic range in codes
LLR_LIMIT = 31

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


def codes(values):
    return np.clip(np.round(values), -LLR_LIMIT, LLR_LIMIT).astype(np.int64)


def iterate(detect, decode, budget, truth):
    """Global iterations of one chain; True when the sector decodes to its data.

    detect maps codeword priors to codeword channel LLRs and decode maps those
    to a result with the extrinsic LLRs, each in its own units.
    """
    prior = np.zeros(kf.CW_BITS)
    for _ in range(max(budget, 1)):
        result = decode(detect(prior))
        if result["ok"]:
            return good(result, truth)
        prior = result["ext"]
    return False


# -----------------------------------------------------------------------------
# Detectors and decoders of both models, converted at their boundary
# -----------------------------------------------------------------------------
def fixed_detector(model, samples, entries, where):
    """Bit-true detector on packed samples; priors and LLRs in codes."""
    def detect(prior):
        baud_prior = np.zeros(len(samples), dtype=np.int64)
        baud_prior[where] = codes(prior)
        return model.soft_detect(samples, entries, prior=baud_prior)[where].astype(np.float64)
    return detect


def float_detector(y, cfg, where, scale):
    """Floating-point detector; scale converts its natural-log units to the decoder's."""
    def detect(prior):
        baud_prior = np.zeros(len(y))
        baud_prior[where] = prior / scale
        return kf.soft_detect(y, baud_prior, cfg)[where] * scale
    return detect


def fixed_decoder(model, lba, iters):
    def decode(channel):
        return model.decode(codes(channel), lba, iters)
    return decode


def float_decoder(lba, iters):
    def decode(channel):
        result = kf.ldpc_decode(channel, lba, iters)
        result["ext"] = result["app"] - channel
        return result
    return decode


def run(task):
    driver, lib_path, work, snr, seed, entries, predictor, llr_per_nat, iters, budget = task
    model = lib(lib_path)
    out = os.path.join(work, f"stages_{snr:.2f}_{seed}.bin")
    sectors = runs.run_driver(driver, out, snr, seed, SECTORS_PER_RUN, packed=True,
                              np_table=entries, lba=seed * SECTORS_PER_RUN, budget=budget)
    os.remove(out)
    cfg = kf.Config(budget=budget, predictor=predictor)
    fails = {key: 0 for _, key in CHAINS}
    for sector, result in zip(sectors, kf.read_command(sectors, cfg)):
        frame = sector["frame"]
        truth = runs.codeword(frame)[:kf.INFO_BITS] ^ kf.code().scramble
        lba = sector["lba"]
        fails["status"] += not runs.status_ok(sector["word"])
        fixed_dec = fixed_decoder(model, lba, iters)
        float_dec = float_decoder(lba, iters)

        # Bit-true front end, aligned on the written frame. A front end that
        # slipped has no alignment and fails every chain that uses it.
        start, agreement = runs.frame_offset(sector["pk_dec"], frame)
        where = positions(start)
        fixed_chains = ("fixed", "float_dec", "float_det_only", "float_det", "float_codes")
        if agreement < ALIGNED or where[-1] >= len(sector["pk_smp"]):
            for key in fixed_chains:
                fails[key] += 1
        else:
            samples = sector["pk_smp"]
            y = samples.astype(np.float64) / 32.0
            fixed_det = fixed_detector(model, samples, entries, where)
            fails["fixed"] += not iterate(fixed_det, fixed_dec, budget, truth)
            fails["float_dec"] += not iterate(fixed_det, float_dec, budget, truth)
            fails["float_det_only"] += not iterate(float_detector(y, cfg, where, llr_per_nat),
                                                   fixed_dec, budget, truth)
            fails["float_det"] += not iterate(float_detector(y, cfg, where, 1.0), float_dec,
                                              budget, truth)
            in_codes = float_detector(y, cfg, where, llr_per_nat)
            fails["float_codes"] += not iterate(
                lambda prior: codes(in_codes(codes(prior))).astype(np.float64), float_dec,
                budget, truth)

        # Floating-point front end
        fails["float"] += not (result["ok"] and np.array_equal(result["info"], truth))
        chain = result["chain"]
        if chain["align"] is None:
            fails["float_front"] += 1
        else:
            where = kf.data_positions(chain["align"], len(chain["y"]))[0]
            if where[-1] >= len(chain["y"]):
                fails["float_front"] += 1
            else:
                detect = float_detector(chain["y"], cfg, where, llr_per_nat)
                fails["float_front"] += not iterate(detect, fixed_dec, budget, truth)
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
    parser.add_argument("--budget", type=int, default=1)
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
              llr_per_nat, 4, args.budget) for snr in args.snr for i in range(count)]
    with multiprocessing.Pool(jobs) as pool:
        results = pool.map(run, tasks, chunksize=1)

    print(f"Sector failures, global-iteration budget {args.budget}, four local "
          f"iterations, trained table")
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
