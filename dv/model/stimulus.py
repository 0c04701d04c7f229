"""Stimulus: NR-mapped symbols, i.i.d. Rayleigh channels and complex Gaussian noise."""

from dataclasses import dataclass

import numpy as np
from py3gpp import nrSymbolModulate

import constellation as cst

BIT_N = 2 * cst.MAX_DIM_BITS


@dataclass
class Constellation:
    points: np.ndarray  # (2^q,) unit-energy complex points
    labels: np.ndarray  # (2^q, q) NR bit labels of each point


def nr_modulate(bits, bits_per_symbol):
    """Map bits (..., q) to unit-energy symbols (...) with the NR mapper.

    py3gpp has no 1024-QAM, so that order goes through the model's own mapper.
    """
    if bits_per_symbol not in cst.PY3GPP_BITS:
        return cst.nr_map(bits, bits_per_symbol)
    flat = np.asarray(bits, dtype=np.int64).reshape(-1)
    symbols = np.asarray(nrSymbolModulate(flat, cst.NAME[bits_per_symbol]))
    return symbols.reshape(np.shape(bits)[:-1])


def nr_constellation(bits_per_symbol):
    count = 1 << bits_per_symbol
    labels = (np.arange(count)[:, None] >> np.arange(bits_per_symbol)[None, :]) & 1
    return Constellation(points=nr_modulate(labels, bits_per_symbol), labels=labels)


def pairs(x):
    """Complex array to real pairs on a new last axis."""
    return np.stack([x.real, x.imag], axis=-1)


@dataclass
class Batch:
    bits: np.ndarray   # (B, r, BIT_N), zero past each layer's bits
    h: np.ndarray      # (B, Nr, r) complex
    x: np.ndarray      # (B, r) complex unit-energy symbols
    noise: np.ndarray  # (B, Nr) complex, unit variance

    def received(self, n0):
        return np.einsum("bnk,bk->bn", self.h, self.x) + np.sqrt(np.asarray(n0))[..., None] * self.noise


def rayleigh_batch(rng, count, antennas, mods):
    """Random bits, channels and unit-variance noise for count REs."""
    rank = len(mods)
    bits = np.zeros((count, rank, BIT_N), dtype=np.int64)
    x = np.zeros((count, rank), dtype=complex)
    for layer, q in enumerate(mods):
        bits[:, layer, :q] = rng.integers(0, 2, size=(count, q))
        x[:, layer] = nr_modulate(bits[:, layer, :q], q)
    h = (rng.standard_normal((count, antennas, rank))
         + 1j * rng.standard_normal((count, antennas, rank))) / np.sqrt(2.0)
    noise = (rng.standard_normal((count, antennas))
             + 1j * rng.standard_normal((count, antennas))) / np.sqrt(2.0)
    return Batch(bits=bits, h=h, x=x, noise=noise)


# Block-level stimulus: 16-bit samples and channel estimates, inverse noise variance

SAMPLE_MAX = (1 << 15) - 1
HEADROOM = 4.0


@dataclass
class Quantized:
    h: np.ndarray      # (B, layer, antenna, 2) int, [layer][antenna] as lcw_grp_t
    y: np.ndarray      # (B, antenna, 2) int
    nvi_m: np.ndarray  # (B,)
    nvi_e: np.ndarray
    scale: float


def to_int16(x):
    return np.clip(np.rint(x), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)


def nvi_fields(inverse):
    """Normalized mantissa and exponent of an inverse noise variance per unit of |y|^2."""
    inverse = np.asarray(inverse, dtype=np.float64)
    _, exponent = np.frexp(inverse)
    e = np.clip(16 - exponent, 0, 63)
    m = np.clip(np.rint(inverse * np.power(2.0, e)), 0, 65535).astype(np.int64)
    return m, e.astype(np.int64)


def quantize(batch, n0, antennas=4, layers=4):
    """Scale a batch so that |y| has HEADROOM times its rms below full scale.

    The channel estimate is the true channel at the same scale, so that
    y = H x + noise holds in the integer units, and the inverse noise variance
    is 1 / (scale^2 n0).
    """
    count, nr, rank = batch.h.shape
    scale = (SAMPLE_MAX + 1) / (HEADROOM * np.sqrt(rank + n0))
    y = batch.received(n0) * scale
    h = np.zeros((count, layers, antennas), dtype=complex)
    h[:, :rank, :nr] = np.swapaxes(batch.h, 1, 2) * scale
    y_full = np.zeros((count, antennas), dtype=complex)
    y_full[:, :nr] = y
    h_pairs, y_pairs = pairs(h), pairs(y_full)
    m, e = nvi_fields(np.full(count, 1.0 / (scale * scale * n0)))
    return Quantized(h=to_int16(h_pairs), y=to_int16(y_pairs), nvi_m=m, nvi_e=e, scale=scale)
