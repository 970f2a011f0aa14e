#!/usr/bin/env python3
"""The sigma2' floor: pivots of users in one direction, and where the floor binds."""

import argparse
import os
import sys
import time

# One core per worker, as in accuracy.py
for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
from gsic_model import floatref, numerics, priors  # noqa: E402
from gsic_model.cases import qpsk_samples  # noqa: E402

FLOORS = (1, 2, 4, 8, 16, 32, 64)
SEED = 3616
CHUNK = 100
ANT = 64
RES = 12

# Draws of the pair study
LAYER_CHOICES = (8, 12, 16)
SHIFTS = range(1, 9)
STRONG_RMS = (2000.0, 12000.0)
OTHER_RMS = (200.0, 2000.0)
SIGMA2_BITS = 22
WEAKER_FIRST = 0.75
NARROW_DB = 26.0
# A clamped pivot counts when its exact value is above this many sigma2'
FAR_ABOVE = 4.0
# The floor of the numerics, whose differing SOFT PRBs the study details
MODEL_FLOOR = numerics.SIGMA2_MIN

# Equal-power Rayleigh users at the accuracy run's receive level
COST_CONFIGS = ((16, "64x16"), (8, "64x8"))
COST_SNRS = np.arange(-10.0, 30.1, 0.5)
COST_PRBS = 400


def log_uniform(rng, low, high):
    return float(np.exp(rng.uniform(np.log(low), np.log(high))))


def cplx(a):
    return a[..., 0].astype(float) + 1j * a[..., 1].astype(float)


def pair_example():
    """One pair at 8 layers: layer 3 is layer 4 shifted right by 4 bits, the
    other layers at an rms of 800 codes, sigma2 = 2^18."""
    rng = np.random.default_rng(201)
    h = np.rint(rng.standard_normal((ANT, 8, 2)) * 800)
    h[:, 4] = np.rint(rng.standard_normal((ANT, 2)) * 9000)
    h = h.astype(np.int64)
    h[:, 3] = h[:, 4] >> 4
    bits = rng.integers(0, 2, (RES, 8, 2))
    return {"h": h, "bits": bits, "sigma2": 1 << 18, "pairs": [(3, 4)], "spread": None}


