#!/usr/bin/env python3
"""Write one constrained-random top-level case for tb_top from a seed."""

import argparse
import pathlib
import sys

from dataclasses import replace

import numpy as np

import arith
import constellation as cst
import datapath as dp
import framing as fr
import gen_gate_cases
import gen_top_cases as gt
import regmap

COMMAND = "dv/model/gen_random_cases.py"

# Descriptor limits of the specification
GROUP_MAX = 255
L_TOTAL_MAX = 24
CLIP_MAX = 127
SCALE_MAX = 0xFFFF

# Faults that can leave a job open until the next job's start, on the RX and channel streams.
# A lost or damaged start ends its job by the run of the job's own beats, unless a silent drop
# before it takes them.
RX_NEEDS_NEXT = ("cut", "no_start", "tag")
CH_NEEDS_NEXT = ("no_start",)

# Share of layers that carry 1024-QAM, the others spread evenly over QPSK to 256-QAM
QAM1024_SHARE = 0.2

# Share of the jobs drawn with four antennas that take eight instead, and share of an
# eight-antenna job's RX faults that lose or repeat half an RE
ANT8_SHARE = 0.4
HALF_SHARE = 0.4

# Modes, kinds and flow profiles with their weights
MODES = ((dp.SU, 5), (dp.MU, 2), (dp.SFBC, 2))
KINDS = (("rayleigh", 70), ("deficient", 8), ("zero", 5), ("saturated", 7), ("ties", 4),
         ("noise_weight", 6))
FLOWS = (("full", 3), ("busy", 4), ("stall", 2), ("trickle", 1))
SCENARIOS = (("plain", 6), ("flush_random", 3), ("reset", 2))


def pick(rng, table):
    names = [name for name, _ in table]
    weights = np.array([weight for _, weight in table], dtype=float)
    return names[rng.choice(len(names), p=weights / weights.sum())]


# descriptors


