#!/usr/bin/env python3
"""Write the clock-gating cases and the gating context (gates.txt) of every top case."""

import argparse
import sys
from dataclasses import replace

import numpy as np

import arith
import case_reader as cr
import datapath as dp
import framing as fr
import gating
import gen_top_cases as gtc
from gen_top_cases import Spec, Test, job

COMMAND = "build/model/venv/bin/python dv/model/gen_gate_cases.py"
SEED = 5301
MODS = range(dp.MOD_N)

# L vectors by their totals, some with zeros between non-zero entries
L64 = {1: (1,), 8: (3, 2, 2, 1), 20: dp.DEFAULT_L[dp.QAM64], 24: (6, 6, 4, 4, 2, 2)}
L1024 = {1: (1,), 8: (3, 2, 2, 1), 20: (6, 5, 4, 3, 2), 24: dp.DEFAULT_L[dp.QAM1024]}
L64_GAPS = (4, 0, 3, 0, 1)
L256_GAPS = (5, 0, 5, 0, 5, 0, 5)
L16_GAPS = (3, 0, 0, 4)
# non-zero parents up to rank 31, the last of PAM-32
L1024_GAPS = (6, 0, 0, 6) + (0,) * 13 + (6,) + (0,) * 13 + (6,)


def lvec(**entries):
    """L vectors padded to their modulation's length."""
    out = {}
    for name, values in entries.items():
        mod = gating.MOD_NAMES.index(name)
        out[mod] = tuple(values) + (0,) * (len(dp.DEFAULT_L[mod]) - len(values))
    return out


