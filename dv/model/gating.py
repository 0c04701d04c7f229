"""The clock-gating rule of doc/design.rst per RE: its context and each part's open cycles."""

from dataclasses import dataclass

import datapath as dp

ROLE_NONE, ROLE_EVEN, ROLE_ODD, ROLE_LONE = 0, 1, 2, 3
LANE_N = 8
PHASE_N = 3
STAGES = (1, 2, 3)
MOD_NAMES = ("qpsk", "qam16", "qam64", "qam256", "qam1024")


@dataclass
class Context:
    """What the rule reads of one RE: its job, the modulation at each tree position, its SFBC
    role, whether it is a fill RE and which positions have a non-zero converted prior."""
    job: dp.Job
    pos_mods: tuple
    role: int
    fill: bool = False
    prior_nz: tuple = (0, 0, 0, 0)

    @property
    def apr(self):
        return int(bool(getattr(self.job, "apr", False)))

    @property
    def real_apr(self):
        """Priors of an RE that the aligner took, which fill REs are not."""
        return int(self.apr and not self.fill)

    def prior_at(self, position):
        return int(self.apr and self.prior_nz[position])

    def pen_stage(self, stage):
        """Lower stage candidates whose position has a non-zero converted prior."""
        if not self.stage_active(stage):
            return 0
        return self.candidates * self.prior_at(self.job.rank - 1 - stage)

    @property
    def pass_priors(self):
        """Redetection passes that load their priors: bank A for position 3, bank B for
        positions 2, 1 and 2."""
        return 3 * bool(self.sent(3)) + 2 * bool(self.sent(2)) + bool(self.sent(1))

    @property
    def searches(self):
        """The tree search runs for every RE of rank 2 and up that is not SFBC."""
        return self.job.mode != dp.SFBC and self.job.rank >= 2

    @property
    def top_mod(self):
        return self.pos_mods[self.job.rank - 1]

    @property
    def candidates(self):
        """L total of the top modulation, the modulation that the ordering puts on top."""
        return sum(self.job.l_vector(self.top_mod))

    def lane_phases(self, lane):
        if not self.searches:
            return 0
        return sum(1 for p in range(PHASE_N) if LANE_N * p + lane < self.candidates)

    def stage_active(self, stage):
        return int(self.searches and self.job.rank - 1 >= stage)

    def sent(self, position):
        """Bits sent at a tree position, which is the flip lane count it opens."""
        job = self.job
        if not self.searches or position > job.rank - 1:
            return 0
        if job.mode == dp.MU and position != job.rank - 1:
            return 0
        return int(dp.qm(self.pos_mods[position]))

    @property
    def eight(self):
        """Antennas 4 to 7 in use, which opens the rotation unit's rot_ant_hi gates."""
        return int(self.job.ant8)

    @property
    def middle(self):
        """Antennas 2 and 3 in use, every job but a two-antenna one (rot_ant_mid)."""
        return int(not self.job.ant2)

    @property
    def combines(self):
        rank1 = self.job.mode == dp.SU and self.job.rank == 1
        return int(rank1 or self.role in (ROLE_ODD, ROLE_LONE))


def _stage_parts(group, cycles):
    return tuple((f"{group}.{k}", lambda c, k=k: cycles(c, k)) for k in STAGES)


