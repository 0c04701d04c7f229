#!/usr/bin/env python3
"""Write dv/tests/cases/qr/qr.txt and qr8.txt: descriptor, channel group and record per line."""

import argparse
import pathlib
import sys

import numpy as np

import arith
import datapath as dp
import records

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUT = ROOT / "dv" / "tests" / "cases" / "qr" / "qr.txt"
OUT8 = OUT.with_name("qr8.txt")
COMMAND = "build/model/venv/bin/python dv/model/gen_qr_cases.py"
SEED = 2101
SEED8 = 2108
KINDS = ("random", "weak", "strong", "deficient", "zero", "saturated", "single")
# every part of an active column at or near 2^13 after scaling
KINDS8 = KINDS + ("full", "near")
FULL_L = {dp.QPSK: (2, 2), dp.QAM16: (4, 4, 4, 4)}


def random_job(rng):
    mode = rng.choice([dp.SU, dp.SU, dp.MU, dp.SFBC])
    ant2 = bool(rng.random() < 0.25)
    if mode == dp.SFBC:
        rank = 2
    elif mode == dp.MU:
        rank = int(rng.integers(2, 3 if ant2 else 5))
    else:
        rank = int(rng.integers(1, 3 if ant2 else 5))
    job = dp.Job(mode=int(mode), rank=rank, ant2=ant2,
                 wanted=int(rng.integers(0, rank)) if mode == dp.MU else 0,
                 tag=int(rng.integers(0, 256)))
    if mode == dp.SU and rng.random() < 0.4:
        # full expansion needs QPSK or 16-QAM on every layer
        job.mods = tuple(int(m) for m in rng.integers(0, 2, size=4))
        job.lvec = {**job.lvec, **FULL_L}
    else:
        job.mods = tuple(int(m) for m in rng.integers(0, dp.MOD_N, size=4))
        if rng.random() < 0.3:
            job.lvec = {**job.lvec, dp.QAM16: (4, 3, 2, 1)}
    # the LLR scale sets the PED shift and the prior weight, zero and full scale included
    job.llr_scale = int(rng.choice([0x100, 0x100, 0, 0xFFFF, int(rng.integers(1, 1 << 16))]))
    job.apr = bool(rng.random() < 0.5)
    return job


def full_scale_part(mod):
    """Largest channel part whose scaled value rounds up to 2^13 when it sets the group shift."""
    c = dp.CSCALE[mod]
    for power in range(31, 13, -1):
        h = ((1 << power) - 1) // c
        g = power - 1 - dp.SCALED_MSB
        if h < 1 << 15 and (1 << power) - h * c <= 1 << (g - 1):
            return h
    raise ValueError(mod)


def channel(rng, kind, job, antennas=dp.BEAT_ANT_N):
    """Channel estimate [layer][antenna][part] of one kind."""
    shape = (dp.POS_N, antennas, 2)
    if kind == "zero":
        return np.zeros(shape, dtype=np.int64)
    if kind == "saturated":
        h = rng.choice([-32768, 32767], size=shape)
        mask = rng.random(shape) < 0.5
        return np.where(mask, h, rng.integers(-32768, 32768, size=shape))
    if kind == "single":
        # one non-zero part per column, so Q saturates at 32767
        h = np.zeros(shape, dtype=np.int64)
        for layer in range(dp.POS_N):
            a = rng.integers(0, 2 if job.ant2 else antennas)
            h[layer, a, rng.integers(0, 2)] = rng.choice([-1, 1]) * rng.integers(1, 32768)
        return h
    if kind in ("full", "near"):
        # one modulation on the active columns, so that every one of them reaches 2^13
        top = np.array([full_scale_part(job.layer_mod(l)) for l in range(dp.POS_N)])
        sign = rng.choice([-1, 1], size=shape)
        if kind == "near":
            return sign * (top[:, None, None] - rng.integers(0, 40, size=shape))
        return sign * top[:, None, None]
    amplitude = {"random": 2.0 ** rng.uniform(6, 14), "weak": 2.0 ** rng.uniform(0, 5),
                 "strong": 2.0 ** rng.uniform(13, 14.5), "deficient": 2.0 ** rng.uniform(8, 13)}
    h = rng.standard_normal(shape) * amplitude[kind]
    if kind == "deficient":
        # one column a multiple of another, or zero
        src, dst = rng.choice(job.layers, size=2, replace=False) if job.layers > 1 else (0, 0)
        h[dst] = h[src] * rng.choice([1.0, -0.5, 2.0, 0.0])
    return np.clip(np.rint(h), -32768, 32767).astype(np.int64)


