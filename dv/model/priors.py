"""Prior jobs end to end: Gaussian priors, the datapath with priors and exact max-log MAP."""

import numpy as np

import datapath as dp
import maxlog_ml

# Gauss-Hermite nodes for the J function, exact enough for the bisection below
_NODES, _WEIGHTS = np.polynomial.hermite_e.hermegauss(80)


def mutual_information(mu):
    """J: the information between a bit and a consistent Gaussian LLR of mean mu, variance 2 mu."""
    if mu <= 0:
        return 0.0
    llr = mu + np.sqrt(2.0 * mu) * _NODES
    return 1.0 - float(np.sum(_WEIGHTS * np.logaddexp(0.0, -llr)) / np.sqrt(2.0 * np.pi) / np.log(2.0))


def mean_for(mi):
    """Inverse J by bisection, the LLR mean mu that carries mi bits of information."""
    low, high = 0.0, 400.0
    for _ in range(60):
        mid = (low + high) / 2
        low, high = (mid, high) if mutual_information(mid) < mi else (low, mid)
    return (low + high) / 2


def gaussian_priors(rng, bits, mi):
    """Prior bytes for sent bits (..., n): L = mu (1 - 2b) + N(0, 2 mu) rounded at LLR scale 1.0."""
    mu = mean_for(mi)
    llr = mu * (1 - 2 * np.asarray(bits)) + np.sqrt(2.0 * mu) * rng.standard_normal(np.shape(bits))
    return np.clip(np.rint(llr), -127, 127).astype(np.int64)


def detect(job, h, y, nvi_m, nvi_e, prior, ar):
    """LLRs and decision bits (B, n) in LLR group order, priors (B, n) or None.

    SFBC REs come in pairs, even RE first, and share their channel group.
    """
    rec = dp.factorize(job, h, nvi_m, nvi_e, ar)
    sb = dp.rotate(job, rec, y, ar)
    if prior is not None:
        sb = dp.attach_priors(job, sb, prior, ar)
    if job.mode != dp.SFBC:
        return dp.detect_job_bits(job, sb, ar)
    count = len(y)
    even, odd = sb.take(np.arange(0, count, 2)), sb.take(np.arange(1, count, 2))
    (x1, x2), (d1, d2) = dp.detect_job_bits(job, even, ar, odd)
    llr = np.zeros((count, x1.shape[1]), dtype=x1.dtype)
    dec = np.zeros((count, x1.shape[1]), dtype=np.int64)
    llr[0::2], llr[1::2] = x1, x2
    dec[0::2], dec[1::2] = d1, d2
    return llr, dec


def layer_bits(job):
    """(layer, bit) of each LLR of a group, in group order."""
    if job.mode == dp.MU:
        layers = [job.wanted]
    elif job.mode == dp.SFBC:
        layers = [0]
    else:
        layers = range(job.rank)
    return [(layer, bit) for layer in layers for bit in range(int(dp.qm(job.mods[layer])))]


def exact_map(job, h, y, n0, constellations, prior):
    """Exact max-log MAP of single-user and multi-user jobs in output LLR units.

    h (B, Nr, rank) complex and n0 (B,) describe the channel as the stimulus drew
    it, prior (B, n) holds the job's prior bytes in group order. Returns the
    a posteriori and extrinsic values and the decision bits, each (B, n).
    """
    scale = job.llr_scale / 256.0
    order = layer_bits(job)
    nat = np.zeros((len(y), h.shape[2], dp.BIT_N))
    for index, (layer, bit) in enumerate(order):
        nat[:, layer, bit] = prior[:, index] / scale
    post, ext, bits = maxlog_ml.maxlog_map(h, y, n0, constellations, nat)
    pick = tuple(np.array(order).T)
    return post[:, pick[0], pick[1]] * scale, ext[:, pick[0], pick[1]] * scale, bits[:, pick[0], pick[1]]
