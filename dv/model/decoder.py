# =============================================================================
# decoder.py : transaction-level LCC decoder model
# =============================================================================

from dataclasses import dataclass

import numpy as np

from field import ORDER, get_field

BUILDS = {
    "255_239": {"nsym": 16, "eta_max": 3},
    "255_223": {"nsym": 32, "eta_max": 4},
}

LLR_LANES = 8
LLR_MIN   = -16
LLR_MAX   = 15
REL_MAX   = 15

CASE_A = 0
CASE_B = 1
CASE_C = 2
CASE_D = 3

STATUS_SUCCESS_BIT  = 0
STATUS_FALLBACK_BIT = 1
STATUS_LEN_ERR_BIT  = 2
STATUS_SELECTED_BIT = 3
STATUS_VEC_LSB      = 4
STATUS_COUNT_LSB    = 8


# =============================================================================
# Code parameters and encoder
# =============================================================================
class Code:
    def __init__(self, build="255_239", fcr=0, field_poly=0x11D):
        if build not in BUILDS:
            raise ValueError(f"unknown build {build}")
        self.build = build
        self.nsym = BUILDS[build]["nsym"]
        self.eta_max = BUILDS[build]["eta_max"]
        self.t = self.nsym // 2
        self.fcr = fcr
        self.field_poly = field_poly
        self.field = get_field(field_poly)

        generator = np.array([1], dtype=np.int64)
        for m in range(self.nsym):
            root = self.field.alpha_pow(fcr + m)
            generator = self.field.poly_mul(generator, np.array([root, 1]))
        self.generator = generator

    def check_length(self, n_s):
        if not self.nsym + 1 <= n_s <= ORDER:
            raise ValueError(f"N_s {n_s} outside {self.nsym + 1} .. {ORDER}")

    def encode(self, messages):
        """Systematic encoding, messages and codewords in transmission order."""
        messages = np.atleast_2d(np.asarray(messages, dtype=np.int64))
        gf = self.field
        taps = self.generator[::-1][1:]
        parity = np.zeros((messages.shape[0], self.nsym), dtype=np.int64)
        for column in range(messages.shape[1]):
            feedback = messages[:, column] ^ parity[:, 0]
            parity[:, :-1] = parity[:, 1:]
            parity[:, -1] = 0
            parity ^= gf.mul(feedback[:, None], taps[None, :])
        return np.concatenate([messages, parity], axis=1)

    def syndromes_tx(self, words):
        """Syndromes of words given in transmission order."""
        words = np.atleast_2d(np.asarray(words, dtype=np.int64))
        n_s = words.shape[1]
        exponents = np.arange(n_s - 1, -1, -1)
        out = np.zeros((words.shape[0], self.nsym), dtype=np.int64)
        for m in range(self.nsym):
            terms = self.field.mul_alpha_pow(words, exponents * (self.fcr + m))
            out[:, m] = np.bitwise_xor.reduce(terms, axis=1)
        return out


# =============================================================================
# Soft front ends
# =============================================================================
def soft_fixed(llr):
    """Hard symbol, reliability and LRB from integer LLRs (..., 8)."""
    llr = np.asarray(llr, dtype=np.int64)
    if llr.min(initial=0) < LLR_MIN or llr.max(initial=0) > LLR_MAX:
        raise ValueError("LLR outside the 5-bit range")
    bits = (llr < 0).astype(np.int64)
    hard = np.sum(bits << np.arange(LLR_LANES), axis=-1)
    magnitude = np.minimum(np.abs(llr), REL_MAX)
    return hard, magnitude.min(axis=-1), magnitude.argmin(axis=-1)


def soft_float(llr):
    """The same from real-valued LLRs, with no quantization or saturation."""
    llr = np.asarray(llr, dtype=np.float64)
    bits = (llr < 0).astype(np.int64)
    hard = np.sum(bits << np.arange(LLR_LANES), axis=-1)
    magnitude = np.abs(llr)
    return hard, magnitude.min(axis=-1), magnitude.argmin(axis=-1)


