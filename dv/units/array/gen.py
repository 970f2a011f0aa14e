#!/usr/bin/env python3
"""Vectors for tb_array: jobs of PRBs with Gram and z ops interleaved at random.

Expected G', z' and sigma2' come from the reference model (gram_and_z and
normalize in gsic_model.numerics), and so does the factorization order of
each PRB (factor_order), which rank_order below cross-checks with the rule
written out on its own. So do the loads lam and estimates
IB of each SOFT PRB's vbar set (estimate_loads on the v of twelve sample
REs), the xbar entries x6 and the fill words ztilde' (soft_symbols,
ztilde_factors, ztilde). The loads lambda' of a SOFT PRB follow the rule
of the sigma2' floor, which soft_loads below writes out on its own.
dv/units/array_16x4 calls main() with a reduced build size.
Usage: gen.py BUILD_DIR
"""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from gsic_model.numerics import (GRAM_W, IB_FRAC, LAM_W, SIGMA2_MIN, estimate_loads, factor_order,  # noqa: E402
                                 gram_and_z, layer_loads, normalize, normalize_loads, rnd, sat, soft_symbols,
                                 ztilde, ztilde_factors)

NUM_ANT = 64
GROUP_RES = 16
ANT_CODE = {16: 0, 32: 1, 64: 2}
OPK_GRAM_LOAD, OPK_GRAM, OPK_GRAM_DIAG, OPK_Z = 0, 1, 2, 3
OP_SIC, OP_MMSE, OP_SOFT = 0, 1, 2
XBAR_W = 6
SAMPLE_RES = 12
LAM_MAX = (1 << LAM_W) - 1


def x6_word(x6):
    """Packed soft symbol: real part in the low XBAR_W bits, both two's complement."""
    mask = (1 << XBAR_W) - 1
    return ((int(x6[1]) & mask) << XBAR_W) | (int(x6[0]) & mask)


def soft_loads(lam, ib, k, sigma2):
    """sigma2' and lambda' of a SOFT PRB: sigma2' = max(SIGMA2_MIN, rnd(sigma2, k)),
    and where the floor binds (rnd(sigma2, k) < SIGMA2_MIN) every load is
    max(sigma2', rnd(SIGMA2_MIN IB_i, 10)), else max(sigma2', rnd(lam_i, k))."""
    sigma2p = max(SIGMA2_MIN, rnd(int(sigma2), k))
    if rnd(int(sigma2), k) < SIGMA2_MIN:
        return sigma2p, [max(sigma2p, rnd(SIGMA2_MIN * int(value), IB_FRAC)) for value in ib]
    return sigma2p, [max(sigma2p, rnd(int(value), k)) for value in lam]


def rank_order(diagonal):
    """Order and rank of a PRB's layers: each layer's rank is the number of
    layers whose stored diagonal is larger, or equal with a lower index, and
    the order is the inverse of the rank."""
    layers = len(diagonal)
    rank = [sum(1 for j in range(layers) if diagonal[j] > diagonal[i] or (diagonal[j] == diagonal[i] and j < i))
            for i in range(layers)]
    order = [0] * layers
    for i, position in enumerate(rank):
        order[position] = i
    return order, rank


