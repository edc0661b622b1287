#!/usr/bin/env python3
# =============================================================================
# float_hard.py : floating-point model on sectors needing global iterations
# =============================================================================

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kkp_float as kf  # noqa: E402
import runs  # noqa: E402
from loss import load_tables  # noqa: E402

# Runs of eight sectors at 21 dB with the zone budget of 3, and the sectors of
# each that the bit-true model recovers in global iteration 2 or 3
SNR_DB = 21.0
BUDGET = 3
SECTORS_PER_RUN = 8
HARD = {
    301: (1, 5, 6),
    302: (5, 7),
    307: (0, 6),
}
check = runs.Checks()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--driver", required=True)
    parser.add_argument("--work", required=True)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    np_table, float_table = load_tables("trained")
    cfg = kf.Config(budget=BUDGET, predictor=float_table)

    later = 0
    for seed, indices in HARD.items():
        out = os.path.join(args.work, f"hard_{seed}.bin")
        sectors = runs.run_driver(args.driver, out, SNR_DB, seed, SECTORS_PER_RUN,
                                  budget=BUDGET, lba=seed * 32, np_table=np_table)
        # Later sectors of a command start warm from the one before
        results = list(kf.read_command(sectors, cfg))
        for index in indices:
            sector = sectors[index]
            result = results[index]
            word = sector["word"]
            name = f"run {seed} sector {index}"
            iterations = runs.status_iterations(word)
            check(f"{name} recovered by the bit-true model in iteration 2 or 3",
                  runs.status_ok(word) and iterations in (2, 3), f"(iterations {iterations})")

            truth = runs.codeword(sector["frame"])[:kf.INFO_BITS] ^ kf.code().scramble
            good = result["ok"] and np.array_equal(result["info"], truth)
            check(f"{name} recovered by the floating-point model", good,
                  f"(iterations {result['iterations']}, unsat {result['unsat']})")
            later += good and result["iterations"] > 1

    # The set must also exercise the floating-point global iterations
    check("floating-point model needs a later global iteration on two sectors",
          later >= 2, f"({later} sectors)")
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
