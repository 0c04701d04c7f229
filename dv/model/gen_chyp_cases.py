#!/usr/bin/env python3
"""Write dv/tests/cases/chyp/{r3,ties,random}.txt: descriptor, sideband, priors, lanes and result per RE."""

import argparse
import pathlib
import sys

import numpy as np

import arith
import datapath as dp
import records
import stimulus as st

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUT = ROOT / "dv" / "tests" / "cases" / "chyp"
SEED = 3301
COMMAND = "build/model/venv/bin/python dv/model/gen_chyp_cases.py"
FULL_L = {dp.QPSK: (2, 2), dp.QAM16: (4, 4, 4, 4)}


def random_lvec(rng, mod):
    """An L vector the commit accepts: entries up to P, sum up to 24, entry 0 non-zero."""
    levels = 2 << mod
    while True:
        lvec = [int(rng.integers(1, levels + 1))] + [int(v) for v in rng.integers(
            0, levels + 1, size=levels - 1)]
        lvec = sorted(lvec, reverse=True) if rng.random() < 0.7 else lvec
        while sum(lvec) > dp.SLOT_N:
            i = int(np.argmax(lvec[1:])) + 1 if any(lvec[1:]) else 0
            lvec[i] -= 1
        if lvec[0] > 0:
            return tuple(lvec)


def random_job(rng, rank, mode, mods):
    job = dp.Job(mode=mode, rank=rank, mods=tuple(mods),
                 wanted=int(rng.integers(0, rank)) if mode == dp.MU else 0,
                 tag=int(rng.integers(0, 256)), re_count=int(rng.integers(1, 1000)),
                 group_size=int(rng.integers(1, 13)), llr_scale=int(rng.integers(1, 1 << 16)),
                 llr_clip=int(rng.integers(1, 128)))
    choice = rng.random()
    if choice < 0.3:
        job.lvec = {**job.lvec, **FULL_L}
    elif choice < 0.6:
        job.lvec = {mod: random_lvec(rng, mod) for mod in range(dp.MOD_N)}
    return job


def detect(job, sb):
    paths = dp.search(job, sb, arith.FIXED)
    return paths, dp.counter_hypotheses(job, sb, paths, arith.FIXED)


def lines_for(job, sb, paths, soft, index):
    return " ".join([records.desc(job, records.LAYOUT_13).hex(), records.sideband(sb, index).hex(),
                     records.apr(sb, index).hex(), records.lanes(paths, index).hex(),
                     records.soft(soft, index).hex()])


def channel_sideband(rng, job, count, kind):
    """Sidebands from the model's QR and rotation for random REs."""
    bits_per_layer = [int(dp.qm(job.mods[l])) for l in range(job.rank)]
    batch = st.rayleigh_batch(rng, count, 4, bits_per_layer)
    snr = {"low": 8.0, "mid": 18.0, "high": 30.0}.get(kind, 40.0)
    q = st.quantize(batch, 10.0 ** (-snr / 10.0))
    h, y = q.h, q.y
    if kind == "saturated":
        y = np.where(y >= 0, 32767, -32768)
    if kind == "zero":
        h = np.zeros_like(h)
    rec = dp.factorize(job, h, q.nvi_m, q.nvi_e, arith.FIXED)
    return dp.rotate(job, rec, y, arith.FIXED)


def random_cases(rng):
    lines = []
    kinds = ("low", "mid", "high", "low", "mid", "saturated", "zero")
    for rank in (2, 3, 4):
        for mode in (dp.SU, dp.MU):
            for mods in ([0] * 4, [1] * 4, [2] * 4, [3] * 4, [4] * 4, [0, 4, 4, 0], None, None):
                if mods is None:
                    mods = [int(m) for m in rng.integers(0, dp.MOD_N, size=4)]
                job = random_job(rng, rank, mode, mods)
                kind = kinds[int(rng.integers(0, len(kinds)))]
                sb = channel_sideband(rng, job, 4, kind)
                paths, soft = detect(job, sb)
                lines += [lines_for(job, sb, paths, soft, i) for i in range(4)]
    return lines


def prior_bytes(rng, count, n):
    """Random prior bytes, about a fifth of them zero and some at -128 and 127."""
    prior = rng.integers(-128, 128, size=(count, n))
    prior[rng.random((count, n)) < 0.2] = 0
    prior[rng.random((count, n)) < 0.05] = rng.choice([-128, 127])
    return prior


def prior_cases(rng):
    """Prior jobs, zero channels among them, where the flip paths' second values often win."""
    lines = []
    kinds = ("low", "mid", "high", "zero", "zero", "saturated")
    for rank in (2, 3, 4):
        for mode in (dp.SU, dp.MU):
            for mods in ([0] * 4, [1] * 4, [2] * 4, [3] * 4, [4] * 4, None, None):
                if mods is None:
                    mods = [int(m) for m in rng.integers(0, dp.MOD_N, size=4)]
                job = random_job(rng, rank, mode, mods)
                job.apr = True
                if rng.random() < 0.5:
                    job.llr_scale = 0x100
                kind = kinds[int(rng.integers(0, len(kinds)))]
                sb = channel_sideband(rng, job, 4, kind)
                sb = dp.attach_priors(job, sb, prior_bytes(rng, 4, job.llr_count()), arith.FIXED)
                paths, soft = detect(job, sb)
                lines += [lines_for(job, sb, paths, soft, i) for i in range(4)]
    return lines


