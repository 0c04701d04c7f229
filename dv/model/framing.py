"""Job framing of doc/interface.rst at transaction level, each input against its job queue."""

from dataclasses import dataclass, field

import numpy as np

ERR = {
    "DESC": 0, "BUSY": 1, "RX_SHORT": 2, "RX_LONG": 3, "RX_START": 4, "CH_SHORT": 5,
    "CH_LONG": 6, "CH_START": 7, "CH_END_EARLY": 8, "CH_END_MISSING": 9, "SFBC_LONE": 10,
    "JOB_CUT": 11, "RX_HALF": 12, "APR_SHORT": 13, "APR_LONG": 14, "APR_START": 15, "APR_CUT": 16,
}
LATE, QUIET = "late", "quiet"   # marks of a tag whose job an input passed without its start
GROUP_BEATS = 3
GROUP_BEATS_ANT8 = 5


def group_beats(job):
    return GROUP_BEATS_ANT8 if job.ant8 else GROUP_BEATS


@dataclass
class RxBeat:
    y: np.ndarray   # (antenna, 2), four antennas a beat
    start: bool
    tag: int        # TUSER[8:1], whose low bit is the half flag when start is clear
    last: bool

    @property
    def half(self):
        return not self.start and bool(self.tag & 1)


@dataclass
class ChBeat:
    data: int       # 256-bit word
    start: bool
    end: bool
    tag: int
    last: bool


@dataclass
class AprBeat:
    data: int       # 128-bit word, byte j of the beat is LLR 16 b + j of the group
    start: bool
    tag: int
    last: bool
    early: bool = False     # sent ahead of every commit, so no job is queued
    gate: int = 0           # held back until this many commits were accepted


@dataclass
class TakenRe:
    index: int
    y: np.ndarray = None
    err: bool = False
    fill: bool = False


@dataclass
class Group:
    words: tuple    # three 256-bit words, five at eight antennas
    err: bool = False


@dataclass
class Prior:
    values: tuple   # signed bytes in the order of the RE's LLR group
    err: bool = False


@dataclass
class Outcome:
    res: dict = field(default_factory=dict)     # job -> [TakenRe]
    groups: dict = field(default_factory=dict)  # job -> {index: Group}
    priors: dict = field(default_factory=dict)  # prior job -> {RE index: Prior}
    errors: set = field(default_factory=set)

    def error_bits(self):
        return sum(1 << ERR[name] for name in self.errors)


class _Input:
    """Queue of committed jobs whose data this input has not started, and the run or silent
    drop in progress.

    Every job is taken as committed before its beats arrive, so a run is framed against the
    next job in commit order and a beat without a start is never taken for one that comes
    while nothing is queued. The generated cases keep that true where it matters. A beat that
    begins a run, and a start that skips jobs or names no queued job, come only once the next
    job in commit order is committed: the directed cases commit up to twelve jobs ahead of the
    streams, and the random cases hold each job's first beats until its descriptor has left
    the shadow. Prior beats sent ahead of every commit are marked early.

    A unit is a beat on the RX and prior inputs and a packet on the channel input, where only
    a packet that ends at TLAST counts towards a run's length. Each tag holds at most one mark,
    and a new one replaces the old: late when the input passed its job without the job's own
    start or started it with a start that skipped jobs, quiet when the job left the prior
    queue unpassed. A start of the oldest queued job clears every mark. A start of no queued
    job whose tag is marked is late or quiet, so a case that repeats a tag must not send the
    later job's start before that job is committed.
    """

    def __init__(self, jobs, start_error, length):
        self.jobs = jobs
        self.queue = list(range(len(jobs)))
        self.start_error = start_error
        self.length = length        # units of a job, as a run counts them
        self.run = None             # units counted in the run in progress
        self.run_job = None         # job the run is framed against, None once it left the queue
        self.silent = False         # dropping silently through the end mark or up to a start
        self.marks = {}             # tag -> LATE or QUIET

    def drop_silently(self, mark):
        """A silent drop after the unit that raised an error, unless it carries the end mark."""
        self.silent = not mark

    def mark(self, job):
        """A job passed without its own start, or started by a start that skipped jobs."""
        self.marks[self.jobs[job].tag] = LATE

    def evict(self, job):
        """The oldest queued job leaves the queue unpassed, and its tag gets the quiet mark."""
        if not self.queue or self.queue[0] != job:
            raise ValueError(f"job {job} leaves the queue while it is not the oldest queued job")
        self.queue.pop(0)
        self.marks[self.jobs[job].tag] = QUIET
        if self.run_job == job:
            self.run_job = None

    def expect_start(self, start, tag, mark, out, end_job, counts=True):
        """Job started by a unit while a start is expected, or None when the unit is dropped or
        taken into a run. mark is the input's end mark."""
        if start:
            self.silent = False
            self.run = None
        if self.silent:
            self.silent = not mark
            return None

        if self.run is None:
            tags = [self.jobs[j].tag for j in self.queue]
            if start and tag in tags:
                ahead = tags.index(tag)
                for j in self.queue[:ahead]:
                    out.errors.add(self.start_error)
                    end_job(j)
                    self.mark(j)
                job = self.queue[ahead]
                if ahead:
                    self.mark(job)
                else:
                    self.marks.clear()
                self.queue = self.queue[ahead + 1:]
                return job
            if not self.queue:
                if start:
                    raise ValueError("start beat with no job committed")
                return None

            # late and quiet starts
            marked = self.marks.pop(tag, None) if start else None
            if marked != QUIET:
                out.errors.add(self.start_error)
            if marked is not None:
                self.drop_silently(mark)
                return None
            self.run = 0
            self.run_job = self.queue[0]

        # only a run whose end mark completes its job's length ends that job
        self.run += int(counts)
        if mark:
            job = self.run_job
            if job is not None and self.run == self.length(self.jobs[job]):
                self.queue.pop(0)
                end_job(job)
                self.mark(job)
            self.run = self.run_job = None
        return None


