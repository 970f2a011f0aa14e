#!/usr/bin/env python3
"""Vectors for tb_engine: Gram matrices and the inverse engine's expected trace.

Each case draws a channel, forms G', sigma2' with the reference model
(gram_and_z, normalize), takes the factorization order of the stored
diagonal (factor_order) and runs its inverse and ordering steps
(ldl_inverse, order_stages, place) to get P, the layer exponents, P after
every downdate, the stage scalars with ISNR and the coefficient set. A SOFT
case also draws the residual variances of its 12 sample REs per layer, and
the model's estimator (estimate_loads) turns them into IB_j and the loads,
which set the exponent, lambda' and the weight rows (soft_weights). Two
corners have the testbench answer the E or the Es command with zero, which
no PRB without downdates gives, and take the model's stage at that value.
The SOFT cases and the collinear pairs at sigma2' of one LSB (layer
exponents of 12) draw from generators of their own, so the SIC and MMSE
cases keep their channels. The collinear pairs and the cascades take
sigma2' directly, below the array's sigma2' floor, and run in the layer
order, where they still cascade. Cases of their own hand the engine a
random order, or an order with tied diagonals. dv/units/engine_l4
calls main() with a smaller MAX_LAYERS, and dv/units/engine_cascade calls
cascade_main() for PRBs with a pivot cascade. Usage: gen.py BUILD_DIR
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from gsic_model.numerics import (MU_ONE, PEXP_MAX, SINR_MAX, T_CAP, WEXP_MAX, _filter_row,  # noqa: E402
                                 estimate_loads, factor_order, gram_and_z, inverse_sinr, ldl_inverse,
                                 normalize, floor_binds, normalize_loads, order_stages, place,
                                 soft_weights)

SEED = 20261
SOFT_SEED = 20262
COLLINEAR_SEED = 20263
CASCADE_SEED = 20264
ORDER_SEED = 20265
OP_CODE = {"MMSE": 0, "SIC": 1, "SOFT": 2}
SIGMA2_ONE = 1 << 30
SAMPLE_RES = 12
V_ONE = 128
# Stage values the testbench forces: none, E = 0, Es = 0
CORNER = {None: 0, "E": 1, "Es": 2}
# sigma2' fed to the engine directly, below the sigma2' floor of the array
ENGINE_SIGMA2P = 1


def channel(rng, ant, layers, scale):
    """Complex Gaussian entries in Q1.15 with saturation."""
    values = rng.normal(size=(ant, layers, 2)) * scale * 32768 / np.sqrt(2 * ant)
    return np.clip(np.rint(values), -32768, 32767).astype(np.int64)


def sigma2_code(scale, snr_db):
    """Noise variance per antenna for a per-layer SNR, in LSBs of 2^-30."""
    return max(1, int(round(scale ** 2 / (10 ** (snr_db / 10)) * SIGMA2_ONE)))


def random_qam(rng, layers):
    return [int(q) for q in rng.integers(0, 4, size=layers)]


def variances(rng, layers, kind):
    """v of the 12 sample REs per layer [12, L]: every v 1 (no prior), every v
    0 (perfect priors, vbar clamps at v_min), or a level of its own per layer
    from 0 to 1 with some spread over the REs."""
    if kind == "none":
        return np.full((SAMPLE_RES, layers), V_ONE, dtype=np.int64)
    if kind == "perfect":
        return np.zeros((SAMPLE_RES, layers), dtype=np.int64)
    level = rng.uniform(0.0, 1.0, size=layers)
    # the ends of the range, v_min and 1, on some layers
    level[rng.random(layers) < 0.2] = 0.0
    level[rng.random(layers) < 0.15] = 1.0
    spread = rng.uniform(0.0, 0.3, size=layers)
    v = level[None, :] + spread[None, :] * rng.normal(size=(SAMPLE_RES, layers))
    return np.clip(np.rint(V_ONE * v), 0, V_ONE).astype(np.int64)


def force_stage(stages, q, pexp, qam, corner):
    """The model's stages of an MMSE or SOFT PRB with E or Es forced to zero.
    E = 0 gives mu = 1 and a new filter row (the SINR of SOFT comes from Es).
    A zero E or Es saturates its reciprocal, so the SINR of SIC and MMSE at
    E = 0 and of SOFT at Es = 0 is the largest code. Either zero empties the
    row's weights."""
    layers = q.shape[0]
    for st in stages:
        k = st["layer"]
        if corner == "E":
            st["E"] = 0
            st["mu"] = MU_ONE
            f, est_shift, flag, info = _filter_row(q, pexp, k, list(range(layers)), MU_ONE, qam[k], layers)
            st.update({"F": f, "est_shift": est_shift, "zero": flag, **info})
            if "Es" not in st:
                st["SINR"] = SINR_MAX
        else:
            st["Es"] = 0
            st["SINR"] = SINR_MAX
        st["LSINR"] = 0 if st["zero"] else st["SINR"]