def r3_cases(rng, wanted=8):
    """Rank 3, 16-QAM, decided on a flip path, largest margins below the list minimum."""
    found = []
    for lvec in ((4, 4, 4, 4), (4, 3, 2, 1), (3, 3, 2, 2)):
        job = dp.Job(mode=dp.SU, rank=3, mods=(1, 1, 1, 1), tag=0x33, re_count=64,
                     group_size=1, lvec={**dp.DEFAULT_L, dp.QAM16: lvec})
        sb = channel_sideband(rng, job, 4000, "low")
        paths, soft = detect(job, sb)
        rows = np.arange(len(soft.member))
        list_min = np.min(np.where(paths.valid, paths.metric, np.iinfo(np.int64).max), axis=1)
        margin = list_min - soft.metric[rows, soft.member]
        for i in np.argsort(-margin)[:wanted // 3 + 1]:
            if soft.member[i] >= dp.SLOT_N and margin[i] > 0:
                found.append(lines_for(job, sb, paths, soft, i))
    return found


def tie_sideband(rng, job, count):
    """Small integer sidebands with z on level midpoints, where metrics tie."""
    batch = count
    z = np.zeros((batch, dp.POS_N, 2), dtype=np.int64)
    r_diag = np.zeros((batch, dp.POS_N), dtype=np.int64)
    r_off = np.zeros((batch, len(dp.OFF_PAIRS), 2), dtype=np.int64)
    layer = np.tile(np.arange(dp.POS_N), (batch, 1))
    for b in range(batch):
        order = list(rng.permutation(job.rank))
        if job.mode == dp.MU:
            order.remove(job.wanted)
            order.append(job.wanted)
        layer[b, :job.rank] = order
        for k in range(job.rank):
            r = int(rng.choice([1, 2, 4, 8, 64, 1024]))
            r_diag[b, k] = r
            levels = 2 << job.mods[order[k]]
            z[b, k] = r * rng.integers(-levels, levels + 1, size=2)
            for j in range(k + 1, job.rank):
                if rng.random() < 0.5:
                    r_off[b, dp.OFF_INDEX[(k, j)]] = r * rng.integers(-2, 3, size=2)
    mods = np.array(job.mods)[layer]
    return dp.Sideband(z=z, r_diag=r_diag, r_off=r_off, layer=layer, mods=mods,
                       gsh=rng.integers(1, 21, size=batch), nvi_m=rng.integers(0, 1 << 16, size=batch),
                       nvi_e=rng.integers(0, 64, size=batch), pshift=rng.choice([0, 0, 4, 12], size=batch))


def tie_cases(rng):
    lines = []
    for rank in (2, 3, 4):
        for mode in (dp.SU, dp.MU):
            for mods in ([0] * 4, [1] * 4, [2] * 4, [3] * 4, [4] * 4, None):
                if mods is None:
                    mods = [int(m) for m in rng.integers(0, dp.MOD_N, size=4)]
                job = random_job(rng, rank, mode, mods)
                sb = tie_sideband(rng, job, 400)
                paths, soft = detect(job, sb)
                big = np.iinfo(np.int64).max
                list_metric = np.where(paths.valid, paths.metric, big)
                list_min = np.min(list_metric, axis=1)
                list_ties = np.sum(list_metric == list_min[:, None], axis=1) >= 2
                flips = soft.metric[:, dp.SLOT_N:]
                flip_valid = soft.member_valid[:, dp.SLOT_N:]
                flip_min = np.min(np.where(flip_valid, flips, big), axis=1)
                cross = flip_min == list_min
                picked = [np.flatnonzero(list_ties & ~cross)[:1], np.flatnonzero(cross)[:2]]
                for i in np.concatenate(picked):
                    lines.append(lines_for(job, sb, paths, soft, i))
                # every sideband field zero: every metric ties at zero
                zero = dp.Sideband(*(np.zeros_like(getattr(sb, f)[:1])
                                     for f in sb.__dataclass_fields__))
                zero.layer[:] = sb.layer[:1]
                zero.mods[:] = sb.mods[:1]
                paths, soft = detect(job, zero)
                lines.append(lines_for(job, zero, paths, soft, 0))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--out", type=pathlib.Path, default=OUT)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    priored = prior_cases(np.random.default_rng([args.seed, 1]))
    for name, lines in (("r3", r3_cases(rng)), ("ties", tie_cases(rng)),
                        ("random", random_cases(rng) + priored)):
        header = (f"# generated by {COMMAND} (seed {args.seed}), one RE a line as lcw_desc_t,"
                  " lcw_sb_t, lcw_apr_t, 24 lcw_lane_t from slot 23 down and lcw_soft_t in hex")
        (args.out / f"{name}.txt").write_text("\n".join([header] + lines) + "\n")
        print(f"{len(lines)} REs to {(args.out / name).relative_to(ROOT)}.txt")
    return 0


if __name__ == "__main__":
    sys.exit(main())
