#!/usr/bin/env python3
"""Word lengths after the Gram store on the weak layers of the probe's qam families."""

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
import probe_pairs  # noqa: E402
from gsic_model import floatref, numerics  # noqa: E402
from gsic_model.constellation import TABLES  # noqa: E402

FAMILIES = ("qam", "qam_alone")
OPS = ("SIC", "MMSE")
cplx = probe_pairs.cplx

# Fraction bits of each word of the mirror below, as the numerics give them.
# The filter row counts from its largest part, and the inverse from the
# layer exponents.
FRACTION = {"gram": 16, "z": 14, "trailing": 16, "inverse": 16, "scalars": (17, 5), "filter": 17,
            "estimate": 5, "gcol": 17, "zloop": 14, "downdate": 16, "scale": 8, "byte": 2}
MODEL_WORDS = {name: 0 for name in FRACTION}
# The words whose LSB the strongest layer sets, in the engine and in the
# stage loop, where a weak layer keeps the fewest bits
ENGINE = ("gram", "trailing")
LOOP = ("gcol", "zloop")
FIXED = ENGINE + ("z",) + LOOP
ESTIMATE_TOP = 2047 / 32
SINR_TOP = numerics.SINR_MAX / 32
BYTE_TOP = 127 / 4


def rounded(x, frac, bits):
    """x rounded half up to 2^-(frac + bits) per part, or x where bits is None."""
    if bits is None:
        return x
    step = 2.0 ** -(frac + bits)
    if np.iscomplexobj(x):
        return (np.floor(x.real / step + 0.5) + 1j * np.floor(x.imag / step + 0.5)) * step
    return np.floor(np.asarray(x) / step + 0.5) * step


def clipped(x, top):
    return np.clip(x.real, -top, top) + 1j * np.clip(x.imag, -top, top)