def frame_rx(jobs, beats, out):
    inp = _Input(jobs, "RX_START", lambda j: j.re_count * (2 if j.ant8 else 1))
    for j in range(len(jobs)):
        out.res[j] = []
    current = None
    held = None     # first beat of an eight-antenna RE

    def end_with_fill(j):
        out.res[j].append(TakenRe(index=len(out.res[j]), err=True, fill=True))

    def take(j, y, last):
        taken = out.res[j]
        index = len(taken)
        count = jobs[j].re_count
        if last and index < count - 1:
            out.errors.add("RX_SHORT")
            taken.append(TakenRe(index=index, y=y, err=True))
            return None
        taken.append(TakenRe(index=index, y=y))
        if index == count - 1:
            if not last:
                out.errors.add("RX_LONG")
                inp.drop_silently(False)
            return None
        return j

    def wrong_length(j, beat):
        out.errors.add("RX_HALF")
        end_with_fill(j)
        inp.drop_silently(beat.last)

    for beat in beats:
        if current is not None and beat.start:
            out.errors.add("JOB_CUT")
            end_with_fill(current)
            current = held = None
        if current is None:
            current = inp.expect_start(beat.start, beat.tag, beat.last, out, end_with_fill)
            if current is None:
                continue
        if not jobs[current].ant8:
            current = take(current, beat.y, beat.last)
        elif held is None:
            # a start beat is always a first beat, and its TUSER[1] is a tag bit
            if beat.half or beat.last:
                wrong_length(current, beat)
                current = None
            else:
                held = beat
        else:
            if beat.half:
                current = take(current, np.concatenate([held.y, beat.y]), beat.last)
            else:
                wrong_length(current, beat)
                current = None
            held = None
    return out


def frame_ch(jobs, beats, out):
    inp = _Input(jobs, "CH_START", lambda j: j.group_count())
    for j in range(len(jobs)):
        out.groups[j] = {}
    def zero_rest(j):
        for g in range(jobs[j].group_count()):
            out.groups[j].setdefault(g, Group(words=(0,) * group_beats(jobs[j]), err=True))

    # packets end at TLAST, and a start flag cuts the packet in progress short
    packets, packet = [], []
    for beat in beats:
        if beat.start and packet:
            packets.append(packet)
            packet = []
        packet.append(beat)
        if beat.last:
            packets.append(packet)
            packet = []
    if packet:
        packets.append(packet)

    current = None
    for packet in packets:
        first = packet[0]
        if current is not None and first.start:
            out.errors.add("CH_END_EARLY")
            zero_rest(current)
            current = None
        if current is None:
            mark = first.end and packet[-1].last
            current = inp.expect_start(first.start, first.tag, mark, out, zero_rest,
                                       counts=packet[-1].last)
            if current is None:
                continue
        index = len(out.groups[current])
        beats_due = group_beats(jobs[current])
        err = False
        if len(packet) < beats_due:
            out.errors.add("CH_SHORT")
            err = True
        elif len(packet) > beats_due:
            out.errors.add("CH_LONG")
            err = True
        words = tuple(packet[b].data if b < len(packet) else 0 for b in range(beats_due))
        last_group = index == jobs[current].group_count() - 1
        if last_group and not first.end:
            out.errors.add("CH_END_MISSING")
            inp.drop_silently(False)
            err = True
        out.groups[current][index] = Group(words=words, err=err)
        if first.end and not last_group:
            out.errors.add("CH_END_EARLY")
            zero_rest(current)
            current = None
        elif last_group:
            current = None
    return out


def apr_beats(job):
    """Beats of one prior group, as many as the RE's LLR group."""
    return len(beat_sizes(job.llr_count()))


