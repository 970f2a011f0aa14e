#!/usr/bin/env python3
"""Remedies for weak copies of a strong user in the inverse engine: pivots, decisions and cost."""

import argparse
import contextlib
import os
import sys
import time

# One core per worker, as in accuracy.py
for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
import pivot_study  # noqa: E402
from gsic_model import floatref, numerics  # noqa: E402
from gsic_model.cases import qpsk_samples  # noqa: E402

SEED = 4040
CHUNK = 20
RES = 12
OPS = ("SIC", "MMSE")

# The family: copies of one strong user
SHAPES = ((16, 4), (32, 8), (64, 16))
COPIES_MAX = 12
SHIFTS = (3, 4, 5)
STRONG_RMS = (4000.0, 12000.0)
OTHER_RMS = (300.0, 800.0)
STRONG_LAST = 0.75


def plan(shapes, copies, shifts, free_first, sigma2_bits, close=None, mixed=False):
    """copies (low, high) is capped at L - 2. free_first is the share of
    PRBs with every free layer but at most one ahead of the copies. close
    gives the rms range in codes of an independent Gaussian on each copy,
    and mixed draws a shift per copy."""
    return {"shapes": shapes, "copies": copies, "shifts": shifts, "free_first": free_first,
            "sigma2_bits": sigma2_bits, "close": close, "mixed": mixed}


# The hard corner is where the whole family clamps: 64x16, many copies 24 dB
# down, the free layers ahead of them, the floor binding
PLANS = {
    "family": plan(SHAPES, (1, COPIES_MAX), SHIFTS, 0.5, (8.0, 24.0)),
    "hard": plan(SHAPES[-1:], (8, 12), (4,), 1.0, (8.0, 18.0)),
    "close": plan(SHAPES[-1:], (8, 12), (4,), 1.0, (8.0, 18.0), close=(0.5, 4.0)),
    "mixed": plan(SHAPES[-1:], (8, 12), SHIFTS, 1.0, (8.0, 18.0), mixed=True),
}

# A bit counts when double precision gives its LLR at least this magnitude
CONFIDENT = 4.0
# A clamped pivot counts when its exact value is above this many sigma2'
FAR_ABOVE = 4.0

# PRBs per family at --scale 1, and which ops run on it
FAMILIES = {
    "family": (1200, OPS),
    "hard": (1000, OPS),
    "close": (500, ("SIC",)),
    "mixed": (300, ("SIC",)),
    "pairs": (2000, ("SIC",)),
}
FAMILY_TEXT = {
    "family": "identical copies, 16x4, 32x8 and 64x16 in turn, 1 to min(12, L - 2) copies, shift 3 to 5 bits, "
              "strong rms 4,000 to 12,000 codes, others 300 to 800, sigma2 2^8 to 2^24, free layers ahead of "
              "the copies in half the PRBs and on random layers in the others",
    "hard": "the hard corner: identical copies at 64x16, 8 to 12 copies shifted by 4 bits, every free layer "
            "ahead of the copies but at most one, sigma2 2^8 to 2^18 (the floor binds)",
    "close": "close copies in the hard corner: each copy plus its own Gaussian of 0.5 to 4 codes rms",
    "mixed": "users in one direction in the hard corner: each copy shifted by its own 3 to 5 bits",
    "pairs": "the PRBs of make pivot-study (seed 3616): 8 to 16 layers, 1 to L/2 pairs in one direction",
}

# The SINR bias of the floor on equal-power Rayleigh users (the channels of
# make accuracy) at per-antenna SNRs above its targets
PROXY_SNRS = (10.0, 15.0, 20.0, 25.0, 30.0)
PROXY_PRBS = 60
PROXY_RES = 12


def variant(name, floor=16, guard=0, order="static"):
    """order: static (the model's, by descending stored diagonal), index
    (the layer order, forced through the model) or dynamic (pivoting)."""
    return {"name": name, "floor": floor, "guard": guard, "order": order}


VARIANTS = (
    variant("floor 16 (main)"),
    variant("layer order", order="index"),
    variant("floor 32", floor=32),
    variant("floor 64", floor=64),
    variant("guard 2", guard=2),
    variant("guard 4", guard=4),
    variant("pivoting", order="dynamic"),
)


def log_uniform(rng, low, high):
    return float(np.exp(rng.uniform(np.log(low), np.log(high))))


