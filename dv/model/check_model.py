#!/usr/bin/env python3
"""Self-checks of the floating-point model against py3gpp and exhaustive search."""

import sys
from dataclasses import replace

import numpy as np

import arith
import constellation as cst
import datapath as dp
import detector as det
import framing as fr
import gen_top_cases as gtc
import maxlog_ml
import priors
import records
import regmap
import stimulus as st
from py3gpp import nrSymbolModulate

FULL_L = {2: [2, 2], 4: [4, 4, 4, 4]}
PARTIAL_L = {
    2: [2, 2],
    4: [4, 4, 4, 4],
    6: [5, 5, 3, 3, 2, 2, 0, 0],
    8: [5, 4, 4, 3, 3, 2, 2, 1, 0, 0, 0, 0, 0, 0, 0, 0],
    10: [5, 4, 4, 3, 3, 2, 2, 1] + [0] * 24,
}
CHECKS = []
KNOWN = {}


def check(func):
    CHECKS.append(func)
    return func


def known_failure(reason):
    """Mark a check that fails with the specified algorithm; it still runs and reports."""
    def mark(func):
        KNOWN[func.__name__] = reason
        return func
    return mark


def random_case(seed, count, antennas, mods, snr_db):
    rng = np.random.default_rng(seed)
    batch = st.rayleigh_batch(rng, count, antennas, mods)
    n0 = np.full(count, 10.0 ** (-snr_db / 10.0))
    return batch, n0, batch.received(n0[0])


@check
def own_mapper_matches_py3gpp():
    """The model's 38.211 mapper gives the py3gpp points at every order py3gpp has."""
    for q in cst.PY3GPP_BITS:
        labels = (np.arange(1 << q)[:, None] >> np.arange(q)[None, :]) & 1
        theirs = np.asarray(nrSymbolModulate(labels.reshape(-1), cst.NAME[q]))
        assert np.allclose(cst.nr_map(labels, q), theirs, atol=1e-12)


@check
def qam1024_grid_and_labels():
    """PAM-32 on -31 ... 31, unit energy, Gray labels, and the formula's corner points."""
    labels = (np.arange(32)[:, None] >> np.arange(5)[None, :]) & 1
    values = cst.pam_value(labels)
    assert sorted(values) == list(range(-31, 32, 2))
    c = 1 - 2 * labels
    formula = c[:, 0] * (16 - c[:, 1] * (8 - c[:, 2] * (4 - c[:, 3] * (2 - c[:, 4]))))
    assert np.array_equal(values, formula)
    assert values[0] == 11 and values[31] == -31
    points = st.nr_constellation(10).points
    assert np.isclose(np.mean(np.abs(points) ** 2), 1.0)
    for n in range(1, cst.MAX_DIM_BITS + 1):
        grid = cst.LABELS[n, :1 << n, :n]
        assert (np.sum(grid[1:] != grid[:-1], axis=1) == 1).all()


@check
def labels_match_nr_mapper():
    """Model grids and labels give exactly the mapper's points, py3gpp's up to 256-QAM."""
    for q in cst.BITS_PER_SYMBOL:
        const = st.nr_constellation(q)
        nb = cst.dim_bits(q)
        grid = const.points * np.sqrt(cst.ENERGY[q])
        re = np.rint(grid.real).astype(np.int64)
        im = np.rint(grid.imag).astype(np.int64)
        assert np.allclose(grid, re + 1j * im, atol=1e-9)
        bits = cst.symbol_bits(re, im, nb)
        assert np.array_equal(bits[:, :q], const.labels)
        assert not bits[:, q:].any()


@check
def qr_reconstructs_channel():
    for ordering in (det.SORTED, det.WEAK_TOP):
        batch, _, _ = random_case(2, 400, 4, [4, 4, 4, 4], 10)
        h = st.pairs(batch.h)
        perm, q_mat, r_mat = det.order_and_qr(h, ordering, det.FLOAT)
        qc = q_mat[..., 0] + 1j * q_mat[..., 1]
        rc = r_mat[..., 0] + 1j * r_mat[..., 1]
        hp = np.take_along_axis(batch.h, perm[:, None, :], axis=2)
        assert np.allclose(qc @ rc, hp)
        assert np.allclose(np.swapaxes(qc.conj(), 1, 2) @ qc, np.eye(4))
        assert np.allclose(np.tril(rc, -1), 0)
        assert (np.diagonal(rc, axis1=1, axis2=2).real >= 0).all()
        assert np.allclose(np.diagonal(rc, axis1=1, axis2=2).imag, 0)
        if ordering == det.WEAK_TOP:
            weakest = np.argmin(np.sum(np.abs(batch.h) ** 2, axis=1), axis=1)
            assert np.array_equal(perm[:, -1], weakest)


@check
def sorted_qr_takes_smallest_projection():
    batch, _, _ = random_case(3, 200, 4, [4, 4, 4, 4], 10)
    perm, _, r_mat = det.order_and_qr(st.pairs(batch.h), det.SORTED, det.FLOAT)
    for b in range(len(perm)):
        hp = batch.h[b][:, perm[b]]
        for i in range(3):
            # every later column's projection is at least the chosen one's
            basis, _ = np.linalg.qr(hp[:, :i]) if i else (np.zeros((4, 0)), None)
            rest = hp[:, i:] - basis @ (basis.conj().T @ hp[:, i:])
            norms = np.sum(np.abs(rest) ** 2, axis=0)
            assert norms[0] <= norms.min() + 1e-9


@check
def zero_channel_keeps_layer_order():
    h = np.zeros((1, 4, 4, 2))
    for ordering in (det.SORTED, det.WEAK_TOP):
        perm, _, r_mat = det.order_and_qr(h, ordering, det.FLOAT)
        assert np.array_equal(perm[0], [1, 2, 3, 0] if ordering == det.WEAK_TOP else [0, 1, 2, 3])
        assert not r_mat.any()


@check
def auto_ordering_rule():
    assert det.full_expansion(PARTIAL_L, [2, 4, 4])
    assert not det.full_expansion(PARTIAL_L, [4, 6])
    assert not det.full_expansion(PARTIAL_L, [8, 8])


@check
def rank2_full_expansion_is_ml():
    """Full top expansion on two layers finds the ML vector and exact top-layer LLRs."""
    for mods, snr in (([2, 2], 6), ([4, 4], 14), ([2, 4], 10)):
        batch, n0, y = random_case(4, 1000, 2, mods, snr)
        result = det.detect(st.pairs(batch.h), st.pairs(y), 1.0 / n0, mods, FULL_L)
        llr, bits = maxlog_ml.maxlog_llr(batch.h, y, n0, [st.nr_constellation(q) for q in mods])
        valid = result.bit_valid
        assert np.array_equal(result.bits[:, valid], bits[:, valid])
        rows = np.arange(len(y))
        top = result.perm[:, -1]
        top_valid = valid[top]
        assert np.allclose(result.llr[rows, top][top_valid], llr[rows, top][top_valid])


@check
def rank1_is_exact_maxlog():
    for q, snr in ((2, 0), (4, 6), (6, 12), (8, 18), (10, 24)):
        batch, n0, y = random_case(8, 500, 4, [q], snr)
        result = det.detect(st.pairs(batch.h), st.pairs(y), 1.0 / n0, [q], PARTIAL_L)
        llr, bits = maxlog_ml.maxlog_llr(batch.h, y, n0, [st.nr_constellation(q)])
        assert np.allclose(result.llr[:, 0, :q], llr[:, 0, :q])
        assert np.array_equal(result.bits[:, 0, :q], bits[:, 0, :q])


@check
def wanted_layer_goes_on_top():
    batch, n0, y = random_case(9, 200, 4, [6, 6, 6, 6], 20)
    for wanted in range(4):
        result = det.detect(st.pairs(batch.h), st.pairs(y), 1.0 / n0, [6, 6, 6, 6],
                            PARTIAL_L, det.SORTED, top_layer=wanted)
        assert (result.perm[:, -1] == wanted).all()


