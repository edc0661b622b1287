#!/usr/bin/env python3
# =============================================================================
# train_sdet.py : soft-detector table for the nominal channel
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

SECTORS_PER_RUN = 32


# -----------------------------------------------------------------------------
# Noise statistics per pattern
# -----------------------------------------------------------------------------
def noise_terms(y, start, frame, target):
    """Noise of bauds n, n-1 and n-2 and the pattern of n, frame bit 0 at start."""
    index = np.arange(runs.DATA_START + 4, len(frame) - 24)
    n = index + start
    keep = (n >= 2) & (n < len(y))
    index, n = index[keep], n[keep]
    a = [2.0 * frame[index - k].astype(np.float64) - 1.0 for k in range(5)]
    g0, g1, g2 = target
    e0 = y[n] - (g0 * a[0] + g1 * a[1] + g2 * a[2])
    e1 = y[n - 1] - (g0 * a[1] + g1 * a[2] + g2 * a[3])
    e2 = y[n - 2] - (g0 * a[2] + g1 * a[3] + g2 * a[4])
    pattern = frame[index] + 2 * frame[index - 1] + 4 * frame[index - 2]
    return e0, e1, e2, pattern.astype(np.int64)


def fit(terms):
    e0, e1, e2, pattern = (np.concatenate([t[i] for t in terms]) for i in range(4))
    p1 = np.zeros(8)
    p2 = np.zeros(8)
    sigma = np.zeros(8)
    for p in range(8):
        chosen = pattern == p
        basis = np.stack([e1[chosen], e2[chosen]], axis=1)
        coeff = np.linalg.lstsq(basis, e0[chosen], rcond=None)[0]
        residual = e0[chosen] - basis @ coeff
        p1[p], p2[p] = coeff
        sigma[p] = math.sqrt(np.mean(residual ** 2))
    return p1, p2, sigma


# -----------------------------------------------------------------------------
# One batch of sectors
# -----------------------------------------------------------------------------
def batch(task):
    driver, work, snr, seed, float_chain = task
    out = os.path.join(work, f"train_{snr:.2f}_{seed}.bin")
    sectors = runs.run_driver(driver, out, snr, seed, SECTORS_PER_RUN, packed=True,
                              lba=seed * 1000)
    os.remove(out)
    cfg = kf.Config()
    fixed_terms, float_terms, fixed_samples = [], [], []
    for sector in sectors:
        frame = sector["frame"]
        start, agreement = runs.frame_offset(sector["pk_dec"], frame)
        if agreement > 0.95:
            y = sector["pk_smp"].astype(np.float64) / 32.0
            fixed_terms.append(noise_terms(y, start, frame, cfg.target))
            fixed_samples.append((sector["pk_smp"].copy(), start, frame, sector["lba"]))
        if not float_chain:
            continue
        chain = kf.read_fragment(sector["adc"], cfg)
        decisions = (chain["decisions"] > 0).astype(np.uint8)
        start, agreement = runs.frame_offset(decisions, frame)
        if agreement > 0.95:
            float_terms.append(noise_terms(chain["y"], start, frame, cfg.target))
    return fixed_terms, float_terms, fixed_samples


# -----------------------------------------------------------------------------
# Register table
# -----------------------------------------------------------------------------
def register_table(p1, p2, sigma_codes, k_shift, r_shift):
    """Entries 0 to 8 for residual deviations given in sample codes."""
    mean_power = float(np.mean(sigma_codes ** 2))
    scale = 2.0 * mean_power / 4.0 ** k_shift
    bias = np.clip(np.round(scale * np.log(sigma_codes / sigma_codes.min())), 0, 255)
    q1 = np.clip(np.round(64.0 * p1), -128, 127).astype(int)
    q2 = np.clip(np.round(64.0 * p2), -128, 127).astype(int)
    return runs.table_entries(q1, q2, bias.astype(int), k_shift, r_shift), scale


def positions(start):
    q = np.arange(kf.CW_BITS)
    return start + runs.DATA_START + np.where(q < kf.SM2_GAP, q, q + kf.MARK_BITS)