def cplx(a):
    return a[..., 0].astype(float) + 1j * a[..., 1].astype(float)


# Engine variants around numerics.ldl_inverse

ENGINE = numerics.ldl_inverse
IN_RANGE = numerics.in_range
SAT = numerics.sat
WORD = (1 << (numerics.COEF_W - 1)) - 1


def factor_in_order(a, floor, width, pick):
    """The factorization of the numerics specification, the next pivot chosen
    by pick(a, remaining). Every entry (i, c) takes the update of row i, so
    row p holds at its step what the engine's upper triangle holds when it
    factors in the order found. Returns the order and the clamped pivots."""
    a = a.copy()
    remaining = list(range(a.shape[0]))
    order, pivots = [], []
    while remaining:
        p = pick(a, remaining)
        order.append(p)
        remaining.remove(p)
        pivot = max(int(a[p, p, 0]), floor)
        pivots.append(pivot)
        if not remaining:
            break
        rest = np.asarray(remaining)
        r, n, _ = numerics.recip(pivot)
        xr, xi = a[p, rest, 0] * r, -a[p, rest, 1] * r
        shift = max(0, numerics.bitlen(max(np.abs(xr).max(), np.abs(xi).max())) - 17)
        lr = SAT(numerics.rnd_arr(xr, shift), numerics.COEF_W)[:, None]
        li = SAT(numerics.rnd_arr(xi, shift), numerics.COEF_W)[:, None]
        pr, pi = numerics.cmul(lr, li, a[p, rest, 0][None, :], a[p, rest, 1][None, :])
        block = np.ix_(rest, rest)
        for part, product in ((0, pr), (1, pi)):
            a[..., part][block] = SAT(a[..., part][block] - numerics.rnd_arr(product, 16 + n - shift), width)
        a[rest, rest, 1] = 0
    return order, pivots


def largest_diagonal(a, remaining):
    return max(remaining, key=lambda r: (int(a[r, r, 0]), -r))


def next_in_line(_, remaining):
    return remaining[0]


@contextlib.contextmanager
def guard_bits(guard, ranges):
    """A held and updated with guard more fraction bits. The engine runs on
    A 2^guard with words of 18 + guard bits for A, while the rows of L and W
    (the only one-dimensional words it saturates) keep 18 bits. The range
    checks, whose bounds are those of an 18-bit A, record instead of failing."""
    if not guard:
        yield
        return
    wide = numerics.COEF_W + guard

    def sat(x, n):
        return SAT(x, n - guard if n == wide and np.ndim(x) == 1 else n)

    def record(name, values, lo, hi):
        values = np.asarray(values)
        if values.size:
            key = name.split(" of ")[0]
            low, high = ranges.get(key, (int(values.min()), int(values.max())))
            ranges[key] = (min(low, int(values.min())), max(high, int(values.max())))

    numerics.COEF_W, numerics.sat, numerics.in_range = wide, sat, record
    try:
        yield
    finally:
        numerics.COEF_W, numerics.sat, numerics.in_range = wide - guard, SAT, IN_RANGE


def run_engine(v, gfull, sigma2p, trace, lamp=None, order=None):
    """The model's engine in the order of variant v on A = G' + diag(lambda'),
    in place of the order that the model passes. Q and s come back in layer
    order, and the trace's A, d, L, W and V are in the engine's order."""
    layers = gfull.shape[0]
    if lamp is None:
        lamp = np.full(layers, sigma2p, dtype=np.int64)
    guard = v["guard"]
    a = gfull.copy()
    a[np.arange(layers), np.arange(layers), 0] += lamp
    if v["order"] == "static":
        order = numerics.factor_order(gfull)
    elif v["order"] == "dynamic":
        order, _ = factor_in_order(a << guard, sigma2p << guard, numerics.COEF_W + guard, largest_diagonal)
    else:
        order = np.arange(layers)
    order = [int(layer) for layer in order]
    permute = np.ix_(order, order)
    ranges = {}
    with guard_bits(guard, ranges):
        q, pexp = ENGINE(gfull << guard, sigma2p << guard, trace, lamp << guard, order=order)
    if v["order"] == "dynamic":
        found = factor_in_order(a[permute] << guard, sigma2p << guard, numerics.COEF_W + guard, next_in_line)[1]
        assert list(trace["d"]) == found, "the order search and the engine disagree on the pivots"
    # A 2^g has the inverse P 2^-g, which is the same Q with s lower by g/2
    pexp = pexp + guard // 2
    trace.update({"pexp": pexp, "order": order, "exact_d": floatref.ldl(cplx(a[permute]))[1],
                  "pivots": trace["d"] / float(1 << guard), "ranges": ranges,
                  "wide": any(int(np.abs(trace[name]).max()) > WORD for name in ("L", "W", "V", "P"))})
    return q, pexp


