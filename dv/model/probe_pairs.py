#!/usr/bin/env python3
"""Users in one direction: the bit-accurate model's decisions against floatref."""

import argparse
import os
import sys
import time
from collections import Counter

# One core per worker, as in accuracy.py
for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
from gsic_model import floatref, numerics, priors  # noqa: E402
from gsic_model.constellation import TABLES  # noqa: E402
from gsic_model.random_jobs import DIRECTION_FAMILIES, direction_prb  # noqa: E402

SEED = 4040
CONFIGS = ((16, 4), (32, 8), (64, 16))
NOISE = (False, True)
# The op runs of every draw, SOFT with all-zero, perfect and partial priors
RUNS = (("SIC", None), ("MMSE", None), ("SOFT", "zero"), ("SOFT", "perfect"), ("SOFT", "partial"))
PARTIAL_INFO = (0.2, 0.9)
# rnd(sigma2, k) is drawn log-uniformly from this range, and the full_scale
# family steps through the three values at the sigma2' floor
TARGET_BITS = (-4.0, 5.0)
FLOOR_TARGETS = (15, 16, 17)
NARROW_DB = 26.0
# A floatref bit is confident when its LLR has at least this magnitude in
# natural-log units (a posterior error probability below 12 %).
CONFIDENT = 2.0
# A clamped pivot counts when its exact value on the stored A is above this
# many sigma2'
FAR_ABOVE = 4.0
SHOWN = 6


def cplx(a):
    return a[..., 0].astype(float) + 1j * a[..., 1].astype(float)


