#!/usr/bin/env python3
"""Uncoded BER from LLR signs over i.i.d. Rayleigh channels, against exact max-log ML.

SNR is Es/N0 per receive antenna: unit-energy symbols on every layer, channel
taps of unit variance and complex noise of variance N0.
"""

import argparse
import math
import os
import sys
import time

# One BLAS thread per worker process, the workers share the cores
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import multiprocessing  # noqa: E402

import numpy as np  # noqa: E402

import detector as det  # noqa: E402
import maxlog_ml  # noqa: E402
import stimulus as st  # noqa: E402

TARGET_BER = 1e-2
TARGET_GAP_DB = 1.0
CHUNK = 250

DEFAULT_L = {
    2: [2, 2],
    4: [4, 4, 4, 4],
    6: [5, 5, 3, 3, 2, 2, 0, 0],
    8: [6, 5, 4, 3, 3, 2, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0],
    10: [6, 6, 4, 4, 2, 2] + [0] * 26,
}

# Disc-shaped candidates, 24 extensions each
L256_CANDIDATES = [
    [6, 5, 4, 3, 3, 2, 1],
    [5, 4, 4, 3, 3, 2, 2, 1],
    [4, 4, 3, 3, 3, 2, 2, 2, 1],
    [5, 5, 4, 4, 3, 3],
    [6, 6, 4, 4, 2, 2],
    [5, 5, 4, 4, 2, 2, 1, 1],
    [5, 5, 3, 3, 2, 2, 2, 2],
    [4, 4, 4, 4, 2, 2, 2, 2],
    [4, 4, 4, 4, 3, 3, 1, 1],
    [8, 6, 4, 3, 2, 1],
    [7, 5, 4, 3, 2, 2, 1],
]
L1024_CANDIDATES = [
    [6, 5, 4, 3, 3, 2, 1],
    [7, 5, 4, 3, 2, 2, 1],
    [8, 6, 4, 3, 2, 1],
    [6, 6, 4, 4, 2, 2],
    [5, 5, 4, 4, 3, 3],
    [5, 5, 4, 4, 2, 2, 1, 1],
    [5, 4, 4, 3, 3, 2, 2, 1],
    [4, 4, 4, 4, 3, 3, 1, 1],
    [4, 4, 3, 3, 3, 2, 2, 2, 1],
    [4, 3, 3, 3, 3, 2, 2, 2, 1, 1],
    [3, 3, 3, 3, 3, 3, 2, 2, 1, 1],
]
SWEEP = {8: L256_CANDIDATES, 10: L1024_CANDIDATES}

# case: receive antennas, per-layer bits, SNR grid (dB), exhaustive reference by default
CASES = {
    "16qam-4x4": (4, [4, 4, 4, 4], range(8, 17), True),
    "256qam-2x2": (2, [8, 8], range(26, 37), True),
    "qpsk-4x4": (4, [2, 2, 2, 2], range(2, 11), True),
    "qpsk-2x2": (2, [2, 2], range(6, 17), True),
    "64qam-2x2": (2, [6, 6], range(20, 31), True),
    "64qam-4x4": (4, [6, 6, 6, 6], range(16, 24), False),
    "mixed-2x2": (2, [4, 8], range(20, 31), True),
    "1024qam-2x2": (2, [10, 10], range(33, 40), True),
}


