#!/usr/bin/env python3
# =============================================================================
# gen_recover_vectors.py : recovery, selection and inverter vectors
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from decoder import BUILDS, CASE_A, CASE_B, CASE_C, CASE_D, ORDER, Code, decode_llr  # noqa: E402
from field import get_field  # noqa: E402
from words import KINDS, WordMaker  # noqa: E402

# -----------------------------------------------------------------------------
# Word plan
# -----------------------------------------------------------------------------
# Each entry is a word kind of the model and its options. Errors with random
# LLR magnitudes land in R as often as in R-bar, which gives case A, and
# root_alpha0 puts a case-A root at the first Chien step.
GROUP_FRAMES = 4
KIND_PLAN = [
    ("clean", {}),
    ("errors", {}),
    ("errors", {"weak_max": 15}),
    ("errors", {"weak_max": 15}),
    ("exact_t", {}),
    ("root_alpha0", {}),
    ("root_last", {}),
    ("undecodable", {}),
    ("flip_only", {}),
    ("ties", {}),
]


def draw_length(code, rng):
    if rng.random() < 0.5:
        return ORDER
    return int(rng.integers(code.nsym + 1 + code.t + 3, ORDER))


def decoded_groups(code, rng, words):
    maker = WordMaker(code, rng)
    produced = 0
    while produced < words:
        kind, options = KIND_PLAN[int(rng.integers(0, len(KIND_PLAN)))]
        low_eta = 1 if kind == "flip_only" else 0
        eta = int(rng.integers(low_eta, code.eta_max + 1))
        n_s = draw_length(code, rng)
        drafts = [KINDS[kind](maker, n_s, eta, options) for _ in range(GROUP_FRAMES)]
        llr = np.array([draft.llr for draft in drafts])
        yield decode_llr(code, llr, n_s, eta)
        produced += GROUP_FRAMES


def listed(values):
    return [int(value) for value in np.asarray(values).ravel()]


# -----------------------------------------------------------------------------
# Recovery
# -----------------------------------------------------------------------------
# A common factor (x + alpha^e) with e in R-bar and q1(alpha^e) nonzero turns
# that position into case D and leaves every c_e unchanged.
def common_factor(code, result, index, rng):
    gf = code.field
    t = code.t
    q0 = result.q0[index]
    q1 = result.q1[index]
    if not result.selected[index]:
        return None
    if gf.poly_degree(q0) > t - 1 or gf.poly_degree(q1) > t - 1:
        return None
    rbar = result.rbar_e[index]
    usable = [int(e) for e in rbar if gf.poly_eval(q1, gf.alpha_pow(int(e))) != 0]
    if not usable:
        return None
    e = usable[int(rng.integers(0, len(usable)))]
    root = gf.alpha_pow(e)
    cases = result.cases[index, :result.n_s].copy()
    cases[e] = CASE_D
    return gf.poly_mul_linear(q0, root), gf.poly_mul_linear(q1, root), cases


def recovery_line(code, result, index, rng, q0, q1, cases):
    n_s = result.n_s
    selected = int(result.selected[index])
    r_by_e = result.hard[index, ::-1]
    ehat_by_e = rng.integers(0, 256, n_s)
    ehat_by_e[result.rbar_e[index]] = result.ehat[index]
    ram = (ehat_by_e << 8) | r_by_e
    values = [n_s, selected] + listed(q0) + listed(q1) + listed(result.w[index])
    values += listed(ram) + listed(result.c[index, :n_s]) + listed(cases)
    return " ".join(f"{value:x}" for value in values)


# Cases are counted on selected words only, because a word with no selected
# vector has zero polynomials and sees only cases A and D with a zero numerator.
def write_recovery(code, rng, words, path):
    counts = np.zeros(4, dtype=np.int64)
    lines = []
    unselected = 0
    for result in decoded_groups(code, rng, words):
        for index in range(result.frames):
            cases = result.cases[index, :result.n_s]
            lines.append(recovery_line(code, result, index, rng, result.q0[index], result.q1[index], cases))
            if result.selected[index]:
                counts += np.bincount(cases, minlength=4)
            else:
                unselected += 1
            factored = common_factor(code, result, index, rng)
            if factored is not None:
                q0, q1, cases = factored
                lines.append(recovery_line(code, result, index, rng, q0, q1, cases))
                counts += np.bincount(cases, minlength=4)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines), unselected, counts


# -----------------------------------------------------------------------------
# Selection
# -----------------------------------------------------------------------------
def real_roots(gf, q1, n_s):
    values = gf.poly_eval(np.asarray(q1)[None, :], gf.alpha_pow(np.arange(n_s)))
    return int(np.count_nonzero(values == 0))


