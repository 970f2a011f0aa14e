#!/usr/bin/env python3
"""Vectors for tb_sic from the bit-accurate model: usage gen.py BUILD_DIR.

Every PRB is detected by gsic_model.numerics.detect_prb. The file holds, per
PRB, the coefficient set and stage scalars (ISNR included) as gsic_order
leaves them, the permuted z of each RE as the array writes it (ztilde' and x6
in SOFT), in SOFT the scale of every layer per group as gsic_soft sends it,
and the expected estimate stream in RE then layer order. A SOFT PRB hands
the model the priors of the whole PRB, and most PRBs shape them by symbol,
so that the groups' variances differ from the PRB's estimate. Words the unit
must not use (rows and stages past L, z and S positions past L, x6 outside
SOFT) are filled with random bits.
dv/units/sic_l4 calls main() with a smaller MAX_LAYERS and its own job list.
"""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from gsic_model import numerics, priors  # noqa: E402
from gsic_model.cases import (SIGMA2_ONE, Y_POWER, Job, make_channel,  # noqa: E402
                              modulate, quantize)

RE_PER_PRB = 12
WORD_BITS = 18
WORD_MASK = (1 << WORD_BITS) - 1
X6_BITS = 6
X6_MASK = (1 << X6_BITS) - 1
Z_WORD_BITS = 2 * WORD_BITS + 2 * X6_BITS
GROUP = 16
OP_CODE = {"SIC": 0, "MMSE": 1, "SOFT": 2}
# A-priori information of the SOFT priors: none, partial, perfect
PRIOR_INFO = [0.0, 0.3, 0.6, 0.9, 1.0]
# Share of SOFT PRBs with one information for every symbol
FLAT_PRIORS = 1 / 3
# Short last groups the SOFT PRBs must reach (12, 4, 12 and 8 REs)
SHORT_NSYM = (1, 3, 5, 14)

# op, layers, qam per layer ('mix' draws one per layer), nsym, PRBs, channel,
# SNR in dB (None: noise_var given), mode (stall: random stalls and late
# groups, fast: no stalls and early groups, flush: cut short by a queue reset)
JOBS = [
    ("SIC", 4, [0, 1, 2, 3], 12, 3, "rayleigh", 22.0, "stall"),
    ("MMSE", 4, [3, 2, 1, 0], 1, 3, "rayleigh", 22.0, "stall"),
    ("SIC", 16, "mix", 2, 2, "rayleigh", 20.0, "stall"),
    ("MMSE", 16, "mix", 1, 2, "rayleigh", 20.0, "stall"),
    ("SIC", 1, [3], 14, 2, "rayleigh", 30.0, "stall"),
    ("MMSE", 1, [0], 1, 2, "rayleigh", 5.0, "stall"),
    ("SIC", 8, [2] * 8, 2, 2, "order_change", 18.0, "stall"),
    ("SIC", 2, [1, 1], 1, 1, "identical", None, "stall"),
    ("SIC", 16, "mix", 1, 1, "zero_user", None, "stall"),
    ("SIC", 3, [0, 3, 1], 2, 2, "rayleigh", 6.0, "stall"),
    ("MMSE", 13, "mix", 2, 1, "rayleigh", 15.0, "stall"),
    ("SIC", 16, "mix", 1, 1, "zero", None, "stall"),
    ("SIC", 4, [0, 1, 2, 3], 12, 2, "rayleigh", 22.0, "fast"),
    ("MMSE", 8, "mix", 4, 2, "rayleigh", 20.0, "fast"),
    ("SIC", 16, "mix", 4, 2, "rayleigh", 20.0, "fast"),
    ("SIC", 1, [2], 12, 2, "rayleigh", 25.0, "fast"),
    ("SIC", 5, "mix", 12, 2, "rayleigh", 20.0, "flush"),
    ("SIC", 6, "mix", 2, 2, "rayleigh", 20.0, "stall"),
    ("SIC", 16, "mix", 2, 2, "synthetic", None, "stall"),
    ("MMSE", 7, "mix", 2, 2, "synthetic", None, "stall"),
    ("SIC", 4, "mix", 12, 2, "synthetic", None, "fast"),
    ("SIC", 11, "mix", 1, 2, "synthetic", None, "stall"),
    ("SOFT", 4, [0, 1, 2, 3], 12, 3, "rayleigh", 3.0, "stall"),
    ("SOFT", 16, "mix", 2, 2, "rayleigh", 6.0, "stall"),
    ("SOFT", 1, [3], 4, 2, "rayleigh", 2.0, "stall"),
    ("SOFT", 8, "mix", 4, 2, "rayleigh", 4.0, "fast"),
    ("SOFT", 16, "mix", 2, 2, "synthetic", None, "stall"),
    ("SOFT", 5, "mix", 12, 2, "synthetic", None, "fast"),
    ("SOFT", 6, "mix", 12, 2, "rayleigh", 5.0, "flush"),
    ("SOFT", 3, "mix", 1, 2, "rayleigh", 0.0, "stall"),
    ("SOFT", 16, "mix", 1, 1, "zero_user", None, "stall"),
    ("SOFT", 2, "mix", 3, 2, "synthetic", None, "stall"),
    ("SOFT", 12, "mix", 3, 2, "rayleigh", 12.0, "stall"),
    ("SOFT", 8, "mix", 5, 2, "order_change", 10.0, "fast"),
    ("SOFT", 16, "mix", 14, 1, "rayleigh", 15.0, "stall"),
    ("SOFT", 6, "mix", 14, 1, "order_change", 8.0, "stall"),
]

