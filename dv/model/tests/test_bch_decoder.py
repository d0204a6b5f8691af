# =============================================================================
# test_bch_decoder.py : BCH decoder model against the brute-force decoder
# =============================================================================

import galois
import numpy as np
import pytest

import bch_code
import bch_decoder
import field
from bch_brute import chase_llr, decode_vector, rs_codec
from bch_code import CODE_K, CODE_N, FIELD_POLY, ccsds_correct, encode, octet_bits, uncomplement
from bch_decoder import (REASON_CHANGES, REASON_NO_VECTOR, REASON_SOFT, STATUS_CHANGE_LSB, STATUS_SOFT_LSB,
                         STATUS_VEC_LSB, decode, decode_llr, front_end)
from bch_words import BchMaker, channel_llr, kind_review_b1, lanes, tail_draft
from field import galois_field

GF = galois_field(FIELD_POLY)


def _awgn(seed, count, ebn0_db):
    rng = np.random.default_rng(seed)
    blocks = encode(rng.integers(0, 2, (count, CODE_K)))
    real, quantized = channel_llr(rng, blocks, ebn0_db)
    return blocks, real, quantized


def _assert_matches_brute(result, llr, eta, floating=False):
    vectors, words = chase_llr(llr, eta, floating)
    model_vectors = np.where(result.selected, result.vector, -1)
    assert np.array_equal(model_vectors, vectors)
    found = vectors >= 0
    assert np.array_equal(result.c_tx()[found], words[found])
    assert np.array_equal(result.success, found)


def _review_b1():
    maker = BchMaker(np.random.default_rng(17))
    return kind_review_b1(maker, {"eta": 1}, {})


# =============================================================================
# Model against brute force
# =============================================================================
@pytest.mark.parametrize("eta", [0, 1, 2, 3, 4])
def test_awgn_matches_brute_force(eta):
    for ebn0_db in (3.0, 5.0, 6.5):
        _, _, llr = _awgn(100 + eta, 80, ebn0_db)
        _assert_matches_brute(decode_llr(llr, eta, 5, 1023), llr, eta)


@pytest.mark.parametrize("eta", [0, 1, 2, 4])
def test_random_and_tied_llrs_match_brute_force(eta):
    rng = np.random.default_rng(200 + eta)
    uniform = rng.integers(-16, 16, (100, 8, 8))
    tied = np.where(rng.random((100, 8, 8)) < 0.5, -6, 6)
    for llr in (uniform, tied):
        _assert_matches_brute(decode_llr(llr, eta, 5, 1023), llr, eta)


def test_floating_point_matches_brute_force():
    _, real, _ = _awgn(300, 150, 4.0)
    hard, reliability = front_end(real, floating=True)
    result = decode(hard, reliability, 4, 5, np.inf)
    _assert_matches_brute(result, real, 4, floating=True)


def test_brute_force_matches_galois():
    rng = np.random.default_rng(9)
    rs = galois.ReedSolomon(CODE_N, CODE_N - 3, field=GF, c=0)
    codec = rs_codec()
    words = uncomplement(encode(rng.integers(0, 2, (150, CODE_K))))[:, :CODE_N]
    for row in words:
        row[rng.choice(CODE_N, int(rng.integers(0, 4)), replace=False)] ^= 1
    decoded, corrected = rs.decode(GF(words), output="codeword", errors=True)
    for index, word in enumerate(words):
        ours = decode_vector(codec, word.tolist())
        if corrected[index] < 0:
            assert ours is None
        else:
            assert ours == np.asarray(decoded[index], dtype=np.int64).tolist()


# =============================================================================
# Re-encoding and structure
# =============================================================================
def test_phi_is_an_rs_codeword_equal_to_r_on_s():
    _, _, llr = _awgn(12, 40, 4.0)
    result = decode_llr(llr, 4)
    r = result.hard[:, CODE_N - 1::-1]
    alpha = GF.primitive_element
    for index in range(result.frames):
        phi = r[index].copy()
        phi[:3] = result.phi[index]
        assert not np.any(galois.Poly(GF(phi[::-1].tolist()))(alpha ** np.arange(3)))


def test_float_variant_follows_fixed_on_integer_llrs():
    _, _, llr = _awgn(13, 200, 4.5)
    fixed = decode_llr(llr, 4, 5, 1023)
    hard, reliability = front_end(np.clip(llr, -15, 15).astype(np.float64), floating=True)
    floating = decode(hard, reliability, 4, 5, 1023.0)
    assert np.array_equal(fixed.cand_e, floating.cand_e)
    assert np.array_equal(fixed.c, floating.c)
    assert np.array_equal(fixed.success, floating.success)


def test_no_vector_above_three_and_at_most_three_changes():
    rng = np.random.default_rng(21)
    llr = rng.integers(-16, 16, (3000, 8, 8))
    result = decode_llr(llr, 4, 5, 1023)
    assert result.selected.all()
    assert result.vector.max() == 3 and result.count.max() == 3
    assert result.transform_degree <= bch_decoder.Q_COEFS - 1


