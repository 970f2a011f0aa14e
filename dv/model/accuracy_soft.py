#!/usr/bin/env python3
"""Accuracy of the bit-accurate SOFT pass against the double pass, the matched-filter bound and the MMSE op."""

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

BER_TARGET = accuracy.BER_TARGET
AGREE_BER = accuracy.AGREE_BER
GAP_LIMIT_DB = accuracy.GAP_LIMIT_DB
AGREE_LIMIT = accuracy.AGREE_LIMIT
MFB_LIMIT_DB = 0.3

PRIOR_EXP = 0
INFORMATION = (0.5, 0.9)
SWEEP = INFORMATION + (1.0,)

# Sampling errors: standard deviation over resamples of each point's PRBs,
# the same PRBs for every curve
BOOTSTRAP = 400

# PRBs per worker task of the perfect-prior and code-block runs
CHUNK = 128

# The perfect-prior run sits at these offsets from the sweep's crossing of
# the matched-filter bound, so both crossings fall in the first interval
# and a pass up to 0.75 dB behind is still bracketed.
MFB_OFFSETS = (-0.25, 0.25, 0.75)

BLOCK_NSYM = 12
BLOCKS = 4
BLOCK_CASES = [(shape, block) for shape in priors.CODE_BLOCK_SHAPES for block in range(BLOCKS)]

# The channels, quantization and bit counts of accuracy.py, the sweeps
# widened downwards for the pass. With a quarter of the symbols perfect the
# 64x8 pass is within 0.1 % of the MMSE op, so that run takes the most PRBs.
CONFIGS = [
    {"name": "64x16 16-QAM", "key": "64x16", "seed": 1616, "ant": 64, "layers": 16, "qam": 1,
     "snr_db": np.arange(-9.0, 1.0, 1.0), "prbs": 48, "agree_prbs": 128, "mfb_prbs": 256,
     "block_prbs": {"quarter": 512, "three quarters": 256}},
    {"name": "64x8 64-QAM", "key": "64x8", "seed": 864, "ant": 64, "layers": 8, "qam": 2,
     "snr_db": np.arange(-2.0, 8.0, 1.0), "prbs": 64, "agree_prbs": 128, "mfb_prbs": 384,
     "block_prbs": {"quarter": 8192, "three quarters": 2048}},
]
KEYS = [cfg["key"] for cfg in CONFIGS]


def prior_codes(bits, information, rng):
    return priors.quantize(priors.gaussian_priors(bits, information, rng), -PRIOR_EXP)


def double_priors(codes):
    return priors.dequantize(codes, -PRIOR_EXP)


def draw(cfg, rng, snr_db):
    """One PRB for both models, and the front that its MMSE op and SOFT runs share."""
    h, y, sigma2, bits = accuracy.draw_prb(rng, cfg["ant"], cfg["layers"], cfg["qam"], snr_db)
    fixed = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
    front = numerics.prepare_prb(*fixed[::2], "MMSE", [cfg["qam"]] * cfg["layers"])
    return h, y, sigma2, bits, fixed, front


def wrong(llr, bits):
    return int(np.sum((llr < 0) != bits))


def pass_errors(cfg, fixed, front, h, y, sigma2, codes, bits):
    """Bit errors of the bit-accurate pass and of the double pass, and the
    bits where their hard decisions agree."""
    qam = [cfg["qam"]] * cfg["layers"]
    llr, _ = numerics.detect_prb(*fixed, "SOFT", qam, priors=codes, prior_exp=PRIOR_EXP, front=front)
    ref = floatref.pic_pass(h, y, sigma2, qam, double_priors(codes))["llr"]
    return wrong(llr, bits), wrong(ref, bits), int(np.sum((llr < 0) == (ref < 0)))


# Worker tasks, each returning per-PRB counts by curve and its CPU time