@contextlib.contextmanager
def engine_variant(v):
    saved = numerics.SIGMA2_MIN, numerics.ldl_inverse
    numerics.SIGMA2_MIN = v["floor"]
    numerics.ldl_inverse = lambda gfull, sigma2p, trace, lamp=None, order=None: \
        run_engine(v, gfull, sigma2p, trace, lamp)
    try:
        yield
    finally:
        numerics.SIGMA2_MIN, numerics.ldl_inverse = saved


# Draws

def fit_samples(gauss, rms, copies, bits):
    """Channel codes and QPSK samples, the channel scaled down until y fits
    16 bits. copies maps a layer to (source, shift, perturbation)."""
    scale = 1.0
    while True:
        h = np.clip(np.rint(gauss * rms[None, :, None] * scale), -32767, 32767).astype(np.int64)
        for layer, (source, shift, extra) in copies.items():
            h[:, layer] = np.clip((h[:, source] >> shift) + extra, -32767, 32767)
        y = qpsk_samples(h, bits)
        peak = int(np.abs(y).max())
        if peak <= 32767:
            return h, y
        scale *= 32000.0 / peak


def group_layers(rng, layers, count, free_first):
    """The copies and the strong layer. With free_first every free layer
    but at most one comes ahead of the group, the strong layer last in it.
    Otherwise the group sits on random layers, the strong one after every
    copy three times in four."""
    if free_first:
        free = layers - count - 1
        first = free - int(rng.integers(0, 2)) if free else 0
        group = list(range(first, first + count + 1))
        return group[:-1], group[-1]
    group = sorted(int(x) for x in rng.permutation(layers)[:count + 1])
    strong = group[-1] if rng.random() < STRONG_LAST else int(rng.choice(group))
    return [layer for layer in group if layer != strong], strong


def copies_draw(family, seed, index):
    """One PRB of a family of weak copies of a strong user."""
    rng = np.random.default_rng([seed, sum(map(ord, family)), index])
    p = PLANS[family]
    ant, layers = p["shapes"][index % len(p["shapes"])]
    count = int(rng.integers(p["copies"][0], min(p["copies"][1], layers - 2) + 1))
    copies, strong = group_layers(rng, layers, count, rng.random() < p["free_first"])
    shift = int(rng.choice(p["shifts"]))
    rms = np.array([log_uniform(rng, *OTHER_RMS) for _ in range(layers)])
    rms[strong] = log_uniform(rng, *STRONG_RMS)
    sigma2 = int(round(2.0 ** rng.uniform(*p["sigma2_bits"])))
    bits = rng.integers(0, 2, (RES, layers, 2))
    gauss = rng.standard_normal((ant, layers, 2))
    close = log_uniform(rng, *p["close"]) if p["close"] else 0.0
    spec = {}
    for layer in copies:
        own = int(rng.choice(p["shifts"])) if p["mixed"] else shift
        spec[layer] = (strong, own, np.rint(rng.standard_normal((ant, 2)) * close).astype(np.int64))
    h, y = fit_samples(gauss, rms, spec, bits)
    return {"h": h, "y": y, "bits": bits, "sigma2": sigma2, "strong": [strong], "tied": sorted(copies) + [strong],
            "text": f"{ant}x{layers}, copies on layers {' '.join(map(str, copies))} of layer {strong} "
                    f"(rms {rms[strong]:.0f}), shift {shift}{' (mixed)' if p['mixed'] else ''}, "
                    f"perturbation {close:.2f} codes, sigma2 {sigma2}"}


def with_strong(draw):
    """A draw of make pivot-study, with the stronger user of each pair."""
    strong = []
    for first, second in draw["pairs"]:
        power = [int(np.sum(draw["h"][:, layer] ** 2)) for layer in (first, second)]
        strong.append(first if power[0] >= power[1] else second)
    return dict(draw, strong=strong, tied=sorted(layer for pair in draw["pairs"] for layer in pair))


