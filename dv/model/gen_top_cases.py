#!/usr/bin/env python3
"""Write the top-level cases, dv/tests/cases/top/<test>/{regs,rx,ch,expected,meta}.txt."""

import argparse
import pathlib
import sys
from dataclasses import dataclass, field, replace

import numpy as np

import arith
import datapath as dp
import framing as fr
import stimulus as st

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUT = ROOT / "dv" / "tests" / "cases" / "top"
COMMAND = "build/model/venv/bin/python dv/model/gen_top_cases.py"
LAT = 137

# Register map
DESC_CFG, DESC_SIZE, DESC_LLR, COMMIT = 0x040, 0x044, 0x048, 0x070
DESC_L = {dp.QPSK: (0x050,), dp.QAM16: (0x054,), dp.QAM64: (0x058, 0x05C),
          dp.QAM256: (0x060, 0x064, 0x068, 0x06C)}
RESET_JOB = dp.Job()

# Full-expansion and 24-extension L vectors
L_FULL = {dp.QPSK: (2, 2), dp.QAM16: (4, 4, 4, 4)}
L64_24 = {dp.QAM64: (6, 6, 4, 4, 2, 2, 0, 0)}
L16_PARTIAL = {dp.QAM16: (4, 3, 2, 1)}

# kinds whose received vectors are built exactly, without noise
NOISELESS = ("ties", "r5")


@dataclass
class Spec:
    job: dp.Job
    kind: str = "rayleigh"
    snr: float = 20.0
    rx_fault: tuple = ()
    ch_fault: tuple = ()


@dataclass
class Test:
    name: str
    note: str
    specs: list
    meta: dict = field(default_factory=dict)


def job(tag, res, group, mode=dp.SU, rank=1, mods=(0, 0, 0, 0), lvec=None, **kw):
    lv = dict(dp.DEFAULT_L)
    lv.update(lvec or {})
    return dp.Job(mode=mode, rank=rank, mods=tuple(mods), tag=tag, re_count=res,
                  group_size=group, lvec=lv, **kw)


# registers


def register_words(job):
    cfg = job.mode | (job.rank - 1) << 2 | int(job.ant2) << 4 | job.wanted << 6 | job.tag << 8
    for layer, mod in enumerate(job.mods):
        cfg |= mod << (16 + 2 * layer)
    words = {DESC_CFG: cfg, DESC_SIZE: job.re_count | job.group_size << 16,
             DESC_LLR: job.llr_scale | job.llr_clip << 16}
    for mod, addrs in DESC_L.items():
        for index, addr in enumerate(addrs):
            word = 0
            for i, value in enumerate(job.lvec[mod][4 * index:4 * index + 4]):
                word |= value << (8 * i)
            words[addr] = word
    return words


def regs_lines(jobs):
    """Every descriptor register for the first job, then only what changes."""
    lines, held = [], None
    for index, j in enumerate(jobs):
        if index > 0:
            lines.append("wait_shadow")
        words = register_words(j)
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
    j = spec.job
    n, groups = j.re_count, j.group_count()
    layers = j.layers
    antennas = 2 if j.ant2 else 4
    n0 = 10.0 ** (-spec.snr / 10.0)
    scale = scale_for(layers, n0)

    h = (rng.standard_normal((groups, 4, 4)) + 1j * rng.standard_normal((groups, 4, 4))) / np.sqrt(2)
    if spec.kind == "deficient":
        h[:, 1] = h[:, 0] * rng.choice([1, -1, 1j], size=(groups, 1))
    if spec.kind in ("ties", "r5"):
        h[:] = 0
        for layer in range(layers):
            h[:, layer, layer] = 0.5 if spec.kind == "ties" else (1.0, 3.0)[layer] / 4
    x = np.stack([symbols(rng, j.layer_mod(l), n) for l in range(4)], axis=1)
    group_of = np.arange(n) // j.group_size
    hk = h[group_of]
    if j.mode == dp.SFBC:
        y = np.zeros((n, 4), dtype=complex)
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
        y = np.where(rng.random((n, 4)) < 0.5, 0, y)
    noise = (rng.standard_normal((n, 4)) + 1j * rng.standard_normal((n, 4))) / np.sqrt(2)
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
    return y_int, h_int, m, e


# beats


def word16(values):
    word = 0
    for i, v in enumerate(np.ravel(values)):
        word |= (int(v) & 0xFFFF) << (16 * i)
    return word


def channel_words(h, nvi_m, nvi_e):
    """Three 256-bit words of one group, h (layer, antenna, 2)."""
    beat0 = word16(h[0]) | word16(h[1]) << 128
    beat1 = word16(h[2]) | word16(h[3]) << 128
    return beat0, beat1, int(nvi_m) | int(nvi_e) << 16


