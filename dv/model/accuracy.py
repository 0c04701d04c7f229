#!/usr/bin/env python3
"""Mean absolute LLR error of the fixed-point datapath against the same algorithm in floating point.

Prior mixes repeat a mix with consistent Gaussian priors on the sent bits and
compare the extrinsic output.
"""

import argparse
import os
import sys

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import multiprocessing  # noqa: E402

import numpy as np  # noqa: E402

import arith  # noqa: E402
import datapath as dp  # noqa: E402
import priors  # noqa: E402
import stimulus as st  # noqa: E402

TARGET = 0.02
COUNT = 4000

# name: receive antennas, mode, bits per symbol of each layer, SNR (dB), wanted layer, samples
# The 1024-QAM grids are centred on the SNR of BER 1e-2 (35.8 dB at 2x2, 32.5 dB at 4x4), the
# rank-1 grid at eight antennas lies 4 dB below the four-antenna one for the combining gain, and
# saturated cases drive the received samples eight times past full scale.
CASES = {
    "16qam-4x4": (4, dp.SU, [4, 4, 4, 4], (11, 13, 15), 0, None),
    "256qam-2x2": (2, dp.SU, [8, 8], (28, 30, 32), 0, None),
    "qpsk-4x4": (4, dp.SU, [2, 2, 2, 2], (4, 6), 0, None),
    "64qam-4x4-mixed": (4, dp.SU, [6, 4, 8, 2], (20, 24), 0, None),
    "mu-64qam-4x3": (4, dp.MU, [6, 6, 6], (18, 22), 1, None),
    "rank1-256qam": (4, dp.SU, [8], (16, 20), 0, None),
    "sfbc-64qam": (2, dp.SFBC, [6, 6], (16, 20), 0, None),
    "qpsk-1024qam-2x2": (2, dp.SU, [2, 10], (30, 36, 42), 0, None),
    "qpsk-1024qam-4x4": (4, dp.SU, [10, 2, 2, 2], (30, 36), 0, None),
    "mu-1024qam-qpsk-2x2": (2, dp.MU, [2, 10], (30, 36, 42), 1, None),
    "mu-1024qam-qpsk-4x4": (4, dp.MU, [10, 2, 2, 2], (30, 36), 0, None),
    "1024qam-2x2": (2, dp.SU, [10, 10], (34, 36, 38), 0, None),
    "1024qam-4x4": (4, dp.SU, [10, 10, 10, 10], (30, 32, 34), 0, None),
    "rank1-1024qam": (4, dp.SU, [10], (24, 30), 0, None),
    "sfbc-1024qam": (2, dp.SFBC, [10, 10], (30, 36), 0, None),
    "tiny-noise-1024qam-2x2": (2, dp.SU, [10, 10], (55, 70), 0, None),
    "saturated-1024qam-2x2": (2, dp.SU, [10, 10], (55,), 0, "saturated"),
    "saturated-256qam-2x2": (2, dp.SU, [8, 8], (55,), 0, "saturated"),
    "saturated-mixed-4x4": (4, dp.SU, [2, 10, 8, 10], (55,), 0, "saturated"),
    "16qam-8x4": (8, dp.SU, [4, 4, 4, 4], (4, 6, 8), 0, None),
    "1024qam-8x4": (8, dp.SU, [10, 10, 10, 10], (22, 24, 26), 0, None),
    "64qam-8x4-mixed": (8, dp.SU, [6, 4, 8, 2], (12, 16), 0, None),
    "qpsk-1024qam-8x4": (8, dp.SU, [10, 2, 2, 2], (20, 26), 0, None),
    "mu-64qam-qpsk-8x4": (8, dp.MU, [2, 6, 2, 2], (10, 14), 1, None),
    "mu-1024qam-qpsk-8x4": (8, dp.MU, [10, 2, 2, 2], (20, 26), 0, None),
    "rank1-1024qam-8x1": (8, dp.SU, [10], (20, 26), 0, None),
    "sfbc-64qam-8x2": (8, dp.SFBC, [6, 6], (8, 12), 0, None),
    "sfbc-1024qam-8x2": (8, dp.SFBC, [10, 10], (20, 26), 0, None),
    "saturated-1024qam-8x2": (8, dp.SU, [10, 10], (55,), 0, "saturated"),
    "saturated-mixed-8x4": (8, dp.SU, [2, 10, 8, 10], (55,), 0, "saturated"),
    "mu-1024qam-qpsk-4x4-6db": (4, dp.MU, [10, 2, 2, 2], (30, 36), 0, None),
    "mu-1024qam-qpsk-4x4-12db": (4, dp.MU, [10, 2, 2, 2], (30, 36), 0, None),
    "16qam-4x3": (4, dp.SU, [4, 4, 4], (10, 14), 0, None),
    "mu-64qam-4x4-w0": (4, dp.MU, [6, 6, 6, 6], (20, 24), 0, None),
    "mu-64qam-4x4-w1": (4, dp.MU, [6, 6, 6, 6], (20, 24), 1, None),
    "mu-64qam-4x4-w2": (4, dp.MU, [6, 6, 6, 6], (20, 24), 2, None),
    "mu-64qam-4x4-w3": (4, dp.MU, [6, 6, 6, 6], (20, 24), 3, None),
}