def family_draw(family, index):
    if family == "pairs":
        return with_strong(pivot_study.pair_draw(pivot_study.SEED, index))
    return copies_draw(family, SEED, index)


# One PRB under every variant

def examine(draw, ops=OPS, variants=VARIANTS):
    """Per op and variant: the confident decisions of the free layers lost
    against double precision, the strong pivots against exact arithmetic on
    the same stored A, and the engine's exponents."""
    h, y, sigma2 = draw["h"], draw.get("y"), draw["sigma2"]
    if y is None:
        y = qpsk_samples(h, draw["bits"])
    layers = h.shape[1]
    free = [layer for layer in range(layers) if layer not in draw["tied"]]
    qam = [0] * layers
    rows = {}
    for op in ops:
        ref = floatref.mmse_sic(cplx(h) / 32768.0, cplx(y) / 32768.0, sigma2 * 2.0 ** -30, op, qam)
        ref_llr = ref["llr"].reshape(RES, layers, 2)[:, free]
        confident = np.abs(ref_llr) >= CONFIDENT
        for v in variants:
            with engine_variant(v):
                llr, tr = numerics.detect_prb(h, y, sigma2, op, qam, trace=True)
            sign = np.sign(np.asarray(llr, dtype=np.int64)).reshape(RES, layers, 2)[:, free]
            differ = sign != np.sign(ref_llr)
            at = [tr["order"].index(layer) for layer in draw["strong"]]
            computed, exact = tr["pivots"][at], tr["exact_d"][at]
            floor = tr["sigma2p"]
            # how many times the strong pivot's error fits into the error that clamps it
            short = exact - computed
            margin = np.where(short > 0, (exact - floor) / np.where(short > 0, short, 1.0), np.inf)
            far = tr["exact_d"] > FAR_ABOVE * floor
            clamped = (tr["pivots"] == floor) & far
            rows[op, v["name"]] = {
                "lost": int(np.sum(differ & confident)), "confident": int(np.sum(confident)),
                "differ": int(np.sum(differ)), "bits": differ.size,
                "low": float((computed / exact).min()), "high": float((computed / exact).max()),
                "margin": float(margin.min()), "clamped": bool(np.any(clamped)),
                "others": float((tr["pivots"][far] / tr["exact_d"][far]).min()) if np.any(far) else 1.0,
                "s": int(tr["pexp"].max()), "ew": int(tr["wexp"].max()), "wide": tr["wide"],
                "ranges": tr["ranges"], "binds": numerics.rnd(sigma2, tr["k"]) < v["floor"],
                "d": [round(float(x), 1) for x in tr["pivots"]], "exact": [round(float(x), 1) for x in tr["exact_d"]],
                "order": list(tr["order"]),
            }
    return rows


def family_chunk(family, first, count):
    ops = FAMILIES[family][1]
    out = []
    for index in range(first, first + count):
        draw = family_draw(family, index)
        rows = examine(draw, ops)
        for row in rows.values():
            del row["d"], row["exact"], row["order"]
        out.append({"index": index, "spread": draw.get("spread"), "rows": rows})
    return out


def example_task():
    """The example pair of make pivot-study, after a check that the variant
    of main gives the model's own bytes on a PRB of the hard corner."""
    draw = family_draw("hard", 0)
    args = draw["h"], draw["y"], draw["sigma2"], "SIC", [0] * draw["h"].shape[1]
    plain = numerics.detect_prb(*args)[0]
    with engine_variant(VARIANTS[0]):
        assert np.array_equal(plain, numerics.detect_prb(*args)[0]), "the variant of main is not the model"
    return examine(with_strong(pivot_study.pair_example()), ("SIC",))


# Cost of each variant on the channels of make accuracy

@contextlib.contextmanager
def named_variant(index):
    with engine_variant(VARIANTS[index]):
        yield


def sweep_task(index, config, snr, stream):
    cfg = accuracy.CONFIGS[config]
    with named_variant(index):
        r = accuracy.run_point(cfg, snr, cfg["prbs"], stream)
    return {name: r[name] for name in ("fixed", "float", "agree", "bits")}


def agree_task(index, config, snr):
    cfg = accuracy.CONFIGS[config]
    with named_variant(index):
        r = accuracy.run_point(cfg, snr, cfg["agree_prbs"], 1000)
    return {name: r[name] for name in ("fixed", "float", "agree", "bits")}