# =============================================================================
# Results
# =============================================================================
@dataclass
class Decoded:
    code: Code
    n_s: int
    eta: int
    hard: np.ndarray
    reliability: np.ndarray
    lrb: np.ndarray
    len_err: np.ndarray
    rbar_e: np.ndarray = None
    rbar_lrb: np.ndarray = None
    syndromes: np.ndarray = None
    erasure_locator: np.ndarray = None
    evaluator: np.ndarray = None
    w: np.ndarray = None
    beta: np.ndarray = None
    beta_flip: np.ndarray = None
    w_odd: np.ndarray = None
    ehat: np.ndarray = None
    phi: np.ndarray = None
    vector_q1: np.ndarray = None
    vector_q0: np.ndarray = None
    vector_weights: np.ndarray = None
    vector_output: np.ndarray = None
    root_count: np.ndarray = None
    q1_degree: np.ndarray = None
    qualified: np.ndarray = None
    selected: np.ndarray = None
    vector: np.ndarray = None
    q1: np.ndarray = None
    q0: np.ndarray = None
    cases: np.ndarray = None
    c: np.ndarray = None
    check_zero: np.ndarray = None
    success: np.ndarray = None
    output: np.ndarray = None
    count: np.ndarray = None
    status: np.ndarray = None

    @property
    def frames(self):
        return self.hard.shape[0]

    def output_tx(self):
        return self.output[:, :self.n_s][:, ::-1]

    def c_tx(self):
        return self.c[:, :self.n_s][:, ::-1]

    def word(self, index):
        """Intermediates of one word as plain Python values."""
        vectors = 1 << self.eta
        q1_length = self.code.t + 1

        def listed(array):
            return [int(value) for value in np.asarray(array).ravel()]

        return {
            "n_s": self.n_s,
            "eta": self.eta,
            "hard": listed(self.hard[index]),
            "reliability": [float(value) if isinstance(value, float) else int(value)
                            for value in self.reliability[index]],
            "lrb": listed(self.lrb[index]),
            "len_err": bool(self.len_err[index]),
            "syndromes": listed(self.syndromes[index]),
            "rbar_e": listed(self.rbar_e[index]),
            "rbar_lrb": listed(self.rbar_lrb[index]),
            "erasure_locator": listed(self.erasure_locator[index]),
            "evaluator": listed(self.evaluator[index]),
            "w": listed(self.w[index]),
            "points": [(int(self.code.field.alpha_pow(e)), int(beta))
                       for e, beta in zip(self.rbar_e[index], self.beta[index])],
            "beta": listed(self.beta[index]),
            "beta_flip": listed(self.beta_flip[index]),
            "w_odd": listed(self.w_odd[index]),
            "ehat": listed(self.ehat[index]),
            "phi": listed(self.phi[index, :self.n_s]),
            "vectors": [
                {
                    "mask": v ^ (v >> 1),
                    "q1": [listed(self.vector_q1[index, v, polynomial]) for polynomial in (0, 1)],
                    "q0": [listed(self.vector_q0[index, v, polynomial]) for polynomial in (0, 1)],
                    "weights": listed(self.vector_weights[index, v]),
                    "output": int(self.vector_output[index, v]),
                    "out_q1": listed(self.vector_q1[index, v, self.vector_output[index, v], :q1_length]),
                    "out_q0": listed(self.vector_q0[index, v, self.vector_output[index, v], :q1_length]),
                    "degree": int(self.q1_degree[index, v]),
                    "roots": int(self.root_count[index, v]),
                    "qualified": bool(self.qualified[index, v]),
                }
                for v in range(vectors)
            ],
            "selected": bool(self.selected[index]),
            "vector": int(self.vector[index]),
            "q1": listed(self.q1[index]),
            "q0": listed(self.q0[index]),
            "cases": listed(self.cases[index, :self.n_s]),
            "c": listed(self.c[index, :self.n_s]),
            "check_zero": bool(self.check_zero[index]),
            "success": bool(self.success[index]),
            "output": listed(self.output[index, :self.n_s]),
            "count": int(self.count[index]),
            "status": int(self.status[index]),
        }


