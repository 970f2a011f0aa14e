#!/usr/bin/env python3
"""v_min of release 1.2's SOFT pass: uncoded BER against the matched-filter bound and the MMSE op."""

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
from gsic_model.constellation import TABLES  # noqa: E402

V_MINS = [2.0 ** -e for e in range(2, 11)]
INFORMATION = (0.5, 0.9)
BER_TARGET = accuracy.BER_TARGET
BOOTSTRAP = 400
CHUNK = 250

CONFIGS = {
    "64x16": {"name": "64x16 16-QAM", "seed": 1216, "ant": 64, "layers": 16, "qam": 1,
              "snr_db": np.arange(-4.5, -2.49, 0.25)},
    "64x8": {"name": "64x8 64-QAM", "seed": 1208, "ant": 64, "layers": 8, "qam": 2,
             "snr_db": np.arange(1.0, 2.76, 0.25)},
    # No target here; it shows how v_min scales with the SNR of the mode.
    "64x4": {"name": "64x4 256-QAM", "seed": 1204, "ant": 64, "layers": 4, "qam": 3,
             "snr_db": np.arange(6.5, 8.51, 0.25)},
}
TARGET_CONFIGS = ["64x16", "64x8"]


def label(v_min):
    return f"1/{round(1.0 / v_min)}"


def quantized_pass(h, y, sigma2, qam, llr, v_min):
    """The pass on the stored words of the block: Q1.15 inputs, the block
    exponent from the largest diagonal of G + diag(lambda), G' in (18, 16)
    saturated, z' in (18, 14), sigma2' and lambda' in G's units with
    lambda' >= sigma2' >= SIGMA2_MIN, and where the floor binds lambda' =
    SIGMA2_MIN / vbar; the rest in double precision."""
    hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
    xbar, v = floatref.layer_moments(llr, qam)
    vbar = floatref.prb_variance(v, v_min)
    g_raw = numerics.gram(hq)
    z_raw = numerics.matched_filter(hq, yq)
    loads = code / vbar
    top = np.max(g_raw[..., 0].diagonal() + loads)
    k = numerics.bitlen(int(top)) - 16

    # Upper triangle, mirrored
    gp = numerics.sat(numerics.rnd_arr(g_raw, k), numerics.GRAM_W)
    g = (gp[..., 0] + 1j * gp[..., 1]).astype(complex)
    g = np.triu(g, 1) + np.triu(g, 1).conj().T + np.diag(g.diagonal().real)
    zp = numerics.sat(numerics.rnd_arr(z_raw, k + 2), numerics.Z_W)
    sigma2p = max(numerics.SIGMA2_MIN, numerics.rnd(code, k))
    if numerics.floor_binds(code, k):
        loads_p = np.maximum(sigma2p, np.floor(numerics.SIGMA2_MIN / vbar + 0.5))
    else:
        loads_p = np.maximum(sigma2p, np.floor(loads * 2.0 ** -k + 0.5))
    out = floatref.pic_filter(g * 2.0 ** -16, (zp[..., 0] + 1j * zp[..., 1]) * 2.0 ** -14,
                              sigma2p * 2.0 ** -16, loads_p * 2.0 ** -16, xbar, v, vbar, qam)
    out["k"] = k
    return out


def perfect_llr(bits):
    return priors.dequantize(priors.quantize(priors.gaussian_priors(bits, 1.0, None)))


def sweep_chunk(key, point, chunk, prbs, v_chosen):
    """Bit errors per PRB of every variant at one SNR point."""
    cfg = CONFIGS[key]
    snr = cfg["snr_db"][point]
    qam = [cfg["qam"]] * cfg["layers"]
    rng = np.random.default_rng([cfg["seed"], point, chunk])
    errors = {}
    zero = None
    for index in range(prbs):
        h, y, sigma2, bits = accuracy.draw_prb(rng, cfg["ant"], cfg["layers"], cfg["qam"], snr)
        if zero is None:
            zero = np.zeros(bits.shape)
        perfect = perfect_llr(bits)
        informed = {value: priors.dequantize(priors.quantize(priors.gaussian_priors(bits, value, rng)))
                    for value in INFORMATION}
        llrs = {"MMSE": floatref.mmse_sic(h, y, sigma2, "MMSE", qam)["llr"],
                "MMSE q": quantized_pass(h, y, sigma2, qam, zero, 1.0)["llr"],
                "MFB": floatref.matched_filter_bound(h, y, sigma2, qam, bits)["llr"]}
        for v_min in V_MINS:
            llrs[f"perfect {label(v_min)}"] = floatref.pic_pass(h, y, sigma2, qam, perfect, v_min=v_min)["llr"]
            llrs[f"perfect {label(v_min)} q"] = quantized_pass(h, y, sigma2, qam, perfect, v_min)["llr"]
        for value, llr in informed.items():
            llrs[f"I_A {value}"] = floatref.pic_pass(h, y, sigma2, qam, llr, v_min=v_chosen)["llr"]
            llrs[f"I_A {value} q"] = quantized_pass(h, y, sigma2, qam, llr, v_chosen)["llr"]
        for name, llr in llrs.items():
            errors.setdefault(name, np.zeros(prbs, dtype=np.int64))[index] = np.sum((llr < 0) != bits)
    return errors, bits.size