def tests():
    busy = {"rx_valid": 80, "ch_valid": 70, "llr_ready": 70}
    lat = {"measure": "lat"}
    out = []

    # Single-user, rank 1 to 4, every modulation on top, then mixed modulations
    su = []
    tag = 0x10
    for rank in (1, 2, 3, 4):
        for mod in MODS:
            su.append(Spec(job(tag, 12, 6, rank=rank, mods=(mod,) * 4), snr=8 + 6 * mod))
            tag += 1
    # The last two send 34 and 36 LLRs at rank 4, which leave 2 and 4 for the third beat
    for mods in ((0, 1, 2, 3), (3, 2, 1, 0), (2, 3, 0, 1), (4, 2, 0, 3), (1, 4, 4, 0),
                 (4, 3, 3, 3), (3, 4, 4, 3)):
        su.append(Spec(job(tag, 12, 3, rank=4, mods=mods), snr=28))
        su.append(Spec(job(tag + 1, 12, 3, rank=3, mods=mods), snr=28))
        tag += 2
    out.append(Test("gate_su", "single-user ranks 1 to 4, every modulation on top", su, busy))

    # Multi-user with each modulation wanted, 1024-QAM wanted on every layer and interfering
    # at every lower position, SFBC of every modulation
    musfbc = []
    for mod in MODS:
        for rank in (2, 3, 4):
            mods = tuple((mod + k) % dp.MOD_N for k in range(4))
            musfbc.append(Spec(job(0x30 + 4 * mod + rank, 12, 6, dp.MU, rank, mods,
                                   wanted=0), snr=20 + 2 * mod))
        musfbc.append(Spec(job(0x50 + mod, 12, 4, dp.SFBC, 2, (mod, 0, 0, 0)), snr=8 + 6 * mod))
    for rank in (2, 3, 4):
        for wanted in range(rank):
            mods = tuple(dp.QAM1024 if k == wanted else k % dp.QAM1024 for k in range(4))
            musfbc.append(Spec(job(0x60 + 4 * rank + wanted, 12, 6, dp.MU, rank, mods,
                                   wanted=wanted), snr=30))
        musfbc.append(Spec(job(0x58 + rank, 12, 6, dp.MU, rank, (dp.QAM1024,) * 4,
                               wanted=rank - 1), snr=32))
    out.append(Test("gate_mu_sfbc", "multi-user with every modulation wanted, SFBC",
                    musfbc, busy))

    # 2x2 in every mode
    x2 = [Spec(job(0x60 + mod, 12, 6, ant2=True, mods=(mod,) * 4), snr=8 + 6 * mod)
          for mod in MODS]
    x2 += [Spec(job(0x68 + mod, 12, 6, rank=2, ant2=True, mods=(mod, 4 - mod, 0, 0)), snr=32)
           for mod in MODS]
    x2 += [Spec(job(0x70 + mod, 12, 6, dp.MU, 2, (mod, 2, 0, 0), ant2=True, wanted=0), snr=30)
           for mod in MODS]
    x2 += [Spec(job(0x78, 12, 6, rank=2, ant2=True, mods=(4, 4, 0, 0)), snr=32),
           Spec(job(0x79, 12, 6, dp.MU, 2, (2, 4, 0, 0), ant2=True, wanted=1), snr=32),
           Spec(job(0x7A, 12, 6, dp.MU, 2, (4, 4, 0, 0), ant2=True, wanted=1), snr=32),
           Spec(job(0x7B, 12, 4, dp.SFBC, 2, (2, 0, 0, 0), ant2=True), snr=20),
           Spec(job(0x7C, 12, 4, dp.SFBC, 2, (4, 0, 0, 0), ant2=True), snr=32)]
    out.append(Test("gate_x2", "2x2 operation in every mode", x2, busy))

    # L totals of 1, 8, 20 and 24, zeros between entries, and mixed modulations on top
    lt = []
    tag = 0x70
    for mod, vectors in ((dp.QAM64, L64), (dp.QAM1024, L1024)):
        for total, vector in vectors.items():
            for rank in (2, 4):
                lt.append(Spec(job(tag, 12, 6, rank=rank, mods=(mod,) * 4,
                                   lvec=lvec(**{gating.MOD_NAMES[mod]: vector})), snr=8 + 6 * mod))
                tag += 1
    gaps = lvec(qpsk=(1, 0), qam16=L16_GAPS, qam64=L64_GAPS, qam256=L256_GAPS,
                qam1024=L1024_GAPS)
    for mod in MODS:
        lt.append(Spec(job(tag, 12, 6, rank=3, mods=(mod,) * 4, lvec=gaps), snr=8 + 6 * mod))
        lt.append(Spec(job(tag + 1, 12, 6, dp.MU, 4, (mod, 1, 2, 3), wanted=0, lvec=gaps),
                       snr=22 + 2 * mod))
        tag += 2
    mixed = lvec(qpsk=(1, 1), qam16=(2, 2, 2, 2), qam64=L64[24], qam256=(1,),
                 qam1024=(2, 2, 2, 2, 2, 2))
    for rank, mods in ((4, (0, 1, 2, 3)), (2, (3, 2, 0, 0)), (4, (4, 0, 1, 2)), (3, (1, 4, 3, 0))):
        lt.append(Spec(job(tag, 24, 3, rank=rank, mods=mods, lvec=mixed), snr=30))
        tag += 1
    out.append(Test("gate_ltotal", "L totals of 1, 8, 20 and 24 and zero entries between", lt,
                    busy))

    # The gated share per mode at L totals of 8, 20 and 24, with 64-QAM and 1024-QAM on top
    share = []
    tag = 0x90
    for mod, vectors in ((dp.QAM64, L64), (dp.QAM1024, L1024)):
        for mode, rank, ant2 in ((dp.SU, 2, False), (dp.SU, 3, False), (dp.SU, 4, False),
                                 (dp.MU, 4, False), (dp.SU, 2, True), (dp.MU, 2, True)):
            for total in (8, 20, 24):
                vector = lvec(**{gating.MOD_NAMES[mod]: vectors[total]})
                share.append(Spec(job(tag, 12, 6, mode, rank, (mod,) * 4, ant2=ant2,
                                      lvec=vector), snr=10 + 6 * mod))
                tag += 1
    share.append(Spec(job(tag, 12, 6, mods=(2,) * 4), snr=22))
    share.append(Spec(job(tag + 1, 12, 6, dp.SFBC, 2, (2, 0, 0, 0)), snr=22))
    out.append(Test("gate_share", "gated share per mode at L totals of 8, 20 and 24", share,
                    {"measure": "lat,rate"}))

    # Back-to-back jobs at full rate whose L vectors and ranks change with every job, so that
    # several contexts are in the pipeline at once. The eight jobs fit in the twelve contexts
    # while the flush scenarios hold the first one open. The rank-4 job with 38 LLRs sends three
    # beats an RE.
    change = [job(0xA0, 36, 6, rank=4, mods=(2,) * 4, lvec=lvec(qam64=L64[24])),
              job(0xA1, 12, 6, rank=2, mods=(2,) * 4, lvec=lvec(qam64=L64[1])),
              job(0xA2, 12, 6, rank=3, mods=(2,) * 4, lvec=lvec(qam64=L64_GAPS)),
              job(0xA3, 12, 6, dp.MU, 4, (3, 1, 4, 0), wanted=2, lvec=lvec(qam1024=L1024[8])),
              job(0xA4, 12, 6, dp.SFBC, 2, (2, 0, 0, 0)),
              job(0xA5, 12, 6, mods=(4, 0, 0, 0)),
              job(0xA6, 12, 6, rank=4, mods=(4, 4, 4, 3), lvec=lvec(qam1024=(1,), qam256=(1,))),
              job(0xA7, 12, 6, rank=2, ant2=True, mods=(2, 2, 0, 0), lvec=lvec(qam64=L64[20]))]
    out.append(Test("gate_change", "L vectors and ranks change with every job at full rate",
                    [Spec(j, snr=22) for j in change], lat))

    # The same jobs with priors on every other one, so that the gates of the search open and
    # close as without priors while the prior gates follow the APR bit
    if gtc.PRIORS:
        out.append(Test("gate_apr", "the gate_change jobs with priors on every other job, at"
                        " full rate", [Spec(replace(j, apr=index % 2 == 0), snr=22,
                                            prior="random" if index % 2 == 0 else "")
                                       for index, j in enumerate(change)], lat))
    return out


