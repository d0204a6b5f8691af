#!/usr/bin/env python3
# =============================================================================
# gen_interp_vectors.py : interpolator stimulus and expected vectors
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from decoder import BUILDS, LLR_LANES, Code, decode_llr  # noqa: E402

# -----------------------------------------------------------------------------
# Word classes
# -----------------------------------------------------------------------------
# An error symbol gets low LLR magnitudes on its wrong bits, so most errors land
# in the unreliable set and the flip candidates see real flips.
CLEAN_MAGNITUDE = (6, 16)
ERROR_MAGNITUDE = (0, 5)


def make_llr(code, rng, n_s, errors):
    message = rng.integers(0, 256, size=(1, n_s - code.nsym))
    word = code.encode(message)[0]
    received = word.copy()
    positions = rng.choice(n_s, size=errors, replace=False)
    received[positions] ^= rng.integers(1, 256, size=errors)

    bits = (word[:, None] >> np.arange(LLR_LANES)) & 1
    wrong = ((received ^ word)[:, None] >> np.arange(LLR_LANES)) & 1
    magnitude = rng.integers(*CLEAN_MAGNITUDE, size=(n_s, LLR_LANES))
    weak = rng.integers(*ERROR_MAGNITUDE, size=(n_s, LLR_LANES))
    magnitude = np.where(wrong == 1, weak, magnitude)
    magnitude = np.minimum(magnitude, 15)
    sign_bits = bits ^ wrong
    return np.where(sign_bits == 1, -magnitude, magnitude)


def write_word(out, code, decoded, eta, check_cycles):
    t = code.t
    x_points = code.field.alpha_pow(decoded.rbar_e[0])
    values = [eta, int(check_cycles)]
    values += [int(v) for v in x_points]
    values += [int(v) for v in decoded.beta[0]]
    flips = decoded.beta_flip[0]
    if flips.size == 0:
        flips = np.zeros(1, dtype=np.int64)
    values += [int(v) for v in flips]
    values += [int(v) for v in decoded.w[0]]
    for v in range(1 << eta):
        output = decoded.vector_output[0, v]
        values += [int(c) for c in decoded.vector_q0[0, v, output, :t + 1]]
        values += [int(c) for c in decoded.vector_q1[0, v, output, :t + 1]]
        values += [int(weight) + 1 for weight in decoded.vector_weights[0, v]]
    out.write(" ".join(f"{value:x}" for value in values) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), default="255_239")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=200)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    code = Code(args.build)
    rng = np.random.default_rng(args.seed)
    t = code.t

    # Directed words first: error-free at ETA_MAX (cycle budget), then every
    # ETA with exactly t errors, then random error counts up to t + 3.
    plan = [(0, code.eta_max, True, 255), (0, 0, False, 255)]
    plan += [(t, eta, False, 255) for eta in range(code.eta_max + 1)]
    while len(plan) < args.words:
        errors = int(rng.integers(0, t + 4))
        eta = int(rng.integers(0, code.eta_max + 1))
        n_s = int(rng.choice([255, int(rng.integers(code.nsym + 1 + t + 3, 255))]))
        plan.append((errors, eta, False, n_s))

    with open(args.out, "w") as out:
        out.write(f"{len(plan):x}\n")
        for errors, eta, check_cycles, n_s in plan:
            llr = make_llr(code, rng, n_s, errors)
            decoded = decode_llr(code, llr[None, :, :], n_s, eta)
            write_word(out, code, decoded, eta, check_cycles)


if __name__ == "__main__":
    main()
