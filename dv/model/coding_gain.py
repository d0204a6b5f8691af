#!/usr/bin/env python3
# =============================================================================
# coding_gain.py : correction rate, fixed-point loss, SNR and LLR sweeps
# =============================================================================

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from decoder import BUILDS, LLR_MAX, LLR_MIN, Code, decode, soft_fixed, soft_float  # noqa: E402
from words import LLR_SCALE, awgn_llr, quantize_llr  # noqa: E402

# -----------------------------------------------------------------------------
# Fixed settings
# -----------------------------------------------------------------------------
CORRECTION_SEED   = 7019
COMPARE_SEED      = 4421
SWEEP_SEED        = 2203
BATCH             = 1000
CORRECTION_WORDS  = 10000
CORRECTION_TARGET = 0.99
COMPARE_FRAMES    = 5000
COMPARE_MARGIN    = 0.10
SWEEP_FRAMES      = 4000
SWEEP_TARGET_FER  = 0.01
SCALE_SEED        = 5381
SCALE_FRAMES      = 20000

# Candidate LLR scalings (quantizer steps per natural LLR unit) of `make scale`.
# The grid reaches past 2.0 because the fewest failures first fell on that
# edge, and a minimum on the edge of the grid is not a minimum.
SCALE_GRID = (0.25, 0.375, 0.5, 0.625, 0.75, 1.0, 1.5, 2.0, 2.5, 3.0, 4.0)

# Eb/N0 in dB at which the floating-point model fails about one frame in a
# hundred at ETA_MAX and N_s = 255, found by `make sweep`
SNR_1PCT_DB = {
    "255_239": 6.35,
    "255_223": 5.70,
}

# The correction check spreads its words over these offsets from SNR_1PCT_DB,
# so that many words need a flipped vector.
CORRECTION_OFFSETS_DB = (-1.0, -0.5, 0.0)


# =============================================================================
# Frames
# =============================================================================
def draw_frames(code, rng, frames, snr_db, n_s=255):
    messages = rng.integers(0, 256, (frames, n_s - code.nsym))
    codewords = code.encode(messages)
    llr = awgn_llr(rng, codewords, snr_db, (n_s - code.nsym) / n_s)
    return codewords, llr


def vector_errors(code, result, codewords, eta):
    """Symbol errors of every test vector against the sent codeword."""
    n_s = result.n_s
    positions = n_s - 1 - result.rbar_e[:, :eta]
    flips = 1 << result.rbar_lrb[:, :eta]
    rows = np.arange(result.frames)
    counts = []
    for v in range(1 << eta):
        mask = v ^ (v >> 1)
        word = result.hard.copy()
        for bit in range(eta):
            if (mask >> bit) & 1:
                word[rows, positions[:, bit]] ^= flips[:, bit]
        counts.append(np.count_nonzero(word != codewords, axis=1))
    return np.stack(counts, axis=1)


def snr_or_fail(build):
    snr = SNR_1PCT_DB[build]
    if snr is None:
        print(f"{build}: no SNR constant committed, run the sweep first")
        sys.exit(1)
    return snr


