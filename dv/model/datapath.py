"""Detection datapath of doc/detection.rst on batches of REs, for FIXED or REAL arithmetic."""

from dataclasses import dataclass, field

import numpy as np

import arith as arith_mod
import constellation as cst

SU, MU, SFBC = 0, 1, 2
QPSK, QAM16, QAM64, QAM256, QAM1024 = 0, 1, 2, 3, 4
MOD_N = 5
POS_N = 4
ANT_N = 8
BEAT_ANT_N = 4
SLOT_N = 24
BIT_N = 10
Z_BITS = 23
Q_BITS = 16
R_BITS = 17
C_BITS = 16
CSCALE = (46341, 20724, 10112, 5026, 2510)

# The group shift leaves the scaled channel's parts below 2^(SCALED_MSB + 1)
SCALED_MSB = 12
GSH_MAX = 20
COL_SHIFT_MAX = 7
# R carries one fraction bit more than the group's common scale of A
R_FRACTION = 1
OFF_PAIRS = ((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3))
OFF_INDEX = {pair: index for index, pair in enumerate(OFF_PAIRS)}

DEFAULT_L = {
    QPSK: (2, 2),
    QAM16: (4, 4, 4, 4),
    QAM64: (5, 5, 3, 3, 2, 2, 0, 0),
    QAM256: (6, 5, 4, 3, 3, 2, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0),
    QAM1024: (6, 6, 4, 4, 2, 2) + (0,) * 26,
}


def dim_bits(mod):
    return np.asarray(mod) + 1


def qm(mod):
    return 2 * (np.asarray(mod) + 1)


