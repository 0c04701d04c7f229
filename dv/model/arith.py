"""Arithmetic used by the detection stages.

Every rounding point of the datapath goes through one of these methods, tagged
with the quantity it produces, so the fixed-point arithmetic of the
specification can replace the floating-point one without touching the stages.
Complex values are pairs on the last axis (real, imaginary).
"""

import numpy as np


class FloatArith:
    dtype = np.float64
    metric_max = np.inf

    def load(self, tag, x):
        return np.asarray(x, dtype=self.dtype)

    def mul(self, tag, a, b):
        return a * b

    def add(self, tag, a, b):
        return a + b

    def sub(self, tag, a, b):
        return a - b

    def square(self, tag, a):
        return a * a

    def sum(self, tag, a, axis):
        return np.sum(a, axis=axis)

    def inv_sqrt(self, tag, x):
        out = np.zeros_like(x)
        positive = x > 0
        out[positive] = 1.0 / np.sqrt(x[positive])
        return out

    def pam_mul(self, tag, r, s):
        # PAM levels are odd integers, so this product is exact in hardware
        return r * s

    def llr(self, tag, diff, inv_n0):
        return diff * inv_n0

    # complex pairs

    def cmul(self, tag, a, b):
        re = self.sub(tag, self.mul(tag, a[..., 0], b[..., 0]),
                      self.mul(tag, a[..., 1], b[..., 1]))
        im = self.add(tag, self.mul(tag, a[..., 0], b[..., 1]),
                      self.mul(tag, a[..., 1], b[..., 0]))
        return np.stack([re, im], axis=-1)

    def cmul_conj(self, tag, a, b):
        """conj(a) * b."""
        re = self.add(tag, self.mul(tag, a[..., 0], b[..., 0]),
                      self.mul(tag, a[..., 1], b[..., 1]))
        im = self.sub(tag, self.mul(tag, a[..., 0], b[..., 1]),
                      self.mul(tag, a[..., 1], b[..., 0]))
        return np.stack([re, im], axis=-1)

    def cpam_mul(self, tag, r, s):
        """Complex coefficient r times an odd-integer symbol pair s."""
        re = self.sub(tag, self.pam_mul(tag, r[..., 0], s[..., 0]),
                      self.pam_mul(tag, r[..., 1], s[..., 1]))
        im = self.add(tag, self.pam_mul(tag, r[..., 0], s[..., 1]),
                      self.pam_mul(tag, r[..., 1], s[..., 0]))
        return np.stack([re, im], axis=-1)

    def norm2(self, tag, v, axis):
        """Sum of |v|^2 over the given axis of a pair array."""
        return self.sum(tag, self.add(tag, self.square(tag, v[..., 0]),
                                      self.square(tag, v[..., 1])), axis)


FLOAT = FloatArith()


# Arithmetic of the specification's datapath (doc/detection.rst), in two forms.
# Stages written against these methods run bit-exact on int64 arrays with
# FixedArith and as the same algorithm without rounding or saturation with
# RealArith.

MET_BITS = 28
MET_MAX = (1 << MET_BITS) - 1
DIST_SAT_BITS = 21

# The PED shift of a group puts one output LLR unit between 2^PSH_K and
# 2^(PSH_K + 1) metric units, within 0 to PSH_MAX.
PSH_K = 2
PSH_MAX = 31
LLR_T_BASE = 26

# Prior conversion weight Y 2^-u, Y with RECIP_FRAC fraction bits, capped at
# 2^WEIGHT_CAP_E metric units per LLR unit
PRIOR_MAX = 127
PEN_BITS = 14
RECIP_FRAC = 14
WEIGHT_CAP_E = 7


def _seed_table():
    # round half up of 2^14 / sqrt((i + 0.5) / 64) = 2^17 / sqrt(i + 0.5)
    table = np.zeros(64, dtype=np.int64)
    for i in range(16, 64):
        value = (1 << 17) / np.sqrt(i + 0.5)
        table[i] = int(np.floor(value + 0.5))
    return table


SEED = _seed_table()


def _recip_table():
    # round half up of 2^21 / (64 + i + 0.5), the reciprocal at the middle of each interval
    i = np.arange(64)
    return np.floor((1 << 21) / (64 + i + 0.5) + 0.5).astype(np.int64)


RECIP_SEED = _recip_table()


def msb(x):
    """floor(log2(x)) for x > 0, exact for integers below 2^53; 0 elsewhere."""
    x = np.asarray(x)
    _, exponent = np.frexp(np.where(x > 0, x, 1).astype(np.float64))
    return np.where(x > 0, exponent - 1, 0).astype(np.int64)


