"""Per-RE context of the clock-gating rule in doc/design.rst, as the model sees each RE."""

import datapath as dp

ROLE_NONE, ROLE_EVEN, ROLE_ODD, ROLE_LONE = 0, 1, 2, 3


def searching(job):
    """The tree search runs for every RE of rank 2 and up that is not SFBC."""
    return job.mode != dp.SFBC and job.rank >= 2


def candidates(job, pos_mods):
    """L total of the top modulation, the modulation that the ordering puts on top."""
    return sum(job.lvec[pos_mods[job.rank - 1]])


def sfbc_role(job, index, last):
    if job.mode != dp.SFBC:
        return ROLE_NONE
    if index % 2:
        return ROLE_ODD
    return ROLE_LONE if last else ROLE_EVEN


def re_class(job, pos_mods):
    """Label of an RE's mode, rank and L total, for the gated share."""
    if job.mode == dp.SFBC:
        label = "sfbc"
    else:
        label = ("mu" if job.mode == dp.MU else "su") + f"_r{job.rank}"
        if searching(job):
            label += f"_l{candidates(job, pos_mods)}"
    return ("x2_" if job.ant2 else "") + label


def context_line(re, last):
    """One re line of gates.txt: tag, RE, fill, mode, rank, 2x2, modulation per position,
    candidate count, L total of each modulation, SFBC role and class."""
    job = re.job
    mods = " ".join(str(m) for m in re.pos_mods)
    totals = " ".join(str(sum(job.lvec[m])) for m in range(4))
    return (f"re {job.tag:02x} {re.index} {int(re.fill)} {job.mode} {job.rank} {int(job.ant2)} "
            f"{mods} {candidates(job, re.pos_mods)} {totals} {sfbc_role(job, re.index, last)} "
            f"{re_class(job, re.pos_mods)}")