def reconstruction_errors(job, h, record):
    """Largest |Ac - Q R| part of each group over its active columns, in units of A in the
    common scale, h (B, layer, antenna, 2)."""
    a = dp.common_channel(job, h, arith.FIXED)
    a = a[..., 0] + 1j * a[..., 1]
    q = record.q[..., 0] + 1j * record.q[..., 1]
    rows = np.arange(len(h))[:, None]
    count = job.layers
    worst = np.zeros(len(h))
    for first in ((0, 2) if job.mode == dp.SFBC else (0,)):
        r = np.zeros((len(h), count, count), dtype=complex)
        for k in range(count):
            r[:, k, k] = record.r_diag[:, first + k]
            for j in range(k + 1, count):
                part = record.r_off[:, dp.OFF_INDEX[(first + k, first + j)]]
                r[:, k, j] = part[:, 0] + 1j * part[:, 1]
        target = a[rows, record.layer[:, first:first + count]]
        approx = np.einsum("bka,bkp->bpa", q[:, first:first + count], r) / 2.0 ** (15 + dp.R_FRACTION)
        error = target - approx
        worst = np.maximum(worst, np.max(np.maximum(np.abs(error.real), np.abs(error.imag)),
                                         axis=(1, 2)))
    return worst


def reconstruction_error(job, h, record):
    """The same for one group, h (layer, antenna, 2) and its record."""
    return float(reconstruction_errors(job, h[None], record)[0])


def case_line(rng, job, kind, worst, layout):
    antennas = dp.BEAT_ANT_N if layout == records.LAYOUT_11 else dp.ANT_N
    h = channel(rng, kind, job, antennas)
    nvi_m = int(rng.integers(0, 1 << 16))
    nvi_e = int(rng.integers(0, 64))
    # Contexts 0 to 7 of the twelve. The draw is the one of eight contexts, so that every group
    # keeps its channel and noise weight.
    ctx = int(rng.integers(0, 8))
    err = int(rng.random() < 0.1)
    record = dp.factorize(job, h[None], nvi_m, nvi_e, arith.FIXED)
    worst[kind] = max(worst.get(kind, 0.0), reconstruction_error(job, h, record))
    return " ".join([records.desc(job, layout).hex(), records.grp(h, nvi_m, nvi_e, ctx, err).hex(),
                     records.rec(record, 0, ctx, err,
                                 None if layout == records.LAYOUT_11 else job).hex()])


def mode_ranks():
    return [(dp.SU, r) for r in range(1, 5)] + [(dp.MU, r) for r in range(2, 5)] + [(dp.SFBC, 2)]


def plan4(rng, groups):
    plan = []
    # every mode and rank once with each kind first, then random
    for kind in KINDS:
        for mode, rank in mode_ranks():
            job = random_job(rng)
            job.mode, job.rank = mode, rank
            job.ant2 = job.ant2 and rank <= 2
            job.wanted = int(rng.integers(0, rank)) if mode == dp.MU else 0
            plan.append((job, kind))
    while len(plan) < groups:
        plan.append((random_job(rng), KINDS[int(rng.integers(0, len(KINDS)))]))
    for wanted in range(4):
        plan.append((dp.Job(mode=dp.MU, rank=4, wanted=wanted, mods=(1, 2, 3, 0)), "random"))
        plan.append((dp.Job(mode=dp.MU, rank=4, wanted=wanted, mods=(0, 4, 0, 4)), "random"))
    # a QPSK column sets the shift beside a 1024-QAM column
    for kind in ("random", "strong", "saturated"):
        plan.append((dp.Job(mode=dp.SU, rank=2, mods=(0, 4, 0, 0)), kind))
        plan.append((dp.Job(mode=dp.SFBC, rank=2, mods=(4, 0, 0, 0)), kind))
    return plan