def sweep_task(index, point):
    """The MMSE op, the matched-filter bound and both passes at every prior quality."""
    start = time.process_time()
    cfg = CONFIGS[index]
    rng = np.random.default_rng([cfg["seed"], 0x120, 0, point])
    qam = [cfg["qam"]] * cfg["layers"]
    counts = {}
    for prb in range(cfg["prbs"]):
        h, y, sigma2, bits, fixed, front = draw(cfg, rng, cfg["snr_db"][point])
        row = {"mmse": wrong(numerics.detect_prb(*fixed, "MMSE", qam, front=front)[0], bits),
               "mfb": wrong(floatref.matched_filter_bound(h, y, sigma2, qam, bits)["llr"], bits)}
        for value in SWEEP:
            row[f"fixed {value}"], row[f"double {value}"], _ = pass_errors(
                cfg, fixed, front, h, y, sigma2, prior_codes(bits, value, rng), bits)
        for name, count in row.items():
            counts.setdefault(name, np.zeros(cfg["prbs"], dtype=np.int64))[prb] = count
    return counts, bits.size, time.process_time() - start


def agree_task(index, value, snr):
    start = time.process_time()
    cfg = CONFIGS[index]
    rng = np.random.default_rng([cfg["seed"], 0x120, 1, int(10 * value)])
    counts = {name: np.zeros(cfg["agree_prbs"], dtype=np.int64) for name in ("fixed", "double", "agree")}
    for prb in range(cfg["agree_prbs"]):
        h, y, sigma2, bits, fixed, front = draw(cfg, rng, snr)
        result = pass_errors(cfg, fixed, front, h, y, sigma2, prior_codes(bits, value, rng), bits)
        for name, count in zip(counts, result):
            counts[name][prb] = count
    return counts, bits.size, time.process_time() - start


def mfb_task(index, point, snr, chunk, prbs):
    """Perfect priors and the matched-filter bound on the same draws."""
    start = time.process_time()
    cfg = CONFIGS[index]
    rng = np.random.default_rng([cfg["seed"], 0x120, 2, point, chunk])
    qam = [cfg["qam"]] * cfg["layers"]
    counts = {name: np.zeros(prbs, dtype=np.int64) for name in ("fixed", "double", "mfb")}
    for prb in range(prbs):
        h, y, sigma2, bits, fixed, front = draw(cfg, rng, snr)
        counts["fixed"][prb], counts["double"][prb], _ = pass_errors(
            cfg, fixed, front, h, y, sigma2, prior_codes(bits, 1.0, rng), bits)
        counts["mfb"][prb] = wrong(floatref.matched_filter_bound(h, y, sigma2, qam, bits)["llr"], bits)
    return counts, bits.size, time.process_time() - start


def block_task(index, snr, chunk, prbs, shapes):
    """The MMSE op and the bit-accurate pass with the code-block priors of shapes."""
    start = time.process_time()
    cfg = CONFIGS[index]
    rng = np.random.default_rng([cfg["seed"], 0x120, 3, chunk])
    qam = [cfg["qam"]] * cfg["layers"]
    qm = [TABLES[cfg["qam"]].qm] * cfg["layers"]
    cases = [case for case in BLOCK_CASES if case[0] in shapes]
    counts = {name: np.zeros(prbs, dtype=np.int64) for name in ["mmse"] + cases}
    for prb in range(prbs):
        h, y, sigma2, bits = accuracy.draw_prb(rng, cfg["ant"], cfg["layers"], cfg["qam"], snr,
                                               n_re=12 * BLOCK_NSYM)
        fixed = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
        front = numerics.prepare_prb(*fixed[::2], "MMSE", qam)
        counts["mmse"][prb] = wrong(numerics.detect_prb(*fixed, "MMSE", qam, front=front)[0], bits)
        for case in cases:
            quality = priors.code_block_shape(*case, BLOCK_NSYM, cfg["layers"], BLOCKS)
            codes = priors.quantize(priors.shaped_priors(bits, qm, quality), -PRIOR_EXP)
            llr, _ = numerics.detect_prb(*fixed, "SOFT", qam, priors=codes, prior_exp=PRIOR_EXP, front=front)
            counts[case][prb] = wrong(llr, bits)
    return counts, bits.size, time.process_time() - start


def block_tasks(index, snr, sizes):
    """Chunks of the code-block run. Every shape starts from the first chunk,
    so a shape with fewer PRBs runs on the first draws of the others."""
    return [(index, snr, number, size, [shape for shape, prbs in sizes.items() if first < prbs])
            for number, (first, size) in enumerate((first, min(CHUNK, max(sizes.values()) - first))
                                                   for first in range(0, max(sizes.values()), CHUNK))]


