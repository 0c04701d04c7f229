#!/usr/bin/env python3
"""Top-level cases with all-zero channels, written to dv/tests/cases/top/zero_*/.

A zero channel gives a zero Q, so every rotated value and every metric is zero.
Every decision is then the smallest PAM value, whose label bits are all ones, and
every metric difference is zero, so every LLR of every mode is -1 (0xff) whatever
the received samples and the noise weight. That makes exact expectations without
the reference model, for bringing up framing, flow control, latency and rate.
"""

import pathlib
import random

ROOT = pathlib.Path(__file__).resolve().parents[2] / "dv" / "tests" / "cases" / "top"

MODE_SU, MODE_MU, MODE_SFBC = 0, 1, 2
QPSK, QAM16, QAM64, QAM256, QAM1024 = 0, 1, 2, 3, 4

ID, VERSION, STATUS = 0x000, 0x004, 0x00C
DESC_CFG, DESC_SIZE, DESC_LLR, COMMIT = 0x040, 0x044, 0x048, 0x070
DESC_L = {QPSK: [0x050], QAM16: [0x054], QAM64: [0x058, 0x05C],
          QAM256: [0x060, 0x064, 0x068, 0x06C], QAM1024: list(range(0x080, 0x0A0, 4))}
ID_VALUE, VERSION_VALUE = 0x4C435731, 0x00010300

# DESC_CFG: bits 1 and 0 of each layer's modulation code from bit 16, bit 2 from bit 24
CFG_MOD, CFG_MODX = 16, 24

# Reset value of the 1024-QAM L vector
L1024_DEFAULT = (6, 6, 4, 4, 2, 2) + (0,) * 26


def l_words(entries):
    """Register words of an L vector, four 5-bit entries a register at bits [8i+4:8i]."""
    return [sum(value << (8 * i) for i, value in enumerate(entries[start:start + 4]))
            for start in range(0, len(entries), 4)]


def bits(mod):
    return 2 * (mod + 1)