def draw_lvec(rng, mod):
    """An L vector within the commit checks: entries up to P, entry 0 set, total 1 to 24."""
    p = 2 << mod
    roll = rng.random()
    if roll < 0.25:
        return dp.DEFAULT_L[mod]
    top = min(L_TOTAL_MAX, p * p)
    if roll < 0.4:
        total = top
    elif roll < 0.5:
        total = 1
    else:
        total = int(rng.integers(1, top + 1))
    vec = [0] * p
    vec[0] = 1
    # half the vectors crowd the nearest parents, the others spread out with gaps
    spread = p if rng.random() < 0.5 else max(1, p // 2)
    for _ in range(total - 1):
        while True:
            index = int(rng.integers(spread if rng.random() < 0.8 else p))
            if vec[index] < p:
                vec[index] += 1
                break
    return tuple(vec)


def draw_count(rng, sfbc):
    roll = rng.random()
    if roll < 0.35:
        count = int(rng.integers(1, 13))
    elif roll < 0.8:
        count = int(rng.integers(13, 49))
    elif roll < 0.97:
        count = int(rng.integers(49, 161))
    elif roll < 0.995:
        count = int(rng.integers(161, 400))
    else:
        count = int(rng.integers(400, 2000))
    if sfbc:
        count += count % 2
    return count


def draw_group(rng, count, sfbc):
    roll = rng.random()
    if roll < 0.3:
        group = int(rng.integers(1, 7))
    elif roll < 0.6:
        group = int(rng.integers(6, 13))
    elif roll < 0.75:
        group = count
    elif roll < 0.85:
        group = GROUP_MAX
    else:
        group = int(rng.integers(1, GROUP_MAX + 1))
    group = max(1, min(group, GROUP_MAX))
    if sfbc and group % 2:
        group = group + 1 if group < GROUP_MAX else group - 1
    return group


def draw_scale(rng):
    roll = rng.random()
    if roll < 0.6:
        return 0x100
    if roll < 0.7:
        return int(rng.choice([0, 1, SCALE_MAX]))
    return int(rng.integers(0x20, 0x800))


def draw_clip(rng):
    roll = rng.random()
    if roll < 0.6:
        return CLIP_MAX
    if roll < 0.75:
        return int(rng.choice([1, 2]))
    return int(rng.integers(1, CLIP_MAX + 1))


def draw_job(rng, extra, antennas, tag):
    """A job from rng, with its 1024-QAM layers and L vector from extra and its eight antennas
    from antennas, so that a seed's jobs, faults, flow and scenario stay those it drew before
    1024-QAM and eight antennas were added."""
    mode = pick(rng, MODES)
    ant2 = rng.random() < 0.2
    ant8 = not ant2 and antennas.random() < ANT8_SHARE
    wanted = 0
    if mode == dp.SU:
        rank = int(rng.integers(1, 3 if ant2 else 5))
    elif mode == dp.MU:
        rank = int(rng.integers(2, 3 if ant2 else 5))
        wanted = int(rng.integers(rank))
    else:
        rank = 2
    mods = tuple(dp.QAM1024 if extra.random() < QAM1024_SHARE else int(m)
                 for m in rng.integers(0, dp.QAM1024, size=4))
    count = draw_count(rng, mode == dp.SFBC)
    lvec = {mod: draw_lvec(rng, mod) for mod in range(dp.QAM1024)}
    lvec[dp.QAM1024] = draw_lvec(extra, dp.QAM1024)
    return dp.Job(mode=mode, rank=rank, mods=mods, ant2=ant2, ant8=ant8, wanted=wanted, tag=tag,
                  re_count=count, group_size=draw_group(rng, count, mode == dp.SFBC),
                  llr_scale=draw_scale(rng), llr_clip=draw_clip(rng), lvec=lvec)


def draw_snr(rng, j):
    top = max(j.layer_mod(l) for l in range(j.layers))
    low = (2.0, 8.0, 14.0, 20.0, 26.0)[top]
    return float(rng.uniform(low, low + 16.0))


# faults


def draw_faults(rng, j, first, last, rate):
    """At most one fault per input and job. The first job keeps its start, because a flush
    that cuts partial input drops beats silently up to a start. The last job needs no later
    start to end it."""
    if rng.random() >= rate:
        return (), ()
    n, groups = j.re_count, j.group_count()
    rx = []
    if n >= 2:
        rx.append(("short", int(rng.integers(0, n - 1))))
    rx += [("long", int(rng.integers(1, 6))), ("no_tlast",)]
    if not last:
        rx.append(("cut", int(rng.integers(0, n))))
        if not first:
            rx += [("no_start",), ("tag", None), ("stray", int(rng.integers(1, min(3, n) + 1)))]
    ch = [("short", int(rng.integers(groups))), ("long", int(rng.integers(groups))), ("no_end",)]
    if groups >= 2:
        ch.append(("early", int(rng.integers(0, groups - 1))))
    if not last and not first:
        ch.append(("no_start",))
    # one faulty job in five has a fault on both inputs
    if rng.random() < 0.2:
        return (rx[rng.integers(len(rx))],), (ch[rng.integers(len(ch))],)
    choices = [("rx", f) for f in rx] + [("ch", f) for f in ch]
    side, fault = choices[rng.integers(len(choices))]
    return ((fault,), ()) if side == "rx" else ((), (fault,))


def half_faults(antennas, j, rx_fault):
    """Eight-antenna jobs take no stray beats, and some of their RX faults become a lost or a
    repeated half RE. A lost half keeps the start flag and TLAST on the beat that is left, and
    a repeat is never behind the job's last beat, so that the job ends with RX_HALF alone."""
    out = []
    for fault in rx_fault:
        if fault[0] != "stray" and antennas.random() >= HALF_SHARE:
            out.append(fault)
            continue
        k = int(antennas.integers(j.re_count))
        part = int(antennas.integers(2))
        if antennas.random() < 0.5:
            out.append(("half_drop", k, part, True))
        else:
            if k == j.re_count - 1:
                part = 0
            out.append(("half_extra", k, part, False))
    return tuple(out)


def needs_next(spec):
    return any(f[0] in RX_NEEDS_NEXT for f in spec.rx_fault) or \
        any(f[0] in CH_NEEDS_NEXT for f in spec.ch_fault)


# a refused commit ahead of a job, made from its good register words


def bad_words(rng, j, words):
    bad = dict(words)
    options = ["clip", "count", "group", "mode3", "mod_code", "l_zero", "l_over", "l_sum",
               "l_sum_1024"]
    if j.rank > 2 or j.ant8:
        options.append("ant2")
    if j.mode == dp.SFBC:
        options += ["sfbc_rank", "sfbc_group", "sfbc_count"]
    if j.mode == dp.MU:
        options += ["mu_wanted", "mu_rank"]
    choice = options[rng.integers(len(options))]
    cfg, size, llr = words[gt.DESC_CFG], words[gt.DESC_SIZE], words[gt.DESC_LLR]
    mod = int(rng.integers(dp.MOD_N))
    l_addr = gt.DESC_L[mod][0]
    if choice == "clip":
        bad[gt.DESC_LLR] = llr & ~(0x7F << 16)
    elif choice == "count":
        bad[gt.DESC_SIZE] = size & ~0xFFFF
    elif choice == "group":
        bad[gt.DESC_SIZE] = size & ~(0xFF << 16)
    elif choice == "mode3":
        bad[gt.DESC_CFG] = cfg | 3
    elif choice == "l_zero":
        bad[l_addr] = words[l_addr] & ~0x1F
    elif choice == "mod_code":
        # codes 5 to 7, on any layer, used by the job or not
        layer, low = int(rng.integers(4)), int(rng.integers(1, 4))
        field = 3 << (regmap.CFG_MOD + 2 * layer)
        bad[gt.DESC_CFG] = (cfg & ~field) | low << (regmap.CFG_MOD + 2 * layer) | \
            1 << (regmap.CFG_MODX + layer)
    elif choice == "l_over":
        # a 5-bit entry never exceeds P = 32, so 1024-QAM cannot go over
        mod = mod % dp.QAM1024
        l_addr = gt.DESC_L[mod][0]
        bad[l_addr] = (words[l_addr] & ~0x1F) | ((2 << mod) + 1)
    elif choice in ("l_sum", "l_sum_1024"):
        mod = dp.QAM64 if choice == "l_sum" else dp.QAM1024
        bad[gt.DESC_L[mod][0]] = 0x08080808
        bad[gt.DESC_L[mod][1]] = 0x00000001
    elif choice == "ant2":
        # above rank 2, or beside the eight-antenna bit
        bad[gt.DESC_CFG] = cfg | 1 << 4
    elif choice == "sfbc_rank":
        bad[gt.DESC_CFG] = (cfg & ~(3 << 2)) | (2 << 2)
    elif choice == "sfbc_group":
        bad[gt.DESC_SIZE] = size ^ (1 << 16)
    elif choice == "sfbc_count":
        bad[gt.DESC_SIZE] = (size & ~0xFFFF) | ((size & 0xFFFF) - 1)
    elif choice == "mu_wanted":
        # at rank 4 every wanted layer is in range, so the mode is spoiled instead
        bad[gt.DESC_CFG] = (cfg & ~(3 << 6)) | j.rank << 6 if j.rank < 4 else cfg | 3
    else:
        bad[gt.DESC_CFG] = cfg & ~(3 << 2)
    return bad


def regs_lines(rng, jobs, refuse_rate):
    """Descriptor writes that differ from the registers, the commit, and a wait until the
    descriptor has left the shadow. Returns the lines and, per accepted commit, the number
    of actions up to and including its wait."""
    lines, held, ends = [], None, []

    def write_changed(words, resp):
        nonlocal held
        for addr, data in words.items():
            if held is None or held[addr] != data:
                lines.append(f"{addr:03x} {data:08x} 0")
        lines.append(f"{gt.COMMIT:03x} 00000001 {resp}")
        held = dict(words)

    for j in jobs:
        words = gt.register_words(j)
        if rng.random() < refuse_rate:
            write_changed(bad_words(rng, j, words), 2)
        write_changed(words, 0)
        lines.append("wait_shadow")
        ends.append(len(lines))
    return lines, ends


# one case


def noise_weight(rng, groups):
    m = rng.integers(0, 1 << 16, size=groups)
    m[rng.random(groups) < 0.2] = 0
    e = rng.integers(0, 64, size=groups)
    return m, e


PRIOR_SHARE = 0.4
PRIOR_KINDS = (("random", 3), ("second", 3), ("weak", 1), ("agree", 1), ("disagree", 1),
               ("mixed", 1), ("zero", 1))


def draw_priors(seed, specs, fault_rate):
    """Priors per job from a generator of their own, so that a seed keeps every other draw.
    A prior stream fault here never needs the next job's start."""
    rng = np.random.default_rng([seed, gt.CFG_APR])
    kinds = [k for k, _ in PRIOR_KINDS]
    weights = np.array([w for _, w in PRIOR_KINDS], dtype=float)
    for spec in specs:
        if rng.random() >= PRIOR_SHARE:
            continue
        spec.job = replace(spec.job, apr=True)
        spec.prior = kinds[int(rng.choice(len(kinds), p=weights / weights.sum()))]
        if rng.random() < fault_rate:
            per_group = fr.apr_beats(spec.job)
            if rng.random() < 0.5 and spec.job.re_count * per_group > 1:
                beat = int(rng.integers(0, spec.job.re_count * per_group - 1))
                spec.apr_fault = (("short", beat // per_group, beat % per_group),)
            else:
                spec.apr_fault = (("long", int(rng.integers(1, 2 * per_group + 1))),)
    return rng


def draw_case(seed, res_target):
    rng = np.random.default_rng(seed)
    extra = np.random.default_rng([seed, dp.QAM1024])
    antennas = np.random.default_rng([seed, dp.ANT_N])
    flow = pick(rng, FLOWS)
    scenario = pick(rng, SCENARIOS)
    fault_rate = float(rng.choice([0.0, 0.1, 0.25]))
    refuse_rate = 0.0 if fault_rate == 0.0 else 0.05
    tags = [int(t) for t in rng.permutation(256)]

    specs, total = [], 0
    while total < res_target:
        j = draw_job(rng, extra, antennas, tags[len(specs)])
        specs.append(gt.Spec(j, kind=pick(rng, KINDS), snr=0.0))
        total += j.re_count
        if len(specs) == 200:
            break
    bad_tags = tags[len(specs):]
    for index, spec in enumerate(specs):
        spec.snr = 55.0 if spec.kind == "saturated" else draw_snr(rng, spec.job)
        first, last = index == 0, index == len(specs) - 1
        rx_fault, ch_fault = draw_faults(rng, spec.job, first, last, fault_rate)
        if spec.job.ant8:
            rx_fault = half_faults(antennas, spec.job, rx_fault)
        # No two jobs in a row wait for their successor, so contexts never fill with them.
        # Stray beats after such a job would join it when it was cut.
        if index > 0 and needs_next(specs[index - 1]):
            rx_fault = tuple(f for f in rx_fault if f[0] not in RX_NEEDS_NEXT + ("stray",))
            ch_fault = tuple(f for f in ch_fault if f[0] not in CH_NEEDS_NEXT)
        rx_fault = tuple(("tag", bad_tags[index % len(bad_tags)]) if f[0] == "tag" else f
                         for f in rx_fault)
        spec.rx_fault, spec.ch_fault = rx_fault, ch_fault

    prior_rng = draw_priors(seed, specs, fault_rate)

    # a full flow keeps every stream at 100%, so latency is checked on every RE
    meta = {"seed": seed, "flow": flow, "gate_shadow": 1}
    if flow == "busy":
        meta.update(rx_valid=int(rng.integers(40, 101)), ch_valid=int(rng.integers(30, 101)),
                    llr_ready=int(rng.integers(40, 101)))
        meta.update(apr_valid=int(prior_rng.integers(30, 101)))
    elif flow == "stall":
        meta.update(rx_valid=int(rng.integers(70, 101)), ch_valid=int(rng.integers(70, 101)),
                    llr_ready=int(rng.integers(60, 96)), llr_stall=int(rng.integers(50, 400)))
    elif flow == "trickle":
        meta.update(rx_valid=int(rng.integers(5, 30)), ch_valid=int(rng.integers(5, 30)),
                    llr_ready=int(rng.integers(20, 60)))
        meta.update(apr_valid=int(prior_rng.integers(5, 30)))
    return rng, specs, scenario, refuse_rate, meta


def frame_case(seed, res_target):
    """The drawn jobs, their beats on both inputs and what the block takes of them."""
    rng, specs, scenario, refuse_rate, meta = draw_case(seed, res_target)
    jobs = [s.job for s in specs]
    rx, ch, rx_first, ch_first, ch_first_end = [], [], [], [], []
    for spec in specs:
        y, h, m, e = gt.job_stimulus(rng, spec)
        if spec.kind == "noise_weight":
            m, e = noise_weight(rng, len(m))
        rx_first.append(len(rx))
        ch_first.append(len(ch))
        rx += gt.rx_beats(spec, y)
        job_ch = gt.ch_beats(spec, h, m, e)
        ch_first_end.append(len(ch) + next(i + 1 for i, b in enumerate(job_ch) if b.last))
        ch += job_ch
    rx_first.append(len(rx))
    ch_first.append(len(ch))

    out = fr.Outcome()
    fr.frame_rx(jobs, rx, out)
    fr.frame_ch(jobs, ch, out)
    return (rng, specs, scenario, refuse_rate, meta, rx, ch, rx_first, ch_first, ch_first_end,
            out)


def build(seed, res_target):
    (rng, specs, scenario, refuse_rate, meta, rx, ch, rx_first, ch_first, ch_first_end,
     out) = frame_case(seed, res_target)
    jobs = [s.job for s in specs]
    apr, apr_first = prior_stream(seed, specs, out)
    fr.frame_apr(jobs, apr, out)
    expected, res = [], 0
    for index, j in enumerate(jobs):
        taken = out.res[index]
        prior, prior_flags = fr.re_priors(j, out.priors.get(index, {}), taken)
        llr, flags = gt.job_llrs(j, taken, out.groups[index], out.errors,
                                 prior if j.apr else None)
        expected += gt.llr_beats(j, taken, llr, flags | prior_flags,
                                 prior if j.apr else None)
        res += len(taken)

    regs, ends = regs_lines(rng, jobs, refuse_rate)
    if any(line.endswith(" 2") for line in regs):
        out.errors.add("DESC")

    # Each job's first beat on either input waits for that job's commit
    rx_lines = [gt.rx_line(b) for b in rx]
    ch_lines = [gt.ch_line(b) for b in ch]
    apr_lines = [gt.apr_line(b) for b in apr]
    for index in range(len(jobs)):
        if rx_first[index] < rx_first[index + 1]:
            rx_lines[rx_first[index]] += f" {index + 1}"
        if ch_first[index] < ch_first[index + 1]:
            ch_lines[ch_first[index]] += f" {index + 1}"
        if apr_first[index] < apr_first[index + 1]:
            apr_lines[apr_first[index]] += f" {index + 1}"

    if scenario == "flush_random":
        meta.update(flush_plan(rng, specs, rx_first, ch_first, ch_first_end, ends))
        # the prior beats of every job up to the one that the RX cut falls in
        cut = max([m for m in range(len(specs)) if rx_first[m] < meta["flush_rx"]] or [0])
        meta["flush_apr"] = apr_first[cut + 1]
    else:
        # the jobs of a flushed first pass count as done or not by timing
        meta["done_job"] = f"{len(jobs) << 16 | jobs[-1].tag:08x}"
    meta["idle"] = 1
    meta["scenario"] = scenario
    meta["err_status"] = f"{out.error_bits():03x}"
    return regs, rx_lines, ch_lines, apr_lines, expected, meta, specs, res


def prior_stream(seed, specs, out):
    """Prior beats of every job with priors, and where each job's beats begin."""
    rng = np.random.default_rng([seed, gt.CFG_APR, 1])
    beats, first = [], []
    for index, spec in enumerate(specs):
        first.append(len(beats))
        if not spec.job.apr:
            continue
        taken = out.res[index]
        view = (gt.channel_view(spec.job, taken, out.groups[index]) if taken
                else [None] * spec.job.re_count)
        beats += gt.prior_beats(spec, gt.prior_values(spec, view, rng), rng, index + 1)
    first.append(len(beats))
    return beats, first


def flush_plan(rng, specs, rx_first, ch_first, ch_first_end, ends):
    """A first pass over jobs 0 to M-1 with both inputs cut, a flush, then the whole case.

    Job M-1 must end without a later start. The channel stream sends every group up to the
    job that the RX cut falls in, so that no job start is left waiting on either input."""
    candidates = [m for m in range(1, min(4, len(specs) - 1) + 1) if not needs_next(specs[m - 1])]
    if not candidates:
        candidates = [1]
    jobs_before = int(rng.choice(candidates))
    rx_limit = int(rng.integers(1, rx_first[jobs_before] + 1)) if rx_first[jobs_before] else 0
    job_cut = max([m for m in range(jobs_before) if rx_first[m] < rx_limit] or [0])
    ch_floor = ch_first_end[job_cut]
    if any(f[0] == "no_start" for f in specs[job_cut].ch_fault):
        ch_floor = ch_first_end[job_cut + 1]
    ch_limit = int(rng.integers(ch_floor, max(ch_floor, ch_first[job_cut + 1]) + 1))
    return {"flush_ops": ends[jobs_before - 1], "flush_rx": rx_limit, "flush_ch": ch_limit,
            "flush_delay": int(rng.integers(0, 3 * rx_limit + 400))}


def write(folder, seed, res_target):
    regs, rx, ch, apr, expected, meta, specs, res = build(seed, res_target)
    folder.mkdir(parents=True, exist_ok=True)
    header = f"# generated by {COMMAND} --seed {seed} --res {res_target}"
    notes = [f"# {len(specs)} random jobs, {res} REs sent"]
    notes += [f"# job {s.job.tag:02x}: mode {s.job.mode} rank {s.job.rank} mods {s.job.mods}"
              f" antennas {s.job.antennas} res {s.job.re_count} group {s.job.group_size}"
              f" scale {s.job.llr_scale:04x} clip {s.job.llr_clip} {s.kind}"
              f" rx {s.rx_fault} ch {s.ch_fault}"
              + (f" priors {s.prior} {s.apr_fault}" if s.job.apr else "") for s in specs]
    files = {"regs.txt": regs, "rx.txt": rx, "ch.txt": ch, "apr.txt": apr,
             "expected.txt": expected, "meta.txt": notes + [f"{k}={v}" for k, v in meta.items()]}
    for name, lines in files.items():
        (folder / name).write_text("\n".join([header] + lines) + "\n")
    gen_gate_cases.write_counts(folder, f"{COMMAND} --seed {seed} --res {res_target}")
    return f"{folder}: seed {seed}, {len(specs)} jobs, {res} REs, {len(expected)} LLR beats, " \
        f"{meta['scenario']}, {meta['flow']}, ERR_STATUS {meta['err_status']}"


# accuracy closure conditions that a seed reaches


REACH_KEYS = ("clamped", "clamp_re", "dist", "dist_re", "met_max", "met_max_re")


def far_distances(d, valid):
    """Distances at or beyond the 20-bit limit, in all and per RE, where valid."""
    beyond = (np.abs(d) >= gt.DIST_LIMIT) & valid
    return int(np.sum(beyond)), beyond.reshape(len(beyond), -1).any(axis=1)


def full_metrics(metric, valid):
    full = (metric == arith.MET_MAX) & valid
    return int(np.sum(full)), full.reshape(len(full), -1).any(axis=1)


def search_reach(j, sb):
    """Distances and metrics of every member of the hypothesis set, from its own symbols."""
    fx = arith.FIXED
    paths = dp.search(j, sb, fx)
    soft = dp.counter_hypotheses(j, sb, paths, fx)
    flips = dp.flip_paths(j, sb, paths, fx)
    sym = np.concatenate([paths.sym] + [f.sym for f in flips], axis=1)
    valid = soft.member_valid
    dist, dist_re = 0, np.zeros(len(sym), dtype=bool)
    for k in range(j.rank):
        e = dp.cancel(j, sb, sym, k)
        d = e - sb.r_diag[:, None, k, None] * sym[:, :, k]
        count, any_re = far_distances(d, valid[..., None])
        dist, dist_re = dist + count, dist_re | any_re
    return (dist, dist_re) + full_metrics(soft.metric, valid)


def rank1_reach(sb):
    nb = dp.dim_bits(sb.mods[0, 0])
    levels = cst.LEVELS[nb][cst.LEVEL_VALID[nb]]
    d = sb.z[:, 0, :, None] - sb.r_diag[:, 0, None, None] * levels
    return far_distances(d, True) + (0, np.zeros(len(d), dtype=bool))


def sfbc_reach(even, odd):
    """The terms of both SFBC decisions over every PAM value, x2 first, then x1 after the
    cancellation of the decided x2, as the pair detection forms them."""
    fx = arith.FIXED
    nb = dp.dim_bits(even.mods[0, 0])
    levels = cst.LEVELS[nb][cst.LEVEL_VALID[nb]]
    z, r00, r11 = even.z[:, :2], even.r_diag[:, 0, None], even.r_diag[:, 1, None]
    r01 = even.r_off[:, dp.OFF_INDEX[(0, 1)]]
    zo, q00, q11 = odd.z[:, 2:], odd.r_diag[:, 2, None], odd.r_diag[:, 3, None]
    q01 = odd.r_off[:, dp.OFF_INDEX[(2, 3)]]
    x2_terms = ((z[:, 1, 0, None] + r11 * levels, zo[:, 1, 0, None] - q11 * levels),
                (z[:, 1, 1, None] - r11 * levels, zo[:, 1, 1, None] - q11 * levels))
    sh = even.shift(2)
    x2 = [levels[np.argmin(fx.madd(fx.ped(a, sh), fx.ped(b, sh)), axis=1)] for a, b in x2_terms]
    u_re = z[:, 0, 0] + (r01[:, 0] * x2[0] + r01[:, 1] * x2[1])
    u_im = z[:, 0, 1] + (r01[:, 1] * x2[0] - r01[:, 0] * x2[1])
    v_re = zo[:, 0, 0] - (q01[:, 0] * x2[0] - q01[:, 1] * x2[1])
    v_im = zo[:, 0, 1] - (q01[:, 0] * x2[1] + q01[:, 1] * x2[0])
    x1_terms = ((u_re[:, None] - r00 * levels, v_re[:, None] - q00 * levels),
                (u_im[:, None] - r00 * levels, v_im[:, None] + q00 * levels))
    terms = x2_terms + x1_terms
    d = np.stack([t for pair in terms for t in pair], axis=1)
    metric = np.stack([fx.madd(fx.ped(a, sh), fx.ped(b, sh)) for a, b in terms], axis=1)
    return far_distances(d, True) + full_metrics(metric, True)


def job_reach(j, taken, groups):
    """Reach counts of one job's REs, and the column shift of every active column of the
    groups it received, by d."""
    h, y, nvi_m, nvi_e, _ = gt.job_inputs(j, taken, groups)
    fx = arith.FIXED
    rec = dp.factorize(j, h, nvi_m, nvi_e, fx)
    sb = dp.rotate(j, rec, y, fx)
    counts = dict.fromkeys(REACH_KEYS, 0)

    positions = 4 if j.mode == dp.SFBC else j.rank
    raw = gt.unclamped_z(j, rec, y)[:, :positions]
    cut = np.abs(raw) > gt.clamp_bound(j, rec)[:, :positions, None]
    counts["clamped"] = int(np.sum(cut))
    counts["clamp_re"] = int(np.sum(cut.any(axis=(1, 2))))

    if j.mode == dp.SFBC:
        evens = [i for i in range(len(taken)) if taken[i].index % 2 == 0]
        even = sb.take(np.array(evens))
        odd = gt.zero_sideband(even)
        for k, i in enumerate(evens):
            if i + 1 < len(taken) and not taken[i + 1].fill:
                for f in ("z", "r_diag", "r_off"):
                    getattr(odd, f)[k] = getattr(sb, f)[i + 1]
        found = sfbc_reach(even, odd)
    elif j.rank == 1:
        found = rank1_reach(sb)
    else:
        found = search_reach(j, sb)
    counts["dist"], counts["dist_re"] = found[0], int(np.sum(found[1]))
    counts["met_max"], counts["met_max_re"] = found[2], int(np.sum(found[3]))

    words = [groups[k].words for k in sorted(groups)]
    shifts = np.zeros(dp.COL_SHIFT_MAX + 1, dtype=np.int64)
    if words and j.layers > 1:
        hg = np.array([gt.group_from_words(w)[0] for w in words])
        _, _, d, _ = gt.column_shifts(j, hg)
        shifts += np.bincount(d[:, :j.layers].ravel(), minlength=dp.COL_SHIFT_MAX + 1)
    return counts, shifts


def seed_reach(seed, res_target):
    """Reach counts of one seed's case, by antenna count."""
    case = frame_case(seed, res_target)
    specs, out = case[1], case[-1]
    counts = {a: dict.fromkeys(("res",) + REACH_KEYS, 0) for a in (2, 4, 8)}
    shifts = {a: np.zeros(dp.COL_SHIFT_MAX + 1, dtype=np.int64) for a in (2, 4, 8)}
    for index, spec in enumerate(specs):
        j, taken = spec.job, out.res[index]
        if not taken:
            continue
        found, d = job_reach(j, taken, out.groups[index])
        counts[j.antennas]["res"] += len(taken)
        for key, value in found.items():
            counts[j.antennas][key] += value
        shifts[j.antennas] += d
    return counts, shifts


def reach(first, last, res_target):
    """Print the closure conditions each seed reaches and their sums over the range."""
    total = {a: {} for a in (2, 4, 8)}
    seeds_reaching = {}
    columns = ["res"] + list(REACH_KEYS) + [f"d{k}" for k in range(dp.COL_SHIFT_MAX + 1)]
    print("seed ant " + " ".join(f"{c:>10}" for c in columns))
    for seed in range(first, last + 1):
        counts, shifts = seed_reach(seed, res_target)
        for a in (2, 4, 8):
            row = dict(counts[a], **{f"d{k}": int(shifts[a][k]) for k in range(len(shifts[a]))})
            print(f"{seed:4d} {a:3d} " + " ".join(f"{row[c]:>10}" for c in columns))
            for c in columns:
                total[a][c] = total[a].get(c, 0) + row[c]
                if row[c]:
                    seeds_reaching[(a, c)] = seeds_reaching.get((a, c), 0) + 1
    seeds = last - first + 1
    for a in (2, 4, 8):
        print(f"sum  {a:3d} " + " ".join(f"{total[a][c]:>10}" for c in columns))
    for a in (2, 4, 8):
        print(f"hit  {a:3d} " + " ".join(f"{seeds_reaching.get((a, c), 0):>10}"
                                         for c in columns) + f"  (of {seeds} seeds)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--res", type=int, default=2500, help="REs to draw jobs for")
    parser.add_argument("--out", type=pathlib.Path, help="case folder")
    parser.add_argument("--reach", type=int, nargs=2, metavar=("FIRST", "LAST"),
                        help="count the closure conditions of seeds FIRST to LAST, no case")
    args = parser.parse_args()
    if args.reach:
        reach(*args.reach, args.res)
        return 0
    if args.seed is None or args.out is None:
        parser.error("--seed and --out are needed to write a case")
    print(write(args.out, args.seed, args.res))
    return 0


if __name__ == "__main__":
    sys.exit(main())