@check
def decision_is_set_minimum_and_signs_agree():
    for antennas, mods, lmap, snr in ((4, [4, 4, 4, 4], FULL_L, 12),
                                      (2, [8, 8], PARTIAL_L, 28),
                                      (4, [6, 6, 6, 6], PARTIAL_L, 20),
                                      (4, [2, 4, 6, 8], PARTIAL_L, 22),
                                      (2, [10, 10], PARTIAL_L, 36),
                                      (4, [2, 10, 6, 10], PARTIAL_L, 34)):
        batch, n0, y = random_case(5, 500, antennas, mods, snr)
        result = det.detect(st.pairs(batch.h), st.pairs(y), 1.0 / n0, mods, lmap)
        valid = result.bit_valid
        llr = result.llr[:, valid]
        assert np.isfinite(llr).all()
        assert ((llr < 0) == result.bits[:, valid].astype(bool))[llr != 0].all()
        hyps = result.hyps
        metric = np.where(hyps.valid, hyps.metric, np.inf)
        best = np.argmin(metric, axis=1)
        assert (metric.min(axis=1) == metric[np.arange(len(y)), best]).all()


@check
def metrics_are_euclidean_distances():
    """Every valid hypothesis metric equals ||z - R s||^2 of its own symbols."""
    batch, n0, y = random_case(6, 300, 4, [4, 10, 6, 8], 26)
    mods = [4, 10, 6, 8]
    result = det.detect(st.pairs(batch.h), st.pairs(y), 1.0 / n0, mods, PARTIAL_L)
    hyps = result.hyps
    rc = result.r_mat[..., 0] + 1j * result.r_mat[..., 1]
    zc = result.z[..., 0] + 1j * result.z[..., 1]
    sc = hyps.sym[..., 0] + 1j * hyps.sym[..., 1]
    err = zc[:, None, :] - np.einsum("bij,bkj->bki", rc, sc)
    direct = np.sum(np.abs(err) ** 2, axis=-1)
    assert np.allclose(direct[hyps.valid], hyps.metric[hyps.valid])


