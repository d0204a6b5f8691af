# =============================================================================
# test_field.py : field tables and polynomial helpers against galois
# =============================================================================

import galois
import numpy as np
import pytest

from field import Field, check_against_galois, galois_field

PRIMITIVE_POLYS = [0x11D, 0x187, 0x12B, 0x169]


@pytest.mark.parametrize("poly", PRIMITIVE_POLYS)
def test_tables_match_galois(poly):
    check_against_galois(Field(poly))


def test_non_primitive_polynomial_is_refused():
    with pytest.raises(ValueError):
        Field(0x11B)


@pytest.mark.parametrize("poly", [0x11D, 0x187])
def test_polynomial_helpers_match_galois(poly):
    field = Field(poly)
    gf = galois_field(poly)
    rng = np.random.default_rng(3)
    for _ in range(50):
        coeffs = rng.integers(0, 256, int(rng.integers(1, 20)))
        x = int(rng.integers(1, 256))
        reference = galois.Poly(gf(coeffs[::-1].tolist()))
        assert field.poly_eval(coeffs, x) == int(reference(gf(x)))
        derivative = reference.derivative() if reference.degree > 0 else galois.Poly([0], field=gf)
        assert field.poly_derivative_eval(coeffs, x) == int(derivative(gf(x)))
        odd = coeffs.copy()
        odd[0::2] = 0
        assert field.poly_eval_odd(coeffs, x) == int(galois.Poly(gf(odd[::-1].tolist()))(gf(x)))


def test_linear_division_is_exact_or_refused():
    field = Field(0x11D)
    coeffs = np.array([[7, 0, 3, 1, 0]])
    product = field.poly_mul_linear(coeffs, np.array([9]))
    assert np.array_equal(field.poly_div_linear(product, np.array([9])), coeffs)
    with pytest.raises(AssertionError):
        field.poly_div_linear(product ^ np.array([[1, 0, 0, 0, 0]]), np.array([9]))