def draw(family, config, noisy, index):
    """One PRB of the family at CONFIGS[config], every odd index wide, with
    the prior codes of the three SOFT runs."""
    rng = np.random.default_rng([SEED, DIRECTION_FAMILIES.index(family), config, int(noisy), index])
    ant, layers = CONFIGS[config]
    if family == "full_scale":
        target = FLOOR_TARGETS[index // 2 % len(FLOOR_TARGETS)]
    else:
        target = 2.0 ** rng.uniform(*TARGET_BITS)
    prb = direction_prb(rng, ant, [0] * layers, family, wide=bool(index % 2), target=target, noise=noisy)
    signs = 1.0 - 2.0 * prb["bits"]
    information = rng.uniform(*PARTIAL_INFO)
    prb["codes"] = {"zero": np.zeros_like(prb["bits"]),
                    "perfect": priors.quantize(np.inf * signs),
                    "partial": priors.quantize(priors.gaussian_priors(prb["bits"], information, rng))}
    prb["information"] = information
    prb["name"] = f"{family}:{ant}x{layers}:{'noise' if noisy else 'clean'}:{index}"
    return prb


def reference(prb, op, codes, words=None):
    """floatref's LLRs at the descriptor's sigma2, or with words on the
    model's stored G', z', sigma2' (and loads in SOFT)."""
    h, y, qam = cplx(prb["h"]) / 32768.0, cplx(prb["y"]) / 32768.0, prb["qam"]
    sigma2 = prb["sigma2"] * 2.0 ** -30
    if op != "SOFT":
        if words is None:
            return floatref.mmse_sic(h, y, sigma2, op, qam)["llr"]
        return floatref.mmse_sic(None, None, words["sigma2p"] * 2.0 ** -16, op, qam,
                                 words=(cplx(words["G"]) * 2.0 ** -16, cplx(words["z"]) * 2.0 ** -14))["llr"]
    natural = priors.dequantize(codes)
    if words is None:
        return floatref.pic_pass(h, y, sigma2, qam, natural)["llr"]
    xbar, v = floatref.layer_moments(natural, qam)
    vbar = floatref.prb_variance(v)
    return floatref.pic_filter(cplx(words["G"]) * 2.0 ** -16, cplx(words["z"]) * 2.0 ** -14,
                               words["sigma2p"] * 2.0 ** -16, words["lamp"] * 2.0 ** -16, xbar, v, vbar,
                               qam)["llr"]


def lost_bits(model, ref, columns):
    """Confident floatref bits of the columns whose model byte has another
    sign or is zero."""
    model, ref = np.asarray(model)[:, columns], ref[:, columns]
    agree = ((model > 0) & (ref > 0)) | ((model < 0) & (ref < 0))
    return (np.abs(ref) >= CONFIDENT) & ~agree


def examine(prb, op, prior):
    """One run of the model on a draw against floatref, on the layers
    outside the groups."""
    codes = prb["codes"][prior] if op == "SOFT" else None
    soft = dict(priors=codes, prior_exp=0) if op == "SOFT" else {}
    qam = prb["qam"]
    edges = np.cumsum([0] + [TABLES[code].qm for code in qam])
    columns = [c for layer in prb["independent"] for c in range(edges[layer], edges[layer + 1])]
    row = {"op": op, "prior": prior, "error": None}
    try:
        llr, tr = numerics.detect_prb(prb["h"], prb["y"], prb["sigma2"], op, qam, trace=True, **soft)
    except AssertionError as error:
        row["error"] = f"model assertion: {error}"
        return row
    ref = reference(prb, op, codes)
    lost = lost_bits(llr, ref, columns)
    row["lost_zero"] = int(np.sum(lost & (llr[:, columns] == 0)))
    exact = floatref.ldl(cplx(tr["A"]))[1]
    clamped = (tr["d"] == tr["sigma2p"]) & (exact > FAR_ABOVE * tr["sigma2p"])
    definite = bool(np.all(exact > 0))
    row.update({"bits": len(columns) * llr.shape[0], "confident": int(np.sum(np.abs(ref[:, columns]) >= CONFIDENT)),
                "lost": int(lost.sum()), "zero": int(np.sum(llr[:, columns] == 0)),
                "clamped": [int(layer) for layer in np.nonzero(clamped)[0]],
                "definite": definite, "ratio": float(np.min(tr["d"] / exact)) if definite else None,
                "s": int(tr["pexp"].max()), "ew": int(tr["wexp"].max()),
                "k": int(tr["k"]), "shifted": numerics.rnd(prb["sigma2"], int(tr["k"])), "sigma2p": int(tr["sigma2p"]),
                "order": [int(x) for x in tr["order"]], "d": [int(x) for x in tr["d"]],
                "exact": [float(x) for x in exact]})
    if row["lost"]:
        owners = np.searchsorted(edges, np.asarray(columns), side="right") - 1
        where = np.argwhere(lost)
        re_index, column = (int(x) for x in where[0])
        bit = columns[column]
        row["layers"] = dict(sorted(Counter(int(owners[c]) for c in where[:, 1]).items()))
        row["first"] = (re_index, int(owners[column]), bit - int(edges[owners[column]]), int(llr[re_index, bit]),
                        float(ref[re_index, bit]))
        stored = reference(prb, op, codes, tr)
        row["stored"] = int(lost_bits(stored, ref, columns).sum())
        with floor_of_one():
            again = numerics.detect_prb(prb["h"], prb["y"], prb["sigma2"], op, qam, **soft)[0]
        row["floor_one"] = int(lost_bits(again, ref, columns).sum())
    return row


class floor_of_one:
    """The model with every sigma2' floor at one LSB, for the column floor 1."""

    names = [name for name in ("SIGMA2_MIN", "SIGMA2_MIN_SOFT") if hasattr(numerics, name)]

    def __enter__(self):
        self.kept = {name: getattr(numerics, name) for name in self.names}
        for name in self.names:
            setattr(numerics, name, 1)

    def __exit__(self, *exc):
        for name, value in self.kept.items():
            setattr(numerics, name, value)
        return False


def chunk(family, config, noisy, first, count):
    out = []
    for index in range(first, first + count):
        prb = draw(family, config, noisy, index)
        rows = [examine(prb, op, prior) for op, prior in RUNS]
        out.append({"name": prb["name"], "family": family, "spread": prb["spread"], "sigma2": prb["sigma2"],
                    "groups": prb["groups"], "independent": prb["independent"], "qam": prb["qam"],
                    "peak": prb["peak"], "information": prb["information"], "noisy": noisy, "rows": rows})
    return out


def run_label(op, prior):
    return op if prior is None else f"SOFT {prior}"


def describe_groups(groups):
    parts = []
    for strong, derived in groups:
        if not derived:
            parts.append(f"no group (strong {strong})")
            continue
        for layer, source, kind, amount in derived:
            if kind == "shift":
                parts.append(f"{layer} = {source} >> {amount}")
            elif kind == "gain":
                parts.append(f"{layer} = {source} x {amount:.4f}")
            else:
                parts.append(f"{layer} = {source} x {amount[0]:.4f} + own {20 * np.log10(amount[1]):.0f} dB")
        parts[-1] += f" (strong {strong})"
    return ", ".join(parts)


def failure_line(prb, row):
    layers = ", ".join(f"{layer}: {count}" for layer, count in row["layers"].items())
    re_index, layer, bit, byte, ref = row["first"]
    clamped = ", ".join(f"{row['order'][t]} at {row['d'][t]} (exact {row['exact'][t]:.1f})" for t in row["clamped"])
    spread = "-" if prb["spread"] is None else f"{prb['spread']:.1f} dB"
    ratio = f"{row['ratio']:.3f}" if row["definite"] else "none (the stored A is not positive definite)"
    return (f"{prb['name']} {run_label(row['op'], row['prior'])}: qam {prb['qam']}, sigma2 {prb['sigma2']}, "
            f"k {row['k']}, rnd(sigma2, k) {row['shifted']}, sigma2' {row['sigma2p']}, spread {spread}, "
            f"{describe_groups(prb['groups'])}; {row['lost']} of {row['confident']} confident bits lost (by layer "
            f"{layers}), first at RE {re_index} layer {layer} bit {bit}: byte {byte} against floatref {ref:+.2f}; "
            f"floatref on the stored words loses {row['stored']} and the model at a floor of one LSB "
            f"{row['floor_one']}; clamped pivots: {clamped or 'none'}; least pivot ratio {ratio}, largest s "
            f"{row['s']} and ew {row['ew']}")


def family_report(family, prbs):
    """One table per family, rows by run and noise, columns by spread."""
    print(f"\nFamily {family}")
    print(f"{'run':<14}{'noise':<7}"
          f"{'PRBs':>6}{'lose':>6}{'stored':>7}{'floor 1':>8}{'bits lost':>16}{'as 0':>6}{'zero':>7}{'clamped':>8}"
          f"{'indef':>6}{'ratio':>7}{'s/ew':>7}"
          f"{'PRBs':>8}{'lose':>6}{'bits lost':>16}{'zero':>7}{'clamped':>8}")
    print(f"{'':<21}{'--- spread up to 26 dB ':-<84}  {'--- wider ':-<43}")
    failures, errors = [], []
    for number, (op, prior) in enumerate(RUNS):
        for noisy in NOISE:
            cells = []
            for narrow in (True, False):
                picked = [(p, p["rows"][number]) for p in prbs if p["noisy"] == noisy
                          and p["spread"] is not None and (p["spread"] <= NARROW_DB) == narrow]
                errors += [(p, r) for p, r in picked if r["error"]]
                done = [(p, r) for p, r in picked if not r["error"]]
                losing = [(p, r) for p, r in done if r["lost"]]
                if narrow:
                    failures += losing
                rows = [r for _, r in done]
                lost = sum(r["lost"] for r in rows)
                lost_zero = sum(r["lost_zero"] for r in rows)
                confident = sum(r["confident"] for r in rows)
                zero = sum(r["zero"] for r in rows)
                clamped = sum(bool(r["clamped"]) for r in rows)
                indefinite = sum(not r["definite"] for r in rows)
                ratios = [r["ratio"] for r in rows if r["definite"]]
                ratio = f"{min(ratios):.2f}" if ratios else "-"
                top = f"{max(r['s'] for r in rows)}/{max(r['ew'] for r in rows)}" if rows else "-"
                cells.append((len(picked), len(losing), sum(r["stored"] > 0 for _, r in losing),
                              sum(r["floor_one"] == 0 for _, r in losing), lost, confident, zero, clamped,
                              indefinite, ratio, top, lost_zero))
            (n, lose, stored, floor, lost, confident, zero, clamped, indefinite, ratio, top, lost_zero), wide = cells
            print(f"{run_label(op, prior):<14}{'sigma2' if noisy else 'none':<7}"
                  f"{n:>6}{lose:>6}{stored:>7}{floor:>8}{lost:>7} /{confident:>7}{lost_zero:>6}{zero:>7}{clamped:>8}"
                  f"{indefinite:>6}{ratio:>7}{top:>7}"
                  f"{wide[0]:>8}{wide[1]:>6}{wide[4]:>7} /{wide[5]:>7}{wide[6]:>7}{wide[7]:>8}")
    return failures, errors


def show(name):
    family, size, noise, index = name.split(":")
    ant, layers = (int(x) for x in size.split("x"))
    prb = draw(family, CONFIGS.index((ant, layers)), noise == "noise", int(index))
    print(f"{prb['name']}: sigma2 {prb['sigma2']}, qam {prb['qam']}, spread {prb['spread']:.1f} dB, "
          f"peak channel code {prb['peak']}, groups {describe_groups(prb['groups'])}, independent layers "
          f"{prb['independent']}, partial priors at I_A {prb['information']:.2f}")
    for op, prior in RUNS:
        row = examine(prb, op, prior)
        if row["error"]:
            print(f"  {run_label(op, prior)}: {row['error']}")
            continue
        print(f"  {run_label(op, prior)}: k {row['k']}, rnd(sigma2, k) {row['shifted']}, sigma2' {row['sigma2p']}, "
              f"{row['lost']} of {row['confident']} confident bits lost, {row['zero']} zero bytes, s/ew "
              f"{row['s']}/{row['ew']}")
        print(f"    d      {' '.join(str(x) for x in row['d'])}")
        print(f"    exact  {' '.join(f'{x:.1f}' for x in row['exact'])}")
        if row["lost"]:
            print("    " + failure_line(prb, row))
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--prbs", type=int, default=40, help="draws per family, size and noise")
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    parser.add_argument("--families", default=" ".join(DIRECTION_FAMILIES), help="families to run")
    parser.add_argument("--show", metavar="FAMILY:ANTxLAYERS:clean|noise:INDEX", help="every run of one draw")
    args = parser.parse_args(argv)
    if args.show:
        return show(args.show)
    start = time.time()
    families = args.families.split()
    tasks = [(chunk, (family, config, noisy, 0, args.prbs))
             for family in families for config in range(len(CONFIGS)) for noisy in NOISE]
    done = accuracy.parallel(accuracy.run_named, tasks, args.jobs)
    by_family = {family: [] for family in families}
    for (_, (family, *_rest)), prbs in zip(tasks, done):
        by_family[family] += prbs

    print(f"Users in one direction against floatref: {args.prbs} draws per family, size "
          f"({', '.join(f'{a}x{l}' for a, l in CONFIGS)}) and noise (none, or of variance sigma2), seed {SEED}")
    print(f"Each draw runs {', '.join(run_label(*r) for r in RUNS)}. rnd(sigma2, k) is drawn from "
          f"2^{TARGET_BITS[0]:g} to 2^{TARGET_BITS[1]:g} (full_scale: {FLOOR_TARGETS} in turn).")
    print(f"lose: PRBs with a confident floatref bit (|LLR| >= {CONFIDENT:g}) of a layer outside the groups that the "
          "model gives another sign or a zero byte; stored: of those, PRBs that floatref on the model's stored "
          "G', z' and sigma2' loses too; floor 1: of those, PRBs that the model keeps with every sigma2' floor at "
          "one LSB; bits lost / confident bits; as 0: lost bits whose byte is zero; zero: zero LLR bytes of those "
          "layers; clamped: PRBs with a pivot "
          f"at sigma2' whose exact value on the stored A is above {FAR_ABOVE:g} sigma2'; indef: PRBs whose stored "
          "A is not positive definite; ratio: the least pivot over its exact value; s/ew: the largest layer and "
          "row exponents")
    failures, errors = [], []
    for family in families:
        found, broken = family_report(family, by_family[family])
        failures += found
        errors += broken
    print(f"\nrun time {time.time() - start:.0f} s")
    for prb, row in errors:
        print(f"FAIL {prb['name']} {run_label(row['op'], row['prior'])}: {row['error']}")
    shown = Counter()
    for prb, row in failures:
        shown[prb["family"]] += 1
        if shown[prb["family"]] <= SHOWN:
            print("FAIL " + failure_line(prb, row))
    for family, count in shown.items():
        if count > SHOWN:
            print(f"FAIL {family}: {count - SHOWN} more runs lose independent decisions")
    if failures or errors:
        print(f"FAIL: {len(failures)} runs of spread up to {NARROW_DB:g} dB lose independent decisions, "
              f"{len(errors)} runs stopped on a model assertion")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
