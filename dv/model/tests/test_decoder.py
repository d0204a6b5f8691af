# =============================================================================
# test_decoder.py : decoder model against independent references
# =============================================================================

import galois
import numpy as np
import pytest
import reedsolo

import field
from decoder import CASE_A, CASE_C, CASE_D, Code, decode, decode_llr, soft_fixed, soft_float
from field import galois_field
from words import WordMaker, kind_errors, kind_flip_only

BUILDS = ["255_239", "255_223"]


def _poly(gf, coeffs_low_first):
    return galois.Poly(gf(list(coeffs_low_first)[::-1]))


def _error_batch(code, n_s, eta, count, seed, max_errors=None):
    maker = WordMaker(code, np.random.default_rng(seed))
    top = code.t + 2 if max_errors is None else max_errors
    drafts = [kind_errors(maker, n_s, eta, {"errors": int(maker.rng.integers(0, top + 1))})
              for _ in range(count)]
    llr = np.array([draft.llr for draft in drafts])
    codewords = np.array([draft.codeword for draft in drafts])
    return llr, codewords


# =============================================================================
# Re-encoder
# =============================================================================
@pytest.mark.parametrize("build", BUILDS)
@pytest.mark.parametrize("fcr,n_s", [(0, 255), (5, 120)])
def test_phi_is_codeword_agreeing_on_r(build, fcr, n_s):
    code = Code(build, fcr)
    gf = galois_field(code.field_poly)
    llr, _ = _error_batch(code, n_s, code.eta_max, 12, seed=11)
    result = decode_llr(code, llr, n_s, code.eta_max)
    alpha = gf.primitive_element
    for index in range(result.frames):
        trace = result.word(index)
        phi_tx = trace["phi"][::-1]
        word = galois.Poly(gf(phi_tx))
        assert not np.any(word(alpha ** (fcr + np.arange(code.nsym))))
        hard_by_e = trace["hard"][::-1]
        rbar = set(trace["rbar_e"])
        for e in range(n_s):
            if e not in rbar:
                assert trace["phi"][e] == hard_by_e[e]
        for e, ehat in zip(trace["rbar_e"], trace["ehat"]):
            assert trace["phi"][e] ^ hard_by_e[e] == ehat


@pytest.mark.parametrize("build", BUILDS)
def test_points_match_erasure_values(build):
    code = Code(build, 3)
    gf = galois_field(code.field_poly)
    alpha = gf.primitive_element
    llr, _ = _error_batch(code, 255, code.eta_max, 6, seed=12)
    result = decode_llr(code, llr, 255, code.eta_max)
    for index in range(result.frames):
        trace = result.word(index)
        w = galois.Poly.Roots(gf([int(alpha ** e) for e in trace["rbar_e"]]))
        assert [int(value) for value in w.coeffs[::-1]] == trace["w"]
        odd = w.coeffs[::-1].copy()
        odd[0::2] = 0
        w_odd = _poly(gf, odd)
        e = np.array(trace["rbar_e"])
        scale = alpha ** ((e * (code.fcr - 1)) % 255) * w_odd(alpha ** e)
        assert np.array_equal(np.asarray(gf(trace["ehat"]) * scale), trace["beta"])
        candidates = slice(0, code.eta_max)
        delta = gf([1 << lrb for lrb in trace["rbar_lrb"][candidates]])
        flipped = (gf(trace["ehat"][candidates]) + delta) * scale[candidates]
        assert np.array_equal(np.asarray(flipped), trace["beta_flip"])


# =============================================================================
# Interpolation
# =============================================================================
@pytest.mark.parametrize("build", BUILDS)
def test_every_vector_interpolates_its_points(build):
    code = Code(build, 0)
    gf = galois_field(code.field_poly)
    llr, _ = _error_batch(code, 200, code.eta_max, 6, seed=13)
    result = decode_llr(code, llr, 200, code.eta_max)
    for index in range(result.frames):
        trace = result.word(index)
        for vector in trace["vectors"]:
            x_values = gf([x for x, _ in trace["points"]])
            y_values = [y for _, y in trace["points"]]
            for rank in range(code.eta_max):
                if (vector["mask"] >> rank) & 1:
                    y_values[rank] = trace["beta_flip"][rank]
            y_values = gf(y_values)
            assert sum(vector["weights"]) == code.nsym - 1
            for polynomial in (0, 1):
                q1 = _poly(gf, vector["q1"][polynomial])
                q0 = _poly(gf, vector["q0"][polynomial])
                assert not np.any(q1(x_values) * y_values + q0(x_values))
            assert _poly(gf, vector["out_q0"]).degree <= code.t - 1
            real_points = gf.primitive_element ** np.arange(200)
            roots = np.count_nonzero(_poly(gf, vector["out_q1"])(real_points) == 0)
            assert roots == vector["roots"]


