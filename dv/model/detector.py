"""Detection chain of the block: sorted QR, tree search, counter-hypotheses, LLRs.

Arrays carry a batch of REs on axis 0. Complex values are pairs on the last
axis. Tree position 0 is the bottom of the tree (first QR column) and position
r - 1 the top, which the top stage expands.
"""

from dataclasses import dataclass

import numpy as np

import constellation as cst
from arith import FLOAT

MAX_SLOTS = 24
WEAK_TOP = "weak_top"
SORTED = "sorted"
AUTO = "auto"


# slot maps


class SlotMaps:
    """Slot s to (parent rank, child rank, valid) for each grid, from the L vectors.

    Slots are numbered parent by parent, best parent first, and within a parent
    best child first.
    """

    def __init__(self, lmap):
        self.parent = np.zeros((cst.MAX_DIM_BITS + 1, MAX_SLOTS), dtype=np.int64)
        self.child = np.zeros_like(self.parent)
        self.valid = np.zeros(self.parent.shape, dtype=bool)
        for bits, lvec in lmap.items():
            nb = cst.dim_bits(bits)
            check_lvec(lvec, bits)
            slot = 0
            for rank, count in enumerate(lvec):
                for child in range(count):
                    self.parent[nb, slot] = rank
                    self.child[nb, slot] = child
                    self.valid[nb, slot] = True
                    slot += 1


def check_lvec(lvec, bits):
    levels = 1 << cst.dim_bits(bits)
    if len(lvec) != levels:
        raise ValueError(f"L vector for {bits} bits needs {levels} entries")
    if min(lvec) < 0 or max(lvec) > levels or sum(lvec) > MAX_SLOTS:
        raise ValueError(f"L vector {list(lvec)} out of range")
    if lvec[0] < 1:
        raise ValueError("L vector must expand the best parent")


def full_expansion(lmap, mods):
    """True when every active layer's L vector expands its top symbol fully."""
    return all(sum(lmap[bits]) == 1 << bits for bits in mods)


# search state


@dataclass
class Paths:
    sym: np.ndarray     # (B, K, r, 2) odd integers
    ped: np.ndarray     # (B, K, r, 2) per-dimension partial distances
    obs: np.ndarray     # (B, K, r, 2) cancelled observation per position
    metric: np.ndarray  # (B, K)
    valid: np.ndarray   # (B, K)

    @staticmethod
    def empty(batch, count, rank, arith):
        return Paths(
            sym=np.zeros((batch, count, rank, 2), dtype=np.int64),
            ped=np.zeros((batch, count, rank, 2), dtype=arith.dtype),
            obs=np.zeros((batch, count, rank, 2), dtype=arith.dtype),
            metric=np.zeros((batch, count), dtype=arith.dtype),
            valid=np.zeros((batch, count), dtype=bool),
        )

    @staticmethod
    def concat(parts):
        return Paths(*(np.concatenate([getattr(p, f) for p in parts], axis=1)
                       for f in ("sym", "ped", "obs", "metric", "valid")))


# ordering and QR


def _permute_columns(a, axis, sel):
    """Reorder axis `axis` of a per RE by sel (B, r)."""
    shape = [1] * a.ndim
    shape[0] = sel.shape[0]
    shape[axis] = sel.shape[1]
    index = sel.reshape(shape)
    return np.take_along_axis(a, np.broadcast_to(
        index, a.shape[:axis] + (sel.shape[1],) + a.shape[axis + 1:]), axis=axis)


def _swap_selector(batch, rank, i, k):
    sel = np.tile(np.arange(rank), (batch, 1))
    rows = np.arange(batch)
    sel[rows, i] = k
    sel[rows, k] = i
    return sel


def _weakest(norms, perm):
    """Column of smallest norm, the lowest layer index on ties."""
    smallest = norms == np.min(norms, axis=1, keepdims=True)
    return np.argmin(np.where(smallest, perm, np.iinfo(perm.dtype).max), axis=1)