def chunks(prbs):
    return [(number, min(CHUNK, prbs - first)) for number, first in enumerate(range(0, prbs, CHUNK))]


def merge(results):
    """One result from the chunks of a run, PRBs concatenated."""
    counts = {name: np.concatenate([r[0][name] for r in results]) for name in results[0][0]}
    return counts, results[0][1], sum(r[2] for r in results)


# Figures

def crossings(snrs, counts, bits, names):
    """SNR at BER 1e-2 of each curve, from counts [points, PRBs]; None where
    a curve is not bracketed."""
    return {name: accuracy.crossing(snrs, counts[name].sum(axis=1) / (bits * counts[name].shape[1]), BER_TARGET)
            for name in names}


def differences(snrs, counts, bits, pairs, seed):
    """crossing(a) - crossing(b) for each pair, and its sampling error with
    the number of resamples that bracketed both."""
    names = list(dict.fromkeys(name for pair in pairs for name in pair))
    at = crossings(snrs, counts, bits, names)
    rng = np.random.default_rng(seed)
    rows = np.arange(snrs.size)[:, None]
    samples = {pair: [] for pair in pairs}
    prbs = next(iter(counts.values())).shape[1]
    for _ in range(BOOTSTRAP):
        pick = rng.integers(0, prbs, (snrs.size, prbs))
        again = crossings(snrs, {name: counts[name][rows, pick] for name in names}, bits, names)
        for a, b in pairs:
            if again[a] is not None and again[b] is not None:
                samples[(a, b)].append(again[a] - again[b])
    out = {}
    for a, b in pairs:
        value = None if at[a] is None or at[b] is None else at[a] - at[b]
        error = float(np.std(samples[(a, b)])) if len(samples[(a, b)]) > 1 else None
        out[(a, b)] = (value, error, len(samples[(a, b)]))
    return at, out


def sigmas(margin, error):
    return "" if not error else f", margin {margin / error:.1f} sigma"


def error_text(error):
    return "n/a" if error is None else f"{error:.3f} dB"


def checked_difference(cfg, label, figure, limit, failures, log):
    """A difference that must not exceed limit, with its sampling error."""
    value, error, used = figure
    if value is None:
        failures.append(f"{cfg['name']} {label}: BER {BER_TARGET:g} not bracketed")
        log(f"  {label}: not bracketed")
        return
    log(f"  {label}: gap {value:+.3f} dB, sampling error {error_text(error)} (limit {limit} dB"
        f"{sigmas(limit - abs(value), error)})")
    if used < BOOTSTRAP:
        failures.append(f"{cfg['name']} {label}: {BOOTSTRAP - used} resamples do not bracket BER {BER_TARGET:g}")
    if abs(value) > limit:
        failures.append(f"{cfg['name']} {label}: gap {value:+.3f} dB over {limit} dB")