def inverse_word(p, bits, exponents=None):
    """P in the working inverse's word, Q (18, 16) times 2^(s[a] + s[b]), with
    s from the diagonal as the engine's diagonal pass forms it."""
    if exponents is None:
        t = np.floor(p.diagonal().real * 2.0 ** 13 + 0.5)
        exponents = np.clip((np.frexp(t)[1] - 12) // 2, numerics.PEXP_MIN, numerics.PEXP_MAX)
    scale = 2.0 ** (exponents[:, None] + exponents[None, :])
    return rounded(p / scale, FRACTION["inverse"], bits) * scale, exponents


def factored_inverse(a, floor, bits):
    """A^-1 from LDL^H in the engine's order, the trailing matrix rounded to
    its word after every update and the pivots clamped at sigma2'."""
    order = numerics.factor_order(np.stack([a.real, a.imag], -1) * 2.0 ** 16)
    a = a[np.ix_(order, order)]
    layers = a.shape[0]
    lower = np.eye(layers, dtype=complex)
    d = np.zeros(layers)
    for j in range(layers):
        d[j] = max(a[j, j].real, floor)
        lower[j + 1:, j] = a[j + 1:, j] / d[j]
        a[j + 1:, j + 1:] = rounded(a[j + 1:, j + 1:] - np.outer(lower[j + 1:, j], a[j, j + 1:]),
                                    FRACTION["trailing"], bits)
    w = np.linalg.inv(lower)
    rank = np.argsort(order)
    return (w.conj().T @ np.diag(1.0 / d) @ w)[np.ix_(rank, rank)]


def mirror(g, z, sigma2, qam, sic, words, inverse=None, forced=None):
    """MMSE-SIC in double precision on the values of G and z, with each word
    named in `words` rounded to its format widened by the bits given (None
    leaves it exact). inverse takes the place of (G' + sigma2 I)^-1, and
    forced, a pair of the order and the decisions [n, L] by stage, those of
    the mirror. Returns LLRs [n, sum Qm] in natural units and the grid
    estimates [n, L]."""
    layers = g.shape[0]
    g = rounded(g, FRACTION["gram"], words.get("gram"))
    z = rounded(z, FRACTION["z"], words.get("z"))
    if inverse is not None:
        p = inverse
    elif words.get("trailing") is None:
        p = np.linalg.inv(g + sigma2 * np.eye(layers))
    else:
        p = factored_inverse(g + sigma2 * np.eye(layers), sigma2, words["trailing"])
    p, exponents = inverse_word(p, words.get("inverse"))
    remaining = list(range(layers))
    cap = np.full(layers, np.inf)
    lsinr = np.zeros(layers)
    est = np.zeros(z.shape, dtype=complex)
    zc = z.copy()
    for t in range(layers):
        if forced is not None:
            k = forced[0][t]
        else:
            k = remaining[int(np.argmin(p.diagonal().real[remaining]))] if sic else t
        root = np.sqrt(TABLES[qam[k]].norm)
        bits = words.get("scalars")
        e = np.clip(rounded(sigma2 * p[k, k].real, FRACTION["scalars"][0], bits), 0.0, 1.0)
        mu = 1.0 - e
        sinr = np.inf if e == 0 else 1.0 / e - 1.0
        if bits is not None:
            sinr = min(rounded(sinr, FRACTION["scalars"][1], bits), SINR_TOP)
        lsinr[k] = 0.0 if mu <= 0 else min(sinr, cap[k])
        cols = remaining if sic else list(range(layers))
        row = np.zeros(layers, dtype=complex)
        if mu > 0:
            row[cols] = root / mu * p[k, cols]
            top = max(np.abs(row.real).max(), np.abs(row.imag).max())
            row = rounded(row, FRACTION["filter"] - np.frexp(top)[1], words.get("filter"))
        x = zc @ row
        if words.get("estimate") is not None:
            x = clipped(rounded(x, FRACTION["estimate"], words["estimate"]), ESTIMATE_TOP)
        est[:, k] = x
        if not sic:
            continue
        if forced is not None:
            d = forced[1][:, t]
        else:
            d = floatref._slice(x, qam[k]) if mu > 0 else np.zeros_like(x)
        others = [a for a in remaining if a != k]
        gcol = rounded(g[others, k] / root, FRACTION["gcol"], words.get("gcol"))
        zc[:, others] = rounded(zc[:, others] - np.outer(d, gcol), FRACTION["zloop"], words.get("zloop"))
        before = p.diagonal().real.copy()
        p = p - np.outer(p[:, k], p[:, k].conj()) / p[k, k].real
        p = inverse_word(p, words.get("downdate"), exponents)[0]
        for a in others:
            if 2.0 * p[a, a].real < before[a]:
                cap[a] = min(cap[a], lsinr[k])
        remaining.remove(k)
    return demapped(est, lsinr, qam, words), est


def demapped(est, lsinr, qam, words):
    """Max-log LLRs of grid estimates [n, L] with c = 4 LSINR / N in the scale
    word and the LLR in the byte, where those are named."""
    columns = []
    for layer, code in enumerate(qam):
        norm = TABLES[code].norm
        scale = rounded(4.0 * lsinr[layer] / norm, FRACTION["scale"], words.get("scale"))
        columns.append(floatref._max_log(est[:, layer], scale * norm / 4.0, code))
    llr = np.concatenate(columns, axis=1)
    if words.get("byte") is not None:
        llr = np.clip(rounded(llr, FRACTION["byte"], words["byte"]), -BYTE_TOP, BYTE_TOP)
    return llr


def from_coefficients(tr, qam, sic):
    """Estimates in double precision from the model's coefficient set, est_shift
    and z', with exact cancellation. Returns grid estimates [n, L] by layer."""
    s = cplx(tr["S"])
    scalars = tr["scalars"]
    perm = scalars["layer"]
    zc = cplx(tr["z"])[:, perm]
    est = np.zeros(zc.shape, dtype=complex)
    for t, layer in enumerate(perm):
        first = t if sic else 0
        x = zc[:, first:] @ s[t, first:] * 2.0 ** -(int(scalars["est_shift"][t]) + 5)
        est[:, layer] = x
        if sic and not scalars["zero"][t]:
            zc[:, t + 1:] -= np.outer(floatref._slice(x, qam[layer]), s[t + 1:, t]) / 8.0
    return est


def sinr_by_layer(tr):
    lsinr = np.zeros(len(tr["scalars"]["layer"]))
    lsinr[tr["scalars"]["layer"]] = tr["scalars"]["sinr"] / 32.0
    return lsinr


def variants():
    """(name, words) of the mirror on the exact G and z at sigma2', beside
    the fixed rows of examine()."""
    rows = [("double", {}), ("byte", {"byte": 0}), ("model words", MODEL_WORDS)]
    stages = [name for name in FRACTION if name != "byte"]
    rows += [(f"model words, {name} exact", {**MODEL_WORDS, name: None}) for name in stages]
    rows += [(f"byte and {name} only", {"byte": 0, name: 0}) for name in stages]
    rows += [(f"model words, {name} +{bits}", {**MODEL_WORDS, name: bits}) for bits in (2, 4)
             for name in stages + ["byte"]]
    combos = [dict.fromkeys(names, bits) for names in (ENGINE, LOOP, FIXED) for bits in (None, 2, 4)]
    combos += [{"gcol": 2, "zloop": 3}, {"trailing": 4, "gcol": 2, "zloop": 3}, {"byte": None},
               dict.fromkeys(FIXED + ("byte",))]
    for combo in combos:
        widths = {bits: [name for name in combo if combo[name] == bits] for bits in combo.values()}
        label = ", ".join(f"{' '.join(names)} {'exact' if bits is None else f'+{bits}'}"
                          for bits, names in widths.items())
        rows.append((f"model words, {label}", {**MODEL_WORDS, **combo}))
    return rows


def examine(prb, op):
    """Lost confident bits (zero bytes, wrong signs) of the layers outside
    the pair for every variant of one run, and the stage errors."""
    qam = prb["qam"]
    sic = op == "SIC"
    llr, tr = numerics.detect_prb(prb["h"], prb["y"], prb["sigma2"], op, qam, trace=True)
    reference = probe_pairs.reference(prb, op, None)
    edges = np.cumsum([0] + [TABLES[code].qm for code in qam])
    columns = [c for layer in prb["independent"] for c in range(edges[layer], edges[layer + 1])]
    confident = np.abs(reference[:, columns]) >= probe_pairs.CONFIDENT

    k = int(tr["k"])
    exact_g = cplx(tr["G_raw"]) * 2.0 ** -(k + 16)
    exact_z = cplx(tr["z_raw"]) * 2.0 ** -(k + 16)
    stored_g, stored_z = cplx(tr["G"]) * 2.0 ** -16, cplx(tr["z"]) * 2.0 ** -14
    floored = tr["sigma2p"] * 2.0 ** -16
    true = prb["sigma2"] * 2.0 ** -(k + 16)
    lsinr = sinr_by_layer(tr)
    model_p = cplx(tr["P"]) * 2.0 ** (tr["pexp"][:, None] + tr["pexp"][None, :] - 16)

    # the mirror with no word rounded is floatref
    stored = floatref.mmse_sic(None, None, floored, op, qam, words=(stored_g, stored_z))
    again = mirror(stored_g, stored_z, floored, qam, sic, {})[0]
    assert np.allclose(stored["llr"], again, rtol=1e-6, atol=1e-6), "the mirror differs from floatref"

    llrs = {"model": llr.astype(float),
            "stored words, true noise": mirror(stored_g, stored_z, true, qam, sic, {})[0],
            "stored words, true noise, byte": mirror(stored_g, stored_z, true, qam, sic, {"byte": 0})[0],
            "model inverse, rest double, byte": mirror(stored_g, stored_z, floored, qam, sic, {"byte": 0},
                                                       inverse=model_p)[0],
            "model coefficient set, rest double, byte": demapped(from_coefficients(tr, qam, sic), lsinr, qam,
                                                                 {"byte": 0}),
            "model estimates, rest double, byte": demapped(cplx(tr["est"]) / 32.0, lsinr, qam, {"byte": 0})}
    # the weak layers' estimates on the model's order and decisions, against
    # the mirror with no word rounded
    forced = ([st["layer"] for st in tr["stages"]], cplx(tr["dec_stage"]))
    weak = prb["independent"]
    exact = mirror(exact_g, exact_z, floored, qam, sic, {}, forced=forced)[1][:, weak] * 32.0
    errors = {}
    for name, words in variants():
        llrs[name] = mirror(exact_g, exact_z, floored, qam, sic, words)[0]
        est = mirror(exact_g, exact_z, floored, qam, sic, words, forced=forced)[1]
        errors[name] = (float(np.abs(est[:, weak] * 32.0 - exact).sum()), float(np.abs(exact).sum()), exact.size)

    counts = {}
    for name, values in llrs.items():
        lost = probe_pairs.lost_bits(values, reference, columns)
        zero = values[:, columns] == 0
        counts[name] = (int(np.sum(lost & zero)), int(np.sum(lost & ~zero)))

    mae = accuracy.Mae()
    stage_errors(mae, tr, stored_g, stored_z, floored, op, qam, prb["independent"])
    return {"counts": counts, "mae": mae, "errors": errors, "binds": bool(tr["floor_binds"]),
            "confident": int(confident.sum())}


def stage_errors(mae, tr, g, z, sigma2, op, qam, weak):
    """Errors of the weak layers' values against floatref on the same stored
    words and sigma2', with the model's order and decisions."""
    order = [st["layer"] for st in tr["stages"]]
    ref = floatref.mmse_sic(None, None, sigma2, op, qam, order=order, decisions=cplx(tr["dec_stage"]),
                            words=(g, z))
    pexp = tr["pexp"].astype(float)
    unscale = 2.0 ** (16 - pexp[:, None] - pexp[None, :])
    err = cplx(tr["P"])[weak] - ref["P"][weak] * unscale[weak]
    mae.add("P (as Q)", np.abs(err), np.abs(ref["P"][weak] * unscale[weak]))
    alone = factored_inverse(g + sigma2 * np.eye(len(g)), sigma2, 0)
    mae.add("P, A rounded alone", np.abs((alone - ref["P"])[weak] * unscale[weak]),
            np.abs(ref["P"][weak] * unscale[weak]))
    positions = tr["rank"][weak]
    pivots = floatref.ldl(cplx(tr["A"]))[1][positions]
    mae.add("D", tr["d"][positions] - pivots, pivots)
    for st, fst in zip(tr["stages"], ref["stages"]):
        if st["layer"] not in weak:
            continue
        kept = list(st["remaining"])
        before = cplx(st["P_before"])[st["layer"], kept]
        exact = fst["P_before"][st["layer"], kept] * unscale[st["layer"], kept]
        mae.add("P row at its stage", np.abs(before - exact), np.abs(exact))
        sinr = min(fst["sinr"], SINR_TOP) * 32.0
        mae.add("SINR", [st["SINR"] - sinr], [sinr])
        if not st["zero"]:
            lsb = 2.0 ** (st["est_shift"] - 9)
            mae.add("filter row", np.abs(cplx(st["F"])[kept] - fst["filter"][kept] * lsb),
                    np.abs(fst["filter"][kept] * lsb))
    err = cplx(tr["est"])[:, weak] - ref["est"][:, weak] * 32.0
    mae.add("estimate", np.concatenate([err.real.ravel(), err.imag.ravel()]),
            np.concatenate([ref["est"][:, weak].real.ravel(), ref["est"][:, weak].imag.ravel()]) * 32.0)
    edges = np.cumsum([0] + [TABLES[code].qm for code in qam])
    columns = [c for layer in weak for c in range(edges[layer], edges[layer + 1])]
    llr_ref = np.clip(ref["llr"][:, columns] * 4.0, -127, 127)
    mae.add("LLR", tr["llr"][:, columns].astype(float) - llr_ref, llr_ref)


def chunk(family, config, noisy, count):
    start = time.process_time()
    rows = []
    for index in range(count):
        prb = probe_pairs.draw(family, config, noisy, index)
        if prb["spread"] is None or prb["spread"] > probe_pairs.NARROW_DB:
            continue
        for op in OPS:
            rows.append({"family": family, "op": op, **examine(prb, op)})
    return rows, time.process_time() - start


def report(rows):
    names = list(rows[0]["counts"])
    groups = [(f"{family} {op}", [r for r in rows if r["family"] == family and r["op"] == op])
              for family in FAMILIES for op in OPS]
    header = "".join(f"{label:>16}{'zero':>6}{'sign':>6}" for label, _ in groups)
    header += "".join(f"{'MAE ' + op:>10}" for op in OPS)
    print(f"\n{'variant':<52}{header}")
    for name in names:
        line = f"{name:<52}"
        for _, picked in groups:
            losing = sum(sum(r["counts"][name]) > 0 for r in picked)
            zero = sum(r["counts"][name][0] for r in picked)
            sign = sum(r["counts"][name][1] for r in picked)
            line += f"{losing:>16}{zero:>6}{sign:>6}"
        if name in rows[0]["errors"]:
            for op in OPS:
                parts = [r["errors"][name] for r in rows if r["op"] == op]
                line += f"{sum(p[0] for p in parts) / sum(p[2] for p in parts):>10.3f}"
        print(line)
    for op in OPS:
        picked = [r for r in rows if r["op"] == op]
        mae = accuracy.Mae()
        for r in picked:
            for name, row in r["mae"].rows.items():
                kept = mae.rows.setdefault(name, [0.0, 0.0, 0, 0.0])
                kept[:3] = [a + b for a, b in zip(kept[:3], row[:3])]
                kept[3] = max(kept[3], row[3])
        print(f"\nStage errors of the weak layers, {op}, against floatref on the stored words and sigma2'")
        print(mae.table())


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--prbs", type=int, default=40, help="draws per family, size and noise, as make probe-pairs")
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    args = parser.parse_args(argv)
    start = time.time()
    tasks = [(chunk, (family, config, noisy, args.prbs)) for family in FAMILIES
             for config in range(len(probe_pairs.CONFIGS)) for noisy in probe_pairs.NOISE]
    done = accuracy.parallel(accuracy.run_named, tasks, args.jobs)
    rows = [row for part, _ in done for row in part]
    print(f"Weak layers of the families {', '.join(FAMILIES)} of make probe-pairs (seed {probe_pairs.SEED}, "
          f"{args.prbs} draws per family, size and noise, spread up to {probe_pairs.NARROW_DB:g} dB): "
          f"{len(rows)} runs, the floor binding in {sum(r['binds'] for r in rows)}, "
          f"{sum(r['confident'] for r in rows)} confident floatref bits")
    print("Each row gives the runs that lose a confident bit of a layer outside the pair, and the bits lost as "
          "zero bytes and as wrong signs. The rows 'model inverse', 'model coefficient set' and 'model "
          "estimates' take the model's values up to that point and double precision after it, with the LLR in "
          "the byte. The rows from 'double' on run MMSE-SIC in double precision on the exact G and z at "
          "sigma2', with the words named rounded to their format ('model words': every word of the numerics, "
          "'exact' leaving one out, '+b' widening one by b fraction bits). MAE: the weak layers' estimates "
          "against 'double' on the model's order and decisions, in 2^-5 grid units.")
    report(rows)
    print(f"\nrun time {time.time() - start:.0f} s, CPU time of the workers {sum(cpu for _, cpu in done):.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