def corner_task(index, case):
    with named_variant(index):
        ok, near, agree, pinned, _ = accuracy.run_corner(*accuracy.corner_cases()[case])
    return {"ok": ok, "near": near, "agree": agree, "pinned": pinned}


def proxy_task(index, config, snr):
    """LLR SINR of SIC against double precision, its bias in dB over every
    layer, the PRBs where the floor binds, and the hard decisions that differ."""
    cfg = accuracy.CONFIGS[config]
    rng = np.random.default_rng([SEED, config, int(snr * 10)])
    qam = [cfg["qam"]] * cfg["layers"]
    bias, binds, differ, bits = [], 0, 0, 0
    with named_variant(index):
        for _ in range(PROXY_PRBS):
            h, y, sigma2, _ = accuracy.draw_prb(rng, cfg["ant"], cfg["layers"], cfg["qam"], snr, n_re=PROXY_RES)
            code = accuracy.sigma2_code(sigma2)
            llr, tr = numerics.detect_prb(accuracy.to_codes(h), accuracy.to_codes(y), code, "SIC", qam, trace=True)
            ref = floatref.mmse_sic(h, y, sigma2, "SIC", qam)
            fixed = np.zeros(cfg["layers"])
            fixed[tr["scalars"]["layer"]] = tr["scalars"]["sinr"] / 32.0
            exact = np.minimum(ref["lsinr"], numerics.SINR_MAX / 32.0)
            bias.extend(10.0 * np.log10(np.maximum(fixed, 1.0 / 32.0) / exact))
            binds += numerics.rnd(code, tr["k"]) < VARIANTS[index]["floor"]
            differ += int(np.sum((llr < 0) != (ref["llr"] < 0)))
            bits += llr.size
    return {"bias": float(np.mean(bias)), "worst": float(np.min(bias)), "binds": binds, "differ": differ,
            "bits": bits}


# Reports

def ratio_text(x):
    return "inf" if np.isinf(x) else f"{x:.3f}" if x < 10 else f"{x:.0f}"


def family_report(family, results):
    prbs, ops = len(results), FAMILIES[family][1]
    print(f"\n{family}: {prbs} PRBs, {FAMILY_TEXT[family]}")
    if family == "pairs":
        narrow = [r for r in results if r["spread"] <= pivot_study.NARROW_DB]
        print(f"  ({len(narrow)} of them with a power spread up to {pivot_study.NARROW_DB:.0f} dB, "
              "the group in which make pivot-study has no differing PRB at the floor of 16)")
    header = (f"  {'variant':<18}" + "".join(f"{'lost ' + op:>11}{'bits':>6}" for op in ops)
              + f"{'clamped':>9}{'low':>8}{'high':>8}{'margin':>8}{'others':>8}{'s':>4}{'ew':>4}{'wide':>6}")
    if family == "pairs":
        header += f"{'lost narrow':>13}{'differ narrow':>15}"
    print(header)
    for v in VARIANTS:
        name = v["name"]
        first = [r["rows"][ops[0], name] for r in results]
        cells = ""
        for op in ops:
            rows = [r["rows"][op, name] for r in results]
            cells += f"{sum(row['lost'] > 0 for row in rows):>11}{sum(row['lost'] for row in rows):>6}"
        low = min(row["low"] for row in first)
        margin = min(row["margin"] for row in first)
        line = (f"  {name:<18}{cells}{sum(row['clamped'] for row in first):>9}{ratio_text(low):>8}"
                f"{ratio_text(max(row['high'] for row in first)):>8}{ratio_text(margin):>8}"
                f"{ratio_text(min(row['others'] for row in first)):>8}"
                f"{max(row['s'] for row in first):>4}{max(row['ew'] for row in first):>4}"
                f"{sum(row['wide'] for row in first):>6}")
        if family == "pairs":
            rows = [r["rows"]["SIC", name] for r in narrow]
            line += f"{sum(row['lost'] > 0 for row in rows):>13}{sum(row['differ'] > 0 for row in rows):>15}"
        print(line)
    ranges = {}
    for r in results:
        for v in VARIANTS:
            for key, (lo, hi) in r["rows"][ops[0], v["name"]]["ranges"].items():
                old = ranges.setdefault((v["name"], key), (lo, hi))
                ranges[v["name"], key] = (min(old[0], lo), max(old[1], hi))
    for v in VARIANTS:
        if v["guard"]:
            print(f"  {v['name']}: nD {ranges[v['name'], 'nD']}, xl {ranges[v['name'], 'xl']} over the factorizations")