def pair_draw(seed, index):
    """Pairs in one direction: the second channel of a pair is the first
    shifted right arithmetically, and the weaker one comes first in index
    order three times in four. The channel is scaled down when y would
    not fit 16 bits."""
    rng = np.random.default_rng([seed, index])
    layers = int(rng.choice(LAYER_CHOICES))
    count = int(rng.integers(1, layers // 2 + 1))
    slots = rng.permutation(layers)
    pairs, strong_rms = [], []
    rms = np.array([log_uniform(rng, *OTHER_RMS) for _ in range(layers)])
    for p in range(count):
        first, second = sorted(int(x) for x in slots[2 * p:2 * p + 2])
        strong, weak = (second, first) if rng.random() < WEAKER_FIRST else (first, second)
        pairs.append((strong, weak, int(rng.choice(SHIFTS))))
        rms[strong] = log_uniform(rng, *STRONG_RMS)
        strong_rms.append(rms[strong])
    sigma2 = max(1, int(round(2.0 ** rng.uniform(0, SIGMA2_BITS))))
    bits = rng.integers(0, 2, (RES, layers, 2))
    gauss = rng.standard_normal((ANT, layers, 2))
    copies = [pair[1] for pair in pairs]
    spread = 20 * np.log10(max(strong_rms) / min(rms[l] for l in range(layers) if l not in copies))

    scale = 1.0
    while True:
        h = np.clip(np.rint(gauss * rms[None, :, None] * scale), -32767, 32767).astype(np.int64)
        for strong, weak, shift in pairs:
            h[:, weak] = h[:, strong] >> shift
        y = qpsk_samples(h, bits)
        peak = int(np.abs(y).max())
        if peak <= 32767:
            break
        scale *= 32000.0 / peak
    return {"h": h, "bits": bits, "sigma2": sigma2, "pairs": [pair[:2] for pair in pairs], "spread": spread,
            "y": y}


def far_clamped(tr):
    """A pivot set to sigma2' whose exact value on the same stored A is above
    FAR_ABOVE sigma2'."""
    a = tr["A"][..., 0] + 1j * tr["A"][..., 1]
    exact = floatref.ldl(a)[1]
    return bool(np.any((tr["d"] == tr["sigma2p"]) & (exact > FAR_ABOVE * tr["sigma2p"])))


def soft_priors(bits):
    """Prior codes of op SOFT by kind: all zero, and perfect."""
    codes = 127 * (1 - 2 * bits.reshape(RES, -1))
    return {"zero": np.zeros_like(codes), "perfect": codes}


def examine(draw):
    """Every floor on one draw: the clamped pivots far above sigma2', the
    independent layers' decisions against double precision, s and ew, in
    op SIC and in op SOFT with all-zero and with perfect priors."""
    h, bits, sigma2 = draw["h"], draw["bits"], draw["sigma2"]
    y = draw.get("y")
    y = qpsk_samples(h, bits) if y is None else y
    layers = h.shape[1]
    independent = [l for l in range(layers) if all(l not in pair for pair in draw["pairs"])]
    channel, samples = (h[..., 0] + 1j * h[..., 1]) / 32768.0, (y[..., 0] + 1j * y[..., 1]) / 32768.0
    ref = floatref.mmse_sic(channel, samples, sigma2 * 2.0 ** -30, "SIC", [0] * layers)

    def signs(llr):
        return np.sign(np.asarray(llr)).reshape(RES, layers, 2)[:, independent]

    ref_sign = signs(ref["llr"])
    kinds = soft_priors(bits)
    soft_ref = {kind: floatref.pic_pass(channel, samples, sigma2 * 2.0 ** -30, [0] * layers, priors.dequantize(codes))
                for kind, codes in kinds.items()}
    rows = []
    kept = numerics.SIGMA2_MIN
    for floor in FLOORS:
        numerics.SIGMA2_MIN = floor
        llr, tr = numerics.detect_prb(h, y, sigma2, "SIC", [0] * layers, trace=True)
        sign = signs(llr)
        wrong = np.any(sign != ref_sign, axis=(0, 2))
        diagonal = tr["G"][independent, independent, 0]
        stored = floatref.mmse_sic(None, None, tr["sigma2p"] * 2.0 ** -16, "SIC", [0] * layers,
                                   words=(cplx(tr["G"]) * 2.0 ** -16, cplx(tr["z"]) * 2.0 ** -14))
        row = {"floor": floor, "clamped": far_clamped(tr),
               "stored": int(np.sum(signs(stored["llr"]) != ref_sign)),
               "differ": int(np.sum(sign != ref_sign)), "zero": int(np.sum(sign == 0)), "bits": sign.size,
               "right": int(np.sum(sign == 1 - 2 * bits[:, independent])),
               "diagonal": int(diagonal[wrong].max()) if np.any(wrong) else None,
               "s": int(tr["pexp"].max()), "ew": int(tr["wexp"].max()),
               "d": [int(x) for x in tr["d"]], "sigma2p": int(tr["sigma2p"])}
        row["soft"] = {}
        for kind, codes in kinds.items():
            llr, tr = numerics.detect_prb(h, y, sigma2, "SOFT", [0] * layers, trace=True, priors=codes)
            sign = signs(llr)
            differ = sign != signs(soft_ref[kind]["llr"])
            weak = [(int(tr["G"][layer, layer, 0]), float(soft_ref[kind]["sinr_prb"][layer]))
                    for layer, wrong in zip(independent, np.any(differ, axis=(0, 2))) if wrong]
            row["soft"][kind] = {"clamped": far_clamped(tr), "differ": int(np.sum(differ)),
                                 "zero": int(np.sum(sign == 0)), "bits": sign.size,
                                 "right": int(np.sum(sign == 1 - 2 * bits[:, independent])),
                                 "s": int(tr["pexp"].max()), "ew": int(tr["wexp"].max()),
                                 "binds": bool(tr["floor_binds"]), "sigma2p": int(tr["sigma2p"]), "weak": weak}
        rows.append(row)
    numerics.SIGMA2_MIN = kept
    return rows


def pair_chunk(seed, first, count):
    out = []
    for index in range(first, first + count):
        draw = pair_draw(seed, index)
        out.append((draw["spread"], examine(draw)))
    return out


def example_task():
    return examine(pair_example())


def cost_task(layers, snr_db):
    """Share of equal-power Rayleigh PRBs whose rnd(sigma2, k) lies below
    each floor, at one per-antenna SNR."""
    rng = np.random.default_rng([SEED, layers, int(round(10 * snr_db)) + 1000])
    below = np.zeros(len(FLOORS), dtype=np.int64)
    for _ in range(COST_PRBS):
        h, _, sigma2, _ = accuracy.draw_prb(rng, ANT, layers, 0, snr_db, n_re=1)
        g = numerics.gram(accuracy.to_codes(h))
        code = accuracy.sigma2_code(sigma2)
        m = int(g[..., 0].diagonal().max()) + code
        shifted = numerics.rnd(code, numerics.bitlen(m) - 16)
        below += [shifted < floor for floor in FLOORS]
    return below


def pair_report(results, prbs):
    """One row per floor and power spread."""
    groups = {"narrow": [], "wide": []}
    for spread, rows in results:
        groups["narrow" if spread <= NARROW_DB else "wide"].append(rows)
    print(f"{prbs} PRBs at 64 antennas, 8, 12 and 16 layers, 1 to L/2 pairs in one direction with shifts of 1 "
          f"to 8 bits (weaker first {WEAKER_FIRST:.0%}), strongest rms {STRONG_RMS[0]:.0f} to "
          f"{STRONG_RMS[1]:.0f} codes, other layers {OTHER_RMS[0]:.0f} to {OTHER_RMS[1]:.0f}, sigma2 2^0 to "
          f"2^{SIGMA2_BITS}, QPSK, no noise, {RES} REs, op SIC")
    print(f"clamped: a pivot at sigma2' whose exact value on the stored A is above {FAR_ABOVE:g} sigma2'; "
          "differ: independent layers' LLR signs against floatref.mmse_sic with the descriptor's sigma2 "
          "(an LLR of 0 differs); zero: bits of those with an LLR of 0; diagonal: the largest G'[l][l] in LSB "
          "of a layer that differs; stored: PRBs that differ as well in floatref.mmse_sic on the stored G', z' "
          "and sigma2'\n")
    print(f"{'spread':<10}{'floor':>6}{'PRBs':>7}{'clamped':>9}{'differ':>8}{'bits differ':>16}{'zero':>6}"
          f"{'diagonal':>10}{'stored':>8}{'largest s':>11}{'largest ew':>12}")
    for label, floor, rows in floor_rows(groups):
        diagonals = [r["diagonal"] for r in rows if r["diagonal"] is not None]
        diagonal = str(max(diagonals)) if diagonals else "-"
        print(f"{label:<10}{floor:>6}{len(rows):>7}{counts(rows)}{diagonal:>10}"
              f"{sum(r['stored'] > 0 for r in rows):>8}{exponents(rows)}")
    return groups


def soft_report(groups):
    """One row per floor, power spread and kind of priors in op SOFT."""
    print(f"\nThe same PRBs in op SOFT, with all-zero and with perfect priors. differ: against "
          "floatref.pic_pass on the same priors with the descriptor's sigma2\n")
    print(f"{'spread':<10}{'floor':>6}{'PRBs':>7}{'priors':>9}{'clamped':>9}{'differ':>8}{'bits differ':>16}"
          f"{'zero':>6}{'largest s':>11}{'largest ew':>12}")
    differing = []
    for label, floor, rows in floor_rows(groups):
        for kind in ("zero", "perfect"):
            soft = [r["soft"][kind] for r in rows]
            print(f"{label:<10}{floor:>6}{len(soft):>7}{kind:>9}{counts(soft)}{exponents(soft)}")
            if floor == MODEL_FLOOR:
                differing.append((label, kind, [r for r in soft if r["differ"]]))

    print(f"\nPRBs of op SOFT that differ at the floor of {MODEL_FLOOR} LSB, by whether it binds; "
          "weak: G'[l][l] in LSB and the SINR of floatref.pic_pass of each layer that differs")
    for label, kind, rows in differing:
        parts = []
        for binds in (True, False):
            some = [r for r in rows if r["binds"] == binds]
            text = f"{'binds' if binds else 'does not bind'} on {len(some)} ({sum(r['differ'] for r in some)} bits)"
            if some:
                weak = [pair for r in some for pair in r["weak"]]
                text += (f", sigma2' {min(r['sigma2p'] for r in some)} to {max(r['sigma2p'] for r in some)}, "
                         f"weak {min(g for g, _ in weak)} to {max(g for g, _ in weak)} LSB, "
                         f"SINR {min(x for _, x in weak):.2f} to {max(x for _, x in weak):.2f}")
            parts.append(text)
        print(f"  {label:<10}{kind:>8}: " + "; ".join(parts))


def floor_rows(groups):
    """(spread label, floor, each PRB's row at that floor) for every spread
    and floor, with a line for a spread without PRBs."""
    for name, label in (("narrow", f"<= {NARROW_DB:.0f} dB"), ("wide", f"> {NARROW_DB:.0f} dB")):
        if not groups[name]:
            print(f"{label:<10}{'no PRB':>13}")
            continue
        for f, floor in enumerate(FLOORS):
            yield label, floor, [prb[f] for prb in groups[name]]


def counts(rows):
    """Columns clamped, differ, bits differ and zero."""
    return (f"{sum(r['clamped'] for r in rows):>9}{sum(r['differ'] > 0 for r in rows):>8}"
            f"{sum(r['differ'] for r in rows):>8} /{sum(r['bits'] for r in rows):>7}{sum(r['zero'] for r in rows):>6}")


def exponents(rows):
    return f"{max(r['s'] for r in rows):>11}{max(r['ew'] for r in rows):>12}"


def example_report(rows):
    print("\nThe example pair (rng seed 201, sigma2 = 2^18): independent-layer LLRs with the "
          "transmitted sign, and the pivots d in op SIC")
    for r in rows:
        soft = ", ".join(f"SOFT {kind} {part['right']:>3} right, s {part['s']:>2}, ew {part['ew']:>2}"
                         for kind, part in r["soft"].items())
        print(f"  floor {r['floor']:>2}: sigma2' {r['sigma2p']:>2}, {r['right']:>3} of {r['bits']} right, "
              f"s {r['s']:>2}, ew {r['ew']:>2}, d {' '.join(str(x) for x in r['d'])}; {soft}")


def cost_report(below):
    print(f"\nWhere the floor binds: share of {COST_PRBS} equal-power Rayleigh PRBs (receive rms "
          f"{accuracy.Y_RMS} of full scale) with rnd(sigma2, k) below the floor, by per-antenna SNR")
    print(f"{'config':<8}{'floor':>6}{'first SNR above 0':>19}{'first SNR at half':>19}{'first SNR at all':>18}")
    for layers, name in COST_CONFIGS:
        share = np.array([below[layers, snr] for snr in COST_SNRS]) / COST_PRBS
        for f, floor in enumerate(FLOORS):
            column = share[:, f]

            def first(limit):
                hit = np.nonzero(column >= limit)[0]
                return f"{COST_SNRS[hit[0]]:.1f} dB" if hit.size else "none"

            print(f"{name:<8}{floor:>6}{first(1.0 / COST_PRBS):>19}{first(0.5):>19}{first(1.0):>18}")
    return share


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--prbs", type=int, default=4000, help="PRBs of the pair study")
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    args = parser.parse_args(argv)
    start = time.time()
    chunks = [(n * CHUNK, min(CHUNK, args.prbs - n * CHUNK)) for n in range(-(-args.prbs // CHUNK))]
    tasks = [(example_task, ())]
    tasks += [(pair_chunk, (SEED, first, count)) for first, count in chunks]
    tasks += [(cost_task, (layers, float(snr))) for layers, _ in COST_CONFIGS for snr in COST_SNRS]
    done = accuracy.parallel(accuracy.run_named, tasks, args.jobs)
    example_rows, done = done[0], done[1:]
    pairs = [prb for chunk in done[:len(chunks)] for prb in chunk]
    below = dict(zip([(layers, snr) for layers, _ in COST_CONFIGS for snr in COST_SNRS], done[len(chunks):]))

    print("The sigma2' floor: sigma2' = max(floor, rnd(sigma2, k)) in the bit-accurate model\n")
    groups = pair_report(pairs, args.prbs)
    soft_report(groups)
    example_report(example_rows)
    cost_report(below)
    print(f"\nrun time {time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
