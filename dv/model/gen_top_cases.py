#!/usr/bin/env python3
"""Write the top-level cases, dv/tests/cases/top/<test>/{regs,rx,ch,apr,expected,meta}.txt."""

import argparse
import pathlib
import re
import sys
from dataclasses import dataclass, field, replace

import numpy as np

import arith
import constellation as cst
import datapath as dp
import framing as fr
import priors
import stimulus as st
from framing import llr_beats
from gen_qr_cases import full_scale_part

# The random generator takes the register map from here too
from regmap import COMMIT, DESC_CFG, DESC_L, DESC_LLR, DESC_SIZE, register_words  # noqa: F401

# Status registers and their bits
STATUS, IRQ_STATUS, ERR_STATUS, ERR_JOB, DONE_JOB = 0x00C, 0x010, 0x018, 0x01C, 0x020
IRQ_JOB_DONE, IRQ_SHADOW_FREE = 1 << 0, 1 << 1
# SHADOW_PENDING, FLUSHING and the contexts in use. BUSY is left out, as it follows traffic.
STATUS_MASK = 0xF3
CFG_APR = 28

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUT = ROOT / "dv" / "tests" / "cases" / "top"
COMMAND = "build/model/venv/bin/python dv/model/gen_top_cases.py"


def package_figure(name):
    """A sum of integers and other figures of rtl/lcw_pkg.sv, such as LAT."""
    text = (ROOT / "rtl" / "lcw_pkg.sv").read_text()
    values = {}
    for key, expr in re.findall(r"localparam int unsigned (\w+) = ([\w +]+);", text):
        terms = expr.replace(" ", "").split("+")
        if all(t.isdigit() or t in values for t in terms):
            values[key] = sum(int(t) if t.isdigit() else values[t] for t in terms)
    return values[name]


# The testbench reads LAT from the package itself. Cases that state it must agree.
LAT = package_figure("LAT")

RESET_JOB = dp.Job()

# Full-expansion and 24-extension L vectors
L_FULL = {dp.QPSK: (2, 2), dp.QAM16: (4, 4, 4, 4)}
L64_24 = {dp.QAM64: (6, 6, 4, 4, 2, 2, 0, 0)}
L16_PARTIAL = {dp.QAM16: (4, 3, 2, 1)}

# kinds whose received vectors are built exactly, without noise
NOISELESS = ("ties", "r5", "d2")


@dataclass
class Spec:
    job: dp.Job
    kind: str = "rayleigh"
    snr: float = 20.0
    rx_fault: tuple = ()
    ch_fault: tuple = ()
    gains: tuple = ()       # amplitude of each layer's channel column, 1 when empty
    prior: str = ""         # how the prior bytes are drawn (prior_values), for jobs with priors
    apr_fault: tuple = ()
    same_as: int = -1       # reuse the stimulus of this earlier spec of the test
    nvi: str = ""           # "zero" or "tiny" noise weight in place of the drawn one
    gate: int = 0           # the job's first beat on each input waits for this many commits
    apr_gate: int = 0       # the job's first prior beat waits for this many commits instead


@dataclass
class Test:
    name: str
    note: str
    specs: list
    meta: dict = field(default_factory=dict)
    all_minus_one: bool = False     # every LLR must be -1, as with an all-zero channel
    # A test placed among older ones draws from the seed of the one named here, so that the
    # tests behind it keep their seeds and their stimulus.
    seed_from: str = ""
    regs: list = None       # register actions in place of regs_lines() of the jobs
    reg_errors: tuple = ()  # error bits that those register actions raise
    first_gate: int = 0     # the first job's first beats wait for this many accepted commits
    apr_lead: int = 0       # prior beats without a start ahead of every commit
    apr_evicted: tuple = ()  # jobs that leave the prior queue unpassed, as the model frames them
    reg_cleared: tuple = ()  # error bits that a W1C of the register actions clears for good


def job(tag, res, group, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), lvec=None, **kw):
    lv = dict(dp.DEFAULT_L)
    lv.update(lvec or {})
    return dp.Job(mode=mode, rank=rank, mods=tuple(mods), tag=tag, re_count=res,
                  group_size=group, lvec=lv, **kw)


# registers


def regs_lines(jobs):
    """Every descriptor register for the first job, then only what changes."""
    lines, held = [], None
    for index, j in enumerate(jobs):
        if index > 0:
            lines.append("wait_shadow")
        words = dict(register_words(j))
        if getattr(j, "apr", False):
            words[DESC_CFG] |= 1 << CFG_APR
        for addr, data in words.items():
            if held is None or held[addr] != data:
                lines.append(f"{addr:03x} {data:08x} 0")
        lines.append(f"{COMMIT:03x} 00000001 0")
        held = words
    return lines


# stimulus


def scale_for(layers, n0):
    return (st.SAMPLE_MAX + 1) / (st.HEADROOM * np.sqrt(layers + n0))


def symbols(rng, mod, count):
    q = int(dp.qm(mod))
    bits = rng.integers(0, 2, size=(count, q))
    return st.nr_modulate(bits, q)