def draw_report(family, results):
    """The PRB of a family with the lowest strong pivot on main, pivot by pivot."""
    base = VARIANTS[0]["name"]
    worst = min(results, key=lambda r: r["rows"]["SIC", base]["low"])
    draw = family_draw(family, worst["index"])
    rows = examine(draw, ("SIC",))
    print(f"\n{family} PRB {worst['index']}, the lowest strong pivot on main: {draw['text']}. Pivots in "
          "engine order, computed against exact on the same stored A, and the free layers' confident bits lost")
    for v in VARIANTS:
        row = rows["SIC", v["name"]]
        print(f"  {v['name']:<18} lost {row['lost']} of {row['confident']}, strong ratio {row['low']:.3f}, "
              f"order {' '.join(map(str, row['order']))}")
        print(f"  {'':<18} d     {' '.join(f'{x:g}' for x in row['d'])}")
        print(f"  {'':<18} exact {' '.join(f'{x:g}' for x in row['exact'])}")


def example_report(rows):
    print("\nThe example pair of make pivot-study (rng seed 201, sigma2 2^18), SIC")
    for v in VARIANTS:
        row = rows["SIC", v["name"]]
        print(f"  {v['name']:<18} lost {row['lost']:>3} of {row['confident']}, strong ratio {row['low']:.3f}, "
              f"s {row['s']}, ew {row['ew']}")


def gap_text(cfg, points):
    """The gap at BER 1e-2 of a sweep of make accuracy, bit-accurate less double precision."""
    fixed = accuracy.crossing(cfg["snr_db"], [p["fixed"] for p in points], accuracy.BER_TARGET)
    exact = accuracy.crossing(cfg["snr_db"], [p["float"] for p in points], accuracy.BER_TARGET)
    return "not bracketed" if fixed is None or exact is None else f"{fixed - exact:+.3f} dB"


def accuracy_report(sweeps, agrees, corners):
    print("\nThe SIC op of make accuracy under each variant: its sweeps, agreement points and corner cases. "
          "same as main: every sweep and agreement point gives the error counts and agreement of the floor of "
          "16. Op SOFT (accuracy_soft.py) is not run")
    base = VARIANTS[0]["name"]
    print(f"  {'variant':<18}" + "".join(f"{cfg['name'] + ' gap':>20}{'agree':>9}" for cfg in accuracy.CONFIGS)
          + f"{'same as main':>14}{'corner cases':>14}")
    for v in VARIANTS:
        name = v["name"]
        cells = ""
        same = True
        for config, cfg in enumerate(accuracy.CONFIGS):
            points = sweeps[name, config]
            gap = gap_text(cfg, points)
            agree = agrees.get((name, config))
            agree_text = "-" if agree is None else f"{agree['agree']:.5f}"
            cells += f"{gap:>20}{agree_text:>9}"
            same &= all(p["fixed"] == q["fixed"] and p["agree"] == q["agree"]
                        for p, q in zip(points, sweeps[base, config]))
            if agree is not None and (base, config) in agrees:
                same &= agree["agree"] == agrees[base, config]["agree"]
        passed = sum(c["ok"] for c in corners[name])
        print(f"  {name:<18}{cells}{'yes' if same else 'no':>14}{f'{passed} of {len(corners[name])} ok':>14}")
        for case, c in zip(accuracy.corner_cases(), corners[name]):
            if not c["ok"]:
                print(f"    corner case {case[0]} fails: affected |LLR| {c['near']:.2f}, others agree "
                      f"{c['agree']:.4f}, pinned {c['pinned']}")


