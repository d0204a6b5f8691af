# =============================================================================
# words.py : test word kinds and channel LLRs
# =============================================================================

from dataclasses import dataclass, field as dataclass_field

import numpy as np
import reedsolo

from decoder import LLR_LANES, LLR_MAX, LLR_MIN, REL_MAX, decode_llr
from field import ORDER

# Quantized LLR steps per unit of the channel LLR 2y/sigma^2. `make scale`
# picks it from SCALE_GRID as the fewest fixed-point frame failures at
# SNR_1PCT_DB, summed over both builds, ties going to the larger scale.
LLR_SCALE = 2.5

LANES = np.arange(LLR_LANES)


@dataclass
class Draft:
    codeword: np.ndarray
    llr: np.ndarray
    beats: list
    expect: dict = dataclass_field(default_factory=dict)


# =============================================================================
# Channel
# =============================================================================
def symbol_bits(symbols):
    return (np.asarray(symbols, dtype=np.int64)[..., None] >> LANES) & 1


def awgn_llr(rng, codewords, snr_db, rate):
    """Real LLRs 2y/sigma^2 of BPSK (bit 0 sent as +1) at Eb/N0 snr_db."""
    sigma = np.sqrt(1.0 / (2.0 * rate * 10.0 ** (snr_db / 10.0)))
    sent = 1.0 - 2.0 * symbol_bits(codewords)
    received = sent + sigma * rng.standard_normal(sent.shape)
    return 2.0 * received / sigma**2


def quantize_llr(llr):
    return np.clip(np.floor(np.asarray(llr) * LLR_SCALE + 0.5), LLR_MIN, LLR_MAX).astype(np.int64)


# =============================================================================
# Word construction helpers
# =============================================================================
class WordMaker:
    def __init__(self, code, rng):
        self.code = code
        self.rng = rng

    def codeword(self, n_s):
        message = self.rng.integers(0, 256, n_s - self.code.nsym)
        return self.code.encode(message[None, :])[0]

    def magnitudes(self, count, low, high):
        return self.rng.integers(low, high + 1, (count, LLR_LANES))

    def llr(self, hard, magnitudes):
        """Signed LLRs with the signs of hard; some -15 become -16."""
        negative = symbol_bits(hard) == 1
        magnitude = np.where(negative & (magnitudes == 0), 1, magnitudes)
        llr = np.where(negative, -magnitude, magnitude)
        saturate = negative & (magnitude == REL_MAX) & (self.rng.random(llr.shape) < 0.5)
        return np.where(saturate, LLR_MIN, llr).astype(np.int64)

    def error_values(self, count):
        return self.rng.integers(1, 256, count)

    def positions(self, n_s, count, exclude=()):
        free = np.setdiff1d(np.arange(n_s), np.asarray(list(exclude), dtype=np.int64))
        return self.rng.choice(free, count, replace=False)

    def random_errors(self, codeword, count, weak_max=3, strong_min=1, exclude=()):
        """Hard errors with weak LLRs on the errored bits, random elsewhere."""
        n_s = codeword.size
        positions = self.positions(n_s, count, exclude)
        error = np.zeros(n_s, dtype=np.int64)
        error[positions] = self.error_values(count)
        magnitudes = self.magnitudes(n_s, strong_min, REL_MAX)
        weak = self.magnitudes(n_s, 0, weak_max)
        errored_bits = symbol_bits(error) == 1
        magnitudes = np.where(errored_bits, weak, magnitudes)
        hard = codeword ^ error
        return hard, magnitudes, positions

    def flip_candidates(self, codeword, eta, target_rank, other_errors, exclude=(), flip=True):
        """A word whose flip candidates hold one error that the LRB flip removes.

        The eta candidates get reliabilities 1..3 and every other symbol at
        least 4, so the candidates are exactly ranks 0 .. eta-1. Without flip
        the candidates are placed but carry no error, and the target is None.
        """
        n_s = codeword.size
        hard = codeword.copy()
        magnitudes = self.magnitudes(n_s, 4, REL_MAX)

        candidates = self.positions(n_s, eta, exclude)
        candidate_rel = self.rng.integers(1, 4, eta)
        ranked = candidates[np.lexsort((candidates, candidate_rel))]
        rel_of = dict(zip(candidates.tolist(), candidate_rel.tolist()))
        for position in candidates:
            rel = rel_of[int(position)]
            lrb = int(self.rng.integers(0, LLR_LANES))
            lanes = self.rng.integers(rel + 1, REL_MAX + 1, LLR_LANES)
            lanes[lrb] = rel
            above = np.arange(lrb + 1, LLR_LANES)
            if above.size and self.rng.random() < 0.5:
                lanes[self.rng.choice(above)] = rel
            magnitudes[position] = lanes

        target = None
        if flip:
            target = int(ranked[target_rank])
            target_lrb = int(np.argmin(magnitudes[target]))
            hard[target] ^= 1 << target_lrb

        taken = np.concatenate([candidates, np.asarray(list(exclude), dtype=np.int64)])
        others = self.positions(n_s, other_errors, taken)
        values = self.error_values(other_errors)
        hard[others] ^= values
        errored_bits = symbol_bits(values) == 1
        magnitudes[others] = np.where(errored_bits, self.magnitudes(other_errors, 4, 7), magnitudes[others])
        return hard, magnitudes, target

    def beats(self, llr, tlast_at=None, extra=0):
        n_s = llr.shape[0]
        last = n_s - 1 if tlast_at is None else tlast_at
        beats = [(llr[index], index == last) for index in range(min(last + 1, n_s))]
        if tlast_at is None and extra:
            beats[-1] = (beats[-1][0], False)
            junk = self.rng.integers(LLR_MIN, LLR_MAX + 1, (extra, LLR_LANES))
            beats += [(junk[index], index == extra - 1) for index in range(extra)]
        return beats


