#!/usr/bin/env python3
"""Vectors for tb_engine: Gram matrices and the inverse engine's expected trace.

Each case draws a channel, forms G', sigma2' with the reference model
(gram_and_z, normalize) and runs its inverse and ordering steps
(ldl_inverse, order_stages, place) to get P, the layer exponents, P after
every downdate, the stage scalars with ISNR and the coefficient set. SOFT
cases add the weight rows (soft_weights). The SOFT cases draw from their own
generator, so the SIC and MMSE cases stay those of release 1.0.1.
dv/units/engine_l4 calls main() with a smaller MAX_LAYERS. Usage: gen.py
BUILD_DIR
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from gsic_model.numerics import (gram_and_z, inverse_sinr, ldl_inverse,  # noqa: E402
                                 normalize, order_stages, place, soft_weights)

SEED = 20261
SOFT_SEED = 20262
OP_CODE = {"MMSE": 0, "SIC": 1, "SOFT": 2}
SIGMA2_ONE = 1 << 30


def channel(rng, ant, layers, scale):
    """Complex Gaussian entries in Q1.15 with saturation."""
    values = rng.normal(size=(ant, layers, 2)) * scale * 32768 / np.sqrt(2 * ant)
    return np.clip(np.rint(values), -32768, 32767).astype(np.int64)


def sigma2_code(scale, snr_db):
    """Noise variance per antenna for a per-layer SNR, in LSBs of 2^-30."""
    return max(1, int(round(scale ** 2 / (10 ** (snr_db / 10)) * SIGMA2_ONE)))


def random_qam(rng, layers):
    return [int(q) for q in rng.integers(0, 4, size=layers)]


def build_case(name, h, sigma2, op, qam):
    ant, layers = h.shape[0], h.shape[1]
    y = np.zeros((0, ant, 2), dtype=np.int64)
    g_raw, _ = gram_and_z(h, y)
    _, _, gfull, sigma2p, _ = normalize(g_raw, np.zeros((0, layers, 2), dtype=np.int64), sigma2)
    trace = {}
    q, pexp = ldl_inverse(gfull, sigma2p, trace)
    sic = op == "SIC"
    stages = order_stages(q, pexp, sigma2p, qam, sic, trace)
    s, scalars = place(stages, gfull, qam, sic)
    isnr = [inverse_sinr(stage) for stage in stages]
    wm = we = None
    if op == "SOFT":
        wm, we, _ = soft_weights(q, pexp, sigma2p, stages)
    return {"name": name, "layers": layers, "op": op, "sic": sic, "qam": qam, "sigma2p": sigma2p,
            "G": gfull, "P": q, "pexp": pexp, "stages": stages, "S": s, "scalars": scalars,
            "isnr": isnr, "wm": wm, "we": we, "peak": trace["P_acc_peak_bits"]}


def shaped_case(rng, kind, layers, sig, op, suffix=""):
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
    return build_case(name, h, sig, op, random_qam(rng, layers))


def random_case(rng, top, name, draw_op):
    """A random size, antenna count, modulation and noise level; name may hold {op}."""
    layers = int(rng.integers(1, top + 1))
    ant = int(rng.choice([16, 32, 64]))
    layers = min(layers, ant)
    scale = float(rng.choice([0.05, 0.3, 1.0, 1.5]))
    snr_db = float(rng.uniform(-5.0, 40.0))
    op = draw_op(rng)
    h = channel(rng, ant, layers, scale)
    return build_case(name.format(op=op), h, sigma2_code(scale, snr_db), op, random_qam(rng, layers))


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
    """SOFT PRBs: flagged stages, one and all layers, the rated counts."""
    out = []
    top = max_layers
    rated = [layers for layers in (4, 8, 16) if layers <= top]
    for layers in (1, top):
        out.append(shaped_case(rng, "all_zero", layers, 1 << 20, "SOFT", "_SOFT"))
    for layers, sig in ((4, 1 << 20), (top, 1 << 10), (top, 1)):
        out.append(shaped_case(rng, "zero_column", layers, sig, "SOFT", "_SOFT"))
    for layers, sig in ((2, 1), (top, 1 << 20)):
        out.append(shaped_case(rng, "identical", layers, sig, "SOFT", "_SOFT"))
    for layers in rated:
        h = np.zeros((64, layers, 2), dtype=np.int64)
        for layer in range(layers):
            h[4 * layer, layer, 0] = 16384
        out.append(build_case(f"ties_L{layers}_SOFT", h, 1 << 22, "SOFT", random_qam(rng, layers)))
    out.append(build_case("single_layer_SOFT", channel(rng, 32, 1, 1.0), 1 << 16, "SOFT", [3]))
    for layers in rated:
        for qam_code in range(4):
            h = channel(rng, 64, layers, 1.0)
            sig = sigma2_code(1.0, 6.0 + 6 * qam_code)
            out.append(build_case(f"rated_L{layers}_SOFT_q{qam_code}", h, sig, "SOFT", [qam_code] * layers))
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
                              random_qam(rng, layers)))
    # random SOFT PRBs with a SIC or MMSE PRB in between now and then
    for index in range(60):
        out.append(random_case(rng, top, f"random_soft_{index}_{{op}}",
                               lambda r: "SOFT" if r.random() < 0.8 else str(r.choice(["SIC", "MMSE"]))))
    return out


def write(path, all_cases):
    with open(path, "w") as f:
        f.write(f"cases {len(all_cases)}\n")
        for case in all_cases:
            layers = case["layers"]
            qam_word = sum(q << (2 * layer) for layer, q in enumerate(case["qam"]))
            f.write(f"case {layers} {OP_CODE[case['op']]} {qam_word} {case['sigma2p']} {case['name']}\n")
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
    all_cases = cases(rng, max_layers) + soft_cases(np.random.default_rng(SOFT_SEED), max_layers)
    write(os.path.join(sys.argv[1], "engine_cases.txt"), all_cases)
    write(os.path.join(sys.argv[1], "engine_budget.txt"),
          [case for case in all_cases if case["name"].startswith("rated_")])
    peak = max(case["peak"] for case in all_cases)
    soft = [case for case in all_cases if case["op"] == "SOFT"]
    flagged = sum(int(st["zero"] or st["E"] == 0) for case in soft for st in case["stages"])
    print(f"gen.py: {len(all_cases)} engine cases up to {max_layers} layers ({len(soft)} SOFT "
          f"with {flagged} flagged or zero-E stages), widest P accumulation {peak} bits")


if __name__ == "__main__":
    main()
