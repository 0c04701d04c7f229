"""Exact max-log LLRs, and max-log MAP with priors, by exhaustive search over every transmitted vector."""

import itertools

import numpy as np

import constellation as cst

# Metric block per chunk of REs, in elements. Blocks that fit in the cache run faster, and
# 2x2 1024-QAM (2^20 hypotheses per RE) goes one RE at a time.
BLOCK_ELEMENTS = 1 << 20
BIT_N = 2 * cst.MAX_DIM_BITS


def _group_hypotheses(constellations):
    """All symbol vectors of a group of layers, (M, layers) complex."""
    if not constellations:
        return np.zeros((1, 0), dtype=complex)
    return np.array(list(itertools.product(*[c.points for c in constellations])))


def _as_real(v):
    return np.concatenate([v.real, v.imag], axis=-1)


def maxlog_llr(h, y, n0, constellations):
    """Max-log LLRs (B, r, BIT_N) and ML decision bits, positive LLR for bit 0.

    h is the complex channel (B, Nr, r), y the received vectors (B, Nr) and
    n0 the noise variance (B,). constellations holds one Constellation per
    layer (unit-energy points and their bit labels).
    """
    post, _, bits = maxlog_map(h, y, n0, constellations)
    return post, bits


def symbol_penalties(prior, const):
    """Penalty (B, M) of every point: the sum of |prior| over its bits against the prior's sign."""
    q = const.labels.shape[1]
    p = prior[:, :q]
    hard = (p < 0).astype(np.int64)
    return np.sum(np.abs(p)[:, None, :] * (const.labels[None] != hard[:, None, :]), axis=2)


def maxlog_map(h, y, n0, constellations, prior=None):
    """A posteriori and extrinsic max-log LLRs (B, r, BIT_N) and MAP decision bits.

    The cost of a vector x is |y - H x|^2 / n0 plus, for every bit whose value
    differs from the sign of its prior, the prior's magnitude. prior (B, r, BIT_N)
    is in the units of the LLRs, positive for bit 0, or None for no priors. The
    extrinsic value is the a posteriori value minus the prior.
    """
    batch, _, rank = h.shape
    split = (rank + 1) // 2
    first = _group_hypotheses(constellations[:split])
    second = _group_hypotheses(constellations[split:])
    sizes = [len(c.points) for c in constellations]
    llr = np.full((batch, rank, BIT_N), np.nan)
    bits = np.zeros((batch, rank, BIT_N), dtype=np.int64)
    step = max(1, BLOCK_ELEMENTS // (len(first) * len(second)))

    for start in range(0, batch, step):
        stop = min(batch, start + step)
        hb = h[start:stop]

        # ||y - H1 x1 - H2 x2||^2 = ||u||^2 + ||v||^2 - 2 u.v, built in place
        u = _as_real(y[start:stop, None, :] - np.einsum("bnk,mk->bmn", hb[:, :, :split], first))
        v = _as_real(np.einsum("bnk,mk->bmn", hb[:, :, split:], second))
        metric = np.matmul(u, np.swapaxes(v, 1, 2))
        metric *= -2.0
        metric += np.sum(u * u, axis=-1)[:, :, None]
        metric += np.sum(v * v, axis=-1)[:, None, :]
        metric = metric.reshape((stop - start,) + tuple(sizes))
        metric /= n0[start:stop].reshape((-1,) + (1,) * rank)
        if prior is not None:
            for layer, const in enumerate(constellations):
                shape = [stop - start] + [1] * rank
                shape[layer + 1] = sizes[layer]
                metric += symbol_penalties(prior[start:stop, layer], const).reshape(shape)

        # per-layer symbol minima, then per-bit minima
        for layer, const in enumerate(constellations):
            others = tuple(a + 1 for a in range(rank) if a != layer)
            per_symbol = np.min(metric, axis=others)
            q = const.labels.shape[1]
            for bit in range(q):
                one = const.labels[:, bit] == 1
                llr[start:stop, layer, bit] = (np.min(per_symbol[:, one], axis=1)
                                               - np.min(per_symbol[:, ~one], axis=1))
            bits[start:stop, layer, :q] = const.labels[np.argmin(per_symbol, axis=1)]

    if prior is None:
        return llr, llr, bits
    prior = np.asarray(prior, dtype=np.float64)
    return llr, llr - np.where(np.isnan(llr), 0.0, prior[:, :rank]), bits
