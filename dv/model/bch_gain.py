#!/usr/bin/env python3
# =============================================================================
# bch_gain.py : BCH correction, fixed-point loss and sweeps
# =============================================================================

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bch_brute import chase_llr  # noqa: E402
from bch_code import CODE_K, ETA_MAX, encode  # noqa: E402
from bch_decoder import (CHANGE_LIMIT_MAX, SOFT_LIMIT_MAX, SOFT_LIMIT_RESET, decode,  # noqa: E402
                         decode_llr, front_end)
from bch_words import BCH_LLR_SCALE, BCH_SCALE_GRID, BchMaker, channel_llr, tail_draft  # noqa: E402
from coding_gain import BATCH, crossing, quantize_at, scale_pick  # noqa: E402

# -----------------------------------------------------------------------------
# Fixed settings
# -----------------------------------------------------------------------------
CORRECTION_SEED   = 6311
COMPARE_SEED      = 4547
SWEEP_SEED        = 2281
SCALE_SEED        = 5407
SOFT_SEED         = 3313
CORRECTION_BLOCKS = 10000
CORRECTION_TARGET = 0.99
COMPARE_BLOCKS    = 5000
COMPARE_MARGIN    = 0.10
SWEEP_BLOCKS      = 20000
SWEEP_TARGET      = 0.01
SCALE_BLOCKS      = 200000
SOFT_BLOCKS       = 100000
SOFT_GRID         = (15, 30, 44, 45, 60, SOFT_LIMIT_MAX)

# Eb/N0 in dB (information bits, filler counted as sent) at which the
# floating-point model fails one codeblock in a hundred at ETA 4 with open
# limits, found by `make bch-sweep`
EBN0_1PCT_DB = 5.8

# The correction check spreads its codeblocks over these offsets from
# EBN0_1PCT_DB, so that many need a flipped vector.
CORRECTION_OFFSETS_DB = (-1.0, -0.5, 0.0)

OPEN = {"change_limit": CHANGE_LIMIT_MAX, "soft_limit": SOFT_LIMIT_MAX}


# =============================================================================
# Codeblocks
# =============================================================================
def draw_blocks(rng, count, ebn0_db):
    blocks = encode(rng.integers(0, 2, (count, CODE_K)))
    real, _ = channel_llr(rng, blocks, ebn0_db, BCH_LLR_SCALE)
    return blocks, real


def failures(result, blocks):
    """Output differs from the sent information bits, or the status is a fallback."""
    return ~result.success | np.any(result.output != blocks[:, :CODE_K], axis=1)


def decode_fixed(real, eta=ETA_MAX, change_limit=CHANGE_LIMIT_MAX, soft_limit=SOFT_LIMIT_MAX,
                 scale=BCH_LLR_SCALE):
    return decode_llr(quantize_at(real, scale), eta, change_limit, soft_limit)


def decode_float(real, eta=ETA_MAX):
    hard, reliability = front_end(real, floating=True)
    return decode(hard, reliability, eta, CHANGE_LIMIT_MAX, np.inf)


def ebn0_or_fail():
    if EBN0_1PCT_DB is None:
        print("no Eb/N0 constant committed, run the sweep first")
        sys.exit(1)
    return EBN0_1PCT_DB