def build_case(name, h, sigma2, op, qam, v_sample=None, corner=None, sigma2p=None, order=None):
    """sigma2p, where given, replaces the model's sigma2' as the engine's input,
    and order the factorization order of the stored diagonal."""
    ant, layers = h.shape[0], h.shape[1]
    y = np.zeros((0, ant, 2), dtype=np.int64)
    g_raw, _ = gram_and_z(h, y)
    sic = op == "SIC"
    soft = op == "SOFT"
    trace = {}
    lam = lamp = ib = None
    if soft:
        if v_sample is None:
            v_sample = np.full((SAMPLE_RES, layers), V_ONE, dtype=np.int64)
        loads = estimate_loads(v_sample, sigma2)
        ib = loads["IB"]
        lam = loads["lam"]
    _, k, gfull, floored, _ = normalize(g_raw, np.zeros((0, layers, 2), dtype=np.int64), sigma2, lam)
    # A sigma2' given below the floor keeps the loads rnd(lam, k), so that
    # small loads still reach the engine
    binds = sigma2p is None and floor_binds(sigma2, k)
    if sigma2p is None:
        sigma2p = floored
    if soft:
        lamp = normalize_loads(lam, k, sigma2p, ib, binds)
    if order is None:
        order = factor_order(gfull)
    q, pexp = ldl_inverse(gfull, sigma2p, trace, lamp, order)
    stages = order_stages(q, pexp, sigma2p, qam, sic, trace, lamp, ib)
    if corner is not None:
        assert not sic
        force_stage(stages, q, pexp, qam, corner)
    s, scalars = place(stages, gfull, qam, sic)
    isnr = [inverse_sinr(stage) for stage in stages]
    wm = we = None
    if soft:
        wm, we = soft_weights(q, pexp, sigma2p, stages, ib)[:2]
    return {"name": name, "layers": layers, "op": op, "sic": sic, "qam": qam, "sigma2p": sigma2p,
            "G": gfull, "P": q, "pexp": pexp, "stages": stages, "S": s, "scalars": scalars,
            "isnr": isnr, "wm": wm, "we": we, "peak": trace["P_acc_peak_bits"],
            "wexp": trace["wexp"], "T": trace["T"], "lamp": lamp, "ib": ib, "corner": corner,
            "order": np.asarray(order, dtype=np.int64)}


