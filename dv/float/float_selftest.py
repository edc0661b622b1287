#!/usr/bin/env python3
# =============================================================================
# float_selftest.py : floating-point model self-tests
# =============================================================================

import argparse
import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kkp_float as kf  # noqa: E402
import runs  # noqa: E402

HIGH_SNR_DB = 30.0
HIGH_SNR_SECTORS = 4
GLOBAL_SIGMA = 0.48
check = runs.Checks()


def ideal_samples(bits, target):
    a = 2.0 * bits - 1.0
    padded = np.concatenate([[-1.0, -1.0], a])
    return target[0] * padded[2:] + target[1] * padded[1:-1] + target[2] * padded[:-2]


# -----------------------------------------------------------------------------
# Code, scrambler and CRC on a written sector
# -----------------------------------------------------------------------------
def test_code(sector):
    code = kf.code()
    check("code has 279 circulants", int(np.count_nonzero(code.base >= 0)) == 279)
    cw = runs.codeword(sector["frame"])
    check("written codeword satisfies every check", code.unsat(cw) == 0)
    info = cw[:kf.INFO_BITS] ^ code.scramble
    check("written sector passes its CRC", code.crc_ok(info, sector["lba"]))
    check("CRC fails on a wrong LBA", not code.crc_ok(info, sector["lba"] + 1))
    check("pad bits are zero", not np.any(info[kf.USER_BITS + 32:]))
    return cw, info


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
def test_decoder(cw, info, lba):
    rng = np.random.default_rng(3)
    llr = np.where(cw == 1, 4.0, -4.0) + rng.normal(0.0, 1.5, kf.CW_BITS)
    flipped = int(np.count_nonzero((llr >= 0) != cw))
    result = kf.ldpc_decode(llr, lba, 4)
    check("decoder corrects a noisy codeword", result["ok"] and result["crc_ok"]
          and np.array_equal(result["info"], info), f"({flipped} wrong signs at the input)")
    check("decoder stops early on a clean codeword",
          kf.ldpc_decode(np.where(cw == 1, 8.0, -8.0), lba, 4)["iters"] <= 2)
    erased = kf.ldpc_decode(np.zeros(kf.CW_BITS), lba, 4)
    check("erased sector never converges", not erased["ok"] and erased["unsat"] > 0)


# -----------------------------------------------------------------------------
# Detectors
# -----------------------------------------------------------------------------
def test_detectors():
    rng = np.random.default_rng(5)
    cfg = kf.Config()
    bits = rng.integers(0, 2, 2000).astype(np.uint8)
    y = ideal_samples(bits, cfg.target)

    padded = np.concatenate([np.zeros(6), y, np.zeros(6)])
    window = np.stack([padded[m:m + 12] for m in range(6, len(y) - 6)])
    decided = kf.loop_decisions(window, cfg.target)
    check("loop detector decides ideal samples",
          np.array_equal(decided > 0, bits[6:len(y) - 6].astype(bool)))

    noisy = y + rng.normal(0.0, 0.1, len(y))
    llr = kf.soft_detect(noisy, np.zeros(len(y)), cfg)
    check("soft detector decides lightly noisy samples",
          np.array_equal(llr[4:] >= 0, bits[4:].astype(bool)))
    check("soft detector LLRs are large at low noise", np.median(np.abs(llr[4:])) > 10.0)

    prior = np.zeros(len(y))
    prior[1000] = 50.0 if bits[1000] == 0 else -50.0
    shifted = kf.soft_detect(noisy, prior, cfg)
    check("extrinsic output leaves the prior out",
          abs(shifted[1000] - llr[1000]) < abs(prior[1000]) / 2,
          f"({llr[1000]:.1f} without, {shifted[1000]:.1f} with a contrary prior)")


# -----------------------------------------------------------------------------
# Global iterations on a synthetic fragment
# -----------------------------------------------------------------------------
def test_global(sector):
    rng = np.random.default_rng(11)
    frame = sector["frame"]
    cfg = kf.Config(iters=1, sigma=GLOBAL_SIGMA)
    y = ideal_samples(frame, cfg.target) + rng.normal(0.0, GLOBAL_SIGMA, len(frame))
    truth = runs.codeword(frame)[:kf.INFO_BITS] ^ kf.code().scramble
    single = kf.decode_fragment(y, runs.DATA_START, sector["lba"], cfg)
    cfg.budget = 3
    several = kf.decode_fragment(y, runs.DATA_START, sector["lba"], cfg)
    check("one pass of one local iteration fails", not single["ok"],
          f"(unsat {single['unsat']})")
    check("later global iterations decode", several["ok"] and several["iterations"] > 1
          and np.array_equal(several["info"], truth), f"(iterations {several['iterations']})")