def squares(target, count=4):
    """count integers in [-32767, 32767] whose squares sum to target, or None."""
    if target and target % 4 == 0:
        half = squares(target // 4, count)
        return None if half is None else [2 * value for value in half]
    if count == 1:
        root = math.isqrt(target)
        return [root] if root * root == target and root <= 32767 else None
    root = min(math.isqrt(target), 32767)
    # The largest squares first, all of them for the last two
    tries = root + 1 if count == 2 else 64
    for value in range(root, max(-1, root - tries), -1):
        rest = squares(target - value * value, count - 1)
        if rest is not None:
            return [value] + rest
    return None


def make_priors(rng, n_re, qam, kind):
    """Prior codes [n_re, sum of Qm] of one PRB, layers in order, bits b0 first.
    A split PRB has no prior on its even layers and sure ones on the odd."""
    width = sum(2 * (code + 1) for code in qam)
    if kind == "zero":
        return np.zeros((n_re, width), dtype=np.int64)
    if kind == "split":
        edges = np.cumsum([0] + [2 * (code + 1) for code in qam])
        codes = rng.choice([-128, -127, 127], size=(n_re, width)).astype(np.int64)
        for layer in range(0, len(qam), 2):
            codes[:, edges[layer]:edges[layer + 1]] = 0
        return codes
    if kind == "sure":
        return rng.choice([-128, -127, 127], size=(n_re, width)).astype(np.int64)
    if kind == "mild":
        return np.clip(np.round(rng.normal(0, 12, size=(n_re, width))), -128, 127).astype(np.int64)
    return rng.integers(-128, 128, size=(n_re, width)).astype(np.int64)


def word(i_part, q_part):
    return ((int(q_part) & 0xFFFF) << 16) | (int(i_part) & 0xFFFF)


def lane_words(samples, ant, rng, lanes=NUM_ANT):
    """One word per lane of a column or RE; lanes at or above ant carry junk."""
    out = [word(samples[a, 0], samples[a, 1]) for a in range(ant)]
    out += [int(rng.integers(0, 1 << 32)) for _ in range(lanes - ant)]
    return out


def make_h(rng, ant, layers, kind):
    if isinstance(kind, tuple) and kind[0] == "diag":
        # ("diag", G per layer): orthogonal columns, two antennas each, with
        # exactly the given G[i][i]
        h = np.zeros((ant, layers, 2), dtype=np.int64)
        for layer, target in enumerate(kind[1]):
            parts = squares(int(target))
            assert parts is not None and 2 * layer + 1 < ant, target
            h[2 * layer:2 * layer + 2, layer, :] = np.array(parts).reshape(2, 2)
        return h
    if isinstance(kind, tuple):
        # ("exponent", k): column 0 alone sets the exponent, with G[0][0]
        # about 1.4 * 2^(k + 15), clear of both ends of its binade
        level = int(round(np.sqrt(1.4 * 2.0 ** (kind[1] + 15) / ant)))
        h = np.clip(np.round(rng.normal(0, level / 4, size=(ant, layers, 2))), -32768, 32767).astype(np.int64)
        h[:, 0, :] = (level, 0)
        return h
    if kind == "zero":
        return np.zeros((ant, layers, 2), dtype=np.int64)
    if kind == "full":
        return np.full((ant, layers, 2), -32768, dtype=np.int64)
    if kind == "tiny":
        return rng.integers(-3, 4, size=(ant, layers, 2))
    scale = int(rng.choice([2000, 8000, 20000, 32767]))
    h = np.clip(np.round(rng.normal(0, scale / 2.5, size=(ant, layers, 2))), -32768, 32767)
    h = h.astype(np.int64)
    if kind == "same" and layers > 1:
        h[:, 1, :] = h[:, 0, :]
        h[:, layers - 1, :] = h[:, 0, :]
    if kind == "zerocol":
        h[:, int(rng.integers(0, layers)), :] = 0
    return h


def make_y(rng, ant, n_re, big):
    scale = 32767 if big else int(rng.choice([1000, 6000, 16000]))
    y = np.clip(np.round(rng.normal(0, scale / 2, size=(n_re, ant, 2))), -32768, 32767)
    return y.astype(np.int64)


def gram_ops(layers, par):
    ops = []
    for col in range(layers):
        ops.append((OPK_GRAM_DIAG, par, col, col, col, 0, par, int(layers == 1)))
    for j in range(1, layers):
        ops.append((OPK_GRAM_LOAD, par, j, j, j, 0, par, 0))
        for i in range(j):
            ops.append((OPK_GRAM, par, i, i, j, 0, par, int(j == layers - 1 and i == j - 1)))
    return ops


def z_ops(layers, par, perm, n_re):
    ops = []
    for re in range(n_re):
        slot = re % GROUP_RES
        for pos in range(layers):
            ops.append((OPK_Z, par, perm[pos], slot, pos, int(pos == 0), par, int(pos == layers - 1)))
    return ops


def interleave(rng, grams, zs, layers, mix):
    """Merge per-PRB Gram and z op lists the way the scheduler may.

    Gram(q) comes after Gram(q-1) and after every z op of PRB q-2 (same
    bank and exponent register), and z(q) after Gram(q). Without mix a Gram
    runs whole at an RE boundary, as gsic_sched issues it; with mix its ops
    slip in between z ops at any op boundary.
    """
    n = len(grams)
    out = []
    g_prb, g_pos, z_prb, z_pos = 0, 0, 0, 0
    while z_prb < n:
        gram_ok = g_prb < n and (g_prb < 2 or z_prb > g_prb - 2)
        z_ok = z_prb < g_prb
        at_boundary = z_pos % layers == 0
        if gram_ok and not mix:
            pick_gram = g_pos > 0 or at_boundary or not z_ok
        else:
            pick_gram = gram_ok and (not z_ok or rng.random() < 0.15)
        if pick_gram:
            if g_pos == 0:
                out.append(("hload", g_prb))
            out.append(("op", grams[g_prb][g_pos]))
            g_pos += 1
            if g_pos == len(grams[g_prb]):
                g_prb, g_pos = g_prb + 1, 0
        elif z_ok:
            out.append(("op", zs[z_prb][z_pos]))
            z_pos += 1
            if z_pos == len(zs[z_prb]):
                z_prb, z_pos = z_prb + 1, 0
        else:
            raise RuntimeError("interleave stuck")
    return out


def emit_job(f, rng, ant, layers, sigma2, prbs, mix, note, lanes=NUM_ANT, op=OP_SIC, soft=None, loads=None):
    """prbs: list of (h kind, n_re, big y) per PRB; lanes is the build's NUM_ANT.

    A SOFT job passes soft = (qam per layer, prior_exp, prior kind per PRB);
    its order is the identity, its loads lam and estimates IB are the
    model's from the v of the PRB's first twelve REs (or lam from loads[q]
    where given), its lambda' those of soft_loads, the xbar entries are the
    model's x6 and the fill words its ztilde'. Other jobs expect x6 = 0, z'
    in the fill word and sigma2' in every load lane. Every job expects the
    model's factorization order. Returns (k, lam, IB, lambda', order) per
    PRB.
    """
    grams, zs, hs, ys, expect_g, expect_z, expect_s, lams = [], [], [], [], [], [], [], []
    exponents = []
    orders = []
    entries = []
    qam = soft[0] if soft else [0] * layers
    for q, (kind, n_re, big) in enumerate(prbs):
        par = q % 2
        h = make_h(rng, ant, layers, kind)
        y = make_y(rng, ant, n_re, big)
        perm = list(rng.permutation(layers))
        g_raw, z_raw = gram_and_z(h, y)
        x6 = np.zeros((n_re, layers, 2), dtype=np.int64)
        lam = None
        ib = None
        if soft:
            perm = list(range(layers))
            rows = max(n_re, SAMPLE_RES)
            priors = make_priors(rng, rows, qam, soft[2][q])
            edges = np.cumsum([0] + [2 * (code + 1) for code in qam])
            v = np.zeros((rows, layers), dtype=np.int64)
            for layer, code in enumerate(qam):
                x6_all, v[:, layer], _parts = soft_symbols(priors[:, edges[layer]:edges[layer + 1]], code, soft[1])
                x6[:, layer] = x6_all[:n_re]
            estimate = estimate_loads(v[:SAMPLE_RES], sigma2)
            lam, ib = estimate["lam"], estimate["IB"]
            if loads is not None and loads[q] is not None:
                lam = np.asarray(loads[q], dtype=np.int64)
            assert all(0 <= int(value) <= LAM_MAX for value in lam)
            lams.append((q, [int(value) for value in lam], [int(value) for value in ib]))
        # The model's sigma2' of SIC and MMSE, which the floor now gives in
        # every op
        _m, k, gfull, sigma2p, zp = normalize(g_raw, z_raw, sigma2, lam)
        if soft:
            sigma2p, lamp = soft_loads(lam, ib, int(k), sigma2)
        else:
            lamp = normalize_loads([sigma2] * layers, k, sigma2p)
        assert sigma2p == max(SIGMA2_MIN, rnd(int(sigma2), int(k)))
        order = [int(layer) for layer in factor_order(gfull)]
        own_order, rank = rank_order([int(gfull[i, i, 0]) for i in range(layers)])
        assert order == own_order, f"{note}: factor_order {order}, by the rule {own_order}"
        orders.append((q, order, rank))
        exponents.append((int(k), lam, ib, [int(value) for value in lamp], order))
        factors = ztilde_factors(lamp, qam)
        if soft:
            zp = ztilde(zp, x6, qam, factors)
            entries.extend(x6_word(x6[r, layer]) for r in range(n_re) for layer in range(layers))
        grams.append(gram_ops(layers, par))
        zs.append(z_ops(layers, par, perm, n_re))
        hs.append([lane_words(h[:, col, :], ant, rng, lanes) for col in range(layers)])
        ys.extend(lane_words(y[r], ant, rng, lanes) for r in range(n_re))
        gw = [(q, col, col, int(gfull[col, col, 0]), 0) for col in range(layers)]
        for j in range(1, layers):
            for i in range(j):
                gw.append((q, i, j, int(gfull[i, j, 0]), int(gfull[i, j, 1])))
        expect_g.extend(gw)
        expect_s.append((q, int(sigma2p), int(k), [int(c) for c in factors], [int(c) for c in lamp]))
        for r in range(n_re):
            for pos in range(layers):
                col = perm[pos]
                expect_z.append((r % GROUP_RES, pos, int(zp[r, col, 0]), int(zp[r, col, 1]),
                                 x6_word(x6[r, col])))
    seq = interleave(rng, grams, zs, layers, mix)
    qam_word = sum(code << (2 * layer) for layer, code in enumerate(qam))
    f.write(f"job {ANT_CODE[ant]} {layers} {sigma2} {len(prbs)} {op} {qam_word:08x} {note}\n")
    for q, cols in enumerate(hs):
        for col, words in enumerate(cols):
            f.write(f"h {q} {col} " + " ".join(f"{w:08x}" for w in words) + "\n")
    for r, words in enumerate(ys):
        f.write(f"y {r} " + " ".join(f"{w:08x}" for w in words) + "\n")
    for item in seq:
        if item[0] == "hload":
            f.write(f"l {item[1]}\n")
        else:
            f.write("o " + " ".join(str(v) for v in item[1]) + "\n")
    for q, row, col, re, im in expect_g:
        f.write(f"g {q} {row} {col} {re} {im}\n")
    for q, lam, ib in lams:
        f.write(f"a {q} " + " ".join(str(value) for value in lam) + "\n")
        f.write(f"b {q} " + " ".join(str(value) for value in ib) + "\n")
    for q, order, rank in orders:
        f.write(f"r {q} " + " ".join(str(value) for value in order + rank) + "\n")
    for q, s2, k, factors, lamp in expect_s:
        f.write(f"s {q} {s2} {k} " + " ".join(str(c) for c in factors + lamp) + "\n")
    for slot, pos, re, im, x6w in expect_z:
        f.write(f"z {slot} {pos} {re} {im} {x6w}\n")
    for word in entries:
        f.write(f"x {word}\n")
    f.write("end\n")
    return exponents


def norm_vectors(f, rng):
    """Edge values of the shift, round and saturate step, every shift."""
    top = (1 << 39) - 1
    for shift in range(-15, 26):
        values = {0, 1, -1, top, -top - 1}
        for edge in [(1 << (GRAM_W - 1)) - 1, 1 << (GRAM_W - 1), (1 << (GRAM_W + 1)) - 1, 1 << (GRAM_W + 1)]:
            for delta in (-1, 0, 1):
                for sign in (1, -1):
                    if shift > 0:
                        base = edge << shift
                        for half in (-(1 << (shift - 1)), 0, (1 << (shift - 1)) - 1):
                            values.add(sign * (base + half) + delta)
                    else:
                        values.add(sign * (edge >> -shift) + delta)
        # Around the normalizer's own 20-bit intermediate, w = x / 2^(shift-1)
        for w in ((1 << 19) - 1, 1 << 19, (1 << 18) - 1, 1 << 18, (1 << 18) + 1):
            for sign in (1, -1):
                if shift > 0:
                    for low in (0, (1 << (shift - 1)) - 1):
                        values.add(sign * w * (1 << (shift - 1)) + low)
                else:
                    values.add((sign * w) >> (1 - shift))
        values.update(int(v) for v in rng.integers(-top - 1, top, size=8))
        values.update(int(v) >> int(rng.integers(0, 39)) for v in rng.integers(-top - 1, top, size=8))
        for x in sorted(values):
            if -top - 1 <= x <= top:
                f.write(f"{x} {shift + 15} {sat(rnd(x, shift), GRAM_W)}\n")


def reduced_jobs(f, rng, lanes, max_layers):
    """The same kinds of job for a reduced build of lanes antennas."""
    def job(ant, layers, sigma2, prbs, mix, note, **kwargs):
        emit_job(f, rng, ant, layers, sigma2, prbs, mix, note, lanes, **kwargs)

    job(lanes, min(4, max_layers), 1 << 26, [("rand", 20, False), ("same", 18, False), ("rand", 9, False)],
        True, "identical_columns")
    job(lanes, 1, 1, [("zero", 5, False), ("tiny", 7, True)], True, "zero_channel_l1")
    job(lanes, max_layers, 1, [("zero", 3, False), ("rand", 17, False)], True, f"zero_channel_l{max_layers}")
    job(lanes, min(3, max_layers), (1 << 32) - 1, [("rand", 12, True), ("full", 6, True)], True, "sigma2_max")
    job(min(32, lanes), 2, 1, [("tiny", 11, False), ("tiny", 4, True), ("zerocol", 13, False)], True,
        "negative_exponent")
    job(lanes, max_layers, 37, [("full", 8, True), ("rand", 8, True)], False, "full_scale")
    antennas = [ant for ant in (16, 32, 64) if ant <= lanes]
    for index in range(9):
        ant = antennas[index % len(antennas)]
        layers = int(rng.integers(1, max_layers + 1))
        sigma2 = int(rng.choice([1, 1 << 20, 1 << 26, int(rng.integers(1, 1 << 32))]))
        n_prb = int(rng.integers(2, 5))
        kinds = ["rand", "rand", "rand", "zerocol", "same", "tiny"]
        prbs = [(kinds[int(rng.integers(0, len(kinds)))], int(rng.integers(1, 40)), bool(rng.random() < 0.3))
                for _ in range(n_prb)]
        job(ant, layers, sigma2, prbs, True, f"random_{index}", op=OP_MMSE if index % 2 else OP_SIC)
    job(lanes, min(4, max_layers), 1 << 24, [("rand", 144, False), ("rand", 144, False), ("rand", 144, False)],
        False, "rate")
    cut_jobs(job, lanes, max_layers)


def cut_jobs(job, lanes, max_layers):
    """Jobs that tb_array ends at a read cut, Grams whole at RE boundaries."""
    job(lanes, min(4, max_layers), 1 << 24, [("rand", 20, False), ("rand", 20, False), ("rand", 20, False)],
        False, "cut_wait")
    job(min(32, lanes), 1, 1 << 20, [("rand", 12, False), ("rand", 12, False), ("rand", 12, False)],
        False, "cut_first")


def soft_jobs(emit, lanes, max_layers):
    """SOFT jobs, drawn from their own generator so that the other jobs keep
    their vectors: modulation mixes, prior kinds and the corners of the add."""
    rng = np.random.default_rng(20261221)

    def job(layers, sigma2, prbs, qam, prior_exp, kinds, mix, note, ant=lanes, loads=None):
        emit(rng, ant, layers, sigma2, prbs, mix, note, op=OP_SOFT, soft=(qam, prior_exp, kinds), loads=loads)

    mixed = [code % 4 for code in range(max_layers)]
    job(min(4, max_layers), 1 << 26, [("rand", 20, False), ("rand", 18, False), ("rand", 9, False)],
        [0, 1, 2, 3][:min(4, max_layers)], 0, ["rand", "sure", "mild"], True, "soft_mixed")
    job(max_layers, 1 << 20, [("rand", 17, False), ("rand", 16, True)], mixed, 3, ["sure", "rand"], True,
        f"soft_mixed_l{max_layers}")
    job(1, 1 << 24, [("rand", 13, False), ("rand", 12, False), ("rand", 11, False)], [3], -4,
        ["sure", "rand", "sure"], True, "soft_l1_256")
    job(1, 1, [("tiny", 9, True), ("rand", 7, False)], [1], 2, ["rand", "sure"], True, "soft_l1_16")
    # One layer, Grams back to back with no gaps: the second Gram's diagonal
    # reaches the head just as the first one's loads are flushed
    job(1, 1 << 20, [("rand", 4, False), ("rand", 4, False), ("rand", 4, False)], [2], 0,
        ["sure", "rand", "sure"], False, "soft_l1_back_to_back")
    job(min(2, max_layers), (1 << 32) - 1, [("rand", 12, True), ("full", 10, True)], [3, 3][:min(2, max_layers)],
        1, ["sure", "sure"], True, "soft_saturate")
    job(min(3, max_layers), 37, [("full", 8, True), ("same", 8, True)], [0, 0, 0][:min(3, max_layers)], -1,
        ["sure", "rand"], False, "soft_qpsk_full")
    job(min(4, max_layers), 1 << 22, [("rand", 10, False), ("zero", 6, False)], [2] * min(4, max_layers), 0,
        ["zero", "rand"], True, "soft_zero_priors")
    # The largest exponent: full-scale H (G[i][i] = 2^37) and the largest
    # load the model forms (sigma2 = 2^32 - 1 at the smallest estimate,
    # just above 2^38) give k = 23. The loads of the other layers and PRBs
    # keep k high with lambda' spread out.
    top = min(4, max_layers)
    lam_top = int(layer_loads(np.array([int(estimate_loads(np.zeros((12, 1), dtype=np.int64),
                                                            (1 << 32) - 1)["IB"][0])]), (1 << 32) - 1)[0])
    job(top, (1 << 32) - 1, [("full", 6, True), ("full", 5, True), ("rand", 7, True)], [3, 0, 2, 1][:top], 0,
        ["sure", "rand", "sure"], True, "soft_exponent_23",
        loads=[[lam_top] + [lam_top >> (3 * j) for j in range(1, top)],
               [(1 << 32) - 1 + j for j in range(top)], None])
    # Loads far apart at a small sigma2, one layer at the top of the exponent
    job(min(3, max_layers), 1 << 8, [("rand", 9, False), ("tiny", 8, False)], [1, 3, 0][:min(3, max_layers)], 0,
        ["sure", "sure"], True, "soft_loads_spread",
        loads=[[1 << 8, 1 << 34, 300][:min(3, max_layers)], [1 << 8, 1 << 12, 1 << 20][:min(3, max_layers)]])
    antennas = [ant for ant in (16, 32, 64) if ant <= lanes]
    for index in range(6):
        layers = int(rng.integers(1, max_layers + 1))
        qam = [int(code) for code in rng.integers(0, 4, size=layers)]
        sigma2 = int(rng.choice([1, 1 << 20, 1 << 26, int(rng.integers(1, 1 << 32))]))
        n_prb = int(rng.integers(2, 5))
        prbs = [(["rand", "rand", "zerocol", "same", "tiny"][int(rng.integers(0, 5))], int(rng.integers(1, 40)),
                 bool(rng.random() < 0.3)) for _ in range(n_prb)]
        kinds = [["rand", "sure", "mild", "zero"][int(rng.integers(0, 4))] for _ in range(n_prb)]
        job(layers, sigma2, prbs, qam, int(rng.integers(-4, 4)), kinds, True, f"soft_random_{index}",
            ant=antennas[index % len(antennas)])
    job(min(4, max_layers), 1 << 24, [("rand", 20, False), ("rand", 20, False), ("rand", 20, False)],
        [1, 2, 3, 0][:min(4, max_layers)], 0, ["rand", "rand", "rand"], False, "soft_cut")
    job(min(4, max_layers), 1 << 24, [("rand", 144, False), ("rand", 144, False), ("rand", 144, False)],
        [3, 2, 1, 0][:min(4, max_layers)], 0, ["rand", "rand", "rand"], False, "soft_rate")


def floor_jobs(emit, lanes, max_layers):
    """Jobs at the sigma2' floor. Column 0 of each PRB sets its exponent, so
    one sigma2 per job gives rnd(sigma2, k) of 0, 1 and 15, which the floor
    raises to SIGMA2_MIN, and 16 and 17 from a rounding half up, which pass.
    The SOFT jobs put rnd(sigma2, k) at 15, 16 and 17 with IB of 1024 on
    some layers and well above it on others, so that the loads of a PRB where
    the floor binds differ from rnd(lam, k) and those where it just does not
    differ from rnd(IB, 6). The jobs draw from a generator of their own, so
    that the other jobs keep their vectors."""
    rng = np.random.default_rng(20261223)
    layers = min(4, max_layers)
    base = 10
    below = (31 << (base - 1)) - 1
    plans = [
        ("sigma2_floor_low", OP_SIC, below, [base + 5, base + 4, base], [0, 1, 15]),
        ("sigma2_floor_16", OP_MMSE, 31 << (base - 1), [base, base + 1], [16, 8]),
        ("sigma2_floor_17", OP_SIC, 33 << (base - 1), [base, base - 1], [17, 33]),
    ]
    for note, op, sigma2, exponents, rounded in plans:
        prbs = [(("exponent", k), 6, False) for k in exponents]
        got = emit(rng, lanes, layers, sigma2, prbs, True, note, op=op)
        assert [row[0] for row in got] == exponents and [rnd(sigma2, k) for k in exponents] == rounded, note

    qam = [0, 1, 2, 3][:layers]
    soft_plans = [
        ("sigma2_floor_soft_15", below, [base, base + 4, base], [15, 1, 15], ["split", "sure", "zero"]),
        ("sigma2_floor_soft_16", 31 << (base - 1), [base, base + 1], [16, 8], ["split", "split"]),
        ("sigma2_floor_soft_17", 33 << (base - 1), [base, base - 1], [17, 33], ["split", "sure"]),
    ]
    for note, sigma2, exponents, rounded, kinds in soft_plans:
        prbs = [(("exponent", k), 7 - q, q == 2) for q, k in enumerate(exponents)]
        got = emit(rng, lanes, layers, sigma2, prbs, True, note, op=OP_SOFT, soft=(qam, 0, kinds))
        assert [row[0] for row in got] == exponents and [rnd(sigma2, k) for k in exponents] == rounded, note
        for (k, lam, ib, lamp, _order), kind in zip(got, kinds):
            by_lam = [max(SIGMA2_MIN, rnd(int(value), k)) for value in lam]
            by_ib = [max(SIGMA2_MIN, rnd(SIGMA2_MIN * int(value), IB_FRAC)) for value in ib]
            assert lamp == (by_ib if rnd(sigma2, k) < SIGMA2_MIN else by_lam), note
            if kind != "zero" and rnd(sigma2, k) in (15, 16):
                assert by_lam != by_ib, f"{note}: the loads do not tell the two rules apart"
            if layers > 1 and kind == "split":
                assert min(ib) == 1 << IB_FRAC and max(ib) >= 32 << IB_FRAC, f"{note}: IB not spread"


def rank_jobs(emit, lanes, max_layers):
    """Jobs for the factorization order, drawn from a generator of their own
    so that the other jobs keep their vectors. Orthogonal columns set each
    stored diagonal, with ties at 2, 3 and the build's layers. At 1 and 2
    layers gram_done waits for the ranks. One SOFT job has two PRBs with the
    same H, where a heavy load on layer 2 raises the exponent of the second
    by one and turns G'[0][0] = 1001 and G'[1][1] = 1002 into a tie at 501,
    so its order is (2, 0, 1) and not (2, 1, 0). The MMSE job on that H
    keeps (2, 1, 0) in both PRBs."""
    rng = np.random.default_rng(20261224)
    scale = 1 << 16

    def diag(*values):
        return ("diag", [value * scale for value in values])

    emit(rng, lanes, 1, 1 << 20, [(diag(9000), 6, False), ("rand", 5, False), (diag(1), 4, False)], False,
         "rank_l1")
    emit(rng, lanes, 2, 1 << 20, [(diag(7000, 7000), 7, False), (diag(3000, 9000), 5, False),
                                  (diag(9000, 3000), 6, False), ("rand", 4, False)], True, "rank_ties_l2")
    emit(rng, lanes, 3, 1 << 20, [(diag(5000, 9000, 5000), 6, False), (diag(2000, 2000, 8000), 5, False),
                                  (diag(6000, 6000, 6000), 4, False), (diag(1000, 2000, 3000), 7, False)],
         True, "rank_ties_l3", op=OP_MMSE)
    ranked = min(4, max_layers)
    emit(rng, lanes, ranked, 1 << 20, [(diag(*[100, 300, 300, 200][:ranked]), 6, False), ("same", 5, False)],
         True, f"rank_ties_l{ranked}")
    many = [1 + (7 * i) % 5 for i in range(max_layers)]
    emit(rng, lanes, max_layers, 1 << 20, [(diag(*[1000 * value for value in many]), 5, False),
                                            (diag(*[1000 * value for value in many[::-1]]), 5, False)],
         True, f"rank_ties_l{max_layers}", op=OP_MMSE)

    # Tie only after the exponent shift (design review DR-29)
    shift_h = ("diag", [1025229, 1025843, 66560000])
    sigma2 = 1 << 16
    got = emit(rng, lanes, 3, sigma2, [(shift_h, 6, False), (shift_h, 6, False)], True, "rank_shift_soft",
               op=OP_SOFT, soft=([0, 1, 2], 0, ["zero", "zero"]),
               loads=[[sigma2] * 3, [sigma2, sigma2, 1 << 26]])
    assert [row[0] for row in got] == [10, 11] and [row[4] for row in got] == [[2, 1, 0], [2, 0, 1]], got
    got = emit(rng, lanes, 3, sigma2, [(shift_h, 6, False), (shift_h, 6, False)], True, "rank_shift_mmse",
               op=OP_MMSE)
    assert [row[0] for row in got] == [10, 10] and [row[4] for row in got] == [[2, 1, 0], [2, 1, 0]], got


def main(num_ant=NUM_ANT, max_layers=16):
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(20240611)
    with open(os.path.join(out_dir, "norm_vectors.txt"), "w") as f:
        norm_vectors(f, rng)
    with open(os.path.join(out_dir, "array_vectors.txt"), "w") as f:
        if (num_ant, max_layers) != (NUM_ANT, 16):
            reduced_jobs(f, rng, num_ant, max_layers)
            soft_jobs(lambda *args, **kwargs: emit_job(f, *args, lanes=num_ant, **kwargs), num_ant, max_layers)
            floor_jobs(lambda *args, **kwargs: emit_job(f, *args, lanes=num_ant, **kwargs), num_ant, max_layers)
            rank_jobs(lambda *args, **kwargs: emit_job(f, *args, lanes=num_ant, **kwargs), num_ant, max_layers)
            return
        # Directed corners
        emit_job(f, rng, 64, 4, 1 << 26, [("rand", 20, False), ("same", 18, False), ("rand", 9, False)],
                 True, "identical_columns")
        emit_job(f, rng, 64, 1, 1, [("zero", 5, False), ("tiny", 7, True)], True, "zero_channel_l1")
        emit_job(f, rng, 64, 16, 1, [("zero", 3, False), ("rand", 17, False)], True, "zero_channel_l16")
        emit_job(f, rng, 64, 3, (1 << 32) - 1, [("rand", 12, True), ("full", 6, True)], True, "sigma2_max")
        emit_job(f, rng, 32, 2, 1, [("tiny", 11, False), ("tiny", 4, True), ("zerocol", 13, False)], True,
                 "negative_exponent")
        emit_job(f, rng, 64, 8, 37, [("full", 8, True), ("rand", 8, True)], False, "full_scale")
        # Random jobs at every antenna count
        for index in range(9):
            ant = [16, 32, 64][index % 3]
            layers = int(rng.integers(1, 17))
            sigma2 = int(rng.choice([1, 1 << 20, 1 << 26, int(rng.integers(1, 1 << 32))]))
            n_prb = int(rng.integers(2, 5))
            kinds = ["rand", "rand", "rand", "zerocol", "same", "tiny"]
            prbs = [(kinds[int(rng.integers(0, len(kinds)))], int(rng.integers(1, 40)), bool(rng.random() < 0.3))
                    for _ in range(n_prb)]
            emit_job(f, rng, ant, layers, sigma2, prbs, True, f"random_{index}",
                     op=OP_MMSE if index % 2 else OP_SIC)
        # Long run for the issue rate
        emit_job(f, rng, 64, 4, 1 << 24, [("rand", 144, False), ("rand", 144, False), ("rand", 144, False)],
                 False, "rate")
        cut_jobs(lambda *args: emit_job(f, rng, *args), NUM_ANT, 16)
        soft_jobs(lambda *args, **kwargs: emit_job(f, *args, **kwargs), NUM_ANT, 16)
        floor_jobs(lambda *args, **kwargs: emit_job(f, *args, **kwargs), NUM_ANT, 16)
        rank_jobs(lambda *args, **kwargs: emit_job(f, *args, **kwargs), NUM_ANT, 16)


if __name__ == "__main__":
    main()