def sweep_report(cfg, counts, bits, summary, failures, log):
    snrs = cfg["snr_db"]
    columns = ["mmse", "mfb"] + [f"{kind} {value}" for value in SWEEP for kind in ("fixed", "double")]
    log(f"{cfg['name']}, seed {cfg['seed']}, {cfg['prbs']} PRBs per point ({cfg['prbs'] * bits} bits), "
        f"priors at prior_exp {PRIOR_EXP}; BER of the MMSE op, the matched-filter bound and both passes "
        f"at I_A {', '.join(str(v) for v in SWEEP)}")
    log(f"  {'SNR dB':>7}" + "".join(f"{name:>13}" for name in columns))
    for point, snr in enumerate(snrs):
        log(f"  {snr:7.1f}" + "".join(f"{counts[name][point].sum() / (bits * cfg['prbs']):13.3e}"
                                      for name in columns))
    pairs = ([(f"fixed {value}", f"double {value}") for value in SWEEP]
             + [("mmse", f"fixed {value}") for value in SWEEP])
    _, figures = differences(snrs, counts, bits, pairs, [cfg["seed"], 0xB00])
    at = crossings(snrs, counts, bits, columns)
    for name in columns:
        if at[name] is None:
            failures.append(f"{cfg['name']}: BER {BER_TARGET:g} of {name} not bracketed by the sweep")
    log("  BER 1e-2 at " + ", ".join(f"{name} {at[name]:.3f}" for name in columns if at[name] is not None)
        + " dB")
    summary["mmse"], summary["mfb"] = at["mmse"], at["mfb"]
    for value in INFORMATION:
        figure = figures[(f"fixed {value}", f"double {value}")]
        summary[f"gap {value}"] = figure
        checked_difference(cfg, f"I_A {value}, bit-accurate against double", figure, GAP_LIMIT_DB, failures, log)
    for value in SWEEP:
        gain = figures[("mmse", f"fixed {value}")]
        summary[f"gain {value}"] = gain
        if gain[0] is not None:
            log(f"  I_A {value}: gain over the MMSE op {gain[0]:+.3f} dB, sampling error {error_text(gain[1])}")
    for value in INFORMATION:
        double = counts[f"double {value}"]
        summary[f"agree snr {value}"] = accuracy.crossing(snrs, double.sum(axis=1) / (bits * cfg["prbs"]), AGREE_BER)
        if summary[f"agree snr {value}"] is None:
            failures.append(f"{cfg['name']} I_A {value}: double BER {AGREE_BER:g} not bracketed by the sweep")


def agree_report(cfg, value, snr, result, summary, failures, log):
    counts, bits, _ = result
    agree = counts["agree"].sum() / (bits * counts["agree"].size)
    error = np.std(counts["agree"] / bits) / np.sqrt(counts["agree"].size)
    summary[f"agree {value}"] = (agree, error)
    log(f"  I_A {value}: double BER {AGREE_BER:g} at {snr:.3f} dB: agreement {100 * agree:.3f} % over "
        f"{bits * counts['agree'].size} bits, sampling error {100 * error:.3f} % (BER bit-accurate "
        f"{counts['fixed'].sum() / (bits * counts['fixed'].size):.3e}, double "
        f"{counts['double'].sum() / (bits * counts['double'].size):.3e}, limit {100 * AGREE_LIMIT} %"
        f"{sigmas(agree - AGREE_LIMIT, error)})")
    if agree < AGREE_LIMIT:
        failures.append(f"{cfg['name']} I_A {value}: agreement {agree:.5f} under {AGREE_LIMIT}")


def mfb_report(cfg, snrs, result, summary, failures, log):
    counts, bits, _ = result
    prbs = counts["mfb"].shape[1]
    log(f"  perfect priors against the matched-filter bound, {prbs} PRBs at each of "
        + ", ".join(f"{snr:.3f}" for snr in snrs) + f" dB ({prbs * bits} bits per point)")
    at, figures = differences(snrs, counts, bits, [("fixed", "mfb"), ("double", "mfb")], [cfg["seed"], 0xB01])
    log("    BER 1e-2 at " + ", ".join(f"{name} {value:.3f}" for name, value in at.items() if value is not None)
        + " dB")
    summary["mfb gap"], summary["mfb gap double"] = figures[("fixed", "mfb")], figures[("double", "mfb")]
    checked_difference(cfg, "perfect priors, bit-accurate pass against the matched-filter bound",
                       figures[("fixed", "mfb")], MFB_LIMIT_DB, failures, lambda line: log("  " + line))
    value, error, _ = figures[("double", "mfb")]
    if value is not None:
        log(f"    double pass against the bound {value:+.3f} dB, sampling error {error_text(error)}")