# Prior mixes: the mix they repeat and the mutual information of the priors
PRIOR_MIXES = {
    "16qam-4x4": 0.5, "16qam-4x3": 0.5, "256qam-2x2": 0.5, "64qam-4x4-mixed": 0.5,
    "rank1-256qam": 0.5, "rank1-1024qam": 0.5, "mu-64qam-4x3": 0.5,
    "mu-64qam-4x4-w0": 0.5, "mu-64qam-4x4-w1": 0.5, "mu-64qam-4x4-w2": 0.5, "mu-64qam-4x4-w3": 0.5,
    "sfbc-64qam": 0.5, "sfbc-1024qam": 0.5, "1024qam-2x2": 0.5, "1024qam-4x4": 0.5,
    "mu-1024qam-qpsk-4x4": 0.5, "mu-1024qam-qpsk-4x4-12db": 0.5, "saturated-mixed-4x4": 0.5,
    "16qam-8x4": 0.5, "1024qam-8x4": 0.5, "mu-1024qam-qpsk-8x4": 0.5, "sfbc-64qam-8x2": 0.5,
    "rank1-1024qam-8x1": 0.5,
}
PRIOR_SUFFIX = "+priors"
SATURATION = 8

# Multi-user mixes whose wanted layer arrives this many dB below its interferers; their SNR is
# the wanted layer's own
WANTED_BELOW = {"mu-1024qam-qpsk-4x4-6db": 6, "mu-1024qam-qpsk-4x4-12db": 12}