def order_and_qr(h, ordering, arith, top_layer=None):
    """Sorted complex MGS of the scaled channel h (B, Nr, r, 2).

    The column placed at step i becomes tree position i. SORTED takes the
    remaining column of smallest projected norm at every step, so the strongest
    ends on top. WEAK_TOP first reserves the top position for the column of
    smallest norm (or for top_layer, the wanted layer) and sorts the rest.
    Returns the layer at each position (B, r), Q (B, Nr, r, 2) and R (B, r, r, 2).
    """
    batch, antennas, rank, _ = h.shape
    v = h.copy()
    perm = np.tile(np.arange(rank), (batch, 1))
    r_mat = np.zeros((batch, rank, rank, 2), dtype=arith.dtype)
    q_mat = np.zeros((batch, antennas, rank, 2), dtype=arith.dtype)
    norms = arith.norm2("qr.norm", v, axis=1)

    # reserve the top position
    reserved = 0
    if top_layer is not None or ordering == WEAK_TOP:
        if top_layer is not None:
            top = np.full(batch, top_layer)
        else:
            top = _weakest(norms, perm)
        sel = _swap_selector(batch, rank, rank - 1, top)
        v = _permute_columns(v, 2, sel)
        perm = _permute_columns(perm, 1, sel)
        norms = _permute_columns(norms, 1, sel)
        reserved = 1
    elif ordering != SORTED:
        raise ValueError(f"unknown ordering {ordering}")

    for i in range(rank):
        # pick the column for position i
        if i < rank - reserved:
            k = i + _weakest(norms[:, i:rank - reserved], perm[:, i:rank - reserved])
            sel = _swap_selector(batch, rank, i, k)
            v = _permute_columns(v, 2, sel)
            perm = _permute_columns(perm, 1, sel)
            norms = _permute_columns(norms, 1, sel)
            r_mat = _permute_columns(r_mat, 2, sel)

        # normalize
        diag2 = arith.norm2("qr.norm", v[:, :, i], axis=1)
        inv = arith.inv_sqrt("qr.inv_sqrt", diag2)
        r_mat[:, i, i, 0] = arith.mul("qr.diag", diag2, inv)
        q_mat[:, :, i] = arith.mul("qr.q", v[:, :, i], inv[:, None, None])

        # project the remaining columns
        if i + 1 < rank:
            qi = q_mat[:, :, i][:, :, None]
            rest = v[:, :, i + 1:]
            coef = arith.sum("qr.coef", arith.cmul_conj("qr.coef", qi, rest), 1)
            r_mat[:, i, i + 1:] = coef
            v[:, :, i + 1:] = arith.sub("qr.project", rest,
                                        arith.cmul("qr.project", qi, coef[:, None]))
            norms[:, i + 1:] = arith.norm2("qr.norm", v[:, :, i + 1:], axis=1)

    return perm, q_mat, r_mat


def rotate(q_mat, y, arith):
    """z = Q^H y, (B, r, 2)."""
    return arith.sum("rot.z", arith.cmul_conj("rot.z", q_mat, y[:, :, None]), 1)


# slicing


def slice_pam(b, r, nb, arith):
    """Nearest grid level to b / r, by comparing b with r times the decision levels.

    A value exactly on a decision level goes to the lower level.
    """
    ref = arith.pam_mul("slice.ref", r[..., None], cst.THRESHOLDS)
    active = np.abs(cst.THRESHOLDS) <= ((1 << nb) - 2)[..., None]
    count = np.sum((b[..., None] > ref) & active, axis=-1)
    return 2 * count - ((1 << nb) - 1)


def rank_levels(e, ok, arith):
    """Level order by |e|, closest first; equal distances keep the lower level first."""
    distance = np.where(ok, np.abs(e), arith.metric_max)
    return np.argsort(distance, axis=-1, kind="stable")


# top stage