def block_report(cfg, snr, results, summary, failures, log):
    """Every code-block case must have no more bit errors than the MMSE op
    on the same draws."""
    bits = results[0][1]
    log(f"  code-block priors, {BLOCK_NSYM} symbols in {BLOCKS} code blocks, at {snr:.3f} dB (the MMSE op's "
        f"BER {BER_TARGET:g}); ratio pass / MMSE op on the same draws")
    rows = []
    for shape, block in BLOCK_CASES:
        held = [counts for counts, _, _ in results if (shape, block) in counts]
        mmse = np.concatenate([counts["mmse"] for counts in held])
        ours = np.concatenate([counts[(shape, block)] for counts in held])
        total = bits * mmse.size
        picks = np.random.default_rng([cfg["seed"], 0xB02]).integers(0, mmse.size, (BOOTSTRAP, mmse.size))
        ratio = ours.sum() / mmse.sum()
        spread = float(np.std(ours[picks].sum(axis=1) / mmse[picks].sum(axis=1)))
        name = f"{shape} perfect, block {block} {'decoded' if shape == 'quarter' else 'failed'}"
        rows.append((name, ours.sum() / total, mmse.sum() / total, ratio, spread, mmse.size))
        log(f"    {name:<38} {mmse.size:6d} PRBs  MMSE {rows[-1][2]:.4e} +- "
            f"{np.std(mmse[picks].sum(axis=1)) / total:.1e}  pass {rows[-1][1]:.4e} +- "
            f"{np.std(ours[picks].sum(axis=1)) / total:.1e}  ratio {ratio:.5f} +- {spread:.5f}"
            f"{sigmas(1.0 - ratio, spread)}")
        if ours.sum() > mmse.sum():
            failures.append(f"{cfg['name']} code blocks, {name}: pass BER {rows[-1][1]:.4e} above the MMSE op's "
                            f"{rows[-1][2]:.4e} on {mmse.size} PRBs (ratio {ratio:.5f} +- {spread:.5f})")
    summary["blocks"] = rows


def summary_table(summaries):
    lines = [f"{'figure':<52}" + "".join(f"{s['name']:>22}" for s in summaries) + f"{'target':>16}"]

    def row(label, cells, target=""):
        lines.append(f"{label:<52}" + "".join(f"{cell:>22}" for cell in cells) + f"{target:>16}")

    def db(figure):
        if figure is None or figure[0] is None:
            return "n/a"
        return f"{figure[0]:+.3f} +- {'n/a' if figure[1] is None else f'{figure[1]:.3f}'} dB"

    for value in INFORMATION:
        row(f"I_A {value}: gap to the double pass", [db(s.get(f"gap {value}")) for s in summaries],
            f"<= {GAP_LIMIT_DB} dB")
        row(f"I_A {value}: agreement at double BER 1e-3",
            [f"{100 * s[f'agree {value}'][0]:.3f} %" if f"agree {value}" in s else "n/a" for s in summaries],
            f">= {100 * AGREE_LIMIT:.1f} %")
    row("perfect: gap to the matched-filter bound", [db(s.get("mfb gap")) for s in summaries],
        f"<= {MFB_LIMIT_DB} dB")
    row("perfect: double pass, gap to the bound", [db(s.get("mfb gap double")) for s in summaries])
    for value in SWEEP:
        row(f"I_A {value}: gain over the MMSE op", [db(s.get(f"gain {value}")) for s in summaries], "reported")
    for at, (shape, block) in enumerate(BLOCK_CASES):
        row(f"{shape}, block {block}: BER ratio to the MMSE op",
            [f"{s['blocks'][at][3]:.5f} +- {s['blocks'][at][4]:.5f}" if "blocks" in s else "n/a"
             for s in summaries], "<= 1")
    return "\n".join(lines)


def run_groups(groups, jobs):
    """Every task of every group in one pool; the results by group."""
    flat = [(name, task) for name, (_, tasks) in groups.items() for task in tasks]
    functions = {name: function for name, (function, _) in groups.items()}
    results = accuracy.parallel(accuracy.run_named, [(functions[name], task) for name, task in flat], jobs)
    done = {}
    for (name, _), result in zip(flat, results):
        done.setdefault(name, []).append(result)
    return done