# Open cycles per RE, summed over the gates of each part. A part is a whole group, or the
# share of it that the specification's table states on its own (a lane, stage or flip block).
PARTS = (
    ("top_search", lambda c: 5 * c.searches),
    *((f"top_lane.{l}", lambda c, l=l: 3 * c.lane_phases(l)) for l in range(LANE_N)),
    *_stage_parts("lower_slot", lambda c, k: c.stage_active(k)),
    *_stage_parts("lower_rprod", lambda c, k: 4 * c.stage_active(k)),
    *_stage_parts("lower_in", lambda c, k: c.searches * c.candidates),
    *_stage_parts("lower_pos", lambda c, k: 8 * c.candidates * c.stage_active(k)),
    *_stage_parts("lower_wait", lambda c, k: 10 * c.searches * c.candidates),
    ("chyp_obs", lambda c: 24 * c.searches),
    ("chyp_flip_shared.top", lambda c: 7 * c.searches),
    ("chyp_flip_shared.low", lambda c: 21 * c.searches),
    ("chyp_flip_lane.top", lambda c: 6 * c.sent(3)),
    ("chyp_flip_lane.low", lambda c: 6 * (c.sent(2) + c.sent(1) + c.sent(0))),
    ("chyp_redetect_a", lambda c: 24 * c.sent(3)),
    ("chyp_redetect_b", lambda c: 8 * (2 * c.sent(2) + c.sent(1))),
    ("llr_comb", lambda c: 8 * c.combines),
    ("llr_comb_scale", lambda c: 2 * (int(c.role == ROLE_ODD) + c.combines)),
    ("llr_search_scale", lambda c: 6 * c.searches),
    ("rot_ant_hi", lambda c: 7 * c.eight),
    ("rot_ant_mid", lambda c: 7 * c.middle),
    ("rot_apr", lambda c: 12 * c.apr),
    ("top_pri.entry", lambda c: c.apr * c.searches),
    ("top_pri.hold", lambda c: c.apr * c.searches),
    ("top_pen", lambda c: c.apr * c.searches * c.candidates),
    ("top_apr_out", lambda c: c.apr),
    ("sb_apr.top_entry", lambda c: c.apr),
    ("sb_apr.top_read", lambda c: c.apr),
    *((f"sb_apr.lower{k}_{use}", lambda c: c.apr) for k in STAGES for use in ("entry", "read")),
    *_stage_parts("lower_pri", lambda c, k: 3 * c.apr * c.stage_active(k)),
    *_stage_parts("lower_pen", lambda c, k: 3 * c.pen_stage(k)),
    ("chyp_obs_pen", lambda c: 0),
    ("chyp_flip_prior.top", lambda c: 3 * c.apr * c.searches),
    ("chyp_flip_prior.low", lambda c: 9 * c.apr * c.searches),
    ("chyp_flip_lane_prior.top", lambda c: 5 * c.apr * c.sent(3)),
    ("chyp_flip_lane_prior.low", lambda c: 5 * c.apr * (c.sent(2) + c.sent(1) + c.sent(0))),
    ("chyp_redetect_a_pen",
     lambda c: 3 * c.sent(3) * (c.prior_at(2) + c.prior_at(1) + c.prior_at(0))),
    ("chyp_redetect_b_pen",
     lambda c: 3 * (c.sent(2) * (c.prior_at(1) + c.prior_at(0)) + c.sent(1) * c.prior_at(0))),
    ("chyp_pass_prior", lambda c: c.apr * c.pass_priors),
    ("chyp_apr_line", lambda c: 12 * c.apr),
    ("chyp_apr_delay", lambda c: 7 * c.apr),
    ("llr_apr.in", lambda c: c.apr),
    ("llr_apr.store", lambda c: c.real_apr * (c.role == ROLE_EVEN)),
    ("llr_apr.comb", lambda c: 4 * c.apr * c.combines),
    ("llr_apr.search", lambda c: c.real_apr * c.searches),
    ("llr_search_pre", lambda c: 3 * c.searches),
)

# Gates in the search path's lanes, and the phases or passes in which each may open
LANE_GATES = {"top_lane": (24, 3), "lower_in": (24, 3), "lower_pos": (192, 3),
              "lower_wait": (240, 3), "chyp_flip_lane.top": (60, 1),
              "chyp_flip_lane.low": (60, 3), "chyp_redetect_a": (80, 3),
              "chyp_redetect_b": (80, 3)}
LANE_GROUPS = {name.split(".")[0] for name in LANE_GATES}
LANE_CYCLES = sum(gates * passes for gates, passes in LANE_GATES.values())


def sfbc_role(job, index, last):
    if job.mode != dp.SFBC:
        return ROLE_NONE
    if index % 2:
        return ROLE_ODD
    return ROLE_LONE if last else ROLE_EVEN


def open_cycles(context):
    return [int(cycles(context)) for _, cycles in PARTS]


def lane_cycles_open(context):
    return sum(n for (name, _), n in zip(PARTS, open_cycles(context))
               if name.split(".")[0] in LANE_GROUPS)


def re_class(context):
    """Label of an RE's mode, rank, top modulation and L total, for the gated share."""
    job = context.job
    if job.mode == dp.SFBC:
        label = "sfbc"
    else:
        label = ("mu" if job.mode == dp.MU else "su") + f"_r{job.rank}"
        if context.searches:
            label += f"_{MOD_NAMES[context.top_mod]}_l{context.candidates}"
    return ("x2_" if job.ant2 else "x8_" if job.ant8 else "") + label


def parts_line():
    return "parts " + " ".join(name for name, _ in PARTS)


def context_line(re, last, prior_nz=(0, 0, 0, 0)):
    """One re line of gates.txt: tag, RE, fill, mode, rank, 2x2, priors, positions with a
    non-zero converted prior (bit k for position k), wanted layer, modulation per position,
    candidate count, L total of each modulation, SFBC role, class, then the open cycles of
    every part."""
    job = re.job
    context = Context(job, tuple(re.pos_mods), sfbc_role(job, re.index, last), re.fill,
                      tuple(prior_nz))
    mods = " ".join(str(m) for m in re.pos_mods)
    totals = " ".join(str(sum(job.l_vector(m))) for m in range(dp.MOD_N))
    counts = " ".join(str(n) for n in open_cycles(context))
    nz = sum(int(bool(v)) << k for k, v in enumerate(prior_nz))
    return (f"re {job.tag:02x} {re.index} {int(re.fill)} {job.mode} {job.rank} {int(job.ant2)} "
            f"{context.apr} {nz:x} {job.wanted} {mods} {context.candidates} {totals} "
            f"{context.role} {re_class(context)} {counts}")
