# =============================================================================
# field.py : GF(2^m) tables and vectorized arithmetic
# =============================================================================

import numpy as np

# Order of GF(2^8), the field of the Reed-Solomon builds
ORDER = 255


class Field:
    def __init__(self, field_poly=0x11D):
        width = field_poly.bit_length() - 1
        if width < 2:
            raise ValueError(f"field polynomial {field_poly:#x} is of degree below 2")
        order = (1 << width) - 1
        self.poly = field_poly
        self.width = width
        self.order = order
        self.size = order + 1

        # Index of zero in the log table. Any sum of two logs that involves it
        # lands at or above zero_log, where the antilog table holds zeros, so
        # products need no masking.
        zero_log = 2 * order + 1
        exp = np.zeros(8 * self.size, dtype=np.int64)
        log = np.full(self.size, zero_log, dtype=np.int64)
        value = 1
        for power in range(order):
            if power > 0 and value == 1:
                raise ValueError(f"field polynomial {field_poly:#x} is not primitive")
            exp[power] = value
            log[value] = power
            value <<= 1
            if value & self.size:
                value ^= field_poly
        if value != 1 or np.count_nonzero(log == zero_log) != 1:
            raise ValueError(f"field polynomial {field_poly:#x} is not primitive")
        exp[order:2 * order] = exp[:order]
        exp[2 * order:zero_log] = exp[:zero_log - 2 * order]

        self.exp = exp
        self.log = log
        self.inv_table = np.zeros(self.size, dtype=np.int64)
        self.inv_table[1:] = exp[(order - log[1:]) % order]

    # -------------------------------------------------------------------------
    # Element arithmetic
    # -------------------------------------------------------------------------
    def mul(self, a, b):
        return self.exp[self.log[a] + self.log[b]]

    def div(self, a, b):
        b = np.asarray(b)
        if np.any(b == 0):
            raise ZeroDivisionError("GF division by zero")
        return self.mul(a, self.inv_table[b])

    def inv(self, a):
        a = np.asarray(a)
        if np.any(a == 0):
            raise ZeroDivisionError("GF inverse of zero")
        return self.inv_table[a]

    def alpha_pow(self, exponent):
        return self.exp[np.mod(exponent, self.order)]

    def mul_alpha_pow(self, a, exponent):
        return self.exp[self.log[a] + np.mod(exponent, self.order)]

    # -------------------------------------------------------------------------
    # Polynomials, coefficients low degree first along the last axis
    # -------------------------------------------------------------------------
    def poly_eval(self, coeffs, x):
        coeffs = np.asarray(coeffs)
        x = np.asarray(x)
        acc = np.zeros(np.broadcast_shapes(coeffs.shape[:-1], x.shape), dtype=np.int64)
        for k in range(coeffs.shape[-1] - 1, -1, -1):
            acc = self.mul(acc, x) ^ coeffs[..., k]
        return acc

    def poly_eval_odd(self, coeffs, x):
        odd = np.zeros_like(np.asarray(coeffs))
        odd[..., 1::2] = np.asarray(coeffs)[..., 1::2]
        return self.poly_eval(odd, x)

    def poly_derivative_eval(self, coeffs, x):
        # Odd coefficients through Horner in x^2, with no final multiply by x
        coeffs = np.asarray(coeffs)
        x = np.asarray(x)
        x_squared = self.mul(x, x)
        acc = np.zeros(np.broadcast_shapes(coeffs.shape[:-1], x.shape), dtype=np.int64)
        top = coeffs.shape[-1] - 1
        first_odd = top if top % 2 == 1 else top - 1
        for k in range(first_odd, 0, -2):
            acc = self.mul(acc, x_squared) ^ coeffs[..., k]
        return acc

    def poly_degree(self, coeffs):
        coeffs = np.asarray(coeffs)
        nonzero = coeffs != 0
        length = coeffs.shape[-1]
        last = length - 1 - np.argmax(nonzero[..., ::-1], axis=-1)
        return np.where(nonzero.any(axis=-1), last, -1)

    def poly_mul_linear(self, coeffs, root):
        """Multiply by (x + root), keeping the length; the top must be free."""
        coeffs = np.asarray(coeffs)
        if np.any(coeffs[..., -1] != 0):
            raise AssertionError("polynomial overflows its register length")
        shifted = np.zeros_like(coeffs)
        shifted[..., 1:] = coeffs[..., :-1]
        return shifted ^ self.mul(coeffs, np.asarray(root)[..., None])

    def poly_div_linear(self, coeffs, root):
        """Divide by (x + root), asserting a zero remainder."""
        coeffs = np.asarray(coeffs)
        root = np.asarray(root)
        quotient = np.zeros_like(coeffs)
        carry = np.zeros(coeffs.shape[:-1], dtype=np.int64)
        for k in range(coeffs.shape[-1] - 1, 0, -1):
            carry = coeffs[..., k] ^ self.mul(carry, root)
            quotient[..., k - 1] = carry
        remainder = coeffs[..., 0] ^ self.mul(carry, root)
        if np.any(remainder != 0):
            raise AssertionError("inexact division by (x + a)")
        return quotient

    def poly_mul(self, left, right):
        left = np.asarray(left)
        right = np.asarray(right)
        out = np.zeros(left.shape[:-1] + (left.shape[-1] + right.shape[-1] - 1,), dtype=np.int64)
        for k in range(right.shape[-1]):
            out[..., k:k + left.shape[-1]] ^= self.mul(left, right[..., k:k + 1])
        return out


_FIELDS = {}


def get_field(field_poly=0x11D):
    if field_poly not in _FIELDS:
        _FIELDS[field_poly] = Field(field_poly)
    return _FIELDS[field_poly]


def galois_field(field_poly=0x11D):
    """The same field from galois, for cross-checks only."""
    import galois

    width = field_poly.bit_length() - 1
    return galois.GF(2**width, irreducible_poly=field_poly, primitive_element=2, verify=True)


def check_against_galois(field, gf=None):
    gf = gf if gf is not None else galois_field(field.poly)
    values = np.arange(field.size)
    grid_a, grid_b = np.meshgrid(values, values, indexing="ij")
    ours = field.mul(grid_a, grid_b)
    theirs = np.asarray(gf(grid_a) * gf(grid_b), dtype=np.int64)
    if not np.array_equal(ours, theirs):
        raise AssertionError("multiplication table differs from galois")
    nonzero = np.arange(1, field.size)
    if not np.array_equal(field.inv(nonzero), np.asarray(gf(nonzero) ** -1, dtype=np.int64)):
        raise AssertionError("inverse table differs from galois")
    powers = np.asarray(gf(2) ** np.arange(field.order), dtype=np.int64)
    if not np.array_equal(field.exp[:field.order], powers):
        raise AssertionError("antilog table differs from galois")
