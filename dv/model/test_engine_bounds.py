"""The bounds of the inverse engine, against the formulas in plain integers."""

import os
import sys
from fractions import Fraction

for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402
import pytest  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gsic_model import floatref, numerics as nm, priors  # noqa: E402
from gsic_model.cases import qpsk_samples  # noqa: E402

T_CAP = (1 << 63) - 1
SIGMA2_MIN = 16
SEED = [1008, 978, 950, 923, 898, 874, 851, 830, 809, 790, 771, 753, 736, 720, 705, 690,
        676, 662, 649, 636, 624, 612, 601, 590, 580, 570, 560, 551, 542, 533, 524, 516]


# Primitives of the numerics specification, on Python integers

def rnd(x, s):
    return (x + (1 << (s - 1))) >> s if s > 0 else x << -s


def sat(x, n):
    top = (1 << (n - 1)) - 1
    return max(-top, min(top, x))


def satu(x, lo, hi):
    return max(lo, min(hi, x))


def rnd2(z, s):
    return rnd(z[0], s), rnd(z[1], s)


def sat2(z, n):
    return sat(z[0], n), sat(z[1], n)


def mul(a, b):
    return a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0]


def conj(a):
    return a[0], -a[1]


def recip(x):
    flag = x == 0
    x = max(x, 1)
    n = x.bit_length()
    mant = x << (18 - n)
    y0 = SEED[(mant >> 12) & 31]
    y1 = rnd(y0 * rnd((1 << 28) - mant * y0, 11), 8)
    y2 = rnd(y1 * rnd((1 << 36) - mant * y1, 18), 18)
    return satu(y2, 1 << 16, (1 << 17) - 1), n, flag


# The engine and the stage scalars, one entry at a time. With bounded False
# the clamps on ew, T, the Q terms and the shifts of E and A_j are left out.
# sigma2p, where given, is the engine's own input in place of the array's
# max(SIGMA2_MIN, rnd(sigma2, k)), so that the engine can be fed a value
# below the floor. order, where given, replaces the factorization order of
# the specification (descending stored diagonal, lower layer first on a
# tie). d, nD, xl, L, W, ew, V and T are by position in the order, s and Q
# by layer.