def evaluate(lib, samples, entries, iters):
    """Bit errors and sector failures of the bit-true detector and decoder."""
    errors = failures = unsat = 0
    for smp, start, frame, lba in samples:
        llr = lib.soft_detect(smp, entries)
        channel = llr[positions(start)]
        cw = runs.codeword(frame)
        errors += int(np.count_nonzero((channel >= 0) != cw))
        result = lib.decode(channel, lba, iters)
        failures += not (result["ok"] and result["crc_ok"])
        unsat += result["unsat"]
    return errors, failures, unsat


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--driver", required=True)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--snr", type=float, default=24.0)
    parser.add_argument("--check-snr", type=float, default=21.0)
    parser.add_argument("--runs", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=0)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    jobs = args.jobs or os.cpu_count()

    # Statistics of both chains at the training point
    tasks = [(args.driver, args.work, args.snr, 101 + i, True) for i in range(args.runs)]
    checks = [(args.driver, args.work, args.check_snr, 201 + i, False) for i in range(args.runs)]
    with multiprocessing.Pool(jobs) as pool:
        trained = pool.map(batch, tasks)
        checked = pool.map(batch, checks)
    fixed_terms = [t for r in trained for t in r[0]]
    float_terms = [t for r in trained for t in r[1]]
    check_samples = [s for r in checked for s in r[2]]
    float_p1, float_p2, float_sigma = fit(float_terms)
    fixed_p1, fixed_p2, fixed_sigma = fit(fixed_terms)
    sigma_codes = 32.0 * fixed_sigma

    # Error shift from the deviation, LLR shift by sector failures
    k_shift = max(0, math.ceil(math.log2(float(sigma_codes.max()) / 16.0)))
    lib = runs.ModelLib(args.lib)
    sweep = []
    for r_shift in range(3, 8):
        entries, scale = register_table(fixed_p1, fixed_p2, sigma_codes, k_shift, r_shift)
        errors, failures, unsat = evaluate(lib, check_samples, entries, 4)
        sweep.append(dict(r=r_shift, entries=entries, errors=errors, failures=failures,
                          unsat=unsat, llr_per_nat=scale / 2 ** r_shift))
        print(f"R {r_shift}: {errors} bit errors, {failures} of {len(check_samples)} sectors "
              f"failed, {unsat} unsatisfied checks, {scale / 2 ** r_shift:.2f} LLR per nat")
    best = min(sweep, key=lambda s: (s["failures"], s["unsat"], s["errors"]))
    reset = evaluate(lib, check_samples, runs.RESET_TABLE, 4)
    print(f"reset table: {reset[0]} bit errors, {reset[1]} sectors failed, "
          f"{reset[2]} unsatisfied checks")

    # Floating-point detector on the same equalized samples
    cfg = kf.Config(predictor=(float_p1, float_p2, float_sigma))
    plain = kf.Config(sigma=float(np.sqrt(np.mean(float_sigma ** 2))))
    float_errors = plain_errors = 0
    for smp, start, frame, _ in check_samples:
        y = smp.astype(np.float64) / 32.0
        cw = runs.codeword(frame)
        where = positions(start)
        llr = kf.soft_detect(y, np.zeros(len(y)), cfg)[where]
        float_errors += int(np.count_nonzero((llr >= 0) != cw))
        llr = kf.soft_detect(y, np.zeros(len(y)), plain)[where]
        plain_errors += int(np.count_nonzero((llr >= 0) != cw))
    print(f"floating-point detector: {float_errors} bit errors with the predictor, "
          f"{plain_errors} without")

    table = dict(
        generator="Generated by dv/float/train_sdet.py (make sdet-table); do not edit.",
        training_snr=args.snr,
        check_snr=args.check_snr,
        sectors=len(fixed_terms),
        check_sectors=len(check_samples),
        float_predictor=dict(p1=float_p1.tolist(), p2=float_p2.tolist(),
                             sigma=float_sigma.tolist()),
        fixed_fit=dict(p1=fixed_p1.tolist(), p2=fixed_p2.tolist(),
                       sigma_codes=sigma_codes.tolist()),
        k=k_shift,
        r=best["r"],
        entries=[f"0x{v:06x}" for v in best["entries"]],
        sweep=[{k: v for k, v in s.items() if k != "entries"} for s in sweep],
        reset=dict(errors=reset[0], failures=reset[1], unsat=reset[2]),
        float_errors=dict(predictor=float_errors, plain=plain_errors),
    )
    with open(args.out, "w") as handle:
        json.dump(table, handle, indent=2)
        handle.write("\n")
    print("entries " + ",".join(table["entries"]))


if __name__ == "__main__":
    main()