# The same kinds of job for the reduced build, at 1 to 4 layers
JOBS_L4 = [
    ("SIC", 4, [0, 1, 2, 3], 12, 3, "rayleigh", 22.0, "stall"),
    ("MMSE", 4, [3, 2, 1, 0], 1, 3, "rayleigh", 22.0, "stall"),
    ("SIC", 4, "mix", 2, 2, "rayleigh", 20.0, "stall"),
    ("SIC", 1, [3], 14, 2, "rayleigh", 30.0, "stall"),
    ("MMSE", 1, [0], 1, 2, "rayleigh", 5.0, "stall"),
    ("SIC", 4, [2] * 4, 2, 2, "order_change", 18.0, "stall"),
    ("SIC", 2, [1, 1], 1, 1, "identical", None, "stall"),
    ("SIC", 4, "mix", 1, 1, "zero_user", None, "stall"),
    ("SIC", 3, [0, 3, 1], 2, 2, "rayleigh", 6.0, "stall"),
    ("MMSE", 3, "mix", 2, 1, "rayleigh", 15.0, "stall"),
    ("SIC", 4, "mix", 1, 1, "zero", None, "stall"),
    ("SIC", 4, [0, 1, 2, 3], 12, 2, "rayleigh", 22.0, "fast"),
    ("MMSE", 4, "mix", 4, 2, "rayleigh", 20.0, "fast"),
    ("SIC", 2, "mix", 4, 2, "rayleigh", 20.0, "fast"),
    ("SIC", 1, [2], 12, 2, "rayleigh", 25.0, "fast"),
    ("SIC", 3, "mix", 12, 2, "rayleigh", 20.0, "flush"),
    ("SIC", 4, "mix", 2, 2, "synthetic", None, "stall"),
    ("MMSE", 3, "mix", 2, 2, "synthetic", None, "stall"),
    ("SIC", 4, "mix", 12, 2, "synthetic", None, "fast"),
    ("SIC", 2, "mix", 1, 2, "synthetic", None, "stall"),
    ("SOFT", 4, [0, 1, 2, 3], 12, 3, "rayleigh", 3.0, "stall"),
    ("SOFT", 1, [3], 4, 2, "rayleigh", 2.0, "stall"),
    ("SOFT", 4, "mix", 4, 2, "rayleigh", 4.0, "fast"),
    ("SOFT", 4, "mix", 2, 2, "synthetic", None, "stall"),
    ("SOFT", 3, "mix", 12, 2, "synthetic", None, "fast"),
    ("SOFT", 3, "mix", 12, 2, "rayleigh", 5.0, "flush"),
    ("SOFT", 2, "mix", 1, 2, "rayleigh", 0.0, "stall"),
    ("SOFT", 4, "mix", 1, 1, "zero_user", None, "stall"),
    ("SOFT", 4, "mix", 3, 2, "rayleigh", 12.0, "stall"),
    ("SOFT", 3, "mix", 5, 2, "order_change", 10.0, "fast"),
    ("SOFT", 4, "mix", 14, 1, "order_change", 8.0, "stall"),
]

