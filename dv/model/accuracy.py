#!/usr/bin/env python3
"""Mean absolute LLR error of the fixed-point datapath against the same algorithm in floating point."""

import argparse
import sys

import numpy as np

import arith
import datapath as dp
import stimulus as st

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
}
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


def sfbc_stimulus(rng, antennas, q, n0):
    """Alamouti pairs on one channel, even REs at 0, 2, ... and odd REs after each."""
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
    return st.to_int16(st.pairs(h)), st.to_int16(st.pairs(y)), m, e


def llrs(job, h, y, nvi_m, nvi_e, ar):
    rec = dp.factorize(job, h, nvi_m, nvi_e, ar)
    sb = dp.rotate(job, rec, y, ar)
    if job.mode != dp.SFBC:
        return dp.detect_job(job, sb, ar)
    even, odd = sb.take(np.arange(0, COUNT, 2)), sb.take(np.arange(1, COUNT, 2))
    x1, x2 = dp.detect_job(job, even, ar, odd)
    return np.concatenate([x1, x2], axis=1)


def run_case(name, seed):
    # both runs see the same 16-bit inputs, so only the datapath's own rounding differs
    antennas, mode, mods, grid, wanted, samples = CASES[name]
    job = make_job(mode, mods, wanted, antennas)
    rows = []
    for snr in grid:
        rng = np.random.default_rng([seed, snr])
        gain = 10.0 ** (-WANTED_BELOW.get(name, 0) / 20.0)
        n0 = 10.0 ** (-snr / 10.0) * gain * gain
        if mode == dp.SFBC:
            h, y, m, e = sfbc_stimulus(rng, antennas, mods[0], n0)
        else:
            batch = st.rayleigh_batch(rng, COUNT, antennas, mods)
            batch.h[:, :, wanted] *= gain
            q = st.quantize(batch, n0, antennas=max(antennas, dp.BEAT_ANT_N))
            h, y, m, e = q.h, q.y, q.nvi_m, q.nvi_e
        if samples == "saturated":
            y = saturate(y)
        fixed = llrs(job, h, y, m, e, arith.FIXED)
        real = llrs(job, h, y, m, e, arith.REAL)
        error = np.mean(np.abs(fixed - real)) / job.llr_clip
        clipped = np.mean(np.abs(fixed) == job.llr_clip)
        signs = np.mean(np.sign(fixed) != np.sign(real))
        rows.append((snr, error, clipped, signs, np.mean(np.abs(real))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", default=list(CASES))
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    worst = {}
    print(f"{COUNT} REs per point, LLR scale 1.0, clip 127")
    print(f"{'case':24} {'SNR dB':>6} {'mean |error|':>12} {'of clip':>8} {'clipped':>8} "
          f"{'sign flips':>10} {'mean |LLR|':>10}")
    for name in args.cases:
        for snr, error, clipped, signs, mean in run_case(name, args.seed):
            worst[name] = max(worst.get(name, 0.0), error)
            print(f"{name:24} {snr:6d} {error * 127:12.3f} {100 * error:7.2f}% {100 * clipped:7.1f}% "
                  f"{100 * signs:9.3f}% {mean:10.1f}")
    print(f"Largest mean |error| per case, target {100 * TARGET:.0f}% of the clip")
    for name, error in worst.items():
        verdict = "meets" if error <= TARGET else "misses"
        print(f"  {name:24} {100 * error:5.2f}%  {verdict}")
    missed = [name for name, error in worst.items() if error > TARGET]
    print(f"{len(worst) - len(missed)} of {len(worst)} cases meet the target")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