# =============================================================================
# Kinds
# =============================================================================
def _draft(maker, codeword, hard, magnitudes, expect, **beat_options):
    llr = maker.llr(hard, magnitudes)
    return Draft(codeword, llr, maker.beats(llr, **beat_options), expect)


def kind_clean(maker, n_s, eta, options):
    codeword = maker.codeword(n_s)
    magnitudes = maker.magnitudes(n_s, options.get("strong_min", 8), REL_MAX)
    return _draft(maker, codeword, codeword, magnitudes, {"success": True, "exact": True, "count": 0})


def kind_awgn(maker, n_s, eta, options):
    code = maker.code
    codeword = maker.codeword(n_s)
    rate = (n_s - code.nsym) / n_s
    llr = quantize_llr(awgn_llr(maker.rng, codeword[None, :], options["snr_db"], rate)[0])
    return Draft(codeword, llr, maker.beats(llr), {})


def kind_errors(maker, n_s, eta, options):
    t = maker.code.t
    count = options.get("errors", int(maker.rng.integers(0, t + 1)))
    codeword = maker.codeword(n_s)
    hard, magnitudes, _ = maker.random_errors(codeword, count, options.get("weak_max", 3),
                                               options.get("strong_min", 1))
    expect = {"success": True, "exact": True, "count": count} if count <= t else {}
    return _draft(maker, codeword, hard, magnitudes, expect)


def kind_flip_only(maker, n_s, eta, options, target_rank=None):
    if eta < 1:
        raise ValueError("flip_only needs ETA of at least 1")
    t = maker.code.t
    if target_rank is None:
        target_rank = options.get("target_rank", int(maker.rng.integers(0, eta)))
    codeword = maker.codeword(n_s)
    hard, magnitudes, _ = maker.flip_candidates(codeword, eta, target_rank, t)
    expect = {"success": True, "exact": True, "count": t + 1, "flip_rank": target_rank, "redraw_hard": True}
    return _draft(maker, codeword, hard, magnitudes, expect)


def kind_exact_t(maker, n_s, eta, options):
    mode = options.get("mode", "mixed")
    if mode == "mixed":
        mode = "flipped" if eta > 0 and maker.rng.random() < 0.5 else "hard"
    if mode == "flipped":
        return kind_flip_only(maker, n_s, eta, options, target_rank=eta - 1)
    options = dict(options, errors=maker.code.t)
    draft = kind_errors(maker, n_s, eta, options)
    draft.expect["vector"] = 0
    return draft