class Job:
    def __init__(self, tag, res, group, mode=MODE_SU, rank=1, mods=(QPSK,) * 4,
                 wanted=0, ant2=False, ant8=False, clip=127, scale=0x100, lvec=None):
        self.tag, self.res, self.group = tag, res, group
        self.mode, self.rank, self.mods = mode, rank, list(mods)
        self.wanted, self.ant2, self.ant8 = wanted, ant2, ant8
        self.clip, self.scale = clip, scale
        self.lvec = lvec or {}

    def llrs(self):
        if self.mode == MODE_MU:
            return bits(self.mods[self.wanted])
        if self.mode == MODE_SFBC:
            return bits(self.mods[0])
        return sum(bits(m) for m in self.mods[:self.rank])

    def regs(self):
        cfg = (self.mode | (self.rank - 1) << 2 | int(self.ant2) << 4 | int(self.ant8) << 5
               | self.wanted << 6 | self.tag << 8)
        for layer, mod in enumerate(self.mods):
            cfg |= (mod & 3) << (CFG_MOD + 2 * layer) | (mod >> 2) << (CFG_MODX + layer)
        lines = [(DESC_CFG, cfg), (DESC_SIZE, self.res | self.group << 16),
                 (DESC_LLR, self.scale | self.clip << 16)]
        for mod, entries in self.lvec.items():
            for index, addr in enumerate(DESC_L[mod]):
                word = 0
                for i, value in enumerate(entries[4 * index:4 * index + 4]):
                    word |= value << (8 * i)
                lines.append((addr, word))
        lines.append((COMMIT, 1))
        return [f"{addr:03x} {data:08x} 0" for addr, data in lines]

    def rx(self, rng):
        """One beat per RE, or two at eight antennas with the half flag on the second."""
        halves = 2 if self.ant8 else 1
        out = []
        for re in range(self.res):
            for half in range(halves):
                data = rng.getrandbits(128)
                user = (self.tag << 1 | 1) if re == 0 and half == 0 else half << 1
                last = re == self.res - 1 and half == halves - 1
                out.append(f"{data:032x} {user:03x} {int(last)}")
        return out

    def ch(self, rng):
        groups = -(-self.res // self.group)
        out = []
        for g in range(groups):
            end = int(g == groups - 1) << 1
            nvi = (0x8000 | rng.getrandbits(15)) | rng.randrange(4, 30) << 16
            words = (0, 0, 0, 0, nvi) if self.ant8 else (0, 0, nvi)
            for beat, data in enumerate(words):
                user = end | ((self.tag << 2 | 1) if g == 0 and beat == 0 else 0)
                out.append(f"{data:064x} {user:03x} {int(beat == len(words) - 1)}")
        return out

    def expected(self):
        n = self.llrs()
        out = []
        for re in range(self.res):
            sizes = [min(16, n - start) for start in range(0, n, 16)]
            for index, size in enumerate(sizes):
                data = int("ff" * size, 16)
                keep = (1 << size) - 1
                eog = index == len(sizes) - 1
                user = self.tag | re << 8 | int(eog) << 24
                out.append(f"{data:032x} {keep:04x} {user:07x} "
                           f"{int(eog and re == self.res - 1)}")
        return out


def refused_commits():
    """Descriptors that fail the commit check, each followed by its repair."""
    good_cfg = 0x00005104
    bad = [
        [(DESC_CFG, good_cfg | 3)],
        [(DESC_SIZE, 0x00060000)],
        [(DESC_SIZE, 0x0000000c)],
        [(DESC_LLR, 0x00000100)],
        [(DESC_CFG, 0x0000510c | 1 << 4)],
        [(DESC_CFG, 0x00005101)],
        [(DESC_CFG, 0x00005145 | 2 << 6)],
        [(DESC_CFG, 0x00005102)],
        [(DESC_CFG, 0x00005106), (DESC_SIZE, 0x0003000c)],
        [(DESC_CFG, 0x00005106), (DESC_SIZE, 0x0006000b)],
        [(0x050, 0x00000203)],
        [(0x058, 0x08080808)],
        [(0x054, 0x04040400)],
    ]
    repair = [(DESC_CFG, good_cfg), (DESC_SIZE, 0x0006000c), (DESC_LLR, 0x007f0100),
              (0x050, 0x00000202), (0x054, 0x04040404), (0x058, 0x03030505)]
    lines = [f"read {ID:03x} {ID_VALUE:08x} ffffffff",
             f"read {VERSION:03x} {VERSION_VALUE:08x} ffffffff"]
    for writes in bad:
        lines += [f"{addr:03x} {data:08x} 0" for addr, data in writes]
        lines.append(f"{COMMIT:03x} 00000001 2")
        lines += [f"{addr:03x} {data:08x} 0" for addr, data in repair]
    lines.append(f"read {STATUS:03x} 00000000 00000001")
    return lines


def refused_qam1024_commits():
    """The 1024-QAM commit checks: codes 5 to 7 on any layer and the fifth L vector."""
    good_cfg = 0x01005104  # rank 2, tag 0x51, 1024-QAM on layer 0 and QPSK on layer 1
    l1024 = DESC_L[QAM1024]
    reset = l_words(L1024_DEFAULT)
    bad = [
        [(DESC_CFG, good_cfg | 1 << (CFG_MOD + 6) | 1 << (CFG_MODX + 3))],  # code 5, unused layer
        [(DESC_CFG, 0x00025104 | 1 << (CFG_MODX + 0))],                   # code 6 on layer 0
        [(DESC_CFG, good_cfg | 3 << (CFG_MOD + 2) | 1 << (CFG_MODX + 1))],  # code 7 on layer 1
        [(l1024[0], 0x06060606), (l1024[1], 0x00000001)],                 # sum 25
        [(l1024[0], reset[0] & ~0x1f)],                                   # entry 0 zero
        [(l1024[7], 0x1f000000)],                                         # entry 31 is 31
    ]
    repair = [(DESC_CFG, good_cfg), (l1024[0], reset[0]), (l1024[1], reset[1]),
              (l1024[7], reset[7])]
    lines = [f"read {VERSION:03x} {VERSION_VALUE:08x} ffffffff"]
    lines += [f"read {addr:03x} {word:08x} ffffffff" for addr, word in zip(l1024, reset)]
    for writes in bad:
        lines += [f"{addr:03x} {data:08x} 0" for addr, data in writes]
        lines.append(f"{COMMIT:03x} 00000001 2")
        lines += [f"{addr:03x} {data:08x} 0" for addr, data in repair]
    # a 1024-QAM layer read back through MOD and MODX, then a vector of 24 over many entries
    lines += [f"read {DESC_CFG:03x} {good_cfg:08x} ffffffff",
              f"{l1024[0]:03x} 01010101 0", f"{l1024[1]:03x} 00000000 0",
              f"{l1024[5]:03x} 01010101 0",
              f"{l1024[6]:03x} 04040404 0", f"read {l1024[6]:03x} 04040404 ffffffff",
              f"read {STATUS:03x} 00000000 00000001"]
    return lines


def write(name, jobs, meta, seed, regs_before=()):
    rng = random.Random(seed)
    folder = ROOT / name
    folder.mkdir(parents=True, exist_ok=True)
    header = f"# generated by python3 dv/top/zero_cases.py (seed {seed}), all-zero channels"
    regs, rx, ch, expected = [header] + list(regs_before), [header], [header], [header]
    for index, job in enumerate(jobs):
        if index > 0:
            regs.append("wait_shadow")
        regs += job.regs()
        rx += job.rx(rng)
        ch += job.ch(rng)
        expected += job.expected()
    files = {"regs.txt": regs, "rx.txt": rx, "ch.txt": ch, "expected.txt": expected,
             "meta.txt": [header] + [f"{key}={value}" for key, value in meta.items()]}
    for file, lines in files.items():
        (folder / file).write_text("\n".join(lines) + "\n")


def main():
    full_rate_l64 = {QAM64: [6, 6, 4, 4, 2, 2, 0, 0]}
    write("zero_r1_qpsk", [Job(0x11, 8, 4)],
          {"rx_valid": 70, "ch_valid": 70, "llr_ready": 70}, 1)
    write("zero_r1_qpsk_lat", [Job(0x12, 24, 6)],
          {"measure": "lat"}, 2)
    write("zero_r4_qam64", [Job(0x22, 96, 6, rank=4, mods=(QAM64,) * 4)],
          {"rx_valid": 80, "ch_valid": 80, "llr_ready": 60, "llr_stall": 500}, 3)
    write("zero_rate", [Job(0x33, 240, 6, rank=4, mods=(QAM64,) * 4, lvec=full_rate_l64)],
          {"measure": "lat,rate,chlat"}, 4)
    write("zero_qr", [Job(0x44, 48, 1, rank=2, mods=(QAM16,) * 4)],
          {"measure": "lat,qr"}, 5)
    write("zero_sfbc_lat", [Job(0x55, 24, 4, mode=MODE_SFBC, rank=2, mods=(QAM16,) * 4)],
          {"rx_valid": 50, "ch_valid": 80, "measure": "lat"}, 6)
    mixed = [
        Job(0x60, 12, 6),
        Job(0x61, 12, 4, rank=2, mods=(QAM16, QAM64, QPSK, QPSK)),
        Job(0x62, 12, 3, rank=3, mods=(QAM64, QAM16, QAM256, QPSK), clip=40),
        Job(0x63, 12, 12, rank=4, mods=(QAM256,) * 4),
        Job(0x64, 12, 6, mode=MODE_MU, rank=3, wanted=2, mods=(QPSK, QAM16, QAM64, QPSK)),
        Job(0x65, 12, 2, mode=MODE_SFBC, rank=2, mods=(QAM64,) * 4),
        Job(0x66, 12, 6, rank=2, ant2=True, mods=(QAM256, QAM256, QPSK, QPSK)),
        Job(0x67, 12, 5, rank=4, mods=(QPSK, QAM16, QAM64, QAM256), clip=9),
    ]
    full_rate = [
        Job(0x70, 12, 6),
        Job(0x71, 12, 6, rank=2, mods=(QAM16, QAM64, QPSK, QPSK)),
        Job(0x72, 12, 6, rank=3, mods=(QAM64, QAM16, QAM256, QPSK)),
        Job(0x73, 12, 6, rank=4, mods=(QAM256,) * 4),
        Job(0x74, 12, 6, mode=MODE_MU, rank=4, wanted=1, mods=(QPSK, QAM16, QAM64, QPSK)),
        Job(0x75, 12, 6, mode=MODE_SFBC, rank=2, mods=(QAM64,) * 4),
        Job(0x76, 12, 6, rank=2, ant2=True, mods=(QAM256, QAM256, QPSK, QPSK)),
        Job(0x77, 12, 6, rank=4, mods=(QPSK, QAM16, QAM64, QAM256)),
    ]
    write("zero_jobs_rate", full_rate, {"measure": "lat,rate"}, 8)
    write("zero_desc_error", [Job(0x51, 12, 6, rank=2, mods=(QAM16,) * 4)],
          {"rx_valid": 80, "ch_valid": 80, "llr_ready": 80, "err_status": "001"}, 9,
          refused_commits())
    write("zero_jobs", mixed,
          {"rx_valid": 90, "ch_valid": 90, "llr_ready": 70, "llr_stall": 400}, 7)
    write("q1024_desc_error", [Job(0x51, 12, 6, rank=2, mods=(QAM1024, QPSK, QPSK, QPSK))],
          {"rx_valid": 80, "ch_valid": 80, "llr_ready": 80, "err_status": "001"}, 10,
          refused_qam1024_commits())

    # Eight antennas: full rate in one long job and in back-to-back 12-RE jobs, and jobs that
    # change their antenna count under random flow
    write("zero_a8_rate", [Job(0x38, 240, 6, rank=4, mods=(QAM64,) * 4, ant8=True,
                               lvec=full_rate_l64)],
          {"measure": "lat,rate,chlat"}, 11)
    a8_full_rate = [
        Job(0x80, 12, 6, ant8=True),
        Job(0x81, 12, 6, rank=2, ant8=True, mods=(QAM16, QAM64, QPSK, QPSK)),
        Job(0x82, 12, 6, rank=3, ant8=True, mods=(QAM64, QAM16, QAM256, QPSK)),
        Job(0x83, 12, 6, rank=4, ant8=True, mods=(QAM256,) * 4),
        Job(0x84, 12, 6, mode=MODE_MU, rank=4, wanted=1, ant8=True,
            mods=(QPSK, QAM16, QAM64, QPSK)),
        Job(0x85, 12, 6, mode=MODE_SFBC, rank=2, ant8=True, mods=(QAM64,) * 4),
        Job(0x86, 12, 6, rank=4, ant8=True, mods=(QAM1024,) * 4),
        Job(0x87, 12, 6, rank=4, ant8=True, mods=(QPSK, QAM16, QAM64, QAM256)),
    ]
    write("zero_a8_jobs_rate", a8_full_rate, {"measure": "lat,rate"}, 12)
    changes = [
        Job(0x90, 12, 6, rank=4, ant8=True, mods=(QAM16,) * 4),
        Job(0x91, 12, 4, rank=4, mods=(QAM16,) * 4),
        Job(0x92, 12, 6, rank=2, ant2=True, mods=(QAM64, QAM64, QPSK, QPSK)),
        Job(0x93, 12, 4, mode=MODE_SFBC, rank=2, ant8=True, mods=(QAM256,) * 4),
        Job(0x94, 13, 2, mode=MODE_MU, rank=2, wanted=1, ant2=True,
            mods=(QAM16, QAM1024, QPSK, QPSK)),
        Job(0x95, 7, 7, rank=1, ant8=True, mods=(QAM1024,) * 4),
        Job(0x96, 12, 6, mode=MODE_SFBC, rank=2, mods=(QAM16,) * 4),
        Job(0x97, 12, 1, mode=MODE_MU, rank=3, wanted=0, ant8=True,
            mods=(QAM64, QPSK, QAM16, QPSK)),
    ]
    write("zero_a8_changes", changes,
          {"rx_valid": 80, "ch_valid": 80, "llr_ready": 70, "llr_stall": 300}, 13)

    # The output lag count: one long job of one-, two- and three-beat groups each, under the
    # same fixed pattern of refused beats
    for beats, tag, rank, mod in ((1, 0xb1, 2, QAM256), (2, 0xb2, 4, QAM64),
                                  (3, 0xb3, 4, QAM1024)):
        write(f"zero_lag_b{beats}", [Job(tag, 600, 6, rank=rank, mods=(mod,) * 4)],
              {"llr_pattern": 7, "measure": "schedule", "rate_tag": f"{tag:02x}"}, 14)


if __name__ == "__main__":
    main()
