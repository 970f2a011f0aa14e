#!/usr/bin/env python3
"""Accuracy of the bit-accurate detector against double-precision MMSE-SIC."""

import argparse
import concurrent.futures
import os
import sys
import time

# One core per worker process
for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gsic_model import floatref, numerics  # noqa: E402
from gsic_model.constellation import TABLES  # noqa: E402

RE_PER_PRB = 144  # 12 subcarriers x 12 data symbols
Y_RMS = 0.125  # receive amplitude per antenna, 18 dB below full scale

BER_TARGET = 1e-2
AGREE_BER = 1e-3
GAP_LIMIT_DB = 0.3
AGREE_LIMIT = 0.995

CONFIGS = [
    {"name": "64x16 16-QAM", "seed": 1616, "ant": 64, "layers": 16, "qam": 1,
     "snr_db": np.arange(-7.0, 1.0, 1.0), "prbs": 48, "agree_prbs": 128},
    {"name": "64x8 64-QAM", "seed": 864, "ant": 64, "layers": 8, "qam": 2,
     "snr_db": np.arange(0.0, 8.0, 1.0), "prbs": 64, "agree_prbs": 128},
]

CORNER_SEED = 4242
NEAR_ZERO = 16  # mean |LLR| in LSB (4.0 natural-log units)


def quantize(v):
    return np.clip(np.rint(v * 32768.0), -32768, 32767).astype(np.int64)


def to_codes(v):
    return np.stack([quantize(v.real), quantize(v.imag)], -1)


def draw_prb(rng, ant, layers, qam, snr_db, n_re=RE_PER_PRB):
    """One PRB: Rayleigh channel, random bits, AWGN at the per-antenna SNR."""
    gain = Y_RMS * np.sqrt(ant / layers)
    h = gain * (rng.standard_normal((ant, layers)) + 1j * rng.standard_normal((ant, layers)))
    h *= np.sqrt(0.5 / ant)
    table = TABLES[qam]
    bits = rng.integers(0, 2, (n_re, layers, table.qm))
    x = np.stack([table.modulate(bits[:, l]) for l in range(layers)], 1)
    sigma2 = gain * gain / ant / 10.0 ** (snr_db / 10.0)
    noise = rng.standard_normal((n_re, ant)) + 1j * rng.standard_normal((n_re, ant))
    y = x @ h.T + np.sqrt(sigma2 / 2.0) * noise
    return h, y, sigma2, bits.reshape(n_re, -1)


def sigma2_code(sigma2):
    return max(1, int(round(sigma2 * 2.0 ** 30)))


def run_point(cfg, snr_db, prbs, stream, keep=0):
    """BER of both models and their hard-decision agreement at one SNR."""
    rng = np.random.default_rng([cfg["seed"], stream])
    qam = [cfg["qam"]] * cfg["layers"]
    errors_fixed = errors_float = agree = total = 0
    kept = []
    for index in range(prbs):
        h, y, sigma2, bits = draw_prb(rng, cfg["ant"], cfg["layers"], cfg["qam"], snr_db)
        hq, yq, code = to_codes(h), to_codes(y), sigma2_code(sigma2)
        llr, tr = numerics.detect_prb(hq, yq, code, "SIC", qam, trace=index < keep)
        ref = floatref.mmse_sic(h, y, sigma2, "SIC", qam)
        hard_fixed = llr < 0
        hard_float = ref["llr"] < 0
        errors_fixed += int(np.sum(hard_fixed != bits))
        errors_float += int(np.sum(hard_float != bits))
        agree += int(np.sum(hard_fixed == hard_float))
        total += bits.size
        if index < keep:
            kept.append((hq, yq, code, qam, tr))
    return {"fixed": errors_fixed / total, "float": errors_float / total,
            "agree": agree / total, "bits": total, "kept": kept}


def crossing(snrs, bers, target):
    """SNR where BER falls through target, linear in log BER; None if not bracketed."""
    for i in range(len(snrs) - 1):
        b0, b1 = bers[i], bers[i + 1]
        if b0 >= target > b1:
            if b1 <= 0:
                return None
            f = (np.log10(b0) - np.log10(target)) / (np.log10(b0) - np.log10(b1))
            return snrs[i] + f * (snrs[i + 1] - snrs[i])
    return None


