#!/usr/bin/env python3
"""Accuracy of the bit-accurate SOFT pass against the double-precision pass."""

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

PRIOR_EXP = 0
# Prior qualities with targets, and the sweep, which adds perfect priors
INFORMATION = (0.5, 0.9)
SWEEP = INFORMATION + (1.0,)

# Resamples of the PRBs for the sampling error of an SNR difference
BOOTSTRAP = 400

# A perfect-prior run larger than perfect_prbs is drawn in chunks of this
# many PRBs, each from a stream of its own, so that workers share it.
STUDY_CHUNK = 256

# The channels, quantization and bit counts of accuracy.py, the sweeps
# widened downwards for the gain of the pass. The perfect-prior run takes
# perfect_prbs at 0.5 dB either side of the MMSE op's SNR at BER 1e-2.
CONFIGS = [
    {"name": "64x16 16-QAM", "key": "64x16", "seed": 1616, "ant": 64, "layers": 16, "qam": 1,
     "snr_db": np.arange(-9.0, 1.0, 1.0), "prbs": 48, "agree_prbs": 128, "perfect_prbs": 192},
    {"name": "64x8 64-QAM", "key": "64x8", "seed": 864, "ant": 64, "layers": 8, "qam": 2,
     "snr_db": np.arange(-2.0, 8.0, 1.0), "prbs": 64, "agree_prbs": 128, "perfect_prbs": 384},
]
KEYS = [cfg["key"] for cfg in CONFIGS]


def prior_codes(bits, information, rng):
    return priors.quantize(priors.gaussian_priors(bits, information, rng), -PRIOR_EXP)


def double_priors(codes):
    return priors.dequantize(codes, -PRIOR_EXP)


def draw(cfg, rng, snr_db):
    """One PRB for both models, and the bit-accurate model's steps that the
    MMSE op and every SOFT run of the PRB share."""
    h, y, sigma2, bits = accuracy.draw_prb(rng, cfg["ant"], cfg["layers"], cfg["qam"], snr_db)
    hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
    front = numerics.prepare_prb(hq, code, "MMSE", [cfg["qam"]] * cfg["layers"])
    return h, y, sigma2, bits, (hq, yq, code), front


def run_point(cfg, snr_db, prbs, stream, information=SWEEP, mmse=True, soft=True):
    """Bit errors of both models of the MMSE op and of the pass at each prior
    quality, and the hard-decision agreement of the pass. Without soft, only
    the bit-accurate MMSE op runs, on the same draws."""
    rng = np.random.default_rng([cfg["seed"], 0x50F7, stream])
    qam = [cfg["qam"]] * cfg["layers"]
    names = ((["mmse fixed"] + (["mmse double"] if soft else [])) if mmse else []) + (
        [f"{kind} {value}" for value in information for kind in ("soft fixed", "soft double", "agree")]
        if soft else [])
    counts = dict.fromkeys(names, 0)
    d_error = []
    total = 0
    for _ in range(prbs):
        h, y, sigma2, bits, fixed, front = draw(cfg, rng, snr_db)
        first = floatref.mmse_sic(h, y, sigma2, "MMSE", qam) if soft else None
        if mmse:
            llr, _ = numerics.detect_prb(*fixed, "MMSE", qam, front=front)
            counts["mmse fixed"] += int(np.sum((llr < 0) != bits))
            if soft:
                counts["mmse double"] += int(np.sum((first["llr"] < 0) != bits))
        for value in information:
            # The priors are drawn without soft too, to keep the draws.
            codes = prior_codes(bits, value, rng)
            if not soft:
                continue
            llr, tr = numerics.detect_prb(*fixed, "SOFT", qam, trace=True, priors=codes, prior_exp=PRIOR_EXP,
                                          front=front)
            ref = floatref.soft_pass(h, y, sigma2, qam, double_priors(codes), first=first)
            counts[f"soft fixed {value}"] += int(np.sum((llr < 0) != bits))
            counts[f"soft double {value}"] += int(np.sum((ref["llr"] < 0) != bits))
            counts[f"agree {value}"] += int(np.sum((llr < 0) == (ref["llr"] < 0)))
            fixed_d = np.array([group["D"] for group in tr["groups"]]) / 65536.0
            d_error.append(np.abs(fixed_d - ref["D"]).ravel())
        total += bits.size
    rates = {name: count / total for name, count in counts.items()}
    d_error = np.concatenate(d_error) if d_error else np.zeros(1)
    return rates, total, (d_error.mean(), d_error.max())