def engine(h, sigma2, bounded=True, sigma2p=None, order=None):
    ant, layers = len(h), len(h[0])
    gram = {}
    for i in range(layers):
        for j in range(i, layers):
            gram[i, j] = tuple(map(sum, zip(*(mul(conj(h[a][i]), h[a][j]) for a in range(ant)))))
    m = max(gram[i, i][0] + sigma2 for i in range(layers))
    k = m.bit_length() - 16
    if sigma2p is None:
        sigma2p = max(SIGMA2_MIN, rnd(sigma2, k))
    stored = {key: sat2(rnd2(value, k), 18) for key, value in gram.items()}
    if order is None:
        order = sorted(range(layers), key=lambda i: (-stored[i, i][0], i))
    rank = {layer: t for t, layer in enumerate(order)}

    # the stored upper triangle read in the order, conjugated below it
    a = {}
    for t in range(layers):
        for u in range(t, layers):
            r, c = order[t], order[u]
            a[t, u] = stored[r, c] if r <= c else conj(stored[c, r])
    for i in range(layers):
        a[i, i] = (a[i, i][0] + sigma2p, 0)

    # factorization
    d, rd, nd, xl = [], [], [], []
    lm = {}
    for j in range(layers):
        d.append(max(a[j, j][0], sigma2p))
        r, n, _ = recip(d[j])
        rd.append(r)
        nd.append(n)
        if j + 1 == layers:
            break
        x = {i: (a[j, i][0] * r, -a[j, i][1] * r) for i in range(j + 1, layers)}
        sl = max(0, max(max(abs(v[0]), abs(v[1])) for v in x.values()).bit_length() - 17)
        xl.append(16 + n - sl)
        for i in x:
            lm[i, j] = sat2(rnd2(x[i], sl), 18)
        for i in range(j + 1, layers):
            for c in range(i, layers):
                update = sat2(tuple(p - q for p, q in zip(a[i, c], rnd2(mul(lm[i, j], a[j, c]), xl[j]))), 18)
                a[i, c] = (update[0], 0) if i == c else update

    # W = L^-1 by rows
    wm, ew = {}, []
    w_peak = 0
    for i in range(layers):
        acc = {}
        for c in range(i):
            terms = [rnd2(mul(lm[i, mm], wm[mm, c]), xl[mm] - ew[mm] - 4) for mm in range(c, i)]
            acc[c] = (sum(t[0] for t in terms), sum(t[1] for t in terms))
        acc[i] = (-(1 << 19), 0)
        top = max(max(abs(v[0]), abs(v[1])) for v in acc.values())
        w_peak = max(w_peak, top)
        ew.append(max(0, top.bit_length() - 21))
        if bounded:
            ew[i] = min(15, ew[i])
        for c in range(i + 1):
            wm[i, c] = sat2(rnd2((-acc[c][0], -acc[c][1]), 4 + ew[i]), 18)
    v = {(kk, b): sat2(rnd2((wm[kk, b][0] * rd[kk], wm[kk, b][1] * rd[kk]), 17), 18) for kk, b in wm}

    # diagonal pass, exponents and Q
    t_sum, t = [], []
    for col in range(layers):
        t_sum.append(sum(rnd(wm[kk, col][0] * v[kk, col][0] + wm[kk, col][1] * v[kk, col][1], nd[kk] - 2 * ew[kk])
                         for kk in range(col, layers)))
        t.append(min(T_CAP, t_sum[col]) if bounded else t_sum[col])
    s = [(value.bit_length() - 12) // 2 for value in t]
    q, q_term_peak, q_sum_peak = {}, 0, 0
    for row in range(layers):
        for col in range(row, layers):
            acc = [0, 0]
            for kk in range(col, layers):
                shift = nd[kk] - 2 * ew[kk] + s[row] + s[col] - 3 - 4
                term = rnd2(mul(conj(wm[kk, row]), v[kk, col]), shift)
                q_term_peak = max(q_term_peak, abs(term[0]), abs(term[1]))
                if bounded:
                    term = sat2(term, 64)
                acc = [acc[0] + term[0], acc[1] + term[1]]
                q_sum_peak = max(q_sum_peak, abs(acc[0]), abs(acc[1]))
            q[row, col] = sat2(rnd2(acc, 4), 18)
            if row == col:
                q[row, col] = (q[row, col][0], 0)
            else:
                q[col, row] = conj(q[row, col])
    q = {(i, j): q[rank[i], rank[j]] for i in range(layers) for j in range(layers)}
    s = [s[rank[i]] for i in range(layers)]
    return {"sigma2p": sigma2p, "order": list(order), "d": d, "nD": nd, "xl": xl, "L": lm, "W": wm, "ew": ew,
            "W_peak": w_peak, "V": v, "T_sum": t_sum, "T": t, "s": s, "Q": q, "Q_term_peak": q_term_peak,
            "Q_sum_peak": q_sum_peak}


def scale_shift(shift, bounded):
    return max(-17, shift) if bounded else shift


def sic_stages(eng, bounded=True):
    """Selection, E, SINR and the downdate of every SIC stage."""
    q, s, sigma2p = dict(eng["Q"]), eng["s"], eng["sigma2p"]
    remaining = list(range(len(s)))
    stages = []
    while remaining:
        keys = [(Fraction(max(q[a, a][0], 0)) * Fraction(2) ** (2 * s[a] + 2), a) for a in remaining]
        key, k = min(keys)
        qc = max(q[k, k][0], 0)
        shift = scale_shift(15 - 2 * s[k], bounded)
        e = satu(rnd(sigma2p * qc, shift), 0, 1 << 17)
        r, n, _ = recip(e)
        stages.append({"layer": k, "keys": [key for key, _ in keys], "Qc": qc, "E_shift": shift, "E": e,
                       "SINR": satu(rnd(r, n - 6) - 32, 0, (1 << 16) - 1)})
        remaining.remove(k)
        rq, nq, _ = recip(qc)
        c = {a: sat2(rnd2((q[k, a][0] * rq, -q[k, a][1] * rq), 17), 18) for a in remaining}
        for a in remaining:
            for b in remaining:
                update = rnd2(mul(c[a], q[k, b]), nq - 1)
                q[a, b] = sat2((q[a, b][0] - update[0], q[a, b][1] - update[1]), 18)
                if a == b:
                    q[a, b] = (q[a, b][0], 0)
    return stages


def identity_stages(eng, bounded=True):
    """Qc, E and Es of the stages of MMSE and SOFT at loads of sigma2'."""
    stages = []
    for k, s in enumerate(eng["s"]):
        qc = max(eng["Q"][k, k][0], 0)
        shift = scale_shift(15 - 2 * s, bounded)
        e = satu(rnd(eng["sigma2p"] * qc, shift), 0, 1 << 17)
        stages.append({"Qc": qc, "E_shift": shift, "E": e})
    return stages


def weight_parts(eng, k, bounded=True):
    """Shift and A_j of the SOFT weights of stage k, for every other layer j."""
    s, sigma2p = eng["s"], eng["sigma2p"]
    parts = {}
    for j in range(len(s)):
        if j != k:
            shift = scale_shift(15 - s[k] - s[j], bounded)
            parts[j] = shift, sat2(rnd2((sigma2p * eng["Q"][k, j][0], sigma2p * eng["Q"][k, j][1]), shift), 18)
    return parts


# The model's trace in the same terms

def pair(x):
    return int(x[0]), int(x[1])


def model_engine(tr):
    layers = len(tr["d"])
    lower = [(i, j) for i in range(layers) for j in range(i + 1)]
    return {"sigma2p": tr["sigma2p"], "order": [int(x) for x in tr["order"]], "d": [int(x) for x in tr["d"]],
            "nD": [int(x) for x in tr["recip_d"][1]],
            "xl": [int(x) for x in tr["lexp"][:layers - 1]],
            "L": {(i, j): pair(tr["L"][i, j]) for i, j in lower if j < i},
            "W": {(i, j): pair(tr["W"][i, j]) for i, j in lower}, "ew": [int(x) for x in tr["wexp"]],
            "V": {(i, j): pair(tr["V"][i, j]) for i, j in lower}, "T_sum": [int(x) for x in tr["T_sum"]],
            "T": [int(x) for x in tr["T"]], "s": [int(x) for x in tr["pexp"]],
            "Q": {(i, j): pair(tr["P"][i, j]) for i in range(layers) for j in range(layers)},
            "W_peak_bits": tr["W_acc_peak_bits"], "Q_peak_bits": tr["P_acc_peak_bits"]}


def check_engine(tr, eng):
    model = model_engine(tr)
    for name in ("sigma2p", "order", "d", "nD", "xl", "L", "W", "ew", "V", "T_sum", "T", "s", "Q"):
        assert model[name] == eng[name], name
    assert model["W_peak_bits"] == eng["W_peak"].bit_length() + 1
    assert model["Q_peak_bits"] == eng["Q_sum_peak"].bit_length() + 1


def check_sic_stages(tr, stages):
    assert [st["layer"] for st in tr["stages"]] == [st["layer"] for st in stages]
    for st, want in zip(tr["stages"], stages):
        assert (st["Qc"], st["E"], st["SINR"]) == (want["Qc"], want["E"], want["SINR"])


def check_weights(tr, eng):
    """Every A_j the model formed against the formula. Returns the shifts."""
    shifts = []
    for row in tr["weight_rows"]:
        if "A" in row:
            k = row["layer"]
            parts = weight_parts(eng, k)
            others = [j for j in range(len(eng["s"])) if j != k]
            assert [pair(a) for a in row["A"]] == [parts[j][1] for j in others]
            shifts += [parts[j][0] for j in others]
    return shifts


def run(h, sigma2, op):
    layers = h.shape[1]
    priors = np.zeros((nm.RE_PER_SYMBOL, 2 * layers), dtype=np.int64) if op == "SOFT" else None
    _, tr = nm.detect_prb(h, np.zeros((1, h.shape[0], 2), dtype=np.int64), sigma2, op, [0] * layers,
                          trace=True, priors=priors)
    return tr


def run_engine(h, sigma2p, op):
    """The model's engine and stages fed sigma2' directly, on the Gram store
    of h at the block exponent of sigma2 = 1, factored in layer order. SOFT
    has every load at sigma2' and every IB at 1024, as all-zero priors give.
    Only the layer order takes these channels into a cascade at sigma2' of
    one LSB, and the cascade is what drives ew, T and s to their bounds."""
    layers = h.shape[1]
    tr = {"sigma2p": sigma2p}
    _, _, gfull, _ = nm.normalize_gram(nm.gram(h), 1)
    q, pexp = nm.ldl_inverse(gfull, sigma2p, tr, order=np.arange(layers))
    ib = np.full(layers, nm.IB_ONE, dtype=np.int64) if op == "SOFT" else None
    nm.order_stages(q, pexp, sigma2p, [0] * layers, op == "SIC", tr, None, ib)
    if op == "SOFT":
        tr["weight_rows"] = nm.soft_weights(q, pexp, sigma2p, tr["stages"], ib)[2]
    return tr


def codes(h):
    return [[pair(h[a, layer]) for layer in range(h.shape[1])] for a in range(h.shape[0])]


# A pivot cascade: column 5 strong, column 4 the same 32 times weaker, and
# the engine fed sigma2' of one LSB, below the floor that the array applies,
# in layer order. The pivot of column 5 clamps, and the rows of L and W that
# follow grow until later pivots clamp as well.

LAYER_ORDER = list(range(16))

def cascade_channel(seed):
    rng = np.random.default_rng(seed)
    h = np.rint(rng.standard_normal((64, 16, 2)) * 2286)
    h[:, 5] = np.rint(rng.standard_normal((64, 2)) * 11418)
    h = np.clip(h, -32768, 32767).astype(np.int64)
    h[:, 4] = h[:, 5] >> 5
    return h


def test_cascade_bounds_act():
    """The bounds of the engine on a cascade. The array never gives sigma2'
    below SIGMA2_MIN, so the engine is fed sigma2' = 1 directly, as an
    engine input can be."""
    h = cascade_channel(130)
    bounded = engine(codes(h), 1, sigma2p=1, order=LAYER_ORDER)
    free = engine(codes(h), 1, bounded=False, sigma2p=1, order=LAYER_ORDER)

    # the bounds act, and the formulas without them run away
    assert max(bounded["ew"]) == 15 and max(free["ew"]) > 15
    assert T_CAP in bounded["T"] and max(bounded["T_sum"]) > T_CAP
    assert max(bounded["s"]) == 25 and min(bounded["s"]) >= 0
    assert max(free["s"]) > 25 and bounded["Q"] != free["Q"]

    # the sums stay inside their words. A T sum before the cap passes 2^67,
    # so the 68-bit accumulator holds it only as an unsigned value.
    assert bounded["W_peak"] < 1 << 58 and bounded["Q_sum_peak"] < 1 << 67
    assert 1 << 67 <= max(bounded["T_sum"]) < 1 << 68

    tr = run_engine(h, 1, "SIC")
    check_engine(tr, bounded)
    stages = sic_stages(bounded)
    check_sic_stages(tr, stages)
    keys = [key for st in stages for key in st["keys"]]
    assert 1 << 68 <= max(keys) < 1 << 69

    # E and Es with the clamped shift, which changes neither
    tr = run_engine(h, 1, "SOFT")
    check_engine(tr, bounded)
    wanted, unclamped = identity_stages(bounded), identity_stages(bounded, bounded=False)
    assert [(st["Qc"], st["E"], st["Es"]) for st in tr["stages"]] == [(st["Qc"], st["E"], st["E"]) for st in wanted]
    assert [st["E"] for st in wanted] == [st["E"] for st in unclamped]
    assert min(st["E_shift"] for st in wanted) == -17 and min(st["E_shift"] for st in unclamped) == -35

    # Every stage is flagged, so the weights are formed on rows forced live
    # to reach A_j at these exponents.
    assert all(st["zero"] for st in tr["stages"]) and not any("A" in row for row in tr["weight_rows"])
    live = [dict(st, zero=False, E=1, Es=1, recip_mu=(1 << 16, 1), recip_Es=(1 << 16, 1, False))
            for st in tr["stages"]]
    rows = nm.soft_weights(tr["P"], tr["pexp"], tr["sigma2p"], live)[2]
    shifts = check_weights({"weight_rows": rows}, bounded)
    assert min(shifts) == -17
    for k in range(16):
        assert [a for _, a in weight_parts(bounded, k).values()] == \
            [a for _, a in weight_parts(bounded, k, bounded=False).values()]


def test_collinear_pairs_cascade():
    """Eight pairs, each weak user 16 times below its partner, at a receive
    amplitude of 0.125, with the engine fed sigma2' = 1 below the floor in
    layer order: a cascade. At sigma2 = 1 the array gives sigma2' =
    SIGMA2_MIN, and the model's order factors every strong user ahead of
    its copy, whose pivot is then about sigma2'. No pivot clamps far below
    its exact value."""
    rng = np.random.default_rng(7)
    h = np.rint(rng.standard_normal((64, 16, 2)) * 0.125 * 2 ** 15 / np.sqrt(32)).astype(np.int64)
    h[:, 0::2] = h[:, 1::2] >> 4
    bounded = engine(codes(h), 1, sigma2p=1, order=LAYER_ORDER)
    assert max(bounded["ew"]) == 15 and T_CAP in bounded["T"]
    tr = run_engine(h, 1, "SIC")
    check_engine(tr, bounded)
    check_sic_stages(tr, sic_stages(bounded))
    tr = run_engine(h, 1, "MMSE")
    check_engine(tr, bounded)

    floored = engine(codes(h), 1)
    rank = {layer: t for t, layer in enumerate(floored["order"])}
    assert floored["sigma2p"] == SIGMA2_MIN and all(rank[2 * n + 1] < rank[2 * n] for n in range(8))
    assert min(floored["d"][:8]) > 64 * SIGMA2_MIN and max(floored["d"][8:]) < 2 * SIGMA2_MIN
    assert max(floored["ew"]) < 15 and max(floored["T"]) < T_CAP
    tr = run(h, 1, "SIC")
    check_engine(tr, floored)
    check_sic_stages(tr, sic_stages(floored))
    assert not far_clamped(tr)


# Two users in one direction: the weaker first, 18 dB below the other, at a
# receive amplitude of 0.125 and sigma2 of one code

def pair_channel(seed, layers):
    rng = np.random.default_rng(seed)
    h = np.rint(rng.standard_normal((64, layers, 2)) * 0.125 * 2 ** 15 / np.sqrt(2 * layers)).astype(np.int64)
    h[:, layers - 4] = h[:, layers - 3] >> 3
    return h


def test_pair_without_cascade():
    """Fed sigma2' = 1 directly, below the floor, the engine takes the
    layer exponents to 12 or more without any bound acting. The array's
    sigma2' of SIGMA2_MIN then gives every layer outside the pair the
    transmitted signs in SIC. Op SOFT takes the same floor, and all-zero
    priors load every layer with that sigma2', so its engine is the one of
    SIC and MMSE."""
    layers = 12
    h = pair_channel(39, layers)
    bounded = engine(codes(h), 1, sigma2p=1, order=LAYER_ORDER[:layers])
    assert engine(codes(h), 1, bounded=False, sigma2p=1, order=LAYER_ORDER[:layers]) == bounded
    assert 12 <= max(bounded["s"]) <= 23 and min(bounded["s"]) >= 0
    assert max(bounded["ew"]) < 15 and max(bounded["T"]) < T_CAP and bounded["Q_term_peak"] < 1 << 63
    stages = sic_stages(bounded)
    assert sic_stages(bounded, bounded=False) == stages
    tr = run_engine(h, 1, "SIC")
    check_engine(tr, bounded)
    check_sic_stages(tr, stages)

    floored = engine(codes(h), 1)
    assert floored["sigma2p"] == SIGMA2_MIN and engine(codes(h), 1, bounded=False) == floored
    assert max(floored["s"]) < max(bounded["s"])
    rng = np.random.default_rng(40)
    bits = rng.integers(0, 2, (nm.RE_PER_SYMBOL, layers, 2))
    llr, tr = nm.detect_prb(h, qpsk_samples(h, bits), 1, "SIC", [0] * layers, trace=True)
    check_engine(tr, floored)
    check_sic_stages(tr, sic_stages(floored))

    # every layer outside the pair keeps the transmitted signs
    others = [layer for layer in range(layers) if layer not in (layers - 4, layers - 3)]
    llr = llr.reshape(nm.RE_PER_SYMBOL, layers, 2)[:, others]
    assert np.all(llr != 0) and np.all((llr < 0) == (bits[:, others] == 1))

    tr = run(h, 1, "SOFT")
    assert tr["floor_binds"] and np.all(tr["lamp"] == SIGMA2_MIN)
    check_engine(tr, floored)
    assert [(st["Qc"], st["E"], st["Es"]) for st in tr["stages"]] == \
        [(st["Qc"], st["E"], st["E"]) for st in identity_stages(floored)]
    assert check_weights(tr, floored)


# Pairs in one direction with the strong channel near full scale, at a
# noise level that the block exponent shifts to one LSB. The floor keeps
# every independent layer at the decisions of a double-precision MMSE-SIC
# with the descriptor's sigma2; sigma2' of one LSB gives a pivot cascade.

def pair_example():
    """Layer 3 is layer 4 shifted right by 4 bits (24 dB weaker in the same
    direction), the other layers Gaussian at an rms of 800 codes, sigma2 =
    2^18 (about -36 dB of full scale)."""
    rng = np.random.default_rng(201)
    h = np.rint(rng.standard_normal((64, 8, 2)) * 800)
    h[:, 4] = np.rint(rng.standard_normal((64, 2)) * 9000)
    h = h.astype(np.int64)
    h[:, 3] = h[:, 4] >> 4
    bits = rng.integers(0, 2, (12, 8, 2))
    return h, qpsk_samples(h, bits), bits, 1 << 18, [3, 4]


# layers, (strong, weak, shift) per pair, rms of the strong channels, draw
PAIR_SETS = [
    (8, [(6, 5, 3)], 9000, 3),
    (8, [(6, 5, 3)], 9000, 4),
    (8, [(7, 6, 4), (1, 2, 3)], 7000, 1),
    (12, [(10, 9, 5), (3, 4, 1)], 7000, 0),
    (16, [(13, 12, 4)], 9000, 4),
    (16, [(9, 8, 3), (15, 14, 5)], 6500, 0),
    (16, [(9, 8, 3), (15, 14, 5)], 6500, 1),
    (16, [(11, 10, 4), (2, 3, 2), (6, 5, 6)], 5000, 0),
]


def pair_set_draw(layers, pairs, strong_rms, number):
    """The other layers at an rms of 300 to 800 codes, redrawn until y fits
    16 bits, and sigma2 at one LSB of the block exponent."""
    rng = np.random.default_rng([203, number])
    while True:
        rms = rng.uniform(300, 800, layers)
        for strong, _, _ in pairs:
            rms[strong] = strong_rms
        h = np.rint(rng.standard_normal((64, layers, 2)) * rms[None, :, None]).astype(np.int64)
        for strong, weak, shift in pairs:
            h[:, weak] = h[:, strong] >> shift
        bits = rng.integers(0, 2, (12, layers, 2))
        y = qpsk_samples(h, bits)
        if np.abs(y).max() <= 32767:
            break
    m = max(int(sum(x * x for x in h[:, i].ravel())) for i in range(layers)) + 1
    return h, y, bits, 1 << (m.bit_length() - 16), [layer for pair in pairs for layer in pair[:2]]


def independent_signs(h, y, bits, sigma2, paired):
    """LLR signs of the layers outside the pairs: the model's (0 for an LLR of
    0) and floatref.mmse_sic's with the descriptor's sigma2, and the model's
    trace."""
    layers = h.shape[1]
    independent = [layer for layer in range(layers) if layer not in paired]
    ref = floatref.mmse_sic((h[..., 0] + 1j * h[..., 1]) / 32768.0, (y[..., 0] + 1j * y[..., 1]) / 32768.0,
                            sigma2 * 2.0 ** -30, "SIC", [0] * layers)
    llr, tr = nm.detect_prb(h, y, sigma2, "SIC", [0] * layers, trace=True)
    model = np.sign(np.asarray(llr)).reshape(12, layers, 2)[:, independent]
    double = np.sign(ref["llr"]).reshape(12, layers, 2)[:, independent]
    assert np.all(double == 1 - 2 * bits[:, independent])
    return model, double, tr


def far_clamped(tr):
    """Pivots set to sigma2' whose exact value on the stored A is above 4 sigma2'."""
    a = tr["A"][..., 0] + 1j * tr["A"][..., 1]
    exact = floatref.ldl(a)[1]
    return [j for j in range(len(exact)) if tr["d"][j] == tr["sigma2p"] and exact[j] > 4 * tr["sigma2p"]]


def layer_order(gfull, layers=None):
    return np.arange(gfull.shape[0] if layers is None else max(gfull.shape[0], layers))


def check_floor(monkeypatch, h, y, bits, sigma2, paired):
    model, double, tr = independent_signs(h, y, bits, sigma2, paired)
    assert tr["sigma2p"] == SIGMA2_MIN
    assert np.array_equal(model, double) and not far_clamped(tr)

    # The same PRB with sigma2' of one LSB. The model's order clamps no
    # strong pivot there, and the layer order, forced here, cascades.
    monkeypatch.setattr(nm, "SIGMA2_MIN", 1)
    _, _, tr = independent_signs(h, y, bits, sigma2, paired)
    assert tr["sigma2p"] == 1 and not far_clamped(tr)
    monkeypatch.setattr(nm, "factor_order", layer_order)
    model, double, tr = independent_signs(h, y, bits, sigma2, paired)
    assert far_clamped(tr) and not np.array_equal(model, double)
    return model, double, tr


def test_pair_example_keeps_independent_layers(monkeypatch):
    h, y, bits, sigma2, paired = pair_example()
    assert np.abs(y).max() <= 32767
    floored = engine(codes(h), sigma2)
    tr = run(h, sigma2, "SIC")
    check_engine(tr, floored)
    check_sic_stages(tr, sic_stages(floored))

    model, _, tr = check_floor(monkeypatch, h, y, bits, sigma2, paired)
    # in layer order every pivot from layer 4 on clamps, and every LLR is zero
    assert [j for j in range(8) if tr["d"][j] == 1] == [4, 5, 6, 7] and far_clamped(tr) == [4, 5, 6, 7]
    assert max(tr["wexp"]) == 15 and max(tr["pexp"]) == 25 and np.all(model == 0)
    check_engine(tr, engine(codes(h), sigma2, sigma2p=1, order=LAYER_ORDER[:8]))


@pytest.mark.parametrize("layers, pairs, strong_rms, number", PAIR_SETS)
def test_pairs_keep_independent_layers(monkeypatch, layers, pairs, strong_rms, number):
    """Both index orders (the weaker first in the first pair of each set),
    shifts of 1 to 6 bits, 8, 12 and 16 layers. The draws were picked among
    such draws as ones that cascade at sigma2' of one LSB, which most draws
    of one pair do not."""
    check_floor(monkeypatch, *pair_set_draw(layers, pairs, strong_rms, number))


def check_soft_floor(h, y, bits, sigma2, paired, perfect):
    """Op SOFT with all-zero or perfect priors where the floor binds: sigma2'
    at SIGMA2_MIN with the loads following it, no pivot clamped far below
    its exact value, every pivot of the pairs at half its exact value or
    more, and every layer outside the pairs with the LLR signs of
    floatref.pic_pass at the descriptor's sigma2, which are the transmitted
    ones."""
    layers = h.shape[1]
    codes = 127 * (1 - 2 * bits.reshape(12, 2 * layers)) if perfect else np.zeros((12, 2 * layers), dtype=np.int64)
    llr, tr = nm.detect_prb(h, y, sigma2, "SOFT", [0] * layers, trace=True, priors=codes)
    assert nm.rnd(sigma2, tr["k"]) < SIGMA2_MIN and tr["sigma2p"] == SIGMA2_MIN
    assert np.all(tr["lamp"] == [max(SIGMA2_MIN, rnd(int(ib), 6)) for ib in tr["IB"]])
    a = tr["A"][..., 0] + 1j * tr["A"][..., 1]
    exact = floatref.ldl(a)[1]
    at = [tr["rank"][j] for j in paired]
    assert not far_clamped(tr) and all(tr["d"][t] >= exact[t] / 2 for t in at)

    independent = [layer for layer in range(layers) if layer not in paired]
    ref = floatref.pic_pass((h[..., 0] + 1j * h[..., 1]) / 32768.0, (y[..., 0] + 1j * y[..., 1]) / 32768.0,
                            sigma2 * 2.0 ** -30, [0] * layers, priors.dequantize(codes))
    model = np.sign(np.asarray(llr)).reshape(12, layers, 2)[:, independent]
    double = np.sign(ref["llr"]).reshape(12, layers, 2)[:, independent]
    assert np.all(double == 1 - 2 * bits[:, independent])
    assert np.array_equal(model, double)
    return tr


@pytest.mark.parametrize("perfect", [False, True])
def test_soft_pair_example_keeps_independent_layers(perfect):
    """The example pair in op SOFT. rnd(sigma2, k) is one LSB there, where
    the floor of one LSB that op SOFT once kept cascades from layer 4 on."""
    tr = check_soft_floor(*pair_example(), perfect)
    assert nm.rnd(1 << 18, tr["k"]) == 1


@pytest.mark.parametrize("perfect", [False, True])
@pytest.mark.parametrize("layers, pairs, strong_rms, number", PAIR_SETS)
def test_soft_pairs_keep_independent_layers(layers, pairs, strong_rms, number, perfect):
    check_soft_floor(*pair_set_draw(layers, pairs, strong_rms, number), perfect)