class FixedArith:
    dtype = np.int64

    def zeros(self, shape):
        return np.zeros(shape, dtype=np.int64)

    def rnd(self, x, s):
        s = np.asarray(s, dtype=np.int64)
        half = np.where(s > 0, np.left_shift(1, np.maximum(s - 1, 0)), 0)
        return (x + half) >> s

    def sat(self, x, bits):
        return np.clip(x, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)

    def ssat(self, x, bits):
        return np.clip(x, -((1 << (bits - 1)) - 1), (1 << (bits - 1)) - 1)

    def shr(self, x, s):
        return np.asarray(x, dtype=np.int64) >> s

    def isqrt(self, n):
        """Y (14 fraction bits) and exponent e of the inverse square root, n >= 0."""
        n = np.asarray(n, dtype=np.int64)
        e = np.where(n > 0, msb(n) // 2, 0)
        if np.any(e > 15):
            raise ValueError("a column norm of 2^32 or more is outside the inverse square root")
        shift = 28 - 2 * e
        big = np.where(shift >= 0, n << np.maximum(shift, 0), n >> np.maximum(-shift, 0))
        index = np.clip(big >> 24, 16, 63)
        y = SEED[index]
        upper = big >> 14
        for _ in range(2):
            p = (y * y) >> 14
            w = (p * upper) >> 16
            t = np.maximum(0, 49152 - w)
            y = (y * t) >> 15
        return np.where(n > 0, y, 0), e

    def ped(self, d, shift):
        d = self.ssat(d, DIST_SAT_BITS)
        return np.minimum((d * d) >> shift, MET_MAX)

    def madd(self, a, b):
        return np.minimum(a + b, MET_MAX)

    def gain(self, nvi_m, scale):
        return np.minimum(65535, self.rnd(np.asarray(nvi_m, dtype=np.int64) * scale, 16))

    def llr_magnitude(self, delta, gain, t, clip, floor=1):
        """min(clip, max(floor, v)) with v = rnd(delta G, T), or delta G 2^-T for T <= 0."""
        prod = np.asarray(delta, dtype=np.int64) * gain
        t = np.broadcast_to(np.asarray(t, dtype=np.int64), prod.shape)
        down = self.rnd(prod, np.maximum(t, 0))
        # anything at 2^7 or above clips, so the left shift is bounded first
        up = np.where(prod >= (1 << 7), 1 << 7, prod << np.clip(-t, 0, 40))
        v = np.where(t >= 1, down, up)
        return np.minimum(clip, np.maximum(floor, v))

    def weight(self, gain, t):
        """Conversion weight (Y, u) of a group, Y 2^-u metric units per LLR unit."""
        gain = np.asarray(gain, dtype=np.int64)
        top = msb(gain)
        norm = np.where(gain > 0, gain << np.maximum(15 - top, 0), 1 << 15)
        y0 = RECIP_SEED[(norm >> 9) - 64]
        step = (norm * y0) >> 16
        y = (y0 * ((1 << 15) - step)) >> RECIP_FRAC
        e = np.asarray(t, dtype=np.int64) - top - 1
        cap = (gain == 0) | (e >= WEIGHT_CAP_E)
        wy = np.where(cap, 1 << RECIP_FRAC, y)
        wsh = np.where(cap, WEIGHT_CAP_E, np.minimum(PSH_MAX, RECIP_FRAC - e))
        return wy.astype(np.int64), wsh.astype(np.int64)

    def penalty(self, prior, wy, wsh):
        """Converted prior rnd(min(|a|, 127) Y, u) of prior bytes a."""
        magnitude = np.minimum(np.abs(np.asarray(prior, dtype=np.int64)), PRIOR_MAX)
        return self.rnd(magnitude * wy, wsh)


class RealArith:
    dtype = np.float64

    def zeros(self, shape):
        return np.zeros(shape, dtype=np.float64)

    def rnd(self, x, s):
        return x / np.power(2.0, s)

    def sat(self, x, bits):
        return x

    def ssat(self, x, bits):
        return x

    def shr(self, x, s):
        return x / np.power(2.0, s)

    def isqrt(self, n):
        n = np.asarray(n, dtype=np.float64)
        e = np.where(n > 0, msb(np.floor(n)) // 2, 0)
        y = np.zeros_like(n)
        positive = n > 0
        y[positive] = np.power(2.0, 15 + e[positive]) / np.sqrt(n[positive])
        return y, e

    def ped(self, d, shift):
        return d * d / np.power(2.0, shift)

    def madd(self, a, b):
        return a + b

    def gain(self, nvi_m, scale):
        return np.minimum(65535.0, np.asarray(nvi_m, dtype=np.float64) * scale / 65536.0)

    def llr_magnitude(self, delta, gain, t, clip, floor=1):
        return np.minimum(clip, delta * gain * np.power(2.0, -np.asarray(t, dtype=np.float64)))

    def weight(self, gain, t):
        """The exact weight 2^T / G with the same cap, as (W, 0)."""
        gain = np.asarray(gain, dtype=np.float64)
        w = np.power(2.0, np.asarray(t, dtype=np.float64)) / np.where(gain > 0, gain, 1.0)
        w = np.where(gain > 0, np.minimum(w, 2.0 ** WEIGHT_CAP_E), 2.0 ** WEIGHT_CAP_E)
        return w, np.zeros(np.shape(w), dtype=np.int64)

    def penalty(self, prior, wy, wsh):
        return np.minimum(np.abs(np.asarray(prior, dtype=np.float64)), PRIOR_MAX) * wy


FIXED = FixedArith()
REAL = RealArith()


def ped_shift(nvi_m, scale, nvi_e, gsh):
    """PED shift s of a group from its noise weight, the job's LLR scale and g.

    The floating-point run takes the same shift, which the LLR shift T cancels.
    """
    gain = FIXED.gain(nvi_m, scale)
    s = np.asarray(nvi_e, dtype=np.int64) + LLR_T_BASE - 2 * np.asarray(gsh, dtype=np.int64) \
        - msb(gain) - 1 - PSH_K
    return np.where(gain > 0, np.clip(s, 0, PSH_MAX), PSH_MAX).astype(np.int64)