JOBS_BY_MAX_LAYERS = {16: JOBS, 4: JOBS_L4}


def word(re, im):
    return ((int(im) & WORD_MASK) << WORD_BITS) | (int(re) & WORD_MASK)


def x6_field(re, im):
    return (((int(im) & X6_MASK) << X6_BITS) | (int(re) & X6_MASK)) << (2 * WORD_BITS)


def make_synthetic(rng, op, layers, qam, n_re):
    """Random coefficient set, scalars and z run through the model's stage loop.

    Full-range S and z words, shifts from 0 to 63 and random zero flags reach
    the saturations and the flagged-stage decision that channels rarely hit.
    """
    limit = (1 << (WORD_BITS - 1)) - 1
    perm = rng.permutation(layers)
    shifts = rng.integers(14, 34, layers)
    shifts[rng.random(layers) < 0.1] = 0
    shifts[rng.random(layers) < 0.1] = 63
    scalars = {
        "layer": perm.astype(np.int64),
        "qam": np.array([qam[p] for p in perm], dtype=np.int64),
        "sinr": rng.integers(0, 1 << 16, layers).astype(np.int64),
        "zero": rng.random(layers) < 0.25,
        "est_shift": shifts.astype(np.int64),
    }
    s = rng.integers(-limit, limit + 1, (layers, layers, 2)).astype(np.int64)
    small = rng.random((layers, layers)) < 0.5
    s[small] >>= 6
    zp = rng.integers(-limit, limit + 1, (n_re, layers, 2)).astype(np.int64)
    if op != "SOFT":
        est = numerics.sic_detect(s, scalars, zp, op == "SIC", None)
        return {"S": s, "scalars": scalars, "z": zp, "est": est}

    # SOFT: the identity order, full-range x6 and ISNR, so the correction
    # reaches its 17-bit range and X0 - corr both saturations
    scalars["layer"] = np.arange(layers, dtype=np.int64)
    scalars["qam"] = np.array(qam, dtype=np.int64)
    x6 = rng.integers(-32, 32, (n_re, layers, 2)).astype(np.int64)
    isnr = rng.integers(0, 1 << numerics.ISNR_W, layers).astype(np.int64)
    isnr[rng.random(layers) < 0.15] = (1 << numerics.ISNR_W) - 1
    isnr[scalars["zero"]] = 0
    corr = np.zeros_like(x6)
    for t, code in enumerate(qam):
        corr[:, t] = numerics.rnd_arr(x6[:, t] * isnr[t], numerics.X6_FRAC[code] + 6)
    trace = {}
    est = numerics.sic_detect(s, scalars, zp, False, trace, corr=corr)
    ssinr = np.zeros((n_re, layers), dtype=np.int64)
    groups = []
    for first in range(0, n_re, GROUP):
        scale = rng.integers(0, 1 << 16, layers).astype(np.int64)
        ssinr[first:first + GROUP] = scale[None, :]
        groups.append({"first": first, "SSINR": scale})
    return {"S": s, "scalars": scalars, "z": zp, "x6": x6, "ISNR": isnr, "corr": corr, "est": est,
            "est_wide_stage": trace["est_wide_stage"], "SSINR": ssinr, "groups": groups}


def prb_priors(rng, shape_rng, bits, nsym, prior_exp):
    """Prior codes of the whole PRB [12 nsym, sum of Qm]: one a-priori
    information for the PRB, which each symbol of a shaped PRB keeps or
    replaces by another."""
    info = PRIOR_INFO[int(rng.integers(0, len(PRIOR_INFO)))]
    llr = priors.gaussian_priors(bits, info, rng)

    # Symbol shapes come from their own generator, so every other draw stays as before
    if shape_rng.random() >= FLAT_PRIORS:
        for symbol in range(nsym):
            if shape_rng.random() < 0.5:
                continue
            rows = slice(RE_PER_PRB * symbol, RE_PER_PRB * (symbol + 1))
            other = PRIOR_INFO[int(shape_rng.integers(0, len(PRIOR_INFO)))]
            llr[rows] = priors.gaussian_priors(bits[rows], other, shape_rng)
    return priors.quantize(llr, -prior_exp)