@check
def flip_path_beats_list_minimum():
    """Rank 3 16-QAM: re-detection below a flipped symbol beats the list minimum."""
    mods = np.array([4, 4, 4])
    rc = np.array([[1, 3, 0], [0, 1, 0], [0, 0, 1]], dtype=complex)
    zc = np.array([4 + 3.5j, -0.1 + 1j, 1 + 1j])
    r_mat = st.pairs(rc)[None]
    z = st.pairs(zc)[None]
    nb_pos = (mods // 2)[None]
    maps = det.SlotMaps({4: [4, 4, 4, 4]})
    paths = det.top_stage(z, r_mat, nb_pos, maps, det.FLOAT)
    det.lower_stages(paths, z, r_mat, nb_pos, 1, det.FLOAT)
    best = det.best_path(paths, det.FLOAT)[0]
    assert np.isclose(paths.metric[0, best], 0.81 + 16 + 0.25)
    hyps = det.counter_hypotheses(paths, z, r_mat, nb_pos, det.FLOAT)
    llr, bits = det.llr_stage(hyps, nb_pos, np.arange(3)[None], np.ones(1), det.FLOAT)
    # decision takes +1 on position 1 and (1, 1) below, first label bit of layer 1 is 0
    assert np.isclose(hyps.metric[hyps.valid].min(), 1.21 + 0.25)
    assert bits[0, 1, 0] == 0
    assert np.isclose(llr[0, 1, 0], 17.06 - 1.46)
    assert np.array_equal(bits[0, 0, :4], cst.symbol_bits(np.array(1), np.array(1), 2)[:4])


@check
def every_bit_has_a_counter_hypothesis():
    batch, n0, y = random_case(7, 300, 4, [8, 8, 8, 8], 40)
    mods = [8, 8, 8, 8]
    result = det.detect(st.pairs(batch.h), st.pairs(y), 1.0 / n0, mods, PARTIAL_L)
    assert np.isfinite(result.llr[:, result.bit_valid]).all()
    batch, n0, y = random_case(7, 300, 4, [10, 2, 10, 8], 45)
    mods = [10, 2, 10, 8]
    result = det.detect(st.pairs(batch.h), st.pairs(y), 1.0 / n0, mods, PARTIAL_L)
    assert np.isfinite(result.llr[:, result.bit_valid]).all()


@check
def qam1024_exhaustive_search_finds_sent_vector():
    """2x2 1024-QAM without noise: max-log ML decides the sent bits, LLR signs agree."""
    batch, _, y = random_case(17, 16, 2, [10, 10], 200)
    n0 = np.full(16, 1e-4)
    consts = [st.nr_constellation(10)] * 2
    llr, bits = maxlog_ml.maxlog_llr(batch.h, batch.received(0.0), n0, consts)
    assert np.array_equal(bits, batch.bits)
    assert ((llr < 0) == batch.bits.astype(bool)).all()


# fixed-point datapath


def fixed_case(seed, count, antennas, mods, snr_db, mode=dp.SU, wanted=0):
    rng = np.random.default_rng(seed)
    batch = st.rayleigh_batch(rng, count, antennas, [int(dp.qm(m)) for m in mods])
    q = st.quantize(batch, 10.0 ** (-snr_db / 10.0))
    job = dp.Job(mode=mode, rank=len(mods), wanted=wanted,
                 mods=tuple(mods) + (0,) * (4 - len(mods)))
    return job, q


@check
def seed_table_and_inverse_square_root():
    assert arith.SEED[16] == 32268 and arith.SEED[63] == 16448
    n = np.arange(1, 1 << 16)
    y, e = arith.FIXED.isqrt(n)
    exact = np.power(2.0, 15 + e) / np.sqrt(n)
    assert (y <= 1 << 15).all()
    assert np.max(np.abs(y - exact) / exact) < 2e-4


@check
def fixed_qr_record_rules():
    for mode, mods, wanted in ((dp.SU, (1, 1, 1, 1), 0), (dp.SU, (2, 3, 0), 0),
                               (dp.MU, (2, 2, 2), 1), (dp.SU, (3,), 0), (dp.SU, (4, 0, 4), 0),
                               (dp.MU, (0, 4), 1)):
        job, q = fixed_case(12, 300, 4, mods, 20, mode, wanted)
        rec = dp.factorize(job, q.h, q.nvi_m, q.nvi_e, arith.FIXED)
        assert (rec.r_diag >= 0).all()
        assert (np.sort(rec.layer, axis=1) == np.arange(4)).all()
        assert (rec.layer[:, job.rank:] == np.arange(job.rank, 4)).all()
        assert not rec.q[:, job.rank:].any()
        if mode == dp.MU:
            assert (rec.layer[:, job.rank - 1] == wanted).all()
    job, q = fixed_case(13, 50, 2, (4, 4), 20, dp.SFBC)
    rec = dp.factorize(job, q.h, q.nvi_m, q.nvi_e, arith.FIXED)
    assert (rec.layer == (0, 1, 1, 0)).all() and (rec.mods == 4).all()
    assert not rec.r_off[:, [1, 2, 3, 4]].any()


@check
def fixed_widths_hold():
    """Scaled channel below 2^13, projected norms below 2^29, R, z and e_k within their fields."""
    for mods, snr, kind in (((4, 0, 4, 4), 40, None), ((0, 4), 40, "saturated"),
                            ((3, 4, 2, 1), 30, None), ((4, 4), 60, "saturated")):
        job, q = fixed_case(18, 500, 4, mods, snr)
        h = q.h if kind is None else np.where(q.h >= 0, 32767, -32768)
        y = q.y if kind is None else np.where(q.y >= 0, 32767, -32768)
        a, g, _ = dp.scale_channel(job, h, arith.FIXED)
        assert np.abs(a).max() <= 1 << (dp.SCALED_MSB + 1)
        rec = dp.factorize(job, h, q.nvi_m, q.nvi_e, arith.FIXED)
        assert rec.r_diag.max() < 1 << (dp.R_BITS - 1) and (rec.r_diag >= 0).all()
        sb = dp.rotate(job, rec, y, arith.FIXED)
        assert np.abs(sb.z).max() < 1 << (dp.Z_BITS - 1)
        paths = dp.search(job, sb, arith.FIXED)
        assert np.abs(paths.sym).max() <= 31 and paths.metric.max() <= arith.MET_MAX
        for k in range(job.rank):
            assert np.abs(dp.cancel(job, sb, paths.sym, k)).max() < 1 << 25


@check
def fixed_llrs_follow_the_decision():
    """No LLR is zero or beyond the clip, and signs agree with the floating-point run."""
    for mods, snr, mode in (((1, 1, 1, 1), 13, dp.SU), ((3, 3), 30, dp.SU),
                            ((0, 2, 3, 1), 22, dp.SU), ((2, 2, 2), 20, dp.MU),
                            ((4, 4), 36, dp.SU), ((0, 4), 36, dp.MU), ((4, 0, 4), 38, dp.SU)):
        job, q = fixed_case(14, 400, 4, mods, snr, mode)
        job.llr_clip = 90
        llr = {}
        for name, ar in (("fixed", arith.FIXED), ("real", arith.REAL)):
            rec = dp.factorize(job, q.h, q.nvi_m, q.nvi_e, ar)
            sb = dp.rotate(job, rec, q.y, ar)
            llr[name] = dp.detect_job(job, sb, ar)
        assert (llr["fixed"] != 0).all() and (np.abs(llr["fixed"]) <= 90).all()
        assert np.mean(np.sign(llr["fixed"]) != np.sign(llr["real"])) < 2e-3


@check
def fixed_zero_channel_gives_minus_one():
    for mode, rank in ((dp.SU, 1), (dp.SU, 3), (dp.MU, 4), (dp.SFBC, 2)):
        job = dp.Job(mode=mode, rank=rank, mods=(4, 1, 3, 4), wanted=rank - 1)
        h = np.zeros((4, 4, 4, 2), dtype=np.int64)
        y = np.random.default_rng(15).integers(-30000, 30000, size=(4, 4, 2))
        rec = dp.factorize(job, h, 40000, 20, arith.FIXED)
        sb = dp.rotate(job, rec, y, arith.FIXED)
        llr = dp.detect_job(job, sb, arith.FIXED, sb if mode == dp.SFBC else None)
        for part in (llr if mode == dp.SFBC else (llr,)):
            assert (part == -1).all()


@check
def fixed_flip_path_can_decide():
    """Rank 3 16-QAM at low SNR: some decisions are flip paths below the list minimum."""
    job, q = fixed_case(16, 2000, 4, (1, 1, 1), 8)
    rec = dp.factorize(job, q.h, q.nvi_m, q.nvi_e, arith.FIXED)
    sb = dp.rotate(job, rec, q.y, arith.FIXED)
    paths = dp.search(job, sb, arith.FIXED)
    soft = dp.counter_hypotheses(job, sb, paths, arith.FIXED)
    assert (soft.member >= dp.SLOT_N).any()
    assert (soft.delta[soft.valid] >= 0).all()


@check
def register_images_round_trip():
    """MODX carries bit 2 of each code, the 1024-QAM L vector sits at 0x080 ... 0x09C."""
    job = dp.Job(mode=dp.SU, rank=4, mods=(4, 0, 3, 4), tag=0x5A, re_count=40, group_size=5,
                 lvec={**dp.DEFAULT_L, dp.QAM1024: (7, 5, 4, 3, 2, 2, 1) + (0,) * 25})
    words = regmap.register_words(job)
    assert words[regmap.DESC_CFG] == 0x09305A0C
    assert words[0x080] == 0x03040507 and words[0x084] == 0x00010202
    assert all(words[a] == 0 for a in range(0x088, 0x0A0, 4))
    back = regmap.job_from_words(words)
    assert back.mods == job.mods and back.lvec == job.lvec
    # a 1.0 driver never sets MODX, and its values keep their meaning
    old = dp.Job(mods=(3, 2, 1, 0))
    assert regmap.register_words(old)[regmap.DESC_CFG] >> 24 == 0
    assert records.desc(job).width == 2 + 2 + 1 + 2 + 4 * 3 + 8 + 16 + 8 + 16 + 7 + 62 * 5


@check
def llr_groups_take_up_to_three_beats():
    job = dp.Job(mode=dp.SU, rank=4, mods=(4, 3, 3, 3), tag=7)
    assert job.llr_count() == 34 and fr.beat_sizes(34) == [16, 16, 2]
    assert fr.beat_sizes(16) == [16] and fr.beat_sizes(40) == [16, 16, 8]
    llr = np.arange(1, 35)[None]
    lines = fr.llr_beats(job, [fr.TakenRe(index=3)], llr, np.zeros(1, dtype=bool))
    assert [line.split()[1] for line in lines] == ["ffff", "ffff", "0003"]
    assert lines[2].split() == [f"{0x2221:032x}", "0003", f"{7 | 3 << 8 | 1 << 24:07x}", "1"]
    assert dp.Job(mode=dp.MU, rank=2, mods=(0, 4, 0, 0), wanted=1).llr_count() == 10


@check
def framing_fill_and_discard():
    """A start inside a job ends it with a fill RE, a short job keeps its flagged last RE."""
    jobs = [dp.Job(tag=1, re_count=4), dp.Job(tag=2, re_count=3)]
    y = np.zeros((4, 2), dtype=np.int64)
    beats = [fr.RxBeat(y, True, 1, False), fr.RxBeat(y, False, 1, False),
             fr.RxBeat(y, True, 2, False), fr.RxBeat(y, False, 2, True)]
    out = fr.frame_rx(jobs, beats, fr.Outcome())
    assert [(r.index, r.fill, r.err) for r in out.res[0]] == [(0, False, False), (1, False, False),
                                                             (2, True, True)]
    assert [(r.index, r.err) for r in out.res[1]] == [(0, False), (1, True)]
    assert out.errors == {"JOB_CUT", "RX_SHORT"}


@check
def framing_runs_and_silent_drops():
    """Beats without their job's start form a run against the oldest queued job, a run whose
    end mark completes the job's length ends it as a skip does, a start with the tag of a job
    passed without its own start, or started by a skip, is a late start until a start of the
    oldest queued job clears the marks, and silent drops end at the end mark or at a start."""
    y = np.zeros((4, 2), dtype=np.int64)

    def rx(tag, count, start=True, last=True):
        return [fr.RxBeat(y, start and i == 0, tag, last and i == count - 1) for i in range(count)]

    def framed(jobs, beats):
        out = fr.frame_rx(jobs, beats, fr.Outcome())
        return [[(r.index, r.fill) for r in out.res[j]] for j in range(len(jobs))], out.errors

    four, three = dp.Job(tag=1, re_count=4), dp.Job(tag=2, re_count=3)
    whole = [(0, False), (1, False), (2, False), (3, False)]
    fill = [(0, True)]
    good = [(0, False), (1, False), (2, False)]
    # a lost start, and two stray beats ahead of the job's own start
    assert framed([four, three], rx(1, 4, start=False) + rx(2, 3)) == ([fill, good],
                                                                      {"RX_START"})
    assert framed([four], rx(1, 2, False, False) + rx(1, 4)) == ([whole], {"RX_START"})
    # a run of the length behind a start of no queued job, then the late start
    assert framed([four, three], rx(9, 4) + rx(1, 4) + rx(2, 3)) == ([fill, good],
                                                                    {"RX_START"})
    # a run longer than the job at its TLAST is dropped, and the job starts after it
    assert framed([four, three], rx(1, 4, False, False) + rx(1, 2, False) + rx(1, 4)
                  + rx(2, 3)) == ([whole, good], {"RX_START"})
    # a second start of a started job begins a run, which ends the next job, whose own start
    # is then late
    assert framed([four, three, replace(three, tag=5)], rx(1, 4) + rx(1, 3) + rx(2, 3)
                  + rx(5, 3)) == ([whole, fill, good], {"RX_START"})
    # a skipped job's start stays late however many jobs pass without their own starts
    ones = [dp.Job(tag=tag, re_count=1) for tag in range(2, 16)]
    beats = rx(2, 1) + sum((rx(j.tag, 1, start=False) for j in ones[1:]), []) + rx(1, 4) \
        + rx(16, 4)
    assert framed([four] + ones + [replace(four, tag=16)], beats) == \
        ([fill, [(0, False)]] + [fill] * 13 + [whole], {"RX_START"})
    # a start of the oldest queued job clears every mark, so a later start with the tag of a
    # job that a run ended begins a run, which ends its job
    assert framed([four, three, replace(four, tag=3), replace(three, tag=4)],
                  rx(1, 4, start=False) + rx(2, 3) + rx(1, 4) + rx(4, 3)) == \
        ([fill, good, fill, good], {"RX_START"})
    # a start that skips a job marks the job it starts, so that job's own start is late and
    # does not end the next job of its length
    assert framed([four, replace(four, tag=2), replace(four, tag=5)],
                  rx(2, 4) + rx(2, 4) + rx(5, 4)) == ([fill, whole, whole], {"RX_START"})
    # a start that ends a run and names the oldest queued job clears the marks as well
    assert framed([four, three, replace(four, tag=3), replace(three, tag=4)],
                  rx(1, 4, start=False) + rx(9, 1, last=False) + rx(2, 3) + rx(1, 4)
                  + rx(4, 3)) == ([fill, good, fill, good], {"RX_START"})
    # RX_LONG drops silently through TLAST, and a lost start behind it ends its job
    assert framed([four, three], rx(1, 4, last=False) + rx(1, 3, False) + rx(2, 3)) == \
        ([whole, good], {"RX_LONG"})
    assert framed([four, three], rx(1, 4, last=False) + rx(1, 2, False) + rx(2, 3, False)) \
        == ([whole, fill], {"RX_LONG", "RX_START"})
    # a run shorter than the job at TLAST is dropped, and nothing queued drops silently
    assert framed([four, three], rx(1, 2, False) + rx(1, 4) + rx(2, 3)) == ([whole, good],
                                                                           {"RX_START"})
    assert framed([four], rx(1, 4) + rx(1, 3, False)) == ([whole], set())

    # channel packets without a start, and a silent drop through the end mark
    def ch(tag, groups, start=True, end=True):
        return [fr.ChBeat(data=b + 1, start=start and g == 0 and b == 0,
                          end=end and g == groups - 1, tag=tag, last=b == 2)
                for g in range(groups) for b in range(3)]

    pair, one = dp.Job(tag=1, re_count=4, group_size=2), dp.Job(tag=2, re_count=2, group_size=1)
    out = fr.frame_ch([pair, one], ch(1, 2, start=False) + ch(2, 2), fr.Outcome())
    assert [(g.words, g.err) for g in out.groups[0].values()] == [((0, 0, 0), True)] * 2
    assert not any(g.err for g in out.groups[1].values()) and out.errors == {"CH_START"}
    out = fr.frame_ch([pair, one], ch(1, 2, end=False) + ch(1, 2, start=False) + ch(2, 2),
                      fr.Outcome())
    assert [g.err for g in out.groups[0].values()] == [False, True]
    assert len(out.groups[1]) == 2 and out.errors == {"CH_END_MISSING"}

    # a prior run that completes the job's last beat
    prior = dp.Job(tag=3, re_count=2, apr=True)
    beats = [fr.AprBeat(data=7, start=False, tag=3, last=i == 1) for i in range(2)]
    out = fr.frame_apr([prior], beats, fr.Outcome())
    assert all(p.err and not any(p.values) for p in out.priors[0].values())
    assert len(out.priors[0]) == 2 and out.errors == {"APR_START"}

    # a job that left the full prior queue: its start is quiet, and a run framed against it
    # ends no job
    def apr(tag, count, start=True):
        return [fr.AprBeat(data=5, start=start and i == 0, tag=tag, last=i == count - 1)
                for i in range(count)]

    pair = [prior, replace(prior, tag=4)]
    out = fr.frame_apr(pair, apr(3, 2) + apr(4, 2), fr.Outcome(), evicted={0})
    assert out.priors[0] == {} and len(out.priors[1]) == 2 and out.errors == set()
    assert not any(p.err for p in out.priors[1].values())
    out = fr.frame_apr(pair, apr(3, 2, start=False) + apr(4, 2), fr.Outcome(), evicted={0: 1})
    assert out.priors[0] == {} and len(out.priors[1]) == 2 and out.errors == {"APR_START"}
    assert not any(p.err for p in out.priors[1].values())
    # a quiet start's silent drop ends at its TLAST, and a quiet mark serves once, so a second
    # start with that tag begins a run
    out = fr.frame_apr(pair + [replace(prior, tag=9)], apr(3, 2) + apr(4, 2) + apr(3, 2),
                       fr.Outcome(), evicted={0})
    assert len(out.priors[1]) == 2 and not any(p.err for p in out.priors[1].values())
    assert all(p.err for p in out.priors[2].values()) and out.errors == {"APR_START"}
    # a start of the oldest queued job clears the quiet marks too, so the evicted job's start
    # behind it begins a run, which ends the next job, whose own start is then late
    out = fr.frame_apr(pair + [replace(prior, tag=9), replace(prior, tag=10)],
                       apr(4, 2) + apr(3, 2) + apr(9, 2) + apr(10, 2), fr.Outcome(),
                       evicted={0})
    assert not any(p.err for j in (1, 3) for p in out.priors[j].values())
    assert all(p.err for p in out.priors[2].values()) and out.errors == {"APR_START"}

    # one mark per tag, the newest in place of the one before
    def ended(j):
        return None

    same = [prior, prior, replace(prior, tag=9)]
    inp = fr._Input(same, "APR_START", lambda j: j.re_count)
    inp.evict(0)
    assert inp.marks == {3: fr.QUIET}
    for i in range(2):
        inp.expect_start(False, 3, i == 1, fr.Outcome(), ended)
    assert inp.marks == {3: fr.LATE} and inp.queue == [2]
    inp = fr._Input(same, "APR_START", lambda j: j.re_count)
    for i in range(2):
        inp.expect_start(False, 3, i == 1, fr.Outcome(), ended)
    assert inp.marks == {3: fr.LATE}
    inp.evict(1)
    assert inp.marks == {3: fr.QUIET}
    errors = fr.Outcome()
    assert inp.expect_start(True, 3, False, errors, ended) is None
    assert inp.marks == {} and errors.errors == set() and inp.silent


# Eight receive antennas


def fixed_case8(seed, count, mods, snr_db, mode=dp.SU, wanted=0):
    rng = np.random.default_rng(seed)
    batch = st.rayleigh_batch(rng, count, 8, [int(dp.qm(m)) for m in mods])
    q = st.quantize(batch, 10.0 ** (-snr_db / 10.0), antennas=8)
    job = dp.Job(mode=mode, rank=len(mods), wanted=wanted, ant8=True,
                 mods=tuple(mods) + (0,) * (4 - len(mods)))
    return job, q


@check
def inverse_square_root_at_e15():
    """Norms from 2^30 to 2^31 - 1 take N = floor(n / 4) and stay within the seed's range."""
    n = np.concatenate([np.arange(1 << 30, (1 << 30) + 4096),
                        np.random.default_rng(20).integers(1 << 30, 1 << 31, size=20000)])
    y, e = arith.FIXED.isqrt(n)
    assert (e == 15).all() and (y <= 1 << 15).all()
    exact = np.power(2.0, 30) / np.sqrt(n)
    assert np.max(np.abs(y - exact) / exact) < 2e-4


@check
def unused_antennas_read_as_zero():
    """A four- or two-antenna job gives the same record and LLRs whatever antennas 4 to 7 hold."""
    for ant2, mods in ((False, (2, 3, 0, 1)), (True, (3, 1))):
        job, q = fixed_case(21, 200, 2 if ant2 else 4, mods, 22)
        job.ant2 = ant2
        rng = np.random.default_rng(22)
        h8 = np.concatenate([q.h, rng.integers(-32768, 32768, size=q.h.shape)], axis=2)
        y8 = np.concatenate([q.y, rng.integers(-32768, 32768, size=q.y.shape)], axis=1)
        four = dp.factorize(job, q.h, q.nvi_m, q.nvi_e, arith.FIXED)
        eight = dp.factorize(job, h8, q.nvi_m, q.nvi_e, arith.FIXED)
        assert np.array_equal(eight.q[:, :, :4], four.q) and not eight.q[:, :, 4:].any()
        assert np.array_equal(eight.r_diag, four.r_diag) and np.array_equal(eight.r_off, four.r_off)
        llr4 = dp.detect_job(job, dp.rotate(job, four, q.y, arith.FIXED), arith.FIXED)
        llr8 = dp.detect_job(job, dp.rotate(job, eight, y8, arith.FIXED), arith.FIXED)
        assert np.array_equal(llr4, llr8)


@check
def full_scale_columns_saturate_r():
    """Sixteen parts of 2^13 give a norm of 2^30, e = 15 and R(0,0) held at 2^16 - 1."""
    import gen_qr_cases
    for mod in range(dp.MOD_N):
        job = dp.Job(mode=dp.SU, rank=1, mods=(mod,) * 4, ant8=True)
        signs = np.random.default_rng(23 + mod).choice([-1, 1], size=(1, 4, 8, 2))
        h = signs * gen_qr_cases.full_scale_part(mod)
        a, _, _ = dp.scale_channel(job, h, arith.FIXED)
        assert (np.abs(a[:, 0]) == 1 << 13).all()
        rec = dp.factorize(job, h, 1 << 15, 20, arith.FIXED)
        assert rec.r_diag[0, 0] == (1 << 16) - 1
        assert gen_qr_cases.reconstruction_error(job, h[0], rec) <= 2.5


@check
def eight_antenna_widths_and_signs():
    """At eight antennas R, z, symbols and metrics fit their fields, and LLR signs agree with the
    floating-point run."""
    for mods, snr, mode, wanted in (((1, 1, 1, 1), 6, dp.SU, 0), ((4, 0, 3, 2), 24, dp.SU, 0),
                                    ((0, 4, 0, 0), 24, dp.MU, 1), ((4,), 16, dp.SU, 0)):
        job, q = fixed_case8(24, 400, mods, snr, mode, wanted)
        job.llr_clip = 90
        llr = {}
        for name, ar in (("fixed", arith.FIXED), ("real", arith.REAL)):
            rec = dp.factorize(job, q.h, q.nvi_m, q.nvi_e, ar)
            sb = dp.rotate(job, rec, q.y, ar)
            if name == "fixed":
                assert (rec.r_diag >= 0).all() and rec.r_diag.max() < 1 << (dp.R_BITS - 1)
                assert np.abs(sb.z).max() < 1 << (dp.Z_BITS - 1)
            llr[name] = dp.detect_job(job, sb, ar)
        assert (llr["fixed"] != 0).all() and (np.abs(llr["fixed"]) <= 90).all()
        # QPSK beside a 1024-QAM wanted layer is the loosest of these
        assert np.mean(np.sign(llr["fixed"]) != np.sign(llr["real"])) < 5e-3


@check
def eight_antenna_framing():
    """Two beats an RE with the half flag, RX_HALF on a lost or extra half, JOB_CUT on a start
    where a second beat is expected, and five-beat channel packets."""
    y = np.zeros((4, 2), dtype=np.int64)

    def beat(start, half, last, tag=2):
        return fr.RxBeat(y, start, tag if start else (tag & 0xFE) | half, last)

    jobs = [dp.Job(tag=2, re_count=3, ant8=True), dp.Job(tag=4, re_count=2, ant8=True)]
    good = [beat(True, 0, False), beat(False, 1, False), beat(False, 0, False),
            beat(False, 1, False), beat(False, 0, False), beat(False, 1, True)]
    out = fr.frame_rx(jobs[:1], good, fr.Outcome())
    assert [r.y.shape for r in out.res[0]] == [(8, 2)] * 3 and not out.errors
    lost = good[:3] + good[4:]
    out = fr.frame_rx(jobs[:1], lost, fr.Outcome())
    assert [(r.index, r.fill) for r in out.res[0]] == [(0, False), (1, True)]
    assert out.errors == {"RX_HALF"}
    early = good[:2] + [beat(False, 0, True)]
    assert fr.frame_rx(jobs[:1], early, fr.Outcome()).errors == {"RX_HALF"}
    cut = good[:3] + [beat(True, 0, False, 4), beat(False, 1, False, 4),
                      beat(False, 0, False, 4), beat(False, 1, True, 4)]
    out = fr.frame_rx(jobs, cut, fr.Outcome())
    assert [(r.index, r.fill) for r in out.res[0]] == [(0, False), (1, True)]
    assert len(out.res[1]) == 2 and out.errors == {"JOB_CUT"}
    # a four-antenna job reads TUSER[1] as a tag bit
    four = [dp.Job(tag=3, re_count=2)]
    out = fr.frame_rx(four, [fr.RxBeat(y, True, 3, False), fr.RxBeat(y, False, 3, True)],
                      fr.Outcome())
    assert len(out.res[0]) == 2 and not out.errors

    ch = [fr.ChBeat(data=b, start=b == 0, end=True, tag=2, last=b == 4) for b in range(5)]
    out = fr.frame_ch([dp.Job(tag=2, ant8=True)], ch, fr.Outcome())
    assert out.groups[0][0].words == (0, 1, 2, 3, 4) and not out.errors
    out = fr.frame_ch([dp.Job(tag=2)], ch, fr.Outcome())
    assert out.groups[0][0].err and out.errors == {"CH_LONG"}
    h = np.arange(64).reshape(4, 8, 2) - 32
    words = gtc.channel_words(h, 0x8001, 9)
    assert len(words) == 5
    back, nvi_m, nvi_e = gtc.group_from_words(words)
    assert np.array_equal(back, h) and (nvi_m, nvi_e) == (0x8001, 9)


@check
def ant8_register_and_record_layout():
    """ANT8 is DESC_CFG bit 5, and the 1.2 structs carry the antenna bits and eight antennas."""
    job = dp.Job(mode=dp.MU, rank=3, wanted=2, ant8=True, tag=0x11)
    words = regmap.register_words(job)
    assert words[regmap.DESC_CFG] >> 4 & 3 == 2 and regmap.job_from_words(words).ant8
    assert records.desc(job, records.LAYOUT_12).width == records.desc(job).width + 1
    rec = dp.factorize(job, np.zeros((1, 4, 8, 2), dtype=np.int64), 0, 0, arith.FIXED)
    bits = records.rec(rec, 0, 5, 1, job)
    assert records.CTX_BITS == 4
    assert bits.width == (2 + 4 * 8 * 2 * 16 + 4 * 17 + 12 * 17 + 8 + 12 + 5 + 5 + 16 + 5 + 16 + 6
                          + 4 + 1)
    assert bits.value >> (bits.width - 2) == 1
    # a zero noise weight takes the largest PED shift and the capped prior weight
    assert (rec.pshift[0], rec.wy[0], rec.wsh[0]) == (31, 1 << 14, 7)
    assert (bits.value >> 27) & ((1 << 26) - 1) == (31 << 21) | (1 << 19) | 7



# Column shift, rotated-vector bound and distances


def shift_jobs():
    """Jobs in which a weak column beside strong ones takes a column shift."""
    jobs = []
    for antennas in (2, 4, 8):
        for mode, rank, mods, wanted in ((dp.SU, 2, (0, 4), 0), (dp.SU, 4, (4, 0, 0, 0), 0),
                                         (dp.MU, 4, (4, 0, 0, 0), 0), (dp.MU, 2, (0, 4), 1),
                                         (dp.SU, 4, (0, 4, 3, 4), 0), (dp.SU, 3, (1, 1, 1), 0),
                                         (dp.SU, 4, (0, 0, 0, 0), 0), (dp.SFBC, 2, (4, 4), 0),
                                         (dp.SU, 1, (4,), 0)):
            if antennas == 2 and rank > 2:
                continue
            jobs.append(dp.Job(mode=mode, rank=rank, wanted=wanted, ant2=antennas == 2,
                               ant8=antennas == 8, mods=tuple(mods) + (mods[0],) * (4 - rank)))
    return jobs


def shift_case(seed, job, count, snr_db, spread=True):
    """Rayleigh groups whose columns differ in strength by up to 2^5 when spread."""
    rng = np.random.default_rng(seed)
    batch = st.rayleigh_batch(rng, count, job.antennas, [int(dp.qm(m)) for m in job.mods[:job.rank]])
    if spread:
        batch.h = batch.h * np.power(2.0, -rng.uniform(0, 5, size=(count, 1, job.rank)))
    return st.quantize(batch, 10.0 ** (-snr_db / 10.0), antennas=max(job.antennas, 4))


@check
def column_shifts_and_r_entries():
    """d_l lies in 0 to 7 and is 0 on inactive columns, A stays within 2^13, R of a column with
    d = 1 equals its update coefficient c where c does not saturate, and a weak column beside QPSK
    mostly takes a shift of 3 or more."""
    shifted = [0] * (dp.COL_SHIFT_MAX + 1)
    for index, job in enumerate(shift_jobs()):
        q = shift_case(40 + index, job, 300, 30)
        a, g, d = dp.scale_channel(job, q.h, arith.FIXED)
        assert ((d >= 0) & (d <= dp.COL_SHIFT_MAX)).all()
        assert not d[:, job.layers:].any()
        assert np.abs(a).max() <= 1 << (dp.SCALED_MSB + 1)
        for value in range(dp.COL_SHIFT_MAX + 1):
            shifted[value] += int(np.sum(d[:, :job.layers] == value))
        _, _, _, entries, update = dp._mgs(arith.FIXED, a, job.layers, False, d)
        plain = np.broadcast_to((d == 1)[:, None, :, None], entries.shape)
        plain = plain & (np.abs(update) < (1 << 15) - 1)
        assert np.array_equal(entries[plain], update[plain])
        if job.mods[:2] == (0, 4) and job.mode == dp.SU:
            assert (d[:, 1] >= 3).mean() > 0.5
    assert all(shifted), shifted


@check
def rotated_vector_within_bound():
    """|z_k| <= B_k on every part, B_k < 2^23, and the bound holds the samples that a symbol
    could have produced: without noise it only acts where R(k,k) is below 128, so that the rounding
    of y and H outweighs its margin of one step."""
    clamped = 0
    for index, job in enumerate(shift_jobs()):
        for snr, saturated in ((40, False), (55, True), (200, False)):
            q = shift_case(60 + index, job, 300, snr)
            y = np.clip(q.y * 8, -32768, 32767) if saturated else q.y
            rec = dp.factorize(job, q.h, q.nvi_m, q.nvi_e, arith.FIXED)
            sb = dp.rotate(job, rec, y, arith.FIXED)
            bound = dp.rotated_bound(job, rec)
            assert bound.max() < 1 << 23
            assert (np.abs(sb.z) <= bound[:, :, None]).all()
            if job.mode != dp.SFBC:
                assert not sb.z[:, job.rank:].any()
            cut = np.abs(rotated_unclamped(job, rec, y)) > bound[:, :, None]
            clamped += int(cut.sum())
            if snr == 200:
                assert not (cut & (rec.r_diag[:, :, None] >= 128)).any()
    assert clamped > 0


def rotated_unclamped(job, rec, y):
    """sat(rnd(S_k, g - 2), 23) before the clamp, for the positions the job uses."""
    y = np.array(y, dtype=np.int64)
    y[:, job.antennas:] = 0
    qr_, qi = rec.q[..., 0], rec.q[..., 1]
    yr, yi = y[:, None, :, 0], y[:, None, :, 1]
    s = np.stack([np.sum(qr_ * yr + qi * yi, axis=2), np.sum(qr_ * yi - qi * yr, axis=2)], axis=-1)
    z = dp.rotated_part(arith.FIXED, s, rec.gsh[:, None, None])
    if job.mode != dp.SFBC:
        z[:, job.rank:] = 0
    return z


@check
def ped_saturates_at_the_metric():
    """ssat(d, 21) is symmetric, PED = min(ssat(d, 21)^2 >> s, MET_MAX) for every shift s, a
    PED at s = 12 just fits the metric and below it saturates, and sums saturate at MET_MAX."""
    d = np.concatenate([np.arange(-(1 << 21), (1 << 21) + 1, 7),
                        [-(1 << 40), -(1 << 20), (1 << 20) - 1, 1 << 20, 1 << 40]])
    far = ((1 << 20) - 1) ** 2
    for s in range(32):
        ped = arith.FIXED.ped(d, s)
        assert np.array_equal(ped, arith.FIXED.ped(-d, s))
        assert ped.max() == min(far >> s, arith.MET_MAX)
        assert arith.FIXED.ped(np.array([-(1 << 40)]), s)[0] == ped.max()
    assert arith.FIXED.ped(np.array([1 << 20]), 12)[0] == far >> 12 < arith.MET_MAX
    assert arith.FIXED.ped(np.array([1 << 20]), 11)[0] == arith.MET_MAX
    top = far >> 12
    assert arith.FIXED.madd(top, top) == arith.MET_MAX
    gap = arith.MET_MAX - top
    assert arith.FIXED.madd(top, gap) == arith.MET_MAX and arith.FIXED.madd(top, gap - 1) == top + gap - 1


RECONSTRUCTION_BOUND = 2.5
# random jobs of 100 groups each
RECONSTRUCTION_JOBS = 120


@check
def reconstruction_in_common_scale():
    """Ac - Q R / 2^16 within 2.5 on every part, over the committed QR cases (which the generator
    must reproduce) and over random groups of every kind."""
    import gen_qr_cases as gqr
    committed = {}
    for name, seed, groups, plan, layout in (
            ("qr.txt", gqr.SEED, 600, gqr.plan4, records.LAYOUT_11),
            ("qr8.txt", gqr.SEED8, 480, gqr.plan8, records.LAYOUT_13)):
        rng = np.random.default_rng(seed)
        worst = {}
        lines = [gqr.case_line(rng, job, kind, worst, layout) for job, kind in plan(rng, groups)]
        text = (gqr.OUT.with_name(name)).read_text().splitlines()[1:]
        assert lines == text, f"{name} is not what the model writes"
        committed[name] = (len(lines), max(worst.values()))
    rng = np.random.default_rng(71)
    kinds = ("random", "weak", "strong", "deficient", "saturated", "single")
    largest, total = 0.0, 0
    for index in range(RECONSTRUCTION_JOBS):
        job = gqr.random_job(rng)
        if index % 3 == 2:
            job.ant2, job.ant8 = False, True
        kind = kinds[index % len(kinds)]
        antennas = dp.ANT_N if job.ant8 else dp.BEAT_ANT_N
        h = np.stack([gqr.channel(rng, kind, job, antennas) for _ in range(100)])
        rec = dp.factorize(job, h, 1 << 15, 20, arith.FIXED)
        largest = max(largest, gqr.reconstruction_errors(job, h, rec).max())
        total += len(h)
    print("  largest |Ac - QR|: " + ", ".join(f"{v[1]:.2f} over the {v[0]} groups of {k}"
                                             for k, v in committed.items())
          + f", {largest:.2f} over {total} random groups")
    assert max(v[1] for v in committed.values()) <= RECONSTRUCTION_BOUND
    assert largest <= RECONSTRUCTION_BOUND


@check
def apr_register_and_descriptor():
    """APR is DESC_CFG bit 28, a 1.2 job leaves it clear, and lcw_desc_t carries it on top."""
    job = dp.Job(mode=dp.SU, rank=2, mods=(4, 4, 1, 0), apr=True, tag=3)
    words = regmap.register_words(job)
    assert words[regmap.DESC_CFG] >> 28 == 1 and regmap.job_from_words(words).apr
    assert regmap.register_words(dp.Job())[regmap.DESC_CFG] >> 28 == 0
    bits = records.desc(job, records.LAYOUT_13)
    assert bits.width == records.desc(job, records.LAYOUT_12).width + 1
    assert bits.value >> (bits.width - 1) == 1


# Priors


PRIOR_JOBS = {
    "su-qpsk-2x2": dict(mode=dp.SU, rank=2, mods=(0, 0, 0, 0), ant2=True),
    "su-16qam-2x2": dict(mode=dp.SU, rank=2, mods=(1, 1, 1, 1), ant2=True),
    "su-256qam-2x2": dict(mode=dp.SU, rank=2, mods=(3, 3, 3, 3), ant2=True),
    "su-16qam-4x4": dict(mode=dp.SU, rank=4, mods=(1, 1, 1, 1)),
    "su-mixed-4x4": dict(mode=dp.SU, rank=4, mods=(2, 1, 3, 0)),
    "su-1024qam-4x3": dict(mode=dp.SU, rank=3, mods=(4, 0, 2, 0)),
    "mu-64qam-4x3": dict(mode=dp.MU, rank=3, mods=(0, 2, 0, 0), wanted=1),
    "mu-1024qam-4x4": dict(mode=dp.MU, rank=4, mods=(4, 0, 0, 0), wanted=0),
    "rank1-qpsk": dict(mode=dp.SU, rank=1, mods=(0, 0, 0, 0)),
    "rank1-256qam": dict(mode=dp.SU, rank=1, mods=(3, 3, 3, 3)),
    "rank1-1024qam": dict(mode=dp.SU, rank=1, mods=(4, 4, 4, 4)),
    "sfbc-16qam": dict(mode=dp.SFBC, rank=2, mods=(1, 1, 1, 1), ant2=True),
    "sfbc-1024qam": dict(mode=dp.SFBC, rank=2, mods=(4, 4, 4, 4), ant2=True),
}
# NVI_M 0x8000 at LLR scale 1.0: NVI_E 16 leaves the weight uncapped (8 metric units per LLR
# unit at g = 1), NVI_E 30 caps it
ZERO_CHANNEL_NVI_E = (16, 30)


def zero_channel_case(name, nvi_e, count=200, seed=5):
    """A prior job on an all-zero channel: LLRs and priors in group order."""
    job = dp.Job(apr=True, **PRIOR_JOBS[name])
    rng = np.random.default_rng([seed, nvi_e, len(name)])
    n = job.llr_count()
    prior = rng.integers(-128, 128, size=(count, n))
    prior[rng.random((count, n)) < 0.2] = 0
    h = np.zeros((count, 4, 4, 2), dtype=np.int64)
    y = np.zeros((count, 4, 2), dtype=np.int64)
    llr, dec = priors.detect(job, h, y, 0x8000, nvi_e, prior, arith.FIXED)
    return job, prior, llr, dec


def zero_channel_misses(names):
    """Cases in which the extrinsic of a zero channel differs from the exact MAP's."""
    misses = []
    for nvi_e in ZERO_CHANNEL_NVI_E:
        for name in names:
            job, prior, llr, _ = zero_channel_case(name, nvi_e)
            if job.mode == dp.SFBC:
                # each symbol alone on a zero channel, whose MAP value is its own prior
                expected = np.zeros(prior.shape)
            else:
                rank = job.rank
                consts = [st.nr_constellation(int(dp.qm(m))) for m in job.mods[:rank]]
                zero = np.zeros((len(prior), 4, rank), dtype=complex)
                _, expected, _ = priors.exact_map(job, zero, np.zeros((len(prior), 4), dtype=complex),
                                                  np.ones(len(prior)), consts, prior)
            assert np.abs(expected).max() < 1e-9
            # a bit without a prior keeps the floor of 1
            with_prior = prior != 0
            wrong = np.flatnonzero(np.any(np.where(with_prior, llr != 0, np.abs(llr) != 1), axis=1))
            if len(wrong):
                i = wrong[0]
                misses.append(f"{name} NVI_E {nvi_e}: {len(wrong)} of {len(prior)} REs, e.g. priors "
                              f"{prior[i].tolist()} expected 0 where non-zero and 1 in magnitude "
                              f"elsewhere, seen {llr[i].tolist()}")
    return misses


@check
def zero_channel_priors_rank1_and_sfbc():
    """Rank 1 and SFBC on an all-zero channel send extrinsic 0 for every bit with a prior, as the
    exact max-log MAP does, at an uncapped and a capped weight."""
    misses = zero_channel_misses([n for n in PRIOR_JOBS if n.startswith(("rank1", "sfbc"))])
    assert not misses, "; ".join(misses)


@check
@known_failure("The lower stages and re-detection slice by distance alone, so on a zero channel "
               "they ignore the priors of the positions below the top and the list misses the "
               "candidates that follow them.")
def zero_channel_priors_search_modes():
    """Single-user rank 2 to 4 and multi-user on an all-zero channel send extrinsic 0 for every bit
    with a prior, as the exact max-log MAP does, at an uncapped and a capped weight."""
    misses = zero_channel_misses([n for n in PRIOR_JOBS if n.startswith(("su", "mu"))])
    for miss in misses:
        print(f"  {miss}")
    assert not misses, f"{len(misses)} cases differ"


@check
def p2_sibling_prior():
    """2x2 16-QAM on a zero channel with priors +50 on b0 and -50 on b2 of the layer at position 0:
    both bits send extrinsic 0 and the decision follows the priors."""
    for nvi_e in ZERO_CHANNEL_NVI_E:
        job = dp.Job(apr=True, **PRIOR_JOBS["su-16qam-2x2"])
        h = np.zeros((1, 4, 4, 2), dtype=np.int64)
        y = np.zeros((1, 4, 2), dtype=np.int64)
        rec = dp.factorize(job, h, 0x8000, nvi_e, arith.FIXED)
        start = 4 * int(rec.layer[0, 0])
        prior = np.zeros((1, 8), dtype=np.int64)
        prior[0, start], prior[0, start + 2] = 50, -50
        llr, dec = priors.detect(job, h, y, 0x8000, nvi_e, prior, arith.FIXED)
        assert llr[0, start] == 0 and llr[0, start + 2] == 0, (nvi_e, llr)
        assert dec[0, start] == 0 and dec[0, start + 2] == 1, (nvi_e, dec)


def weak_noise_misses(names, weights):
    """Cases in which a zero or tiny noise weight with strong priors sends an extrinsic value."""
    misses = []
    for name in names:
        kw = PRIOR_JOBS[name]
        mods = kw["mods"][:2 if kw["mode"] == dp.SFBC else kw["rank"]]
        job, q = fixed_case(31, 200, 2 if kw.get("ant2") else 4, mods, 20, kw["mode"],
                            kw.get("wanted", 0))
        job.ant2, job.apr = bool(kw.get("ant2")), True
        rng = np.random.default_rng(32)
        prior = rng.choice([-128, -127, -100, 100, 127, 0], size=(200, job.llr_count()))
        for nvi_m, nvi_e in weights:
            llr, _ = priors.detect(job, q.h, q.y, nvi_m, nvi_e, prior, arith.FIXED)
            wrong = np.flatnonzero(np.any(np.where(prior != 0, llr != 0, np.abs(llr) != 1), axis=1))
            if len(wrong):
                i = wrong[0]
                misses.append(f"{name} NVI_M {nvi_m:#x} NVI_E {nvi_e}: {len(wrong)} of 200 REs, e.g. "
                              f"priors {prior[i].tolist()}, seen {llr[i].tolist()}")
    return misses


ZERO_WEIGHTS = ((0, 0), (0, 40))
TINY_WEIGHTS = ((0x8000, 63), (0xFFFF, 63))


@check
def zero_noise_weight_gives_zero_extrinsic():
    """NVI_M 0 (the zero groups of the channel error policy) in every mode, and a tiny noise weight
    in rank 1 and SFBC, send extrinsic 0 for every bit with a strong prior and 1 in magnitude for
    the others."""
    misses = weak_noise_misses(list(PRIOR_JOBS), ZERO_WEIGHTS)
    misses += weak_noise_misses([n for n in PRIOR_JOBS if n.startswith(("rank1", "sfbc"))],
                                TINY_WEIGHTS)
    assert not misses, "; ".join(misses)


@check
@known_failure("As on a zero channel, the lower stages and re-detection slice by distance alone "
               "while the penalties outweigh every distance.")
def tiny_noise_weight_search_modes():
    """A tiny noise weight with strong priors in single-user rank 2 to 4 and multi-user sends
    extrinsic 0 for every bit with a prior and 1 in magnitude for the others."""
    misses = weak_noise_misses([n for n in PRIOR_JOBS if n.startswith(("su", "mu"))], TINY_WEIGHTS)
    for miss in misses:
        print(f"  {miss}")
    assert not misses, f"{len(misses)} cases differ"


@check
def zero_priors_are_no_priors():
    """A prior job whose priors are all zero sends exactly the LLRs of the same job without
    priors, in the fixed-point and the floating-point run."""
    for index, (name, kw) in enumerate(PRIOR_JOBS.items()):
        count = 200
        antennas = 2 if kw.get("ant2") else 4
        mods = kw["mods"][:2 if kw["mode"] == dp.SFBC else kw["rank"]]
        job, q = fixed_case(40 + index, count, antennas, mods, 18, kw["mode"], kw.get("wanted", 0))
        job.ant2 = bool(kw.get("ant2"))
        for ar in (arith.FIXED, arith.REAL):
            plain, _ = priors.detect(job, q.h, q.y, q.nvi_m, q.nvi_e, None, ar)
            job.apr = True
            zero, _ = priors.detect(job, q.h, q.y, q.nvi_m, q.nvi_e,
                                    np.zeros((count, job.llr_count()), dtype=np.int64), ar)
            job.apr = False
            assert np.array_equal(plain, zero), name


@check
def prior_conversion_weight():
    """SEED[0] = 32514 and SEED[63] = 16448, the weight Y 2^-u lies within 2^-12 of 2^T / G below
    the cap, every penalty fits 14 bits, and a = -128 converts as -127."""
    assert arith.RECIP_SEED[0] == 32514 and arith.RECIP_SEED[63] == 16448
    gain = np.arange(1, 1 << 16)
    for t in (-20, 0, 5, 10, 23, 40):
        wy, wsh = arith.FIXED.weight(gain, np.full(len(gain), t))
        e = t - arith.msb(gain) - 1
        free = e < arith.WEIGHT_CAP_E
        assert (wy[~free] == 1 << 14).all() and (wsh[~free] == 7).all()
        assert (wy < 1 << 16).all() and (wsh < 32).all() and (wsh[free] >= 8).all()
        exact = np.power(2.0, t) / gain
        seen = wy * np.power(2.0, -wsh.astype(np.float64))
        close = free & (wsh < 31)
        assert not close.any() or np.max(np.abs(seen[close] / exact[close] - 1)) < 2.0 ** -12
        pen = arith.FIXED.penalty(np.full(len(gain), -128), wy, wsh)
        assert np.array_equal(pen, arith.FIXED.penalty(np.full(len(gain), 127), wy, wsh))
        assert pen.max() < 1 << arith.PEN_BITS
    wy, wsh = arith.FIXED.weight(np.array([0]), np.array([3]))
    assert (wy[0], wsh[0]) == (1 << 14, 7)


@check
def metric_scale_examples():
    """The worked examples of doc/detection.rst: NVI_M 0x8000, NVI_E 20, g = 8 at scale 1.0 give
    G = 128, s = 20, T = 10 and the weight Y = 32766, u = 12, and a 16-QAM real part with priors
    +40 on b0 and -20 on b2 at Y = 2^14, u = 12 pays 0, 80, 160 and 240 at 3, 1, -3 and -1."""
    assert arith.FIXED.gain(0x8000, 0x100) == 128
    s = arith.ped_shift(0x8000, 0x100, 20, 8)
    t = dp.llr_shift(20, s, 8)
    assert (s, t) == (20, 10)
    wy, wsh = arith.FIXED.weight(np.array([128]), np.array([t]))
    assert (wy[0], wsh[0]) == (32766, 12)
    prior = np.zeros((1, dp.POS_N, dp.BIT_N), dtype=np.int64)
    prior[0, 0, 0], prior[0, 0, 2] = 40, -20
    pen = arith.FIXED.penalty(prior, 1 << 14, 12)
    assert pen[0, 0, 0] == 160 and pen[0, 0, 2] == 80
    sb = dp.Sideband(z=np.zeros((1, 4, 2), dtype=np.int64), r_diag=np.zeros((1, 4), dtype=np.int64),
                     r_off=np.zeros((1, 6, 2), dtype=np.int64), layer=np.arange(4)[None],
                     mods=np.ones((1, 4), dtype=np.int64), gsh=np.ones(1, dtype=np.int64),
                     nvi_m=np.zeros(1, dtype=np.int64), nvi_e=np.zeros(1, dtype=np.int64),
                     pshift=np.zeros(1, dtype=np.int64), apr_nz=(prior != 0).astype(np.int64),
                     apr_neg=(prior < 0).astype(np.int64), apr_pen=pen)
    assert sb.penalty(0, 0, np.array([[3, 1, -3, -1]])).tolist() == [[0, 80, 160, 240]]


@check
def p4_priors_follow_the_layer_map():
    """4x4 with QPSK on layer 0 and 16-QAM on layers 1 to 3: priors in group order land at the
    position of their layer, and relabelling the layers (channel columns, modulations and prior
    bytes together) relabels the LLRs exactly, on REs whose sorted order differs from the output
    order."""
    rng = np.random.default_rng(61)
    count = 300
    mods = [2, 4, 4, 4]
    batch = st.rayleigh_batch(rng, count, 4, mods)
    q = st.quantize(batch, 10.0 ** (-16 / 10.0))
    job = dp.Job(mode=dp.SU, rank=4, mods=(0, 1, 1, 1), apr=True)
    bits = np.concatenate([batch.bits[:, l, :m] for l, m in enumerate(mods)], axis=1)
    prior = priors.gaussian_priors(rng, bits, 0.5)
    rec = dp.factorize(job, q.h, q.nvi_m, q.nvi_e, arith.FIXED)
    sb = dp.attach_priors(job, dp.rotate(job, rec, q.y, arith.FIXED), prior, arith.FIXED)
    assert np.any(rec.layer != np.arange(4), axis=1).mean() > 0.8
    rows = np.arange(count)
    for index, (layer, bit) in enumerate(priors.layer_bits(job)):
        pos = np.argmax(rec.layer == layer, axis=1)
        assert np.array_equal(sb.apr_nz[rows, pos, bit], (prior[:, index] != 0).astype(int))
        assert np.array_equal(sb.apr_neg[rows, pos, bit], (prior[:, index] < 0).astype(int))
    llr, _ = priors.detect(job, q.h, q.y, q.nvi_m, q.nvi_e, prior, arith.FIXED)
    starts = np.cumsum([0] + mods)
    for perm in ((2, 0, 3, 1), (3, 2, 1, 0), (1, 2, 3, 0)):
        moved = dp.Job(mode=dp.SU, rank=4, mods=tuple(job.mods[l] for l in perm), apr=True)
        take = np.concatenate([np.arange(starts[l], starts[l + 1]) for l in perm])
        seen, _ = priors.detect(moved, q.h[:, list(perm)], q.y, q.nvi_m, q.nvi_e,
                                prior[:, take], arith.FIXED)
        assert np.array_equal(seen, llr[:, take]), perm
    # multi-user: the wanted layer's bytes go to the top position wherever the layer was
    for wanted in range(4):
        mu = dp.Job(mode=dp.MU, rank=4, mods=(1, 1, 1, 1), wanted=wanted, apr=True)
        part = prior[:, 2:6]
        sb = dp.attach_priors(mu, dp.rotate(mu, dp.factorize(mu, q.h, q.nvi_m, q.nvi_e, arith.FIXED),
                                            q.y, arith.FIXED), part, arith.FIXED)
        assert np.array_equal(sb.apr_nz[:, 3, :4], (part != 0).astype(int))
        assert not sb.apr_nz[:, :3].any()


def main():
    passed = failed = known = 0
    for func in CHECKS:
        try:
            func()
            passed += 1
            note = " (listed as a known failure)" if func.__name__ in KNOWN else ""
            print(f"pass {func.__name__}{note}")
        except AssertionError as exc:
            if func.__name__ in KNOWN:
                known += 1
                print(f"KNOWN FAIL {func.__name__} {exc}\n  {KNOWN[func.__name__]}")
            else:
                failed += 1
                print(f"FAIL {func.__name__} {exc}")
    print(f"{passed} passed, {failed} failed, {known} known failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