def shapes(nsym, v_min):
    """Code-block cases: (name, quality [nsym, 1], v_min). Every choice of
    the one block decoded or failed out of four, and then six blocks with
    the two that hold no sample run failed, where the estimate sees only
    perfect priors, at every v_min of the study."""
    cases = []
    for shape in priors.CODE_BLOCK_SHAPES:
        for block in range(4):
            cases.append((f"{shape}, block {block} {'decoded' if shape == 'quarter' else 'failed'}",
                          priors.code_block_shape(shape, block, nsym, 1), v_min))
    sampled = set(floatref.sample_res(nsym) // 12)
    spans = priors.code_blocks(nsym, 6)
    decoded = [b for b, span in enumerate(spans) if sampled & set(span)]
    failed = " and ".join(str(b) for b in range(6) if b not in decoded)
    quality = priors.code_block_quality(nsym, 1, decoded, blocks=6)
    cases += [(f"6 blocks, {failed} failed, v_min {label(value)}", quality, value) for value in V_MINS]
    return cases


def block_chunk(key, snr, nsym, chunk, prbs, v_min):
    """Bit errors per PRB of the MMSE op and of the pass with code-block priors."""
    cfg = CONFIGS[key]
    qam = [cfg["qam"]] * cfg["layers"]
    qm = [TABLES[cfg["qam"]].qm] * cfg["layers"]
    rng = np.random.default_rng([cfg["seed"], 0xCB, nsym, chunk])
    errors = {}
    for index in range(prbs):
        h, y, sigma2, bits = accuracy.draw_prb(rng, cfg["ant"], cfg["layers"], cfg["qam"], snr,
                                               n_re=12 * nsym)
        llrs = {"MMSE": floatref.mmse_sic(h, y, sigma2, "MMSE", qam)["llr"],
                "MMSE q": quantized_pass(h, y, sigma2, qam, np.zeros(bits.shape), 1.0)["llr"]}
        for name, quality, value in shapes(nsym, v_min):
            llr = priors.dequantize(priors.quantize(priors.shaped_priors(bits, qm, quality)))
            llrs[name] = floatref.pic_pass(h, y, sigma2, qam, llr, v_min=value)["llr"]
            llrs[f"{name} q"] = quantized_pass(h, y, sigma2, qam, llr, value)["llr"]
        for name, llr in llrs.items():
            errors.setdefault(name, np.zeros(prbs, dtype=np.int64))[index] = np.sum((llr < 0) != bits)
    return errors, bits.size


def merge(results):
    """Concatenate the per-PRB error arrays of chunks."""
    names = results[0][0].keys()
    return {name: np.concatenate([errors[name] for errors, _ in results]) for name in names}, results[0][1]


def crossing(snrs, errors, bits):
    return accuracy.crossing(snrs, errors.sum(axis=1) / (bits * errors.shape[1]), BER_TARGET)


def gap_error(snrs, first, second, bits, rng):
    """Standard deviation of crossing(first) - crossing(second) over paired
    resamples of each point's PRBs, and how many resamples bracketed both."""
    rows = np.arange(first.shape[0])[:, None]
    gaps = []
    for _ in range(BOOTSTRAP):
        pick = rng.integers(0, first.shape[1], first.shape)
        a, b = crossing(snrs, first[rows, pick], bits), crossing(snrs, second[rows, pick], bits)
        if a is not None and b is not None:
            gaps.append(a - b)
    return (float(np.std(gaps)) if len(gaps) > 1 else float("nan")), len(gaps)


def sweep_report(key, errors, bits, v_chosen, log):
    cfg = CONFIGS[key]
    snrs = cfg["snr_db"]
    prbs = errors["MMSE"].shape[1]
    rng = np.random.default_rng([cfg["seed"], 0xB00])
    log(f"{cfg['name']}: {prbs} PRBs per point, {len(snrs)} points from {snrs[0]:.2f} to {snrs[-1]:.2f} dB, "
        f"{bits * prbs} bits per point")
    at = {name: crossing(snrs, value, bits) for name, value in errors.items()}
    for name in ("MFB", "MMSE", "MMSE q"):
        log(f"  {name}: BER {BER_TARGET:g} at {at[name]:.3f} dB")

    def diff(first, second):
        if at[first] is None or at[second] is None:
            return "not bracketed"
        error, used = gap_error(snrs, errors[first], errors[second], bits, rng)
        note = "" if used == BOOTSTRAP else f" ({BOOTSTRAP - used} resamples unbracketed)"
        return f"{at[first] - at[second]:+.3f} +- {error:.3f}{note}"

    log(f"  {'v_min':>7}{'gap to MFB, double':>24}{'gap to MFB, quantized':>26}{'gain over MMSE, double':>26}"
        f"{'gain over MMSE, quantized':>28}")
    rows = []
    for v_min in V_MINS:
        name = f"perfect {label(v_min)}"
        row = [label(v_min), diff(name, "MFB"), diff(f"{name} q", "MFB"), diff("MMSE", name),
               diff("MMSE q", f"{name} q")]
        rows.append(row)
        log(f"  {row[0]:>7}{row[1]:>24}{row[2]:>26}{row[3]:>26}{row[4]:>28}")
    info = []
    for value in INFORMATION:
        name = f"I_A {value}"
        row = [str(value), diff("MMSE", name), diff("MMSE q", f"{name} q"), diff(f"{name} q", name)]
        info.append(row)
        log(f"  I_A {value} at v_min {label(v_chosen)}: gain over MMSE {row[1]} dB (double), {row[2]} dB "
            f"(quantized); quantized against double {row[3]} dB")
    return {"rows": rows, "info": info, "at": at, "prbs": prbs, "bits": bits}


def block_report(key, snr, nsym, errors, bits, v_min, log):
    cfg = CONFIGS[key]
    prbs = errors["MMSE"].shape[0]
    total = bits * prbs
    rng = np.random.default_rng([cfg["seed"], 0xB01, nsym])
    log(f"{cfg['name']}, {nsym} symbols, code-block priors at {snr:.3f} dB (the MMSE op's BER {BER_TARGET:g}), "
        f"{prbs} PRBs, {total} bits, v_min {label(v_min)} unless named")
    rows = []
    for name, _, _ in shapes(nsym, v_min):
        for suffix, base in (("", "MMSE"), (" q", "MMSE q")):
            ours, theirs = errors[name + suffix], errors[base]
            ratio = ours.sum() / theirs.sum()
            picks = rng.integers(0, prbs, (BOOTSTRAP, prbs))
            spread = np.std(ours[picks].sum(axis=1) / theirs[picks].sum(axis=1))
            rows.append([name + (" (quantized)" if suffix else ""), theirs.sum() / total, ours.sum() / total,
                         ratio, spread])
            log(f"  {rows[-1][0]:<44} MMSE {rows[-1][1]:.4e}  pass {rows[-1][2]:.4e}  "
                f"pass / MMSE {ratio:.4f} +- {spread:.4f}")
    return rows


def main(argv=None):
    parser = argparse.ArgumentParser(description="v_min study of the release 1.2 SOFT pass.")
    parser.add_argument("--config", action="append", choices=list(CONFIGS))
    parser.add_argument("--prbs", type=int, default=1000, help="PRBs per SNR point")
    parser.add_argument("--block-prbs", type=int, default=1000, help="PRBs of each code-block run")
    parser.add_argument("--v-min", type=float, default=floatref.PIC_V_MIN,
                        help="v_min of the I_A and code-block runs")
    parser.add_argument("--sweep-only", action="store_true", help="leave out the code-block runs")
    parser.add_argument("--jobs", type=int, default=1, help="worker processes (at most 3)")
    args = parser.parse_args(argv)
    jobs = min(args.jobs, 3)
    start = time.time()
    keys = args.config or TARGET_CONFIGS
    print("Release 1.2 SOFT pass, uncoded BER against the matched-filter bound and the MMSE op")
    print(f"i.i.d. Rayleigh, per-antenna SNR per layer, receive rms {accuracy.Y_RMS} of full scale; "
          f"differences in dB at BER {BER_TARGET:g} with the standard deviation of {BOOTSTRAP} paired "
          f"resamples of the PRBs\n")
    chunks = [(n, min(CHUNK, args.prbs - n * CHUNK)) for n in range(-(-args.prbs // CHUNK))]
    tasks = [(sweep_chunk, (key, point, n, size, args.v_min)) for key in keys
             for point in range(len(CONFIGS[key]["snr_db"])) for n, size in chunks]
    done = accuracy.parallel(accuracy.run_named, tasks, jobs)
    summaries = {}
    for key in keys:
        count = len(CONFIGS[key]["snr_db"]) * len(chunks)
        mine, done = done[:count], done[count:]
        per_point = [merge(mine[p * len(chunks):(p + 1) * len(chunks)]) for p in range(len(CONFIGS[key]["snr_db"]))]
        names = per_point[0][0].keys()
        errors = {name: np.stack([errors[name] for errors, _ in per_point]) for name in names}
        summaries[key] = sweep_report(key, errors, per_point[0][1], args.v_min, print)
        print(f"  ({time.time() - start:.0f} s)\n")

    chunks = [(n, min(CHUNK, args.block_prbs - n * CHUNK)) for n in range(-(-args.block_prbs // CHUNK))]
    runs = [] if args.sweep_only else [(key, nsym) for key in keys for nsym in (12, 14)]
    tasks = [(block_chunk, (key, summaries[key]["at"]["MMSE"], nsym, n, size, args.v_min))
             for key, nsym in runs for n, size in chunks]
    done = accuracy.parallel(accuracy.run_named, tasks, jobs)
    for key, nsym in runs:
        mine, done = done[:len(chunks)], done[len(chunks):]
        errors, bits = merge(mine)
        block_report(key, summaries[key]["at"]["MMSE"], nsym, errors, bits, args.v_min, print)
        print()
    print(f"run time {time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