def plan8(rng, groups):
    def eight(job, kind):
        job.ant2, job.ant8 = False, True
        if kind in ("full", "near"):
            job.mods = (job.mods[0],) * 4
        return job, kind

    plan = []
    for kind in KINDS8:
        for mode, rank in mode_ranks():
            job = random_job(rng)
            job.mode, job.rank = mode, rank
            job.wanted = int(rng.integers(0, rank)) if mode == dp.MU else 0
            plan.append(eight(job, kind))
    # full-scale columns of every modulation, where R(0,0) saturates
    for mod in range(dp.MOD_N):
        for mode, rank in ((dp.SU, 1), (dp.SU, 4), (dp.MU, 3), (dp.SFBC, 2)):
            job = dp.Job(mode=mode, rank=rank, mods=(mod,) * 4, wanted=rank - 1,
                         tag=int(rng.integers(0, 256)))
            plan.append(eight(job, "full"))
    while len(plan) < groups:
        plan.append(eight(random_job(rng), KINDS8[int(rng.integers(0, len(KINDS8)))]))
    for wanted in range(4):
        for mods in ((1, 2, 3, 0), (0, 4, 0, 4), (4, 0, 0, 0)):
            plan.append(eight(dp.Job(mode=dp.MU, rank=4, wanted=wanted, mods=mods), "random"))
    for kind in ("random", "strong", "saturated", "weak"):
        plan.append(eight(dp.Job(mode=dp.SU, rank=2, mods=(0, 4, 0, 0)), kind))
        plan.append(eight(dp.Job(mode=dp.SU, rank=4, mods=(4, 0, 3, 1)), kind))
        plan.append(eight(dp.Job(mode=dp.SFBC, rank=2, mods=(4, 0, 0, 0)), kind))
    return plan


def write_cases(path, header, lines):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join([header] + lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--groups", type=int, default=600)
    parser.add_argument("--groups8", type=int, default=480)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--seed8", type=int, default=SEED8)
    parser.add_argument("--out", type=pathlib.Path, default=OUT)
    parser.add_argument("--out8", type=pathlib.Path, default=OUT8)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    worst = {}
    plan = plan4(rng, args.groups)
    lines = [case_line(rng, job, kind, worst, records.LAYOUT_11) for job, kind in plan]
    write_cases(args.out, f"# generated by {COMMAND} (seed {args.seed}), one four-antenna group"
                " a line as the 1.1 descriptor (no ant8 or apr bit), the four-antenna channel group"
                " and lcw_rec_t without its antenna flags and with four antennas per column, in hex",
                lines)
    print(f"{len(plan)} groups to {args.out}")
    print("largest |Ac - QR| per kind: " + ", ".join(f"{k} {v:.2f}" for k, v in worst.items()))

    rng = np.random.default_rng(args.seed8)
    worst = {}
    plan = plan8(rng, args.groups8)
    lines = [case_line(rng, job, kind, worst, records.LAYOUT_13) for job, kind in plan]
    write_cases(args.out8, f"# generated by {COMMAND} (seed {args.seed8}), one eight-antenna group"
                " a line as lcw_desc_t, lcw_grp_t and lcw_rec_t in hex"
                " (ant8 set, eight antennas per column)", lines)
    print(f"{len(plan)} groups to {args.out8}")
    print("largest |Ac - QR| per kind at eight antennas: "
          + ", ".join(f"{k} {v:.2f}" for k, v in worst.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