# =============================================================================
# Interpolation steps
# =============================================================================
def _lower_weight(nonzero, weights):
    """Index of lower weight among the nonzero ones, a tie going to 0."""
    both = nonzero[:, 0] & nonzero[:, 1]
    prefer_one = weights[:, 1] < weights[:, 0]
    return np.where(both, prefer_one, ~nonzero[:, 0]).astype(np.int64)


def _forward(gf, q1, q0, weights, a, evaluations):
    rows = np.arange(q1.shape[0])
    nonzero = evaluations != 0
    if not np.all(nonzero.any(axis=1)):
        raise AssertionError("forward step with both evaluations zero")
    f = _lower_weight(nonzero, weights)
    g = 1 - f
    e_f = evaluations[rows, f][:, None]
    e_g = evaluations[rows, g][:, None]

    q1_f, q0_f = q1[rows, f], q0[rows, f]
    q1_g, q0_g = q1[rows, g], q0[rows, g]
    q1[rows, g] = gf.mul(e_f, q1_g) ^ gf.mul(e_g, q1_f)
    q0[rows, g] = gf.mul(e_f, q0_g) ^ gf.mul(e_g, q0_f)
    q1[rows, f] = gf.poly_mul_linear(q1_f, a)
    q0[rows, f] = gf.poly_mul_linear(q0_f, a)
    weights[rows, f] += 1


def _evaluate(gf, q1, q0, x, y):
    """Q^(l)(x, y) for both l, with x and y of shape (F,) or (F, P)."""
    x = np.asarray(x)
    y = np.asarray(y)
    if x.ndim == 1:
        return gf.mul(gf.poly_eval(q1, x[:, None]), y[:, None]) ^ gf.poly_eval(q0, x[:, None])
    q1_value = gf.poly_eval(q1[:, :, None, :], x[:, None, :])
    q0_value = gf.poly_eval(q0[:, :, None, :], x[:, None, :])
    return gf.mul(q1_value, y[:, None, :]) ^ q0_value


def _unified(gf, q1, q0, weights, a, beta_new):
    rows = np.arange(q1.shape[0])

    # Backward choice
    b_values = gf.poly_eval(q1, a[:, None])
    nonzero = b_values != 0
    if not np.all(nonzero.any(axis=1)):
        raise AssertionError("backward step with both evaluations zero")
    b = _lower_weight(nonzero, weights)
    o = 1 - b
    b_b = b_values[rows, b]
    b_o = b_values[rows, o]

    # Look-ahead evaluations
    derivative = (gf.mul(gf.poly_derivative_eval(q1, a[:, None]), beta_new[:, None])
                  ^ gf.poly_derivative_eval(q0, a[:, None]))
    e_b = gf.mul(b_b, beta_new) ^ gf.poly_eval(q0[rows, b], a)
    e_o = gf.mul(b_b, derivative[rows, o]) ^ gf.mul(b_o, derivative[rows, b])

    # Backward step
    q1_b, q0_b = q1[rows, b], q0[rows, b]
    q1_o, q0_o = q1[rows, o], q0[rows, o]
    q1[rows, o] = gf.poly_div_linear(gf.mul(b_b[:, None], q1_o) ^ gf.mul(b_o[:, None], q1_b), a)
    q0[rows, o] = gf.poly_div_linear(gf.mul(b_b[:, None], q0_o) ^ gf.mul(b_o[:, None], q0_b), a)
    weights[rows, o] -= 1

    direct = _evaluate(gf, q1, q0, a, beta_new)
    if not (np.array_equal(direct[rows, b], e_b) and np.array_equal(direct[rows, o], e_o)):
        raise AssertionError("look-ahead evaluation differs from the deleted polynomials")

    # Forward step on the new point
    evaluations = np.zeros_like(b_values)
    evaluations[rows, b] = e_b
    evaluations[rows, o] = e_o
    _forward(gf, q1, q0, weights, a, evaluations)
    return b_values, evaluations


