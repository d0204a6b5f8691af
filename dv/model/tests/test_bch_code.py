# =============================================================================
# test_bch_code.py : BCH field, encoder and hard decoders against galois
# =============================================================================

import galois
import numpy as np
import pytest

import bch_code
from bch_code import (ALPHA, CODE_K, CODE_N, FIELD_POLY, GENERATOR, ccsds_correct, ccsds_detect, encode,
                      octet_bits, octets, remainder, uncomplement)
from bch_decoder import DELTA, G_RS, GAMMA, X_MOD_G_RS, front_end
from field import Field, check_against_galois, galois_field
from ingest import pack_beat, unpack_beat

GF = galois_field(FIELD_POLY)


def _bch():
    return galois.BCH(CODE_N, CODE_K, c=0, extension_field=GF)


def _poly(coeffs_low_first):
    return galois.Poly(GF(list(coeffs_low_first)[::-1]))


# =============================================================================
# Field and Reed-Solomon view
# =============================================================================
def test_field_tables_match_galois():
    field = Field(FIELD_POLY)
    assert (field.width, field.order) == (6, 63)
    check_against_galois(field)


def test_polynomial_helpers_in_gf64():
    field = bch_code.field
    rng = np.random.default_rng(7)
    for _ in range(50):
        coeffs = rng.integers(0, 64, int(rng.integers(1, 10)))
        x = int(rng.integers(1, 64))
        reference = _poly(coeffs)
        assert field.poly_eval(coeffs, x) == int(reference(GF(x)))
        derivative = reference.derivative() if reference.degree > 0 else galois.Poly([0], field=GF)
        assert field.poly_derivative_eval(coeffs, x) == int(derivative(GF(x)))


def test_rs_generator_and_constants():
    rs = galois.ReedSolomon(CODE_N, CODE_N - 3, field=GF, c=0)
    assert _poly(G_RS) == rs.generator_poly
    assert G_RS.tolist() == [0x08, 0x0E, 0x07, 0x01]
    g_rs = rs.generator_poly
    alpha = GF(ALPHA)
    assert np.array_equal(DELTA, np.asarray(g_rs.derivative()(alpha[:3]), dtype=np.int64))
    assert np.array_equal(GAMMA, np.asarray(g_rs(alpha), dtype=np.int64))
    for e in range(CODE_N):
        assert _poly(X_MOD_G_RS[e]) == galois.Poly.Degrees([e], field=GF) % g_rs


def test_inversion_free_constants():
    g_rs = _poly(G_RS)
    v = galois.Poly.Degrees([CODE_N, 0], field=GF) // g_rs
    assert v * g_rs == galois.Poly.Degrees([CODE_N, 0], field=GF)
    alpha = GF(ALPHA)
    for e in range(3):
        assert v(alpha[e]) ** -1 == alpha[e] * g_rs.derivative()(alpha[e])
        assert alpha[e] ** -1 / v(alpha[e]) == GF(int(DELTA[e]))
    for m in range(3, CODE_N):
        assert v.derivative()(alpha[m]) ** -1 == alpha[m] * g_rs(alpha[m])
        assert alpha[m] ** -1 / v.derivative()(alpha[m]) == GF(int(GAMMA[m]))


# =============================================================================
# Encoder
# =============================================================================
def test_generator_polynomial():
    bch = _bch()
    assert bch.generator_poly == galois.Poly.Degrees([7, 6, 2, 0])
    assert bch.generator_poly == galois.Poly.Int(GENERATOR)
    assert bch.roots.tolist() == [1, 2, 4]


def test_encoder_matches_galois():
    rng = np.random.default_rng(3)
    messages = rng.integers(0, 2, (200, CODE_K))
    ours = encode(messages)
    theirs = np.asarray(_bch().encode(galois.GF2(messages)), dtype=np.int64)
    assert np.array_equal(uncomplement(ours)[:, :CODE_N], theirs)
    assert np.array_equal(ours[:, CODE_K:CODE_N], 1 - theirs[:, CODE_K:])
    assert not ours[:, 63].any()
    assert not remainder(theirs).any()


def test_single_errors_have_distinct_remainders():
    words = np.eye(CODE_N, dtype=np.int64)
    syndromes = remainder(words)
    assert np.unique(syndromes).size == CODE_N and syndromes.min() > 0


def test_octet_layout_matches_the_beat_lanes():
    rng = np.random.default_rng(4)
    bits = rng.integers(0, 2, (5, 64))
    assert np.array_equal(octet_bits(octets(bits)), bits)
    assert octets(octet_bits(np.array([0xC5])))[0] == 0xC5
    # bit 7 of an octet is sent first, on lane 7
    assert octet_bits(np.array([0x80])).tolist() == [1, 0, 0, 0, 0, 0, 0, 0]
    llr = np.zeros((1, 8, 8), dtype=np.int64)
    llr[0, 2, 7] = -3
    llr[0, 7, 0] = -5
    hard, reliability = front_end(llr)
    assert np.flatnonzero(hard[0]).tolist() == [16] + list(range(56, 64))
    assert reliability[0, 16] == 3 and reliability[0, 63] == 5
    assert unpack_beat(pack_beat(llr[0, 2]))[7] == -3


# =============================================================================
# CCSDS hard decoders
# =============================================================================
@pytest.mark.parametrize("errors", [0, 1, 2, 3])
def test_hard_decoders_match_galois(errors):
    rng = np.random.default_rng(10 + errors)
    bch = _bch()
    codewords = uncomplement(encode(rng.integers(0, 2, (100, CODE_K))))[:, :CODE_N]
    received = codewords.copy()
    for row in received:
        row[rng.choice(CODE_N, errors, replace=False)] ^= 1
    decoded, corrected = bch.decode(galois.GF2(received), output="codeword", errors=True)
    decoded = np.asarray(decoded, dtype=np.int64)
    corrected = np.asarray(corrected)

    accepted, word = ccsds_correct(received)
    assert np.array_equal(accepted, corrected >= 0)
    assert np.array_equal(word[accepted], decoded[accepted])
    assert np.array_equal(word[~accepted], received[~accepted])

    detected, kept = ccsds_detect(received)
    assert np.array_equal(detected, ~np.asarray(bch.detect(galois.GF2(received))))
    assert np.array_equal(kept, received)
    if errors == 1:
        assert accepted.all() and np.array_equal(word, codewords)
    if errors == 2:
        assert not accepted.any()