def test_odd_part_instead_of_derivative_is_caught(monkeypatch):
    code = Code("255_239", 0)
    llr, _ = _error_batch(code, 255, code.eta_max, 4, seed=14)
    monkeypatch.setattr(field.Field, "poly_derivative_eval", field.Field.poly_eval_odd)
    with pytest.raises(AssertionError):
        decode_llr(code, llr, 255, code.eta_max)


# =============================================================================
# Whole decoder
# =============================================================================
@pytest.mark.parametrize("build", BUILDS)
@pytest.mark.parametrize("fcr", [0, 5])
def test_clean_words_succeed(build, fcr):
    code = Code(build, fcr)
    codec = reedsolo.RSCodec(code.nsym, fcr=fcr, prim=code.field_poly, generator=2, c_exp=8)
    rng = np.random.default_rng(fcr)
    for n_s in (255, code.nsym + 1):
        codewords = np.array([list(codec.encode(bytearray(rng.integers(0, 256, n_s - code.nsym).tolist())))
                              for _ in range(4)])
        reliability = rng.integers(0, 16, codewords.shape)
        lrb = rng.integers(0, 8, codewords.shape)
        result = decode(code, codewords, reliability, lrb, n_s, code.eta_max)
        assert result.success.all()
        assert (result.vector == 0).all()
        assert (result.count == 0).all()
        assert np.array_equal(result.output_tx(), codewords)


@pytest.mark.parametrize("build", BUILDS)
def test_flip_only_word_needs_a_flipped_vector(build):
    code = Code(build, 0)
    maker = WordMaker(code, np.random.default_rng(15))
    for eta in range(1, code.eta_max + 1):
        for target in range(eta):
            draft = kind_flip_only(maker, 255, eta, {"target_rank": target})
            result = decode_llr(code, draft.llr[None], 255, eta)
            if result.qualified[0, 0]:
                continue
            mask = int(result.vector[0]) ^ (int(result.vector[0]) >> 1)
            assert result.success[0]
            assert (mask >> target) & 1
            assert np.array_equal(result.output_tx()[0], draft.codeword)
            hard_only = decode_llr(code, draft.llr[None], 255, 0)
            assert not hard_only.success[0]


@pytest.mark.parametrize("build", BUILDS)
@pytest.mark.parametrize("fcr,n_s", [(0, 255), (7, 150), (0, 60)])
def test_agrees_with_reedsolo(build, fcr, n_s):
    code = Code(build, fcr)
    codec = reedsolo.RSCodec(code.nsym, fcr=fcr, prim=code.field_poly, generator=2, c_exp=8)
    llr, codewords = _error_batch(code, n_s, code.eta_max, 40, seed=16 + fcr)
    result = decode_llr(code, llr, n_s, code.eta_max)
    decoded_by_reedsolo = 0
    for index in range(result.frames):
        try:
            _, word, _ = codec.decode(bytearray(result.hard[index].tolist()))
        except reedsolo.ReedSolomonError:
            continue
        decoded_by_reedsolo += 1
        assert result.success[index]
        assert list(word) == result.output_tx()[index].tolist()
    assert decoded_by_reedsolo > 10


def test_recovery_reaches_cases_a_c_d():
    code = Code("255_239", 0)
    llr, _ = _error_batch(code, 255, code.eta_max, 60, seed=17, max_errors=code.t)
    result = decode_llr(code, llr, 255, code.eta_max)
    assert result.success.all()
    for case in (CASE_A, CASE_C, CASE_D):
        assert np.any(result.cases == case)


def test_tie_rule_and_pads():
    code = Code("255_239", 0)
    n_s = 40
    hard = np.zeros((1, n_s), dtype=np.int64)
    reliability = np.full((1, n_s), 7)
    reliability[0, [5, 30]] = 2
    result = decode(code, hard, reliability, np.zeros_like(hard), n_s, 3)
    expected = [n_s - 1 - 5, n_s - 1 - 30] + [n_s - 1 - j for j in range(n_s) if j not in (5, 30)][:14]
    assert result.rbar_e[0].tolist() == expected
    assert (result.rbar_e < n_s).all()


def test_fixed_and_floating_agree_on_integer_reliabilities():
    code = Code("255_239", 0)
    llr, _ = _error_batch(code, 255, code.eta_max, 20, seed=18)
    fixed = decode(code, *soft_fixed(llr), 255, code.eta_max)
    hard, reliability, lrb = soft_float(np.maximum(llr, -15).astype(float))
    floating = decode(code, hard, reliability, lrb, 255, code.eta_max)
    assert np.array_equal(fixed.output, floating.output)
    assert np.array_equal(fixed.status, floating.status)