def test_status_beat_fields():
    rng = np.random.default_rng(22)
    llr = rng.integers(-16, 16, (300, 8, 8))
    len_err = rng.random(300) < 0.3
    result = decode_llr(llr, 1, 1, 10, len_err)
    status = result.status
    assert np.array_equal(status & 1, result.success)
    assert np.array_equal((status >> 1) & 1, ~result.success)
    assert np.array_equal((status >> 2) & 3, result.reason)
    assert np.array_equal((status >> 4) & 1, len_err)
    assert np.array_equal((status >> 5) & 1, result.selected)
    assert np.array_equal((status >> STATUS_VEC_LSB) & 0xF, result.vector)
    assert np.array_equal((status >> STATUS_CHANGE_LSB) & 0x3F, result.count)
    assert np.array_equal((status >> STATUS_SOFT_LSB) & 0x3FF, result.soft)
    assert np.array_equal((status >> 26) & 1, llr[:, 7, 0] < 0)
    assert not np.any(status >> 27)
    assert set(result.reason[~result.success].tolist()) == {REASON_NO_VECTOR, REASON_CHANGES, REASON_SOFT}
    assert not np.any(result.count[~result.selected])
    assert not np.any(result.reason[result.success])


# =============================================================================
# Invariants catch a wrong step
# =============================================================================
def test_odd_part_in_the_lookahead_is_caught(monkeypatch):
    _, _, llr = _awgn(31, 60, 3.0)
    decode_llr(llr, 4)
    monkeypatch.setattr(field.Field, "poly_derivative_eval", field.Field.poly_eval_odd)
    with pytest.raises(AssertionError):
        decode_llr(llr, 4)


def test_factor_on_the_own_point_is_caught(monkeypatch):
    draft = _review_b1()
    assert decode_llr(draft.llr[None], 1, 5, 1023).success[0]
    transform = bch_decoder._Points.transform

    def with_own_factor(points, first, rank, a):
        own = points.p_cand[:, rank].copy()
        transform(points, first, rank, a)
        points.p_cand[:, rank] = np.where(first, bch_code.field.mul(own, points.cand_x[:, rank] ^ a), own)

    monkeypatch.setattr(bch_decoder._Points, "transform", with_own_factor)
    result = decode_llr(draft.llr[None], 1, 5, 1023)
    assert not result.success[0]


# =============================================================================
# Design review cases
# =============================================================================
def test_review_b1_flipped_vector_decodes():
    draft = _review_b1()
    result = decode_llr(draft.llr[None], 1, 5, 1023)
    weights = result.vector_weights[0]
    q1_vector0 = result.vector_q1[0, 0, result.vector_output[0, 0]]
    assert weights[0, 0] == weights[0, 1]
    assert q1_vector0[0] != 0 and not q1_vector0[1:].any()
    assert not result.qualified[0, 0] and result.qualified[0, 1]
    assert result.vector[0] == 1 and result.success[0]
    assert np.array_equal(result.output[0], draft.codeword[:CODE_K])
    assert decode_llr(draft.llr[None], 0, 5, 1023).reason[0] == REASON_NO_VECTOR


def test_review_b2_toggled_back_after_a_later_transformation():
    maker = BchMaker(np.random.default_rng(5))
    for _ in range(20):
        block, received, magnitudes, _ = maker.flip_codeblock(4, 3, low=3)
        draft = maker.draft(block, received, magnitudes, {})
        result = decode_llr(draft.llr[None], 4, 5, 1023)
        assert result.vector[0] == 3 and result.success[0]
        assert result.vector_sf[0, 3] == 0b11
        assert np.array_equal(result.output[0], block[:CODE_K])
        _assert_matches_brute(result, draft.llr[None], 4)


def test_review_b4_error_correcting_mode():
    rng = np.random.default_rng(8)
    blocks = encode(rng.integers(0, 2, (50, CODE_K)))
    received = blocks.copy()
    received[np.arange(50), rng.integers(0, CODE_N, 50)] ^= 1
    llr = lanes(np.where(received == 1, -15, 15))
    accepted, word = ccsds_correct(uncomplement(received))
    open_limit = decode_llr(llr, 0, 1, 1023)
    assert accepted.all() and open_limit.success.all()
    assert np.array_equal(open_limit.output, word[:, :CODE_K])
    tight = decode_llr(llr, 0, 1, 14)
    assert not tight.success.any() and np.all(tight.reason == REASON_SOFT)


def test_tail_sequence_statements():
    draft = tail_draft(BchMaker(np.random.default_rng(1)))
    assert np.array_equal(draft.codeword, octet_bits(np.array([0xC5] * 7 + [0x79])))
    for eta in range(5):
        reset = decode_llr(draft.llr[None], eta)
        assert not reset.success[0]
        wide = decode_llr(draft.llr[None], eta, 5, 45)
        if eta < 2:
            assert wide.reason[0] == REASON_NO_VECTOR
        else:
            assert wide.success[0] and wide.count[0] == 3 and wide.soft[0] == 45