def proxy_report(proxy):
    print(f"\nSINR bias above the accuracy targets: mean over layers of 10 log10(LLR SINR / double-precision "
          f"SINR), both capped at {numerics.SINR_MAX / 32.0:.0f}, SIC, {PROXY_PRBS} PRBs of {PROXY_RES} REs "
          "per point, equal-power Rayleigh at the receive level of make accuracy; binds: PRBs with "
          "rnd(sigma2, k) below the floor; hard: hard decisions that differ")
    for config, cfg in enumerate(accuracy.CONFIGS):
        print(f"  {cfg['name']:<14}" + "".join(f"{f'{snr:.0f} dB bias':>13}{'binds':>6}{'hard':>6}"
                                                for snr in PROXY_SNRS))
        for v in VARIANTS:
            cells = ""
            for snr in PROXY_SNRS:
                p = proxy[v["name"], config, snr]
                cells += f"{p['bias']:>+13.2f}{p['binds']:>6}{p['differ']:>6}"
            print(f"  {v['name']:<14}{cells}")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    parser.add_argument("--scale", type=float, default=1.0, help="factor on the PRBs of every family")
    args = parser.parse_args(argv)
    start = time.time()

    tasks, keys = [], []
    for family, (prbs, _) in FAMILIES.items():
        count = max(1, int(round(prbs * args.scale)))
        for first in range(0, count, CHUNK):
            tasks.append((family_chunk, (family, first, min(CHUNK, count - first))))
            keys.append(("family", family))
    tasks.append((example_task, ()))
    keys.append(("example",))
    for index, v in enumerate(VARIANTS):
        for config, cfg in enumerate(accuracy.CONFIGS):
            for stream, snr in enumerate(cfg["snr_db"]):
                tasks.append((sweep_task, (index, config, float(snr), stream)))
                keys.append(("sweep", v["name"], config))
            for snr in PROXY_SNRS:
                tasks.append((proxy_task, (index, config, snr)))
                keys.append(("proxy", v["name"], config, snr))
        for case in range(len(accuracy.corner_cases())):
            tasks.append((corner_task, (index, case)))
            keys.append(("corner", v["name"]))
    done = accuracy.parallel(accuracy.run_named, tasks, args.jobs)

    families = {family: [] for family in FAMILIES}
    sweeps, proxy, corners, example = {}, {}, {}, None
    for key, result in zip(keys, done):
        if key[0] == "family":
            families[key[1]].extend(result)
        elif key[0] == "example":
            example = result
        elif key[0] == "sweep":
            sweeps.setdefault(key[1:], []).append(result)
        elif key[0] == "proxy":
            proxy[key[1:]] = result
        else:
            corners.setdefault(key[1], []).append(result)

    # The agreement points sit where double precision crosses its BER, which every variant shares
    tasks, keys = [], []
    for config, cfg in enumerate(accuracy.CONFIGS):
        exact = accuracy.crossing(cfg["snr_db"], [p["float"] for p in sweeps[VARIANTS[0]["name"], config]],
                                  accuracy.AGREE_BER)
        if exact is None:
            continue
        for index, v in enumerate(VARIANTS):
            tasks.append((agree_task, (index, config, exact)))
            keys.append((v["name"], config))
    agrees = dict(zip(keys, accuracy.parallel(accuracy.run_named, tasks, args.jobs)))

    print("Weak copies of a strong user: remedies in the bit-accurate model\n")
    print(f"Every PRB carries QPSK at +-23170 per part on {RES} REs without noise. lost: PRBs (and bits) of the "
          f"free layers, those outside the copies and pairs, whose LLR sign differs from floatref.mmse_sic "
          f"with the descriptor's sigma2 where that LLR is at least {CONFIDENT:g} (an LLR of 0 differs). "
          f"clamped: PRBs with a pivot at sigma2' whose exact value is above {FAR_ABOVE:g} sigma2'. low and "
          "high: least and largest ratio of the computed strong pivot (the stronger user of each group) to "
          "its exact value on the same stored A in the same order. margin: least factor by which the strong "
          "pivot's shortfall would have to grow to clamp it, (exact - sigma2') / (exact - computed). others: "
          f"least ratio over every pivot whose exact value is above {FAR_ABOVE:g} sigma2'. wide: PRBs "
          "on which a guard run held an L, W, V or Q word past 18 bits, so that it is not the model of an "
          "engine with only A widened (none is expected).")
    for family in FAMILIES:
        family_report(family, families[family])
    for family in ("hard", "close"):
        draw_report(family, families[family])
    example_report(example)
    accuracy_report(sweeps, agrees, corners)
    proxy_report(proxy)
    print(f"\nrun time {time.time() - start:.0f} s")
    wide = sum(r["rows"][key]["wide"] for results in families.values() for r in results for key in r["rows"])
    if wide:
        print(f"FAIL: {wide} guard runs are not models of an engine with only A widened")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