def make_prb(rng, shape_rng, op, layers, qam, nsym, channel, snr_db):
    ant = 64
    n_re = RE_PER_PRB * nsym
    if channel == "synthetic":
        return n_re, make_synthetic(rng, op, layers, qam, n_re)
    job = Job(op=0, ant=ant, layers=layers, qam=qam, channel=channel, zero_layer=layers // 2)
    if channel in ("identical", "zero_user", "zero"):
        noise_var = 0.001
    else:
        snr = 10 ** (snr_db / 10)
        noise_var = Y_POWER / (1 + snr)
    s_h = math.sqrt(max(Y_POWER - noise_var, Y_POWER / 100) / layers)
    sigma2 = max(1, round(noise_var * SIGMA2_ONE))
    if channel == "identical":
        sigma2 = 1
    h = make_channel(rng, job, s_h, sigma2)
    drawn = [modulate(rng, q, n_re) for q in qam]
    symbols = np.stack([sym for _, sym in drawn], axis=1)
    noise = (rng.standard_normal((n_re, ant)) + 1j * rng.standard_normal((n_re, ant))) * math.sqrt(noise_var / 2)
    y = symbols @ h.T + noise
    if op != "SOFT":
        _, tr = numerics.detect_prb(quantize(h), quantize(y), sigma2, op, qam, trace=True)
        return n_re, tr
    bits = np.concatenate([b for b, _ in drawn], axis=1)
    prior_exp = int(rng.integers(numerics.PRIOR_EXP_MIN, numerics.PRIOR_EXP_MAX + 1))
    codes = prb_priors(rng, shape_rng, bits, nsym, prior_exp)
    assert codes.shape == (n_re, sum(numerics.TABLES[q].qm for q in qam))
    _, tr = numerics.detect_prb(quantize(h), quantize(y), sigma2, op, qam, trace=True, priors=codes,
                                prior_exp=prior_exp)
    tr["z"] = tr["ztilde"]
    return n_re, tr


def main(max_layers=16):
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(20251)
    shape_rng = np.random.default_rng(20252)
    lines = []
    totals = {"jobs": 0, "prbs": 0, "res": 0, "estimates": 0, "zero_stages": 0, "soft_estimates": 0,
              "corrected": 0, "wide_sat": 0, "unsaturated": 0, "model_groups": 0, "scaled_above": 0,
              "scaled_below": 0}
    short_groups = {nsym: 0 for nsym in SHORT_NSYM}
    for op, layers, qam, nsym, prbs, channel, snr_db, mode in JOBS_BY_MAX_LAYERS[max_layers]:
        if qam == "mix":
            qam = [int(q) for q in rng.integers(0, 4, layers)]
        lines.append(f"JOB {OP_CODE[op]} {layers} {prbs} {mode}")
        totals["jobs"] += 1
        for _ in range(prbs):
            n_re, tr = make_prb(rng, shape_rng, op, layers, qam, nsym, channel, snr_db)
            s = tr["S"]
            sc = tr["scalars"]
            soft = op == "SOFT"
            perm = [int(v) for v in sc["layer"]]
            if soft:
                assert perm == list(range(layers))
            lines.append(f"PRB {n_re}")
            for row in range(max_layers):
                words = []
                for pos in range(max_layers):
                    if row < layers and pos < layers:
                        words.append(word(s[row, pos, 0], s[row, pos, 1]))
                    else:
                        words.append(int(rng.integers(0, 1 << 36)))
                lines.append("ROW " + " ".join(f"{w:09x}" for w in words))
            for stage in range(max_layers):
                # ISNR outside SOFT is random, because no correction may use it
                if stage < layers:
                    isnr = int(tr["ISNR"][stage]) if soft else int(rng.integers(0, 1 << 18))
                    fields = (perm[stage], int(sc["qam"][stage]), int(sc["sinr"][stage]),
                              int(sc["zero"][stage]), int(sc["est_shift"][stage]), isnr)
                    totals["zero_stages"] += int(sc["zero"][stage])
                else:
                    fields = tuple(int(v) for v in rng.integers(0, [16, 4, 65536, 2, 64, 1 << 18]))
                lines.append("STAGE {:x} {:x} {:x} {:x} {:x} {:x}".format(*fields))
            z = tr["z"]
            for re_index in range(n_re):
                words = []
                for pos in range(max_layers):
                    if pos < layers:
                        layer = perm[pos]
                        w = word(z[re_index, layer, 0], z[re_index, layer, 1])
                        if soft:
                            w |= x6_field(tr["x6"][re_index, layer, 0], tr["x6"][re_index, layer, 1])
                        else:
                            w |= int(rng.integers(0, 1 << (2 * X6_BITS))) << (2 * WORD_BITS)
                        words.append(w)
                    else:
                        words.append(int(rng.integers(0, 1 << Z_WORD_BITS)))
                lines.append("Z " + " ".join(f"{w:012x}" for w in words))
            if soft and channel != "synthetic":
                # The testbench cuts the PRB into groups of 16 from its first RE, as the model does
                starts = list(range(0, n_re, GROUP))
                assert [g["first"] for g in tr["groups"]] == starts
                assert [g["count"] for g in tr["groups"]] == [min(GROUP, n_re - f) for f in starts]
                for group in tr["groups"]:
                    span = slice(group["first"], group["first"] + group["count"])
                    assert np.all(tr["SSINR"][span] == group["SSINR"][None, :])
                    changed = group["SSINR"] != sc["sinr"]
                    totals["scaled_above"] += int(np.count_nonzero(changed & (group["D"] > numerics.D_ONE)))
                    totals["scaled_below"] += int(np.count_nonzero(changed & (group["D"] < numerics.D_ONE)))
                totals["model_groups"] += len(tr["groups"])
                if nsym in short_groups and n_re % GROUP:
                    short_groups[nsym] += 1
            if soft:
                for group in tr["groups"]:
                    scales = [int(v) for v in group["SSINR"]]
                    scales += [int(v) for v in rng.integers(0, 1 << 16, max_layers - layers)]
                    lines.append("SCALE " + " ".join(f"{v:04x}" for v in scales))
            est = tr["est"]
            stage_of = {perm[t]: t for t in range(layers)}
            for re_index in range(n_re):
                for layer in range(layers):
                    t = stage_of[layer]
                    sinr = int(tr["SSINR"][re_index, layer]) if soft else int(sc["sinr"][t])
                    lines.append("EST {:03x} {:03x} {:x} {:04x} {:x} {:x}".format(
                        int(est[re_index, layer, 0]) & 0xFFF, int(est[re_index, layer, 1]) & 0xFFF,
                        qam[layer], sinr, int(sc["zero"][t]), int(layer == layers - 1)))
            if soft:
                totals["soft_estimates"] += n_re * layers
                totals["corrected"] += int(np.count_nonzero(np.any(tr["corr"] != 0, axis=-1)))
                # X0 at its 18-bit limit, and X0 past the 12-bit range with X inside it
                wide = np.abs(tr["est_wide_stage"])
                totals["wide_sat"] += int(np.count_nonzero(wide == (1 << (numerics.EST_WIDE_W - 1)) - 1))
                inside = np.abs(tr["est"]) < (1 << (numerics.EST_W - 1)) - 1
                totals["unsaturated"] += int(np.count_nonzero((wide > (1 << (numerics.EST_W - 1)) - 1) & inside))
            totals["prbs"] += 1
            totals["res"] += n_re
            totals["estimates"] += n_re * layers
    lines.append("END")
    path = os.path.join(out_dir, "sic_vectors.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("gen sic: {jobs} jobs, {prbs} PRBs, {res} REs, {estimates} estimates, "
          "{zero_stages} flagged stages, {soft_estimates} SOFT estimates, "
          "{corrected} with a nonzero correction, {wide_sat} X0 parts saturated, "
          "{unsaturated} parts brought inside the estimate range by the correction -> ".format(**totals)
          + path)
    print("gen sic: {model_groups} SOFT groups from the model, scales changed by D above 1 in "
          "{scaled_above} and below 1 in {scaled_below} group layers, ".format(**totals)
          + ", ".join(f"{count} short groups at nsym {nsym}" for nsym, count in short_groups.items()))

    # The SOFT jobs must reach a group scale on either side of LSINR and every short group
    missing = [f"short group at nsym {nsym}" for nsym, count in short_groups.items() if count == 0]
    missing += [f"scale with D {side} 1" for side, key in (("above", "scaled_above"), ("below", "scaled_below"))
                if totals[key] == 0]
    if missing:
        print("FAIL gen sic: no " + ", no ".join(missing))
        sys.exit(1)


if __name__ == "__main__":
    main()