# =============================================================================
# Correction of words with a decodable vector
# =============================================================================
def check_correction(build, words=CORRECTION_WORDS):
    code = Code(build)
    eta = code.eta_max
    rng = np.random.default_rng(CORRECTION_SEED)
    base = snr_or_fail(build)
    eligible = corrected = flipped_needed = 0
    misses = []
    index = 0
    start = time.time()
    per_offset = -(-words // len(CORRECTION_OFFSETS_DB))

    for offset in CORRECTION_OFFSETS_DB:
        remaining = per_offset
        while remaining:
            frames = min(BATCH, remaining)
            codewords, llr = draw_frames(code, rng, frames, base + offset)
            result = decode(code, *soft_fixed(quantize_llr(llr)), 255, eta)
            errors = vector_errors(code, result, codewords, eta)
            decodable = errors.min(axis=1) <= code.t
            good = result.success & np.all(result.output_tx() == codewords, axis=1)
            eligible += int(decodable.sum())
            corrected += int((decodable & good).sum())
            flipped_needed += int((decodable & (errors[:, 0] > code.t)).sum())
            for frame in np.flatnonzero(decodable & ~good):
                misses.append(index + frame)
                print(f"{build} miss: seed {CORRECTION_SEED} word {index + frame} "
                      f"Eb/N0 {base + offset:.2f} dB vector errors {errors[frame].tolist()} "
                      f"selected {bool(result.selected[frame])} vector {int(result.vector[frame])}")
            index += frames
            remaining -= frames

    rate = corrected / eligible if eligible else 0.0
    passed = eligible > 0 and rate >= CORRECTION_TARGET
    print(f"{build} correction: {index} words, {eligible} with a vector of at most t errors "
          f"({flipped_needed} of them only after flipping), {corrected} corrected, "
          f"rate {100 * rate:.3f}%, target {100 * CORRECTION_TARGET:.0f}%, "
          f"{time.time() - start:.1f} s: {'pass' if passed else 'FAIL'}")
    return passed


# =============================================================================
# Fixed-point against floating-point frame error rate
# =============================================================================
def check_compare(build, frames_total=COMPARE_FRAMES, seed=COMPARE_SEED):
    code = Code(build)
    eta = code.eta_max
    rng = np.random.default_rng(seed)
    snr = snr_or_fail(build)
    fixed_fail = float_fail = fixed_only = float_only = 0
    start = time.time()

    for first in range(0, frames_total, BATCH):
        frames = min(BATCH, frames_total - first)
        codewords, llr = draw_frames(code, rng, frames, snr)
        fixed = decode(code, *soft_fixed(quantize_llr(llr)), 255, eta)
        floating = decode(code, *soft_float(llr), 255, eta)
        fixed_bad = ~np.all(fixed.output_tx() == codewords, axis=1)
        float_bad = ~np.all(floating.output_tx() == codewords, axis=1)
        fixed_fail += int(fixed_bad.sum())
        float_fail += int(float_bad.sum())
        fixed_only += int((fixed_bad & ~float_bad).sum())
        float_only += int((float_bad & ~fixed_bad).sum())

    limit = COMPARE_MARGIN * float_fail
    passed = float_fail > 0 and abs(fixed_fail - float_fail) <= limit
    print(f"{build} fixed point: {frames_total} frames at Eb/N0 {snr:.2f} dB, "
          f"floating {float_fail} failures (FER {float_fail / frames_total:.4f}), "
          f"fixed {fixed_fail} failures (FER {fixed_fail / frames_total:.4f}), "
          f"{fixed_only + float_only} frames disagree ({fixed_only} fail fixed only, "
          f"{float_only} floating only), allowed difference {limit:.1f}, "
          f"{time.time() - start:.1f} s: {'pass' if passed else 'FAIL'}")
    return passed


# =============================================================================
# LLR scaling sweep
# =============================================================================
def quantize_at(llr, scale):
    """quantize_llr of words.py with the scale as an argument."""
    return np.clip(np.floor(np.asarray(llr) * scale + 0.5), LLR_MIN, LLR_MAX).astype(np.int64)


def scale_pick(failures):
    """Fewest fixed-point failures, ties to the larger scale."""
    return min(failures, key=lambda scale: (failures[scale], -scale))


def scale_sweep(build, frames_total=SCALE_FRAMES, grid=SCALE_GRID):
    code = Code(build)
    eta = code.eta_max
    rng = np.random.default_rng(SCALE_SEED)
    snr = snr_or_fail(build)
    float_fail = 0
    fixed_fail = dict.fromkeys(grid, 0)
    fixed_only = dict.fromkeys(grid, 0)
    float_only = dict.fromkeys(grid, 0)
    failed = {scale: [] for scale in grid}
    start = time.time()

    # Every candidate decodes the same noise, so the counts compare in pairs.
    for first in range(0, frames_total, BATCH):
        frames = min(BATCH, frames_total - first)
        codewords, llr = draw_frames(code, rng, frames, snr)
        floating = decode(code, *soft_float(llr), 255, eta)
        float_bad = ~np.all(floating.output_tx() == codewords, axis=1)
        float_fail += int(float_bad.sum())
        for scale in grid:
            fixed = decode(code, *soft_fixed(quantize_at(llr, scale)), 255, eta)
            fixed_bad = ~np.all(fixed.output_tx() == codewords, axis=1)
            failed[scale].append(fixed_bad)
            fixed_fail[scale] += int(fixed_bad.sum())
            fixed_only[scale] += int((fixed_bad & ~float_bad).sum())
            float_only[scale] += int((float_bad & ~fixed_bad).sum())

    print(f"{build} scale sweep: {frames_total} frames at Eb/N0 {snr:.2f} dB, seed {SCALE_SEED}, "
          f"floating {float_fail} failures (FER {float_fail / frames_total:.5f}), "
          f"{time.time() - start:.1f} s")
    for scale in grid:
        print(f"{build} scale {scale:<5} fixed {fixed_fail[scale]:5d} failures "
              f"(FER {fixed_fail[scale] / frames_total:.5f}), "
              f"fixed only {fixed_only[scale]}, floating only {float_only[scale]}")
    print(f"{build} fewest failures at scale {scale_pick(fixed_fail)}")
    return {scale: np.concatenate(frames) for scale, frames in failed.items()}


# =============================================================================
# SNR sweep
# =============================================================================
def sweep(build, frames_per_point=SWEEP_FRAMES, low=4.0, high=8.0, step=0.25):
    code = Code(build)
    eta = code.eta_max
    rng = np.random.default_rng(SWEEP_SEED)
    points = []
    for snr in np.arange(low, high + step / 2, step):
        failures = 0
        for first in range(0, frames_per_point, BATCH):
            frames = min(BATCH, frames_per_point - first)
            codewords, llr = draw_frames(code, rng, frames, snr)
            floating = decode(code, *soft_float(llr), 255, eta)
            failures += int((~np.all(floating.output_tx() == codewords, axis=1)).sum())
        fer = failures / frames_per_point
        points.append((snr, fer))
        print(f"{build} Eb/N0 {snr:.2f} dB floating FER {fer:.4f} ({failures}/{frames_per_point})")
        if fer < SWEEP_TARGET_FER / 4:
            break

    return crossing(points)


def crossing(points, target=SWEEP_TARGET_FER):
    """SNR where the rate falls through target, log-linear between points,
    rounded to 0.05 dB."""
    for (snr_a, fer_a), (snr_b, fer_b) in zip(points, points[1:]):
        if fer_a >= target > fer_b:
            if fer_b == 0:
                return snr_b
            fraction = (np.log(fer_a) - np.log(target)) / (np.log(fer_a) - np.log(fer_b))
            return round(float(snr_a + fraction * (snr_b - snr_a)) * 20) / 20
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description="Coding-gain checks of the model.")
    parser.add_argument("mode", choices=["check", "correction", "compare", "sweep", "scale"])
    parser.add_argument("--build", choices=sorted(BUILDS), action="append")
    parser.add_argument("--seed", type=int, default=COMPARE_SEED, help="seed of a compare run")
    parser.add_argument("--frames", type=int, default=COMPARE_FRAMES, help="frames of a compare run")
    args = parser.parse_args(argv)
    builds = args.build or sorted(BUILDS, reverse=True)

    if args.mode == "sweep":
        found = {build: sweep(build) for build in builds}
        for build, snr in found.items():
            print(f'SNR_1PCT_DB["{build}"] = {snr}')
        return 0 if all(snr is not None for snr in found.values()) else 1

    if args.mode == "scale":
        swept = {build: scale_sweep(build) for build in builds}
        total = {scale: sum(int(failed[scale].sum()) for failed in swept.values())
                 for scale in SCALE_GRID}
        pick = scale_pick(total)
        print("failures over the builds swept: "
              + ", ".join(f"{scale} {count}" for scale, count in total.items()))
        for build, failed in swept.items():
            for scale in SCALE_GRID:
                here = int((failed[scale] & ~failed[pick]).sum())
                there = int((failed[pick] & ~failed[scale]).sum())
                print(f"{build} scale {scale:<5} against {pick}: {here} fail at {scale} only, "
                      f"{there} at {pick} only")
        print(f"scale pick {pick}, committed LLR_SCALE {LLR_SCALE}: "
              f"{'follows the sweep' if pick == LLR_SCALE else 'DIFFERS from the sweep'}")
        return 0 if pick == LLR_SCALE else 1

    passed = True
    for build in builds:
        if args.mode in ("check", "correction"):
            passed &= check_correction(build)
        if args.mode == "check":
            passed &= check_compare(build)
        if args.mode == "compare":
            passed &= check_compare(build, args.frames, args.seed)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