def shaped_case(rng, kind, layers, sig, op, suffix="", v_kind="none"):
    """A PRB of identical columns 0 and 1, a zero column or an all-zero channel."""
    if kind == "all_zero":
        h = np.zeros((64, layers, 2), dtype=np.int64)
        name = f"all_zero_L{layers}{suffix}"
    else:
        h = channel(rng, 64, layers, 1.0)
        if kind == "identical":
            h[:, 1, :] = h[:, 0, :]
        else:
            h[:, layers // 2, :] = 0
        name = f"{kind}_L{layers}_s{sig}{suffix}"
    v_sample = variances(rng, layers, v_kind) if op == "SOFT" else None
    return build_case(name, h, sig, op, random_qam(rng, layers), v_sample)


def random_case(rng, top, name, draw_op):
    """A random size, antenna count, modulation and noise level; name may hold {op}."""
    layers = int(rng.integers(1, top + 1))
    ant = int(rng.choice([16, 32, 64]))
    layers = min(layers, ant)
    scale = float(rng.choice([0.05, 0.3, 1.0, 1.5]))
    snr_db = float(rng.uniform(-5.0, 40.0))
    op = draw_op(rng)
    h = channel(rng, ant, layers, scale)
    qam = random_qam(rng, layers)
    v_sample = None
    if op == "SOFT":
        v_sample = variances(rng, layers, str(rng.choice(["none", "perfect", "mixed", "mixed"])))
    return build_case(name.format(op=op), h, sigma2_code(scale, snr_db), op, qam, v_sample)


def cases(rng, max_layers):
    out = []
    top = max_layers
    rated = [layers for layers in (4, 8, 16) if layers <= top]
    # corner cases of the requirements and the design review
    for layers, sig in dict.fromkeys(((2, 1), (2, 4096), (4, 1), (top, 1), (top, 1 << 20))):
        out.append(shaped_case(rng, "identical", layers, sig, "SIC"))
    for layers in (1, top):
        out.append(shaped_case(rng, "all_zero", layers, 1 << 20, "SIC"))
    for layers, sig in ((4, 1 << 20), (top, 1 << 10), (top, 1)):
        out.append(shaped_case(rng, "zero_column", layers, sig, "SIC"))
    for layers in rated:
        h = np.zeros((64, layers, 2), dtype=np.int64)
        for layer in range(layers):
            h[4 * layer, layer, 0] = 16384
        for op in ("SIC", "MMSE"):
            out.append(build_case(f"ties_L{layers}_{op}", h, 1 << 22, op, random_qam(rng, layers)))
    for op in ("SIC", "MMSE"):
        out.append(build_case(f"single_layer_{op}", channel(rng, 32, 1, 1.0), 1 << 16, op, [3]))
    # rated layer counts for the cycle budget, every modulation on each
    for layers in rated:
        for op in ("SIC", "MMSE"):
            for qam_code in range(4):
                h = channel(rng, 64, layers, 1.0)
                sig = sigma2_code(1.0, 6.0 + 6 * qam_code)
                out.append(build_case(f"rated_L{layers}_{op}_q{qam_code}", h, sig, op, [qam_code] * layers))
    # random sizes, antenna counts, modulations and noise levels
    for index in range(120):
        out.append(random_case(rng, top, f"random_{index}",
                               lambda r: "SIC" if r.random() < 0.7 else "MMSE"))
    return out


def soft_cases(rng, max_layers):
    """SOFT PRBs: loads that differ per layer, perfect priors at large sigma2,
    flagged stages, the E and Es corners, one and all layers, the rated counts."""
    out = []
    top = max_layers
    rated = [layers for layers in (4, 8, 16) if layers <= top]
    for layers in (1, top):
        out.append(shaped_case(rng, "all_zero", layers, 1 << 20, "SOFT", "_SOFT", "mixed"))
    for layers, sig in ((4, 1 << 20), (top, 1 << 10), (top, 1)):
        out.append(shaped_case(rng, "zero_column", layers, sig, "SOFT", "_SOFT", "mixed"))
    for layers, sig in ((2, 1), (top, 1 << 20)):
        out.append(shaped_case(rng, "identical", layers, sig, "SOFT", "_SOFT", "perfect"))
    for layers in rated:
        h = np.zeros((64, layers, 2), dtype=np.int64)
        for layer in range(layers):
            h[4 * layer, layer, 0] = 16384
        out.append(build_case(f"ties_L{layers}_SOFT", h, 1 << 22, "SOFT", random_qam(rng, layers)))
    out.append(build_case("single_layer_SOFT", channel(rng, 32, 1, 1.0), 1 << 16, "SOFT", [3],
                          variances(rng, 1, "perfect")))
    # perfect priors at large sigma2 (design review DR-25): lambda = 16 sigma2
    # sets the exponent, so lambda' reaches 2^16 beside a small G'
    for ant, layers in ((64, top), (16, min(top, 16)), (64, min(top, 4))):
        for snr_db in (-5.0, 0.0, 10.0):
            h = channel(rng, ant, layers, 1.0)
            out.append(build_case(f"perfect_{ant}x{layers}_snr{snr_db:+.0f}_SOFT", h, sigma2_code(1.0, snr_db),
                                  "SOFT", random_qam(rng, layers), variances(rng, layers, "perfect")))
    # no channel: lambda alone sets the exponent, and with vsum = 103 (IB =
    # 15271) at sigma2 = 8789, lam = 2^17 - 1 rounds up to lambda' = 2^16, the
    # top of its range
    for layers in dict.fromkeys((1, top)):
        v_sample = np.zeros((SAMPLE_RES, layers), dtype=np.int64)
        v_sample[0, :] = 103
        h = np.zeros((64, layers, 2), dtype=np.int64)
        out.append(build_case(f"top_load_no_channel_L{layers}_SOFT", h, 8789, "SOFT", random_qam(rng, layers),
                              v_sample))
    # a load of its own per layer, from v_min to 1, at 1, 4 and 16 layers
    for layers in dict.fromkeys((1, min(top, 4), top)):
        for index in range(6):
            snr_db = float(rng.uniform(-5.0, 40.0))
            out.append(build_case(f"loads_L{layers}_{index}_SOFT", channel(rng, 64, layers, 1.0),
                                  sigma2_code(1.0, snr_db), "SOFT", random_qam(rng, layers),
                                  variances(rng, layers, "mixed")))
    # E = 0 and Es = 0, forced at the engine's answer
    for corner in ("E", "Es"):
        for layers in dict.fromkeys((1, min(top, 4), top)):
            out.append(build_case(f"corner_{corner}0_L{layers}_SOFT", channel(rng, 64, layers, 1.0),
                                  sigma2_code(1.0, 10.0), "SOFT", random_qam(rng, layers),
                                  variances(rng, layers, "mixed"), corner))
    out.append(build_case(f"corner_E0_L{top}_MMSE", channel(rng, 64, top, 1.0), sigma2_code(1.0, 10.0),
                          "MMSE", random_qam(rng, top), None, "E"))
    # the rated counts, with no prior and with a load per layer
    for layers in rated:
        for qam_code in range(4):
            for v_kind in ("none", "mixed"):
                h = channel(rng, 64, layers, 1.0)
                sig = sigma2_code(1.0, 6.0 + 6 * qam_code)
                out.append(build_case(f"rated_L{layers}_SOFT_q{qam_code}_{v_kind}", h, sig, "SOFT",
                                      [qam_code] * layers, variances(rng, layers, v_kind)))
    # correlated columns, so that weights near one and every exponent occur
    for index in range(40):
        layers = int(rng.integers(2, top + 1))
        ant = int(rng.choice([16, 32]))
        rho = float(rng.choice([0.3, 0.6, 0.8, 0.95]))
        base = channel(rng, ant, 1, 1.0)
        h = channel(rng, ant, layers, 1.0)
        h = np.clip(np.rint(rho * base + np.sqrt(1 - rho * rho) * h), -32768, 32767).astype(np.int64)
        snr_db = float(rng.uniform(0.0, 40.0))
        out.append(build_case(f"correlated_{index}_SOFT", h, sigma2_code(1.0, snr_db), "SOFT",
                              random_qam(rng, layers), variances(rng, layers, "mixed")))
    # random SOFT PRBs with a SIC or MMSE PRB in between now and then
    for index in range(60):
        out.append(random_case(rng, top, f"random_soft_{index}_{{op}}",
                               lambda r: "SOFT" if r.random() < 0.8 else str(r.choice(["SIC", "MMSE"]))))
    return out


def collinear_cases(rng, max_layers):
    """Two users in one direction, 18 dB apart, the weaker one first, beside
    Gaussian layers at sigma2' of one LSB, factored in the layer order. The
    pivot of the stronger one is clamped, its P diagonal and that of the
    weaker one grow far past 1/sigma2', and the layer exponents reach 12.
    Channels are drawn until one does, and the same channel then runs as
    SIC, MMSE and SOFT, and as SIC in the order of the stored diagonal,
    which factors the stronger user first.

    The array floors sigma2' at SIGMA2_MIN and the engine factors the
    stronger user first, where draws like these keep layer exponents of 9
    or less, but the engine takes any sigma2' of one LSB or more and any
    order. We feed it ENGINE_SIGMA2P and the layer order directly so that
    its exponents still reach 12."""
    out = []
    for layers in dict.fromkeys((min(max_layers, 12), max_layers)):
        if layers < 4:
            continue
        scale = 0.125 * 32768 / np.sqrt(2 * layers)
        identity = np.arange(layers)
        for attempt in range(64):
            h = np.clip(np.rint(rng.normal(size=(64, layers, 2)) * scale), -32768, 32767).astype(np.int64)
            h[:, layers - 4, :] = h[:, layers - 3, :] >> 3
            sic = build_case(f"collinear_L{layers}_SIC", h, 1, "SIC", [0] * layers, sigma2p=ENGINE_SIGMA2P,
                             order=identity)
            if max_layers < 12 or max(int(s) for s in sic["pexp"]) >= 12:
                break
        else:
            raise RuntimeError(f"no collinear channel at {layers} layers reaches a layer exponent of 12")
        out.append(sic)
        out.append(build_case(f"collinear_L{layers}_MMSE", h, 1, "MMSE", [0] * layers, sigma2p=ENGINE_SIGMA2P,
                              order=identity))
        out.append(build_case(f"collinear_L{layers}_SOFT", h, 1, "SOFT", [0] * layers,
                              variances(rng, layers, "mixed"), sigma2p=ENGINE_SIGMA2P, order=identity))
        out.append(build_case(f"collinear_L{layers}_SIC_ordered", h, 1, "SIC", [0] * layers,
                              sigma2p=ENGINE_SIGMA2P))
    return out


def rotated(column):
    """j times a channel column: another direction with exactly the same norm."""
    out = np.empty_like(column)
    out[:, 0] = -column[:, 1]
    out[:, 1] = column[:, 0]
    return out


def tied_pairs(layers):
    """(copy, source, rotated) of the tied channels: a rotated copy of column
    0 in the last column, from 4 layers an identical copy of column 1 and
    from 6 layers a rotated copy of column 2."""
    pairs = [(layers - 1, 0, True)]
    if layers >= 4:
        pairs.append((layers - 2, 1, False))
    if layers >= 6:
        pairs.append((layers - 3, 2, True))
    return pairs


def tied_channel(rng, ant, layers):
    """Columns at scales of their own, then copies with exactly the norm of
    their source (tied_pairs). Other columns sit between a copy and its
    source, so that the tie rule decides their places in the order. Entries
    stop at -32767, so that a rotation cannot saturate."""
    scales = rng.choice([0.1, 0.3, 0.6, 1.0], size=layers)
    h = np.clip(np.rint(rng.normal(size=(ant, layers, 2)) * scales[None, :, None] * 32768 / np.sqrt(2 * ant)),
                -32767, 32767).astype(np.int64)
    for copy, source, turn in tied_pairs(layers):
        h[:, copy, :] = rotated(h[:, source, :]) if turn else h[:, source, :]
    return h


def order_cases(rng, max_layers):
    """The engine in orders other than the layer order: random permutations
    of the layers, which it must follow whatever the diagonal says, and
    channels with exactly tied stored diagonals in the order of the stored
    diagonal, where ties go to the lower layer."""
    out = []
    top = max_layers
    for index in range(24):
        layers = int(rng.integers(2, top + 1))
        ant = int(rng.choice([16, 32, 64]))
        layers = min(layers, ant)
        op = str(rng.choice(["SIC", "SIC", "MMSE", "SOFT"]))
        h = channel(rng, ant, layers, float(rng.choice([0.3, 1.0])))
        v_sample = variances(rng, layers, "mixed") if op == "SOFT" else None
        out.append(build_case(f"random_order_{index}_{op}", h, sigma2_code(1.0, float(rng.uniform(0.0, 30.0))), op,
                              random_qam(rng, layers), v_sample, order=rng.permutation(layers)))
    for layers in dict.fromkeys(l for l in (3, 4, 8, top) if l <= top):
        for op in ("SIC", "MMSE", "SOFT"):
            h = tied_channel(rng, 64, layers)
            v_sample = variances(rng, layers, "mixed") if op == "SOFT" else None
            case = build_case(f"tied_L{layers}_{op}", h, sigma2_code(1.0, 20.0), op, random_qam(rng, layers), v_sample)
            if any(case["G"][copy, copy, 0] != case["G"][source, source, 0]
                   for copy, source, _ in tied_pairs(layers)):
                raise RuntimeError(f"{case['name']}: a copy does not tie with its source on the stored diagonal")
            out.append(case)
    return out


def cascade_cases(rng):
    """Pivot cascades at 64 x 16: a strong user in column 5 and the same
    channel shifted right by 5 bits in column 4, beside Gaussian layers, at
    sigma2 of one code. Channels are drawn until at least three pivots
    after the pair are clamped to sigma2', which the factorization alone
    decides, and the same channel then runs as SIC, MMSE and SOFT.

    These PRBs exist to drive ew, T and the layer exponents to their bounds.
    At the array's sigma2' floor no pivot from the pair on is clamped in any
    of the 256 draws, and the order of the stored diagonal factors the
    strong user first, but the engine's input range is any sigma2' of one
    LSB or more in any order, at the same widths. We therefore feed it
    ENGINE_SIGMA2P and the layer order directly, where these channels still
    cascade."""
    layers = 16
    for attempt in range(256):
        h = np.rint(rng.normal(0, 2286, size=(64, layers, 2)))
        h[:, 5, :] = np.rint(rng.normal(0, 11418, size=(64, 2)))
        h = np.clip(h, -32768, 32767).astype(np.int64)
        h[:, 4, :] = h[:, 5, :] >> 5
        g_raw, _ = gram_and_z(h, np.zeros((0, 64, 2), dtype=np.int64))
        _, _, gfull, _, _ = normalize(g_raw, np.zeros((0, layers, 2), dtype=np.int64), 1)
        trace = {}
        with np.errstate(all="ignore"):
            ldl_inverse(gfull, ENGINE_SIGMA2P, trace)
        if sum(int(d) == ENGINE_SIGMA2P for d in trace["d"][6:]) >= 3:
            break
    else:
        raise RuntimeError("no cascade in 256 draws")
    out = []
    identity = np.arange(layers)
    with np.errstate(all="ignore"):
        for op in ("SIC", "MMSE"):
            out.append(build_case(f"cascade_{op}", h, 1, op, [0] * layers, sigma2p=ENGINE_SIGMA2P, order=identity))
        out.append(build_case("cascade_SOFT", h, 1, "SOFT", [0] * layers, variances(rng, layers, "mixed"),
                              sigma2p=ENGINE_SIGMA2P, order=identity))
    return out


def write(path, all_cases):
    with open(path, "w") as f:
        f.write(f"cases {len(all_cases)}\n")
        for case in all_cases:
            layers = case["layers"]
            qam_word = sum(q << (2 * layer) for layer, q in enumerate(case["qam"]))
            f.write(f"case {layers} {OP_CODE[case['op']]} {qam_word} {case['sigma2p']} "
                    f"{CORNER[case['corner']]} {case['name']}\n")
            f.write("o " + " ".join(str(int(layer)) for layer in case["order"]) + "\n")
            if case["op"] == "SOFT":
                for layer in range(layers):
                    f.write(f"l {layer} {int(case['lamp'][layer])} {int(case['ib'][layer])}\n")
            g = case["G"]
            for row in range(layers):
                for col in range(row, layers):
                    f.write(f"g {row} {col} {int(g[row, col, 0])} {int(g[row, col, 1])}\n")
            p = case["P"]
            for row in range(layers):
                for col in range(layers):
                    f.write(f"p {row} {col} {int(p[row, col, 0])} {int(p[row, col, 1])}\n")
            for layer in range(layers):
                f.write(f"x {layer} {int(case['pexp'][layer])}\n")
            scalars = case["scalars"]
            for t, stage in enumerate(case["stages"]):
                f.write(f"t {t} {int(scalars['layer'][t])} {int(scalars['sinr'][t])} "
                        f"{int(scalars['zero'][t])} {int(scalars['est_shift'][t])} "
                        f"{int(scalars['qam'][t])} {int(case['isnr'][t])}\n")
                if case["sic"] and "P_after" in stage:
                    after = stage["P_after"]
                    others = [a for a in stage["remaining"] if a != stage["layer"]]
                    for a in others:
                        for b in others:
                            f.write(f"d {t} {a} {b} {int(after[a, b, 0])} {int(after[a, b, 1])}\n")
            if case["op"] == "SOFT":
                # entry e of row k is layer e, or e + 1 from k on
                for row in range(layers):
                    for entry in range(layers - 1):
                        j = entry if entry < row else entry + 1
                        f.write(f"w {row} {entry} {int(case['wm'][row, j])} {int(case['we'][row, j])}\n")
            s = case["S"]
            for row in range(layers):
                for col in range(layers):
                    f.write(f"s {row} {col} {int(s[row, col, 0])} {int(s[row, col, 1])}\n")
            f.write("end\n")


def main(max_layers=16):
    if len(sys.argv) != 2:
        print("usage: gen.py BUILD_DIR", file=sys.stderr)
        sys.exit(2)
    os.makedirs(sys.argv[1], exist_ok=True)
    rng = np.random.default_rng(SEED)
    all_cases = (cases(rng, max_layers) + soft_cases(np.random.default_rng(SOFT_SEED), max_layers) +
                 collinear_cases(np.random.default_rng(COLLINEAR_SEED), max_layers) +
                 order_cases(np.random.default_rng(ORDER_SEED), max_layers))
    write(os.path.join(sys.argv[1], "engine_cases.txt"), all_cases)
    write(os.path.join(sys.argv[1], "engine_budget.txt"),
          [case for case in all_cases if case["name"].startswith("rated_")])
    peak = max(case["peak"] for case in all_cases)
    top_exponent = max(int(s) for case in all_cases for s in case["pexp"])
    soft = [case for case in all_cases if case["op"] == "SOFT"]
    stages = [st for case in soft for st in case["stages"]]
    flagged = sum(int(st["zero"]) for st in stages)
    e_zero = sum(int(st["E"] == 0) for st in stages)
    es_zero = sum(int(st["Es"] == 0) for st in stages)
    loaded = sum(int(load > case["sigma2p"]) for case in soft for load in case["lamp"])
    top_load = max(int(load) for case in soft for load in case["lamp"])
    reordered = sum(int(np.any(case["order"] != np.arange(case["layers"]))) for case in all_cases)
    print(f"gen.py: {len(all_cases)} engine cases up to {max_layers} layers ({len(soft)} SOFT "
          f"with {flagged} flagged, {e_zero} zero-E and {es_zero} zero-Es stages, {loaded} layers "
          f"loaded above sigma2', largest lambda' {top_load}, {reordered} factored in another order "
          f"than the layer order), widest P accumulation {peak} bits, largest layer exponent {top_exponent}")


def cascade_main():
    if len(sys.argv) != 2:
        print("usage: gen.py BUILD_DIR", file=sys.stderr)
        sys.exit(2)
    os.makedirs(sys.argv[1], exist_ok=True)
    # A model that wraps on these PRBs is a failure of the test, reported in
    # one line instead of a traceback
    try:
        all_cases = cascade_cases(np.random.default_rng(CASCADE_SEED))
    except (ArithmeticError, ValueError, AssertionError) as error:
        print(f"FAIL gen.py: the model cannot build the cascade cases: {type(error).__name__}: {error}")
        sys.exit(1)
    write(os.path.join(sys.argv[1], "engine_cases.txt"), all_cases)
    top_exponent = max(int(s) for case in all_cases for s in case["pexp"])
    top_ew = max(int(e) for case in all_cases for e in case["wexp"])
    capped = sum(int(t) == T_CAP for case in all_cases for t in case["T"])
    print(f"gen.py: {len(all_cases)} cascade cases at 16 layers, largest layer exponent {top_exponent}, "
          f"largest ew {top_ew}, {capped} T sums at T_CAP")
    if top_exponent != PEXP_MAX or top_ew != WEXP_MAX or capped == 0:
        print(f"FAIL gen.py: the cascade cases do not reach s = {PEXP_MAX}, ew = {WEXP_MAX} and T_CAP")
        sys.exit(1)


if __name__ == "__main__":
    main()
