"""Descriptor register images of doc/interface.rst, to and from a job."""

import datapath as dp

DESC_CFG, DESC_SIZE, DESC_LLR, COMMIT = 0x040, 0x044, 0x048, 0x070
DESC_L = {dp.QPSK: (0x050,), dp.QAM16: (0x054,), dp.QAM64: (0x058, 0x05C),
          dp.QAM256: (0x060, 0x064, 0x068, 0x06C),
          dp.QAM1024: tuple(range(0x080, 0x0A0, 4))}

# DESC_CFG fields
CFG_MOD = 16
CFG_MODX = 24
CFG_APR = 28
L_ENTRY_MASK = 0x1F


def register_words(job):
    """Every descriptor register of a job, in write order."""
    cfg = (job.mode | (job.rank - 1) << 2 | int(job.ant2) << 4 | int(job.ant8) << 5
           | job.wanted << 6 | job.tag << 8 | int(job.apr) << CFG_APR)
    for layer, mod in enumerate(job.mods):
        cfg |= (mod & 3) << (CFG_MOD + 2 * layer) | (mod >> 2) << (CFG_MODX + layer)
    words = {DESC_CFG: cfg, DESC_SIZE: job.re_count | job.group_size << 16,
             DESC_LLR: job.llr_scale | job.llr_clip << 16}
    for mod, addrs in DESC_L.items():
        for index, addr in enumerate(addrs):
            word = 0
            for i, value in enumerate(job.l_vector(mod)[4 * index:4 * index + 4]):
                word |= value << (8 * i)
            words[addr] = word
    return words


def job_from_words(words):
    """The job that a commit of these register values starts."""
    cfg = words[DESC_CFG]
    size = words[DESC_SIZE]
    llr = words[DESC_LLR]
    lvec = {}
    for mod, addrs in DESC_L.items():
        entries = []
        for addr in addrs:
            entries += [(words[addr] >> (8 * i)) & L_ENTRY_MASK for i in range(4)]
        lvec[mod] = tuple(entries[:len(dp.DEFAULT_L[mod])])
    mods = tuple((cfg >> (CFG_MOD + 2 * l)) & 3 | ((cfg >> (CFG_MODX + l)) & 1) << 2
                 for l in range(4))
    return dp.Job(mode=cfg & 3, rank=((cfg >> 2) & 3) + 1, mods=mods,
                  ant2=bool(cfg >> 4 & 1), ant8=bool(cfg >> 5 & 1), wanted=(cfg >> 6) & 3, tag=(cfg >> 8) & 0xFF,
                  re_count=size & 0xFFFF, group_size=(size >> 16) & 0xFF,
                  llr_scale=llr & 0xFFFF, llr_clip=(llr >> 16) & 0x7F, lvec=lvec,
                  apr=bool(cfg >> CFG_APR & 1))