def job_stimulus(rng, spec):
    """Received vectors (N, antenna, 2), channel groups (G, layer, antenna, 2) and NVI."""
    if isinstance(spec, AccSpec):
        return acc_stimulus(rng, spec)
    j = spec.job
    n, groups = j.re_count, j.group_count()
    layers = j.layers
    antennas = j.antennas
    width = max(antennas, dp.BEAT_ANT_N)
    n0 = 10.0 ** (-spec.snr / 10.0)
    gains = np.ones(4)
    gains[:len(spec.gains)] = spec.gains
    scale = scale_for(np.sum(gains[:layers] ** 2) if spec.gains else layers, n0)

    h = (rng.standard_normal((groups, 4, width))
         + 1j * rng.standard_normal((groups, 4, width))) / np.sqrt(2)
    if spec.gains:
        h = h * gains[None, :, None]
    if spec.kind == "d2":
        # orthogonal columns of 1000 on antennas 0 and 1, the wanted layer's symbol a corner
        h[:] = 0
        h[:, 0, 0] = h[:, 1, 1] = 1000 / scale
    if spec.kind == "deficient":
        h[:, 1] = h[:, 0] * rng.choice([1, -1, 1j], size=(groups, 1))
    if spec.kind == "fullscale":
        # every part of a column scales to 2^13, so the first R(k,k) saturates
        parts = np.array([full_scale_part(j.layer_mod(l)) for l in range(4)], dtype=float)
        signs = rng.choice([-1.0, 1.0], size=h.shape + (2,))
        h = (signs[..., 0] + 1j * signs[..., 1]) * parts[None, :, None] / scale
    if spec.kind in ("ties", "r5"):
        h[:] = 0
        for layer in range(layers):
            h[:, layer, layer] = 0.5 if spec.kind == "ties" else (1.0, 3.0)[layer] / 4
    x = np.stack([symbols(rng, j.layer_mod(l), n) for l in range(4)], axis=1)
    if spec.kind == "d2":
        q = int(dp.qm(j.mods[j.wanted]))
        x[::2, j.wanted] = ((1 << q // 2) - 1) * (1 + 1j) / np.sqrt(cst.ENERGY[q])
    group_of = np.arange(n) // j.group_size
    hk = h[group_of]
    if j.mode == dp.SFBC:
        y = np.zeros((n, width), dtype=complex)
        for even in range(0, n, 2):
            x1, x2 = x[even, 0], x[even, 1]
            y[even] = hk[even, 0] * x1 - hk[even, 1] * np.conj(x2)
            if even + 1 < n:
                y[even + 1] = hk[even + 1, 0] * x2 + hk[even + 1, 1] * np.conj(x1)
    else:
        y = np.einsum("nla,nl->na", hk[:, :layers], x[:, :layers])
    if spec.kind == "r5":
        # x2's real part sees 2.0 through R = 3 on the even RE and -2.5 through R = 1 on the odd
        unit = 0.25 / np.sqrt(2)
        for even in range(0, n - 1, 2):
            y[even, 1] = -2.0 * unit + 1j * y[even, 1].imag
            y[even + 1, 0] = -2.5 * unit + 1j * y[even + 1, 0].imag
    if spec.kind == "ties":
        # half the layers exactly between two levels, so metrics tie
        y = np.where(rng.random((n, width)) < 0.5, 0, y)
    noise = (rng.standard_normal((n, width)) + 1j * rng.standard_normal((n, width))) / np.sqrt(2)
    if spec.kind not in NOISELESS:
        y = y + np.sqrt(n0) * noise
    if spec.kind == "zero":
        h[:] = 0
    y = y * scale
    if spec.kind == "saturated":
        y = y * 8
    h_int = st.to_int16(st.pairs(h * scale))
    y_int = st.to_int16(st.pairs(y))

    # antennas and layers the job does not use carry data it must ignore
    junk = rng.integers(-32768, 32768, size=h_int.shape)
    h_int[:, layers:] = junk[:, layers:]
    if j.ant2:
        h_int[:, :, antennas:] = junk[:, :, antennas:]
        y_int[:, antennas:] = rng.integers(-32768, 32768, size=y_int[:, antennas:].shape)
    m, e = st.nvi_fields(np.full(groups, 1.0 / (scale * scale * n0)))
    if spec.nvi == "zero":
        m = np.zeros_like(m)
    elif spec.nvi == "tiny":
        m, e = np.ones_like(m), np.zeros_like(e)
    return y_int, h_int, m, e


# beats


def word16(values):
    word = 0
    for i, v in enumerate(np.ravel(values)):
        word |= (int(v) & 0xFFFF) << (16 * i)
    return word


def channel_words(h, nvi_m, nvi_e):
    """256-bit words of one group, h (layer, antenna, 2): two beats per four antennas, then
    the noise weight."""
    words = []
    for first in range(0, h.shape[1], dp.BEAT_ANT_N):
        part = h[:, first:first + dp.BEAT_ANT_N]
        words += [word16(part[0]) | word16(part[1]) << 128, word16(part[2]) | word16(part[3]) << 128]
    return tuple(words) + (int(nvi_m) | int(nvi_e) << 16,)


def group_from_words(words):
    """Channel (layer, antenna, 2) and noise weight of a group's three or five words."""
    antennas = dp.BEAT_ANT_N * (len(words) - 1) // 2
    h = np.zeros((4, antennas, 2), dtype=np.int64)
    for layer in range(4):
        for a in range(antennas):
            word = words[2 * (a // dp.BEAT_ANT_N) + layer // 2] >> (128 * (layer % 2))
            for d in range(2):
                v = (word >> (32 * (a % dp.BEAT_ANT_N) + 16 * d)) & 0xFFFF
                h[layer, a, d] = v - 0x10000 if v & 0x8000 else v
    return h, words[-1] & 0xFFFF, (words[-1] >> 16) & 0x3F


def half_beats(j, y, i):
    """The two beats of RE i of an eight-antenna job. TUSER[1] is the half flag on non-start
    beats, and the other tag bits carry the job's tag, which the block does not read there."""
    count = j.re_count
    first = fr.RxBeat(y=y[i, :dp.BEAT_ANT_N], start=i == 0,
                      tag=j.tag if i == 0 else j.tag & 0xFE, last=False)
    second = fr.RxBeat(y=y[i, dp.BEAT_ANT_N:], start=False, tag=j.tag | 1, last=i == count - 1)
    return [first, second]


def rx_beats_ant8(spec, y):
    j = spec.job
    res = [half_beats(j, y, i) for i in range(j.re_count)]
    for fault in spec.rx_fault:
        name, k = fault[0], fault[1] if len(fault) > 1 else None
        if name == "short":
            res = res[:k + 1]
            res[-1][-1].last = True
        elif name == "cut":
            res = res[:k]
        elif name == "long":
            extra = [half_beats(j, y, i % j.re_count) for i in range(1, k + 1)]
            for beat in [b for re_beats in res[-1:] + extra for b in re_beats]:
                beat.last = False
            res += extra
            res[-1][-1].last = True
        elif name == "long_start":
            # k REs past the count, the last of them opened by a start with the job's own tag
            extra = [half_beats(j, y, i % j.re_count) for i in range(1, k + 1)]
            for beat in [b for re_beats in res[-1:] + extra for b in re_beats]:
                beat.last = False
            for index, re_beats in enumerate(extra):
                re_beats[0].start = index == k - 1
                re_beats[0].tag = j.tag if index == k - 1 else j.tag & 0xFE
            res += extra
            res[-1][-1].last = True
        elif name == "no_tlast":
            res[-1][-1].last = False
        elif name == "no_start":
            res[0][0].start = False
            res[0][0].tag = j.tag & 0xFE
        elif name == "tag":
            res[0][0].tag = k
        elif name == "half_drop":
            # RE k sent as one beat. The start flag and TLAST may move to the beat that is left.
            part, keep_flags = fault[2], fault[3]
            gone = res[k].pop(part)
            if keep_flags and gone.start:
                res[k][0].start, res[k][0].tag = True, j.tag
            if keep_flags and gone.last:
                res[k][0].last = True
        elif name == "half_extra":
            # RE k sent as three beats, the copy right behind the beat it repeats
            part, move_last = fault[2], fault[3]
            copy = replace(res[k][part], start=False, tag=res[k][part].tag & 0xFE | part)
            copy.last = move_last and res[k][part].last
            if copy.last:
                res[k][part].last = False
            res[k].insert(part + 1, copy)
        else:
            raise ValueError(f"RX fault {name} at eight antennas")
    return [beat for re_beats in res for beat in re_beats]


def rx_beats(spec, y):
    j = spec.job
    if j.ant8:
        return rx_beats_ant8(spec, y)
    beats = [fr.RxBeat(y=y[i], start=i == 0, tag=j.tag, last=i == j.re_count - 1)
             for i in range(j.re_count)]
    for fault in spec.rx_fault:
        if fault[0] == "short":
            # TLAST on RE k, and the REs after it never sent
            beats = beats[:fault[1] + 1]
            beats[-1].last = True
        elif fault[0] == "cut":
            # only k REs, no TLAST, the next job's start follows
            beats = beats[:fault[1]]
        elif fault[0] == "long":
            beats[-1].last = False
            beats += [fr.RxBeat(y=y[i % j.re_count], start=False, tag=j.tag,
                                last=i == fault[1] - 1) for i in range(fault[1])]
        elif fault[0] == "long_start":
            # k REs past the count, the last of them a start with the job's own tag
            beats[-1].last = False
            beats += [fr.RxBeat(y=y[i % j.re_count], start=i == fault[1] - 1, tag=j.tag,
                                last=i == fault[1] - 1) for i in range(fault[1])]
        elif fault[0] == "no_tlast":
            beats[-1].last = False
        elif fault[0] == "no_start":
            beats[0].start = False
        elif fault[0] == "tag":
            beats[0].tag = fault[1]
        elif fault[0] == "ended_start":
            # one RE ahead of the job's start, a start with tag k and TLAST
            beats = [fr.RxBeat(y=y[0], start=True, tag=fault[1], last=True)] + beats
        elif fault[0] == "stray":
            # k beats without the start flag ahead of the job's start
            beats = [fr.RxBeat(y=y[i], start=False, tag=j.tag, last=False)
                     for i in range(fault[1])] + beats
        elif fault[0] == "stray_run":
            # a start with tag k and as many beats as the job has REs ahead of the job's own
            # start, TLAST on the last of them
            beats = [fr.RxBeat(y=y[i], start=i == 0, tag=fault[1] if i == 0 else j.tag,
                               last=i == j.re_count - 1) for i in range(j.re_count)] + beats
        elif fault[0] == "tlast_at":
            # a spurious TLAST on RE k, the REs after it still sent
            beats[fault[1]].last = True
        elif fault[0] == "again":
            # the job's own beats, correctly framed, behind whatever the faults before sent
            beats += [fr.RxBeat(y=y[i], start=i == 0, tag=j.tag, last=i == j.re_count - 1)
                      for i in range(j.re_count)]
    return beats


def ch_beats(spec, h, nvi_m, nvi_e):
    j = spec.job
    faults = dict((f[0], f[1:]) for f in spec.ch_fault)
    count = j.group_count()
    if "early" in faults:
        # the stream ends its job after group k
        count = faults["early"][0] + 1
    beats = []
    for g in range(count):
        words = list(channel_words(h[g], nvi_m[g], nvi_e[g]))
        end = g == count - 1 and "no_end" not in faults
        if faults.get("short") == (g,):
            words = words[:2]
        if faults.get("long") == (g,):
            words.append(words[0])
        if faults.get("beats", (None,))[0] == g:
            # a source that counts antennas wrongly, the noise beat still last
            count_sent = faults["beats"][1]
            body = (words[:-1] * 2)[:count_sent - 1]
            words = body + [words[-1]]
        # a cut group sends its first k beats without TLAST, and the next job's start follows
        cut = faults.get("cut", (None, 0))[0] == g
        if cut:
            words = words[:faults["cut"][1]]
        for b, word in enumerate(words):
            beats.append(fr.ChBeat(data=word, start=g == 0 and b == 0 and "no_start" not in faults,
                                   end=end, tag=j.tag, last=b == len(words) - 1 and not cut))
        if cut:
            break
    if "tag" in faults:
        beats[0].tag = faults["tag"][0]
    if "late_packet" in faults:
        # one packet with the start and end flags and tag k ahead of the job's own packets
        words = channel_words(h[0], nvi_m[0], nvi_e[0])
        beats = [fr.ChBeat(data=word, start=b == 0, end=True, tag=faults["late_packet"][0],
                           last=b == len(words) - 1) for b, word in enumerate(words)] + beats
    if "stray_after" in faults:
        # the last packet again, without start and end flags, after the job's packets
        beats += [replace(beat, start=False, end=False) for beat in beats[-3:]]
    if "end_after" in faults:
        # k packets without a start flag after the job's packets, the end flag on the last
        packets = faults["end_after"][0]
        for p in range(packets):
            words = channel_words(h[p % count], nvi_m[p % count], nvi_e[p % count])
            beats += [fr.ChBeat(data=word, start=False, end=p == packets - 1, tag=j.tag,
                                last=b == len(words) - 1) for b, word in enumerate(words)]
    return beats


def gated(beats, gate):
    """A job's beats, the first of them held back until gate commits were accepted."""
    if gate and beats:
        beats[0].gate = gate
    return beats


def gate_field(beat):
    gate = getattr(beat, "gate", 0)
    return f" {gate}" if gate else ""


def rx_line(beat):
    data = word16(beat.y)
    user = int(beat.start) | beat.tag << 1
    return f"{data:032x} {user:03x} {int(beat.last)}{gate_field(beat)}"


def ch_line(beat):
    user = int(beat.start) | int(beat.end) << 1 | beat.tag << 2
    return f"{beat.data:064x} {user:03x} {int(beat.last)}{gate_field(beat)}"


# expected output


# Sideband fields that an SFBC pair takes from its even RE. The odd RE supplies the rest: its
# rotated vector, its R and its priors.
PAIR_KEEP = ("layer", "mods", "gsh", "nvi_m", "nvi_e", "pshift")


def pair_fields(template):
    return [f for f in template.__dataclass_fields__
            if f not in PAIR_KEEP and isinstance(getattr(template, f), np.ndarray)]


def zero_sideband(template):
    zero = dp.Sideband(*(np.copy(getattr(template, f)) for f in template.__dataclass_fields__))
    for f in pair_fields(zero):
        getattr(zero, f)[:] = 0
    return zero


def job_inputs(j, taken, groups):
    """Channel, received vector, noise weight and error flag of every RE the job sends."""
    n = len(taken)
    width = dp.ANT_N if j.ant8 else dp.BEAT_ANT_N
    h = np.zeros((n, 4, width, 2), dtype=np.int64)
    y = np.zeros((n, width, 2), dtype=np.int64)
    nvi_m = np.zeros(n, dtype=np.int64)
    nvi_e = np.zeros(n, dtype=np.int64)
    flags = np.zeros(n, dtype=bool)
    for i, re_taken in enumerate(taken):
        flags[i] = re_taken.err
        if re_taken.fill:
            continue
        group = groups[re_taken.index // j.group_size]
        h[i], nvi_m[i], nvi_e[i] = group_from_words(group.words)
        flags[i] |= group.err
        y[i] = re_taken.y
    return h, y, nvi_m, nvi_e, flags


def qam1024_positions(j, taken, groups):
    """How many REs of the job carry 1024-QAM at each tree position."""
    h, _, nvi_m, nvi_e, _ = job_inputs(j, taken, groups)
    rec = dp.factorize(j, h, nvi_m, nvi_e, arith.FIXED)
    counts = {}
    for position in range(j.layers):
        count = int(np.sum(rec.mods[:, position] == dp.QAM1024))
        if count:
            counts[position] = count
    return counts


def job_llrs(j, taken, groups, errors, prior=None):
    """LLRs and error flags of every RE the job sends, in order. prior holds the prior bytes
    of every RE in its LLR group's order, for a job with priors."""
    n = len(taken)
    h, y, nvi_m, nvi_e, flags = job_inputs(j, taken, groups)
    rec = dp.factorize(j, h, nvi_m, nvi_e, arith.FIXED)
    sb = dp.rotate(j, rec, y, arith.FIXED)
    if prior is not None:
        sb = dp.attach_priors(j, sb, prior, arith.FIXED)
    if j.mode != dp.SFBC:
        return dp.detect_job(j, sb, arith.FIXED), flags

    llr = np.zeros((n, j.llr_count()), dtype=np.int64)
    evens = [i for i in range(n) if taken[i].index % 2 == 0]
    partner = sb.take(np.array(evens))
    pair_sb = zero_sideband(partner)
    for k, i in enumerate(evens):
        if i + 1 < n and not taken[i + 1].fill:
            for f in pair_fields(sb):
                getattr(pair_sb, f)[k] = getattr(sb, f)[i + 1]
        elif i + 1 < n:
            pass  # a fill RE completes the pair as a zero RE
        elif not taken[i].fill:
            errors.add("SFBC_LONE")
            flags[i] = True
    x1, x2 = dp.detect_job(j, partner, arith.FIXED, pair_sb)
    for k, i in enumerate(evens):
        llr[i] = x1[k]
        if i + 1 < n:
            llr[i + 1] = x2[k]
    return llr, flags


def framed(test, seed):
    """The case's stimulus and how the block frames it."""
    rng = np.random.default_rng(seed)
    jobs = [s.job for s in test.specs]
    rx, ch, stimulus = [], [], []
    for spec in test.specs:
        y, h, m, e = stimulus[spec.same_as] if spec.same_as >= 0 else job_stimulus(rng, spec)
        stimulus.append((y, h, m, e))
        rx += gated(rx_beats(spec, y), spec.gate)
        ch += gated(ch_beats(spec, h, m, e), spec.gate)
    out = fr.Outcome()
    fr.frame_rx(jobs, rx, out)
    fr.frame_ch(jobs, ch, out)
    apr = prior_stream(test, seed, jobs, out)
    evicted = (set(test.apr_evicted) if test.apr_evicted
               else fr.parse_evicted(str(test.meta.get("apr_evicted", ""))))
    fr.frame_apr(jobs, apr, out, evicted)
    return jobs, rx, ch, apr, out


def build(test, seed):
    jobs, rx, ch, apr, out = framed(test, seed)
    expected = []
    positions = []
    for index, j in enumerate(jobs):
        taken = out.res[index]
        if not taken:
            raise ValueError(f"{test.name}: job {j.tag:#x} sends nothing")
        prior, prior_flags = fr.re_priors(j, out.priors.get(index, {}), taken)
        llr, flags = job_llrs(j, taken, out.groups[index], out.errors,
                              prior if has_priors(j) else None)
        flags |= prior_flags
        if test.specs[index].kind == "zero" and has_priors(j):
            zero_channel_check(test, j, taken, prior, llr)
        if has_priors(j) and not np.any(prior):
            # zero priors must give exactly the LLRs of the same job without priors
            plain, _ = job_llrs(replace(j, apr=False), taken, out.groups[index], set())
            if np.any(plain != llr):
                raise ValueError(f"{test.name}: job {j.tag:#x} with zero priors differs from"
                                 " the same job without priors")
        if test.all_minus_one and np.any(llr != -1):
            raise ValueError(f"{test.name}: job {j.tag:#x} has LLRs other than -1")
        expected += llr_beats(j, taken, llr, flags, prior if has_priors(j) else None)
        if dp.QAM1024 in j.mods[:j.layers] and j.mode != dp.SFBC:
            counts = qam1024_positions(j, taken, out.groups[index])
            positions.append(f"{j.tag:02x} " + " ".join(f"{p}:{c}" for p, c in counts.items()))
    out.errors.update(test.reg_errors)
    errors = out.error_bits() & ~sum(1 << fr.ERR[name] for name in test.reg_cleared)
    rx_lines = [rx_line(b) for b in rx]
    ch_lines = [ch_line(b) for b in ch]
    apr_lines = [apr_line(b) for b in apr]
    if test.first_gate:
        rx_lines[0] += f" {test.first_gate}"
        ch_lines[0] += f" {test.first_gate}"
        if apr_lines:
            apr_lines[test.apr_lead] += f" {test.first_gate}"
    regs = regs_lines(jobs) if test.regs is None else test.regs
    return regs, rx_lines, ch_lines, apr_lines, expected, errors, positions, out


def write(test, seed):
    regs, rx, ch, apr, expected, errors, positions, framing = build(test, seed)
    header = f"# generated by {COMMAND} (seed {seed})"
    meta = {"seed": seed, **test.meta}
    if test.apr_evicted:
        # the case reader frames the prior stream with the same evicted jobs
        meta["apr_evicted"] = ",".join(str(j) for j in sorted(test.apr_evicted))
    meta["err_status"] = f"{errors:03x}"
    folder = OUT / test.name
    folder.mkdir(parents=True, exist_ok=True)
    notes = [f"# {test.note}", "# Es/N0 per job (dB): " + ", ".join(
        f"{s.job.tag:02x} {s.kind} " + ("no noise" if s.kind in NOISELESS else f"{s.snr:g}")
        for s in test.specs)]
    if positions:
        notes.append("# REs with 1024-QAM at tree position p (p:count) per job: " +
                     ", ".join(positions))
    if any(isinstance(s, AccSpec) for s in test.specs):
        notes += acc_reach(test, framing)
    files = {"regs.txt": regs, "rx.txt": rx, "ch.txt": ch, "expected.txt": expected,
             "meta.txt": notes + [f"{k}={v}" for k, v in meta.items()]}
    if apr:
        files["apr.txt"] = apr
    elif (folder / "apr.txt").exists():
        (folder / "apr.txt").unlink()
    for name, lines in files.items():
        (folder / name).write_text("\n".join([header] + lines) + "\n")
    res = sum(1 for line in rx)
    return f"{test.name}: {len(test.specs)} jobs, {res} RX beats, {len(expected)} LLR beats, " \
        f"ERR_STATUS {errors:03x}"


# tests


def every_mod_jobs(tag, rank, mode=dp.SU, res=24, group=6, **kw):
    jobs = []
    for mod in range(4):
        jobs.append(job(tag + mod, res, group, mode, rank, (mod,) * 4, **kw))
    return jobs


def tests():
    lat = {"measure": "lat"}
    busy = {"rx_valid": 80, "ch_valid": 70, "llr_ready": 70}
    stall = {"rx_valid": 90, "ch_valid": 90, "llr_ready": 80, "llr_stall": 300}
    out = []

    out.append(Test("r1_qpsk", "rank-1 QPSK end to end at constant latency",
                    [Spec(job(0x10, 36, 6), snr=6)], lat))

    for rank, snr in ((2, 18), (3, 20), (4, 22)):
        specs = [Spec(j, snr=snr) for j in every_mod_jobs(0x20 + 0x10 * rank, rank)]
        mixed = [job(0x28 + 0x10 * rank, 24, 4, rank=rank, mods=(3, 0, 2, 1)),
                 job(0x29 + 0x10 * rank, 24, 3, rank=rank, mods=(1, 3, 0, 2), lvec=L64_24),
                 job(0x2A + 0x10 * rank, 18, 6, rank=rank, mods=(1, 0, 1, 0), lvec=L_FULL),
                 job(0x2B + 0x10 * rank, 18, 6, rank=rank, mods=(2, 2, 2, 2), lvec=L64_24,
                     llr_scale=0x180, llr_clip=40)]
        specs += [Spec(j, snr=snr) for j in mixed]
        out.append(Test(f"r{rank}_mods", f"rank {rank}, every modulation and mixed per layer",
                        specs, stall if rank == 4 else busy))

    mu = []
    for rank in (2, 3, 4):
        for wanted in range(rank):
            mods = tuple(int(m) for m in np.roll((1, 2, 0, 3), wanted + rank))
            mu.append(Spec(job(0x60 + 4 * rank + wanted, 12, 6, dp.MU, rank, mods,
                               wanted=wanted), snr=20))
    out.append(Test("mu_wanted", "multi-user, the wanted layer at every position", mu, busy))

    sfbc = [Spec(job(0x70 + mod, 24, 2 * (mod + 1), dp.SFBC, 2, (mod, 3, 3, 3)), snr=8 + 6 * mod)
            for mod in range(4)]
    sfbc.append(Spec(job(0x74, 12, 12, dp.SFBC, 2), kind="r5"))
    out.append(Test("sfbc", "SFBC pairs of every modulation and the R5 pair", sfbc, lat))

    out.append(Test("sfbc_lone", "SFBC job ending on an even RE, then a good SFBC job",
                    [Spec(job(0x78, 12, 4, dp.SFBC, 2, (1, 0, 0, 0)), snr=14, rx_fault=(("short", 6),)),
                     Spec(job(0x79, 12, 4, dp.SFBC, 2, (1, 0, 0, 0)), snr=14)], {}))

    ant2 = [Spec(job(0x80, 12, 6, ant2=True, mods=(2, 0, 0, 0)), snr=16),
            Spec(job(0x81, 24, 6, rank=2, ant2=True, mods=(3, 3, 0, 0)), snr=30),
            Spec(job(0x82, 12, 3, rank=2, ant2=True, mods=(1, 1, 0, 0), lvec=L_FULL), snr=16),
            Spec(job(0x83, 12, 6, dp.MU, 2, (2, 1, 0, 0), ant2=True, wanted=1), snr=20),
            Spec(job(0x84, 12, 4, dp.SFBC, 2, (2, 0, 0, 0), ant2=True), snr=20)]
    out.append(Test("ant2", "2x2 operation, antennas 2 and 3 carry data to ignore", ant2, busy))

    groups = [Spec(job(0x90, 12, 1, rank=2, mods=(1, 1, 0, 0)), snr=16),
              Spec(job(0x91, 23, 5, rank=3, mods=(2, 0, 1, 0)), snr=20),
              Spec(job(0x92, 25, 7, rank=4, mods=(0, 0, 0, 0)), snr=10),
              Spec(job(0x93, 13, 3, mods=(3, 0, 0, 0)), snr=22),
              Spec(job(0x94, 20, 6, rank=2, mods=(3, 2, 0, 0)), snr=26)]
    out.append(Test("groups", "groups of 1, 6 and odd sizes", groups, lat))

    mixed_modes = [
        job(0xA0, 12, 6), job(0xA1, 12, 6, rank=2, mods=(1, 2, 0, 0)),
        job(0xA2, 12, 6, dp.MU, 3, (0, 1, 2, 0), wanted=2),
        job(0xA3, 12, 6, dp.SFBC, 2, (2, 0, 0, 0)),
        job(0xA4, 12, 12, rank=4, mods=(3, 3, 3, 3)),
        job(0xA5, 12, 6, rank=3, mods=(1, 1, 1, 0), lvec=L_FULL),
        job(0xA6, 12, 6, rank=2, ant2=True, mods=(3, 1, 0, 0)),
        job(0xA7, 12, 12, rank=4, mods=(0, 1, 2, 3), llr_clip=9),
        job(0xA8, 12, 6, dp.MU, 4, (3, 2, 1, 0), wanted=0),
        job(0xA9, 12, 6, rank=2, mods=(2, 2, 0, 0), lvec=L64_24)]
    out.append(Test("jobs", "back-to-back jobs of 12 REs in mixed modes at full rate",
                    [Spec(j, snr=20) for j in mixed_modes], {"measure": "lat,rate"}))

    deficient = [Spec(job(0xB0 + r, 12, 6, rank=r, mods=(1,) * 4), kind="deficient", snr=20)
                 for r in (2, 3, 4)]
    deficient += [Spec(job(0xB4 + r, 12, 4, rank=r, mods=(2,) * 4), kind="zero", snr=20)
                  for r in (1, 2, 4)]
    deficient.append(Spec(job(0xB8, 12, 4, dp.SFBC, 2, (1, 0, 0, 0)), kind="zero"))
    deficient.append(Spec(job(0xB9, 12, 4, dp.MU, 3, (1, 2, 3, 0), wanted=1), kind="deficient"))
    out.append(Test("deficient", "rank-deficient and all-zero channels", deficient, busy))

    saturated = [Spec(job(0xC0 + r, 12, 6, rank=r, mods=(r - 1,) * 4), kind="saturated", snr=55)
                 for r in (1, 2, 3, 4)]
    saturated.append(Spec(job(0xC5, 12, 6, dp.SFBC, 2, (3, 0, 0, 0)), kind="saturated", snr=55))
    out.append(Test("saturated", "saturated samples with a tiny noise variance", saturated, lat))

    ties = [Spec(job(0xD0 + r, 12, 6, rank=r, mods=(1,) * 4), kind="ties") for r in (1, 2, 3, 4)]
    ties.append(Spec(job(0xD5, 12, 6, rank=3, mods=(0, 2, 3, 0), lvec=L16_PARTIAL), kind="ties"))
    ties.append(Spec(job(0xD6, 12, 6, dp.MU, 4, (1, 1, 1, 1), wanted=2), kind="ties"))
    ties.append(Spec(job(0xD7, 12, 6, dp.SFBC, 2, (1, 0, 0, 0)), kind="ties"))
    out.append(Test("ties", "exact metric ties", ties, busy))

    good = job(0xEF, 24, 6, rank=2, mods=(1, 2, 0, 0))

    def errtest(name, note, specs):
        tail = replace(good, tag=specs[-1].job.tag + 1)
        out.append(Test(name, note, specs + [Spec(tail, snr=20)], busy))

    errtest("err_short", "RX TLAST before the RE count, then a good job",
            [Spec(job(0xE0, 24, 6, rank=3, mods=(1, 1, 1, 0)), snr=20, rx_fault=(("short", 9),))])
    errtest("err_long", "more RX beats than the RE count, then a good job",
            [Spec(job(0xE2, 12, 6, rank=2, mods=(2, 2, 0, 0)), snr=20, rx_fault=(("long", 5),))])
    errtest("err_tlast", "no RX TLAST on the last RE, then a good job",
            [Spec(job(0xE4, 12, 4, mods=(1, 0, 0, 0)), snr=14, rx_fault=(("no_tlast",),))])
    errtest("err_end", "no end flag on the last channel group, then a good job",
            [Spec(job(0xE6, 12, 6, rank=2, mods=(0, 1, 0, 0)), snr=14, ch_fault=(("no_end",),))])
    errtest("err_tag", "RX start with the tag of no queued job, then a good job",
            [Spec(job(0xE8, 24, 6, rank=2, mods=(1, 1, 0, 0)), snr=16),
             Spec(job(0xE9, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=16, rx_fault=(("tag", 0x5A),))])
    errtest("err_s1", "lost RX start while later jobs are committed (S1)",
            [Spec(job(0xF4, 24, 6, rank=2, mods=(2, 0, 0, 0)), snr=20),
             Spec(job(0xF5, 12, 6, rank=2, mods=(2, 0, 0, 0)), snr=20, rx_fault=(("no_start",),)),
             Spec(job(0xF6, 12, 6, rank=3, mods=(1, 1, 1, 0)), snr=20)])
    errtest("err_s2", "13-RE job in groups of 12, then a job whose first group is factored (S2)",
            [Spec(job(0xF0, 13, 12, rank=2, mods=(1, 1, 0, 0)), snr=16),
             Spec(job(0xF1, 12, 6, rank=4, mods=(0, 0, 0, 0)), snr=10)])
    errtest("err_s3", "RX start inside a job, a fill RE ends it (S3)",
            [Spec(job(0xF8, 24, 6, rank=2, mods=(1, 2, 0, 0)), snr=20, rx_fault=(("cut", 10),))])
    errtest("err_s3_sfbc", "RX start inside an SFBC job after a whole pair (S3)",
            [Spec(job(0xFA, 24, 6, dp.SFBC, 2, (1, 0, 0, 0)), snr=14, rx_fault=(("cut", 8),)),
             Spec(job(0xFB, 12, 6, dp.SFBC, 2, (1, 0, 0, 0)), snr=14)])

    errtest("err_ch_short", "a channel packet of two beats, its group read with zero NVI",
            [Spec(job(0xC8, 12, 4, rank=2, mods=(1, 1, 0, 0)), snr=16, ch_fault=(("short", 1),))])
    errtest("err_ch_long", "a channel packet of four beats, the extra beat dropped",
            [Spec(job(0xCA, 12, 4, rank=2, mods=(1, 1, 0, 0)), snr=16, ch_fault=(("long", 1),))])
    errtest("err_ch_start", "lost channel start while a later job is committed",
            [Spec(job(0xCC, 12, 6, rank=2, mods=(0, 1, 0, 0)), snr=16),
             Spec(job(0xCD, 12, 6, rank=2, mods=(0, 1, 0, 0)), snr=16, ch_fault=(("no_start",),))])
    errtest("err_ch_early", "channel end flag on the second of four groups",
            [Spec(job(0xCE, 24, 6, rank=3, mods=(1, 0, 2, 0)), snr=20, ch_fault=(("early", 1),))])

    rate = job(0x11, 240, 6, rank=4, mods=(2,) * 4, lvec=L64_24)
    out.append(Test("rate", "full rate, groups of 6, both streams together, L total 24",
                    [Spec(rate, snr=20)], {"measure": "lat,rate,chlat"}))

    wide = [job(0x12 + index, 12, 6, rank=4, mods=mods)
            for index, mods in enumerate(((3, 3, 1, 0), (3, 3, 3, 0), (3, 3, 3, 1), (3, 3, 3, 2)))]
    out.append(Test("keep", "second LLR beats of 6, 10, 12 and 14 bytes",
                    [Spec(j, snr=24) for j in wide], busy))

    errtest("err_stray", "RX beats without a start between two jobs, then a good job",
            [Spec(job(0xB0, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=16),
             Spec(job(0xB1, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=16, rx_fault=(("stray", 2),))])
    errtest("err_s3_sfbc_odd", "RX start inside an SFBC job after an even RE, a fill RE at an odd"
            " position completes the pair",
            [Spec(job(0x3A, 12, 4, dp.SFBC, 2, (1, 0, 0, 0)), snr=14, rx_fault=(("cut", 7),)),
             Spec(job(0x3B, 12, 4, dp.SFBC, 2, (2, 0, 0, 0)), snr=18)])
    errtest("err_short_ch_short", "RX TLAST on RE 1 of 40 in groups of 1, and a two-beat channel"
            " packet for group 30, which the store cannot hold before RX ends",
            [Spec(job(0x3E, 40, 1, rank=2, mods=(1, 1, 0, 0)), snr=16, rx_fault=(("short", 1),),
                  ch_fault=(("short", 30),))])
    errtest("err_short_ch_end", "RX TLAST on RE 1 of 40 in groups of 1, then a four-beat channel"
            " packet for group 25 and no end flag on the last group, both after RX ends",
            [Spec(job(0x5C, 40, 1, rank=2, mods=(1, 1, 0, 0)), snr=16, rx_fault=(("short", 1),),
                  ch_fault=(("long", 25), ("no_end",)))])
    errtest("err_short_ch_cut", "RX TLAST on RE 1 of 40 in groups of 1, and the channel stream"
            " cut after group 30 without an end flag, so the next job's start ends the job",
            [Spec(job(0x5E, 40, 1, rank=2, mods=(1, 1, 0, 0)), snr=16, rx_fault=(("short", 1),),
                  ch_fault=(("early", 30), ("no_end",)))])
    errtest("err_ch_early_stray", "channel end flag on the second of four groups, then a packet"
            " without a start flag, behind a long first job so that the last job is committed",
            [Spec(job(0x4C, 96, 1, rank=2, mods=(1, 1, 0, 0)), snr=20),
             Spec(job(0x4D, 24, 6, rank=3, mods=(1, 0, 2, 0)), snr=20,
                  ch_fault=(("early", 1), ("stray_after",)))])

    # One group of 120 REs lets the QR unit fill the store with the next job's records, which
    # then load one word per cycle, three cycles a record, so one record per slot while the QR
    # unit writes none
    one_re = [Spec(job(0x16, 120, 120, rank=2, mods=(1, 2, 0, 0)), snr=20),
              Spec(job(0x17, 12, 1, rank=4, mods=(2, 1, 3, 0)), snr=22)]
    out.append(Test("groups_one", "a job in groups of 1 RE with every record waiting in the store,"
                    " one RE per slot",
                    one_re, {"measure": "lat,rate", "rate_tag": "17", "rate_limit": "3.0"}))
    # Appended after the 1024-QAM cases, so that every earlier case keeps its seed
    late = []
    split = [Spec(job(0x18, 120, 120, rank=2, mods=(1, 2, 0, 0)), snr=20),
             Spec(job(0x19, 13, 2, rank=4, mods=(2, 1, 3, 0)), snr=22),
             Spec(job(0x1A, 12, 2, rank=3, mods=(1, 2, 2, 0)), snr=22)]
    # The short last group of the middle job is a single group of one RE between groups of two,
    # with every record in the store behind the long first job, so no slot is lost across it
    late.append(Test("groups_split", "a 13-RE job in groups of 2 back to back with a 12-RE job in"
                     " groups of 2, every record in the store, one RE per slot across both",
                     split, {"measure": "lat,rate", "rate_tag": "19", "rate_jobs": "2",
                             "rate_limit": "3.0"}))
    # The cut packet's start is the only start that ends quiet dropping before the stray packet
    cut = [Spec(job(0x4E, 24, 6, rank=2, mods=(1, 1, 0, 0)), snr=20, ch_fault=(("cut", 1, 1),)),
           Spec(job(0x4F, 24, 6, rank=3, mods=(1, 0, 2, 0)), snr=20,
                ch_fault=(("early", 0), ("stray_after",))),
           Spec(job(0x50, 12, 6, rank=2, mods=(0, 1, 0, 0)), snr=16)]
    late.append(Test("err_ch_cut_stray", "a channel packet cut after one beat by the next job's"
                     " start, that job's end flag on its first of four groups, then a packet"
                     " without a start flag",
                     cut + [Spec(replace(good, tag=0x51), snr=20)], busy))
    # The first job after reset has started, so a packet dropped behind its early end flag
    # raises CH_START while a job is queued, and not when none is. The end flag comes late
    # enough in the first job for the next job to be committed by then.
    first = [Spec(job(0x52, 96, 6, rank=2, mods=(1, 1, 0, 0)), snr=20,
                  ch_fault=(("early", 12), ("stray_after",)))]
    late.append(Test("err_ch_early_stray_first", "the first job's end flag on the 13th of its 16"
                     " groups, then a packet without a start flag while the next job is queued",
                     first + [Spec(replace(good, tag=0x53), snr=20)], busy))
    late.append(Test("err_ch_early_stray_alone", "a single job's end flag on its first of four"
                     " groups, then a packet without a start flag while no job is queued",
                     [Spec(job(0x54, 24, 6, rank=2, mods=(1, 1, 0, 0)), snr=20,
                           ch_fault=(("early", 0), ("stray_after",)))], busy))
    # A start with the tag of the job that RX_LONG just ended names no queued job
    late.append(Test("err_long_start", "two RX beats past the RE count, the second a start with"
                     " the ended job's own tag, then a good job",
                     [Spec(job(0x56, 4, 4, rank=2, mods=(1, 1, 0, 0)), snr=14,
                           rx_fault=(("long_start", 2),)), Spec(replace(good, tag=0x57), snr=20)],
                     busy, seed_from="err_long"))
    late.append(Test("err_tag_ended", "a job that ends at its RE count, then an RX start with its"
                     " tag ahead of the next job's start, then a good job",
                     [Spec(job(0x58, 4, 4, rank=2, mods=(1, 1, 0, 0)), snr=14),
                      Spec(job(0x59, 12, 6, rank=2, mods=(1, 2, 0, 0)), snr=14,
                           rx_fault=(("ended_start", 0x58),)),
                      Spec(replace(good, tag=0x5A), snr=20)],
                     busy, seed_from="err_tag"))
    return out + qam1024_tests() + late + ant8_tests() + acc_tests() + qr_rate_tests() + \
        reuse_tests() + lag_tests() + context_tests() + \
        (prior_tests() + lost_start_tests() if PRIORS else []) + silent_drop_tests() + \
        (passed_job_tests() if PRIORS else [])


# 1024-QAM

M = dp.QAM1024
Q1024_SCALE = 0x20


def ordered_gains(mods, order):
    """Column gains that sort the layers of order from the bottom of the tree to the top.

    Each scaled column is twice as strong as the one below it, so the sorted QR keeps the
    order in most groups. The power over the layers stays that of unit columns.
    """
    gains = np.zeros(len(order))
    for position, layer in enumerate(order):
        gains[layer] = (2.0 ** position) / dp.CSCALE[mods[layer]]
    gains *= np.sqrt(len(order) / np.sum(gains ** 2))
    return tuple(float(g) for g in gains)


def qjob(tag, res, group, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), **kw):
    """A job whose LLRs mostly stay below the clip at the high Es/N0 that 1024-QAM needs."""
    kw.setdefault("llr_scale", Q1024_SCALE)
    return job(tag, res, group, mode, rank, mods, **kw)


def placed(tag, res, group, mods, order, snr, **kw):
    rank = len(order)
    return Spec(qjob(tag, res, group, rank=rank, mods=mods + (0,) * (4 - len(mods)), **kw),
                snr=snr, gains=ordered_gains(mods, order))


def qam1024_tests():
    lat = {"measure": "lat"}
    busy = {"rx_valid": 80, "ch_valid": 70, "llr_ready": 70}
    stall = {"rx_valid": 90, "ch_valid": 90, "llr_ready": 80, "llr_stall": 300}
    out = []

    def add(name, note, specs, meta, **kw):
        out.append(Test("q1024_" + name, note, specs, meta, **kw))

    # Single-user, rank 1 to 4. Column gains move the 1024-QAM layer through the tree positions.
    add("su_r1", "rank-1 1024-QAM at LLR scales of 1.0, 1.5 and the 1024-QAM cases' 0.125, a"
        " clip of 40, and groups of 2",
        [Spec(qjob(0x01, 24, 6, mods=(M, 0, 0, 0), llr_scale=0x100), snr=36),
         Spec(qjob(0x02, 18, 3, mods=(M, 0, 0, 0), llr_scale=0x180, llr_clip=40), snr=30),
         Spec(qjob(0x03, 12, 2, mods=(M, 0, 0, 0)), snr=42)], lat)
    add("su_r2", "rank-2 1024-QAM, and beside 256-QAM and QPSK at either tree position",
        [Spec(qjob(0x04, 24, 6, rank=2, mods=(M, M, 0, 0)), snr=38),
         placed(0x05, 18, 6, (M, 3), (0, 1), 36),
         placed(0x06, 18, 6, (M, 3), (1, 0), 36),
         placed(0x07, 12, 4, (0, M), (0, 1), 34)], busy)
    add("su_r3", "rank-3 1024-QAM, and a 1024-QAM layer at each tree position",
        [Spec(qjob(0x08, 24, 6, rank=3, mods=(M, M, M, 0)), snr=40),
         placed(0x09, 12, 6, (M, 2, 3), (0, 1, 2), 38),
         placed(0x0A, 12, 6, (2, M, 3), (0, 1, 2), 38),
         placed(0x0B, 12, 6, (2, 3, M), (0, 1, 2), 38)], lat)
    add("su_r4", "rank-4 groups of 32 to 40 LLRs, a 1024-QAM layer at each tree position, and"
        " 300-cycle output stalls",
        [Spec(qjob(0x0C, 24, 6, rank=4, mods=(M, M, M, M)), snr=42),
         placed(0x0D, 12, 6, (M, 3, 3, 3), (0, 1, 2, 3), 40),
         placed(0x0E, 12, 6, (3, M, 3, 3), (0, 1, 2, 3), 40),
         placed(0x0F, 12, 6, (3, 3, M, 3), (0, 1, 2, 3), 40),
         placed(0x10, 12, 6, (3, 3, 3, M), (0, 1, 2, 3), 40),
         Spec(qjob(0x11, 12, 4, rank=4, mods=(M, M, 3, 3)), snr=40),
         Spec(qjob(0x12, 12, 4, rank=4, mods=(3, M, M, M)), snr=40),
         Spec(qjob(0x13, 12, 4, rank=4, mods=(M, M, M, 0)), snr=40)], stall)

    # Multi-user with the wanted 1024-QAM layer at every layer index
    interferers = (1, 0, 3, 2)
    for wanted in range(4):
        specs = []
        for rank in range(max(2, wanted + 1), 5):
            mods = [interferers[(l + rank) % 4] for l in range(4)]
            mods[wanted] = M
            specs.append(Spec(qjob(0x20 + 4 * wanted + rank - 1, 12, 6, dp.MU, rank, tuple(mods),
                                  wanted=wanted), snr=36))
        specs.append(Spec(qjob(0x20 + 4 * wanted, 12, 6, dp.MU, max(2, wanted + 1), (M,) * 4,
                              wanted=wanted), snr=40))
        add(f"mu_w{wanted}", f"multi-user, the wanted 1024-QAM layer is layer {wanted}, with"
            " other modulations and with 1024-QAM interferers", specs,
            busy if wanted % 2 else lat)

    # SFBC
    add("sfbc", "SFBC pairs of 1024-QAM in groups of 2 and 6, and with a small clip",
        [Spec(qjob(0x30, 24, 2, dp.SFBC, 2, (M, 0, 0, 0)), snr=40),
         Spec(qjob(0x31, 24, 6, dp.SFBC, 2, (M, 0, 0, 0)), snr=34),
         Spec(qjob(0x32, 12, 4, dp.SFBC, 2, (M, 0, 0, 0), llr_clip=20), snr=38)], lat)
    add("sfbc_lone", "SFBC 1024-QAM job ending on an even RE, then a good one",
        [Spec(qjob(0x34, 12, 4, dp.SFBC, 2, (M, 0, 0, 0)), snr=38, rx_fault=(("short", 6),)),
         Spec(qjob(0x35, 12, 4, dp.SFBC, 2, (M, 0, 0, 0)), snr=38)], {})

    # Two receive antennas
    add("x2", "2x2 1024-QAM in every mode, antennas 2 and 3 carry data to ignore",
        [Spec(qjob(0x38, 12, 6, mods=(M, 0, 0, 0), ant2=True), snr=36),
         Spec(qjob(0x39, 24, 6, rank=2, mods=(M, M, 0, 0), ant2=True), snr=42),
         Spec(qjob(0x3A, 12, 4, rank=2, mods=(M, 0, 0, 0), ant2=True), snr=36),
         Spec(qjob(0x3B, 12, 6, dp.MU, 2, (1, M, 0, 0), ant2=True, wanted=1), snr=38),
         Spec(qjob(0x3C, 12, 6, dp.MU, 2, (M, 3, 0, 0), ant2=True, wanted=0), snr=38),
         Spec(qjob(0x3D, 12, 4, dp.SFBC, 2, (M, 0, 0, 0), ant2=True), snr=40)], busy)

    # Mixed modulations
    add("mix_qpsk", "1024-QAM beside QPSK in one group, single-user",
        [Spec(qjob(0x40, 24, 6, rank=2, mods=(M, 0, 0, 0)), snr=34),
         Spec(qjob(0x41, 24, 6, rank=2, mods=(0, M, 0, 0)), snr=34),
         Spec(qjob(0x42, 12, 6, rank=3, mods=(M, 0, 0, 0)), snr=36),
         Spec(qjob(0x43, 12, 6, rank=4, mods=(0, M, 0, M)), snr=38)], lat)
    add("mix_qpsk_mu", "1024-QAM wanted beside QPSK interferers, and the orthogonal noiseless"
        " pair of finding D2 with the corner symbol on every other RE",
        [Spec(qjob(0x44, 24, 6, dp.MU, 2, (M, 0, 0, 0), wanted=0), snr=34),
         Spec(qjob(0x45, 24, 6, dp.MU, 2, (0, M, 0, 0), wanted=1), snr=34),
         Spec(qjob(0x46, 12, 6, dp.MU, 4, (0, 0, M, 0), wanted=2), snr=36),
         Spec(qjob(0x47, 12, 6, dp.MU, 2, (M, 0, 0, 0), wanted=0), kind="d2", snr=30)], lat)
    add("mix_all", "a different modulation on every layer",
        [Spec(qjob(0x48, 12, 6, rank=4, mods=(M, 3, 2, 1)), snr=36),
         Spec(qjob(0x49, 12, 6, rank=4, mods=(0, M, 1, 3)), snr=36),
         Spec(qjob(0x4A, 12, 6, rank=4, mods=(2, 0, M, 3)), snr=36),
         Spec(qjob(0x4B, 12, 6, rank=4, mods=(1, 2, 3, M)), snr=36),
         Spec(qjob(0x4C, 12, 6, rank=3, mods=(M, 2, 0, 0)), snr=34),
         Spec(qjob(0x4D, 12, 6, dp.MU, 4, (3, 1, M, 0), wanted=2), snr=36),
         Spec(qjob(0x4E, 12, 6, dp.MU, 3, (M, 2, 1, 0), wanted=1), snr=36)], busy)

    # Job changes between 256-QAM and 1024-QAM in the next slot, at full rate
    lead = Spec(qjob(0x50, 12, 6, rank=2, mods=(3, 3, 0, 0)), snr=30)
    add("after_256", "a 1024-QAM job in the slot after a 256-QAM job, in single-user and SFBC"
        " modes, at full rate",
        [lead,
         Spec(qjob(0x51, 24, 6, rank=4, mods=(3, 3, 3, 3)), snr=32),
         Spec(qjob(0x52, 24, 6, rank=4, mods=(M, M, M, M)), snr=40),
         Spec(qjob(0x53, 24, 6, dp.SFBC, 2, (3, 0, 0, 0)), snr=30),
         Spec(qjob(0x54, 24, 6, dp.SFBC, 2, (M, 0, 0, 0)), snr=38)], {"measure": "lat,rate"})
    add("before_256", "a 256-QAM job in the slot after a 1024-QAM job, in single-user and"
        " multi-user modes, at full rate",
        [replace(lead, job=replace(lead.job, tag=0x58)),
         Spec(qjob(0x59, 24, 6, rank=4, mods=(M, M, M, M)), snr=40),
         Spec(qjob(0x5A, 24, 6, rank=4, mods=(3, 3, 3, 3)), snr=32),
         Spec(qjob(0x5B, 24, 6, dp.MU, 3, (M, 1, 0, 0), wanted=0), snr=36),
         Spec(qjob(0x5C, 24, 6, dp.MU, 3, (3, 1, 0, 0), wanted=0), snr=32)],
        {"measure": "lat,rate"})

    # A long three-beat job for the flush scenarios, which stop inside the first job
    add("flush", "rank-4 1024-QAM in three-beat groups, then a rank-2 job",
        [Spec(qjob(0x60, 48, 6, rank=4, mods=(M, M, M, M)), snr=40),
         Spec(qjob(0x61, 24, 6, rank=2, mods=(M, 3, 0, 0)), snr=36)], lat)

    # Input errors inside 1024-QAM jobs
    good = qjob(0x6F, 24, 6, rank=4, mods=(M, M, 3, 3))
    add("err_rx", "RX TLAST early, a start inside a job (fill RE of 40 LLRs) and RX beats past"
        " the count in 1024-QAM jobs, then a good job",
        [Spec(qjob(0x62, 24, 6, rank=4, mods=(M, M, M, M)), snr=40, rx_fault=(("short", 9),)),
         Spec(qjob(0x63, 24, 6, rank=4, mods=(M, M, M, M)), snr=40, rx_fault=(("cut", 10),)),
         Spec(qjob(0x64, 12, 6, mods=(M, 0, 0, 0)), snr=36, rx_fault=(("long", 5),)),
         Spec(replace(good, tag=0x65), snr=40)], busy)
    add("err_ch", "a short and a long channel packet and an early end flag in 1024-QAM jobs,"
        " then a good job",
        [Spec(qjob(0x66, 12, 4, rank=4, mods=(M, M, M, M)), snr=40, ch_fault=(("short", 1),)),
         Spec(qjob(0x67, 12, 4, rank=2, mods=(M, M, 0, 0)), snr=38, ch_fault=(("long", 1),)),
         Spec(qjob(0x68, 24, 6, dp.MU, 3, (1, M, 0, 0), wanted=1), snr=36,
              ch_fault=(("early", 1),)),
         Spec(replace(good, tag=0x69), snr=40)], busy)

    # Rate, job changes and the output schedule
    add("rate", "rank-4 1024-QAM on every layer, the default L vector of 24 extensions, groups"
        " of 6, at full rate",
        [Spec(qjob(0x70, 240, 6, rank=4, mods=(M, M, M, M)), snr=40)],
        {"measure": "lat,rate,chlat", "rate_tag": "70"})
    mixed = [qjob(0x71, 12, 6, mods=(M, 0, 0, 0)),
             qjob(0x72, 12, 6, rank=2, mods=(M, 3, 0, 0)),
             qjob(0x73, 12, 6, rank=3, mods=(2, M, 1, 0)),
             qjob(0x74, 12, 6, rank=4, mods=(M, M, M, M)),
             qjob(0x75, 12, 6, dp.MU, 2, (0, M, 0, 0), wanted=1),
             qjob(0x76, 12, 6, dp.MU, 4, (M, 3, 2, 1), wanted=0),
             qjob(0x77, 12, 6, dp.SFBC, 2, (M, 0, 0, 0)),
             qjob(0x78, 12, 6, rank=2, mods=(M, M, 0, 0), ant2=True),
             qjob(0x79, 12, 6, rank=4, mods=(3, M, 3, M)),
             qjob(0x7A, 12, 6, dp.MU, 3, (1, 2, M, 0), wanted=2),
             qjob(0x7B, 12, 6, rank=4, mods=(M, M, M, 0)),
             qjob(0x7C, 12, 6, dp.SFBC, 2, (M, 0, 0, 0), ant2=True),
             qjob(0x7D, 12, 6, rank=4, mods=(M, M, M, M)),
             qjob(0x7E, 12, 6, rank=3, mods=(M, M, M, 0)),
             qjob(0x7F, 12, 6, dp.MU, 4, (M, M, M, M), wanted=3),
             qjob(0x80, 12, 6, rank=4, mods=(M, 1, M, 2))]
    add("jobs", "sixteen back-to-back 1024-QAM jobs of 12 REs in every mode at full rate",
        [Spec(j, snr=38) for j in mixed], {"measure": "lat,rate"})
    add("stall", "a long rank-4 1024-QAM job in three-beat groups with bursts of single"
        " refused LLR beats between quiet runs",
        [Spec(qjob(0x81, 720, 6, rank=4, mods=(M, M, M, M)), snr=40)],
        {"llr_sparse": 300, "measure": "schedule", "rate_tag": "81"})

    # Corner cases
    add("saturated", "saturated samples with a tiny noise variance",
        [Spec(qjob(0x88, 12, 6, mods=(M, 0, 0, 0)), kind="saturated", snr=60),
         Spec(qjob(0x89, 12, 6, rank=2, mods=(M, M, 0, 0)), kind="saturated", snr=60),
         Spec(qjob(0x8A, 12, 6, rank=4, mods=(M, M, M, M)), kind="saturated", snr=60),
         Spec(qjob(0x8B, 12, 6, dp.MU, 3, (0, 3, M, 0), wanted=2), kind="saturated", snr=60),
         Spec(qjob(0x8C, 12, 6, dp.SFBC, 2, (M, 0, 0, 0)), kind="saturated", snr=60)], lat)
    add("zero", "all-zero channels, every LLR -1, with long output stalls",
        [Spec(qjob(0x90, 12, 4, mods=(M, 0, 0, 0)), kind="zero", snr=30),
         Spec(qjob(0x91, 12, 4, rank=4, mods=(M, M, M, M)), kind="zero", snr=30),
         Spec(qjob(0x92, 12, 4, dp.MU, 4, (1, 3, 2, M), wanted=3), kind="zero", snr=30),
         Spec(qjob(0x93, 12, 4, dp.SFBC, 2, (M, 0, 0, 0)), kind="zero", snr=30),
         Spec(qjob(0x94, 12, 4, rank=2, mods=(M, M, 0, 0), ant2=True), kind="zero", snr=30)],
        {"rx_valid": 80, "ch_valid": 80, "llr_ready": 60, "llr_stall": 500}, all_minus_one=True)
    add("deficient", "rank-deficient channels",
        [Spec(qjob(0x98, 12, 6, rank=2, mods=(M, M, 0, 0)), kind="deficient", snr=40),
         Spec(qjob(0x99, 12, 6, rank=3, mods=(M, 2, M, 0)), kind="deficient", snr=40),
         Spec(qjob(0x9A, 12, 6, rank=4, mods=(M, M, M, M)), kind="deficient", snr=40),
         Spec(qjob(0x9B, 12, 6, dp.MU, 3, (1, M, 0, 0), wanted=1), kind="deficient", snr=40)],
        busy)
    add("ties", "exact metric ties",
        [Spec(qjob(0xA0 + r, 12, 6, rank=r, mods=(M,) * 4), kind="ties") for r in (1, 2, 3, 4)]
        + [Spec(qjob(0xA5, 12, 6, rank=3, mods=(M, 1, 3, 0), lvec=L16_PARTIAL), kind="ties"),
           Spec(qjob(0xA6, 12, 6, dp.MU, 4, (M,) * 4, wanted=2), kind="ties"),
           Spec(qjob(0xA7, 12, 6, dp.SFBC, 2, (M, 0, 0, 0)), kind="ties")], busy)
    return out


# Eight receive antennas

def job8(tag, res, group, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), **kw):
    return job(tag, res, group, mode, rank, mods, ant8=True, **kw)


def qjob8(tag, res, group, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), **kw):
    return qjob(tag, res, group, mode, rank, mods, ant8=True, **kw)


def ant8_tests():
    lat = {"measure": "lat"}
    busy = {"rx_valid": 80, "ch_valid": 70, "llr_ready": 70}
    stall = {"rx_valid": 90, "ch_valid": 90, "llr_ready": 80, "llr_stall": 300}
    out = []

    def add(name, note, specs, meta, **kw):
        out.append(Test("a8_" + name, note, specs, meta, **kw))

    # Modes
    add("r1", "rank-1 maximal-ratio combining over eight antennas, every modulation",
        [Spec(job8(0x10 + mod, 12, 6, mods=(mod, 0, 0, 0)), snr=2 + 5 * mod) for mod in range(4)]
        + [Spec(qjob8(0x14, 12, 4, mods=(M, 0, 0, 0)), snr=22)], lat)
    su = []
    for rank, snr in ((2, 10), (3, 12), (4, 14)):
        su += [Spec(job8(0x20 + 0x10 * rank + mod, 12, 6, rank=rank, mods=(mod,) * 4),
                    snr=snr - 6 + 4 * mod) for mod in range(4)]
        su += [Spec(job8(0x24 + 0x10 * rank, 12, 4, rank=rank, mods=(3, 0, 2, 1)), snr=snr + 4),
               Spec(job8(0x25 + 0x10 * rank, 12, 3, rank=rank, mods=(1, 0, 1, 0), lvec=L_FULL),
                    snr=snr - 4),
               Spec(job8(0x26 + 0x10 * rank, 12, 6, rank=rank, mods=(2, 2, 2, 2), lvec=L64_24,
                         llr_scale=0x180, llr_clip=40), snr=snr),
               Spec(qjob8(0x27 + 0x10 * rank, 12, 6, rank=rank, mods=(M, 3, M, 1)), snr=22 + rank)]
    add("su", "single-user ranks 2 to 4 at eight antennas, every modulation, mixed modulations"
        " with 1024-QAM, full and partial expansion", su, stall)
    mu = []
    for rank in (2, 3, 4):
        for wanted in range(rank):
            mods = tuple(int(m) for m in np.roll((1, 2, 0, 3), wanted + rank))
            mu.append(Spec(job8(0x60 + 4 * rank + wanted, 12, 6, dp.MU, rank, mods,
                                wanted=wanted), snr=12))
    mu.append(Spec(qjob8(0x5C, 12, 6, dp.MU, 4, (0, 0, M, 0), wanted=2), snr=24))
    add("mu", "multi-user at eight antennas, the wanted layer at every position", mu, busy)
    add("sfbc", "SFBC pairs of every modulation at eight antennas",
        [Spec(job8(0x70 + mod, 24, 2 * (mod + 1), dp.SFBC, 2, (mod, 3, 3, 3)), snr=2 + 5 * mod)
         for mod in range(4)]
        + [Spec(qjob8(0x74, 12, 4, dp.SFBC, 2, (M, 0, 0, 0)), snr=24),
           Spec(job8(0x75, 12, 12, dp.SFBC, 2), kind="r5")], lat)

    # Corner cases
    deficient = [Spec(job8(0xB0 + r, 12, 6, rank=r, mods=(1,) * 4), kind="deficient", snr=14)
                 for r in (2, 3, 4)]
    deficient += [Spec(job8(0xB4 + r, 12, 4, rank=r, mods=(2,) * 4), kind="zero", snr=14)
                  for r in (1, 2, 4)]
    deficient += [Spec(job8(0xB8, 12, 4, dp.SFBC, 2, (1, 0, 0, 0)), kind="zero"),
                  Spec(job8(0xB9, 12, 4, dp.MU, 3, (1, 2, 3, 0), wanted=1), kind="deficient"),
                  Spec(qjob8(0xBA, 12, 6, rank=4, mods=(M, M, M, M)), kind="deficient", snr=30)]
    add("deficient", "rank-deficient and all-zero channels at eight antennas", deficient, busy)
    add("zero", "all-zero channels at eight antennas, every LLR -1",
        [Spec(job8(0xC0, 12, 4, mods=(3, 0, 0, 0)), kind="zero"),
         Spec(job8(0xC1, 12, 4, rank=4, mods=(1, 2, 3, 0)), kind="zero"),
         Spec(job8(0xC2, 12, 4, dp.MU, 3, (1, 0, 2, 0), wanted=2), kind="zero"),
         Spec(job8(0xC3, 12, 4, dp.SFBC, 2, (2, 0, 0, 0)), kind="zero"),
         Spec(qjob8(0xC4, 12, 4, rank=3, mods=(M, M, M, 0)), kind="zero")],
        {"rx_valid": 80, "ch_valid": 80, "llr_ready": 60, "llr_stall": 500}, all_minus_one=True)
    saturated = [Spec(job8(0xC8 + r, 12, 6, rank=r, mods=(r - 1,) * 4), kind="saturated", snr=55)
                 for r in (1, 2, 3, 4)]
    saturated += [Spec(job8(0xCD, 12, 6, dp.SFBC, 2, (3, 0, 0, 0)), kind="saturated", snr=55),
                  Spec(job8(0xCE, 12, 6, dp.MU, 3, (0, 3, 1, 0), wanted=1), kind="saturated",
                       snr=55),
                  Spec(qjob8(0xCF, 12, 6, rank=2, mods=(M, M, 0, 0)), kind="saturated", snr=60)]
    add("saturated", "saturated samples with a tiny noise variance at eight antennas", saturated,
        lat)
    add("fullscale", "every channel part of the active columns at the largest scaled value, so"
        " R saturates at 2^15-1, with saturated samples",
        [Spec(job8(0xD0, 12, 6, mods=(0, 0, 0, 0)), kind="fullscale", snr=40),
         Spec(job8(0xD1, 12, 6, rank=2, mods=(1, 1, 0, 0)), kind="fullscale", snr=40),
         Spec(job8(0xD2, 12, 6, dp.SFBC, 2, (2, 0, 0, 0)), kind="fullscale", snr=40),
         Spec(job8(0xD3, 12, 6, rank=4, mods=(3, 3, 3, 3)), kind="fullscale", snr=40),
         Spec(qjob8(0xD4, 12, 6, dp.MU, 2, (M, M, 0, 0), wanted=1), kind="fullscale", snr=40)],
        busy)
    add("ties", "exact metric ties at eight antennas",
        [Spec(job8(0xD8 + r, 12, 6, rank=r, mods=(1,) * 4), kind="ties") for r in (1, 2, 3, 4)]
        + [Spec(job8(0xDD, 12, 6, dp.MU, 4, (1, 1, 1, 1), wanted=2), kind="ties"),
           Spec(job8(0xDE, 12, 6, dp.SFBC, 2, (1, 0, 0, 0)), kind="ties")], busy)

    # Job changes between antenna counts with the previous job in flight, at full rate
    changes = [job8(0xE0, 12, 6, rank=4, mods=(2, 2, 2, 2)),
               job(0xE1, 12, 6, rank=4, mods=(2, 2, 2, 2)),
               job(0xE2, 12, 6, rank=2, mods=(3, 1, 0, 0), ant2=True),
               job8(0xE3, 12, 6, rank=3, mods=(1, 2, 3, 0)),
               job(0xE4, 12, 6, dp.SFBC, 2, (2, 0, 0, 0), ant2=True),
               job8(0xE5, 12, 6, dp.SFBC, 2, (2, 0, 0, 0)),
               job(0xE6, 12, 6, dp.MU, 3, (0, 2, 1, 0), wanted=0),
               job8(0xE7, 12, 6, dp.MU, 3, (0, 2, 1, 0), wanted=0),
               job(0xE8, 12, 6, mods=(3, 0, 0, 0), ant2=True),
               job8(0xE9, 12, 6, mods=(3, 0, 0, 0)),
               job(0xEA, 12, 6, rank=4, mods=(3, 1, 2, 0)),
               job8(0xEB, 12, 6, rank=2, mods=(3, 3, 0, 0))]
    add("changes", "jobs of eight, four and two antennas in turn, each in the slot after the"
        " last, at full rate", [Spec(j, snr=22) for j in changes], {"measure": "lat,rate"})
    # Every mode once, as tag, group size in the 12-RE jobs, then the job's mode and fields
    modes8 = [(0xF0, 6, (), {}), (0xF1, 6, (), dict(rank=2, mods=(1, 2, 0, 0))),
              (0xF2, 6, (dp.MU, 3, (0, 1, 2, 0)), dict(wanted=2)),
              (0xF3, 6, (dp.SFBC, 2, (2, 0, 0, 0)), {}),
              (0xF4, 12, (), dict(rank=4, mods=(3, 3, 3, 3))),
              (0xF5, 6, (), dict(rank=3, mods=(1, 1, 1, 0), lvec=L_FULL)),
              (0xF6, 12, (), dict(rank=4, mods=(0, 1, 2, 3), llr_clip=9)),
              (0xF7, 6, (dp.MU, 4, (3, 2, 1, 0)), dict(wanted=0)),
              (0xF8, 6, (), dict(rank=2, mods=(2, 2, 0, 0), lvec=L64_24)),
              (0xF9, 6, (), dict(rank=4, mods=(2, 2, 2, 2), lvec=L64_24)),
              (0xFA, 6, (dp.MU, 2, (1, 3, 0, 0)), dict(wanted=1)),
              (0xFB, 6, (), dict(rank=4, mods=(1, 1, 1, 1), lvec=L_FULL))]
    jobs8 = [job8(tag, 12, group, *mode, **fields) for tag, group, mode, fields in modes8]
    add("jobs", "twelve back-to-back eight-antenna jobs of 12 REs in every mode at full rate",
        [Spec(j, snr=14) for j in jobs8], {"measure": "lat,rate"})
    # SFBC needs an even RE count, so its job has 14
    jobs13 = []
    for tag, _, mode, fields in modes8:
        count = 14 if mode[:1] == (dp.SFBC,) else 13
        jobs13.append(job8(tag, count, count, *mode, **fields))
    add("jobs13", "twelve back-to-back eight-antenna jobs of 13 REs (14 for SFBC), one group each,"
        " in every mode at full rate", [Spec(j, snr=14) for j in jobs13], {"measure": "lat,rate"},
        seed_from="a8_rate")
    add("rate", "full rate at eight antennas, rank 4, groups of 6, both streams together,"
        " L total 24",
        [Spec(job8(0x11, 240, 6, rank=4, mods=(2,) * 4, lvec=L64_24), snr=14)],
        {"measure": "lat,rate,chlat"})

    # 1024-QAM with the antenna count changing
    add("q1024", "1024-QAM jobs of two, four and eight antennas in every mode, back to back",
        [Spec(qjob8(0x30, 12, 6, rank=4, mods=(M, M, M, M)), snr=26),
         Spec(qjob(0x31, 12, 6, rank=4, mods=(M, M, M, M)), snr=40),
         Spec(qjob8(0x32, 12, 6, rank=2, mods=(M, 0, 0, 0)), snr=22),
         Spec(qjob(0x33, 12, 6, rank=2, mods=(M, M, 0, 0), ant2=True), snr=42),
         Spec(qjob8(0x34, 12, 6, dp.MU, 4, (M, 3, 2, 1), wanted=0), snr=24),
         Spec(qjob8(0x35, 12, 6, dp.SFBC, 2, (M, 0, 0, 0)), snr=24),
         Spec(qjob(0x36, 12, 6, dp.SFBC, 2, (M, 0, 0, 0), ant2=True), snr=40),
         Spec(qjob8(0x37, 12, 6, mods=(M, 0, 0, 0)), snr=20),
         Spec(qjob8(0x38, 12, 6, rank=4, mods=(3, M, M, 3)), snr=26),
         Spec(qjob(0x39, 12, 6, dp.MU, 3, (1, M, 0, 0), wanted=1), snr=36)],
        {"measure": "lat,rate"})

    # Half REs lost or repeated, each faulty job with a queued job behind it
    good = job8(0x9F, 12, 6, rank=2, mods=(1, 2, 0, 0))
    add("half_missing", "one half of an RE lost at the start, in the middle and at the end of"
        " eight-antenna jobs, each with the next job queued, then a good job",
        [Spec(job8(0x90, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=12,
              rx_fault=(("half_drop", 0, 1, True),)),
         Spec(job8(0x91, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=12,
              rx_fault=(("half_drop", 0, 0, True),)),
         Spec(job8(0x92, 12, 6, rank=3, mods=(2, 1, 0, 0)), snr=14,
              rx_fault=(("half_drop", 5, 1, True),)),
         Spec(job8(0x93, 12, 6, rank=3, mods=(2, 1, 0, 0)), snr=14,
              rx_fault=(("half_drop", 6, 0, True),)),
         Spec(job8(0x94, 12, 6, dp.SFBC, 2, (1, 0, 0, 0)), snr=10,
              rx_fault=(("half_drop", 11, 1, True),)),
         Spec(job8(0x95, 12, 6, rank=4, mods=(1, 1, 1, 1)), snr=14,
              rx_fault=(("half_drop", 11, 1, False),)),
         Spec(replace(good, tag=0x96), snr=12)], busy)
    add("half_extra", "one half of an RE repeated at the start, in the middle and at the end of"
        " eight-antenna jobs, each with the next job queued, then a good job",
        [Spec(job8(0x98, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=12,
              rx_fault=(("half_extra", 0, 0, False),)),
         Spec(job8(0x99, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=12,
              rx_fault=(("half_extra", 0, 1, False),)),
         Spec(job8(0x9A, 12, 6, dp.MU, 3, (1, 2, 0, 0), wanted=1), snr=14,
              rx_fault=(("half_extra", 5, 1, False),)),
         Spec(job8(0x9B, 12, 6, dp.SFBC, 2, (2, 0, 0, 0)), snr=14,
              rx_fault=(("half_extra", 7, 0, False),)),
         Spec(job8(0x9C, 12, 6, rank=3, mods=(2, 1, 0, 0)), snr=14,
              rx_fault=(("half_extra", 11, 0, False),)),
         Spec(job8(0x9D, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=12,
              rx_fault=(("half_extra", 11, 1, True),)),
         Spec(job8(0x9E, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=12,
              rx_fault=(("half_extra", 11, 1, False),)),
         Spec(good, snr=12)], busy)

    # The same faults in a job with nothing queued behind it
    alone = (("missing_start", ("half_drop", 0, 1, True)),
             ("missing_middle", ("half_drop", 5, 0, True)),
             ("missing_end", ("half_drop", 11, 1, True)),
             ("extra_start", ("half_extra", 0, 0, False)),
             ("extra_middle", ("half_extra", 5, 1, False)),
             ("extra_end", ("half_extra", 11, 0, False)))
    for index, (name, fault) in enumerate(alone):
        add(f"half_{name}_alone", f"{name.replace('_', ' half at the ')} of an eight-antenna"
            " job with no job queued behind it",
            [Spec(job8(0x80 + index, 12, 6, rank=2, mods=(1, 2, 0, 0)), snr=12, rx_fault=(fault,))],
            busy)

    # Other input errors at eight antennas
    add("err_rx", "RX TLAST early, a start where a first and where a second beat is expected,"
        " and RX beats past the count at eight antennas, then a good job",
        [Spec(job8(0xA0, 24, 6, rank=3, mods=(1, 1, 1, 0)), snr=12, rx_fault=(("short", 9),)),
         Spec(job8(0xA1, 24, 6, rank=2, mods=(1, 2, 0, 0)), snr=12, rx_fault=(("cut", 10),)),
         Spec(job8(0xA2, 24, 6, rank=2, mods=(1, 2, 0, 0)), snr=12,
              rx_fault=(("cut", 8), ("half_drop", 7, 1, False))),
         Spec(job8(0xA3, 12, 6, rank=2, mods=(2, 2, 0, 0)), snr=14, rx_fault=(("long", 3),)),
         Spec(job8(0xA4, 12, 4, mods=(1, 0, 0, 0)), snr=8, rx_fault=(("no_tlast",),)),
         Spec(job8(0xA5, 24, 6, dp.SFBC, 2, (1, 0, 0, 0)), snr=8, rx_fault=(("cut", 7),)),
         Spec(replace(good, tag=0xA6), snr=12)], busy)
    add("err_long_start", "three REs past the RE count at eight antennas, the third opened by"
        " a start with the ended job's own tag, then a good job",
        [Spec(job8(0xB8, 4, 4, rank=2, mods=(1, 1, 0, 0)), snr=14,
              rx_fault=(("long_start", 3),)), Spec(replace(good, tag=0xB9), snr=12)],
        busy, seed_from="a8_err_rx")
    add("err_ch", "channel packets of the wrong length for the job's antenna count (five beats"
        " at four antennas, three at eight), short and long eight-antenna packets and an early"
        " end flag, then a good job",
        [Spec(job(0xA8, 12, 4, rank=2, mods=(1, 1, 0, 0)), snr=16, ch_fault=(("beats", 1, 5),)),
         Spec(job8(0xA9, 12, 4, rank=2, mods=(1, 1, 0, 0)), snr=12, ch_fault=(("beats", 1, 3),)),
         Spec(job8(0xAA, 12, 4, rank=3, mods=(1, 2, 0, 0)), snr=14, ch_fault=(("short", 0),)),
         Spec(job8(0xAB, 12, 4, rank=2, mods=(2, 1, 0, 0)), snr=14, ch_fault=(("long", 2),)),
         Spec(job8(0xAC, 24, 6, rank=3, mods=(1, 0, 2, 0)), snr=14, ch_fault=(("early", 1),)),
         Spec(job(0xAD, 12, 6, rank=2, mods=(1, 1, 0, 0), ant2=True), snr=16,
              ch_fault=(("beats", 0, 5),)),
         Spec(replace(good, tag=0xAE), snr=12)], busy)
    return out


# Accuracy closure: column shifts, the rotated-vector bound, distances at their limit and the
# LLR shift at the ends of its range. These jobs build their channels and received vectors to
# order, so AccSpec replaces the Rayleigh stimulus of job_stimulus.

FULL = (1 << 15) - 1
DIST_LIMIT = 1 << 20    # ssat(d, 21) holds |d| below this
H_REACH = 30000         # largest channel part a column plan may ask for


@dataclass
class AccSpec(Spec):
    columns: tuple = ()     # per group, cycled: a plan per layer (acc_column) or a tie
    far: tuple = ("normal",)    # per RE, cycled: how its received vector is built
    nvi: tuple = ()         # per group, cycled: (NVI_M, NVI_E), ("T", t, NVI_M) for a shift
                            # of t, or None for the inverse of the noise variance
    top: int = 5000         # largest part of the strongest column, roughly
    shape: str = "gauss"    # "gauss", "flat" or "sign" parts, "_real" for no imaginary parts


def column_shifts(j, h):
    """Group shift g, the gap g - g_l, the column shift d and the scaled channel A of each
    group, h (G, layer, antenna, 2), from the channel scaling rules alone."""
    h = np.array(h, dtype=np.int64)
    h[:, :, j.antennas:] = 0
    active = np.arange(dp.POS_N) < j.layers
    scale = np.array([dp.CSCALE[j.layer_mod(l)] if active[l] else 0 for l in range(dp.POS_N)])
    full = h * scale[None, :, None, None]
    largest = np.abs(full).reshape(len(h), dp.POS_N, -1).max(axis=2)
    m = largest.max(axis=1)
    g = np.where(m > 0, np.clip(arith.msb(m) - 12, 1, 20), 1)
    g_l = np.where(largest > 0, np.clip(arith.msb(largest) - 12, 1, 20), g[:, None])
    gap = np.where(active, g[:, None] - g_l, 0)
    d = np.minimum(dp.COL_SHIFT_MAX, gap)
    a = arith.FIXED.rnd(full, (g[:, None] - d)[:, :, None, None])
    return g, gap, d, a


def common_norms(d, a):
    """Step-0 norms of the columns in the common scale, n >> 2d."""
    n = np.sum(a[..., 0] ** 2 + a[..., 1] ** 2, axis=2)
    return n >> (2 * d)


# channel columns


def h_window(scale, msb):
    """Smallest and largest channel part whose product with the scale has this msb."""
    low = -(-(1 << msb) // scale)
    high = ((1 << (msb + 1)) - 1) // scale
    return max(low, 1), min(high, FULL)


def column_shape(rng, shape, antennas, width):
    """Parts (antenna, 2) whose largest magnitude is exactly 1, zero past the antennas."""
    parts = np.zeros((width, 2))
    signs = rng.choice([-1.0, 1.0], (antennas, 2))
    if "sign" in shape:
        # near-equal sizes, but no two alike, so that the rotated vector takes every value
        parts[:antennas] = rng.permutation(np.linspace(1.0, 0.9, 2 * antennas)).reshape(
            antennas, 2) * signs
    elif "flat" in shape:
        parts[:antennas] = rng.uniform(0.7, 1.0, (antennas, 2)) * signs
    else:
        parts[:antennas] = rng.standard_normal((antennas, 2))
    if "real" in shape:
        parts[:, 1] = 0
    index = np.unravel_index(np.argmax(np.abs(parts)), parts.shape)
    parts /= abs(parts[index])
    parts[index] = np.sign(parts[index])
    return parts


def plan_offset(plan):
    if plan is None or plan == "unit" or (isinstance(plan, tuple) and plan[0] in ("h", "copy")):
        return None
    return plan[1] if isinstance(plan, tuple) else plan


def reference_msb(j, plans, top):
    """msb of the strongest scaled part of a group, low enough that no planned column needs a
    part above top or H_REACH."""
    msb = None
    for layer, plan in enumerate(plans):
        offset = plan_offset(plan)
        if offset is None:
            continue
        scale = dp.CSCALE[j.layer_mod(layer)]
        own = int(arith.msb(min(top, H_REACH) * scale)) + offset
        msb = own if msb is None else min(msb, own)
    return msb


def acc_column(rng, plan, scale, msb, antennas, width, shape):
    """One column (antenna, 2) of integers for its plan.

    An integer k puts the msb of the column's largest scaled part k below the group's
    reference msb, ("lo", k) and ("hi", k) at the smallest and largest part with that msb.
    ("h", v) makes the largest part v, None is a zero column and "unit" a column of -1, 0
    and 1. A plan ("copy", l) repeats column l (planned_channel).
    """
    if plan is None:
        return np.zeros((width, 2), dtype=np.int64)
    if plan == "unit":
        out = np.zeros((width, 2), dtype=np.int64)
        out[:antennas] = rng.integers(-1, 2, (antennas, 2))
        out[0, 0] = 1
        return out
    parts = column_shape(rng, shape, antennas, width)
    if isinstance(plan, tuple) and plan[0] == "h":
        largest = plan[1]
    else:
        edge, offset = plan if isinstance(plan, tuple) else ("mid", plan)
        low, high = h_window(scale, msb - offset)
        if low > high:
            raise ValueError(f"no channel part has a scaled msb of {msb - offset}")
        largest = {"lo": low, "hi": high}.get(edge) or int(rng.integers(low, high + 1))
    return np.rint(parts * largest).astype(np.int64)


def planned_channel(rng, spec, plans, width):
    j = spec.job
    msb = reference_msb(j, plans, spec.top)
    h = np.zeros((dp.POS_N, width, 2), dtype=np.int64)
    for layer, plan in enumerate(plans[:j.layers]):
        if isinstance(plan, tuple) and plan[0] == "copy":
            h[layer] = h[plan[1]]
            continue
        h[layer] = acc_column(rng, plan, dp.CSCALE[j.layer_mod(layer)], msb, j.antennas, width,
                              spec.shape)
    return h


# Columns whose step-0 norms tie in the common scale


def scaled_part(h, scale, shift):
    return int(arith.FIXED.rnd(np.int64(h) * scale, shift))


def reachable_parts(scale, shift, limit):
    """Smallest channel part giving each scaled value 0 ... limit."""
    parts = {}
    h = 0
    while h <= FULL:
        value = scaled_part(h, scale, shift)
        if value > limit:
            break
        parts.setdefault(value, h)
        h += 1
    return parts


def three_squares(parts, low, high):
    """Three reachable values whose squares sum into [low, high], or None."""
    values = sorted(parts)
    squares = {v * v: v for v in values}
    for a in values:
        if a * a > high:
            break
        for b in values:
            rest = a * a + b * b
            if rest > high:
                break
            c = int(np.ceil(np.sqrt(max(low - rest, 0))))
            while c * c + rest <= high:
                if c * c in squares:
                    return a, b, c
                c += 1
    return None


def tie_channel(rng, spec, plan, width):
    """Channel of a group in which the step-0 norms of two columns, taken in the common scale,
    differ by delta while their own norms differ by far more.

    plan is (x, dx, y, dy, delta). Column x has column shift dx and a flat shape, column y has
    shift dy and one large part, tuned with three small parts so that
    n_y >> 2 dy == (n_x >> 2 dx) + delta. Every other active column has shift 0 and a flat
    shape, so its norm is far larger.
    """
    x_layer, dx, y_layer, dy, delta = plan
    j = spec.job
    scales = [dp.CSCALE[j.layer_mod(l)] for l in range(dp.POS_N)]
    # fine enough steps of the scaled y column to meet any norm
    msb = int(arith.msb(scales[y_layer])) + 13 + dy
    g = msb - 12
    for _ in range(400):
        h = np.zeros((dp.POS_N, width, 2), dtype=np.int64)
        for layer in range(j.layers):
            if layer == y_layer:
                continue
            offset = dx if layer == x_layer else 0
            low, high = h_window(scales[layer], msb - offset)
            if low > high:
                raise ValueError(f"layer {layer} cannot reach a scaled msb of {msb - offset}")
            largest = int(rng.integers((low + high) // 2, high + 1))
            # column x on as many antennas as its norm allows
            used = int(rng.integers(1, j.antennas + 1)) if layer == x_layer else j.antennas
            h[layer] = np.rint(column_shape(rng, "flat", used, width) * largest)
        ax = arith.FIXED.rnd(h[x_layer] * scales[x_layer], g - dx)
        target = (int(np.sum(ax * ax)) >> (2 * dx)) + delta
        low, high = target << (2 * dy), (target << (2 * dy)) + (1 << (2 * dy)) - 1

        # the large part, leaving 10,000 to 60,000 for the three small ones
        shift = g - dy
        h_low, h_high = h_window(scales[y_layer], msb - dy)
        if scaled_part(h_high, scales[y_layer], shift) ** 2 < low - 60000:
            continue
        big = next((part for part in range(h_high, h_low - 1, -1)
                    if scaled_part(part, scales[y_layer], shift) ** 2 <= low - 10000), None)
        if big is None:
            continue
        rest = scaled_part(big, scales[y_layer], shift) ** 2
        parts = reachable_parts(scales[y_layer], shift, int(np.sqrt(high - rest)) + 1)
        found = three_squares(parts, low - rest, high - rest)
        if found is None:
            continue
        signs = rng.choice([-1, 1], 4)
        column = np.zeros((width, 2), dtype=np.int64)
        column[0, 0] = signs[0] * big
        column[0, 1], column[1, 0], column[1, 1] = (s * parts[v] for s, v in zip(signs[1:], found))
        h[y_layer] = column

        # the rule's own view must agree, and the other columns stay out of the tie
        _, _, d, a = column_shifts(j, h[None])
        key = common_norms(d, a)[0]
        others = [l for l in range(j.layers) if l not in (x_layer, y_layer)]
        if d[0, x_layer] == dx and d[0, y_layer] == dy and key[y_layer] == key[x_layer] + delta \
                and all(key[l] > max(key[x_layer], key[y_layer]) for l in others):
            return h
    raise ValueError(f"no channel found for the tie {plan}")


# received vectors


def acc_received(rng, far, clean, noise, antennas):
    """Received vector (antenna) of one RE: clean is H x, noise has the group's variance.

    "normal" adds the noise, "sat" multiplies by 8 after it, "corner" multiplies by 8 a
    vector whose symbols acc_stimulus put in the corners, "rail" puts every part at full scale
    with random signs, "rail_one" only antenna 0, ("scale", f) multiplies H x by f before the
    noise and ("uniform", r) draws every part from -r to r.
    """
    if far == "normal":
        return clean + noise
    if far in ("sat", "corner"):
        return 8 * (clean + noise)
    if far in ("rail", "rail_one"):
        signs = rng.choice([-1.0, 1.0], (antennas, 2)) * (FULL + 1)
        y = clean + noise
        count = 1 if far == "rail_one" else antennas
        y[:count] = signs[:count, 0] + 1j * signs[:count, 1]
        return y
    if far[0] == "scale":
        return far[1] * clean + noise
    if far[0] == "uniform":
        parts = rng.integers(-far[1], far[1] + 1, (antennas, 2))
        return parts[:, 0] + 1j * parts[:, 1]
    raise ValueError(f"received vector {far}")


def solve_part(q, target, shift):
    """Received parts y (antenna) with rnd(sum of q y, shift) == target, from the least-norm
    solution and a search on two of its parts."""
    q = np.asarray(q, dtype=np.int64)
    base = np.rint(target * (1 << shift) * q / np.sum(q * q)).astype(np.int64)
    # the two parts furthest from full scale, of different q
    order = np.argsort(np.abs(base))
    first = order[0]
    second = next(a for a in order[1:] if q[a] != q[first])
    for step in range(0, 200):
        for one in range(-step, step + 1):
            for two in (-step, step) if abs(one) != step else range(-step, step + 1):
                y = base.copy()
                y[first] += one
                y[second] += two
                if np.all(np.abs(y) <= FULL) and \
                        int(arith.FIXED.rnd(np.sum(q * y), shift)) == target:
                    return y
    raise ValueError(f"no received vector rotates to {target}")


def limit_received(j, h, nvi_m, nvi_e, distances):
    """Received vector of a rank-1 RE whose rotated parts lie at the given distances d from
    the outer symbol of the far side, d = z - R s with s = -sign(d) (P - 1). The channel
    must be real, so that each part of z takes the same part of y."""
    rec = dp.factorize(j, h[None], [nvi_m], [nvi_e], arith.FIXED)
    q = rec.q[0, 0, :j.antennas]
    if np.any(q[:, 1] != 0):
        raise ValueError("the channel of a distance case must be real")
    r = int(rec.r_diag[0, 0])
    levels = 2 << j.mods[0]
    y = np.zeros((h.shape[1], 2), dtype=np.int64)
    for part, distance in enumerate(distances):
        z = distance - int(np.sign(distance)) * (levels - 1) * r
        if abs(z) > r * levels:
            raise ValueError(f"R = {r} is too small for a distance of {distance}")
        y[:j.antennas, part] = solve_part(q[:, 0], z, int(rec.gsh[0]) - 2)
    return y


def acc_stimulus(rng, spec):
    """Received vectors, channel groups and noise weights of an AccSpec, as job_stimulus."""
    j = spec.job
    n, groups = j.re_count, j.group_count()
    width = max(j.antennas, dp.BEAT_ANT_N)
    h = np.zeros((groups, dp.POS_N, width, 2), dtype=np.int64)
    for g in range(groups):
        plans = spec.columns[g % len(spec.columns)]
        if spec.kind == "acc_tie":
            h[g] = tie_channel(rng, spec, plans, width)
        else:
            h[g] = planned_channel(rng, spec, plans, width)
    hc = h[..., 0] + 1j * h[..., 1]

    # symbols and the noise-free received vectors
    x = np.stack([symbols(rng, j.layer_mod(l), n) for l in range(dp.POS_N)], axis=1)
    for i in range(n):
        if spec.far[i % len(spec.far)] == "corner":
            outer = np.array([((2 << j.layer_mod(l)) - 1) / np.sqrt(cst.ENERGY[int(dp.qm(
                j.layer_mod(l)))]) for l in range(dp.POS_N)])
            x[i] = outer * (rng.choice([-1, 1], dp.POS_N) + 1j * rng.choice([-1, 1], dp.POS_N))
    hk = hc[np.arange(n) // j.group_size]
    if j.mode == dp.SFBC:
        clean = np.zeros((n, width), dtype=complex)
        for even in range(0, n - 1, 2):
            x1, x2 = x[even, 0], x[even, 1]
            clean[even] = hk[even, 0] * x1 - hk[even, 1] * np.conj(x2)
            clean[even + 1] = hk[even + 1, 0] * x2 + hk[even + 1, 1] * np.conj(x1)
    else:
        clean = np.einsum("nla,nl->na", hk[:, :j.layers], x[:, :j.layers])

    # noise of each group against its own signal power per antenna
    power = np.sum(np.abs(hc[:, :j.layers, :j.antennas]) ** 2, axis=(1, 2)) / j.antennas
    n0 = np.maximum(power * 10.0 ** (-spec.snr / 10.0), 1e-3)
    m, e = st.nvi_fields(1.0 / n0)
    g_shift = column_shifts(j, h)[0]
    for g in range(groups):
        if spec.nvi:
            weight = spec.nvi[g % len(spec.nvi)]
            if weight is None:
                continue
            if weight[0] == "T":
                m[g] = weight[2]
                # t is NVI_E + 26 - 2g, the LLR shift before the group's PED shift
                e[g] = min(63, max(0, weight[1] - arith.LLR_T_BASE + 2 * int(g_shift[g])))
            else:
                m[g], e[g] = weight

    noise = (rng.standard_normal((n, width)) + 1j * rng.standard_normal((n, width))) / np.sqrt(2)
    y = np.zeros((n, width), dtype=complex)
    limits = {}
    for i in range(n):
        far = spec.far[i % len(spec.far)]
        group = i // j.group_size
        if isinstance(far, tuple) and far[0] == "limit":
            limits[i] = far[1:]
            continue
        y[i, :j.antennas] = acc_received(rng, far, clean[i, :j.antennas],
                                         np.sqrt(n0[group]) * noise[i, :j.antennas], j.antennas)
    y_int = st.to_int16(st.pairs(y))
    for i, distances in limits.items():
        group = i // j.group_size
        y_int[i] = limit_received(j, h[group], m[group], e[group], distances)

    # antennas and layers the job does not use carry data it must ignore
    junk = rng.integers(-32768, 32768, size=h.shape)
    h[:, j.layers:] = junk[:, j.layers:]
    h[:, :, j.antennas:] = junk[:, :, j.antennas:]
    y_int[:, j.antennas:] = rng.integers(-32768, 32768, size=y_int[:, j.antennas:].shape)
    return y_int, h, m, e


# What each case reaches, for its meta.txt


def clamp_bound(j, rec):
    """B_k of every position (B, position) from R and the position modulations."""
    levels = (2 << rec.mods).astype(np.int64)
    bound = rec.r_diag * levels
    if j.mode == dp.SFBC:
        pairs = ((0, 1), (2, 3))
    else:
        pairs = [(k, p) for k in range(j.rank) for p in range(k + 1, j.rank)]
    for k, p in pairs:
        off = rec.r_off[:, dp.OFF_INDEX[(k, p)]]
        bound[:, k] += (np.abs(off[:, 0]) + np.abs(off[:, 1])) * (levels[:, p] - 1)
    return bound


def unclamped_z(j, rec, y):
    """sat(rnd(S_k, g - 2), 23) before the bound, (B, position, 2)."""
    y = np.array(y, dtype=np.int64)
    y[:, j.antennas:] = 0
    qr_, qi = rec.q[..., 0], rec.q[..., 1]
    yr, yi = y[:, None, :, 0], y[:, None, :, 1]
    s = np.stack([np.sum(qr_ * yr + qi * yi, axis=2), np.sum(qr_ * yi - qi * yr, axis=2)], axis=-1)
    return dp.rotated_part(arith.FIXED, s, rec.gsh[:, None, None])


def acc_reach(test, out):
    """Lines for meta.txt: the column shifts, ties, clamped parts, distances and LLR shifts
    that the case reaches, each checked against the model where the model computes it."""
    jobs = [s.job for s in test.specs]

    gaps = {}
    ties = turned = 0
    clamped = {True: [0, 0], False: [0, 0]}
    some = res = 0
    beyond = at_limit = full_metrics = metrics = 0
    shifts = []
    for index, (spec, j) in enumerate(zip(test.specs, jobs)):
        taken = out.res[index]
        hg = np.array([group_from_words(out.groups[index][k].words)[0]
                       for k in sorted(out.groups[index])])
        g, gap, d, a = column_shifts(j, hg)
        for value in gap[:, :j.layers].ravel():
            gaps[min(int(value), 4)] = gaps.get(min(int(value), 4), 0) + 1
        h, y, nvi_m, nvi_e, _ = job_inputs(j, taken, out.groups[index])
        rec = dp.factorize(j, h, nvi_m, nvi_e, arith.FIXED)
        if np.any(rec.gsh != g[np.arange(len(taken)) // j.group_size]):
            raise AssertionError(f"{test.name}: the model's group shift differs from the rule")

        # step-0 picks against the rule, and ties that the lowest layer decides
        if spec.kind == "acc_tie":
            key = common_norms(d, a)
            own = np.sum(a[..., 0] ** 2 + a[..., 1] ** 2, axis=2)
            for k in range(len(hg)):
                row = rec.layer[k * j.group_size]
                candidates = [l for l in range(j.rank) if j.mode != dp.MU or l != j.wanted]
                placed = row[j.rank - 1] if j.mode == dp.SU and j.full_expansion() else row[0]
                best = min(candidates, key=lambda l: (key[k, l], l))
                if placed != best:
                    raise AssertionError(f"{test.name}: group {k} of job {j.tag:#x} places layer"
                                         f" {placed}, the rule gives {best}")
                ties += sum(key[k, l] == key[k, best] for l in candidates) > 1
                turned += min(candidates, key=lambda l: (own[k, l], l)) != best

        # the bound, against the model's rotated vector
        sb = dp.rotate(j, rec, y, arith.FIXED)
        raw = unclamped_z(j, rec, y)
        bound = clamp_bound(j, rec)
        positions = 4 if j.mode == dp.SFBC else j.rank
        expected = np.clip(raw, -bound[..., None], bound[..., None])
        if np.any(sb.z[:, :positions] != expected[:, :positions]):
            raise AssertionError(f"{test.name}: job {j.tag:#x} rotates other than the bound gives")
        cut = np.abs(raw[:, :positions]) > bound[:, :positions, None]
        for k in range(positions):
            coupled = k in (0, 2) if j.mode == dp.SFBC else k < j.rank - 1
            clamped[coupled][0] += int(np.sum(cut[:, k]))
            clamped[coupled][1] += cut[:, k].size
        count = np.sum(cut, axis=(1, 2))
        some += int(np.sum((count > 0) & (count < 2 * positions)))
        res += len(count)

        # distances of the rank-1 metrics and the metrics of the search
        if j.mode == dp.SU and j.rank == 1:
            nb = dp.dim_bits(sb.mods[:, 0])
            levels, valid = cst.LEVELS[nb], cst.LEVEL_VALID[nb]
            for part in range(2):
                dist = np.abs(sb.z[:, 0, part, None] - sb.r_diag[:, 0, None] * levels)[valid]
                beyond += int(np.sum(dist >= DIST_LIMIT))
                at_limit += int(np.sum(np.abs(dist - DIST_LIMIT) <= 1))
        elif j.mode == dp.SFBC:
            # the x2 metrics of every level, summed over the pair
            fx = arith.FIXED
            nb = dp.dim_bits(sb.mods[0, 0])
            levels = cst.LEVELS[nb][cst.LEVEL_VALID[nb]]
            even = sb.take(np.arange(0, len(taken) - 1, 2))
            odd = sb.take(np.arange(1, len(taken), 2))
            for part, sign in ((0, 1), (1, -1)):
                first = even.z[:, 1, part, None] + sign * even.r_diag[:, 1, None] * levels
                second = odd.z[:, 3, part, None] - odd.r_diag[:, 3, None] * levels
                shift = even.shift(2)
                pair = fx.madd(fx.ped(first, shift), fx.ped(second, shift))
                metrics += pair.size
                full_metrics += int(np.sum(pair == arith.MET_MAX))
        else:
            soft = dp.counter_hypotheses(j, sb, dp.search(j, sb, arith.FIXED), arith.FIXED)
            metrics += int(np.sum(soft.member_valid))
            full_metrics += int(np.sum(soft.metric[soft.member_valid] == arith.MET_MAX))
        t = dp.llr_t(sb)
        shifts.append(f"{j.tag:02x} {int(t.min())}..{int(t.max())}")

    lines = ["# column gaps g - g_l of the active columns (d = min(7, gap)): " +
             ", ".join(f"{'4+' if k == 4 else k}:{gaps[k]}" for k in sorted(gaps))]
    if ties or turned:
        lines.append(f"# groups whose step-0 pick ties in the common scale: {ties}, whose pick"
                     f" differs from the one on the columns' own norms: {turned}")
    lines.append("# parts clamped to B_k: %d of %d at positions with off-diagonal terms, %d of %d"
                 " at positions without" % (*clamped[True], *clamped[False]))
    lines.append(f"# REs with some parts clamped and others not: {some} of {res}")
    if beyond:
        lines.append(f"# rank-1 distances at or beyond 2^20: {beyond}, within 1 of 2^20:"
                     f" {at_limit}")
    if metrics:
        lines.append(f"# hypothesis and SFBC level metrics at MET_MAX: {full_metrics} of {metrics}")
    lines.append("# LLR shift T per job: " + ", ".join(shifts))
    return lines


def mu_plans(wanted, rank, offsets):
    """A 1024-QAM wanted column beside QPSK interferers: all parts of one size first, then the
    wanted column the given number of binary orders below the strongest interferer."""
    plans = [(("h", 4000),) * rank]
    for k, offset in enumerate(offsets):
        row = [(k + l) % 2 for l in range(rank - 1)]
        row.insert(wanted, offset)
        plans.append(tuple(row))
    return tuple(plans)


R2_PLANS = ((0, 0), (0, 1), (1, 0), (0, 2), (3, 0), (0, 4), (6, 0), (0, ("lo", 2)), (("hi", 3), 0))
R3_PLANS = ((0, 1, 2), (3, 0, 1), (2, 4, 0), (0, 0, 3), (5, 1, 0), (0, ("hi", 1), ("lo", 3)))
R4_PLANS = ((0, 1, 2, 3), (3, 2, 1, 0), (0, 4, 5, 8), (1, 0, 3, 6), (2, 2, 0, 2), (0, 0, 0, 0))
SFBC_PLANS = ((0, 0), (0, 1), (1, 0), (0, 2), (3, 0), (0, 5), (("lo", 3), 0), (0, ("hi", 4)))
EQUAL = (("h", 5000),) * 4
BIG = (("h", 30000),) * 4
TINY = (("h", 6),) * 4
FAR = ("corner", "rail", "sat", "rail_one")
# a tiny noise variance on one group in three, shifts of 18 and 22 on the others
FAR_NVI = (None, ("T", 18, 0x8000), ("T", 22, 0x8000))


def acc_tests():
    lat = {"measure": "lat"}
    busy = {"rx_valid": 80, "ch_valid": 70, "llr_ready": 70}
    out = []

    def add(name, note, specs, meta):
        out.append(Test("acc_" + name, note, specs, meta))

    def shifted(tag, plans, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), snr=24, **kw):
        return AccSpec(job(tag, 2 * len(plans), 2, mode, rank, mods, **kw), kind="acc_shift",
                       snr=snr, columns=plans)

    # Column shifts of 0 to 3 and capped, single-user with partial and full expansion
    add("shift_x4", "column shifts of 0 to 3 and capped at four antennas, partial and full"
        " expansion",
        [shifted(0x10, R2_PLANS, rank=2, mods=(2, 3, 0, 0)),
         shifted(0x11, R2_PLANS, rank=2, mods=(0, 1, 0, 0), snr=16),
         shifted(0x12, R3_PLANS, rank=3, mods=(4, 2, 0, 0), snr=30),
         shifted(0x13, R4_PLANS, rank=4, mods=(3, 1, 4, 2), snr=30),
         shifted(0x14, R4_PLANS, rank=4, mods=(0, 1, 0, 1), snr=18)], lat)
    add("shift_x8", "column shifts of 0 to 3 and capped at eight antennas, partial and full"
        " expansion",
        [shifted(0x20, R2_PLANS, rank=2, mods=(4, 1, 0, 0), ant8=True),
         shifted(0x21, R2_PLANS, rank=2, mods=(1, 1, 0, 0), snr=14, ant8=True),
         shifted(0x22, R3_PLANS, rank=3, mods=(0, 3, 2, 0), ant8=True),
         shifted(0x23, R4_PLANS, rank=4, mods=(2, 4, 0, 3), snr=28, ant8=True),
         shifted(0x24, R4_PLANS, rank=4, mods=(1, 0, 1, 0), snr=14, ant8=True)], busy)
    add("shift_x2", "column shifts at two antennas: single-user partial and full expansion,"
        " a 1024-QAM wanted layer beside a QPSK interferer, SFBC",
        [shifted(0x30, R2_PLANS, rank=2, mods=(3, 4, 0, 0), snr=30, ant2=True),
         shifted(0x31, R2_PLANS, rank=2, mods=(0, 0, 0, 0), snr=14, ant2=True),
         shifted(0x32, mu_plans(0, 2, (0, 1, 2, 3, 5)), dp.MU, 2, (4, 0, 0, 0), snr=34,
                 ant2=True, wanted=0, llr_scale=Q1024_SCALE),
         shifted(0x33, mu_plans(1, 2, (0, 1, 2, 3, 5)), dp.MU, 2, (0, 4, 0, 0), snr=34,
                 ant2=True, wanted=1, llr_scale=Q1024_SCALE),
         shifted(0x34, SFBC_PLANS, dp.SFBC, 2, (3, 0, 0, 0), snr=28, ant2=True)], lat)

    # Multi-user, the 1024-QAM wanted layer on each layer among three QPSK interferers
    mu = [shifted(0x40 + w, mu_plans(w, 4, (0, 1, 2, 3, 5)), dp.MU, 4,
                  tuple(4 if l == w else 0 for l in range(4)), snr=34, wanted=w,
                  llr_scale=Q1024_SCALE) for w in range(4)]
    mu += [shifted(0x44 + w, mu_plans(w, 4, (1, 3, 5)), dp.MU, 4,
                   tuple(4 if l == w else 0 for l in range(4)), snr=30, wanted=w,
                   llr_scale=Q1024_SCALE, ant8=True) for w in range(4)]
    add("shift_mu", "a 1024-QAM wanted layer with three QPSK interferers, wanted on each layer,"
        " at four and eight antennas", mu, busy)
    add("shift_sfbc", "SFBC with unequal columns at two, four and eight antennas",
        [shifted(0x48, SFBC_PLANS, dp.SFBC, 2, (4, 0, 0, 0), snr=34, llr_scale=Q1024_SCALE),
         shifted(0x49, SFBC_PLANS, dp.SFBC, 2, (2, 0, 0, 0), snr=20, ant8=True),
         shifted(0x4A, SFBC_PLANS, dp.SFBC, 2, (3, 0, 0, 0), snr=28, ant2=True),
         shifted(0x4B, SFBC_PLANS, dp.SFBC, 2, (0, 0, 0, 0), snr=8)], lat)
    weak = ((("h", 6), ("h", 3)), (("h", 10), ("h", 2)), (("h", 13), ("h", 1)))
    add("shift_zero", "all-zero and unit columns beside strong ones, and weak groups of"
        " g = 1 and 2",
        [shifted(0x50, ((0, None), (None, 0), (0, "unit"), ("unit", 0)), rank=2, mods=(2, 2, 0, 0)),
         shifted(0x51, ((None, 0), (0, None)), rank=2, mods=(1, 0, 0, 0), snr=16),
         shifted(0x52, ((0, None, 2, 1), (None, None, 0, 3), ("unit", 0, None, 1)), rank=4,
                 mods=(3, 2, 1, 0), ant8=True),
         shifted(0x53, ((0, None, 1), (None, 0, 2), (0, "unit", 0)), dp.MU, 3, (0, 4, 1, 0),
                 snr=30, wanted=1),
         shifted(0x54, ((0, None), (None, 0)), dp.SFBC, 2, (4, 0, 0, 0), snr=30, ant2=True),
         shifted(0x55, weak, rank=2, mods=(4, 4, 0, 0), snr=20)], busy)

    # Step-0 ties in the common scale, as (x, dx, y, dy, delta)
    def tied(tag, plans, mode=dp.SU, rank=2, mods=(0, 0, 0, 0), snr=22, **kw):
        return AccSpec(job(tag, 2 * len(plans), 2, mode, rank, mods, **kw), kind="acc_tie",
                       snr=snr, columns=plans)

    add("order_ties", "columns whose own norms differ while their norms in the common scale"
        " tie, or differ by one",
        [tied(0x60, ((0, 1, 1, 0, 0), (1, 1, 0, 0, 0), (0, 2, 1, 0, 0), (0, 1, 1, 0, 1),
                     (0, 1, 1, 0, -1)), mods=(2, 3, 0, 0)),
         tied(0x61, ((0, 1, 1, 0, 0), (0, 2, 1, 0, 0), (1, 1, 0, 0, 0)), mods=(0, 1, 0, 0),
              snr=14),
         tied(0x62, ((0, 3, 1, 1, 0), (0, 2, 2, 0, 0), (1, 1, 2, 0, 0)), rank=3, mods=(2, 2, 3, 0),
              ant8=True),
         tied(0x63, ((0, 1, 1, 0, 0), (0, 2, 1, 0, 0)), dp.MU, 3, (2, 2, 4, 0), snr=30, wanted=2,
              llr_scale=Q1024_SCALE),
         tied(0x64, ((0, 1, 1, 0, 0), (0, 1, 1, 0, 1)), mods=(3, 2, 0, 0), snr=28, ant2=True),
         tied(0x65, ((0, 1, 1, 0, 0), (1, 3, 3, 1, 0)), rank=4, mods=(2, 3, 2, 3), snr=28,
              ant8=True)], lat)

    # The bound: received vectors far outside the constellation
    def far(tag, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), columns=(EQUAL,), **kw):
        return AccSpec(job(tag, 8, 2, mode, rank, mods, **kw), kind="acc_far", snr=55,
                       columns=columns, far=FAR, nvi=FAR_NVI)

    add("bound_x2", "saturated samples with a tiny noise variance at two antennas, every mode",
        [far(0x70, mods=(4, 0, 0, 0), ant2=True),
         far(0x71, rank=2, mods=(3, 1, 0, 0), ant2=True),
         far(0x72, dp.MU, 2, (0, 4, 0, 0), wanted=1, ant2=True),
         far(0x73, dp.SFBC, 2, (2, 0, 0, 0), ant2=True)], busy)
    add("bound_x4", "saturated samples with a tiny noise variance at four antennas, every mode",
        [far(0x74, mods=(3, 0, 0, 0)),
         far(0x75, rank=2, mods=(1, 4, 0, 0)),
         far(0x76, rank=3, mods=(0, 2, 3, 0)),
         far(0x77, rank=4, mods=(4, 3, 2, 1)),
         far(0x78, dp.MU, 4, (1, 4, 0, 2), wanted=1),
         far(0x79, dp.SFBC, 2, (4, 0, 0, 0))], lat)
    add("bound_x8", "saturated samples with a tiny noise variance at eight antennas, every mode",
        [far(0x7A, mods=(4, 0, 0, 0), ant8=True),
         far(0x7B, rank=2, mods=(2, 2, 0, 0), ant8=True),
         far(0x7C, rank=3, mods=(4, 0, 1, 0), ant8=True),
         far(0x7D, rank=4, mods=(0, 1, 2, 4), ant8=True),
         far(0x7E, dp.MU, 3, (4, 0, 0, 0), wanted=0, ant8=True),
         far(0x7F, dp.SFBC, 2, (1, 0, 0, 0), ant8=True)], busy)
    scaled = (("scale", 1.0), ("scale", 1.3), ("scale", 1.7), ("scale", 2.5), "rail_one")

    def part(tag, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), snr=30, received=scaled, **kw):
        weights = (("T", 18, 0x8000), ("T", 22, 0x8000)) if snr > 10 else ()
        return AccSpec(job(tag, 10, 2, mode, rank, mods, **kw), kind="acc_far", snr=snr,
                       columns=(EQUAL,), far=received, nvi=weights)

    add("bound_partial", "received vectors scaled by 1 to 2.5 and noise tails at 4 dB, so that"
        " the bound cuts some parts of a vector and not others",
        [part(0x88, rank=2, mods=(1, 1, 0, 0)),
         part(0x89, rank=4, mods=(2, 2, 2, 2)),
         part(0x8A, snr=4, received=("normal",)),
         part(0x8B, rank=4, snr=4, received=("normal",)),
         part(0x8C, dp.SFBC, 2, (1, 0, 0, 0), ant8=True),
         part(0x8D, dp.MU, 2, (2, 3, 0, 0), wanted=0, ant8=True)], lat)

    # Distances at the symmetric limit and PED sums at MET_MAX
    limits = (("limit", DIST_LIMIT - 1, -(DIST_LIMIT - 1)), ("limit", DIST_LIMIT, -DIST_LIMIT),
              ("limit", -DIST_LIMIT - 1, DIST_LIMIT + 1), ("limit", -DIST_LIMIT, DIST_LIMIT - 1))
    # column pairs alike, so that the top of each pair has R = 0 and the one below it cancels
    # far symbols of the top's list
    alike = (("h", FULL), ("copy", 0), ("h", FULL), ("copy", 2))
    strong = dict(kind="acc_far", snr=40, far=("corner", "sat"),
                  nvi=(None, ("T", 24, 0x8000), ("T", 28, 0x8000)), shape="sign")
    add("dist_limit", "rank-1 distances at and next to the limit of 2^20 on either side, and"
        " large R with far observations, which put PED sums at MET_MAX before the metric was"
        " widened",
        [AccSpec(job(0x90, 8, 4, mods=(4, 0, 0, 0), ant8=True), kind="acc_limit", snr=40,
                 columns=(BIG,), far=limits, nvi=(("T", 22, 0x8000), ("T", 26, 0x8000)),
                 shape="flat_real"),
         AccSpec(job(0x91, 8, 4, mods=(4, 0, 0, 0)), kind="acc_limit", snr=40,
                 columns=((("h", FULL),),), far=limits, nvi=(("T", 26, 0x8000), ("T", 22, 0x8000)),
                 shape="sign_real"),
         AccSpec(job(0x92, 8, 2, dp.SFBC, 2, (4, 0, 0, 0), ant8=True), columns=(BIG,), **strong),
         AccSpec(job(0x93, 8, 2, rank=4, mods=(4, 4, 4, 4), ant8=True), columns=(alike,),
                 **strong),
         AccSpec(job(0x94, 8, 2, rank=2, mods=(4, 4, 0, 0)), columns=(alike,), **strong),
         AccSpec(job(0x95, 8, 2, dp.MU, 3, (4, 4, 4, 0), wanted=0, ant8=True), columns=(alike,),
                 **strong)], busy)

    # LLR shifts at both ends of their range
    large = ((0xFFFF, 63), (0xFFFF, 33), (0xFFFF, 32), (0xFFFF, 31), (0xC000, 28), (0x8000, 24),
             (0x8000, 18), (0xFFFF, 12))
    small = ((0x8000, 0), (0x0100, 0), (0x0100, 23), (0x0100, 24), (0x0100, 25), (0x0100, 26),
             (0x0040, 24), (0x0300, 24))
    add("llr_shift", "LLR shifts T = NVI_E + 26 - s - 2g at both ends of their range: g = 1"
        " with NVI_E up to 63 and g = 18 or 17 with NVI_E from 0",
        [AccSpec(job(0xA0, 16, 2, mods=(4, 0, 0, 0), llr_scale=0xFFFF), kind="acc_shift_t",
                 columns=(TINY,), far=(("scale", 8.0), "normal"), nvi=large),
         AccSpec(job(0xA1, 16, 2, mods=(0, 0, 0, 0)), kind="acc_shift_t", columns=(BIG,),
                 far=(("uniform", 100),), nvi=small),
         AccSpec(job(0xA2, 8, 2, rank=4, mods=(1, 1, 1, 1)), kind="acc_shift_t", columns=(BIG,),
                 far=(("uniform", 12),), nvi=((0x0100, 21), (0x0100, 22), (0x0100, 23),
                                              (0x8000, 0))),
         AccSpec(job(0xA3, 8, 2, dp.SFBC, 2, (4, 0, 0, 0), ant8=True, llr_scale=0xFFFF),
                 kind="acc_shift_t", columns=(TINY,), far=(("scale", 6.0),),
                 nvi=((0xFFFF, 63), (0x8000, 28), (0x8000, 24), (0xFFFF, 31))),
         AccSpec(job(0xA4, 8, 2, dp.MU, 2, (4, 4, 0, 0), wanted=0, ant2=True, llr_scale=0xFFFF),
                 kind="acc_shift_t", columns=(TINY,), far=(("scale", 8.0),),
                 nvi=((0xFFFF, 63), (0x8000, 24), (0x8000, 20), (0xFFFF, 30)))], lat)
    return out


# QR rate at the ports. Groups of one RE at every antenna count, so that the QR unit's rate of
# one group per 18 cycles sets the pace and every RE waits for its own group.

def qr_rate_tests():
    meta = {"measure": "lat,qr,chlat"}
    return [
        Test("qr_x2", "groups of one RE at two antennas, the QR unit setting the pace",
             [Spec(job(0x45, 48, 1, rank=2, mods=(2, 1, 0, 0), ant2=True), snr=20)], meta),
        Test("qr_x4", "groups of one RE at four antennas, the QR unit setting the pace",
             [Spec(job(0x46, 48, 1, rank=4, mods=(1, 2, 0, 3)), snr=22)], meta),
        Test("qr_x8", "groups of one RE at eight antennas, the QR unit setting the pace",
             [Spec(job8(0x47, 48, 1, rank=4, mods=(3, 1, 2, 0)), snr=14)], meta)]


# More jobs than contexts under long output stalls, so that a context is copied anew while the
# groups of the job that last held it still wait in the output buffer

def reuse_tests():
    stall = {"rx_valid": 90, "ch_valid": 90, "llr_ready": 80, "llr_stall": 300}
    jobs = [(job(0x30, 12, 6), 12),
            (job(0x31, 12, 6, rank=2, mods=(1, 2, 0, 0)), 20),
            (job(0x32, 12, 6, dp.MU, 3, (0, 1, 2, 0), wanted=2), 20),
            (job(0x33, 12, 6, dp.SFBC, 2, (2, 0, 0, 0)), 20),
            (job(0x34, 12, 12, rank=4, mods=(3, 3, 3, 3)), 28),
            (job(0x35, 12, 6, rank=3, mods=(1, 1, 1, 0), lvec=L_FULL), 16),
            (job(0x36, 12, 6, rank=2, ant2=True, mods=(3, 1, 0, 0)), 28),
            (job(0x37, 12, 12, rank=4, mods=(0, 1, 2, 3), llr_clip=9), 22),
            (job(0x38, 12, 6, dp.MU, 4, (3, 2, 1, 0), wanted=0), 24),
            (job(0x39, 12, 6, rank=2, mods=(2, 2, 0, 0), lvec=L64_24), 20),
            (qjob(0x3A, 12, 6, rank=4, mods=(M, M, M, M)), 40),
            (job(0x3B, 12, 6, dp.SFBC, 2, (1, 0, 0, 0), ant2=True), 16),
            (job8(0x3C, 12, 6, rank=3, mods=(2, 1, 3, 0)), 18),
            (job(0x3D, 12, 4, dp.MU, 2, (1, 3, 0, 0), wanted=1), 24),
            (job(0x3E, 12, 6, mods=(3, 0, 0, 0)), 24),
            (job(0x3F, 12, 6, rank=4, mods=(2, 2, 2, 2), lvec=L64_24), 22),
            (job(0x40, 12, 6, rank=3, mods=(3, 1, 2, 0)), 26),
            (qjob(0x41, 12, 6, dp.MU, 2, (M, 1, 0, 0), wanted=0), 36),
            (job8(0x42, 12, 6, dp.SFBC, 2, (3, 0, 0, 0)), 20),
            (job(0x43, 12, 4, rank=2, ant2=True, mods=(1, 2, 0, 0)), 22),
            (job8(0x44, 12, 6, rank=4, mods=(1, 1, 2, 2)), 18),
            (qjob(0x45, 12, 6, rank=2, mods=(M, 3, 0, 0)), 38),
            (job(0x46, 12, 3, dp.MU, 4, (2, 0, 1, 3), wanted=3), 24),
            (job(0x47, 12, 6, dp.SFBC, 2, (0, 0, 0, 0)), 10),
            (job(0x48, 12, 6, rank=2, mods=(2, 3, 0, 0)), 28),
            (job8(0x49, 12, 6, dp.MU, 4, (1, 3, 2, 0), wanted=1), 18),
            (qjob(0x4A, 12, 6, rank=3, mods=(1, M, 2, 0)), 38),
            (job(0x4B, 12, 6, dp.SFBC, 2, (1, 0, 0, 0), ant2=True), 14),
            (job(0x4C, 12, 6, rank=4, mods=(0, 0, 1, 1), lvec=L_FULL), 16),
            (job8(0x4D, 12, 6, mods=(3, 0, 0, 0)), 16),
            (job(0x4E, 12, 6, dp.MU, 2, (3, 2, 0, 0), ant2=True, wanted=0), 28),
            (qjob(0x4F, 12, 6, rank=4, mods=(M, 2, M, 1)), 38),
            (job(0x50, 12, 4, rank=2, mods=(0, 2, 0, 0), llr_clip=30), 20),
            (job8(0x51, 12, 6, rank=2, mods=(2, 2, 0, 0), lvec=L64_24), 14),
            (job(0x52, 12, 6, dp.MU, 3, (0, 1, 3, 0), wanted=2), 24),
            (job(0x53, 12, 6, rank=3, mods=(2, 2, 2, 0)), 22)]
    # The first 300-cycle stall starts at reset, before the first LLR beat, and the next one
    # within 900 cycles, while later jobs still wait for a context
    return [Test("jobs_stall", "thirty-six back-to-back jobs of 12 REs in mixed modes under"
                 " 300-cycle output stalls, contexts reused while groups of the jobs that held"
                 " them wait in the output buffer",
                 [Spec(j, snr=snr) for j, snr in jobs], stall)]


def lag_tests():
    # TREADY high in one cycle of three refuses two beats a slot, which the two free cycles of
    # each one-beat slot match, so the lag count stays low while the output falls behind
    return [Test("lag_fill", "a 12-RE job of three-beat groups, then a 600-RE rank-1 QPSK job, both"
                 " at full rate, with the LLR stream ready in one cycle of three, so that the"
                 " output buffer fills and its credits hold admission back",
                 [Spec(qjob(0xB0, 12, 6, rank=4, mods=(4, 4, 4, 4)), snr=36),
                  Spec(job(0xB1, 600, 6), snr=6)], {"llr_every": 3})]


# Twelve job contexts. Back-to-back jobs of 12 REs reuse every context at full rate, a commit
# waits in the shadow while all twelve hold jobs, and a job whose context is retired while its
# channel groups are still being discarded stays queued beside twelve others.

CONTEXTS = 12

# SNR by the highest modulation of a job's layers, two or four antennas, then eight
SNR_X4 = (10, 16, 22, 30, 38)
SNR_X8 = (6, 10, 14, 20, 24)


def top_mod(j):
    return max(j.layer_mod(l) for l in range(j.layers))


def any_job(tag, res, group, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), **kw):
    """A job, scaled as the 1024-QAM cases are when one of its layers carries 1024-QAM."""
    j = job(tag, res, group, mode, rank, mods, **kw)
    if top_mod(j) == M and "llr_scale" not in kw:
        j = replace(j, llr_scale=Q1024_SCALE)
    return j


def snr_of(j):
    return (SNR_X8 if j.ant8 else SNR_X4)[top_mod(j)]


def context_regs(jobs, status_after):
    """Twelve commits that fill the contexts, the thirteenth held in the shadow with a
    descriptor write and a commit refused behind it, then the copy into the context that the
    first job frees."""
    first, held = jobs[0], jobs[CONTEXTS]
    lines = regs_lines(jobs[:CONTEXTS]) + ["wait_shadow"]
    lines += [f"{IRQ_STATUS:03x} {IRQ_JOB_DONE | IRQ_SHADOW_FREE:08x} 0",
              f"read {STATUS:03x} {CONTEXTS << 4:08x} {STATUS_MASK:08x}"]
    before = register_words(jobs[CONTEXTS - 1])
    words = register_words(held)
    lines += [f"{addr:03x} {data:08x} 0" for addr, data in words.items() if before[addr] != data]
    lines += [f"{COMMIT:03x} 00000001 0",
              f"read {STATUS:03x} {CONTEXTS << 4 | 1:08x} {STATUS_MASK:08x}",
              f"read {IRQ_STATUS:03x} 00000000 {IRQ_JOB_DONE | IRQ_SHADOW_FREE:08x}",
              f"{DESC_LLR:03x} {words[DESC_LLR] ^ 0x00050000:08x} 2",
              f"{COMMIT:03x} 00000001 2",
              f"read {ERR_STATUS:03x} {1 << fr.ERR['BUSY']:08x} ffffffff",
              f"read {ERR_JOB:03x} {1 << 31 | held.tag:08x} ffffffff",
              "wait_shadow",
              f"read {DONE_JOB:03x} {1 << 16 | first.tag:08x} ffffffff",
              f"read {IRQ_STATUS:03x} {IRQ_JOB_DONE | IRQ_SHADOW_FREE:08x}"
              f" {IRQ_JOB_DONE | IRQ_SHADOW_FREE:08x}",
              f"read {STATUS:03x} {status_after:08x} {STATUS_MASK:08x}"]
    return lines


def context_tests():
    out = []

    # Two antennas: every 2x2 mode, mixed modulations and 1024-QAM, groups of 6
    x2 = [(dp.SU, 1, (0, 0, 0, 0), {}), (dp.SU, 2, (1, 2, 0, 0), {}),
          (dp.MU, 2, (2, 1, 0, 0), dict(wanted=1)), (dp.SFBC, 2, (2, 0, 0, 0), {}),
          (dp.SU, 2, (3, 0, 0, 0), {}), (dp.SU, 1, (M, 0, 0, 0), {}),
          (dp.MU, 2, (0, 3, 0, 0), dict(wanted=0)), (dp.SU, 2, (M, 1, 0, 0), {}),
          (dp.SFBC, 2, (M, 0, 0, 0), {}), (dp.SU, 2, (2, 2, 0, 0), dict(lvec=L64_24)),
          (dp.MU, 2, (1, M, 0, 0), dict(wanted=1)), (dp.SU, 1, (3, 0, 0, 0), {}),
          (dp.SFBC, 2, (0, 0, 0, 0), {}), (dp.SU, 2, (0, 1, 0, 0), dict(lvec=L_FULL)),
          (dp.MU, 2, (M, M, 0, 0), dict(wanted=0)), (dp.SU, 2, (M, M, 0, 0), {}),
          (dp.SU, 1, (1, 0, 0, 0), {}), (dp.MU, 2, (3, 2, 0, 0), dict(wanted=1)),
          (dp.SFBC, 2, (3, 0, 0, 0), {}), (dp.SU, 2, (1, 3, 0, 0), dict(llr_clip=9)),
          (dp.SU, 2, (2, M, 0, 0), {}), (dp.MU, 2, (2, 0, 0, 0), dict(wanted=0)),
          (dp.SFBC, 2, (1, 0, 0, 0), {}), (dp.SU, 2, (3, 3, 0, 0), {})]
    jobs = [any_job(0xC0 + i, 12, 6, mode, rank, mods, ant2=True, **kw)
            for i, (mode, rank, mods, kw) in enumerate(x2)]
    out.append(Test("jobs_x2", "twenty-four back-to-back two-antenna jobs of 12 REs in groups of"
                    " 6, every mode with mixed modulations and 1024-QAM, at full rate",
                    [Spec(j, snr=snr_of(j)) for j in jobs], {"measure": "lat,rate"}))

    # Four antennas: every mode and rank, the same mixes
    x4 = [(dp.SU, 1, (2, 0, 0, 0), {}), (dp.SU, 2, (1, 3, 0, 0), {}),
          (dp.SU, 3, (0, 1, 2, 0), {}), (dp.SU, 4, (3, 2, 1, 0), {}),
          (dp.MU, 2, (1, 2, 0, 0), dict(wanted=0)), (dp.MU, 3, (2, 0, 1, 0), dict(wanted=1)),
          (dp.MU, 4, (0, 1, 3, 2), dict(wanted=3)), (dp.SFBC, 2, (1, 0, 0, 0), {}),
          (dp.SU, 4, (M, M, M, M), {}), (dp.SU, 3, (M, 2, 0, 0), {}),
          (dp.MU, 4, (1, M, 0, 2), dict(wanted=1)), (dp.SFBC, 2, (M, 0, 0, 0), {}),
          (dp.SU, 2, (M, 1, 0, 0), {}), (dp.SU, 4, (1, 1, 1, 1), dict(lvec=L_FULL)),
          (dp.MU, 3, (3, 3, 3, 0), dict(wanted=2)), (dp.SU, 1, (M, 0, 0, 0), {}),
          (dp.SU, 3, (2, 2, 2, 0), dict(lvec=L64_24)), (dp.MU, 2, (M, 0, 0, 0), dict(wanted=0)),
          (dp.SU, 4, (0, M, 3, M), {}), (dp.SFBC, 2, (3, 0, 0, 0), {}),
          (dp.SU, 2, (2, 0, 0, 0), dict(llr_clip=20)), (dp.MU, 4, (M, 3, 2, 1), dict(wanted=0)),
          (dp.SU, 4, (2, 2, 2, 2), dict(lvec=L64_24)), (dp.SFBC, 2, (0, 0, 0, 0), {})]
    jobs = [any_job(0xD0 + i, 12, 6, mode, rank, mods, **kw)
            for i, (mode, rank, mods, kw) in enumerate(x4)]
    out.append(Test("jobs_x4", "twenty-four back-to-back four-antenna jobs of 12 REs in groups"
                    " of 6, every mode and rank with mixed modulations and 1024-QAM, at full rate",
                    [Spec(j, snr=snr_of(j)) for j in jobs], {"measure": "lat,rate"}))

    # Eight antennas, six rounds of twelve modes with the modulations moved on each round, so
    # that every context takes six jobs and the six-bit job sequence number wraps
    x8 = [(dp.SU, 1, (0, 0, 0, 0), {}), (dp.SU, 2, (1, 2, 0, 0), {}),
          (dp.MU, 3, (0, 1, 2, 0), dict(wanted=2)), (dp.SFBC, 2, (2, 0, 0, 0), {}),
          (dp.SU, 4, (3, 3, 3, 3), {}), (dp.SU, 3, (1, 1, 1, 0), dict(lvec=L_FULL)),
          (dp.SU, 4, (0, 1, 2, 3), dict(llr_clip=9)), (dp.MU, 4, (3, 2, 1, 0), dict(wanted=0)),
          (dp.SU, 2, (2, 2, 0, 0), dict(lvec=L64_24)), (dp.SU, 4, (2, 2, 2, 2), dict(lvec=L64_24)),
          (dp.MU, 2, (1, 3, 0, 0), dict(wanted=1)), (dp.SU, 4, (1, 1, 1, 1), dict(lvec=L_FULL))]
    jobs = []
    for rounds in range(6):
        for mode, rank, mods, kw in x8:
            moved = tuple((m + rounds) % dp.MOD_N for m in mods)
            jobs.append(any_job(len(jobs), 12, 6, mode, rank, moved, ant8=True, **kw))
    out.append(Test("a8_jobs72", "seventy-two back-to-back eight-antenna jobs of 12 REs in groups"
                    " of 6, every mode, so that each of the twelve contexts takes six jobs while"
                    " the jobs before it are in flight, at full rate",
                    [Spec(j, snr=snr_of(j)) for j in jobs], {"measure": "lat,rate"}))

    # Twelve jobs held by their data, the thirteenth commit held in the shadow. The second job
    # is long, so that only the first is done when the copy is read back.
    full = [any_job(0x60, 12, 6, rank=2, mods=(1, 2, 0, 0)),
            any_job(0x61, 36, 6, rank=4, mods=(2, 1, 3, 0)),
            any_job(0x62, 12, 6, dp.MU, 3, (0, 2, 1, 0), wanted=1),
            any_job(0x63, 12, 6, dp.SFBC, 2, (3, 0, 0, 0)),
            any_job(0x64, 12, 6, mods=(M, 0, 0, 0)),
            any_job(0x65, 12, 6, rank=2, ant2=True, mods=(2, 3, 0, 0)),
            any_job(0x66, 12, 6, rank=3, ant8=True, mods=(1, 0, 2, 0)),
            any_job(0x67, 12, 6, rank=4, mods=(M, M, 3, 3)),
            any_job(0x68, 12, 4, dp.MU, 2, (M, 1, 0, 0), wanted=0),
            any_job(0x69, 12, 6, rank=2, mods=(0, 0, 0, 0)),
            any_job(0x6A, 12, 6, dp.SFBC, 2, (1, 0, 0, 0), ant2=True),
            any_job(0x6B, 12, 6, rank=4, mods=(2, 2, 2, 2), lvec=L64_24),
            any_job(0x6C, 12, 6, rank=3, mods=(3, 1, 2, 0), llr_clip=40)]
    out.append(Test("contexts_full", "twelve jobs committed with their data held back, a"
                    " thirteenth commit held in the shadow with twelve contexts in use, a refused"
                    " descriptor write and commit, then the copy when the first job is done",
                    [Spec(j, snr=snr_of(j)) for j in full],
                    {"measure": "lat", "done_job": f"{len(full) << 16 | full[-1].tag:08x}",
                     "idle": 1},
                    regs=context_regs(full, CONTEXTS << 4), reg_errors=("BUSY",),
                    first_gate=CONTEXTS + 1))

    # RX TLAST on RE 1 of a job of 120 groups retires its context while the channel input
    # still discards the job's groups, so the job stays queued beside the twelve after it.
    # Twenty jobs take the ring of 16 around while the contexts wrap at twelve.
    ring = [Spec(any_job(0x70, 120, 1, rank=2, mods=(1, 1, 0, 0)), snr=16,
                 rx_fault=(("short", 1),))]
    modes = [(dp.SU, 1, (2, 0, 0, 0), {}), (dp.SU, 2, (1, 3, 0, 0), {}),
             (dp.MU, 3, (2, 0, 1, 0), dict(wanted=1)), (dp.SFBC, 2, (1, 0, 0, 0), {}),
             (dp.SU, 4, (3, 2, 1, 0), {}), (dp.SU, 2, (M, 1, 0, 0), dict(ant2=True)),
             (dp.SU, 3, (1, 2, 0, 0), dict(ant8=True)), (dp.MU, 2, (0, 3, 0, 0), dict(wanted=1)),
             (dp.SU, 4, (M, 2, 1, 0), {}), (dp.SFBC, 2, (2, 0, 0, 0), dict(ant8=True))]
    for i in range(19):
        mode, rank, mods, kw = modes[i % len(modes)]
        j = any_job(0x71 + i, 12, 6, mode, rank, mods, **kw)
        ring.append(Spec(j, snr=snr_of(j)))
    out.append(Test("jobs_ring", "a 120-RE job in groups of 1 ended by RX TLAST on RE 1 while its"
                    " channel groups are still being discarded, with eleven jobs queued behind it"
                    " and the thirteenth copied into its context, then seven more",
                    ring, {"measure": "lat"}))

    # The first eleven jobs lose their start beats on both inputs, and their TLAST and end flag
    # too, so that their beats are one run with no end mark and the twelfth job's start skips
    # every job ahead of it while all twelve contexts are held and a thirteenth commit waits in
    # the shadow. The thirteenth job takes the second job's tag while that job is still queued.
    skip = []
    for i in range(12):
        mode, rank, mods, kw = modes[i % len(modes)]
        j = any_job(0x80 + i, 12, 6, mode, rank, mods, **kw)
        rx_lost = (("no_start",), ("no_tlast",)) if i < 11 else ()
        ch_lost = (("no_start",), ("no_end",)) if i < 11 else ()
        skip.append(Spec(j, snr=snr_of(j), rx_fault=rx_lost, ch_fault=ch_lost))
    again = any_job(0x81, 12, 6, rank=2, mods=(1, 2, 0, 0))
    skip.append(Spec(again, snr=snr_of(again)))
    out.append(Test("jobs_skip12", "the first eleven of twelve queued jobs lose their start"
                    " beats, TLAST and end flag on both inputs, the twelfth start skips them all, and a thirteenth"
                    " job reuses a queued job's tag",
                    skip, {"measure": "lat"}))

    # The same with no eight-antenna job among those skipped, so the twelfth start stays on the
    # port until it is the oldest job
    skip4 = []
    for i in range(12):
        mode, rank, mods, kw = modes[i % 5]
        j = any_job(0x90 + i, 12, 6, mode, rank, mods, **kw)
        rx_lost = (("no_start",), ("no_tlast",)) if i < 11 else ()
        ch_lost = (("no_start",), ("no_end",)) if i < 11 else ()
        skip4.append(Spec(j, snr=snr_of(j), rx_fault=rx_lost, ch_fault=ch_lost))
    again = any_job(0x91, 12, 6, rank=2, mods=(1, 2, 0, 0))
    skip4.append(Spec(again, snr=snr_of(again)))
    out.append(Test("jobs_skip12_x4", "the jobs_skip12 case with two- and four-antenna jobs only",
                    skip4, {"measure": "lat"}))

    # Starts that cut a job and name a job queued behind an eight-antenna one. The block takes
    # each into the hold register once the eight-antenna job is the oldest. The skipped jobs
    # send no RX beats. A four-antenna job is cut in the first two rounds, the second with a
    # four-antenna job skipped as well, and an eight-antenna job in the third, where the start
    # takes the place of a second beat.
    nothing = (("cut", 0),)
    held = [(any_job(0xA0, 12, 6, rank=2, mods=(1, 3, 0, 0)), (("cut", 5),)),
            (any_job(0xA1, 12, 6, rank=3, mods=(1, 2, 0, 0), ant8=True), nothing),
            (any_job(0xA2, 12, 6, rank=2, mods=(1, 2, 0, 0)), ()),
            (any_job(0xA3, 12, 6, dp.MU, 3, (2, 0, 1, 0), wanted=1), (("cut", 4),)),
            (any_job(0xA4, 12, 6, rank=4, mods=(3, 2, 1, 0)), nothing),
            (any_job(0xA5, 12, 6, dp.SFBC, 2, (2, 0, 0, 0), ant8=True), nothing),
            (any_job(0xA6, 12, 6, dp.SFBC, 2, (1, 0, 0, 0)), ()),
            (any_job(0xA7, 12, 6, rank=2, mods=(1, 2, 0, 0), ant8=True),
             (("cut", 6), ("half_drop", 5, 1, False))),
            (any_job(0xA8, 12, 6, rank=4, mods=(1, 1, 1, 1), ant8=True), nothing),
            (any_job(0xA9, 12, 6, rank=2, mods=(2, 3, 0, 0), ant2=True), ())]
    out.append(Test("jobs_cut_hold", "starts that cut a job and name a job queued behind an"
                    " eight-antenna one, after a four-antenna job, after a four-antenna job and"
                    " a skipped four-antenna job, and after an eight-antenna job in place of a"
                    " second beat",
                    [Spec(j, snr=snr_of(j), rx_fault=lost) for j, lost in held],
                    {"measure": "lat"}))
    return out


# Priors

PRIOR_SEED_OFFSET = 7919    # prior bytes draw from a generator of their own
PRIORS = hasattr(dp, "attach_priors") and "apr" in dp.Job.__dataclass_fields__


def has_priors(j):
    return bool(getattr(j, "apr", False))


def apr_job(tag, res, group, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), **kw):
    """A job with priors, scaled as any_job() scales it."""
    return replace(any_job(tag, res, group, mode, rank, mods, **kw), apr=True)


def channel_view(j, taken, groups):
    """LLRs of the job without priors, per RE index, None where no RE was taken."""
    llr, _ = job_llrs(replace(j, apr=False), taken, groups, set())
    view = [None] * j.re_count
    for re, values in zip(taken, llr):
        if not re.fill and re.index < j.re_count:
            view[re.index] = values
    return view


def prior_values(spec, view, rng):
    """Prior bytes (RE, LLR) of a job in its LLR group order.

    random: any byte. weak: small values. second: the job's own LLRs without priors, as a
    decoder's output would come back. agree and disagree: saturated with the sign of those
    LLRs or against it, -128 in place of -127 at random. mixed: agree or disagree per bit.
    strong: saturated bytes of random sign.
    """
    j = spec.job
    n = j.llr_count()
    channel = np.array([v if v is not None else rng.integers(-127, 128, n) for v in view])
    sign = np.where(channel < 0, -1, 1)
    kind = spec.prior
    if kind == "zero":
        return np.zeros((j.re_count, n), dtype=np.int64)
    if kind == "random":
        return rng.integers(-128, 128, (j.re_count, n))
    if kind == "weak":
        return rng.integers(-6, 7, (j.re_count, n))
    if kind == "second":
        return channel.astype(np.int64)
    if kind in ("agree", "disagree", "mixed", "strong"):
        if kind == "disagree":
            sign = -sign
        elif kind == "mixed":
            sign = sign * rng.choice([-1, 1], size=sign.shape)
        elif kind == "strong":
            sign = rng.choice([-1, 1], size=sign.shape)
        values = 127 * sign
        values[(values < 0) & (rng.random(values.shape) < 0.5)] = -128
        return values.astype(np.int64)
    raise ValueError(f"prior kind {kind}")


def prior_words(j, values, rng):
    """Beats of one prior group. Bytes past the group's last LLR carry junk to be ignored."""
    n = j.llr_count()
    words = []
    for b in range(fr.apr_beats(j)):
        word = 0
        for k in range(fr.BEAT_BYTES):
            index = fr.BEAT_BYTES * b + k
            byte = int(values[index]) & 0xFF if index < n else int(rng.integers(0, 256))
            word |= byte << (8 * k)
        words.append(word)
    return words


def prior_beats(spec, values, rng, commits):
    """A job's prior beats. Beats that must meet the job in the queue, such as a first beat
    without its start, wait for the job's commit, the commits-th of the case."""
    j = spec.job
    per_group = fr.apr_beats(j)
    beats = [fr.AprBeat(data=w, start=False, tag=j.tag, last=False)
             for i in range(j.re_count) for w in prior_words(j, values[i], rng)]
    beats[0].start = True
    beats[-1].last = True
    for fault in spec.apr_fault:
        name = fault[0]
        if name == "short":
            # TLAST on beat b of group k, nothing after it
            k, b = fault[1], fault[2]
            beats = beats[:k * per_group + b + 1]
            beats[-1].last = True
        elif name == "long":
            # k more beats, TLAST on the last of them only
            beats[-1].last = False
            beats += [fr.AprBeat(data=beats[i % len(beats)].data, start=False, tag=j.tag,
                                 last=i == fault[1] - 1) for i in range(fault[1])]
        elif name == "no_start":
            beats[0].start = False
            beats[0].gate = commits
        elif name == "tag":
            beats[0].tag = fault[1]
            beats[0].gate = commits
        elif name == "cut":
            # groups 0 to k-1 and b beats of group k, without TLAST, then the next start
            beats = beats[:fault[1] * per_group + fault[2]]
        elif name == "cut_tag":
            # as cut, by a start with the tag of no queued job and two beats behind it
            cut = beats[:fault[1] * per_group + fault[2]]
            beats = cut + [fr.AprBeat(data=beats[i].data, start=i == 0, tag=fault[3], last=False)
                           for i in range(3)]
        elif name == "missing":
            beats = []
        elif name == "after_next":
            # the beats as they are, sent by prior_stream() behind the next job's
            pass
        elif name == "stray":
            beats = [fr.AprBeat(data=beats[i].data, start=False, tag=j.tag, last=False,
                                gate=commits) for i in range(fault[1])] + beats
        elif name == "stray_run":
            # a start with tag k and as many beats as the job has ahead of its own start,
            # TLAST on the last of them
            beats = [fr.AprBeat(data=beat.data, start=i == 0, tag=fault[1] if i == 0 else j.tag,
                                last=i == len(beats) - 1) for i, beat in enumerate(beats)] + beats
        else:
            raise ValueError(f"prior fault {name}")
    return beats


def prior_stream(test, seed, jobs, out):
    """Prior beats of the case, drawn after the RX and channel framing, since some kinds
    follow the job's own LLRs."""
    if not any(has_priors(j) for j in jobs):
        return []
    if not hasattr(dp, "attach_priors"):
        raise ValueError(f"{test.name}: the model has no priors (datapath.attach_priors)")
    rng = np.random.default_rng(seed + PRIOR_SEED_OFFSET)
    beats = [fr.AprBeat(data=int(rng.integers(0, 1 << 62)), start=False, tag=0, last=False,
                        early=True) for _ in range(test.apr_lead)]
    held = []
    for index, spec in enumerate(test.specs):
        j = spec.job
        if not has_priors(j):
            continue
        taken = out.res[index]
        view = channel_view(j, taken, out.groups[index]) if taken else [None] * j.re_count
        own = gated(prior_beats(spec, prior_values(spec, view, rng), rng, index + 1),
                    spec.apr_gate or spec.gate)
        if any(fault[0] == "after_next" for fault in spec.apr_fault):
            held += own
        else:
            beats += own + held
            held = []
    if held:
        raise ValueError(f"{test.name}: no job with priors follows a job sent after the next")
    return beats


def zero_channel_check(test, j, taken, prior, llr):
    """With an all-zero channel the exact max-log MAP extrinsic is zero for every bit that has
    a prior, and a bit without one keeps the floor of 1."""
    keep = np.array([not re.fill for re in taken])
    prior, llr = prior[keep], llr[keep]
    if j.mode != dp.SFBC:
        consts = [st.nr_constellation(int(dp.qm(j.mods[l]))) for l in range(j.rank)]
        _, ext, _ = priors.exact_map(j, np.zeros((len(prior), 4, j.rank), dtype=complex),
                                     np.zeros((len(prior), 4), dtype=complex),
                                     np.ones(len(prior)), consts, prior)
        if np.abs(ext).max() > 1e-9:
            raise ValueError(f"{test.name}: exact max-log MAP of job {j.tag:#x} is not zero")
    wrong = np.where(prior != 0, llr != 0, np.abs(llr) != 1)
    if np.any(wrong):
        raise ValueError(f"{test.name}: job {j.tag:#x} on a zero channel sends {llr[wrong][:8]}")


def apr_line(beat):
    user = int(beat.start) | beat.tag << 1
    gate = f" {beat.gate}" if beat.gate else ""
    return f"{beat.data:032x} {user:03x} {int(beat.last)}{gate}"


def prior_tests():
    lat = {"measure": "lat"}
    busy = {"rx_valid": 80, "ch_valid": 70, "llr_ready": 70, "apr_valid": 75}
    stall = {"rx_valid": 90, "ch_valid": 90, "llr_ready": 80, "llr_stall": 300, "apr_valid": 90}
    out = []

    def add(name, note, specs, meta, **kw):
        out.append(Test("apr_" + name, note, specs, meta, **kw))

    def spec(j, prior="random", **kw):
        kw.setdefault("snr", snr_of(j) - 4)
        return Spec(j, prior=prior, **kw)

    # Every mode at four antennas
    su = []
    for rank in (1, 2, 3, 4):
        for index, mods in enumerate(((1, 1, 1, 1), (3, 0, 2, 1), (2, 3, 1, 0))):
            j = apr_job(0x10 + 4 * rank + index, 12, 6, rank=rank, mods=mods)
            su.append(spec(j, ("random", "second", "mixed")[index]))
    add("su", "single-user rank 1 to 4 with priors, every modulation and mixes per layer", su,
        busy)
    mu = []
    for rank in (2, 3, 4):
        for wanted in range(rank):
            mods = tuple(int(m) for m in np.roll((1, 2, 0, 3), wanted + rank))
            j = apr_job(0x40 + 4 * rank + wanted, 12, 6, dp.MU, rank, mods, wanted=wanted)
            mu.append(spec(j, "second" if wanted % 2 else "random"))
    add("mu", "multi-user with priors, the wanted layer at every position", mu, busy)
    sfbc = [spec(apr_job(0x60 + mod, 12, 2 * (mod + 1), dp.SFBC, 2, (mod, 0, 0, 0)),
                 ("random", "second", "mixed", "random")[mod]) for mod in range(4)]
    sfbc.append(spec(apr_job(0x64, 12, 4, dp.SFBC, 2, (1, 0, 0, 0)), "strong",
                     rx_fault=(("short", 6),)))
    sfbc.append(spec(apr_job(0x65, 12, 4, dp.SFBC, 2, (2, 0, 0, 0)), "random"))
    add("sfbc", "SFBC with priors for every modulation, and a job ending on an even RE", sfbc,
        busy)
    x2 = [spec(apr_job(0x70, 12, 6, ant2=True, mods=(2, 0, 0, 0))),
          spec(apr_job(0x71, 12, 6, rank=2, ant2=True, mods=(3, 1, 0, 0)), "second"),
          spec(apr_job(0x72, 12, 3, rank=2, ant2=True, mods=(1, 1, 0, 0), lvec=L_FULL), "mixed"),
          spec(apr_job(0x73, 12, 6, dp.MU, 2, (2, 1, 0, 0), ant2=True, wanted=1)),
          spec(apr_job(0x74, 12, 4, dp.SFBC, 2, (3, 0, 0, 0), ant2=True))]
    add("x2", "2x2 operation with priors in every mode", x2, busy)

    # Eight antennas and 1024-QAM
    a8 = [spec(apr_job(0x80 + rank, 12, 6, rank=rank, mods=(3, 1, 2, 0), ant8=True),
               ("random", "second", "mixed", "random")[rank - 1]) for rank in (1, 2, 3, 4)]
    a8 += [spec(apr_job(0x85, 12, 6, dp.MU, 3, (1, 2, 3, 0), ant8=True, wanted=2)),
           spec(apr_job(0x86, 12, 4, dp.SFBC, 2, (2, 0, 0, 0), ant8=True), "second")]
    add("a8", "eight antennas with priors in every mode", a8, busy)
    q = [spec(apr_job(0x90, 12, 6, mods=(M, 0, 0, 0))),
         spec(apr_job(0x91, 12, 6, rank=2, mods=(M, 3, 0, 0)), "second"),
         spec(apr_job(0x92, 12, 6, rank=4, mods=(M, M, M, M)), "mixed"),
         spec(apr_job(0x93, 12, 6, dp.MU, 3, (2, M, 1, 0), wanted=1)),
         spec(apr_job(0x94, 12, 4, dp.SFBC, 2, (M, 0, 0, 0)), "second"),
         spec(apr_job(0x95, 12, 6, rank=3, mods=(M, 1, 3, 0), ant8=True))]
    add("q1024", "1024-QAM with priors, groups of three beats, alone and beside other"
        " modulations", q, busy)

    # Sorted layer orders that differ from the output order
    order = []
    for index, (mods, layers) in enumerate((((0, 1, 1, 1), (1, 3, 0, 2)),
                                            ((2, 0, 3, 1), (3, 2, 1, 0)),
                                            ((1, 3, 0, 0), (1, 0)),
                                            ((0, 2, 1, 0), (2, 0, 1)))):
        rank = len(layers)
        j = apr_job(0xA0 + index, 12, 6, rank=rank, mods=mods)
        order.append(spec(j, "random", gains=ordered_gains(mods[:rank], layers), snr=20))
    for wanted in range(4):
        mods = (1, 2, 0, 1)
        j = apr_job(0xA4 + wanted, 12, 6, dp.MU, 4, mods, wanted=wanted)
        order.append(spec(j, "random", gains=ordered_gains(mods, tuple(np.roll((0, 1, 2, 3),
                                                                               wanted))), snr=20))
    add("order", "priors where the sorted layer order differs from the output order, QPSK on"
        " layer 0 and 16-QAM on layers 1 to 3 with layer 2 on top first", order, busy)

    # Second pass, zero priors and saturated priors
    pairs = []
    for index, (mode, rank, mods, kw) in enumerate(((dp.SU, 4, (1, 1, 1, 1), {}),
                                                    (dp.SU, 2, (3, 2, 0, 0), {}),
                                                    (dp.MU, 3, (2, 1, 0, 0), {"wanted": 1}),
                                                    (dp.SFBC, 2, (1, 0, 0, 0), {}),
                                                    (dp.SU, 1, (3, 0, 0, 0), {"ant2": True}))):
        plain = any_job(0xB0 + 2 * index, 12, 6, mode, rank, mods, **kw)
        pairs.append(Spec(plain, snr=snr_of(plain) - 4))
        pairs.append(Spec(replace(plain, tag=plain.tag + 1, apr=True), snr=pairs[-1].snr,
                          prior="second", same_as=len(pairs) - 1))
    add("second_pass", "every job twice, the second time with its own first-pass LLRs as"
        " priors", pairs, lat)
    zero = []
    for index, (mode, rank, mods, kw) in enumerate(((dp.SU, 4, (2, 1, 3, 0), {}),
                                                    (dp.SU, 1, (M, 0, 0, 0), {}),
                                                    (dp.MU, 4, (1, 2, 3, 0), {"wanted": 3}),
                                                    (dp.SFBC, 2, (2, 0, 0, 0), {}),
                                                    (dp.SU, 3, (1, 1, 2, 0), {"ant8": True}))):
        plain = any_job(0xC0 + 2 * index, 12, 6, mode, rank, mods, **kw)
        zero.append(Spec(plain, snr=snr_of(plain) - 4))
        zero.append(Spec(replace(plain, tag=plain.tag + 1, apr=True), snr=zero[-1].snr,
                         prior="zero", same_as=len(zero) - 1))
    add("zero", "every job twice, the second time with zero priors, which must send the same"
        " LLRs", zero, busy)
    saturated = []
    for index, kind in enumerate(("agree", "disagree", "mixed")):
        saturated += [spec(apr_job(0xD0 + 4 * index, 12, 6, rank=4, mods=(1, 2, 1, 3)), kind),
                      spec(apr_job(0xD1 + 4 * index, 12, 6, dp.MU, 2, (3, 1, 0, 0), wanted=0),
                           kind),
                      spec(apr_job(0xD2 + 4 * index, 12, 4, dp.SFBC, 2, (2, 0, 0, 0)), kind),
                      spec(apr_job(0xD3 + 4 * index, 12, 6, mods=(M, 0, 0, 0)), kind)]
    add("saturated", "saturated priors of both signs that agree with the channel, disagree with"
        " it and do both per bit", saturated, busy)

    # Noise weights of zero and one, the channel error policy's zero groups and a zero channel
    # under strong priors (P1, P2)
    weights = [spec(apr_job(0xE0, 12, 6, rank=2, mods=(1, 2, 0, 0)), "strong", nvi="zero"),
               spec(apr_job(0xE1, 12, 6, rank=4, mods=(3, 3, 1, 1)), "strong", nvi="tiny"),
               spec(apr_job(0xE2, 12, 6, mods=(2, 0, 0, 0)), "strong", nvi="zero"),
               spec(apr_job(0xE3, 12, 4, dp.SFBC, 2, (1, 0, 0, 0)), "strong", nvi="tiny"),
               spec(apr_job(0xE4, 24, 6, rank=3, mods=(1, 0, 2, 0)), "strong",
                    ch_fault=(("early", 1),)),
               spec(apr_job(0xE5, 12, 4, rank=2, mods=(1, 1, 0, 0)), "strong",
                    ch_fault=(("short", 1),)),
               spec(apr_job(0xE6, 12, 6, dp.MU, 3, (1, 2, 3, 0), wanted=2), "strong",
                    nvi="zero")]
    add("nvi", "zero and tiny noise weights, and the zero groups of CH_END_EARLY and CH_SHORT,"
        " under strong priors (P1)", weights, busy)
    zero_h = [spec(apr_job(0xE8 + r, 12, 4, rank=r, mods=(1,) * 4), "strong", kind="zero")
              for r in (1, 2, 4)]
    zero_h += [spec(apr_job(0xEC, 12, 4, rank=2, ant2=True, mods=(1, 1, 0, 0)), "strong",
                    kind="zero"),
               spec(apr_job(0xED, 12, 4, dp.SFBC, 2, (2, 0, 0, 0)), "mixed", kind="zero"),
               spec(apr_job(0xEE, 12, 4, dp.MU, 2, (1, 3, 0, 0), wanted=0), "strong",
                    kind="zero")]
    add("zero_channel", "all-zero channels with strong priors (P2)", zero_h, busy)

    # Job changes, full rate and flow control
    mixed = []
    for index, (mode, rank, mods, kw) in enumerate(MIXED_MODES):
        j = any_job(0x20 + index, 12, 6, mode, rank, mods, **kw)
        if index % 2 == 0:
            j = replace(j, apr=True)
        mixed.append(spec(j, ("random", "second", "mixed")[index % 3]))
    add("jobs", "jobs of 12 REs with and without priors back to back at full rate, the previous"
        " job in flight", mixed, {"measure": "lat,rate"})
    rate = apr_job(0x30, 240, 6, rank=4, mods=(3, 3, 3, M), lvec=L64_24)
    add("rate", "full rate with three prior beats per RE from a source that presents a beat"
        " every cycle, L total 24 (P3)", [spec(rate, "second")],
        {"measure": "lat,rate,chlat", "apr_valid": 100})
    add("random_valid", "priors under random TVALID on every input and random TREADY",
        [spec(apr_job(0x31 + index, 24, 6, rank=rank, mods=(1, 3, 2, 0)), "random")
         for index, rank in enumerate((1, 2, 3))],
        {"rx_valid": 70, "ch_valid": 70, "llr_ready": 60, "apr_valid": 40})
    first = any_job(0x34, 120, 6, rank=2, mods=(2, 2, 0, 0))
    add("stall", "a job without priors leaving under output stalls while the next job's prior"
        " stream stalls at its start for 600 cycles and resumes (P5)",
        [Spec(first, snr=snr_of(first)),
         spec(apr_job(0x35, 24, 6, rank=3, mods=(1, 2, 3, 0)), "random"),
         spec(apr_job(0x36, 12, 6, rank=2, mods=(1, 1, 0, 0)), "second")],
        {"llr_ready": 100, "llr_stall": 300, "rx_valid": 100, "apr_pause_at": 0,
         "apr_pause": 600})

    # Prior stream errors at the start, middle and end of a job, with a prior job queued
    # behind it or with only a job without priors behind it
    tail = apr_job(0x7E, 12, 6, rank=2, mods=(1, 2, 0, 0))
    plain_tail = any_job(0x7F, 12, 6, rank=2, mods=(1, 2, 0, 0))

    # Groups of three beats, so that beat 1 is inside a group
    def errtest(name, note, places, fault_of, queued=True):
        for where, place in places:
            j = apr_job(0x78, 12, 6, rank=4, mods=(3, 3, 3, M))
            specs = [spec(j, "random", apr_fault=fault_of(*place))]
            specs.append(spec(tail) if queued else Spec(plain_tail, snr=snr_of(plain_tail)))
            suffix = "" if queued else "_alone"
            add(f"err_{name}_{where}{suffix}", f"{note} {where.replace('_', ' ')}, "
                + ("then a job with priors" if queued else "then only a job without priors"),
                specs, busy)

    inside = (("start", (0, 1)), ("mid", (6, 1)), ("end", (11, 1)))
    for queued in (True, False):
        errtest("short", "prior TLAST on the middle beat of a group, at the", inside,
                lambda k, b: (("short", k, b),), queued)
        errtest("long", "prior beats past the job's last beat, ending with", (
            ("beat", (1,)), ("group", (3,)), ("groups", (14,))),
            lambda count: (("long", count),), queued)
    errtest("cut", "a prior start inside a group, at the", inside,
            lambda k, b: (("cut", k, b),))
    errtest("cut_group", "a prior start between two groups, at the",
            (("start", (1, 0)), ("mid", (6, 0)), ("end", (11, 0))),
            lambda k, b: (("cut", k, b),))
    errtest("cut_tag", "a prior start with the tag of no queued job inside a group, at the",
            inside, lambda k, b: (("cut_tag", k, b, 0x5B),))
    lost = apr_job(0x79, 12, 6, rank=2, mods=(1, 1, 0, 0))
    for name, fault in (("no_start", ("no_start",)), ("tag", ("tag", 0x5A)),
                        ("missing", ("missing",))):
        add(f"err_{name}", "a prior job that "
            + {"no_start": "loses its start flag", "tag": "starts with the tag of no queued job",
               "missing": "sends no prior beats"}[name]
            + ", skipped by the next prior start, between jobs with priors",
            [spec(apr_job(0x77, 12, 6, rank=2, mods=(2, 1, 0, 0))),
             spec(lost, apr_fault=(fault,)), Spec(plain_tail, snr=snr_of(plain_tail)),
             spec(tail)], busy)
    add("err_stray", "prior beats without a start ahead of every commit, dropped without an"
        " error, then prior beats without a start between two prior jobs",
        [spec(apr_job(0x77, 12, 6, rank=2, mods=(2, 1, 0, 0))),
         spec(replace(lost, tag=0x7A), apr_fault=(("stray", 2),)), spec(tail)], busy,
        apr_lead=2)

    # The RX stream ends a prior job early, and the rest of its prior beats are discarded
    ends = [("rx_short", {"rx_fault": (("short", 4),)}),
            ("rx_cut", {"rx_fault": (("cut", 5),)}),
            ("rx_short_apr_long", {"rx_fault": (("short", 2),), "apr_fault": (("long", 2),)}),
            ("rx_short_apr_short", {"rx_fault": (("short", 2),),
                                    "apr_fault": (("short", 9, 0),)})]
    for name, faults in ends:
        add(f"err_{name}", f"the RX stream ends a prior job early ({name.replace('_', ' ')}),"
            " its remaining prior beats framed and discarded",
            [spec(apr_job(0x7B, 12, 4, rank=3, mods=(1, 2, 3, 0)), "random", **faults),
             spec(tail)], busy)
    half = apr_job(0x7C, 12, 6, rank=2, mods=(1, 2, 0, 0), ant8=True)
    add("err_rx_half", "an eight-antenna prior job ends with RX_HALF, its remaining prior beats"
        " discarded", [spec(half, "random", rx_fault=(("half_drop", 3, 1, False),)),
                       spec(tail)], busy)

    # Flush and reset with part of a prior group taken: the first job's fourth group stops
    # after one of its three beats
    cut = apr_job(0x3A, 12, 6, rank=4, mods=(3, 3, 3, M))
    add("flush", "a prior job for the flush_prior and reset_prior scenarios, then jobs with and"
        " without priors", [spec(cut, "random"), spec(apr_job(0x3B, 12, 6, rank=2,
                                                              mods=(1, 1, 0, 0))),
                            Spec(plain_tail, snr=snr_of(plain_tail))],
        {"apr_cut": 3 * 3 + 1})

    # The hold_prior scenario holds TREADY low while the first job's groups leave and the
    # prior stream has not started. The first job is longer than the output buffer's 64
    # entries, so its last REs still wait at the RX input when admission stops.
    first = any_job(0x3C, 96, 6, rank=2, mods=(2, 2, 0, 0))
    add("hold", "a job without priors whose groups wait in the output buffer under a held"
        " TREADY while the next job's prior stream waits at its start, then jobs with priors"
        " (P5)",
        [Spec(first, snr=snr_of(first)),
         spec(apr_job(0x3D, 24, 6, rank=3, mods=(1, 2, 3, 0)), "random"),
         spec(apr_job(0x3E, 12, 6, rank=4, mods=(3, 3, 3, M)), "second")],
        {"scenario": "hold_prior"})

    # The zero groups that end a cut job must leave the prior stream free for the next job, so
    # both jobs together still admit an RE every three cycles
    cut_short = apr_job(0x7D, 12, 6, rank=2, mods=(1, 2, 0, 0))
    add("err_short_rate", "prior TLAST on the middle beat of the second group, then a job with"
        " priors, both at full rate", [spec(cut_short, apr_fault=(("short", 1, 1),)), spec(tail)],
        {"measure": "lat,rate", "rate_tag": "7d", "rate_jobs": "2", "rate_limit": "3.0",
         "apr_valid": 100})
    return out


# Runs, late starts and silent drops


def silent_drop_tests():
    """Stray runs and late starts, runs longer than a job, and the silent drops behind
    RX_LONG, APR_LONG, CH_END_MISSING and a flush. Each test draws from the seed of an older
    one, so that its stimulus stays whatever else is appended to the list."""
    busy = {"rx_valid": 80, "ch_valid": 70, "llr_ready": 70}
    apr_busy = dict(busy, apr_valid=75)
    good = job(0x6F, 12, 6, rank=2, mods=(1, 2, 0, 0))
    out = []

    def add(name, note, specs, seed_from, meta=busy):
        out.append(Test(name, note, specs, dict(meta), seed_from=seed_from))

    def tail(tag):
        return Spec(replace(good, tag=tag), snr=20)

    def prior(j, **kw):
        return Spec(j, prior="random", snr=snr_of(j) - 4, **kw)

    # The stray start takes the oldest job's place, and that job's own start is late
    add("run_late_start", "an RX start with the tag of no queued job and as many beats as the"
        " oldest job's REs, TLAST on the last, then that job's own beats and a good job",
        [Spec(job(0x60, 8, 4, rank=2, mods=(1, 1, 0, 0)), snr=16,
              rx_fault=(("stray_run", 0x5D),)), tail(0x61)], "err_tag")
    # Two prior beats per group
    stray = apr_job(0x62, 6, 3, rank=3, mods=(3, 3, 2, 0))
    add("apr_run_late_start", "a prior start with the tag of no queued job and as many beats"
        " as the oldest prior job's, TLAST on the last, then that job's own prior beats and a"
        " good job with priors",
        [prior(stray, apr_fault=(("stray_run", 0x5D),)), prior(replace(stray, tag=0x63))],
        "apr_err_tag", apr_busy)

    # Extra beats as long as the next job, which a run would end. On the channel and prior
    # inputs a last job whose start is lost follows, which the run behind the end mark ends.
    add("silent_long", "12 RX beats past a job's RE count with TLAST on the last, then a good"
        " job of 12 REs",
        [Spec(job(0x64, 12, 6, rank=2, mods=(2, 2, 0, 0)), snr=20, rx_fault=(("long", 12),)),
         tail(0x65)], "err_long")
    long_prior = apr_job(0x66, 6, 3, rank=3, mods=(3, 3, 2, 0))
    add("apr_silent_long", "12 prior beats past a job's last beat with TLAST on the last, then"
        " a good job with 12 prior beats, then a job with priors whose prior start is lost",
        [prior(long_prior, apr_fault=(("long", 12),)), prior(replace(long_prior, tag=0x67)),
         prior(replace(long_prior, tag=0x74), apr_fault=(("no_start",),))],
        "apr_err_long_groups", apr_busy)
    # The first job's 32 groups of one RE fill the store, so the extra packets come long after
    # the next job's commit
    add("silent_end_missing", "no end flag on the last of 32 channel groups, then two packets"
        " without a start flag, the end flag on the second, then a good job of two groups, then"
        " a job whose channel start is lost",
        [Spec(job(0x68, 32, 1, rank=2, mods=(1, 1, 0, 0)), snr=16,
              ch_fault=(("no_end",), ("end_after", 2))), tail(0x69),
         Spec(job(0x75, 12, 6, rank=2, mods=(1, 1, 0, 0)), snr=16, ch_fault=(("no_start",),))],
        "err_end")

    # Runs longer than the oldest job, ending at TLAST, and a run behind RX_LONG's TLAST. Only
    # a run whose TLAST completes the job's length exactly ends the job.
    add("run_past_length", "after a good job, a job's RX beats without a start and without"
        " TLAST, then 14 more beats with TLAST on the last, then a good job of 12 REs",
        [Spec(job(0x6A, 12, 6, rank=2, mods=(1, 2, 0, 0)), snr=20),
         Spec(job(0x6B, 8, 4, rank=2, mods=(1, 1, 0, 0)), snr=16,
              rx_fault=(("long", 14), ("no_start",))), tail(0x6C)], "err_s1")
    add("run_past_length_own", "after a good job, a job's RX beats without a start and"
        " without TLAST, then 14 more beats with TLAST on the last, then the job's own beats"
        " and a good job",
        [Spec(job(0x76, 12, 6, rank=2, mods=(1, 2, 0, 0)), snr=20),
         Spec(job(0x77, 8, 4, rank=2, mods=(1, 1, 0, 0)), snr=16,
              rx_fault=(("long", 14), ("no_start",), ("again",))), tail(0x78)], "err_stray")
    # The eight REs behind the spurious TLAST are as many as the next job's
    add("run_short_rest", "a spurious RX TLAST on RE 3 of 12, the eight REs after it still"
        " sent, then a job of 8 REs and a good job",
        [Spec(job(0x79, 12, 6, rank=2, mods=(1, 2, 0, 0)), snr=20, rx_fault=(("tlast_at", 3),)),
         Spec(job(0x7A, 8, 4, rank=2, mods=(1, 1, 0, 0)), snr=16), tail(0x7B)], "err_short")
    add("run_after_long", "three RX beats past a job's RE count with TLAST on the last, then"
        " the last job's RX beats without a start",
        [Spec(job(0x6D, 12, 6, rank=2, mods=(2, 2, 0, 0)), snr=20, rx_fault=(("long", 3),)),
         Spec(job(0x6E, 8, 4, rank=2, mods=(1, 1, 0, 0)), snr=16, rx_fault=(("no_start",),))],
        "err_tlast")

    # Both under the flush_commit scenario, which flushes after flush_rx RX beats and commits
    # the second job before the rest of the RX stream goes
    add("flush_cut_commit", "a job of 24 REs and a good job of 12 REs, for the flush_commit"
        " scenario with the RX stream cut after 8 beats",
        [Spec(job(0x70, 24, 6, rank=2, mods=(1, 2, 0, 0)), snr=20), tail(0x71)],
        "err_short", dict(busy, scenario="flush_commit", flush_rx=8))
    add("flush_lost_start", "a job of 12 REs and a job of 12 REs whose RX start is lost, for"
        " the flush_commit scenario with the flush between the two jobs",
        [Spec(job(0x72, 12, 6, rank=2, mods=(1, 2, 0, 0)), snr=20),
         Spec(job(0x73, 12, 6, rank=2, mods=(1, 2, 0, 0)), snr=20, rx_fault=(("no_start",),))],
        "err_s3", dict(busy, scenario="flush_commit", flush_rx=12))
    return out


MIXED_MODES = ((dp.SU, 1, (2, 0, 0, 0), {}), (dp.SU, 2, (1, 2, 0, 0), {}),
               (dp.MU, 3, (0, 1, 2, 0), {"wanted": 2}), (dp.SFBC, 2, (2, 0, 0, 0), {}),
               (dp.SU, 4, (3, 3, 3, 3), {}), (dp.SU, 3, (1, 1, 1, 0), {"lvec": L_FULL}),
               (dp.SU, 2, (3, 1, 0, 0), {"ant2": True}), (dp.SU, 4, (0, 1, 2, 3), {}),
               (dp.MU, 4, (3, 2, 1, 0), {"wanted": 0}), (dp.SU, 2, (M, 2, 0, 0), {"ant8": True}))


# Lost and damaged starts. A run of beats without a start of their own that is as long as the
# oldest queued job ends that job, so jobs whose starts were lost no longer hold their contexts
# until a later start skips them. Every case runs once as the first jobs after reset and once
# behind a clean job.

LOST_TAG = 250      # a start tag that no job of these cases takes
LOST_BUDGET = 20000

# Shapes of twelve 4-RE jobs: mode, rank, modulations, group size and other fields
LOST_SHAPES = ((dp.SU, 1, (0, 0, 0, 0), 4, {}), (dp.SU, 2, (1, 2, 0, 0), 2, {}),
               (dp.MU, 3, (2, 0, 1, 0), 1, {"wanted": 1}), (dp.SFBC, 2, (1, 0, 0, 0), 2, {}),
               (dp.SU, 4, (3, 2, 1, 0), 4, {}), (dp.SU, 2, (M, 1, 0, 0), 2, {"ant2": True}),
               (dp.MU, 2, (0, 3, 0, 0), 4, {"wanted": 0}), (dp.SU, 3, (1, 1, 1, 0), 1, {}),
               (dp.SFBC, 2, (2, 0, 0, 0), 4, {"ant2": True}), (dp.SU, 4, (M, M, M, M), 4, {}),
               (dp.SU, 1, (3, 0, 0, 0), 1, {}), (dp.MU, 4, (1, M, 0, 2), 2, {"wanted": 1}))
LOST_SHAPES_X8 = ((dp.SU, 1, (0, 0, 0, 0), 4, {}), (dp.SU, 2, (1, 2, 0, 0), 2, {}),
                  (dp.MU, 3, (0, 1, 2, 0), 1, {"wanted": 2}), (dp.SFBC, 2, (2, 0, 0, 0), 2, {}),
                  (dp.SU, 4, (3, 3, 3, 3), 4, {}), (dp.SU, 3, (1, 1, 1, 0), 1, {}),
                  (dp.MU, 4, (3, 2, 1, 0), 4, {"wanted": 0}), (dp.SU, 2, (M, 2, 0, 0), 2, {}),
                  (dp.SFBC, 2, (1, 0, 0, 0), 4, {}), (dp.SU, 4, (1, 1, 2, 2), 2, {}),
                  (dp.SU, 1, (M, 0, 0, 0), 1, {}), (dp.MU, 2, (1, 3, 0, 0), 4, {"wanted": 1}))


def held_commit_regs(jobs, error, lost):
    """Every commit, the last one held in the shadow while twelve jobs hold the contexts. Once
    it is copied the lost job is done, and its start error is the only one set."""
    return regs_lines(jobs) + [
        f"read {STATUS:03x} {CONTEXTS << 4 | 1:08x} {STATUS_MASK:08x}",
        "wait_shadow",
        f"read {ERR_STATUS:03x} {1 << fr.ERR[error]:08x} ffffffff",
        f"read {ERR_JOB:03x} {1 << 31 | lost.tag:08x} ffffffff"]


def lost_start_tests():
    first = {"measure": "lat"}
    busy = {"rx_valid": 80, "ch_valid": 70, "llr_ready": 70, "apr_valid": 75}
    out = []

    def spec(j, **kw):
        return Spec(j, snr=snr_of(j), prior="random" if has_priors(j) else "", **kw)

    def add(name, note, specs, clean, error=""):
        """The case from reset and behind the clean job. The beats of a lost start wait for
        their job's commit. With error, the start error of a case whose last commit is held in
        the shadow, the first lost job's beats wait for that commit instead."""
        for behind in (False, True):
            jobs = ([clean] if behind else []) + specs
            lost = [i for i, s in enumerate(jobs) if s.rx_fault or s.ch_fault or s.apr_fault]
            jobs = [replace(s, gate=i + 1) if i in lost else s for i, s in enumerate(jobs)]
            if error:
                jobs[lost[0]] = replace(jobs[lost[0]], gate=len(jobs))
            meta = dict(busy if behind else first)
            meta.update({"done_job": f"{len(jobs) << 16 | jobs[-1].job.tag:08x}", "idle": 1,
                         "budget": LOST_BUDGET})
            regs = None
            if error:
                regs = held_commit_regs([s.job for s in jobs], error, jobs[lost[0]].job)
            where = "behind a clean job" if behind else "from reset"
            out.append(Test("lost_" + name + ("_behind" if behind else ""), f"{note}, {where}",
                            jobs, meta, regs=regs))

    def shaped(shapes, **kw):
        return [any_job(1 + i, 4, group, mode, rank, mods, **extra, **kw)
                for i, (mode, rank, mods, group, extra) in enumerate(shapes)]

    clean = spec(any_job(0x20, 12, 6, rank=2, mods=(1, 2, 0, 0)))
    clean_apr = spec(apr_job(0x20, 12, 6, rank=2, mods=(1, 2, 0, 0)))

    # Prior input with every context held: the run of the first job's four prior groups must
    # end it, so that the thirteenth job leaves the shadow
    plain = [spec(any_job(2 + i, 4, 4)) for i in range(CONTEXTS - 1)]
    for name, fault, how in (("", ("no_start",), "without a start flag"),
                             ("_tag", ("tag", LOST_TAG), f"behind a start with tag {LOST_TAG}")):
        add("apr_full" + name, "the first of twelve jobs that hold every context sends its four"
            f" one-beat prior groups {how} and TLAST on the last, and a thirteenth job with"
            " priors waits in the shadow",
            [spec(apr_job(1, 4, 4), apr_fault=(fault,))] + plain + [spec(apr_job(13, 4, 4))],
            clean_apr, "APR_START")

    # Prior input with free contexts, one-beat and three-beat groups
    add("apr_free", "a job with priors sends its four one-beat prior groups without a start"
        " flag, then a job without priors",
        [spec(apr_job(1, 4, 4), apr_fault=(("no_start",),)), spec(any_job(2, 4, 4))],
        clean_apr)
    add("apr_free_q1024", "a rank-4 1024-QAM job with priors sends its four three-beat prior"
        " groups without a start flag, then a job without priors",
        [spec(apr_job(1, 4, 4, rank=4, mods=(M, M, M, M)), apr_fault=(("no_start",),)),
         spec(any_job(2, 4, 4, rank=2, mods=(1, 2, 0, 0)))],
        spec(apr_job(0x20, 12, 6, rank=4, mods=(3, 3, 3, M))))

    # RX and channel inputs with every context held
    last = spec(any_job(13, 12, 6, rank=2, mods=(1, 2, 0, 0)))
    add("rx_full", "twelve 4-RE jobs in mixed modes hold every context and send their RX beats"
        " without a start flag, and a thirteenth job waits in the shadow",
        [spec(j, rx_fault=(("no_start",),)) for j in shaped(LOST_SHAPES)] + [last], clean,
        "RX_START")
    add("ch_full", "twelve 4-RE jobs in mixed modes hold every context and send their channel"
        " packets without a start flag, and a thirteenth job waits in the shadow",
        [spec(j, ch_fault=(("no_start",),)) for j in shaped(LOST_SHAPES)] + [last], clean,
        "CH_START")
    add("rx_full_a8", "twelve eight-antenna 4-RE jobs in mixed modes hold every context and send"
        " their RX beats, two per RE, without a start flag, and a thirteenth eight-antenna job"
        " waits in the shadow",
        [spec(j, rx_fault=(("no_start",),)) for j in shaped(LOST_SHAPES_X8, ant8=True)]
        + [spec(any_job(13, 12, 6, rank=3, mods=(1, 0, 2, 0), ant8=True))],
        spec(any_job(0x20, 12, 6, rank=2, mods=(1, 2, 0, 0), ant8=True)), "RX_START")
    return out


# Starts that name a job the input passed, and a prior stream that lags the RX stream by more
# jobs than there are contexts. A commit gates the held prior stream, and a trailing job
# without priors is committed only so that its commit comes late enough to be that gate.

def error_reads(error, tag):
    return [f"read {ERR_STATUS:03x} {1 << fr.ERR[error]:08x} ffffffff",
            f"read {ERR_JOB:03x} {1 << 31 | tag:08x} ffffffff"]


def passed_job_tests():
    first = {"measure": "lat"}
    busy = {"rx_valid": 80, "ch_valid": 70, "llr_ready": 70, "apr_valid": 75}
    out = []

    def spec(j, **kw):
        return Spec(j, snr=snr_of(j), prior="random" if has_priors(j) else "", **kw)

    def meta_of(jobs, meta):
        meta = dict(meta)
        meta.update({"done_job": f"{len(jobs) << 16 | jobs[-1].job.tag:08x}", "idle": 1,
                     "budget": LOST_BUDGET})
        return meta

    def add(name, note, specs, clean, error="", held=False):
        """From reset and behind the clean job, the faulted jobs' beats gated on their own
        commits as in lost_start_tests(). With held, the first faulted job waits for the last
        commit, which stays in the shadow. With error, ERR_STATUS and ERR_JOB are read once
        the last commit is accepted, when the first faulted job's start error is the only
        one."""
        for behind in (False, True):
            jobs = ([clean] if behind else []) + specs
            lost = [i for i, s in enumerate(jobs) if s.rx_fault or s.ch_fault or s.apr_fault]
            jobs = [replace(s, gate=i + 1) if i in lost else s for i, s in enumerate(jobs)]
            regs = None
            if held:
                jobs[lost[0]] = replace(jobs[lost[0]], gate=len(jobs))
                regs = held_commit_regs([s.job for s in jobs], error, jobs[lost[0]].job)
            elif error:
                reads = error_reads(error, jobs[lost[0]].job.tag)
                regs = regs_lines([s.job for s in jobs]) + reads
            where = "behind a clean job" if behind else "from reset"
            out.append(Test(name + ("_behind" if behind else ""), f"{note}, {where}", jobs,
                            meta_of(jobs, busy if behind else first), regs=regs))

    clean = spec(any_job(0x20, 12, 6, rank=2, mods=(1, 2, 0, 0)))
    clean_apr = spec(apr_job(0x20, 12, 6, rank=2, mods=(1, 2, 0, 0)))

    # A damaged start that carries the tag of a job passed with its own start begins a run,
    # which ends the job it was meant for
    done = spec(any_job(1, 4, 4))
    plain = [spec(any_job(3 + i, 4, 4)) for i in range(CONTEXTS - 1)]
    add("recent_apr_full", "a job with priors passes, then the first of twelve jobs that hold"
        " every context sends its four one-beat prior groups behind a start with the passed"
        " job's tag and TLAST on the last, and a thirteenth job with priors waits in the shadow",
        [spec(apr_job(1, 4, 4)), spec(apr_job(2, 4, 4), apr_fault=(("tag", 1),))] + plain
        + [spec(apr_job(14, 4, 4))], clean_apr, "APR_START", held=True)
    add("recent_rx", "a job passes, then the last job sends its four RX beats behind a start"
        " with the passed job's tag",
        [done, spec(any_job(2, 4, 4), rx_fault=(("tag", 1),))], clean)
    add("recent_ch", "a job passes, then the last job sends its channel packet with the start"
        " and end flags and the passed job's tag",
        [done, spec(any_job(2, 4, 4), ch_fault=(("tag", 1),))], clean)

    # The skipped job's start comes after thirteen jobs that runs ended, ahead of a queued job
    # of the same length. No start of an oldest queued job came between, so it is still late
    # and must not end that job.
    add("late_far_rx", "the RX stream loses a job, which the next start skips, thirteen jobs"
        " lose their RX starts and are ended by their own runs, and the lost job's start and"
        " four beats with TLAST come ahead of the last job's own beats",
        [spec(any_job(1, 4, 4), rx_fault=(("cut", 0),)), spec(any_job(2, 4, 4))]
        + [spec(any_job(3 + i, 4, 4), rx_fault=(("no_start",),)) for i in range(CONTEXTS + 1)]
        + [spec(any_job(16, 4, 4), rx_fault=(("stray_run", 1),))], clean, "RX_START")

    # The RX input ends jobs with priors whose prior beats are held until every commit, so the
    # prior queue holds them beside the live jobs
    def lagging(name, note, specs, meta, regs=None, **kw):
        jobs = [s.job for s in specs]
        if regs is None:
            regs = regs_lines(jobs) + error_reads("RX_START", jobs[0].tag)
        out.append(Test(name, note, specs, meta_of(specs, meta), regs=regs, **kw))

    commits = CONTEXTS + 2
    lagging("apr_queue_one", "a job with priors whose RX start is lost, which its RX run ends,"
            " then twelve jobs with priors, the prior stream held until every job is queued",
            [spec(apr_job(1, 4, 4), rx_fault=(("no_start",),), gate=1, apr_gate=commits)]
            + [spec(apr_job(2 + i, 4, 4)) for i in range(CONTEXTS)]
            + [spec(any_job(commits, 4, 4))], first)

    def twenty(faults=None):
        faults = faults or {}
        commits = 21
        skipped = [spec(apr_job(1 + i, 4, 4), rx_fault=(("cut", 0),),
                        apr_fault=faults.get(i, ()), apr_gate=commits if i == 0 else 0)
                   for i in range(8)]
        return skipped + [spec(apr_job(1 + i, 4, 4), apr_fault=faults.get(i, ()))
                          for i in range(8, 20)] + [spec(any_job(commits, 4, 4))]

    lagging("apr_queue_eight", "twenty jobs with priors, the RX beats of the first eight lost,"
            " so the ninth job's start skips them, the prior stream held until every job is"
            " queued, then sent in order", twenty(), first, apr_evicted=(0, 1, 2, 3))

    # Thirteen and more jobs without priors pass on the RX input before the prior stream goes
    passing = CONTEXTS + 2
    trailing = CONTEXTS
    gate = 1 + passing + 1 + trailing
    lagging("apr_queue_plain", "a job with priors whose RX beats are lost, so the next start"
            f" skips it, then {passing} jobs without priors, a job with priors and"
            f" {trailing} more jobs without priors, the prior stream held until the RX input"
            " has passed every job ahead of the second job with priors",
            [spec(apr_job(1, 4, 4), rx_fault=(("cut", 0),), apr_gate=gate)]
            + [spec(any_job(2 + i, 4, 4)) for i in range(passing)]
            + [spec(apr_job(2 + passing, 4, 4))]
            + [spec(any_job(3 + passing + i, 4, 4)) for i in range(trailing)], first)

    # The first four of the twenty jobs leave the prior queue unpassed. ERR_STATUS is cleared
    # before the last commit lets the prior stream go, so ERR_JOB names the job whose beats
    # raised APR_SHORT. TREADY stays high, because the testbench places the slot grid at the
    # first RX admission and the eight fill REs come ahead of it.
    early_tlast = (("short", 2, 0),)
    specs = twenty({1: early_tlast, 5: early_tlast})
    jobs = [s.job for s in specs]
    regs = regs_lines(jobs)
    last_wait = len(regs) - 1 - regs[::-1].index("wait_shadow")
    regs[last_wait + 1:last_wait + 1] = error_reads("RX_START", jobs[0].tag) + [
        f"{ERR_STATUS:03x} ffffffff 0", f"read {ERR_STATUS:03x} 00000000 ffffffff"]
    regs += ["wait_shadow"] + error_reads("APR_SHORT", jobs[5].tag)
    lagging("apr_queue_evicted", "the apr_queue_eight jobs with TLAST on the third of four prior"
            " beats of the second job, which has left the prior queue, and of the sixth job,"
            " which is queued", specs, {"rx_valid": 80, "ch_valid": 70, "apr_valid": 75},
            regs=regs, apr_evicted=(0, 1, 2, 3),
            reg_cleared=("RX_START",))

    # A start of the oldest queued job clears the marks, so a later start with the tag of a job
    # that a run ended begins a run. The jobs behind hold every context and send runs longer
    # than the damaged job, so that only its own run can end it and let the last commit go.
    # ERR_STATUS is cleared before that commit, so ERR_JOB names the job that the run ended.
    for behind in (False, True):
        specs = ([clean] if behind else []) + [
            spec(any_job(1, 4, 4), rx_fault=(("no_start",),)), spec(any_job(2, 4, 4)),
            spec(any_job(3, 4, 4), rx_fault=(("tag", 1),))]
        specs += [spec(any_job(4 + i, 8, 4), rx_fault=(("no_start",),))
                  for i in range(CONTEXTS - 1)]
        specs += [spec(any_job(3 + CONTEXTS, 4, 4))]
        damaged = len(specs) - CONTEXTS - 1
        specs = [replace(s, gate=i + 1) if s.rx_fault else s for i, s in enumerate(specs)]
        specs[damaged] = replace(specs[damaged], gate=len(specs))
        jobs = [s.job for s in specs]
        regs = regs_lines(jobs)
        last_wait = len(regs) - 1 - regs[::-1].index("wait_shadow")
        regs[last_wait + 1:last_wait + 1] = [f"{ERR_STATUS:03x} ffffffff 0",
                                             f"read {ERR_STATUS:03x} 00000000 ffffffff"]
        regs += [f"read {STATUS:03x} {CONTEXTS << 4 | 1:08x} {STATUS_MASK:08x}", "wait_shadow"]
        regs += error_reads("RX_START", jobs[damaged].tag)
        where = "behind a clean job" if behind else "from reset"
        out.append(Test("marks_cleared_rx" + ("_behind" if behind else ""),
                        "a job whose RX start is lost, which its run ends, a good job, then a"
                        " job whose RX start has the first job's tag, and eleven 8-RE jobs"
                        " whose RX starts are lost hold every context while a last job waits in"
                        f" the shadow, {where}", specs, meta_of(specs, busy if behind else first),
                        regs=regs))

    # The mark of a job that a run ended before a flush still makes its start late after the
    # flush, so its four beats do not end the job committed after the flush
    out.append(Test("marks_flush_rx", "a job whose RX start is lost, which its run ends, for the"
                    " flush_commit scenario with the flush behind the run, then the job's own"
                    " start and beats and a good job of the same length",
                    [spec(any_job(1, 4, 4), rx_fault=(("no_start",), ("again",)), gate=1),
                     spec(any_job(2, 4, 4))],
                    dict(busy, scenario="flush_commit", flush_rx=4, budget=LOST_BUDGET)))

    # A start that skips a job also marks the job it starts, so that job's own start behind it
    # is late and does not end the next job of the same length
    add("skip_marks_started_rx", "a job whose RX start has the next job's tag, so that the next"
        " job starts with its beats, then the next job's own start and beats and a good job of"
        " the same length",
        [spec(any_job(1, 4, 4), rx_fault=(("tag", 2),)), spec(any_job(2, 4, 4)),
         spec(any_job(3, 4, 4))], clean)

    # A late start clears its own mark, so a later start with the same tag begins a run, which
    # ends the job that it was meant for
    add("late_cleared_ch", "the channel stream loses a job, which the next start skips, then"
        " the last job sends the lost job's packet, whose start is late, and its own packet"
        " behind a start with the lost job's tag",
        [spec(any_job(1, 4, 4), ch_fault=(("cut", 0, 0),)), spec(any_job(2, 4, 4)),
         spec(any_job(3, 4, 4), ch_fault=(("late_packet", 1), ("tag", 1)))], clean)

    # The prior queue's sixteen entries are reused in commit order, so after the passed jobs
    # the skipped jobs and the start that skips them sit on both sides of the wrap. The
    # starting job has twice the skipped ones' length, so a start that misses it in the search
    # begins a run that ends no job. These jobs are 16-QAM at rank 2, because at rank-1 QPSK
    # no prior reaches the extrinsic LLRs. Twelve jobs without priors follow, so the last commit
    # is accepted only once the skipped jobs are done and ERR_JOB can be read then.
    def wrapped(name, passed, skipped, meta):
        specs = [spec(apr_job(1 + i, 4, 4)) for i in range(passed)]
        tag = 1 + passed
        shape = {"rank": 2, "mods": (1, 1, 0, 0)}
        specs += [spec(apr_job(tag + i, 4, 4, **shape), apr_fault=(("after_next",),))
                  for i in range(skipped)]
        tag += skipped
        specs += [spec(apr_job(tag, 8, 4, **shape), apr_gate=len(specs) + 1),
                  spec(apr_job(tag + 1, 4, 4, **shape))]
        specs += [spec(any_job(tag + 2 + i, 4, 4)) for i in range(CONTEXTS)]
        jobs = [s.job for s in specs]
        lagging(name, f"{passed} jobs with priors pass, then the start of a job with priors"
                f" skips the {skipped} committed ahead of it, whose own prior starts and beats"
                " come behind its beats and are late, then a job with priors and twelve jobs"
                " without", specs, meta, regs_lines(jobs) + error_reads("APR_START", tag - skipped))

    wrapped("apr_wrap_14", 14, 2, first)
    wrapped("apr_wrap_15", 15, 1, first)
    wrapped("apr_wrap_15_two", 15, 2, busy)
    return out


def main():
    global OUT
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=4401)
    parser.add_argument("--out", type=pathlib.Path, default=OUT, help="folder of the case folders")
    parser.add_argument("tests", nargs="*", help="names to write, every test by default")
    args = parser.parse_args()
    OUT = args.out
    every = tests()
    seeds = {}
    for test in every:
        if not test.seed_from:
            seeds[test.name] = args.seed + len(seeds)
    for test in every:
        if args.tests and test.name not in args.tests:
            continue
        print(write(test, seeds[test.seed_from or test.name]))
    if not PRIORS:
        print("error: the model has no priors, so the apr_ cases were not written",
              file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