def top_stage(z, r_mat, nb_pos, maps, arith):
    batch, rank = nb_pos.shape
    top = rank - 1
    nb = nb_pos[:, top]
    levels = cst.LEVELS[nb]
    ok = cst.LEVEL_VALID[nb]
    diag = r_mat[:, top, top, 0]
    paths = Paths.empty(batch, MAX_SLOTS, rank, arith)

    # rank both dimensions once, children are shared by every parent
    rank_index = (maps.parent[nb], maps.child[nb])
    for d in range(2):
        err = arith.sub("top.err", z[:, top, d][:, None],
                        arith.pam_mul("top.ref", diag[:, None], levels))
        order = rank_levels(err, ok, arith)
        ranked = np.take_along_axis(levels, order, axis=1)
        ranked_ped = np.take_along_axis(arith.square("top.ped", err), order, axis=1)
        paths.sym[:, :, top, d] = np.take_along_axis(ranked, rank_index[d], axis=1)
        paths.ped[:, :, top, d] = np.take_along_axis(ranked_ped, rank_index[d], axis=1)
        paths.obs[:, :, top, d] = z[:, top, d][:, None]

    paths.metric = arith.add("metric", paths.ped[:, :, top, 0], paths.ped[:, :, top, 1])
    paths.valid = maps.valid[nb].copy()
    return paths


# lower stages


def lower_stages(paths, z, r_mat, nb_pos, start, arith):
    """Cancel, slice and accumulate positions start down to 0 of every path."""
    for p in range(start, -1, -1):
        b = np.broadcast_to(z[:, None, p], paths.obs.shape[:2] + (2,))
        for above in range(p + 1, nb_pos.shape[1]):
            b = arith.sub("low.cancel", b, arith.cpam_mul(
                "low.interference", r_mat[:, None, p, above], paths.sym[:, :, above]))
        diag = r_mat[:, p, p, 0][:, None, None]
        nb = nb_pos[:, p][:, None, None]
        s = slice_pam(b, np.broadcast_to(diag, b.shape), nb, arith)
        ped = arith.square("low.ped", arith.sub("low.err", b,
                                                 arith.pam_mul("low.ref", diag, s)))
        paths.sym[:, :, p] = s
        paths.ped[:, :, p] = ped
        paths.obs[:, :, p] = b
        paths.metric = arith.add("metric", paths.metric,
                                 arith.add("metric", ped[..., 0], ped[..., 1]))


# counter-hypotheses


def best_path(paths, arith):
    """Index of the minimum valid metric per RE, lowest slot on ties."""
    return np.argmin(np.where(paths.valid, paths.metric, arith.metric_max), axis=1)


def counter_hypotheses(paths, z, r_mat, nb_pos, arith):
    """Flip paths around the list minimum M, appended to the list.

    Path 4d + k of position p flips label bit k of dimension d (0 real,
    1 imaginary) of M's symbol there: the nearest level with that bit flipped
    replaces M's value, M is kept above and the positions below are sliced
    again. Positions run from the top down, so the set's order is the tie order.
    """
    batch, _, rank, _ = paths.sym.shape
    rows = np.arange(batch)
    best = best_path(paths, arith)
    sym_m = paths.sym[rows, best]
    ped_m = paths.ped[rows, best]
    obs_m = paths.obs[rows, best]
    width = 2 * cst.MAX_DIM_BITS
    groups = [paths]

    for p in range(rank - 1, -1, -1):
        nb = nb_pos[:, p]
        levels = cst.LEVELS[nb]
        ok = cst.LEVEL_VALID[nb]
        labels = cst.LABELS[nb]
        diag = r_mat[:, p, p, 0]
        flips = Paths.empty(batch, width, rank, arith)
        flips.sym[:] = sym_m[:, None]
        flips.ped[:] = ped_m[:, None]
        flips.obs[:] = obs_m[:, None]

        for d in range(2):
            err = arith.sub("chyp.err", obs_m[:, p, d][:, None],
                            arith.pam_mul("chyp.ref", diag[:, None], levels))
            ped_levels = arith.square("chyp.ped", err)
            own = labels[rows, cst.level_index(sym_m[:, p, d], nb)]
            for k in range(cst.MAX_DIM_BITS):
                allowed = ok & (labels[:, :, k] != own[:, k][:, None])
                pick = np.argmin(np.where(allowed, np.abs(err), arith.metric_max), axis=1)
                f = d * cst.MAX_DIM_BITS + k
                flips.sym[:, f, p, d] = levels[rows, pick]
                flips.ped[:, f, p, d] = ped_levels[rows, pick]
                flips.valid[:, f] = k < nb

        # metric down to position p, then re-detect below
        above = np.zeros(batch, dtype=arith.dtype)
        for q in range(rank - 1, p, -1):
            above = arith.add("metric", above,
                              arith.add("metric", ped_m[:, q, 0], ped_m[:, q, 1]))
        flips.metric = arith.add("metric", above[:, None], arith.add(
            "metric", flips.ped[:, :, p, 0], flips.ped[:, :, p, 1]))
        lower_stages(flips, z, r_mat, nb_pos, p - 1, arith)
        groups.append(flips)

    return Paths.concat(groups)