# Stage errors against double precision on the same quantized inputs

class Mae:
    def __init__(self):
        self.rows = {}

    def add(self, name, lsb_error, reference):
        err = np.abs(np.asarray(lsb_error, dtype=float)).ravel()
        ref = np.abs(np.asarray(reference, dtype=float)).ravel()
        row = self.rows.setdefault(name, [0.0, 0.0, 0, 0.0])
        row[0] += err.sum()
        row[1] += ref.sum()
        row[2] += err.size
        row[3] = max(row[3], err.max() if err.size else 0.0)

    def table(self):
        lines = [f"  {'stage value':<22}{'MAE (LSB)':>12}{'max (LSB)':>12}{'relative':>12}{'values':>10}"]
        names = list(self.rows)
        downdates = [n for n in names if n.startswith("P after")]
        rest = [n for n in names if n not in downdates]
        if "P" in rest:
            at = rest.index("P") + 1
            rest[at:at] = downdates
        for name in rest:
            err, ref, count, peak = self.rows[name]
            rel = err / ref if ref > 0 else float("nan")
            lines.append(f"  {name:<22}{err / count:12.3f}{peak:12.2f}{rel:12.2e}{count:10d}")
        return "\n".join(lines)


def cplx(a):
    return a[..., 0].astype(float) + 1j * a[..., 1].astype(float)


