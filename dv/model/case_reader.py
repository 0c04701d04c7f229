"""Read a top-level case folder back into jobs, beats and the model's per-RE records."""

import pathlib
from dataclasses import dataclass

import numpy as np

import arith
import datapath as dp
import framing as fr
import gen_top_cases as gtc
import regmap
from regmap import job_from_words  # noqa: F401

# Descriptor registers as they leave reset
RESET_WORDS = regmap.register_words(dp.Job())


@dataclass
class TakenRe:
    """One RE of a job's output, with the model's view of it."""
    job_index: int
    job: dp.Job
    index: int
    fill: bool
    err: bool
    pos_mods: tuple     # modulation at tree positions 0 to 3
    pos_layers: tuple   # layer at tree positions 0 to 3


def _lines(path):
    for line in pathlib.Path(path).read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text:
            yield text.split()


def read_jobs(folder):
    """Jobs that regs.txt commits, in commit order."""
    words = dict(RESET_WORDS)
    jobs = []
    for fields in _lines(folder / "regs.txt"):
        if fields[0] in ("wait_shadow", "read"):
            continue
        addr, data, resp = int(fields[0], 16), int(fields[1], 16), fields[2]
        if resp != "0":
            continue
        if addr in words:
            words[addr] = data
        elif addr == regmap.COMMIT and data & 1:
            jobs.append(job_from_words(words))
    return jobs


# A beat line may end with the commit it waits for, which does not change the beat
def read_rx(folder):
    beats = []
    for data, user, last, *_ in _lines(folder / "rx.txt"):
        word, user = int(data, 16), int(user, 16)
        y = np.zeros((4, 2), dtype=np.int64)
        for a in range(4):
            for d in range(2):
                v = (word >> (32 * a + 16 * d)) & 0xFFFF
                y[a, d] = v - 0x10000 if v & 0x8000 else v
        beats.append(fr.RxBeat(y=y, start=bool(user & 1), tag=(user >> 1) & 0xFF,
                               last=last == "1"))
    return beats


def read_ch(folder):
    beats = []
    for data, user, last, *_ in _lines(folder / "ch.txt"):
        user = int(user, 16)
        beats.append(fr.ChBeat(data=int(data, 16), start=bool(user & 1), end=bool(user & 2),
                               tag=(user >> 2) & 0xFF, last=last == "1"))
    return beats


def read_apr(folder):
    path = folder / "apr.txt"
    if not path.exists():
        return []
    beats = []
    for data, user, last, *_ in _lines(path):
        user = int(user, 16)
        beats.append(fr.AprBeat(data=int(data, 16), start=bool(user & 1), tag=(user >> 1) & 0xFF,
                                last=last == "1"))
    return beats


def read_evicted(folder):
    """Prior jobs that left the full prior queue unpassed, from apr_evicted in meta.txt."""
    for line in (folder / "meta.txt").read_text().splitlines():
        key, _, value = line.partition("=")
        if key.strip() == "apr_evicted":
            return fr.parse_evicted(value)
    return {}


def read_expected(folder):
    return [" ".join(fields) for fields in _lines(folder / "expected.txt")]


def _records(job, taken, groups):
    """Model records of every taken RE, a fill RE on an all-zero channel."""
    n = len(taken)
    h = np.zeros((n, 4, dp.ANT_N if job.ant8 else dp.BEAT_ANT_N, 2), dtype=np.int64)
    nvi_m = np.zeros(n, dtype=np.int64)
    nvi_e = np.zeros(n, dtype=np.int64)
    for i, re in enumerate(taken):
        if re.fill:
            continue
        h[i], nvi_m[i], nvi_e[i] = gtc.group_from_words(groups[re.index // job.group_size].words)
    return dp.factorize(job, h, nvi_m, nvi_e, arith.FIXED)


def read_case(folder, check=True):
    """Every RE the case sends, in output order, checked against expected.txt."""
    folder = pathlib.Path(folder)
    jobs = read_jobs(folder)
    out = fr.Outcome()
    fr.frame_rx(jobs, read_rx(folder), out)
    fr.frame_ch(jobs, read_ch(folder), out)
    fr.frame_apr(jobs, read_apr(folder), out, read_evicted(folder))
    res, lines = [], []
    for index, job in enumerate(jobs):
        taken = out.res[index]
        if not taken:
            continue
        if check:
            prior, prior_flags = fr.re_priors(job, out.priors.get(index, {}), taken)
            llr, flags = gtc.job_llrs(job, taken, out.groups[index], set(out.errors),
                                      prior if job.apr else None)
            lines += gtc.llr_beats(job, taken, llr, flags | prior_flags,
                                   prior if job.apr else None)
        rec = _records(job, taken, out.groups[index])
        for i, re in enumerate(taken):
            res.append(TakenRe(job_index=index, job=job, index=re.index, fill=re.fill,
                               err=re.err, pos_mods=tuple(int(m) for m in rec.mods[i]),
                               pos_layers=tuple(int(l) for l in rec.layer[i])))
    if check and [line.lower() for line in lines] != [l.lower() for l in read_expected(folder)]:
        raise ValueError(f"{folder.name}: the model does not reproduce expected.txt")
    return jobs, res