def qualifies(gf, q1, n_s):
    degree = int(gf.poly_degree(np.asarray(q1)))
    return degree >= 0 and real_roots(gf, q1, n_s) == degree


# Corner q1 polynomials: a root at a pad (often the first one), a double root,
# zero, a nonzero constant, and roots at the first and last real positions and
# at lane edges. Low exponents matter at N_s = 255 because the last step of a
# 12-lane search runs past e = 254 and wraps onto alpha^0 .. alpha^8.
EDGES = [0, 1, 2, 3, 4, 5, 6, 7, 8, 11, 12, 16, 17, 23, 24, 33, 34]
def corner_q1(code, rng, n_s):
    gf = code.field
    t = code.t
    kind = ["pad", "double", "zero", "constant", "edges", "full", "random"][int(rng.integers(0, 7))]
    degree = int(rng.integers(1, t + 1))
    if kind == "zero":
        return np.zeros(t + 1, dtype=np.int64)
    if kind == "constant":
        return np.array([int(rng.integers(1, 256))] + [0] * t, dtype=np.int64)
    if kind == "random":
        q1 = rng.integers(0, 256, t + 1)
        q1[int(rng.integers(1, t + 1)):] = 0
        return q1
    roots = [int(e) for e in rng.choice(n_s, degree, replace=False)]
    if kind == "pad" and n_s < ORDER:
        roots[-1] = n_s if rng.random() < 0.5 else int(rng.integers(n_s, ORDER))
    elif kind == "double" and degree > 1:
        roots[-1] = roots[0]
    elif kind == "edges":
        edges = EDGES + [n_s - 1]
        roots[0] = edges[int(rng.integers(0, len(edges)))]
        if roots[0] in roots[1:]:
            roots = roots[:1] + [e for e in roots[1:] if e != roots[0]]
    q1 = np.array([int(rng.integers(1, 256))] + [0] * t, dtype=np.int64)
    for e in roots:
        q1 = gf.poly_mul_linear(q1, gf.alpha_pow(e))
    return q1


def selection_line(n_s, vectors):
    chosen = next((v for v, item in enumerate(vectors) if item[2]), None)
    values = [n_s, len(vectors), int(chosen is not None), chosen if chosen is not None else 0]
    for q0, q1, _ in vectors:
        values += listed(q0) + listed(q1)
    return " ".join(f"{value:x}" for value in values)


def write_selection(code, rng, words, path):
    gf = code.field
    t = code.t
    lines = []
    selected = 0

    # Interpolator outputs of decoded words, checked against the model
    for result in decoded_groups(code, rng, words // 2):
        for index in range(result.frames):
            vectors = []
            for v in range(1 << result.eta):
                output = result.vector_output[index, v]
                q0 = result.vector_q0[index, v, output, :t + 1]
                q1 = result.vector_q1[index, v, output, :t + 1]
                vectors.append((q0, q1, bool(result.qualified[index, v])))
            lines.append(selection_line(result.n_s, vectors))
            selected += int(result.selected[index])

    # Corner polynomials, judged by the model field
    while len(lines) < words:
        n_s = draw_length(code, rng) if rng.random() < 0.7 else code.nsym + 1
        count = 1 << int(rng.integers(0, code.eta_max + 1))
        vectors = []
        for _ in range(count):
            q1 = corner_q1(code, rng, n_s)
            vectors.append((rng.integers(0, 256, t + 1), q1, qualifies(gf, q1, n_s)))
        lines.append(selection_line(n_s, vectors))
        selected += int(any(item[2] for item in vectors))

    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines), selected


# -----------------------------------------------------------------------------
# Inverter
# -----------------------------------------------------------------------------
def write_inverse(field_poly, path):
    gf = get_field(field_poly)
    table = [0] + listed(gf.inv(np.arange(1, 256)))
    with open(path, "w") as handle:
        handle.write(" ".join(f"{value:x}" for value in table) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), default="255_239")
    parser.add_argument("--fcr", type=int, default=0)
    parser.add_argument("--poly", type=lambda text: int(text, 0), default=0x11D)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=200)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    code = Code(args.build, args.fcr, args.poly)
    rng = np.random.default_rng(args.seed)
    lines, unselected, counts = write_recovery(code, rng, args.words, args.out + ".recover")
    print(f"gen_recover_vectors: {lines} recovery words ({unselected} not selected), cases of selected "
          f"words A {counts[CASE_A]} B {counts[CASE_B]} C {counts[CASE_C]} D {counts[CASE_D]}")
    lines, selected = write_selection(code, rng, args.words, args.out + ".select")
    print(f"gen_recover_vectors: {lines} selection words, {selected} with a qualifying vector")
    write_inverse(args.poly, args.out + ".inverse")


if __name__ == "__main__":
    main()