def main(argv=None):
    parser = argparse.ArgumentParser(description="SOFT accuracy of the bit-accurate model.")
    parser.add_argument("--config", action="append", choices=KEYS, help="run only this configuration (repeatable)")
    parser.add_argument("--quarter-prbs", type=int, help="PRBs of the code-block run with a quarter of the symbols "
                        "perfect (the configuration's own by default)")
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    args = parser.parse_args(argv)
    start = time.time()
    failures = []
    log = print
    chosen = [index for index, cfg in enumerate(CONFIGS) if cfg["key"] in (args.config or KEYS)]
    log("Grenaa-SIC SOFT accuracy: bit-accurate pass against the double-precision pass, the matched-filter "
        "bound and the MMSE op")
    log(f"i.i.d. Rayleigh, per-antenna SNR per layer, receive rms {accuracy.Y_RMS} of full scale, uncoded hard "
        f"decisions from LLR signs, v_min {floatref.PIC_V_MIN:g}; sampling errors are standard deviations over "
        f"{BOOTSTRAP} resamples of the PRBs\n")
    # The double pass must clamp where the bit-accurate one does
    if (floatref.PIC_V_MIN != numerics.VC_MIN / numerics.VC_ONE
            or floatref.SOFT_D_FLOOR != numerics.D_MIN / numerics.D_ONE):
        failures.append("the double pass's v_min or D floor differs from VC_MIN or D_MIN")
    cpu = {}
    sweeps = run_groups({index: (sweep_task, [(index, point) for point in range(len(CONFIGS[index]["snr_db"]))])
                         for index in chosen}, args.jobs)
    summaries = {}
    groups = {}
    for index in chosen:
        cfg = CONFIGS[index]
        counts, bits, _ = merge(sweeps[index])
        counts = {name: value.reshape(len(cfg["snr_db"]), -1) for name, value in counts.items()}
        cpu["sweep"] = cpu.get("sweep", 0.0) + sum(r[2] for r in sweeps[index])
        summary = summaries[index] = {"name": cfg["name"]}
        sweep_report(cfg, counts, bits, summary, failures, log)
        for value in INFORMATION:
            if summary[f"agree snr {value}"] is not None:
                groups[(index, "agree", value)] = (agree_task, [(index, value, summary[f"agree snr {value}"])])
        if summary["mfb"] is None or summary["mmse"] is None:
            failures.append(f"{cfg['name']}: no SNR for the perfect-prior or code-block runs")
            continue
        summary["mfb snrs"] = summary["mfb"] + np.array(MFB_OFFSETS)
        groups[(index, "mfb")] = (mfb_task, [(index, point, snr, number, size)
                                             for point, snr in enumerate(summary["mfb snrs"])
                                             for number, size in chunks(cfg["mfb_prbs"])])
        sizes = dict(cfg["block_prbs"], **({"quarter": args.quarter_prbs} if args.quarter_prbs else {}))
        groups[(index, "blocks")] = (block_task, block_tasks(index, summary["mmse"], sizes))
        log("")

    done = run_groups(groups, args.jobs)
    for index in chosen:
        cfg = CONFIGS[index]
        summary = summaries[index]
        log(f"{cfg['name']}, second round")
        for value in INFORMATION:
            if (index, "agree", value) in done:
                result = done[(index, "agree", value)][0]
                cpu["agreement"] = cpu.get("agreement", 0.0) + result[2]
                agree_report(cfg, value, summary[f"agree snr {value}"], result, summary, failures, log)
        if (index, "mfb") in done:
            runs = done[(index, "mfb")]
            per_point = len(runs) // len(MFB_OFFSETS)
            merged = [merge(runs[at:at + per_point]) for at in range(0, len(runs), per_point)]
            counts = {name: np.stack([m[0][name] for m in merged]) for name in merged[0][0]}
            cpu["matched-filter bound"] = cpu.get("matched-filter bound", 0.0) + sum(m[2] for m in merged)
            mfb_report(cfg, summary["mfb snrs"], (counts, merged[0][1], None), summary, failures, log)
        if (index, "blocks") in done:
            results = done[(index, "blocks")]
            cpu["code blocks"] = cpu.get("code blocks", 0.0) + sum(r[2] for r in results)
            block_report(cfg, summary["mmse"], results, summary, failures, log)
        log("")
    log(summary_table([summaries[index] for index in chosen]))
    log("CPU time of the workers: " + ", ".join(f"{name} {seconds:.0f} s" for name, seconds in cpu.items()))
    return accuracy.verdict(failures, start)


if __name__ == "__main__":
    sys.exit(main())