def pad_l(lvec, bits=8):
    return list(lvec) + [0] * ((1 << (bits // 2)) - len(lvec))


def label(lvec):
    return "[" + ",".join(str(v) for v in lvec if v) + "]"


def build_configs(args, mods):
    """(name, ordering, L map) per detector configuration."""
    lmap = dict(DEFAULT_L)
    if args.l256:
        lmap[8] = pad_l(args.l256, 8)
    if args.l1024:
        lmap[10] = pad_l(args.l1024, 10)
    if args.sweep_l:
        # the candidates replace the vector of the case's highest order
        top = max(mods)
        return [(f"{ordering} L={label(c)}", ordering, {**lmap, top: pad_l(c, top)})
                for c in SWEEP[top] for ordering in args.orderings]
    return [(ordering, ordering, lmap) for ordering in args.orderings]


def run_chunk(job):
    case, configs, exhaustive, seed, index, count = job
    antennas, mods, grid, _ = CASES[case]
    rng = np.random.default_rng([seed, index])
    batch = st.rayleigh_batch(rng, count, antennas, mods)
    bit_valid = det.layer_bit_valid(mods)
    consts = [st.nr_constellation(q) for q in mods]
    h_pairs = st.pairs(batch.h)
    names = (["max-log ML"] if exhaustive else []) + [c[0] for c in configs]
    errors = np.zeros((len(grid), len(names)), dtype=np.int64)
    unlike_ml = np.zeros_like(errors)

    for i, snr in enumerate(grid):
        n0 = 10.0 ** (-snr / 10.0)
        n0_vec = np.full(count, n0)
        y = batch.received(n0)
        column = 0
        if exhaustive:
            llr, ml_bits = maxlog_ml.maxlog_llr(batch.h, y, n0_vec, consts)
            ml_hard = np.where(llr != 0, llr < 0, ml_bits.astype(bool))
            errors[i, column] = np.sum((ml_hard != batch.bits) & bit_valid[None])
            column += 1
        for _, ordering, lmap in configs:
            result = det.detect(h_pairs, st.pairs(y), 1.0 / n0_vec, mods, lmap, ordering)
            hard = det.hard_bits(result)
            errors[i, column] = np.sum((hard != batch.bits) & bit_valid[None])
            if exhaustive:
                unlike_ml[i, column] = np.sum((hard != ml_hard) & bit_valid[None])
            column += 1
    return names, errors, unlike_ml


def snr_at(grid, ber, target=TARGET_BER):
    """SNR where BER crosses target, interpolated linearly in log BER."""
    for i in range(len(grid) - 1):
        if ber[i] >= target > ber[i + 1] and ber[i + 1] > 0:
            a, b = math.log10(ber[i]), math.log10(ber[i + 1])
            return grid[i] + (math.log10(target) - a) / (b - a) * (grid[i + 1] - grid[i])
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--orderings", default="weak_top,sorted",
                        type=lambda s: s.split(","))
    parser.add_argument("--l256", type=lambda s: [int(v) for v in s.split(",")],
                        help="256-QAM L vector, comma separated")
    parser.add_argument("--l1024", type=lambda s: [int(v) for v in s.split(",")],
                        help="1024-QAM L vector, comma separated")
    parser.add_argument("--sweep-l", action="store_true",
                        help="run every L candidate of the case's highest order")
    parser.add_argument("--errors", type=int, default=5000,
                        help="bit errors aimed for at BER 1e-2")
    parser.add_argument("--ml", action="store_true",
                        help="add the exhaustive reference where it is off by default "
                        "(64qam-4x4 takes about 17 minutes on 8 cores with --errors 600)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or os.cpu_count()),
                        help="worker processes, JOBS from the environment by default")
    parser.add_argument("--out", help="also write the report to this file")
    args = parser.parse_args()

    antennas, mods, grid, exhaustive = CASES[args.case]
    exhaustive = exhaustive or args.ml
    grid = list(grid)
    configs = build_configs(args, mods)
    bits_per_re = sum(mods)
    res = math.ceil(args.errors / (TARGET_BER * bits_per_re))
    chunks = math.ceil(res / CHUNK)
    jobs = [(args.case, configs, exhaustive, args.seed, i, CHUNK) for i in range(chunks)]

    start = time.time()
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        results = pool.map(run_chunk, jobs)
    names = results[0][0]
    errors = sum(r[1] for r in results)
    unlike_ml = sum(r[2] for r in results)
    total_bits = chunks * CHUNK * bits_per_re
    ber = errors / total_bits

    lines = [f"case {args.case}: {antennas} antennas, layers {mods}, "
             f"{chunks * CHUNK} REs per SNR, seed {args.seed}, {time.time() - start:.0f} s"]
    for name, ordering, lmap in configs:
        used = {q: label(lmap[q]) for q in sorted(set(mods))}
        lines.append(f"  {name}: ordering {ordering}, L {used}")
    lines.append("SNR dB  " + "  ".join(f"{n:>24}" for n in names))
    for i, snr in enumerate(grid):
        lines.append(f"{snr:6d}  " + "  ".join(f"{ber[i, j]:24.3e}" for j in range(len(names))))

    if exhaustive:
        # paired with the same channels and noise, so finer than the BER itself
        lines.append("Bits decided unlike max-log ML, per 1e5 bits")
        lines.append("SNR dB  " + "  ".join(f"{n:>24}" for n in names[1:]))
        for i, snr in enumerate(grid):
            lines.append(f"{snr:6d}  " + "  ".join(
                f"{1e5 * unlike_ml[i, j] / total_bits:24.1f}" for j in range(1, len(names))))
        lines.append("   all  " + "  ".join(
            f"{1e5 * unlike_ml[:, j].sum() / (total_bits * len(grid)):24.1f}"
            for j in range(1, len(names))))

    lines.append(f"SNR at BER {TARGET_BER:g} (dB)")
    at = [snr_at(grid, ber[:, j]) for j in range(len(names))]
    failed = False
    for j, name in enumerate(names):
        if at[j] is None:
            lines.append(f"  {name:32} not bracketed by the grid")
            failed = True
            continue
        text = f"  {name:32} {at[j]:6.2f}"
        if exhaustive and j > 0 and at[0] is not None:
            gap = at[j] - at[0]
            verdict = "meets" if gap <= TARGET_GAP_DB else "misses"
            text += f"   gap {gap:+5.2f} dB, {verdict} the {TARGET_GAP_DB} dB target"
        lines.append(text)
    report = "\n".join(lines)
    print(report)
    if args.out:
        with open(args.out, "w") as f:
            f.write(report + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