@dataclass
class Job:
    mode: int = SU
    rank: int = 1
    mods: tuple = (QPSK, QPSK, QPSK, QPSK)
    ant2: bool = False
    ant8: bool = False
    wanted: int = 0
    tag: int = 0
    re_count: int = 1
    group_size: int = 1
    llr_scale: int = 0x100
    llr_clip: int = 127
    apr: bool = False
    lvec: dict = field(default_factory=lambda: dict(DEFAULT_L))

    def __post_init__(self):
        # callers written for four modulations leave out the 1024-QAM vector
        self.lvec = {**DEFAULT_L, **self.lvec}

    def l_vector(self, mod):
        return self.lvec.get(mod, DEFAULT_L[mod])

    @property
    def antennas(self):
        return 2 if self.ant2 else 8 if self.ant8 else 4

    @property
    def layers(self):
        """Columns the QR works on."""
        return 2 if self.mode == SFBC else self.rank

    def group_count(self):
        return -(-self.re_count // self.group_size)

    def layer_mod(self, layer):
        return self.mods[0] if self.mode == SFBC else self.mods[layer]

    def full_expansion(self):
        return self.mode == SU and all(
            sum(self.l_vector(self.mods[l])) == (2 << self.mods[l]) ** 2 for l in range(self.rank))

    def llr_count(self):
        if self.mode == MU:
            return int(qm(self.mods[self.wanted]))
        if self.mode == SFBC:
            return int(qm(self.mods[0]))
        return int(sum(qm(self.mods[l]) for l in range(self.rank)))


# Arrays carry the batch on axis 0 and complex parts (real, imaginary) last.
# Channels are indexed [layer][antenna] as in lcw_grp_t. The antenna axis is as
# long as the caller's data, four for work written before eight-antenna jobs.


@dataclass
class Record:
    q: np.ndarray       # (B, position, antenna, 2)
    r_diag: np.ndarray  # (B, position)
    r_off: np.ndarray   # (B, 6, 2), OFF_PAIRS order
    layer: np.ndarray   # (B, position)
    mods: np.ndarray    # (B, position)
    gsh: np.ndarray     # (B,)
    nvi_m: np.ndarray   # (B,)
    nvi_e: np.ndarray   # (B,)
    pshift: np.ndarray  # (B,) PED shift s
    wy: np.ndarray      # (B,) prior conversion weight Y 2^-u
    wsh: np.ndarray     # (B,) u


@dataclass
class Sideband:
    z: np.ndarray       # (B, position, 2)
    r_diag: np.ndarray
    r_off: np.ndarray
    layer: np.ndarray
    mods: np.ndarray
    gsh: np.ndarray
    nvi_m: np.ndarray
    nvi_e: np.ndarray
    pshift: np.ndarray = None
    # converted priors in position order as lcw_apr_t, all zero without priors
    apr_nz: np.ndarray = None   # (B, position, bit)
    apr_neg: np.ndarray = None  # (B, position, bit)
    apr_pen: np.ndarray = None  # (B, position, bit)

    def __post_init__(self):
        shape = np.shape(self.gsh) + (POS_N, BIT_N)
        if self.apr_nz is None:
            self.apr_nz = np.zeros(shape, dtype=np.int64)
            self.apr_neg = np.zeros(shape, dtype=np.int64)
            self.apr_pen = np.zeros(shape, dtype=np.asarray(self.z).dtype)

    def take(self, index):
        return Sideband(*(getattr(self, f)[index] for f in self.__dataclass_fields__))

    def has_priors(self):
        return bool(np.any(self.apr_nz))

    def without_priors(self):
        """A copy whose priors are zero, as for a fill RE or a group the aligner replaced."""
        out = self.take(np.arange(len(self.gsh)))
        out.apr_nz = np.zeros_like(self.apr_nz)
        out.apr_neg = np.zeros_like(self.apr_neg)
        out.apr_pen = np.zeros_like(self.apr_pen)
        return out

    def shift(self, ndim):
        """PED shift shaped to broadcast against (B, ...) of ndim axes."""
        return np.asarray(self.pshift).reshape((-1,) + (1,) * (ndim - 1))

    def penalty(self, k, d, values):
        """pen_k,d of PAM values (B, ...) at position k and dimension d."""
        nb = dim_bits(self.mods[:, k]).reshape((-1,) + (1,) * (values.ndim - 1))
        labels = cst.LABELS[nb, cst.level_index(values, nb)]
        extra = (slice(None),) + (None,) * (values.ndim - 1)
        neg = self.apr_neg[:, k, d::2][extra]
        pen = self.apr_pen[:, k, d::2][extra]
        used = np.arange(cst.MAX_DIM_BITS) < nb[..., None]
        return np.sum(np.where((labels != neg) & used, pen, 0), axis=-1)


# channel scaling and QR


def _odd_grid_channel(job, h, arith):
    """A' = H C over the active columns, zero elsewhere and on unused antennas."""
    h = np.array(h, dtype=arith.dtype)
    h[:, :, job.antennas:] = 0
    scale = np.array([CSCALE[job.layer_mod(l)] if l < job.layers else 0
                      for l in range(POS_N)], dtype=arith.dtype)
    return h * scale[None, :, None, None]


def _shift_of(largest):
    return np.where(largest > 0, np.clip(_msb_any(largest) - SCALED_MSB, 1, GSH_MAX), 1)


def channel_shifts(scaled):
    """Group shift g (B,) and column shifts d (B, layer) of A'."""
    magnitude = np.abs(scaled).reshape(len(scaled), POS_N, -1)
    g = _shift_of(np.max(magnitude, axis=(1, 2)))
    column = np.max(magnitude, axis=2)
    g_col = np.where(column > 0, _shift_of(column), g[:, None])
    return g, np.minimum(COL_SHIFT_MAX, g[:, None] - g_col)


def scale_channel(job, h, arith):
    """A = rnd(A', g - d_l), the group shift g and the column shifts d_l."""
    scaled = _odd_grid_channel(job, h, arith)
    g, d = channel_shifts(scaled)
    return arith.rnd(scaled, (g[:, None] - d)[:, :, None, None]), g, d


def common_channel(job, h, arith):
    """rnd(A', g), every column in the group's common scale."""
    scaled = _odd_grid_channel(job, h, arith)
    g, _ = channel_shifts(scaled)
    return arith.rnd(scaled, g[:, None, None, None])


def _msb_any(x):
    _, exponent = np.frexp(np.where(x > 0, np.floor(x), 1).astype(np.float64))
    return (exponent - 1).astype(np.int64)


def _norms(arith, cols):
    return np.sum(cols[..., 0] * cols[..., 0] + cols[..., 1] * cols[..., 1], axis=2)


def _common_norms(arith, cols, shift):
    """Column norms in the common scale, n_l >> 2 d_l, as the ordering compares them."""
    return arith.shr(_norms(arith, cols), 2 * shift).astype(np.float64)


def _mgs(arith, cols, count, sort, shift, reserved=None):
    """Modified Gram-Schmidt over columns 0 ... count-1 of cols (B, column, antenna, 2).

    shift holds each column's d (B, column). Returns the column placed at each
    step, Q (B, step, antenna, 2), R(k,k), the R entries of every column at
    every step (B, step, column, 2) and the update coefficients c in the same
    shape.
    """
    batch = cols.shape[0]
    rows = np.arange(batch)
    cols = cols.copy()
    index = np.arange(POS_N)[None, :]
    active = np.broadcast_to(index < count, (batch, POS_N))
    placed = np.zeros((batch, POS_N), dtype=bool)
    order = np.zeros((batch, POS_N), dtype=np.int64)
    q = arith.zeros((batch, POS_N, cols.shape[2], 2))
    diag = arith.zeros((batch, POS_N))
    coef = arith.zeros((batch, POS_N, POS_N, 2))
    update_coef = arith.zeros((batch, POS_N, POS_N, 2))

    for k in range(count):
        norms = _common_norms(arith, cols, shift)
        if not sort:
            chosen = np.full(batch, k)
        elif reserved is not None and k == count - 1:
            chosen = reserved
        else:
            candidate = active & ~placed
            if reserved is not None:
                candidate &= index != reserved[:, None]
            chosen = np.argmin(np.where(candidate, norms, np.inf), axis=1)

        v = cols[rows, chosen]
        n = _norms(arith, v[:, None])[:, 0]
        y, e = arith.isqrt(n)
        qk = arith.sat(arith.rnd(v * y[:, None, None], e[:, None, None]), Q_BITS)

        # projections of every column, conj(q) w summed over antennas
        qr_, qi = qk[:, None, :, 0], qk[:, None, :, 1]
        wr, wi = cols[..., 0], cols[..., 1]
        rho = np.stack([np.sum(qr_ * wr + qi * wi, axis=2),
                        np.sum(qr_ * wi - qi * wr, axis=2)], axis=-1)
        r = arith.sat(arith.rnd(rho, 15 - R_FRACTION + shift[:, :, None]), R_BITS)
        c = arith.sat(arith.rnd(rho, 15), C_BITS)
        diag[:, k] = r[rows, chosen, 0]
        coef[:, k] = r
        update_coef[:, k] = c

        # update the columns still to be placed, each in its own scale
        update = active & ~placed & (index != chosen[:, None])
        cr, ci = c[:, :, None, 0], c[:, :, None, 1]
        prod = np.stack([qr_ * cr - qi * ci, qr_ * ci + qi * cr], axis=-1)
        new = arith.sat(cols - arith.rnd(prod, 15), Q_BITS)
        cols = np.where(update[:, :, None, None], new, cols)

        placed[rows, chosen] = True
        order[:, k] = chosen
        q[:, k] = qk
    return order, q, diag, coef, update_coef


def factorize(job, h, nvi_m, nvi_e, arith):
    """Factorization record of each channel group, h (B, layer, antenna, 2)."""
    batch = h.shape[0]
    rows = np.arange(batch)
    a, g, shift = scale_channel(job, h, arith)
    r_off = arith.zeros((batch, len(OFF_PAIRS), 2))
    layer = np.tile(np.arange(POS_N), (batch, 1))
    mods = np.tile(np.array(job.mods), (batch, 1))

    if job.mode == SFBC:
        order, q, diag, coef, _ = _mgs(arith, a, 2, False, shift)
        swap = [1, 0, 2, 3]
        _, q_odd, diag_odd, coef_odd, _ = _mgs(arith, a[:, swap], 2, False, shift[:, swap])
        q[:, 2:] = q_odd[:, :2]
        diag[:, 2:] = diag_odd[:, :2]
        r_off[:, OFF_INDEX[(0, 1)]] = coef[:, 0, 1]
        r_off[:, OFF_INDEX[(2, 3)]] = coef_odd[:, 0, 1]
        layer[:] = (0, 1, 1, 0)
        mods[:] = job.mods[0]
    else:
        rank = job.rank
        reserved = None
        sort = rank > 1
        if job.mode == MU:
            reserved = np.full(batch, job.wanted)
        elif job.full_expansion() and rank > 1:
            norms = _common_norms(arith, a, shift)
            active = np.arange(POS_N)[None, :] < rank
            reserved = np.argmin(np.where(active, norms, np.inf), axis=1)
        order, q, diag, coef, _ = _mgs(arith, a, rank, sort, shift, reserved)
        layer[:, :rank] = order[:, :rank]
        for k in range(rank):
            for j in range(k + 1, rank):
                r_off[:, OFF_INDEX[(k, j)]] = coef[rows, k, order[:, j]]
        mods = np.array(job.mods)[layer]

    nvi_m = np.asarray(nvi_m, dtype=np.int64) * np.ones(batch, dtype=np.int64)
    nvi_e = np.asarray(nvi_e, dtype=np.int64) * np.ones(batch, dtype=np.int64)
    pshift = arith_mod.ped_shift(nvi_m, job.llr_scale, nvi_e, g)
    gain = arith.gain(nvi_m, job.llr_scale)
    wy, wsh = arith.weight(gain, llr_shift(nvi_e, pshift, g))
    return Record(q=q, r_diag=diag, r_off=r_off, layer=layer, mods=mods, gsh=g,
                  nvi_m=nvi_m, nvi_e=nvi_e, pshift=pshift, wy=wy, wsh=wsh)


# rotation


def rotated_bound(job, rec):
    """B_k (B, position), the largest noise-free part of z_k plus one step of R(k,k)."""
    pam = 2 << np.asarray(rec.mods, dtype=np.int64)
    bound = rec.r_diag * pam
    for index, (k, j) in enumerate(OFF_PAIRS):
        if job.mode == SFBC:
            if (k, j) not in ((0, 1), (2, 3)):
                continue
        elif j >= job.rank:
            continue
        spread = np.abs(rec.r_off[:, index, 0]) + np.abs(rec.r_off[:, index, 1])
        bound[:, k] = bound[:, k] + spread * (pam[:, j] - 1)
    return bound


def rotated_part(arith, s, gsh):
    """sat(rnd(S, g - 2), 23), where g = 1 doubles S."""
    shift = gsh - 1 - R_FRACTION
    if arith.dtype == np.int64:
        shift = np.broadcast_to(shift, np.shape(s))
        s = np.where(shift >= 0, arith.rnd(s, np.maximum(shift, 0)), s << np.maximum(-shift, 0))
    else:
        s = arith.rnd(s, shift)
    return arith.sat(s, Z_BITS)


def rotate(job, rec, y, arith):
    """Sideband of each RE, y (B, antenna, 2) against the record of its group (B)."""
    y = np.array(y, dtype=arith.dtype)
    y[:, job.antennas:] = 0
    qr_, qi = rec.q[..., 0], rec.q[..., 1]
    yr, yi = y[:, None, :, 0], y[:, None, :, 1]
    s = np.stack([np.sum(qr_ * yr + qi * yi, axis=2),
                  np.sum(qr_ * yi - qi * yr, axis=2)], axis=-1)
    z = rotated_part(arith, s, rec.gsh[:, None, None])

    # the floating-point run clamps too, to its own bound
    bound = rotated_bound(job, rec)[:, :, None]
    z = np.clip(z, -bound, bound)
    if job.mode != SFBC:
        z[:, job.rank:] = 0
    return Sideband(z=z, r_diag=rec.r_diag, r_off=rec.r_off, layer=rec.layer, mods=rec.mods,
                    gsh=rec.gsh, nvi_m=rec.nvi_m, nvi_e=rec.nvi_e, pshift=rec.pshift)


# search


@dataclass
class Paths:
    sym: np.ndarray     # (B, K, position, 2) odd integers
    ped: np.ndarray     # (B, K, position) PED of both dimensions
    metric: np.ndarray  # (B, K)
    valid: np.ndarray   # (B, K)


def _levels(nb):
    return cst.LEVELS[nb], cst.LEVEL_VALID[nb]


def slice_dim(e, r, nb):
    """-(P-1) + 2 * count of the levels t in {-(P-2), ..., P-2} with e > r t."""
    ref = r[..., None] * cst.THRESHOLDS
    active = np.abs(cst.THRESHOLDS) <= ((1 << nb) - 2)[..., None]
    count = np.sum((e[..., None] > ref) & active, axis=-1)
    return 2 * count - ((1 << nb) - 1)


def _rank_levels(e, r, nb):
    """PAM values ordered by (|e - r s|, s), (B, MAX_LEVELS), invalid levels last."""
    levels, ok = _levels(nb)
    distance = np.abs(e[:, None] - r[:, None] * levels).astype(np.float64)
    order = np.argsort(np.where(ok, distance, np.inf), axis=1, kind="stable")
    return np.take_along_axis(levels, order, axis=1)


def slot_map(job, mod):
    """Parent rank, child rank and valid flag of every slot for one modulation."""
    parent = np.zeros(SLOT_N, dtype=np.int64)
    child = np.zeros(SLOT_N, dtype=np.int64)
    valid = np.zeros(SLOT_N, dtype=bool)
    slot = 0
    for m, count in enumerate(job.l_vector(mod)):
        for j in range(count):
            parent[slot], child[slot], valid[slot] = m, j, True
            slot += 1
    return parent, child, valid


def top_stage(job, sb, arith):
    batch = sb.z.shape[0]
    rows = np.arange(batch)
    top = job.rank - 1
    mod = sb.mods[:, top]
    nb = dim_bits(mod)
    r = sb.r_diag[:, top]
    parents = _rank_levels(sb.z[:, top, 0], r, nb)
    children = _rank_levels(sb.z[:, top, 1], r, nb)

    maps = [slot_map(job, m) for m in range(MOD_N)]
    parent = np.stack([m[0] for m in maps])[mod]
    child = np.stack([m[1] for m in maps])[mod]
    valid = np.stack([m[2] for m in maps])[mod]

    sym = np.zeros((batch, SLOT_N, POS_N, 2), dtype=np.int64)
    sym[:, :, top, 0] = parents[rows[:, None], parent]
    sym[:, :, top, 1] = children[rows[:, None], child]
    ped = arith.zeros((batch, SLOT_N, POS_N))
    sh = sb.shift(2)
    ped[:, :, top] = arith.madd(
        arith.madd(arith.ped(sb.z[:, None, top, 0] - r[:, None] * sym[:, :, top, 0], sh),
                   arith.ped(sb.z[:, None, top, 1] - r[:, None] * sym[:, :, top, 1], sh)),
        position_penalty(sb, top, sym[:, :, top]))
    sym[~valid] = 0
    ped[~valid] = 0
    return Paths(sym=sym, ped=ped, metric=ped[:, :, top].copy(), valid=valid)


def cancel(job, sb, sym, k):
    """e_k = z_k - sum over j > k of R(k,j) x_j, (B, K, 2), exact."""
    e = np.broadcast_to(sb.z[:, None, k], sym.shape[:2] + (2,)).copy()
    for j in range(k + 1, job.rank):
        rr = sb.r_off[:, None, OFF_INDEX[(k, j)], 0]
        ri = sb.r_off[:, None, OFF_INDEX[(k, j)], 1]
        xr, xi = sym[:, :, j, 0], sym[:, :, j, 1]
        e[..., 0] -= rr * xr - ri * xi
        e[..., 1] -= rr * xi + ri * xr
    return e


def lower_stages(job, sb, paths, start, arith):
    """Cancel, slice and add the PED of positions start down to 0."""
    for k in range(start, -1, -1):
        e = cancel(job, sb, paths.sym, k)
        r = np.broadcast_to(sb.r_diag[:, None, k], e.shape[:2])
        nb = np.broadcast_to(dim_bits(sb.mods[:, None, k]), e.shape[:2])
        s = np.stack([slice_dim(e[..., d], r, nb) for d in range(2)], axis=-1)
        sh = sb.shift(2)
        ped = arith.madd(arith.ped(e[..., 0] - r * s[..., 0], sh), arith.ped(e[..., 1] - r * s[..., 1], sh))
        ped = arith.madd(ped, position_penalty(sb, k, s))
        paths.sym[:, :, k] = np.where(paths.valid[..., None], s, 0)
        paths.ped[:, :, k] = ped
        paths.metric = np.where(paths.valid, arith.madd(paths.metric, ped), 0)
    return paths


def position_penalty(sb, k, sym):
    """pen_k,0 + pen_k,1 of symbols (B, K, 2) at position k, zero without priors."""
    if not sb.has_priors():
        return 0
    return sb.penalty(k, 0, sym[..., 0]) + sb.penalty(k, 1, sym[..., 1])


def search(job, sb, arith):
    paths = top_stage(job, sb, arith)
    return lower_stages(job, sb, paths, job.rank - 2, arith)


# counter-hypotheses


@dataclass
class Soft:
    valid: np.ndarray  # (B, position, bit)
    dec: np.ndarray
    delta: np.ndarray
    member: np.ndarray  # (B,) the decision, list slots first, then flip paths
    metric: np.ndarray  # (B, member) metrics of the hypothesis set
    member_valid: np.ndarray


def _first_min(metric, valid):
    key = np.where(valid, metric.astype(np.float64), np.inf)
    return np.argmin(key, axis=1)


def flip_paths(job, sb, paths, arith):
    """Flip paths around the list minimum, one group of 2 * MAX_DIM_BITS per position in tie order."""
    batch = sb.z.shape[0]
    rows = np.arange(batch)
    best = _first_min(paths.metric, paths.valid)
    sym_m = paths.sym[rows, best]
    ped_m = paths.ped[rows, best]
    width = 2 * cst.MAX_DIM_BITS
    parts = []
    for k in range(job.rank - 1, -1, -1):
        flips = Paths(sym=np.repeat(sym_m[:, None], width, axis=1),
                      ped=np.repeat(ped_m[:, None], width, axis=1),
                      metric=arith.zeros((batch, width)),
                      valid=np.zeros((batch, width), dtype=bool))
        flips.sym[:, :, :k] = 0
        nb = dim_bits(sb.mods[:, k])
        levels, ok = _levels(nb)
        labels = cst.LABELS[nb]
        e = cancel(job, sb, sym_m[:, None], k)[:, 0]
        r = sb.r_diag[:, k]
        sh = sb.shift(1)
        priors = sb.has_priors()
        bit_used = np.arange(cst.MAX_DIM_BITS)[None, :] < nb[:, None]
        for d in range(2):
            distance = np.abs(e[:, d, None] - r[:, None] * levels).astype(np.float64)
            own = labels[rows, cst.level_index(sym_m[:, k, d], nb)]
            for i in range(cst.MAX_DIM_BITS):
                allowed = ok & (labels[:, :, i] != own[:, i, None])
                pick = np.argmin(np.where(allowed, distance, np.inf), axis=1)
                f = d * cst.MAX_DIM_BITS + i
                value = levels[rows, pick]
                if priors:
                    # bit i flipped and the other bits on their priors' signs, kept only when
                    # strictly cheaper, so zero priors keep the nearest value
                    want = np.where(sb.apr_nz[:, k, d::2] != 0, sb.apr_neg[:, k, d::2], own)
                    want[:, i] = 1 - own[:, i]
                    match = np.all((labels == want[:, None, :]) | ~bit_used[:, None, :], axis=2) & ok
                    other = levels[rows, np.argmax(match, axis=1)]
                    cost = [arith.madd(arith.ped(e[:, d] - r * v, sh), sb.penalty(k, d, v))
                            for v in (value, other)]
                    value = np.where(cost[1] < cost[0], other, value)
                flips.sym[:, f, k, d] = value
                flips.valid[:, f] = (i < nb) & (job.mode != MU or k == job.rank - 1)
        sh = sb.shift(2)
        ped_k = arith.madd(arith.ped(e[:, None, 0] - r[:, None] * flips.sym[:, :, k, 0], sh),
                           arith.ped(e[:, None, 1] - r[:, None] * flips.sym[:, :, k, 1], sh))
        ped_k = arith.madd(ped_k, position_penalty(sb, k, flips.sym[:, :, k]))
        above = arith.zeros(batch)
        for j in range(job.rank - 1, k, -1):
            above = arith.madd(above, ped_m[:, j])
        flips.ped[:, :, k] = ped_k
        flips.metric = arith.madd(above[:, None], ped_k)
        lower_stages(job, sb, flips, k - 1, arith)
        flips.sym[~flips.valid] = 0
        flips.metric = np.where(flips.valid, flips.metric, 0)
        parts.append(flips)
    return parts


def sent_bits(job, sb):
    """Valid mask (B, position, bit) of the bits the RE sends."""
    pos = np.arange(POS_N)[None, :, None]
    bit = np.arange(BIT_N)[None, None, :]
    valid = (pos < job.rank) & (bit < qm(sb.mods)[:, :, None])
    if job.mode == MU:
        valid &= pos == job.rank - 1
    return valid


def member_bits(sym, mods):
    """NR label bits (B, K, position, bit) of each member's symbols."""
    nb = dim_bits(mods)[:, None, :]
    sym = np.where(sym == 0, -1, sym)
    return cst.symbol_bits(sym[..., 0], sym[..., 1], nb)


def counter_hypotheses(job, sb, paths, arith):
    """Decision bits and metric differences of every sent bit."""
    flips = flip_paths(job, sb, paths, arith)
    sym = np.concatenate([paths.sym] + [f.sym for f in flips], axis=1)
    metric = np.concatenate([paths.metric] + [f.metric for f in flips], axis=1)
    valid = np.concatenate([paths.valid] + [f.valid for f in flips], axis=1)
    batch = sym.shape[0]
    rows = np.arange(batch)
    best = _first_min(metric, valid)
    bits = member_bits(sym, sb.mods)
    dec = bits[rows, best]
    lam_d = metric[rows, best]
    differs = (bits != dec[:, None]) & valid[:, :, None, None]
    key = np.where(differs, metric[:, :, None, None].astype(np.float64), np.inf)
    pick = np.argmin(key, axis=1)
    lam_c = np.take_along_axis(metric[:, :, None, None], pick[:, None], axis=1)[:, 0]
    sent = sent_bits(job, sb)
    if not np.all(np.isfinite(np.min(key, axis=1))[sent]):
        raise AssertionError("a sent bit has no counter-hypothesis")
    delta = np.where(sent, lam_c - lam_d[:, None, None], 0)
    return Soft(valid=sent, dec=np.where(sent, dec, 0), delta=delta, member=best,
                metric=metric, member_valid=valid)


# rank 1 and SFBC


def _dim_soft(arith, metric, nb):
    """Decision and per-label-bit metric differences of one dimension.

    metric (B, MAX_LEVELS) per PAM value in ascending order; returns the
    decided value and delta (B, MAX_DIM_BITS).
    """
    rows = np.arange(metric.shape[0])
    levels, ok = _levels(nb)
    labels = cst.LABELS[nb]
    key = np.where(ok, metric.astype(np.float64), np.inf)
    pick = np.argmin(key, axis=1)
    own = labels[rows, pick]
    best = metric[rows, pick]
    delta = np.zeros((metric.shape[0], cst.MAX_DIM_BITS), dtype=metric.dtype)
    for i in range(cst.MAX_DIM_BITS):
        other = ok & (labels[:, :, i] != own[:, i, None])
        lam = np.min(np.where(other, key, np.inf), axis=1)
        lam = np.where(i < nb, lam, best.astype(np.float64))
        delta[:, i] = (lam - best).astype(metric.dtype)
    return levels[rows, pick], delta


def _soft_from_dims(values, deltas, nb):
    """Bits and deltas in NR order (B, BIT_N) from per-dimension results."""
    batch = values[0].shape[0]
    bits = cst.symbol_bits(values[0], values[1], nb)
    delta = np.zeros((batch, BIT_N), dtype=deltas[0].dtype)
    delta[:, 0::2] = deltas[0]
    delta[:, 1::2] = deltas[1]
    valid = np.arange(BIT_N)[None, :] < 2 * nb[:, None]
    return valid, np.where(valid, bits, 0), np.where(valid, delta, 0)


def level_penalty(sb, k, d, nb):
    """pen_k,d of every PAM value (B, MAX_LEVELS) of a grid, zero without priors."""
    if not sb.has_priors():
        return 0
    levels, ok = _levels(nb)
    return np.where(ok, sb.penalty(k, d, np.where(ok, levels, -1)), 0)


def rank1(sb, arith):
    nb = dim_bits(sb.mods[:, 0])
    levels, _ = _levels(nb)
    r = sb.r_diag[:, 0, None]
    sh = sb.shift(2)
    values, deltas = [], []
    for d in range(2):
        metric = arith.madd(arith.ped(sb.z[:, 0, d, None] - r * levels, sh),
                            level_penalty(sb, 0, d, nb))
        v, dl = _dim_soft(arith, metric, nb)
        values.append(v)
        deltas.append(dl)
    return _soft_from_dims(values, deltas, nb)


def sfbc_pair(even, odd, arith):
    """x1 (even RE) and x2 (odd RE) results of SFBC pairs.

    even holds the even RE's z and R at positions 0 and 1, odd the odd RE's
    z' at positions 2 and 3 with R' of F_odd, zero for a lone even RE.
    """
    nb = dim_bits(even.mods[:, 0])
    levels, _ = _levels(nb)
    z, r00, r11 = even.z[:, :2], even.r_diag[:, 0, None], even.r_diag[:, 1, None]
    r01 = even.r_off[:, OFF_INDEX[(0, 1)]]
    zo, q00, q11 = odd.z[:, 2:], odd.r_diag[:, 2, None], odd.r_diag[:, 3, None]
    q01 = odd.r_off[:, OFF_INDEX[(2, 3)]]

    sh = even.shift(2)

    # x2 first, decided for the cancellation without its prior
    m_re = arith.madd(arith.ped(z[:, 1, 0, None] + r11 * levels, sh),
                      arith.ped(zo[:, 1, 0, None] - q11 * levels, sh))
    m_im = arith.madd(arith.ped(z[:, 1, 1, None] - r11 * levels, sh),
                      arith.ped(zo[:, 1, 1, None] - q11 * levels, sh))
    x2_re, _ = _dim_soft(arith, m_re, nb)
    x2_im, _ = _dim_soft(arith, m_im, nb)

    # the odd RE sends x2 decided again with its own priors
    x2 = [_dim_soft(arith, arith.madd(m, level_penalty(odd, 0, d, nb)), nb)
          for d, m in enumerate((m_re, m_im))]

    # cancel, u = z0 + R(0,1) conj(x2) and u' = z'0 - R'(0,1) x2
    u_re = z[:, 0, 0] + (r01[:, 0] * x2_re + r01[:, 1] * x2_im)
    u_im = z[:, 0, 1] + (r01[:, 1] * x2_re - r01[:, 0] * x2_im)
    v_re = zo[:, 0, 0] - (q01[:, 0] * x2_re - q01[:, 1] * x2_im)
    v_im = zo[:, 0, 1] - (q01[:, 0] * x2_im + q01[:, 1] * x2_re)

    m_re = arith.madd(arith.ped(u_re[:, None] - r00 * levels, sh),
                      arith.ped(v_re[:, None] - q00 * levels, sh))
    m_im = arith.madd(arith.ped(u_im[:, None] - r00 * levels, sh),
                      arith.ped(v_im[:, None] + q00 * levels, sh))
    x1_re, d1_re = _dim_soft(arith, arith.madd(m_re, level_penalty(even, 0, 0, nb)), nb)
    x1_im, d1_im = _dim_soft(arith, arith.madd(m_im, level_penalty(even, 0, 1, nb)), nb)
    return (_soft_from_dims([x1_re, x1_im], [d1_re, d1_im], nb),
            _soft_from_dims([x2[0][0], x2[1][0]], [x2[0][1], x2[1][1]], nb))


# LLRs


def llr_shift(nvi_e, pshift, gsh):
    """T = NVI_E + 26 - s - 2g, because a metric unit is 2^(s + 2g - 34) units of |y|^2."""
    return np.asarray(nvi_e) + arith_mod.LLR_T_BASE - np.asarray(pshift) - 2 * np.asarray(gsh)


def llr_t(sb):
    return llr_shift(sb.nvi_e, sb.pshift, sb.gsh)


def llr_values(job, sb, dec, delta, arith, nz=None, neg=None, pen=None):
    """Signed LLRs from decision bits and metric differences (B, ..., bit).

    A bit with a prior (nz, neg, pen in the shape of delta) sends its extrinsic
    value: the signed converted prior is taken out of the signed metric
    difference before scaling, and there is no floor of 1.
    """
    extra = (1,) * (delta.ndim - 1)
    gain = arith.gain(sb.nvi_m, job.llr_scale).reshape((-1,) + extra)
    t = llr_t(sb).reshape((-1,) + extra)
    magnitude = arith.llr_magnitude(delta, gain, t, job.llr_clip)
    post = np.where(dec == 1, -magnitude, magnitude)
    if nz is None or not np.any(nz):
        return post
    x = np.where(dec == 1, -delta, delta) - np.where(neg == 1, -pen, pen)
    ext = arith.llr_magnitude(np.abs(x), gain, t, job.llr_clip, floor=0)
    return np.where(nz == 0, post, np.where(x < 0, -ext, ext))


def prior_positions(job, sb, prior):
    """Prior bytes (B, n) in LLR group order to (B, position, bit), by the layer map."""
    batch = len(sb.gsh)
    prior = np.asarray(prior, dtype=np.int64).reshape(batch, -1)
    out = np.zeros((batch, POS_N, BIT_N), dtype=np.int64)
    if job.mode == SFBC or job.rank == 1:
        n = int(qm(job.mods[0]))
        out[:, 0, :n] = prior[:, :n]
    elif job.mode == MU:
        n = int(qm(job.mods[job.wanted]))
        out[:, job.rank - 1, :n] = prior[:, :n]
    else:
        rows = np.arange(batch)
        start = 0
        for layer in range(job.rank):
            n = int(qm(job.mods[layer]))
            pos = np.argmax(sb.layer[:, :job.rank] == layer, axis=1)
            out[rows, pos, :n] = prior[:, start:start + n]
            start += n
    return out


def attach_priors(job, sb, prior, arith):
    """Sideband with the converted priors of prior (B, n), int bytes in LLR group order.

    n is job.llr_count(). In SFBC each RE's group holds the priors of the
    symbol that RE sends, which go to its position 0.
    """
    if np.shape(prior)[-1] != job.llr_count():
        raise ValueError(f"prior groups of {np.shape(prior)[-1]} bytes, the job sends {job.llr_count()}")
    placed = prior_positions(job, sb, prior)
    gain = arith.gain(sb.nvi_m, job.llr_scale)
    wy, wsh = arith.weight(gain, llr_t(sb))
    pen = arith.penalty(placed, np.asarray(wy)[:, None, None], np.asarray(wsh)[:, None, None])
    if arith.dtype == np.int64:
        assert np.all(pen < 1 << arith_mod.PEN_BITS)
    out = sb.take(np.arange(len(sb.gsh)))
    out.apr_nz = (placed != 0).astype(np.int64)
    out.apr_neg = (placed < 0).astype(np.int64)
    out.apr_pen = np.where(placed != 0, pen, 0)
    return out


def layer_order(job, sb, llr):
    """LLRs of one RE per position (position, bit) to the transmitted order."""
    out = []
    if job.mode == MU:
        top = job.rank - 1
        assert sb.layer[top] == job.wanted
        return list(llr[top, :int(qm(sb.mods[top]))])
    for layer in range(job.rank):
        pos = int(np.nonzero(sb.layer[:job.rank] == layer)[0][0])
        out += list(llr[pos, :int(qm(sb.mods[pos]))])
    return out


def detect_job_bits(job, sb, arith, pair_sb=None):
    """LLRs and decision bits per RE in transmitted order, as detect_job returns LLRs."""
    if job.mode == SFBC:
        n = job.llr_count()
        (_, dec1, d1), (_, dec2, d2) = sfbc_pair(sb, pair_sb, arith)
        x1 = llr_values(job, sb, dec1, d1, arith, sb.apr_nz[:, 0], sb.apr_neg[:, 0], sb.apr_pen[:, 0])
        x2 = llr_values(job, sb, dec2, d2, arith, pair_sb.apr_nz[:, 0], pair_sb.apr_neg[:, 0],
                        pair_sb.apr_pen[:, 0])
        return (x1[:, :n], x2[:, :n]), (dec1[:, :n], dec2[:, :n])
    if job.rank == 1:
        n = job.llr_count()
        _, dec, delta = rank1(sb, arith)
        llr = llr_values(job, sb, dec, delta, arith, sb.apr_nz[:, 0], sb.apr_neg[:, 0], sb.apr_pen[:, 0])
        return llr[:, :n], dec[:, :n]
    paths = search(job, sb, arith)
    soft = counter_hypotheses(job, sb, paths, arith)
    llr = llr_values(job, sb, soft.dec, soft.delta, arith, sb.apr_nz, sb.apr_neg, sb.apr_pen)
    order = [sb.take(b) for b in range(len(llr))]
    return (np.array([layer_order(job, order[b], llr[b]) for b in range(len(llr))]),
            np.array([layer_order(job, order[b], soft.dec[b]) for b in range(len(llr))]))


def detect_job(job, sb, arith, pair_sb=None):
    """LLRs per RE in transmitted order, (B, n), for REs of one job.

    For SFBC, sb holds the even REs' sidebands and pair_sb the matching odd
    REs' (zero for a lone even RE); both halves are returned, even first.
    The priors come with each sideband (attach_priors).
    """
    return detect_job_bits(job, sb, arith, pair_sb)[0]