# -----------------------------------------------------------------------------
# Acquisition on a synthetic preamble
# -----------------------------------------------------------------------------
def test_acquisition():
    cfg = kf.Config()
    offset = 0.003
    step = 1.0 / (cfg.ratio * (1.0 + offset))
    n = np.arange(400)
    amplitude = 20.0
    x = 3.0 + amplitude * np.cos(2 * np.pi * n / (4.0 * step) + 0.7)
    acq = kf.acquire([x, x], cfg)
    check("acquisition step within 0.02%", abs(acq["step"] / step - 1.0) < 2e-4,
          f"({acq['step']:.5f} for {step:.5f})")
    check("acquisition gain maps the preamble to pref",
          abs(acq["gain"] * amplitude / cfg.pref - 1.0) < 0.05)
    # A window holds 7.5 preamble periods, so its mean keeps part of a period.
    check("acquisition DC within the window leakage", abs(acq["dc"] - 3.0) < 0.05 * amplitude)
    check("phase window is the highest guaranteed window", acq["last"] == kf.GUARANTEED[-1],
          f"(window {acq['last']} of a set from {acq['first']})")
    centres = acq["position"] + step * np.arange(50)
    # Bit centres of a 2T preamble sit an eighth of a period from the peaks
    phase = (centres / (4.0 * step) + 0.7 / (2 * np.pi)) % 0.25
    error = np.abs(((phase - 0.125) + 0.125) % 0.25 - 0.125)
    check("zero-phase start on the bit centres", float(error.max()) < 0.01,
          f"({float(error.max()) * 4:.3f} baud)")


# -----------------------------------------------------------------------------
# Whole chain at high SNR
# -----------------------------------------------------------------------------
def test_chain(sectors):
    cfg = kf.Config(budget=3)
    for sector, result in zip(sectors, kf.read_command(sectors, cfg)):
        truth = runs.codeword(sector["frame"])[:kf.INFO_BITS] ^ kf.code().scramble
        good = result["ok"] and result["info"] is not None \
            and np.array_equal(result["info"], truth)
        check(f"sector {sector['lba']} decoded at {HIGH_SNR_DB:.0f} dB", good,
              f"(iterations {result['iterations']}, unsat {result['unsat']})")
        check(f"sector {sector['lba']} good in the bit-true model",
              runs.status_ok(sector["word"]))
    test_schedule(sectors[0], cfg)


# -----------------------------------------------------------------------------
# Switch from acquisition to tracking gains
# -----------------------------------------------------------------------------
def test_schedule(sector, cfg):
    length = kf.loop_field(cfg.loop_gain, "acq_len")
    check("run gains hold the acquisition gains for a baud count", length > 0,
          f"(acq_len {length})")
    chain = kf.read_fragment(sector["adc"], cfg)
    last = cfg.mm_start + 32 * length - 1
    cycle = chain["tracking_from"]
    check("tracking gains start in the decision cycle of the schedule's last baud",
          cycle is not None and chain["blocks"][last] == cycle, f"(cycle {cycle}, baud {last})")
    check("schedule holds the acquisition gains past the sync mark",
          cycle is not None and chain["track_block"] is not None
          and cycle > chain["track_block"] + kf.TRACK_DELAY)

    unscheduled = dataclasses.replace(cfg, loop_gain=cfg.loop_gain & 0x0FFFFFFF)
    chain = kf.read_fragment(sector["adc"], unscheduled)
    check("without a schedule the sync mark switches the gains",
          chain["track_block"] is not None
          and chain["tracking_from"] == chain["track_block"] + kf.TRACK_DELAY,
          f"(cycle {chain['tracking_from']}, sync decision in {chain['track_block']})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--driver", required=True)
    parser.add_argument("--work", required=True)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    sectors = runs.run_driver(args.driver, os.path.join(args.work, "sectors.bin"),
                              HIGH_SNR_DB, 17, HIGH_SNR_SECTORS, lba=4096)
    cw, info = test_code(sectors[0])
    test_decoder(cw, info, sectors[0]["lba"])
    test_detectors()
    test_global(sectors[0])
    test_acquisition()
    test_chain(sectors)
    return check.verdict()


if __name__ == "__main__":
    sys.exit(main())
