#!/usr/bin/env python3
# =============================================================================
# search_selected_fallback.py : search for selected words that fall back
# =============================================================================

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from decoder import BUILDS, REL_MAX, Code, decode, decode_llr  # noqa: E402
from words import KINDS, WordMaker  # noqa: E402

BATCH        = 64
SHORT_N_S    = 64
SNR_RANGE_DB = (1.0, 5.0)
FAMILIES     = ("short", "errors", "awgn", "low_degree")


# =============================================================================
# Draws through the generator's own kinds
# =============================================================================
# A group of one kind, N_s and ETA drawn from one seed, so a hit is word
# <index> of the case {"seed": seed, "words": [group with count index+1]}.
def kind_group(code, family, seed):
    rng = np.random.default_rng(seed)
    t = code.t
    if family == "short":
        n_s = int(rng.integers(code.nsym + 1, SHORT_N_S + 1))
        group = {"kind": "errors", "errors": int(rng.integers(t + 1, min(code.nsym + t, n_s) + 1))}
    elif family == "errors":
        n_s = 255
        group = {"kind": "errors", "errors": int(rng.integers(t + 1, code.nsym + t + 1))}
    else:
        n_s = 255
        group = {"kind": "awgn", "snr_db": round(float(rng.uniform(*SNR_RANGE_DB)), 2)}
    group.update(n_s=n_s, eta=code.eta_max)

    options = {key: value for key, value in group.items() if key not in ("kind", "n_s", "eta")}
    maker = WordMaker(code, np.random.default_rng(seed))
    make = KINDS[group["kind"]]
    llr = np.array([make(maker, n_s, code.eta_max, options).llr for _ in range(BATCH)])
    return group, decode_llr(code, llr, n_s, code.eta_max)


# =============================================================================
# Constructed words with a low-degree q1
# =============================================================================
# A word of the code with only the roots alpha^(FCR) .. alpha^(FCR+t+d-1)
# (x^k times their generator, t+d+1 symbols) leaves the first t+d syndromes
# to d plain errors beside it. The output q1 of vector 0 is then expected to
# have degree d and its roots at those errors, while the word stays more than
# t errors from any codeword. With a flip error on the LRB of a candidate,
# vector 0 carries one error more and a flipped vector meets the same form.
def subcode_generator(code, roots):
    gf = code.field
    generator = np.array([1], dtype=np.int64)
    for m in range(roots):
        generator = gf.poly_mul(generator, np.array([gf.alpha_pow(code.fcr + m), 1]))
    return generator


def low_degree_group(code, seed):
    rng = np.random.default_rng(seed)
    gf = code.field
    t = code.t
    eta = code.eta_max
    degree = int(rng.integers(0, 3))
    flip = bool(rng.integers(0, 2))
    generator = subcode_generator(code, t + degree)
    span = generator.size
    n_s = int(rng.integers(code.nsym + 1, 256))

    messages = rng.integers(0, 256, (BATCH, n_s - code.nsym))
    hard = code.encode(messages)
    reliability = rng.integers(4, REL_MAX + 1, (BATCH, n_s))
    lrb = rng.integers(0, 8, (BATCH, n_s))
    for word in range(BATCH):
        # subcode word at x^k, index n_s-1-j holding the coefficient of x^j
        scale = int(rng.integers(1, 256))
        shift = int(rng.integers(0, n_s - span + 1))
        hard[word, n_s - 1 - shift - np.arange(span)] ^= gf.mul(generator, scale)

        used = set((n_s - 1 - shift - np.arange(span)).tolist())
        free = np.array(sorted(set(range(n_s)) - used))
        plain = rng.choice(free, degree, replace=False)
        hard[word, plain] ^= rng.integers(1, 256, degree)

        # candidates at reliability 1 .. 3, one of them carrying a flip error
        free = np.array(sorted(set(free.tolist()) - set(plain.tolist())))
        candidates = rng.choice(free, eta, replace=False)
        reliability[word, candidates] = rng.integers(1, 4, eta)
        if flip:
            target = int(rng.choice(candidates))
            hard[word, target] ^= 1 << int(lrb[word, target])

    group = {"construction": "subcode", "degree": degree, "flip": flip, "n_s": n_s, "eta": eta}
    return group, decode(code, hard, reliability, lrb, n_s, eta)


# =============================================================================
# Search
# =============================================================================
def search(build, seconds, first_seed, log):
    code = Code(build)
    tally = {family: {"words": 0, "low_q1": 0, "selected": 0, "hits": 0, "hits_vec": 0}
             for family in FAMILIES}
    hits = []
    seed = first_seed
    stop = time.monotonic() + seconds
    while time.monotonic() < stop:
        for family in FAMILIES:
            if family == "low_degree":
                group, result = low_degree_group(code, seed)
            else:
                group, result = kind_group(code, family, seed)
            fallback = result.selected & ~result.check_zero
            counts = tally[family]
            counts["words"] += result.frames
            low = (result.q1_degree == 1) | (result.q1_degree == 2)
            counts["low_q1"] += int(np.count_nonzero(low))
            counts["selected"] += int(np.count_nonzero(result.selected))
            counts["hits"] += int(np.count_nonzero(fallback))
            counts["hits_vec"] += int(np.count_nonzero(fallback & (result.vector != 0)))
            for index in np.flatnonzero(fallback):
                vector = int(result.vector[index])
                hits.append({"build": build, "family": family, "seed": seed, "index": int(index),
                             "vector": vector, "q1_degree": int(result.q1_degree[index, vector]),
                             "group": group})
        seed += 1

    log(f"build {build}: seeds {first_seed} .. {seed - 1}, {BATCH} words per family and seed")
    for family, counts in tally.items():
        log(f"  {family:<11} {counts['words']:>8} words, {counts['low_q1']:>7} vectors with q1 of "
            f"degree 1 or 2, {counts['selected']:>8} selected, {counts['hits']:>6} selected and "
            f"failing the check ({counts['hits_vec']} on a vector other than 0)")
    return hits


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Search model words for a selected vector whose word fails the output check.")
    parser.add_argument("--build", choices=sorted(BUILDS), action="append",
                        help="build to search, both by default")
    parser.add_argument("--seconds", type=float, default=300.0, help="search time per build")
    parser.add_argument("--seed", type=int, default=1, help="first seed")
    parser.add_argument("--show", type=int, default=5, help="hits printed per build and family")
    args = parser.parse_args(argv)

    found = 0
    for build in args.build or sorted(BUILDS):
        hits = search(build, args.seconds, args.seed, lambda text: print(text, flush=True))
        found += len(hits)
        for family in FAMILIES:
            for hit in [hit for hit in hits if hit["family"] == family][:args.show]:
                print("  hit " + json.dumps(hit))
    print(f"{found} selected words fail the output check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