def group_bytes(job, words):
    """Signed prior bytes of one group from its beats."""
    count = job.llr_count()
    values = []
    for j in range(count):
        word = words[j // BEAT_BYTES] if j // BEAT_BYTES < len(words) else 0
        byte = (word >> (8 * (j % BEAT_BYTES))) & 0xFF
        values.append(byte - 0x100 if byte & 0x80 else byte)
    return tuple(values)


def frame_apr(jobs, beats, out, evicted=()):
    """Prior groups of the jobs with priors, framed by count against their own queue.

    The RX stream has no say here: a group whose RE never comes is still framed and
    checked, and a fill RE takes zero priors wherever it falls.

    evicted names the jobs (indices into jobs) that left the full prior queue unpassed at a
    commit, which the model cannot see since it takes every job as committed up front. Each
    leaves ahead of every beat, or, given as a dict (parse_evicted), ahead of the beat at that
    position in beats. A job must be the oldest queued one when it leaves, and keeps no priors.
    """
    prior_jobs = [j for j in range(len(jobs)) if getattr(jobs[j], "apr", False)]
    inp = _Input([jobs[j] for j in prior_jobs], "APR_START",
                  lambda j: j.re_count * apr_beats(j))
    for j in prior_jobs:
        out.priors[j] = {}
    if not isinstance(evicted, dict):
        evicted = dict.fromkeys(evicted, 0)
    leaving = {}
    for j, position in sorted(evicted.items()):
        if j not in prior_jobs:
            raise ValueError(f"job {j} has no priors, so it never was on the prior queue")
        leaving.setdefault(position, []).append(prior_jobs.index(j))

    def zero_rest(local):
        j = prior_jobs[local]
        for i in range(jobs[j].re_count):
            out.priors[j].setdefault(i, Prior(values=(0,) * jobs[j].llr_count(), err=True))

    current = None      # index into prior_jobs
    words = []          # beats of the group in progress
    for position, beat in enumerate(beats):
        for local in leaving.pop(position, []):
            inp.evict(local)
        if beat.early:
            if beat.start or current is not None:
                raise ValueError("an early prior beat must come ahead of every job")
            continue
        if current is not None and beat.start:
            out.errors.add("APR_CUT")
            zero_rest(current)
            current, words = None, []
        if current is None:
            current = inp.expect_start(beat.start, beat.tag, beat.last, out, zero_rest)
            if current is None:
                continue
        j = jobs[prior_jobs[current]]
        per_group = apr_beats(j)
        words.append(beat.data)
        index = len(out.priors[prior_jobs[current]])
        last_beat = index == j.re_count - 1 and len(words) == per_group
        if beat.last and not last_beat:
            out.errors.add("APR_SHORT")
            zero_rest(current)
            current, words = None, []
            continue
        if len(words) == per_group:
            out.priors[prior_jobs[current]][index] = Prior(values=group_bytes(j, words))
            words = []
        if last_beat:
            if not beat.last:
                out.errors.add("APR_LONG")
                inp.drop_silently(False)
            current = None
    for position in sorted(leaving):
        for local in leaving[position]:
            inp.evict(local)
    return out


def parse_evicted(text):
    """Evicted prior jobs of a case's apr_evicted setting, a comma-separated list of job
    indices in commit order, each with an optional @ and the position of the prior beat that
    it leaves ahead of."""
    evicted = {}
    for item in text.replace(",", " ").split():
        job, _, position = item.partition("@")
        evicted[int(job)] = int(position or 0)
    return evicted


def re_priors(job, prior_groups, taken):
    """Prior bytes (n, llr_count) and group flags of a job's taken REs; zero for a job
    without priors, a fill RE and a group the framing replaced."""
    count = job.llr_count()
    values = np.zeros((len(taken), count), dtype=np.int64)
    flags = np.zeros(len(taken), dtype=bool)
    if not getattr(job, "apr", False):
        return values, flags
    for i, re in enumerate(taken):
        if re.fill:
            continue
        prior = prior_groups.get(re.index)
        if prior is None:
            raise ValueError(f"job {job.tag:#x}: RE {re.index} was admitted without priors")
        values[i] = prior.values
        flags[i] = prior.err
    return values, flags


# LLR groups on the output stream

BEAT_BYTES = 16
TUSER_RE, TUSER_EOG, TUSER_ERR = 8, 24, 25


def beat_sizes(count):
    """LLRs in each beat of a group of count LLRs, 1 to 3 beats."""
    return [min(BEAT_BYTES, count - start) for start in range(0, max(count, 1), BEAT_BYTES)]


def llr_beats(j, taken, llr, flags, prior=None):
    """Expected lines 'tdata tkeep tuser tlast' of every LLR beat of a job's REs. With the
    prior bytes of a job with priors, each line also gets the bytes whose LLR has a prior of
    its own, which are the only LLRs that may be 0."""
    lines = []
    count = j.llr_count()
    for i, re in enumerate(taken):
        values = [int(v) & 0xFF for v in llr[i]]
        sizes = beat_sizes(count)
        for b, size in enumerate(sizes):
            data = 0
            own = 0
            for k in range(size):
                data |= values[BEAT_BYTES * b + k] << (8 * k)
                if prior is not None and prior[i][BEAT_BYTES * b + k] != 0:
                    own |= 1 << k
            eog = b == len(sizes) - 1
            user = j.tag | re.index << TUSER_RE | int(eog) << TUSER_EOG | int(flags[i]) << TUSER_ERR
            last = eog and i == len(taken) - 1
            line = f"{data:032x} {(1 << size) - 1:04x} {user:07x} {int(last)}"
            if prior is not None:
                line += f" {own:04x}"
            lines.append(line)
    return lines