def stage_errors(mae, hq, yq, code, qam, tr):
    layers = len(qam)
    k = tr["k"]
    scale = 2.0 ** (-(k + 16) / 2.0)
    h = cplx(hq) * scale
    y = cplx(yq) * scale
    sig = code * 2.0 ** (-(k + 16))
    order = [st["layer"] for st in tr["stages"]]
    dec = cplx(tr["dec_stage"])
    ref = floatref.mmse_sic(h, y, sig, "SIC", qam, order=order, decisions=dec)

    upper = np.triu(np.ones((layers, layers), dtype=bool))
    gn = ref["G"]
    err = cplx(tr["G"]) - gn * 2.0 ** 16
    mae.add("G'", np.concatenate([err[upper].real, err[upper].imag]),
            np.concatenate([gn[upper].real, gn[upper].imag]) * 2.0 ** 16)
    err = cplx(tr["z"]) - ref["z"] * 2.0 ** 14
    mae.add("z'", np.concatenate([err.real.ravel(), err.imag.ravel()]),
            np.concatenate([ref["z"].real.ravel(), ref["z"].imag.ravel()]) * 2.0 ** 14)
    mae.add("sigma2'", [tr["sigma2p"] - sig * 2.0 ** 16], [sig * 2.0 ** 16])

    # L, D and W by position in the engine's factorization order
    factored = np.ix_(tr["order"], tr["order"])
    lower, d = floatref.ldl((gn + sig * np.eye(layers))[factored])
    strict = np.tril(np.ones((layers, layers), dtype=bool), -1)
    l_lsb = 2.0 ** tr["lexp"].astype(float)[None, :]
    err = cplx(tr["L"]) - lower * l_lsb
    ref_l = lower * l_lsb
    mae.add("L", np.concatenate([err[strict].real, err[strict].imag]),
            np.concatenate([ref_l[strict].real, ref_l[strict].imag]))
    inverse = np.linalg.inv(lower)
    w_lsb = 2.0 ** (15 - tr["wexp"].astype(float))[:, None]
    err = cplx(tr["W"]) - inverse * w_lsb
    ref_w = inverse * w_lsb
    mae.add("W", np.concatenate([err[strict].real, err[strict].imag]),
            np.concatenate([ref_w[strict].real, ref_w[strict].imag]))
    mae.add("D", tr["d"] - d * 2.0 ** 16, d * 2.0 ** 16)
    rd, nd, _ = tr["recip_d"]
    exact = 2.0 ** (16 + nd) / tr["d"]
    mae.add("reciprocal", rd - exact, exact)

    pexp = tr["pexp"].astype(float)
    unscale = 2.0 ** (16 - pexp[:, None] - pexp[None, :])
    p = ref["P"]
    err = cplx(tr["P"]) - p * unscale
    mae.add("P", np.abs(err), np.abs(p * unscale))

    for t, (st, fst) in enumerate(zip(tr["stages"], ref["stages"])):
        if "P_after" in st and len(st["remaining"]) > 1:
            rem = [a for a in st["remaining"] if a != st["layer"]]
            sub = np.ix_(rem, rem)
            err = cplx(st["P_after"])[sub] - fst["P_after"][sub] * unscale[sub]
            group = 4 * (t // 4)
            name = f"P after stages {group}-{min(group + 3, layers - 2)}"
            mae.add(name, np.abs(err), np.abs(fst["P_after"][sub] * unscale[sub]))
        if not st["zero"]:
            sh = st["est_shift"]
            cols = st["remaining"]
            f_lsb = 2.0 ** (sh - 9)
            err = cplx(st["F"])[cols] - fst["filter"][cols] * f_lsb
            mae.add("filter row", np.abs(err), np.abs(fst["filter"][cols] * f_lsb))
        sinr_ref = min(fst["sinr"], numerics.SINR_MAX / 32.0)
        mae.add("SINR", [st["SINR"] - sinr_ref * 32.0], [sinr_ref * 32.0])

    s = tr["S"]
    for t in range(layers):
        for j in range(t + 1, layers):
            g_ref = ref["stages"][t]["gcol"][order[j]] * 2.0 ** 17
            mae.add("Gram column", [abs(cplx(s[j, t]) - g_ref)], [abs(g_ref)])

    err = cplx(tr["est"]) - ref["est"] * 32.0
    mae.add("estimate", np.concatenate([err.real.ravel(), err.imag.ravel()]),
            np.concatenate([ref["est"].real.ravel(), ref["est"].imag.ravel()]) * 32.0)
    llr_ref = np.clip(ref["llr"] * 4.0, -127, 127)
    mae.add("LLR", tr["llr"].astype(float) - llr_ref, llr_ref)


# Corner cases of the second review and design review DR-8

def corner_cases():
    rng = np.random.default_rng(CORNER_SEED)
    amp = 0.25
    same = amp * np.exp(2j * np.pi * rng.random(64))
    rayleigh8 = amp / 2 * np.sqrt(0.5) * (rng.standard_normal((64, 8)) + 1j * rng.standard_normal((64, 8)))
    pair8 = rayleigh8.copy()
    pair8[:, 5] = pair8[:, 3]
    rayleigh4 = amp * np.sqrt(0.5) * (rng.standard_normal((64, 4)) + 1j * rng.standard_normal((64, 4)))
    zero4 = rayleigh4.copy()
    zero4[:, 2] = 0
    rayleigh16 = amp / 2 * np.sqrt(0.5) * (rng.standard_normal((64, 16)) + 1j * rng.standard_normal((64, 16)))
    zero_mid = rayleigh16.copy()
    zero_mid[:, 7] = 0
    return [
        ("identical QPSK pair, sigma2 0.01", np.stack([same, same], 1), [0, 0], 0.01, amp, [0, 1]),
        ("identical QPSK pair, sigma2 1e-5", np.stack([same, same], 1), [0, 0], 1e-5, amp, [0, 1]),
        ("identical pair in 8 layers", pair8, [0] * 8, 0.01, amp / 2, [3, 5]),
        ("identical 16-QAM pair, sigma2 1e-3", np.stack([same, same], 1), [1, 1], 1e-3, amp, [0, 1]),
        ("zero layer, sigma2 0.001", zero4, [0, 1, 2, 3], 0.001, amp, [2]),
        ("zero layer in 16, sigma2 0.01", zero_mid, [1] * 16, 0.01, amp / 2, [7]),
        ("zero channel, layers 1", np.zeros((64, 1), complex), [1], 0.01, amp, [0]),
        ("zero channel, layers 16", np.zeros((64, 16), complex), [0] * 16, 0.01, amp, list(range(16))),
    ]


def run_corner(name, h, qam, sigma2_rel, amp, affected, op="SIC"):
    """Near-zero LLRs on the affected layers, the others agree with double precision."""
    rng = np.random.default_rng([CORNER_SEED, len(name)])
    layers = h.shape[1]
    bits = [rng.integers(0, 2, (RE_PER_PRB, TABLES[q].qm)) for q in qam]
    x = np.stack([TABLES[qam[l]].modulate(bits[l]) for l in range(layers)], 1)
    sigma2 = sigma2_rel * amp * amp
    noise = rng.standard_normal((RE_PER_PRB, 64)) + 1j * rng.standard_normal((RE_PER_PRB, 64))
    y = x @ h.T + np.sqrt(sigma2 / 2.0) * noise
    llr, tr = numerics.detect_prb(to_codes(h), to_codes(y), sigma2_code(sigma2), op, qam, trace=True)
    ref = floatref.mmse_sic(h, y, sigma2, op, qam)
    offsets = np.cumsum([0] + [TABLES[q].qm for q in qam])
    worst_affected = 0.0
    worst_agree = 1.0
    for layer in range(layers):
        part = llr[:, offsets[layer]:offsets[layer + 1]].astype(int)
        if layer in affected:
            worst_affected = max(worst_affected, np.abs(part).mean())
        else:
            ref_part = ref["llr"][:, offsets[layer]:offsets[layer + 1]]
            worst_agree = min(worst_agree, np.mean((part < 0) == (ref_part < 0)))
    estimates = np.abs(tr["est_stage"])
    pinned = int(np.sum(estimates == (1 << (numerics.EST_W - 1)) - 1))
    ok = worst_affected <= NEAR_ZERO and worst_agree >= AGREE_LIMIT and pinned == 0
    return ok, worst_affected, worst_agree, pinned, tr


def parallel(function, tasks, jobs):
    """function(*task) for every task, in up to jobs worker processes, and the
    results in task order. A worker that fails fails the run."""
    if jobs <= 1 or len(tasks) <= 1:
        return [function(*task) for task in tasks]
    with concurrent.futures.ProcessPoolExecutor(max_workers=min(jobs, len(tasks))) as pool:
        futures = [pool.submit(function, *task) for task in tasks]
        return [future.result() for future in futures]


def sweep_task(index, snr, stream):
    cfg = CONFIGS[index]
    return run_point(cfg, snr, cfg["prbs"], stream)


def agree_task(index, snr):
    """The agreement point, with the stage errors of its first PRBs."""
    r = run_point(CONFIGS[index], snr, CONFIGS[index]["agree_prbs"], 1000, keep=8)
    mae = Mae()
    for hq, yq, code, qam, tr in r["kept"]:
        stage_errors(mae, hq, yq, code, qam, tr)
    r["mae"] = mae
    r["kept"] = len(r["kept"])
    return r


def corner_task(index):
    ok, near, agree, pinned, _ = run_corner(*corner_cases()[index])
    return ok, near, agree, pinned


def main(argv=None):
    parser = argparse.ArgumentParser(description="Accuracy of the bit-accurate model against double precision.")
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    args = parser.parse_args(argv)
    start = time.time()
    failures = []
    print("Grenaa-SIC accuracy: bit-accurate model against double-precision MMSE-SIC")
    print(f"i.i.d. Rayleigh, {RE_PER_PRB} REs per PRB, per-antenna SNR per layer, "
          f"receive rms {Y_RMS} of full scale, uncoded hard decisions from LLR signs\n")
    sweeps = parallel(sweep_task, [(index, snr, stream) for index, cfg in enumerate(CONFIGS)
                                   for stream, snr in enumerate(cfg["snr_db"])], args.jobs)
    summary = []
    agree_snrs = []
    for cfg in CONFIGS:
        print(f"{cfg['name']} SIC, seed {cfg['seed']}, {cfg['prbs']} PRBs per point")
        print(f"  {'SNR dB':>7}{'BER fixed':>12}{'BER float':>12}{'agree':>10}{'bits':>10}")
        bers_fixed, bers_float = [], []
        for snr in cfg["snr_db"]:
            r = sweeps.pop(0)
            bers_fixed.append(r["fixed"])
            bers_float.append(r["float"])
            print(f"  {snr:7.1f}{r['fixed']:12.3e}{r['float']:12.3e}{r['agree']:10.5f}{r['bits']:10d}")
        snr_fixed = crossing(cfg["snr_db"], bers_fixed, BER_TARGET)
        snr_float = crossing(cfg["snr_db"], bers_float, BER_TARGET)
        snr_agree = crossing(cfg["snr_db"], bers_float, AGREE_BER)
        if snr_fixed is None or snr_float is None:
            failures.append(f"{cfg['name']}: BER {BER_TARGET:g} not bracketed by the sweep")
            gap = None
        else:
            gap = snr_fixed - snr_float
            print(f"  BER {BER_TARGET:g} at {snr_fixed:.3f} dB (fixed) and {snr_float:.3f} dB (float): "
                  f"gap {gap:+.3f} dB (limit {GAP_LIMIT_DB})")
            if abs(gap) > GAP_LIMIT_DB:
                failures.append(f"{cfg['name']}: gap {gap:+.3f} dB over {GAP_LIMIT_DB} dB")
        if snr_agree is None:
            failures.append(f"{cfg['name']}: float BER {AGREE_BER:g} not bracketed by the sweep")
        summary.append([cfg["name"], gap, None])
        agree_snrs.append(snr_agree)
        print()

    # Agreement points and corner cases in one round
    cases = corner_cases()
    agree_tasks = [(index, snr) for index, snr in enumerate(agree_snrs) if snr is not None]
    results = parallel(run_named, [(agree_task, task) for task in agree_tasks]
                       + [(corner_task, (index,)) for index in range(len(cases))], args.jobs)
    agree_results = dict(zip([index for index, _ in agree_tasks], results))
    corner_results = results[len(agree_tasks):]
    for index, (cfg, snr_agree) in enumerate(zip(CONFIGS, agree_snrs)):
        if index in agree_results:
            print(f"{cfg['name']} SIC")
            r = agree_results[index]
            agree = r["agree"]
            print(f"  float BER {AGREE_BER:g} at {snr_agree:.3f} dB: agreement {agree:.5f} over "
                  f"{r['bits']} bits (BER fixed {r['fixed']:.3e}, float {r['float']:.3e}, "
                  f"limit {AGREE_LIMIT})")
            if agree < AGREE_LIMIT:
                failures.append(f"{cfg['name']}: agreement {agree:.5f} under {AGREE_LIMIT}")
            print(f"  stage errors over {r['kept']} PRBs at {snr_agree:.3f} dB, same quantized "
                  "inputs, same order and decisions:")
            print(r["mae"].table())
            summary[index][2] = agree
    print(f"  ({time.time() - start:.0f} s)\n")

    print("Corner cases (near zero: mean |LLR| <= 16 LSB on affected layers; others agree "
          f">= {AGREE_LIMIT} with double precision; no estimate pinned at full scale)")
    print(f"  {'case':<38}{'affected |LLR|':>15}{'others agree':>14}{'pinned':>8}  result")
    for (name, *_), (ok, near, agree, pinned) in zip(cases, corner_results):
        print(f"  {name:<38}{near:15.2f}{agree:14.4f}{pinned:8d}  {'ok' if ok else 'FAIL'}")
        if not ok:
            failures.append(f"corner case {name}")

    print()
    for name, gap, agree in summary:
        gap_s = "n/a" if gap is None else f"{gap:+.3f} dB"
        agree_s = "n/a" if agree is None else f"{100 * agree:.3f} %"
        print(f"{name}: gap {gap_s}, agreement {agree_s}")
    return verdict(failures, start)


def run_named(function, task):
    return function(*task)


def verdict(failures, start):
    """Print the run time and every failure, and return the exit status."""
    print(f"run time {time.time() - start:.0f} s")
    if failures:
        for f in failures:
            print("FAIL:", f)
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
