"""Packed SystemVerilog structs of rtl/lcw_pkg.sv as hex, MSB first."""

import pathlib
import re

import numpy as np

import datapath as dp

LVAL_BITS = 5
MOD_BITS = 3
SYM_BITS = 6
MET_BITS = 28
R_BITS = dp.R_BITS
PRIOR_BITS = 8
PEN_BITS = 14
LLR_N = 40
LVEC_LEN = {dp.QPSK: 2, dp.QAM16: 4, dp.QAM64: 8, dp.QAM256: 16, dp.QAM1024: 32}


def _ctx_bits():
    """CTX_W of the package, $clog2(CTX_N), so that the tag follows the context count."""
    text = (pathlib.Path(__file__).resolve().parents[2] / "rtl" / "lcw_pkg.sv").read_text()
    count = int(re.search(r"localparam int unsigned CTX_N = (\d+);", text).group(1))
    return (count - 1).bit_length()


CTX_BITS = _ctx_bits()

# The 1.1 layout has four antennas and no ant8 bit, and 1.2 no apr bit. The
# four-antenna QR cases keep the 1.1 descriptor, so it is kept beside the current one.
LAYOUT_11 = "1.1"
LAYOUT_12 = "1.2"
LAYOUT_13 = "1.3"


class Bits:
    """Packed value built field by field from the most significant end."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def put(self, value, width):
        self.value = (self.value << width) | (int(value) & ((1 << width) - 1))
        self.width += width
        return self

    def array(self, values, width):
        # a packed array [N-1:0] puts its highest index first
        for value in reversed(list(np.ravel(values))):
            self.put(value, width)
        return self

    def hex(self):
        return f"{self.value:0{(self.width + 3) // 4}x}"


def put_nested(bits, values, width):
    """Packed multi-dimensional array, every index from its highest value down."""
    arr = np.asarray(values)
    if arr.ndim == 1:
        return bits.array(arr, width)
    for index in range(arr.shape[0] - 1, -1, -1):
        put_nested(bits, arr[index], width)
    return bits


def desc(job, layout=LAYOUT_11):
    bits = Bits()
    if layout == LAYOUT_13:
        bits.put(job.apr, 1)
    bits.put(job.mode, 2).put(job.rank - 1, 2).put(job.ant2, 1)
    if layout in (LAYOUT_12, LAYOUT_13):
        bits.put(job.ant8, 1)
    bits.put(job.wanted, 2)
    bits.array(job.mods, MOD_BITS)
    bits.put(job.tag, 8).put(job.re_count, 16).put(job.group_size, 8)
    bits.put(job.llr_scale, 16).put(job.llr_clip, 7)
    for mod in range(dp.MOD_N - 1, -1, -1):
        bits.array(job.lvec[mod], LVAL_BITS)
    return bits


def grp(h, nvi_m, nvi_e, ctx, err):
    """h is [layer][antenna][part], eight antennas in the 1.2 layout."""
    bits = Bits()
    put_nested(bits, h, 16)
    return bits.put(nvi_m, 16).put(nvi_e, 6).put(ctx, CTX_BITS).put(err, 1)


def rec(record, index, ctx, err, job=None):
    """lcw_rec_t, with the antenna flags on top when the job is given."""
    bits = Bits()
    if job is not None:
        assert record.q.shape[2] == dp.ANT_N
        bits.put(job.ant2, 1).put(job.ant8, 1)
    put_nested(bits, record.q[index], 16)
    bits.array(record.r_diag[index], R_BITS)
    put_nested(bits, record.r_off[index], R_BITS)
    bits.array(record.layer[index], 2)
    bits.array(record.mods[index], MOD_BITS)
    bits.put(record.gsh[index], 5).put(record.pshift[index], 5)
    bits.put(record.wy[index], 16).put(record.wsh[index], 5)
    bits.put(record.nvi_m[index], 16).put(record.nvi_e[index], 6)
    return bits.put(ctx, CTX_BITS).put(err, 1)


def sideband(sb, index):
    bits = Bits()
    put_nested(bits, sb.z[index], dp.Z_BITS)
    bits.array(sb.r_diag[index], R_BITS)
    put_nested(bits, sb.r_off[index], R_BITS)
    bits.array(sb.layer[index], 2)
    bits.array(sb.mods[index], MOD_BITS)
    bits.put(sb.gsh[index], 5).put(sb.pshift[index], 5)
    return bits.put(sb.nvi_m[index], 16).put(sb.nvi_e[index], 6)


def apr(sb, index):
    """lcw_apr_t of one RE: nz, neg and pen per position and bit."""
    bits = Bits()
    put_nested(bits, sb.apr_nz[index], 1)
    put_nested(bits, sb.apr_neg[index], 1)
    return put_nested(bits, sb.apr_pen[index], PEN_BITS)


def apr_grp(prior):
    """lcw_apr_grp_t of one RE's prior bytes in LLR group order, zero past the group."""
    values = np.zeros(LLR_N, dtype=np.int64)
    values[:len(prior)] = prior
    return Bits().array(values, PRIOR_BITS)


def lanes(paths, index):
    """24 lcw_lane_t, slot 23 first."""
    bits = Bits()
    for slot in range(dp.SLOT_N - 1, -1, -1):
        valid = bool(paths.valid[index, slot])
        bits.put(valid, 1)
        put_nested(bits, paths.sym[index, slot] if valid else np.zeros((4, 2), int), SYM_BITS)
        bits.put(paths.metric[index, slot] if valid else 0, MET_BITS)
    return bits


def soft(result, index):
    bits = Bits()
    put_nested(bits, result.valid[index], 1)
    put_nested(bits, result.dec[index], 1)
    put_nested(bits, result.delta[index], MET_BITS)
    return bits
