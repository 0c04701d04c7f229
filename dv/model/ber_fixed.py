#!/usr/bin/env python3
"""BER of the fixed-point datapath from LLR signs against exact max-log ML, at BER 1e-2.

Prior cases draw consistent Gaussian priors at a mutual information with the
sent bits and compare the decisions (the signs of the a posteriori values) with
exact max-log MAP on the same priors. The target applies at 0.5 and the other
two are reported.
"""

import argparse
import math
import os
import sys
import time

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import multiprocessing  # noqa: E402

import numpy as np  # noqa: E402

import arith  # noqa: E402
import datapath as dp  # noqa: E402
import maxlog_ml  # noqa: E402
import priors  # noqa: E402
import stimulus as st  # noqa: E402
from ber import TARGET_BER, TARGET_GAP_DB, snr_at  # noqa: E402

CHUNK = 500

# case: receive antennas, bits per symbol of each layer, SNR grid (dB)
CASES = {
    "16qam-4x4": (4, [4, 4, 4, 4], range(9, 17)),
    "256qam-2x2": (2, [8, 8], range(26, 35)),
    "1024qam-2x2": (2, [10, 10], range(33, 40)),
    "16qam-8x4": (8, [4, 4, 4, 4], range(2, 11)),
}

# prior case: the case above it runs on, mutual information of the priors, SNR grid (dB)
PRIOR_CASES = {
    "16qam-4x4-mi25": ("16qam-4x4", 0.25, range(4, 16)),
    "16qam-4x4-mi50": ("16qam-4x4", 0.5, range(3, 15)),
    "16qam-4x4-mi75": ("16qam-4x4", 0.75, range(1, 14)),
    "256qam-2x2-mi25": ("256qam-2x2", 0.25, range(20, 34)),
    "256qam-2x2-mi50": ("256qam-2x2", 0.5, range(19, 33)),
    "256qam-2x2-mi75": ("256qam-2x2", 0.75, range(16, 32)),
}
REPORTED = ("16qam-4x4-mi25", "16qam-4x4-mi75", "256qam-2x2-mi25", "256qam-2x2-mi75")


def fixed_job(mods, antennas):
    codes = [q // 2 - 1 for q in mods]
    return dp.Job(mode=dp.SU, rank=len(mods), mods=tuple(codes + [0] * (4 - len(codes))),
                  ant8=antennas == dp.ANT_N)


def fixed_llrs(job, q):
    rec = dp.factorize(job, q.h, q.nvi_m, q.nvi_e, arith.FIXED)
    sb = dp.rotate(job, rec, q.y, arith.FIXED)
    return dp.detect_job(job, sb, arith.FIXED)


def sent(batch, mods):
    return np.concatenate([batch.bits[:, l, :q] for l, q in enumerate(mods)], axis=1)


def run_prior_chunk(case, seed, index):
    base, mi, grid = PRIOR_CASES[case]
    antennas, mods, _ = CASES[base]
    rng = np.random.default_rng([seed, index])
    batch = st.rayleigh_batch(rng, CHUNK, antennas, mods)
    consts = [st.nr_constellation(q) for q in mods]
    job = fixed_job(mods, antennas)
    job.apr = True
    bits = sent(batch, mods)
    prior = priors.gaussian_priors(rng, bits, mi)
    errors = np.zeros((len(grid), 2), dtype=np.int64)
    for i, snr in enumerate(grid):
        n0 = 10.0 ** (-snr / 10.0)
        quantized = st.quantize(batch, n0, antennas=max(antennas, dp.BEAT_ANT_N))
        post, _, _ = priors.exact_map(job, batch.h, batch.received(n0), np.full(CHUNK, n0), consts,
                                      prior)
        _, dec = priors.detect(job, quantized.h, quantized.y, quantized.nvi_m, quantized.nvi_e,
                               prior, arith.FIXED)
        errors[i, 0] = np.sum((post < 0) != bits)
        errors[i, 1] = np.sum(dec != bits)
    return errors


def run_chunk(task):
    case, seed, index = task
    if case in PRIOR_CASES:
        return run_prior_chunk(case, seed, index)
    antennas, mods, grid = CASES[case]
    rng = np.random.default_rng([seed, index])
    batch = st.rayleigh_batch(rng, CHUNK, antennas, mods)
    consts = [st.nr_constellation(q) for q in mods]
    job = fixed_job(mods, antennas)
    bits = sent(batch, mods)
    errors = np.zeros((len(grid), 2), dtype=np.int64)
    for i, snr in enumerate(grid):
        n0 = 10.0 ** (-snr / 10.0)
        quantized = st.quantize(batch, n0, antennas=max(antennas, dp.BEAT_ANT_N))
        llr, _ = maxlog_ml.maxlog_llr(batch.h, batch.received(n0), np.full(CHUNK, n0), consts)
        ml = np.concatenate([llr[:, l, :q] for l, q in enumerate(mods)], axis=1)
        errors[i, 0] = np.sum((ml < 0) != bits)
        errors[i, 1] = np.sum((fixed_llrs(job, quantized) < 0) != bits)
    return errors


def measure(case, errors_wanted, seed, jobs):
    if case in PRIOR_CASES:
        base, _, grid = PRIOR_CASES[case]
        antennas, mods, _ = CASES[base]
    else:
        antennas, mods, grid = CASES[case]
    bits_per_re = sum(mods)
    chunks = math.ceil(errors_wanted / (TARGET_BER * bits_per_re * CHUNK))
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        errors = sum(pool.map(run_chunk, [(case, seed, i) for i in range(chunks)]))
    ber = errors / (chunks * CHUNK * bits_per_re)
    return list(grid), ber, chunks * CHUNK


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", default=sorted(CASES) + list(PRIOR_CASES),
                        help="cases, every one by default: " + ", ".join(sorted(CASES) + list(PRIOR_CASES)))
    parser.add_argument("--errors", type=int, default=2000,
                        help="bit errors aimed for at BER 1e-2")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or os.cpu_count()),
                        help="worker processes, JOBS from the environment by default")
    args = parser.parse_args()

    failed = False
    for case in args.cases:
        start = time.time()
        grid, ber, res = measure(case, args.errors, args.seed, args.jobs)
        print(f"case {case}: {res} REs per SNR, seed {args.seed}, {time.time() - start:.0f} s")
        reference = "max-log MAP" if case in PRIOR_CASES else "max-log ML"
        print(f"SNR dB  {reference:>13}     fixed point")
        for i, snr in enumerate(grid):
            print(f"{snr:6d}  {ber[i, 0]:14.3e}  {ber[i, 1]:14.3e}")
        ml, fixed = snr_at(grid, ber[:, 0]), snr_at(grid, ber[:, 1])
        if ml is None or fixed is None:
            print(f"  BER {TARGET_BER:g} not bracketed by the grid, cannot measure")
            failed = True
            continue
        gap = fixed - ml
        if case in REPORTED:
            verdict = "reported"
        else:
            verdict = ("meets" if gap <= TARGET_GAP_DB else "misses") + f" the {TARGET_GAP_DB} dB target"
            failed |= gap > TARGET_GAP_DB
        print(f"  SNR at BER {TARGET_BER:g}: {reference} {ml:.2f} dB, fixed point {fixed:.2f} dB, "
              f"gap {gap:+.2f} dB, {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