def kind_ties(maker, n_s, eta, options):
    code = maker.code
    rel = options.get("rel", int(maker.rng.integers(1, REL_MAX + 1)))
    codeword = maker.codeword(n_s)
    hard = codeword.copy()
    magnitudes = np.full((n_s, LLR_LANES), rel, dtype=np.int64)
    use_flip = options.get("flip_target", eta > 0 and maker.rng.random() < 0.5)
    if use_flip:
        # Equal lanes put every LRB at lane 0, and equal symbols make the
        # first eta received symbols the candidates.
        target = int(maker.rng.integers(0, eta))
        hard[target] ^= 1
        others = maker.positions(n_s, code.t, exclude=range(eta))
        hard[others] ^= maker.error_values(code.t)
        expect = {"success": True, "exact": True, "flip_rank": target, "redraw_hard": True}
    else:
        count = options.get("errors", int(maker.rng.integers(0, code.t + 1)))
        positions = maker.positions(n_s, count)
        hard[positions] ^= maker.error_values(count)
        expect = {"success": True, "exact": True, "count": count} if count <= code.t else {}
    expect["rbar_first"] = True
    return _draft(maker, codeword, hard, magnitudes, expect)


def kind_ties_boundary(maker, n_s, eta, options):
    code = maker.code
    rng = maker.rng
    codeword = maker.codeword(n_s)
    hard = codeword.copy()
    magnitudes = maker.magnitudes(n_s, 8, REL_MAX)
    used = []

    def place(count, rel, lrb_tie=False):
        positions = np.sort(maker.positions(n_s, count, used))
        for position in positions:
            lrb = int(rng.integers(0, LLR_LANES - 1))
            lanes = rng.integers(rel + 1, REL_MAX + 1, LLR_LANES)
            lanes[lrb] = rel
            if lrb_tie:
                lanes[rng.integers(lrb + 1, LLR_LANES)] = rel
            magnitudes[position] = lanes
        used.extend(positions.tolist())
        return positions

    expect = {"success": True, "exact": True}
    below = 0
    if eta > 0:
        # Candidate boundary: a tie at reliability 3 spans ranks eta-1 .. eta,
        # and the earlier received member carries a flip-correctable error.
        below += len(place(eta - 1, int(rng.integers(1, 3))))
        tied = place(int(rng.integers(2, 4)), 3, lrb_tie=True)
        below += len(tied)
        target = int(tied[0])
        hard[target] ^= 1 << int(np.argmin(magnitudes[target]))
        expect.update(flip_rank=eta - 1, redraw_hard=True)
    # R-bar boundary: four symbols at reliability 5 straddle ranks NSYM-1 .. NSYM
    place(code.nsym - 2 - below, 4)
    place(4, 5, lrb_tie=True)

    others = maker.positions(n_s, code.t, used)
    hard[others] ^= maker.error_values(code.t)
    return _draft(maker, codeword, hard, magnitudes, expect)


def kind_undecodable(maker, n_s, eta, options):
    code = maker.code
    count = options.get("errors", code.nsym + code.t)
    codeword = maker.codeword(n_s)
    hard, magnitudes, _ = maker.random_errors(codeword, min(count, n_s))
    return _draft(maker, codeword, hard, magnitudes, {"success": False, "none_qualified": True})


def _kind_root(maker, n_s, eta, options, position):
    code = maker.code
    codeword = maker.codeword(n_s)
    others = options.get("others", int(maker.rng.integers(0, code.t)))
    hard, magnitudes, _ = maker.random_errors(codeword, others, exclude=[position])
    hard[position] ^= int(maker.error_values(1)[0])
    if options.get("in_rbar", False):
        magnitudes[position] = maker.magnitudes(1, 0, 0)[0]
    else:
        magnitudes[position] = maker.magnitudes(1, 8, REL_MAX)[0]
    expect = {"success": True, "exact": True, "count": others + 1}
    return _draft(maker, codeword, hard, magnitudes, expect)


def kind_root_alpha0(maker, n_s, eta, options):
    return _kind_root(maker, n_s, eta, options, n_s - 1)


def kind_root_last(maker, n_s, eta, options):
    return _kind_root(maker, n_s, eta, options, 0)