def perfect_draws(cfg, snr_db, prbs, stream, squared=False):
    """Perfect priors (+-127) against the MMSE op on the same draws: bit errors
    of both per PRB and the bits of a PRB, and with squared the squared error
    of the estimates against the transmitted grid levels, also of the double
    models and of the double model with the grid value added to z (DR-12).
    stream is a number or a tuple of them."""
    rng = np.random.default_rng([cfg["seed"], 0x50F7, *(stream if isinstance(stream, tuple) else (stream,))])
    qam = [cfg["qam"]] * cfg["layers"]
    table = TABLES[cfg["qam"]]
    root = np.sqrt(table.norm)
    error = dict.fromkeys(("soft", "mmse", "soft double", "mmse double", "grid double"), 0.0)
    wrong = {name: np.zeros(prbs, dtype=np.int64) for name in ("soft", "mmse")}
    symbols = 0
    for index in range(prbs):
        h, y, sigma2, bits, fixed, front = draw(cfg, rng, snr_db)
        codes = prior_codes(bits, 1.0, rng)
        soft_llr, soft = numerics.detect_prb(*fixed, "SOFT", qam, trace=squared, priors=codes,
                                             prior_exp=PRIOR_EXP, front=front)
        mmse_llr, mmse = numerics.detect_prb(*fixed, "MMSE", qam, trace=squared, front=front)
        wrong["soft"][index] = np.sum((soft_llr < 0) != bits)
        wrong["mmse"][index] = np.sum((mmse_llr < 0) != bits)
        if not squared:
            continue
        first = floatref.mmse_sic(h, y, sigma2, "MMSE", qam)
        ref = floatref.soft_pass(h, y, sigma2, qam, double_priors(codes), first=first)
        grid = floatref.soft_pass(h, y, sigma2, qam, double_priors(codes), first=first,
                                  ztilde_gain=[root] * len(qam))
        sent = np.stack([table.modulate(bits[:, l * table.qm:(l + 1) * table.qm]) for l in range(len(qam))], 1)
        sent *= root
        for name, est in (("soft", soft["est"]), ("mmse", mmse["est"])):
            error[name] += np.sum(np.abs((est[..., 0] + 1j * est[..., 1]) / 32.0 - sent) ** 2)
        for name, est in (("soft double", ref["est"]), ("mmse double", first["est"]), ("grid double", grid["est"])):
            error[name] += np.sum(np.abs(est - sent) ** 2)
        symbols += sent.size
    bits_per_prb = cfg["layers"] * table.qm * accuracy.RE_PER_PRB
    return wrong, bits_per_prb, ({name: value / symbols for name, value in error.items()} if squared else None)


# Worker tasks, by configuration index so that little is pickled

def sweep_task(index, snr, stream, soft):
    return run_point(CONFIGS[index], snr, CONFIGS[index]["prbs"], stream, soft=soft)


def agree_task(index, value, snr):
    cfg = CONFIGS[index]
    return run_point(cfg, snr, cfg["agree_prbs"], 1000 + int(10 * value), (value,), mmse=False)


def perfect_task(index, snr, prbs, stream):
    return perfect_draws(CONFIGS[index], snr, prbs, stream)


