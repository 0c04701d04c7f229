"""PAM grids and NR bit labels (38.211 section 5.1) on the odd-integer grid."""

import numpy as np

# Bits per symbol and the matching square-QAM energy on the odd-integer grid
BITS_PER_SYMBOL = (2, 4, 6, 8, 10)
ENERGY = {2: 2, 4: 10, 6: 42, 8: 170, 10: 682}
NAME = {2: "qpsk", 4: "16qam", 6: "64qam", 8: "256qam", 10: "1024qam"}

# Orders that py3gpp 0.6.0 maps; 1024-QAM is mapped by nr_map alone
PY3GPP_BITS = (2, 4, 6, 8)

# Tables are indexed by bits per real dimension (1 to 5) and padded to 32 levels
MAX_DIM_BITS = 5
MAX_LEVELS = 1 << MAX_DIM_BITS


def dim_bits(bits_per_symbol):
    return bits_per_symbol // 2


def pam_value(labels):
    """Real-dimension amplitude of 38.211 section 5.1 for labels (..., n)."""
    c = 1 - 2 * np.asarray(labels, dtype=np.int64)
    n = c.shape[-1]
    t = np.ones(c.shape[:-1], dtype=np.int64)
    for i in range(n - 1, 0, -1):
        t = (1 << (n - i)) - c[..., i] * t
    return c[..., 0] * t


def nr_map(bits, bits_per_symbol):
    """Unit-energy symbols (...) of bits (..., q), even bits on the real part."""
    bits = np.asarray(bits, dtype=np.int64)
    re = pam_value(bits[..., 0:bits_per_symbol:2])
    im = pam_value(bits[..., 1:bits_per_symbol:2])
    return (re + 1j * im) / np.sqrt(ENERGY[bits_per_symbol])


def _tables():
    levels = np.zeros((MAX_DIM_BITS + 1, MAX_LEVELS), dtype=np.int64)
    valid = np.zeros((MAX_DIM_BITS + 1, MAX_LEVELS), dtype=bool)
    labels = np.zeros((MAX_DIM_BITS + 1, MAX_LEVELS, MAX_DIM_BITS), dtype=np.int64)
    for n in range(1, MAX_DIM_BITS + 1):
        count = 1 << n
        levels[n, :count] = np.arange(-(count - 1), count, 2)
        valid[n, :count] = True
        patterns = (np.arange(count)[:, None] >> np.arange(n)[None, :]) & 1
        index = (pam_value(patterns) + count - 1) // 2
        labels[n, index, :n] = patterns
    return levels, valid, labels


LEVELS, LEVEL_VALID, LABELS = _tables()

# Slicer thresholds -30 to 30; a grid of 2^n levels uses those with |t| <= 2^n - 2
THRESHOLDS = np.arange(-(MAX_LEVELS - 2), MAX_LEVELS - 1, 2, dtype=np.int64)


def level_index(value, nb):
    """Index of an odd-integer level within the grid of nb bits per dimension."""
    return (value + (1 << nb) - 1) // 2


def symbol_bits(re, im, nb):
    """NR bit labels (..., 2 * MAX_DIM_BITS) of odd-integer symbol parts.

    Bit 2k + d holds label bit k of dimension d (0 real, 1 imaginary).
    """
    out = np.zeros(np.shape(re) + (2 * MAX_DIM_BITS,), dtype=np.int64)
    out[..., 0::2] = LABELS[nb, level_index(re, nb)]
    out[..., 1::2] = LABELS[nb, level_index(im, nb)]
    return out