def group_from_words(words):
    h = np.zeros((4, 4, 2), dtype=np.int64)
    for layer in range(4):
        word = words[layer // 2] >> (128 * (layer % 2))
        for a in range(4):
            for d in range(2):
                v = (word >> (32 * a + 16 * d)) & 0xFFFF
                h[layer, a, d] = v - 0x10000 if v & 0x8000 else v
    return h, words[2] & 0xFFFF, (words[2] >> 16) & 0x3F


def rx_beats(spec, y):
    j = spec.job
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
        elif fault[0] == "no_tlast":
            beats[-1].last = False
        elif fault[0] == "no_start":
            beats[0].start = False
        elif fault[0] == "tag":
            beats[0].tag = fault[1]
        elif fault[0] == "stray":
            # k beats without the start flag ahead of the job's start
            beats = [fr.RxBeat(y=y[i], start=False, tag=j.tag, last=False)
                     for i in range(fault[1])] + beats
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
        # a cut group sends its first k beats without TLAST, and the next job's start follows
        cut = faults.get("cut", (None, 0))[0] == g
        if cut:
            words = words[:faults["cut"][1]]
        for b, word in enumerate(words):
            beats.append(fr.ChBeat(data=word, start=g == 0 and b == 0 and "no_start" not in faults,
                                   end=end, tag=j.tag, last=b == len(words) - 1 and not cut))
        if cut:
            break
    if "stray_after" in faults:
        # the last packet again, without start and end flags, after the job's packets
        beats += [replace(beat, start=False, end=False) for beat in beats[-3:]]
    return beats


def rx_line(beat):
    data = word16(beat.y)
    user = int(beat.start) | beat.tag << 1
    return f"{data:032x} {user:03x} {int(beat.last)}"


def ch_line(beat):
    user = int(beat.start) | int(beat.end) << 1 | beat.tag << 2
    return f"{beat.data:064x} {user:03x} {int(beat.last)}"


# expected output


def zero_sideband(template):
    zero = dp.Sideband(*(np.copy(getattr(template, f)) for f in template.__dataclass_fields__))
    zero.z[:] = 0
    zero.r_diag[:] = 0
    zero.r_off[:] = 0
    return zero


def job_llrs(j, taken, groups, errors):
    """LLRs and error flags of every RE the job sends, in order."""
    n = len(taken)
    h = np.zeros((n, 4, 4, 2), dtype=np.int64)
    y = np.zeros((n, 4, 2), dtype=np.int64)
    nvi_m = np.zeros(n, dtype=np.int64)
    nvi_e = np.zeros(n, dtype=np.int64)
    flags = np.zeros(n, dtype=bool)
    for i, re in enumerate(taken):
        flags[i] = re.err
        if re.fill:
            continue
        group = groups[re.index // j.group_size]
        h[i], nvi_m[i], nvi_e[i] = group_from_words(group.words)
        flags[i] |= group.err
        y[i] = re.y
    rec = dp.factorize(j, h, nvi_m, nvi_e, arith.FIXED)
    sb = dp.rotate(j, rec, y, arith.FIXED)
    if j.mode != dp.SFBC:
        return dp.detect_job(j, sb, arith.FIXED), flags

    llr = np.zeros((n, j.llr_count()), dtype=np.int64)
    evens = [i for i in range(n) if taken[i].index % 2 == 0]
    partner = sb.take(np.array(evens))
    pair_sb = zero_sideband(partner)
    for k, i in enumerate(evens):
        if i + 1 < n and not taken[i + 1].fill:
            for f in ("z", "r_diag", "r_off"):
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


def llr_beats(j, taken, llr, flags):
    lines = []
    count = j.llr_count()
    for i, re in enumerate(taken):
        values = [int(v) & 0xFF for v in llr[i]]
        sizes = [min(count, 16)] + ([count - 16] if count > 16 else [])
        for b, size in enumerate(sizes):
            data = 0
            for k in range(size):
                data |= values[16 * b + k] << (8 * k)
            eog = b == len(sizes) - 1
            user = j.tag | re.index << 8 | int(eog) << 24 | int(flags[i]) << 25
            last = eog and i == len(taken) - 1
            lines.append(f"{data:032x} {(1 << size) - 1:04x} {user:07x} {int(last)}")
    return lines


def build(test, seed):
    rng = np.random.default_rng(seed)
    jobs = [s.job for s in test.specs]
    rx, ch = [], []
    for spec in test.specs:
        y, h, m, e = job_stimulus(rng, spec)
        rx += rx_beats(spec, y)
        ch += ch_beats(spec, h, m, e)
    out = fr.Outcome()
    fr.frame_rx(jobs, rx, out)
    fr.frame_ch(jobs, ch, out)
    expected = []
    for index, j in enumerate(jobs):
        taken = out.res[index]
        if not taken:
            raise ValueError(f"{test.name}: job {j.tag:#x} sends nothing")
        llr, flags = job_llrs(j, taken, out.groups[index], out.errors)
        expected += llr_beats(j, taken, llr, flags)
    return (regs_lines(jobs), [rx_line(b) for b in rx], [ch_line(b) for b in ch], expected,
            out.error_bits())


def write(test, seed):
    regs, rx, ch, expected, errors = build(test, seed)
    header = f"# generated by {COMMAND} (seed {seed})"
    meta = {"seed": seed, **test.meta, "err_status": f"{errors:03x}"}
    folder = OUT / test.name
    folder.mkdir(parents=True, exist_ok=True)
    files = {"regs.txt": regs, "rx.txt": rx, "ch.txt": ch, "expected.txt": expected,
             "meta.txt": [f"# {test.note}", "# Es/N0 per job (dB): " + ", ".join(
                 f"{s.job.tag:02x} {s.kind} " + ("no noise" if s.kind in NOISELESS else f"{s.snr:g}")
                 for s in test.specs)]
             + [f"{k}={v}" for k, v in meta.items()]}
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
    lat = {"lat": LAT, "measure": "lat"}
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
                    [Spec(j, snr=20) for j in mixed_modes], {"lat": LAT, "measure": "lat,rate"}))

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
                    [Spec(rate, snr=20)], {"lat": LAT, "measure": "lat,rate,chlat"}))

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
    # then load one word per cycle, four cycles a record
    one_re = [Spec(job(0x16, 120, 120, rank=2, mods=(1, 2, 0, 0)), snr=20),
              Spec(job(0x17, 12, 1, rank=4, mods=(2, 1, 3, 0)), snr=22)]
    out.append(Test("groups_one", "a job in groups of 1 RE with every record waiting in the store,"
                    " three REs in four slots",
                    one_re, {"lat": LAT, "measure": "lat,rate", "rate_tag": "17", "rate_limit": "4.0"}))

    # The short last group of the middle job is a single group of one RE between groups of two,
    # with every record in the store behind the long first job, so no slot is lost across it
    split = [Spec(job(0x18, 120, 120, rank=2, mods=(1, 2, 0, 0)), snr=20),
             Spec(job(0x19, 13, 2, rank=4, mods=(2, 1, 3, 0)), snr=22),
             Spec(job(0x1A, 12, 2, rank=3, mods=(1, 2, 2, 0)), snr=22)]
    out.append(Test("groups_split", "a 13-RE job in groups of 2 back to back with a 12-RE job in"
                    " groups of 2, every record in the store, one RE per slot across both",
                    split, {"lat": LAT, "measure": "lat,rate", "rate_tag": "19", "rate_jobs": "2",
                            "rate_limit": "3.0"}))

    # The cut packet's start is the only start that ends quiet dropping before the stray packet
    errtest("err_ch_cut_stray", "a channel packet cut after one beat by the next job's start, that"
            " job's end flag on its first of four groups, then a packet without a start flag",
            [Spec(job(0x4E, 24, 6, rank=2, mods=(1, 1, 0, 0)), snr=20, ch_fault=(("cut", 1, 1),)),
             Spec(job(0x4F, 24, 6, rank=3, mods=(1, 0, 2, 0)), snr=20,
                  ch_fault=(("early", 0), ("stray_after",))),
             Spec(job(0x50, 12, 6, rank=2, mods=(0, 1, 0, 0)), snr=16)])

    # The first job after reset has started, so a packet dropped behind its early end flag
    # raises CH_START while a job is queued, and not when none is. The end flag comes late
    # enough in the first job for the next job to be committed by then.
    errtest("err_ch_early_stray_first", "the first job's end flag on the 13th of its 16 groups,"
            " then a packet without a start flag while the next job is queued",
            [Spec(job(0x52, 96, 6, rank=2, mods=(1, 1, 0, 0)), snr=20,
                  ch_fault=(("early", 12), ("stray_after",)))])
    out.append(Test("err_ch_early_stray_alone", "a single job's end flag on its first of four"
                    " groups, then a packet without a start flag while no job is queued",
                    [Spec(job(0x54, 24, 6, rank=2, mods=(1, 1, 0, 0)), snr=20,
                          ch_fault=(("early", 0), ("stray_after",)))], busy))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=4401)
    parser.add_argument("tests", nargs="*", help="names to write, every test by default")
    args = parser.parse_args()
    for index, test in enumerate(tests()):
        if args.tests and test.name not in args.tests:
            continue
        print(write(test, args.seed + index))
    return 0


if __name__ == "__main__":
    sys.exit(main())