# LLRs


def llr_stage(hyps, nb_pos, perm, inv_n0, arith):
    """Max-log LLRs over the hypothesis set, positive for bit 0, in layer order.

    Returns LLRs and decision bits, both (B, r, 8) with the NR bit order of
    each layer's symbol.
    """
    batch, _, rank, _ = hyps.sym.shape
    rows = np.arange(batch)
    bits = cst.symbol_bits(hyps.sym[..., 0], hyps.sym[..., 1], nb_pos[:, None, :])
    metric = np.where(hyps.valid, hyps.metric, arith.metric_max)[:, :, None, None]
    min_one = np.min(np.where(bits == 1, metric, arith.metric_max), axis=1)
    min_zero = np.min(np.where(bits == 0, metric, arith.metric_max), axis=1)
    best = best_path(hyps, arith)
    decision = bits[rows, best]
    llr = arith.llr("llr", arith.sub("llr.diff", min_one, min_zero),
                    inv_n0[:, None, None])

    # transmitted layer order
    out_llr = np.empty_like(llr)
    out_bits = np.empty_like(decision)
    out_llr[rows[:, None], perm] = llr
    out_bits[rows[:, None], perm] = decision
    return out_llr, out_bits


@dataclass
class Detection:
    llr: np.ndarray       # (B, r, 8), positive for bit 0
    bits: np.ndarray      # (B, r, 8) decision
    bit_valid: np.ndarray  # (r, 8)
    perm: np.ndarray      # (B, r) layer at each tree position
    r_mat: np.ndarray
    z: np.ndarray
    hyps: Paths


def layer_bit_valid(mods):
    return np.arange(2 * cst.MAX_DIM_BITS)[None, :] < np.asarray(mods)[:, None]


def detect(h, y, inv_n0, mods, lmap, ordering=AUTO, top_layer=None, arith=FLOAT):
    """Detect a batch of REs.

    h is the channel (B, Nr, r, 2) for unit-energy symbols, y the received
    vectors (B, Nr, 2), inv_n0 the inverse noise variance (B,), mods the bits
    per symbol of each layer and lmap the L vector for each bits per symbol.
    """
    mods = np.asarray(mods, dtype=np.int64)
    rank = len(mods)
    if ordering == AUTO:
        ordering = WEAK_TOP if full_expansion(lmap, mods) else SORTED

    # put every layer's symbols on the odd-integer grid
    scale = np.array([1.0 / np.sqrt(cst.ENERGY[bits]) for bits in mods])
    h_grid = arith.mul("qr.scale", arith.load("h", h), scale[None, None, :, None])
    y_in = arith.load("y", y)

    perm, q_mat, r_mat = order_and_qr(h_grid, ordering, arith, top_layer)
    z = rotate(q_mat, y_in, arith)
    nb_pos = (mods // 2)[perm]

    maps = SlotMaps({bits: lmap[bits] for bits in set(mods.tolist())})
    paths = top_stage(z, r_mat, nb_pos, maps, arith)
    lower_stages(paths, z, r_mat, nb_pos, rank - 2, arith)
    hyps = counter_hypotheses(paths, z, r_mat, nb_pos, arith)
    llr, bits = llr_stage(hyps, nb_pos, perm, np.asarray(inv_n0, dtype=arith.dtype), arith)
    return Detection(llr=llr, bits=bits, bit_valid=layer_bit_valid(mods),
                     perm=perm, r_mat=r_mat, z=z, hyps=hyps)


def hard_bits(det):
    """Bits from LLR signs; a zero LLR takes the decision's bit."""
    return np.where(det.llr != 0, det.llr < 0, det.bits.astype(bool)).astype(np.int64)
