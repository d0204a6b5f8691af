# =============================================================================
# bch_code.py : CCSDS TC (63,56) code, encoder and hard decoders
# =============================================================================

import numpy as np

from field import get_field

# -----------------------------------------------------------------------------
# Code and codeblock
# -----------------------------------------------------------------------------
FIELD_POLY  = 0x43
CODE_N      = 63
CODE_K      = 56
PARITY_BITS = CODE_N - CODE_K
BLOCK_BITS  = 64
BEATS       = 8
NPAR        = 3
ETA_MAX     = 4
FILLER_P    = 63

# g(x) = x^7 + x^6 + x^2 + 1, bit i the coefficient of x^i
GENERATOR = 0xC5

# Transmitted bit p is the coefficient of x^e with e = 62 - p
PARITY_P = np.arange(CODE_K, CODE_N)
E_OF_P   = CODE_N - 1 - np.arange(CODE_N)

# CLTU tail sequence as sent ("TC Synchronization and Channel Coding")
TAIL_OCTETS = (0xC5, 0xC5, 0xC5, 0xC5, 0xC5, 0xC5, 0xC5, 0x79)

field = get_field(FIELD_POLY)
ALPHA = field.alpha_pow(np.arange(CODE_N))


# =============================================================================
# Bit and octet layout
# =============================================================================
def octets(bits):
    """(..., 8k) bits by p to (..., k) octets, bit p = 8j+7-b at bit b."""
    bits = np.asarray(bits, dtype=np.int64)
    grouped = bits.reshape(bits.shape[:-1] + (-1, 8))
    return np.sum(grouped << np.arange(7, -1, -1), axis=-1)


def octet_bits(values):
    """(..., k) octets to (..., 8k) bits by p."""
    values = np.asarray(values, dtype=np.int64)
    bits = (values[..., None] >> np.arange(7, -1, -1)) & 1
    return bits.reshape(values.shape[:-1] + (-1,))


def by_e(bits):
    """The 63 code bits of (..., 64) or (..., 63) bits by p, indexed by e."""
    return np.asarray(bits)[..., CODE_N - 1::-1]


# =============================================================================
# Encoder and remainder
# =============================================================================
def _power_remainders():
    """x^e mod g(x) for e = 0 .. 62 as 7-bit values."""
    table = np.zeros(CODE_N, dtype=np.int64)
    value = 1
    for e in range(CODE_N):
        table[e] = value
        value <<= 1
        if value >> PARITY_BITS:
            value ^= GENERATOR
    return table


X_MOD_G = _power_remainders()
X_MOD_G_BITS = (X_MOD_G[:, None] >> np.arange(PARITY_BITS)) & 1


def remainder(code_bits):
    """Remainder of c(x) by g(x) for (F, 63) uncomplemented bits by p."""
    weights = np.asarray(code_bits, dtype=np.int64)[..., :CODE_N] @ X_MOD_G_BITS[E_OF_P]
    return np.sum((weights & 1) << np.arange(PARITY_BITS), axis=-1)


def encode(messages):
    """Transmitted codeblocks (F, 64) for (F, 56) information bits.

    The parity is sent complemented and the filler is 0.
    """
    messages = np.atleast_2d(np.asarray(messages, dtype=np.int64))
    word = np.zeros((messages.shape[0], CODE_N), dtype=np.int64)
    word[:, :CODE_K] = messages
    parity = remainder(word)
    word[:, CODE_K:] = (parity[:, None] >> np.arange(PARITY_BITS - 1, -1, -1)) & 1
    block = np.zeros((messages.shape[0], BLOCK_BITS), dtype=np.int64)
    block[:, :CODE_N] = word
    block[:, PARITY_P] ^= 1
    return block


def uncomplement(block_bits):
    """Received bits by p with the parity bits inverted back."""
    bits = np.array(block_bits, dtype=np.int64)
    bits[..., PARITY_P] ^= 1
    return bits


# =============================================================================
# CCSDS hard decoders
# =============================================================================
# A single error at p leaves the remainder x^(62-p) mod g(x)
_SINGLE = np.full(1 << PARITY_BITS, -1, dtype=np.int64)
_SINGLE[X_MOD_G[E_OF_P]] = np.arange(CODE_N)


def ccsds_detect(code_bits):
    """Error-detecting mode: (accepted, word) for (F, 63) bits by p."""
    code_bits = np.atleast_2d(np.asarray(code_bits, dtype=np.int64))[:, :CODE_N]
    return remainder(code_bits) == 0, code_bits.copy()


def ccsds_correct(code_bits):
    """Single-error-correcting mode: (accepted, word), one error corrected."""
    code_bits = np.atleast_2d(np.asarray(code_bits, dtype=np.int64))[:, :CODE_N]
    syndrome = remainder(code_bits)
    position = _SINGLE[syndrome]
    fixable = (syndrome != 0) & (position >= 0)
    word = code_bits.copy()
    rows = np.flatnonzero(fixable)
    word[rows, position[rows]] ^= 1
    return (syndrome == 0) | fixable, word