def make_job(mode, mods, wanted, antennas):
    codes = [q // 2 - 1 for q in mods]
    rank = len(mods)
    return dp.Job(mode=mode, rank=rank, wanted=wanted, ant8=antennas == dp.ANT_N,
                  mods=tuple(codes + [codes[0]] * (4 - rank)))


def saturate(y):
    return np.clip(y * SATURATION, -st.SAMPLE_MAX - 1, st.SAMPLE_MAX)


def sfbc_stimulus(rng, antennas, q, n0, bits=None):
    """Alamouti pairs on one channel, even REs at 0, 2, ... and odd REs after each.

    bits, when given, receives each RE's sent bits (x1 on the even RE, x2 on the odd).
    """
    batch = st.rayleigh_batch(rng, COUNT // 2, antennas, [q, q])
    noise = (rng.standard_normal((COUNT // 2, 2, antennas))
             + 1j * rng.standard_normal((COUNT // 2, 2, antennas))) / np.sqrt(2.0)
    h0, h1 = batch.h[:, :, 0], batch.h[:, :, 1]
    x1, x2 = batch.x[:, 0, None], batch.x[:, 1, None]
    even = h0 * x1 - h1 * np.conj(x2) + np.sqrt(n0) * noise[:, 0]
    odd = h0 * x2 + h1 * np.conj(x1) + np.sqrt(n0) * noise[:, 1]
    scale = (st.SAMPLE_MAX + 1) / (st.HEADROOM * np.sqrt(2 + n0))
    width = max(antennas, dp.BEAT_ANT_N)
    y = np.zeros((COUNT, width), dtype=complex)
    y[0::2, :antennas] = even * scale
    y[1::2, :antennas] = odd * scale
    h = np.zeros((COUNT, 4, width), dtype=complex)
    h[:, :2, :antennas] = np.repeat(np.swapaxes(batch.h, 1, 2), 2, axis=0) * scale
    m, e = st.nvi_fields(np.full(COUNT, 1.0 / (scale * scale * n0)))
    if bits is not None:
        bits.append(np.zeros((COUNT, q), dtype=np.int64))
        bits[0][0::2], bits[0][1::2] = batch.bits[:, 0, :q], batch.bits[:, 1, :q]
    return st.to_int16(st.pairs(h)), st.to_int16(st.pairs(y)), m, e


def run_point(task):
    """One SNR point of a mix. Both runs see the same 16-bit inputs and priors, so only the
    datapath's own rounding differs."""
    name, snr, seed = task
    mix = name.removesuffix(PRIOR_SUFFIX)
    antennas, mode, mods, grid, wanted, samples = CASES[mix]
    job = make_job(mode, mods, wanted, antennas)
    rng = np.random.default_rng([seed, snr])
    gain = 10.0 ** (-WANTED_BELOW.get(mix, 0) / 20.0)
    n0 = 10.0 ** (-snr / 10.0) * gain * gain
    if mode == dp.SFBC:
        sent = []
        h, y, m, e = sfbc_stimulus(rng, antennas, mods[0], n0, sent)
        bits = sent[0]
    else:
        batch = st.rayleigh_batch(rng, COUNT, antennas, mods)
        batch.h[:, :, wanted] *= gain
        q = st.quantize(batch, n0, antennas=max(antennas, dp.BEAT_ANT_N))
        h, y, m, e = q.h, q.y, q.nvi_m, q.nvi_e
        layers = [wanted] if mode == dp.MU else range(len(mods))
        bits = np.concatenate([batch.bits[:, l, :mods[l]] for l in layers], axis=1)
    if samples == "saturated":
        y = saturate(y)
    prior = None
    if name != mix:
        job.apr = True
        prior = priors.gaussian_priors(rng, bits, PRIOR_MIXES[mix])
    fixed, _ = priors.detect(job, h, y, m, e, prior, arith.FIXED)
    real, _ = priors.detect(job, h, y, m, e, prior, arith.REAL)
    error = np.mean(np.abs(fixed - real)) / job.llr_clip
    clipped = np.mean(np.abs(fixed) == job.llr_clip)
    signs = np.mean(np.sign(fixed) != np.sign(real))
    return snr, error, clipped, signs, np.mean(np.abs(real))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    every = list(CASES) + [name + PRIOR_SUFFIX for name in PRIOR_MIXES]
    parser.add_argument("cases", nargs="*", default=every,
                        help="mixes, every one by default; NAME" + PRIOR_SUFFIX + " is a prior mix")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or os.cpu_count()),
                        help="worker processes, JOBS from the environment by default")
    args = parser.parse_args()
    for name in args.cases:
        if name.removesuffix(PRIOR_SUFFIX) not in CASES or (
                name.endswith(PRIOR_SUFFIX) and name.removesuffix(PRIOR_SUFFIX) not in PRIOR_MIXES):
            parser.error(f"no mix {name}")

    tasks = [(name, snr, args.seed) for name in args.cases
             for snr in CASES[name.removesuffix(PRIOR_SUFFIX)][3]]
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        results = pool.map(run_point, tasks)

    worst = {}
    print(f"{COUNT} REs per point, LLR scale 1.0, clip 127, priors at the stated mutual information")
    print(f"{'case':34} {'SNR dB':>6} {'mean |error|':>12} {'of clip':>8} {'clipped':>8} "
          f"{'sign flips':>10} {'mean |LLR|':>10}")
    for (name, _, _), (snr, error, clipped, signs, mean) in zip(tasks, results):
        worst[name] = max(worst.get(name, 0.0), error)
        print(f"{name:34} {snr:6d} {error * 127:12.3f} {100 * error:7.2f}% {100 * clipped:7.1f}% "
              f"{100 * signs:9.3f}% {mean:10.1f}")
    print(f"Largest mean |error| per case, target {100 * TARGET:.0f}% of the clip")
    for name, error in worst.items():
        verdict = "meets" if error <= TARGET else "misses"
        print(f"  {name:34} {100 * error:5.2f}%  {verdict}")
    missed = [name for name, error in worst.items() if error > TARGET]
    print(f"{len(worst) - len(missed)} of {len(worst)} cases meet the target")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
