"""Clock gate table and gating rule of doc/design.rst, as open cycles per RE and gate."""

from dataclasses import dataclass

import datapath as dp

LANE_N = 8
PHASE_N = 3
OFS_TOP = 13
OFS_LOWER = (27, 39, 51)
COUNT_DIGITS = "0123456789abcdefghijklmnopqrstuvwxyz"


@dataclass
class Gate:
    name: str
    group: str
    path: str
    offsets: tuple
    lane: bool
    rule: object


def phases(offset):
    return tuple(offset + p for p in range(PHASE_N))


def searching(re):
    """The tree search runs for single-user and multi-user REs of rank 2 and up."""
    return re.job.mode in (dp.SU, dp.MU) and re.job.rank >= 2


def top_mod(re):
    return re.pos_mods[re.job.rank - 1]


def l_total(re):
    return sum(re.job.lvec[top_mod(re)])


def lane_phases(re, lane):
    """Phases in which a lane carries a slot of the top modulation's slot map."""
    if not searching(re):
        return 0
    return sum(1 for p in range(PHASE_N) if LANE_N * p + lane < l_total(re))


def lower_lane(stage):
    def rule(re, lane):
        if stage > re.job.rank - 1:
            return 0
        return lane_phases(re, lane)
    return rule


def _lane_gates(group, path, offset, rule):
    return [Gate(f"{group}{lane}", group, path.format(lane=lane), phases(offset), True,
                 lambda re, lane=lane: rule(re, lane)) for lane in range(LANE_N)]


def gates():
    table = _lane_gates("top_lane", "u_top.g_lane[{lane}].u_gate", OFS_TOP, lane_phases)
    for stage, offset in enumerate(OFS_LOWER, start=1):
        table += _lane_gates(f"low{stage}_lane", f"u_low{stage}.g_lane[{{lane}}].u_gate", offset,
                             lower_lane(stage))
    return table


GATES = gates()


def re_class(re):
    """Label of an RE's mode, rank and L total, for the gated share."""
    job = re.job
    if job.mode == dp.SFBC:
        label = "sfbc"
    else:
        label = ("mu" if job.mode == dp.MU else "su") + f"_r{job.rank}"
        if searching(re):
            label += f"_l{l_total(re)}"
    return ("x2_" if job.ant2 else "") + label


def counts(re):
    """Open cycles of every gate for one RE, one digit each."""
    digits = []
    for gate in GATES:
        value = gate.rule(re)
        if not 0 <= value <= len(gate.offsets):
            raise ValueError(f"{gate.name}: {value} open cycles in a window of {len(gate.offsets)}")
        digits.append(COUNT_DIGITS[value])
    return "".join(digits)