def prior_positions(folder):
    """Per job with priors, each taken RE's positions with a non-zero converted prior, in the
    order the job takes its REs. A fill RE and an RE without priors have none."""
    jobs = cr.read_jobs(folder)
    out = fr.Outcome()
    fr.frame_rx(jobs, cr.read_rx(folder), out)
    fr.frame_ch(jobs, cr.read_ch(folder), out)
    fr.frame_apr(jobs, cr.read_apr(folder), out, cr.read_evicted(folder))
    flags = {}
    for index, j in enumerate(jobs):
        taken = out.res[index]
        if not taken or not getattr(j, "apr", False):
            continue
        prior, _ = fr.re_priors(j, out.priors.get(index, {}), taken)
        h, y, nvi_m, nvi_e, _ = gtc.job_inputs(j, taken, out.groups[index])
        rec = dp.factorize(j, h, nvi_m, nvi_e, arith.FIXED)
        sb = dp.attach_priors(j, dp.rotate(j, rec, y, arith.FIXED), prior, arith.FIXED)
        nonzero = (np.asarray(sb.apr_pen) != 0).reshape(len(taken), dp.POS_N, -1).any(axis=2)
        flags[index] = [tuple(int(v) and not re.fill for v in row)
                        for re, row in zip(taken, nonzero)]
    return flags


def write_counts(folder, command=COMMAND):
    """gates.txt of one case folder: every job's RE count, then every RE in output order."""
    jobs, res = cr.read_case(folder)
    priors = prior_positions(folder)
    lines = [f"# generated by {command}",
             "# job TAG RE_COUNT, then re TAG RE FILL MODE RANK ANT2 APR PRIOR_NZ WANTED "
             "MOD0..MOD3 CANDIDATES L_TOTAL0..L_TOTAL4 SFBC_ROLE CLASS and the open cycles of "
             "each part, modulations by tree position, PRIOR_NZ bit k for position k",
             gating.parts_line()]
    lines += [f"job {j.tag:02x} {j.re_count}" for j in jobs]
    taken_index = {}
    for i, re in enumerate(res):
        last = i + 1 == len(res) or res[i + 1].job_index != re.job_index
        n = taken_index.get(re.job_index, 0)
        taken_index[re.job_index] = n + 1
        nz = priors[re.job_index][n] if re.job_index in priors else (0,) * dp.POS_N
        lines.append(gating.context_line(re, last, nz))
    (folder / "gates.txt").write_text("\n".join(lines) + "\n")
    return f"{folder.name}: {len(res)} REs"


def print_share(folder):
    """The gated share per class that the rule gives for a case, which the gating monitor's
    MEASURE lines must repeat."""
    _, res = cr.read_case(folder)
    classes = {}
    for i, re in enumerate(res):
        last = i + 1 == len(res) or res[i + 1].job_index != re.job_index
        context = gating.Context(re.job, tuple(re.pos_mods),
                                 gating.sfbc_role(re.job, re.index, last))
        count, opened = classes.get(gating.re_class(context), (0, 0))
        classes[gating.re_class(context)] = (count + 1, opened + gating.lane_cycles_open(context))
    print("class gated_share REs")
    for label, (count, opened) in sorted(classes.items()):
        print(f"{label} {1.0 - opened / (count * gating.LANE_CYCLES):.3f} {count}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--counts-only", action="store_true",
                        help="write gates.txt of the existing cases, no new case")
    parser.add_argument("--share", action="store_true",
                        help="print the gated share per class of each case named, write nothing")
    parser.add_argument("cases", nargs="*", help="case folders to write, every one by default")
    args = parser.parse_args()
    if args.share:
        for name in args.cases or ["gate_share"]:
            print_share(gtc.OUT / name)
        return 0
    if not args.counts_only:
        gtc.COMMAND = COMMAND
        for index, test in enumerate(tests()):
            if args.cases and test.name not in args.cases:
                continue
            print(gtc.write(test, SEED + index))
    for folder in sorted(gtc.OUT.iterdir()):
        if folder.is_dir() and (not args.cases or folder.name in args.cases):
            print(write_counts(folder))
    return 0


if __name__ == "__main__":
    sys.exit(main())