# =============================================================================
# Correction of codeblocks with a vector within one bit of a codeword
# =============================================================================
def check_correction(blocks_total=CORRECTION_BLOCKS):
    rng = np.random.default_rng(CORRECTION_SEED)
    base = ebn0_or_fail()
    eligible = corrected = flipped = 0
    index = 0
    start = time.time()
    per_offset = -(-blocks_total // len(CORRECTION_OFFSETS_DB))

    for offset in CORRECTION_OFFSETS_DB:
        remaining = per_offset
        while remaining:
            count = min(BATCH, remaining)
            _, real = draw_blocks(rng, count, base + offset)
            llr = quantize_at(real, BCH_LLR_SCALE)
            result = decode_llr(llr, ETA_MAX, **OPEN)
            vectors, words = chase_llr(llr, ETA_MAX)
            found = vectors >= 0
            good = (result.success & (result.vector == vectors)
                    & np.all(result.c_tx() == words, axis=1))
            eligible += int(found.sum())
            corrected += int((found & good).sum())
            flipped += int((vectors > 0).sum())
            for block in np.flatnonzero(found & ~good):
                print(f"bch miss: seed {CORRECTION_SEED} codeblock {index + block} "
                      f"Eb/N0 {base + offset:.2f} dB brute-force vector {vectors[block]}, model "
                      f"selected {bool(result.selected[block])} vector {int(result.vector[block])} "
                      f"success {bool(result.success[block])}")
            index += count
            remaining -= count

    rate = corrected / eligible if eligible else 0.0
    passed = eligible > 0 and rate >= CORRECTION_TARGET
    print(f"bch correction: {index} codeblocks, {eligible} with a vector within one bit of a codeword "
          f"({flipped} of them only after flipping), {corrected} decoded to it, rate {100 * rate:.3f}%, "
          f"target {100 * CORRECTION_TARGET:.0f}%, {time.time() - start:.1f} s: "
          f"{'pass' if passed else 'FAIL'}")
    return passed


# =============================================================================
# Fixed-point against floating-point failure rate
# =============================================================================
def check_compare(blocks_total=COMPARE_BLOCKS, seed=COMPARE_SEED):
    rng = np.random.default_rng(seed)
    ebn0 = ebn0_or_fail()
    fixed_fail = float_fail = 0
    fixed_only = []
    float_only = []
    start = time.time()

    for first in range(0, blocks_total, BATCH):
        count = min(BATCH, blocks_total - first)
        blocks, real = draw_blocks(rng, count, ebn0)
        fixed_bad = failures(decode_fixed(real), blocks)
        float_bad = failures(decode_float(real), blocks)
        fixed_fail += int(fixed_bad.sum())
        float_fail += int(float_bad.sum())
        fixed_only += (first + np.flatnonzero(fixed_bad & ~float_bad)).tolist()
        float_only += (first + np.flatnonzero(float_bad & ~fixed_bad)).tolist()

    for block in fixed_only:
        print(f"bch disagree: seed {seed} codeblock {block} fails in fixed point only")
    for block in float_only:
        print(f"bch disagree: seed {seed} codeblock {block} fails in floating point only")
    limit = COMPARE_MARGIN * float_fail
    passed = float_fail > 0 and abs(fixed_fail - float_fail) <= limit
    print(f"bch fixed point: {blocks_total} codeblocks at Eb/N0 {ebn0:.2f} dB, seed {seed}, "
          f"floating {float_fail} failures, fixed {fixed_fail} failures, "
          f"{len(fixed_only) + len(float_only)} disagree ({len(fixed_only)} fail fixed only, "
          f"{len(float_only)} floating only), allowed difference {limit:.1f}, "
          f"{time.time() - start:.1f} s: {'pass' if passed else 'FAIL'}")
    return passed


# =============================================================================
# Eb/N0 sweep
# =============================================================================
SWEEP_CURVES = {
    "floating ETA 4, open limits":        lambda real: decode_float(real),
    "fixed ETA 4, open limits":           lambda real: decode_fixed(real),
    "fixed ETA 4, reset limits":          lambda real: decode_fixed(real, soft_limit=SOFT_LIMIT_RESET),
    "fixed ETA 0, CHANGE_LIMIT 1 (CCSDS)": lambda real: decode_fixed(real, 0, 1),
}


def sweep(blocks_per_point=SWEEP_BLOCKS, low=3.0, high=9.0, step=0.25):
    rng = np.random.default_rng(SWEEP_SEED)
    points = {name: [] for name in SWEEP_CURVES}
    for ebn0 in np.arange(low, high + step / 2, step):
        counts = dict.fromkeys(SWEEP_CURVES, 0)
        for first in range(0, blocks_per_point, BATCH):
            count = min(BATCH, blocks_per_point - first)
            blocks, real = draw_blocks(rng, count, ebn0)
            for name, run in SWEEP_CURVES.items():
                counts[name] += int(failures(run(real), blocks).sum())
        for name, failed in counts.items():
            points[name].append((ebn0, failed / blocks_per_point))
        print(f"Eb/N0 {ebn0:.2f} dB: " + ", ".join(
            f"{name} {failed}/{blocks_per_point}" for name, failed in counts.items()))
        if max(counts.values()) < SWEEP_TARGET * blocks_per_point / 4:
            break
    found = {name: crossing(curve, SWEEP_TARGET) for name, curve in points.items()}
    for name, ebn0 in found.items():
        print(f"1% codeblock failure rate, {name}: Eb/N0 {ebn0} dB")
    return found[next(iter(SWEEP_CURVES))]


# =============================================================================
# LLR scaling sweep
# =============================================================================
def scale_sweep(blocks_total=SCALE_BLOCKS, grid=BCH_SCALE_GRID):
    rng = np.random.default_rng(SCALE_SEED)
    ebn0 = ebn0_or_fail()
    float_fail = 0
    fixed_fail = dict.fromkeys(grid, 0)
    fixed_only = dict.fromkeys(grid, 0)
    float_only = dict.fromkeys(grid, 0)
    start = time.time()

    # Every scaling decodes the same noise, so the counts compare in pairs.
    for first in range(0, blocks_total, BATCH):
        count = min(BATCH, blocks_total - first)
        blocks, real = draw_blocks(rng, count, ebn0)
        float_bad = failures(decode_float(real), blocks)
        float_fail += int(float_bad.sum())
        for scale in grid:
            fixed_bad = failures(decode_fixed(real, scale=scale), blocks)
            fixed_fail[scale] += int(fixed_bad.sum())
            fixed_only[scale] += int((fixed_bad & ~float_bad).sum())
            float_only[scale] += int((float_bad & ~fixed_bad).sum())

    print(f"bch scale sweep: {blocks_total} codeblocks at Eb/N0 {ebn0:.2f} dB, seed {SCALE_SEED}, "
          f"floating {float_fail} failures, {time.time() - start:.1f} s")
    for scale in grid:
        print(f"bch scale {scale:<5} fixed {fixed_fail[scale]:6d} failures, fixed only {fixed_only[scale]}, "
              f"floating only {float_only[scale]}")
    pick = scale_pick(fixed_fail)
    print(f"scale pick {pick}, committed BCH_LLR_SCALE {BCH_LLR_SCALE}: "
          f"{'follows the sweep' if pick == BCH_LLR_SCALE else 'DIFFERS from the sweep'}")
    return pick == BCH_LLR_SCALE


# =============================================================================
# SOFT_LIMIT sweep
# =============================================================================
def tail_limit():
    """Largest SOFT_LIMIT at which the noise-free tail falls back at every ETA."""
    draft = tail_draft(BchMaker(np.random.default_rng(SOFT_SEED)))
    limit = SOFT_LIMIT_MAX
    for eta in range(ETA_MAX + 1):
        result = decode_llr(draft.llr[None], eta, **OPEN)
        accepted = bool(result.success[0])
        soft = int(result.soft[0])
        print(f"noise-free tail, ETA {eta}: {'accepted' if accepted else 'rejected'} with open limits"
              + (f", {int(result.count[0])} changes, soft distance {soft}" if accepted else ""))
        if accepted:
            limit = min(limit, soft - 1)
    return limit


def soft_limit_sweep(blocks_total=SOFT_BLOCKS):
    limit = tail_limit()
    print(f"largest SOFT_LIMIT that rejects the noise-free tail at every ETA: {limit}, "
          f"reset value {SOFT_LIMIT_RESET}")
    ebn0 = ebn0_or_fail()
    rng = np.random.default_rng(SOFT_SEED)
    maker = BchMaker(rng)
    valid = dict.fromkeys(SOFT_GRID, 0)
    random_llr = dict.fromkeys(SOFT_GRID, 0)
    tail = dict.fromkeys(SOFT_GRID, 0)
    tail_block = tail_draft(maker).codeword

    for first in range(0, blocks_total, BATCH):
        count = min(BATCH, blocks_total - first)
        blocks, real = draw_blocks(rng, count, ebn0)
        noise = rng.integers(-16, 16, (count, 8, 8))
        _, tail_real = channel_llr(rng, np.tile(tail_block, (count, 1)), ebn0)
        for soft_limit in SOFT_GRID:
            valid[soft_limit] += int(failures(decode_fixed(real, soft_limit=soft_limit), blocks).sum())
            random_llr[soft_limit] += int(decode_llr(noise, ETA_MAX, CHANGE_LIMIT_MAX, soft_limit).success.sum())
            tail[soft_limit] += int(decode_llr(tail_real, ETA_MAX, CHANGE_LIMIT_MAX, soft_limit).success.sum())

    print(f"bch SOFT_LIMIT sweep: {blocks_total} codeblocks each, ETA 4, CHANGE_LIMIT 5, "
          f"Eb/N0 {ebn0:.2f} dB, seed {SOFT_SEED}")
    for soft_limit in SOFT_GRID:
        print(f"SOFT_LIMIT {soft_limit:4d}: valid codeblocks failed {valid[soft_limit]} "
              f"({valid[soft_limit] / blocks_total:.5f}), random LLRs accepted {random_llr[soft_limit]} "
              f"({random_llr[soft_limit] / blocks_total:.5f}), noisy tails accepted {tail[soft_limit]} "
              f"({tail[soft_limit] / blocks_total:.5f})")
    cost = (valid[SOFT_LIMIT_RESET] - valid[SOFT_LIMIT_MAX]) / blocks_total
    print(f"SOFT_LIMIT {SOFT_LIMIT_RESET} against {SOFT_LIMIT_MAX}: failure rate of valid codeblocks "
          f"{valid[SOFT_LIMIT_RESET] / blocks_total:.5f} against {valid[SOFT_LIMIT_MAX] / blocks_total:.5f} "
          f"(+{cost:.5f})")
    return limit == SOFT_LIMIT_RESET


def main(argv=None):
    parser = argparse.ArgumentParser(description="Coding-gain checks of the BCH model.")
    parser.add_argument("mode", choices=["check", "correction", "compare", "sweep", "scale", "soft-limit"])
    parser.add_argument("--seed", type=int, default=COMPARE_SEED, help="seed of a compare run")
    parser.add_argument("--blocks", type=int, default=COMPARE_BLOCKS, help="codeblocks of a compare run")
    args = parser.parse_args(argv)

    if args.mode == "sweep":
        found = sweep()
        print(f"EBN0_1PCT_DB = {found}")
        return 0 if found is not None else 1
    if args.mode == "scale":
        return 0 if scale_sweep() else 1
    if args.mode == "soft-limit":
        return 0 if soft_limit_sweep() else 1

    passed = True
    if args.mode in ("check", "correction"):
        passed &= check_correction()
    if args.mode == "check":
        passed &= check_compare()
    if args.mode == "compare":
        passed &= check_compare(args.blocks, args.seed)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