def squared_task(index, snr):
    cfg = CONFIGS[index]
    return perfect_draws(cfg, snr, cfg["perfect_prbs"] // 4, 999, squared=True)[2]


def perfect_snrs(mmse_snr):
    # Points 0.5 dB from the MMSE op's crossing keep both crossings, and
    # those of every resample, well inside the interval.
    return np.array([mmse_snr - 0.5, mmse_snr + 0.5])


def perfect_tasks(index, mmse_snr, prbs):
    """The runs of the perfect-prior gain: the two points of perfect_prbs as
    drawn since the target was set, or a larger run in chunks."""
    snrs = perfect_snrs(mmse_snr)
    if prbs == CONFIGS[index]["perfect_prbs"]:
        return [(index, snr, prbs, 2000 + number) for number, snr in enumerate(snrs)]
    return [(index, snr, min(STUDY_CHUNK, prbs - start), (3000 + number, start // STUDY_CHUNK))
            for number, snr in enumerate(snrs) for start in range(0, prbs, STUDY_CHUNK)]


def ber_crossings(snrs, mmse, soft, bits):
    """SNR at BER 1e-2 of the MMSE op and of the pass, from bit errors per PRB
    [points, PRBs]; None where a curve is not bracketed."""
    return tuple(accuracy.crossing(snrs, errors.sum(axis=1) / (bits * errors.shape[1]), BER_TARGET)
                 for errors in (mmse, soft))


def sampling_error(snrs, mmse, soft, bits, seed):
    """Standard deviation of the SNR difference over resamples of each point's
    PRBs, the same PRBs for both ops. Returns (error, resamples that bracket
    both crossings); a resample that does not counts against the run."""
    rng = np.random.default_rng(seed)
    rows = np.arange(mmse.shape[0])[:, None]
    gains = []
    for _ in range(BOOTSTRAP):
        pick = rng.integers(0, mmse.shape[1], mmse.shape)
        low, high = ber_crossings(snrs, mmse[rows, pick], soft[rows, pick], bits)
        if low is not None and high is not None:
            gains.append(low - high)
    return (float(np.std(gains)) if len(gains) > 1 else None), len(gains)


def perfect_gain(cfg, mmse_snr, runs, failures, log):
    """The perfect-prior target: on the same draws at 0.5 dB either side of
    mmse_snr, the pass's SNR at BER 1e-2 must be below the MMSE op's by more
    than the sampling error of the difference. runs holds the results of
    perfect_tasks in order, one or more chunks per point."""
    snrs = perfect_snrs(mmse_snr)
    per_point = len(runs) // len(snrs)
    bits = runs[0][1]
    mmse, soft = (np.stack([np.concatenate([wrong[name] for wrong, _, _ in runs[at:at + per_point]])
                            for at in range(0, len(runs), per_point)]) for name in ("mmse", "soft"))
    prbs = mmse.shape[1]
    low, high = ber_crossings(snrs, mmse, soft, bits)
    log(f"  perfect priors, {prbs} PRBs at each of {snrs[0]:.3f} and {snrs[1]:.3f} dB ({2 * prbs * bits} bits):")
    result = {"gain": None, "error": None, "verdict": "not bracketed"}
    if low is None or high is None:
        failures.append(f"{cfg['name']}: perfect-prior BER {BER_TARGET:g} not bracketed by {snrs} dB")
        return result
    gain = low - high
    error, used = sampling_error(snrs, mmse, soft, bits, [cfg["seed"], 0xB00])
    result.update(gain=gain, error=error)
    log(f"    BER {BER_TARGET:g}: MMSE op at {low:.4f} dB, pass at {high:.4f} dB, gain {gain:+.4f} dB, "
        f"sampling error {error:.4f} dB ({used} of {BOOTSTRAP} resamples)")
    if used < BOOTSTRAP:
        failures.append(f"{cfg['name']}: {BOOTSTRAP - used} resamples of the perfect-prior run do not bracket "
                        f"BER {BER_TARGET:g}")
    elif gain > error:
        result["verdict"] = "met"
    elif gain > -error:
        result["verdict"] = "not met"
        failures.append(f"{cfg['name']}: perfect-prior gain {gain:+.4f} dB is within its sampling error "
                        f"{error:.4f} dB, so the run does not show that the pass beats the MMSE op")
    else:
        result["verdict"] = "missed"
        failures.append(f"{cfg['name']}: with perfect priors the pass is {-gain:.4f} dB behind the MMSE op "
                        f"(sampling error {error:.4f} dB)")
    return result


def perfect_squared(cfg, mmse_snr, squared, failures, log):
    """The additional check: at mmse_snr the pass's squared error must be
    below the MMSE op's."""
    log(f"  perfect priors, squared error per symbol (grid units) at {mmse_snr:.3f} dB over "
        f"{cfg['perfect_prbs'] // 4} PRBs: pass {squared['soft']:.4f}, MMSE op {squared['mmse']:.4f}; double "
        f"{squared['soft double']:.4f} and {squared['mmse double']:.4f}, grid value in z {squared['grid double']:.4f}")
    if not squared["soft"] < squared["mmse"]:
        failures.append(f"{cfg['name']}: perfect priors do not beat the MMSE op's squared error")


def sweep_report(cfg, results, failures, log):
    """The sweep table and its crossings, gaps and gains."""
    log(f"{cfg['name']}, seed {cfg['seed']}, {cfg['prbs']} PRBs per point, priors at prior_exp {PRIOR_EXP}")
    columns = ["mmse fixed", "mmse double"] + [f"soft {kind} {value}" for value in SWEEP
                                                for kind in ("fixed", "double")]
    log(f"  {'SNR dB':>7}" + "".join(f"{name:>18}" for name in columns) + f"{'bits':>10}")
    rows = []
    for snr, (rates, bits, _) in zip(cfg["snr_db"], results):
        rows.append([rates[name] for name in columns])
        log(f"  {snr:7.1f}" + "".join(f"{rates[name]:18.3e}" for name in columns) + f"{bits:10d}")
    rows = np.array(rows)
    crossing = {name: accuracy.crossing(cfg["snr_db"], rows[:, index], BER_TARGET)
                for index, name in enumerate(columns)}
    summary = {"name": cfg["name"], "crossing": crossing}
    for name, snr in crossing.items():
        if snr is None:
            failures.append(f"{cfg['name']}: BER {BER_TARGET:g} of {name} not bracketed by the sweep")
    for value in SWEEP:
        fixed, double = crossing[f"soft fixed {value}"], crossing[f"soft double {value}"]
        if fixed is not None and double is not None:
            gap = fixed - double
            summary[f"gap {value}"] = gap
            limit = f"limit {GAP_LIMIT_DB}" if value in INFORMATION else "no target"
            log(f"  I_A {value}: BER {BER_TARGET:g} at {fixed:.3f} dB (fixed) and {double:.3f} dB (double): "
                f"gap {gap:+.3f} dB ({limit})")
            if value in INFORMATION and abs(gap) > GAP_LIMIT_DB:
                failures.append(f"{cfg['name']} I_A {value}: gap {gap:+.3f} dB over {GAP_LIMIT_DB} dB")
        for kind in ("fixed", "double"):
            mmse, soft = crossing[f"mmse {kind}"], crossing[f"soft {kind} {value}"]
            if mmse is not None and soft is not None:
                summary[f"gain {kind} {value}"] = mmse - soft
    summary["agree snr"] = {}
    for value in INFORMATION:
        agree_snr = accuracy.crossing(cfg["snr_db"], rows[:, columns.index(f"soft double {value}")], AGREE_BER)
        if agree_snr is None:
            failures.append(f"{cfg['name']} I_A {value}: double BER {AGREE_BER:g} not bracketed by the sweep")
        else:
            summary["agree snr"][value] = agree_snr
    return summary


def agree_report(cfg, summary, value, result, failures, log):
    rates, bits, d_error = result
    agree_snr = summary["agree snr"][value]
    agree = rates[f"agree {value}"]
    summary[f"agree {value}"] = (agree_snr, agree, bits)
    log(f"  I_A {value}: double BER {AGREE_BER:g} at {agree_snr:.3f} dB: agreement {agree:.5f} over {bits} "
        f"bits (BER fixed {rates[f'soft fixed {value}']:.3e}, double {rates[f'soft double {value}']:.3e}, "
        f"limit {AGREE_LIMIT}); D error mean {d_error[0]:.2e}, max {d_error[1]:.2e}")
    if agree < AGREE_LIMIT:
        failures.append(f"{cfg['name']} I_A {value}: agreement {agree:.5f} under {AGREE_LIMIT}")


def mmse_crossing(cfg, results, failures, log):
    """The MMSE op's SNR at BER 1e-2 from a sweep run without soft."""
    bers = [rates["mmse fixed"] for rates, _, _ in results]
    log(f"{cfg['name']}, seed {cfg['seed']}, MMSE op over the sweep of {cfg['prbs']} PRBs per point: BER "
        + ", ".join(f"{ber:.3e}" for ber in bers))
    snr = accuracy.crossing(cfg["snr_db"], bers, BER_TARGET)
    if snr is None:
        failures.append(f"{cfg['name']}: BER {BER_TARGET:g} of the MMSE op not bracketed by the sweep")
    else:
        log(f"  MMSE op: BER {BER_TARGET:g} at {snr:.3f} dB")
    return snr


def soft_accuracy(keys, gain_keys, jobs, log=print):
    """Every SOFT figure of the configurations in keys, with the perfect-prior
    gain only for those in gain_keys. Returns (summaries, failures)."""
    failures = []
    chosen = [index for index, cfg in enumerate(CONFIGS) if cfg["key"] in keys]
    sweeps = accuracy.parallel(sweep_task, [(index, snr, stream, True) for index in chosen
                                            for stream, snr in enumerate(CONFIGS[index]["snr_db"])], jobs)
    summaries = []
    tasks = {}
    for index in chosen:
        cfg = CONFIGS[index]
        results, sweeps = sweeps[:len(cfg["snr_db"])], sweeps[len(cfg["snr_db"]):]
        summary = sweep_report(cfg, results, failures, log)
        summaries.append(summary)
        for value, snr in summary["agree snr"].items():
            tasks[(index, "agree", value)] = (agree_task, [(index, value, snr)])
        mmse_snr = summary["crossing"]["mmse fixed"]
        if mmse_snr is None:
            failures.append(f"{cfg['name']}: no SNR for the perfect-prior run")
            continue
        tasks[(index, "squared")] = (squared_task, [(index, mmse_snr)])
        if cfg["key"] in gain_keys:
            tasks[(index, "gain")] = (perfect_task, perfect_tasks(index, mmse_snr, cfg["perfect_prbs"]))

    done = run_groups(tasks, jobs)
    for index, summary in zip(chosen, summaries):
        cfg = CONFIGS[index]
        log(f"{cfg['name']}, second round")
        for value in INFORMATION:
            if (index, "agree", value) in done:
                agree_report(cfg, summary, value, done[(index, "agree", value)][0], failures, log)
        mmse_snr = summary["crossing"]["mmse fixed"]
        if (index, "gain") in done:
            summary["perfect"] = perfect_gain(cfg, mmse_snr, done[(index, "gain")], failures, log)
        elif mmse_snr is not None:
            summary["perfect"] = {"gain": None, "error": None, "verdict": "separate run"}
        if (index, "squared") in done:
            squared = done[(index, "squared")][0]
            summary.setdefault("perfect", {})["squared"] = squared
            perfect_squared(cfg, mmse_snr, squared, failures, log)
        log("")
    return summaries, failures


def perfect_only(key, prbs, jobs, log=print):
    """The perfect-prior gain of one configuration alone, from an MMSE-only
    sweep on the draws of the full one. Returns (result, failures)."""
    failures = []
    index = KEYS.index(key)
    cfg = CONFIGS[index]
    sweeps = accuracy.parallel(sweep_task, [(index, snr, stream, False)
                                            for stream, snr in enumerate(cfg["snr_db"])], jobs)
    mmse_snr = mmse_crossing(cfg, sweeps, failures, log)
    if mmse_snr is None:
        return None, failures
    runs = accuracy.parallel(perfect_task, perfect_tasks(index, mmse_snr, prbs), jobs)
    return perfect_gain(cfg, mmse_snr, runs, failures, log), failures


def run_groups(groups, jobs):
    """Run every task of every group in one pool, and return the results by group."""
    flat = [(name, task) for name, (_, tasks) in groups.items() for task in tasks]
    functions = {name: function for name, (function, _) in groups.items()}
    results = accuracy.parallel(accuracy.run_named, [(functions[name], task) for name, task in flat], jobs)
    done = {}
    for (name, _), result in zip(flat, results):
        done.setdefault(name, []).append(result)
    return done


def summary_table(summaries):
    lines = [f"{'figure':<46}" + "".join(f"{s['name']:>16}" for s in summaries) + f"{'target':>20}"]

    def row(label, cells, target=""):
        lines.append(f"{label:<46}" + "".join(f"{cell:>16}" for cell in cells) + f"{target:>20}")

    def db(value):
        return "n/a" if value is None else f"{value:+.3f} dB"

    for value in SWEEP:
        row(f"SNR at BER 1e-2, I_A {value}, bit-accurate", [db(s["crossing"][f"soft fixed {value}"]) for s in summaries])
        row(f"SNR at BER 1e-2, I_A {value}, double", [db(s["crossing"][f"soft double {value}"]) for s in summaries])
        row(f"gap, I_A {value}", [db(s.get(f"gap {value}")) for s in summaries],
            f"<= {GAP_LIMIT_DB} dB" if value in INFORMATION else "")
        if value in INFORMATION:
            row(f"agreement at double BER 1e-3, I_A {value}",
                [f"{100 * s[f'agree {value}'][1]:.3f} %" if f"agree {value}" in s else "n/a" for s in summaries],
                f">= {100 * AGREE_LIMIT:.1f} %")
        row(f"gain over MMSE op at BER 1e-2, I_A {value}", [db(s.get(f"gain fixed {value}")) for s in summaries],
            "reported")
        row(f"gain over MMSE op, double, I_A {value}", [db(s.get(f"gain double {value}")) for s in summaries])
    row("SNR at BER 1e-2, MMSE op, bit-accurate", [db(s["crossing"]["mmse fixed"]) for s in summaries])

    def perfect(s, key, form):
        result = s.get("perfect")
        return "n/a" if result is None or result.get(key) is None else form(result[key])

    row("perfect priors: gain over MMSE op at BER 1e-2", [perfect(s, "gain", lambda v: f"{v:+.4f} dB")
                                                          for s in summaries], "> sampling error")
    row("perfect priors: sampling error of the gain", [perfect(s, "error", lambda v: f"{v:.4f} dB")
                                                       for s in summaries])
    row("perfect priors: target", [perfect(s, "verdict", str) for s in summaries])
    row("perfect priors: squared error, pass", [perfect(s, "squared", lambda v: f"{v['soft']:.4f}")
                                                for s in summaries], "below MMSE op")
    row("perfect priors: squared error, MMSE op", [perfect(s, "squared", lambda v: f"{v['mmse']:.4f}")
                                                   for s in summaries])
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description="SOFT accuracy of the bit-accurate model.")
    parser.add_argument("--config", action="append", choices=KEYS,
                        help="run only this configuration (repeatable)")
    parser.add_argument("--skip-gain", action="append", choices=KEYS, default=[],
                        help="leave out the perfect-prior gain of this configuration (repeatable)")
    parser.add_argument("--perfect", choices=KEYS,
                        help="run only the perfect-prior gain of this configuration")
    parser.add_argument("--perfect-prbs", type=int,
                        help="with --perfect, PRBs per point (the configuration's own by default)")
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    args = parser.parse_args(argv)
    start = time.time()
    print("Grenaa-SIC SOFT accuracy: bit-accurate pass against the double-precision pass")
    print(f"i.i.d. Rayleigh, {accuracy.RE_PER_PRB} REs per PRB, per-antenna SNR per layer, receive rms "
          f"{accuracy.Y_RMS} of full scale, consistent-Gaussian priors, uncoded hard decisions from LLR signs\n")
    if args.perfect:
        cfg = CONFIGS[KEYS.index(args.perfect)]
        _, failures = perfect_only(args.perfect, args.perfect_prbs or cfg["perfect_prbs"], args.jobs)
        return accuracy.verdict(failures, start)
    if args.perfect_prbs:
        parser.error("--perfect-prbs needs --perfect")
    keys = args.config or KEYS
    summaries, failures = soft_accuracy(keys, [key for key in keys if key not in args.skip_gain], args.jobs)
    print(summary_table(summaries))
    for key in args.skip_gain:
        print(f"The perfect-prior gain of {CONFIGS[KEYS.index(key)]['name']} was left out (--perfect {key} runs it).")
    return accuracy.verdict(failures, start)


if __name__ == "__main__":
    sys.exit(main())