def _check_vanish(gf, q1, q0, x, y, what):
    if x.shape[1] == 0:
        return
    if np.any(_evaluate(gf, q1, q0, x, y) != 0):
        raise AssertionError(f"interpolation invariant broken after {what}")


# =============================================================================
# Decoder
# =============================================================================
def decode(code, hard, reliability, lrb, n_s, eta, len_err=None):
    """Decode a batch of words of one length and one ETA.

    hard, reliability and lrb are (F, n_s) arrays in transmission order, after
    ingest fills. Integer reliabilities give the fixed-point model and float
    reliabilities the floating-point one.
    """
    gf = code.field
    nsym = code.nsym
    t = code.t
    code.check_length(n_s)
    if not 0 <= eta <= code.eta_max:
        raise ValueError(f"ETA {eta} outside 0 .. {code.eta_max}")

    hard = np.atleast_2d(np.asarray(hard, dtype=np.int64))
    reliability = np.atleast_2d(np.asarray(reliability))
    lrb = np.atleast_2d(np.asarray(lrb, dtype=np.int64))
    frames = hard.shape[0]
    if hard.shape != (frames, n_s) or reliability.shape != hard.shape or lrb.shape != hard.shape:
        raise ValueError("hard, reliability and lrb must be (F, N_s)")
    if len_err is None:
        len_err = np.zeros(frames, dtype=bool)
    result = Decoded(code, n_s, eta, hard, reliability, lrb, np.asarray(len_err, dtype=bool))
    rows = np.arange(frames)

    # -------------------------------------------------------------------------
    # Word by locator exponent
    # -------------------------------------------------------------------------
    e_axis = np.arange(ORDER)
    real = e_axis < n_s
    r = np.zeros((frames, ORDER), dtype=np.int64)
    r[:, :n_s] = hard[:, ::-1]

    # -------------------------------------------------------------------------
    # Sorter
    # -------------------------------------------------------------------------
    order = np.argsort(reliability, axis=1, kind="stable")[:, :nsym]
    rbar_e = n_s - 1 - order
    rbar_lrb = np.take_along_axis(lrb, order, axis=1)
    result.rbar_e = rbar_e
    result.rbar_lrb = rbar_lrb
    in_rbar = np.zeros((frames, ORDER), dtype=bool)
    in_rbar[rows[:, None], rbar_e] = True

    # -------------------------------------------------------------------------
    # Re-encoder
    # -------------------------------------------------------------------------
    syndromes = code.syndromes_tx(hard)
    result.syndromes = syndromes

    locator = np.zeros((frames, nsym + 1), dtype=np.int64)
    locator[:, 0] = 1
    for rank in range(nsym):
        x_rank = gf.alpha_pow(rbar_e[:, rank])[:, None]
        shifted = np.zeros_like(locator)
        shifted[:, 1:] = gf.mul(locator[:, :-1], x_rank)
        locator ^= shifted
    w = locator[:, ::-1].copy()
    evaluator = gf.poly_mul(syndromes, locator)[:, :nsym]
    result.erasure_locator = locator
    result.w = w
    result.evaluator = evaluator

    x_points = gf.alpha_pow(rbar_e)
    beta = gf.mul_alpha_pow(gf.poly_eval(evaluator[:, None, :], gf.alpha_pow(-rbar_e)),
                            rbar_e * (nsym - 1))
    w_odd = gf.poly_eval_odd(w[:, None, :], x_points)
    column = gf.alpha_pow(rbar_e * (code.fcr - 1))
    scaled_w_odd = gf.mul(column, w_odd)
    ehat = gf.div(beta, scaled_w_odd)
    delta = (1 << rbar_lrb[:, :code.eta_max]).astype(np.int64)
    beta_flip = beta[:, :code.eta_max] ^ gf.mul(delta, scaled_w_odd[:, :code.eta_max])
    result.beta = beta
    result.w_odd = w_odd
    result.ehat = ehat
    result.beta_flip = beta_flip

    phi = r.copy()
    phi[rows[:, None], rbar_e] ^= ehat
    result.phi = phi
    if np.any(code.syndromes_tx(phi[:, :n_s][:, ::-1]) != 0):
        raise AssertionError("re-encoded phi is not a codeword")

    # -------------------------------------------------------------------------
    # Interpolation
    # -------------------------------------------------------------------------
    length = nsym + 2
    vectors = 1 << eta
    q1 = np.zeros((frames, 2, length), dtype=np.int64)
    q0 = np.zeros((frames, 2, length), dtype=np.int64)
    q0[:, 0, 0] = 1
    q1[:, 1, 0] = 1
    weights = np.tile(np.array([0, -1], dtype=np.int64), (frames, 1))

    vector_q1 = np.zeros((frames, vectors, 2, length), dtype=np.int64)
    vector_q0 = np.zeros((frames, vectors, 2, length), dtype=np.int64)
    vector_weights = np.zeros((frames, vectors, 2), dtype=np.int64)
    vector_output = np.zeros((frames, vectors), dtype=np.int64)

    current_y = beta.copy()
    for rank in range(nsym - 1, -1, -1):
        point = (x_points[:, rank], beta[:, rank])
        _forward(gf, q1, q0, weights, point[0],
                 _evaluate(gf, q1, q0, point[0], point[1]))
        _check_vanish(gf, q1, q0, x_points[:, rank:], current_y[:, rank:], f"forward step at rank {rank}")

    mask = 0
    for v in range(vectors):
        if v > 0:
            toggled = (v & -v).bit_length() - 1
            flipped_now = (mask >> toggled) & 1
            beta_new = beta[:, toggled] if flipped_now else beta_flip[:, toggled]
            _unified(gf, q1, q0, weights, x_points[:, toggled], beta_new)
            mask ^= 1 << toggled
            current_y[:, toggled] = beta_new
            _check_vanish(gf, q1, q0, x_points, current_y, f"vector {v}")
        if mask != v ^ (v >> 1):
            raise AssertionError("Gray order lost")
        if np.any(weights.sum(axis=1) != nsym - 1):
            raise AssertionError("weights do not sum to NSYM-1")

        output_index = (weights[:, 1] < weights[:, 0]).astype(np.int64)
        out_q1 = q1[rows, output_index]
        out_q0 = q0[rows, output_index]
        if np.any(gf.poly_degree(out_q0) > t - 1) or np.any(gf.poly_degree(out_q1) > t):
            raise AssertionError("interpolation output exceeds its degree bound")
        vector_q1[:, v] = q1
        vector_q0[:, v] = q0
        vector_weights[:, v] = weights
        vector_output[:, v] = output_index

    result.vector_q1 = vector_q1
    result.vector_q0 = vector_q0
    result.vector_weights = vector_weights
    result.vector_output = vector_output

    # -------------------------------------------------------------------------
    # Selection
    # -------------------------------------------------------------------------
    chosen_q1 = vector_q1[rows[:, None], np.arange(vectors)[None, :], vector_output][:, :, :t + 1]
    chosen_q0 = vector_q0[rows[:, None], np.arange(vectors)[None, :], vector_output][:, :, :t + 1]
    all_points = gf.alpha_pow(e_axis)
    root_count = np.zeros((frames, vectors), dtype=np.int64)
    for v in range(vectors):
        q1_on_field = gf.poly_eval(chosen_q1[:, v, None, :], all_points[None, :])
        root_count[:, v] = np.count_nonzero((q1_on_field == 0) & real, axis=1)
    q1_degree = gf.poly_degree(chosen_q1)
    qualified = (q1_degree >= 0) & (root_count == q1_degree)
    selected = qualified.any(axis=1)
    vector = np.where(selected, np.argmax(qualified, axis=1), 0)
    result.root_count = root_count
    result.q1_degree = q1_degree
    result.qualified = qualified
    result.selected = selected
    result.vector = vector

    q1_selected = np.where(selected[:, None], chosen_q1[rows, vector], 0)
    q0_selected = np.where(selected[:, None], chosen_q0[rows, vector], 0)
    result.q1 = q1_selected
    result.q0 = q0_selected

    # -------------------------------------------------------------------------
    # Codeword recovery
    # -------------------------------------------------------------------------
    q1_value = gf.poly_eval(q1_selected[:, None, :], all_points[None, :])
    q1_odd = gf.poly_eval_odd(q1_selected[:, None, :], all_points[None, :])
    q0_value = gf.poly_eval(q0_selected[:, None, :], all_points[None, :])
    q0_odd = gf.poly_eval_odd(q0_selected[:, None, :], all_points[None, :])
    w_value = gf.poly_eval(w[:, None, :], all_points[None, :])
    w_odd_value = gf.poly_eval_odd(w[:, None, :], all_points[None, :])

    member = w_value == 0
    if not np.array_equal(member & real, in_rbar):
        raise AssertionError("w(alpha^e) = 0 differs from R-bar membership")

    q1_zero = q1_value == 0
    cases = np.where(member, np.where(q1_zero, CASE_D, CASE_C), np.where(q1_zero, CASE_A, CASE_B))
    numerator = np.select([cases == CASE_A, cases == CASE_C, cases == CASE_D],
                          [q0_value, q0_value, q0_odd], 0)
    denominator = np.select([cases == CASE_A, cases == CASE_C, cases == CASE_D],
                            [gf.mul(q1_odd, w_value), gf.mul(q1_value, w_odd_value),
                             gf.mul(q1_odd, w_odd_value)], 0)
    fbar = gf.mul(numerator, gf.inv_table[denominator])
    fbar = np.where(real, fbar, 0)
    c = gf.mul_alpha_pow(fbar, -e_axis * (code.fcr - 1)) ^ phi
    c = np.where(real, c, 0)
    result.cases = cases
    result.c = c

    # -------------------------------------------------------------------------
    # Output check and status
    # -------------------------------------------------------------------------
    check_zero = ~np.any(code.syndromes_tx(c[:, :n_s][:, ::-1]) != 0, axis=1)
    success = selected & check_zero
    output = np.where(success[:, None], c, r)
    count = np.count_nonzero((output != r) & real, axis=1)
    fallback = ~success
    status = (success.astype(np.int64) << STATUS_SUCCESS_BIT
              | fallback.astype(np.int64) << STATUS_FALLBACK_BIT
              | result.len_err.astype(np.int64) << STATUS_LEN_ERR_BIT
              | selected.astype(np.int64) << STATUS_SELECTED_BIT
              | vector << STATUS_VEC_LSB
              | count << STATUS_COUNT_LSB)
    result.check_zero = check_zero
    result.success = success
    result.output = output
    result.count = count
    result.status = status

    # Changed reliable symbols are exactly the real roots of the chosen q1
    changed_reliable = (output != r) & real & ~member
    roots_reliable = q1_zero & real & ~member
    broken = success & np.any(changed_reliable != roots_reliable, axis=1)
    if np.any(broken):
        raise AssertionError(f"changed reliable symbols differ from q1 roots in {np.flatnonzero(broken)}")

    return result


def decode_llr(code, llr, n_s, eta, len_err=None, floating=False):
    """Front end and decoder on (F, n_s, 8) LLRs in transmission order."""
    front = soft_float if floating else soft_fixed
    hard, reliability, lrb = front(llr)
    return decode(code, hard, reliability, lrb, n_s, eta, len_err)