def kind_len_early(maker, n_s, eta, options):
    code = maker.code
    short_by = options.get("short_by", int(maker.rng.integers(1, code.t + 1)))
    count = options.get("errors", int(maker.rng.integers(0, code.t // 2 + 1)))
    codeword = maker.codeword(n_s)
    hard, magnitudes, _ = maker.random_errors(codeword, count)
    draft = _draft(maker, codeword, hard, magnitudes, {"len_err": True}, tlast_at=n_s - 1 - short_by)
    return draft


def kind_len_late(maker, n_s, eta, options):
    code = maker.code
    extra = options.get("extra", int(maker.rng.integers(1, 5)))
    count = options.get("errors", int(maker.rng.integers(0, code.t + 1)))
    codeword = maker.codeword(n_s)
    hard, magnitudes, _ = maker.random_errors(codeword, count)
    expect = {"len_err": True, "success": True, "exact": True, "count": count}
    return _draft(maker, codeword, hard, magnitudes, expect, extra=extra)


# =============================================================================
# Selected words that fall back
# =============================================================================
SUBCODE_DEGREE_MAX = 2


def subcode_generator(code, roots):
    """Generator of the roots alpha^FCR .. alpha^(FCR+roots-1), low degree first."""
    gf = code.field
    generator = np.array([1], dtype=np.int64)
    for m in range(roots):
        generator = gf.poly_mul(generator, np.array([gf.alpha_pow(code.fcr + m), 1]))
    return generator


def kind_subcode(maker, n_s, eta, options):
    """A word selected with a q1 of the given degree that fails the check.

    The scaled x^k times the generator of t+degree roots leaves the first
    t+degree syndromes to the degree errors alone, and the word stays more
    than t errors from every codeword. With flip, an error on the LRB of
    candidate target_rank moves the same form to a flipped vector.
    """
    code = maker.code
    rng = maker.rng
    degree = options.get("degree", int(rng.integers(0, SUBCODE_DEGREE_MAX + 1)))
    if not 0 <= degree <= SUBCODE_DEGREE_MAX:
        raise ValueError(f"subcode degree {degree} outside 0 .. {SUBCODE_DEGREE_MAX}")
    flip = bool(options.get("flip", False))
    target_rank = 0
    if flip:
        if eta < 1:
            raise ValueError("subcode flip needs ETA of at least 1")
        target_rank = options.get("target_rank", int(rng.integers(0, eta)))

    codeword = maker.codeword(n_s)
    generator = subcode_generator(code, code.t + degree)
    shift = int(rng.integers(0, n_s - generator.size + 1))
    scale = int(maker.error_values(1)[0])
    positions = n_s - 1 - shift - np.arange(generator.size)
    hard = codeword.copy()
    hard[positions] ^= code.field.mul(generator, scale)

    hard, magnitudes, _ = maker.flip_candidates(hard, eta, target_rank, degree, exclude=positions, flip=flip)
    expect = {"success": False, "selected": True, "count": 0}
    if flip:
        expect.update(flip_rank=target_rank, redraw_hard=True)
    else:
        expect["vector"] = 0
    return _draft(maker, codeword, hard, magnitudes, expect)


# =============================================================================
# Roots at pad positions
# =============================================================================
PAD_ROOT_TRIES = 20


def _support_codeword(code, support, anchor, value):
    """The full-length codeword with nonzero symbols only on support (NSYM+1
    transmission indices), scaled to value at anchor."""
    codec = reedsolo.RSCodec(code.nsym, fcr=code.fcr, prim=code.field_poly, generator=2, c_exp=8)
    word = bytearray(ORDER)
    word[anchor] = 1
    erased = [int(position) for position in support if position != anchor]
    _, decoded, _ = codec.decode(word, erase_pos=erased)
    codeword = np.array(list(decoded), dtype=np.int64)
    if np.any(code.syndromes_tx(codeword) != 0) or np.count_nonzero(codeword) != len(support):
        raise ValueError("no codeword of minimum weight on the support")
    scale = code.field.div(value, codeword[anchor])
    return code.field.mul(codeword, scale)


def _vector0_pad_roots(code, llr, n_s, eta):
    """Pad roots of vector 0's q1 when every root of q1 lies in GF(2^8)*."""
    word = decode_llr(code, llr[None, :, :], n_s, eta).word(0)
    q1 = np.array(word["vectors"][0]["out_q1"], dtype=np.int64)
    degree = int(code.field.poly_degree(q1))
    exponents = np.arange(ORDER)
    roots = exponents[code.field.poly_eval(q1, code.field.alpha_pow(exponents)) == 0]
    if degree < 1 or roots.size != degree:
        return 0
    return int(np.count_nonzero(roots >= n_s))


def kind_pad_root(maker, n_s, eta, options):
    """A hard word within t of a full-length codeword that differs from it on
    pads, so vector 0's q1 splits with roots at e >= N_s.

    Mode plain: the real symbols are that codeword, plus ``errors`` random
    errors, and no vector qualifies. Mode rescue: t+1 errors against the sent
    codeword, one of them the LRB of flip candidate target_rank, so a flipped
    vector qualifies after vector 0 fails on its pad roots.
    """
    code = maker.code
    rng = maker.rng
    t = code.t
    pads = ORDER - n_s
    mode = options.get("mode", "plain")
    for _ in range(PAD_ROOT_TRIES):
        pad_count = options.get("pad_errors", int(rng.integers(1, min(t, pads) + 1)))
        if not 1 <= pad_count <= min(t, pads):
            raise ValueError(f"pad_errors {pad_count} outside 1 .. {min(t, pads)}")
        codeword = maker.codeword(n_s)
        hard = codeword.copy()
        magnitudes = maker.magnitudes(n_s, 4, REL_MAX)
        pad_positions = rng.choice(pads, pad_count, replace=False)
        expect = {"success": False, "none_qualified": True}

        if mode == "rescue":
            if eta < 1:
                raise ValueError("pad_root rescue needs ETA of at least 1")
            hard, magnitudes, target = maker.flip_candidates(codeword, eta, options.get(
                "target_rank", int(rng.integers(0, eta))), 0)
            candidates = np.flatnonzero(magnitudes.min(axis=1) < 4)
            others = maker.positions(n_s, code.nsym - pad_count, exclude=candidates)
            real = np.concatenate([[target], others])
            flipped_bit = int(codeword[target] ^ hard[target])
            support = np.concatenate([pad_positions, pads + real])
            difference = _support_codeword(code, support, pads + target, flipped_bit)[pads:]
            # t+1 errors against the sent word, the rest left on the pad side
            moved = np.concatenate([[target], others[:t]])
            hard = codeword.copy()
            hard[moved] ^= difference[moved]
            expect = {"success": True, "exact": True, "redraw_hard": True}
            if "target_rank" in options:
                expect["flip_rank"] = options["target_rank"]
        else:
            count = options.get("errors", 0)
            if pad_count + count > t:
                raise ValueError("pad_errors and errors exceed t")
            real = maker.positions(n_s, code.nsym + 1 - pad_count)
            support = np.concatenate([pad_positions, pads + real])
            difference = _support_codeword(code, support, int(pads + real[0]),
                                           int(maker.error_values(1)[0]))[pads:]
            hard ^= difference
            errors = maker.positions(n_s, count, exclude=real)
            values = maker.error_values(count)
            hard[errors] ^= values
            errored_bits = symbol_bits(values) == 1
            magnitudes[errors] = np.where(errored_bits, maker.magnitudes(count, 0, 3), magnitudes[errors])

        draft = _draft(maker, codeword, hard, magnitudes, expect)
        if _vector0_pad_roots(code, draft.llr, n_s, eta) > 0:
            return draft
    raise ValueError(f"pad_root: vector 0 had no pad root in {PAD_ROOT_TRIES} draws")


KINDS = {
    "clean":         kind_clean,
    "awgn":          kind_awgn,
    "errors":        kind_errors,
    "flip_only":     kind_flip_only,
    "ties":          kind_ties,
    "ties_boundary": kind_ties_boundary,
    "undecodable":   kind_undecodable,
    "root_alpha0":   kind_root_alpha0,
    "root_last":     kind_root_last,
    "len_early":     kind_len_early,
    "len_late":      kind_len_late,
    "exact_t":       kind_exact_t,
    "pad_root":      kind_pad_root,
    "subcode":       kind_subcode,
}
