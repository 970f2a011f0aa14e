#!/usr/bin/env python3
"""The inverse engine's factorization order and the sigma2' floor: decisions, pivots and accuracy."""

import argparse
import contextlib
import os
import sys
import time

# One core per worker, as in accuracy.py
for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402
from scipy.linalg import hadamard  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
import accuracy_soft  # noqa: E402
import copies_study  # noqa: E402
import probe_pairs  # noqa: E402
from gsic_model import numerics, priors  # noqa: E402
from gsic_model.constellation import TABLES  # noqa: E402
from gsic_model.random_jobs import DIRECTION_FAMILIES  # noqa: E402

SEED = 4041
FLOORS = (1, 2, 4, 8, 16)
NARROW_DB = 26.0
FAR_ABOVE = 4.0
# Families whose weak high-order layers lose decisions to word lengths at
# every floor and order, reported apart from the choice of the floor
QAM_FAMILIES = ("qam", "qam_alone")

# Engine variants: the order of the factorization and the sigma2' floor
MAIN = copies_study.variant("index, floor 16", order="index")
INDEX_ONE = copies_study.variant("index, floor 1", floor=1, order="index")
STATIC = {floor: copies_study.variant(f"static, floor {floor}", floor=floor, order="static") for floor in FLOORS}


def pivoting(floor):
    return copies_study.variant(f"pivoting, floor {floor}", floor=floor, order="dynamic")


FIRST = (MAIN, INDEX_ONE) + tuple(STATIC.values())
CORNER_VARIANTS = (tuple(copies_study.variant(f"index, floor {floor}", floor=floor, order="index")
                         for floor in FLOORS)
                   + tuple(STATIC.values()) + tuple(pivoting(floor) for floor in FLOORS))

# The runs of a draw. SOFT with all-zero priors is the MMSE op bit for bit,
# which the first draw of every chunk checks.
PROBE_RUNS = (("SIC", None), ("MMSE", None), ("SOFT", "perfect"), ("SOFT", "partial"))
PROBE_CHUNK = 10

# Families of copies_study.py: PRBs at --scale 1 and the runs of each
COPIES = {
    "hard": (240, (("SIC", None), ("MMSE", None), ("SOFT", "perfect"), ("SOFT", "partial"))),
    "close": (160, (("SIC", None),)),
    "mixed": (120, (("SIC", None),)),
    "family": (240, (("SIC", None), ("MMSE", None))),
    "pairs": (400, (("SIC", None),)),
}
COPIES_CHUNK = 20
PARTIAL_INFO = probe_pairs.PARTIAL_INFO

# Equivariance under a permutation of the layers, on Rayleigh PRBs
PERMUTED_PRBS = 24


def label(op, prior):
    return op if prior is None else f"SOFT {prior}"


@contextlib.contextmanager
def engine(v, watch=None):
    """The engine of variant v. watch, a dict, keeps the least sigma2' the
    engine saw, so that a run can show that no floor up to 16 binds."""
    with copies_study.engine_variant(v):
        inner = numerics.ldl_inverse

        def watched(gfull, sigma2p, trace, lamp=None, order=None):
            if watch is not None:
                watch["sigma2p"] = min(watch.get("sigma2p", 1 << 30), int(sigma2p))
            return inner(gfull, sigma2p, trace, lamp, order)

        numerics.ldl_inverse = watched
        try:
            yield
        finally:
            numerics.ldl_inverse = inner


# One draw under every variant

def bit_columns(qam, layers):
    edges = np.cumsum([0] + [TABLES[code].qm for code in qam])
    return [c for layer in layers for c in range(edges[layer], edges[layer + 1])]


def examine(prb, runs, variants, confident):
    """Per run and variant: the confident floatref bits of the independent
    layers that the model gives another sign or a zero byte, their zero
    bytes, clamped pivots and the least pivot over its exact value."""
    qam = prb["qam"]
    columns = bit_columns(qam, prb["independent"])
    rows = {}
    for op, prior in runs:
        codes = prb["codes"][prior] if op == "SOFT" else None
        soft = dict(priors=codes, prior_exp=0) if op == "SOFT" else {}
        ref = probe_pairs.reference(prb, op, codes)[:, columns]
        sure = np.abs(ref) >= confident
        for v in variants:
            with engine(v):
                llr, tr = numerics.detect_prb(prb["h"], prb["y"], prb["sigma2"], op, qam, trace=True, **soft)
            llr = np.asarray(llr)[:, columns]
            agree = ((llr > 0) & (ref > 0)) | ((llr < 0) & (ref < 0))
            lost = sure & ~agree
            exact, pivots, floor = tr["exact_d"], tr["pivots"], tr["sigma2p"]
            far = exact > FAR_ABOVE * floor
            stored = 0
            if lost.any():
                again = probe_pairs.reference(prb, op, codes, tr)[:, columns]
                stored = int(np.sum(sure & ~(((again > 0) & (ref > 0)) | ((again < 0) & (ref < 0)))))
            rows[label(op, prior), v["name"]] = {
                "lost": int(lost.sum()), "stored": stored, "confident": int(sure.sum()), "zero": int(np.sum(llr == 0)),
                "lost_zero": int(np.sum(lost & (llr == 0))),
                "clamped": bool(np.all(exact > 0) and np.any((pivots == floor) & far)),
                "ratio": float((pivots[far] / exact[far]).min()) if np.any(far) else 1.0,
                "definite": bool(np.all(exact > 0)), "s": int(tr["pexp"].max()), "ew": int(tr["wexp"].max()),
                "binds": bool(tr["floor_binds"]), "order": [int(x) for x in tr["order"]]}
    return rows


def soft_zero_is_mmse(prb, variants):
    """SOFT with all-zero priors gives the MMSE op's bytes under each variant."""
    codes = np.zeros_like(prb["codes"]["perfect"])
    same = True
    for v in variants:
        with engine(v):
            mmse = numerics.detect_prb(prb["h"], prb["y"], prb["sigma2"], "MMSE", prb["qam"])[0]
            soft = numerics.detect_prb(prb["h"], prb["y"], prb["sigma2"], "SOFT", prb["qam"], priors=codes)[0]
        same &= bool(np.array_equal(mmse, soft))
    return same


def probe_chunk(family, config, noisy, first, count, variants):
    """Draws of make probe-pairs with a power spread up to 26 dB (its even
    indices)."""
    out = []
    for index in range(2 * first, 2 * (first + count), 2):
        prb = probe_pairs.draw(family, config, noisy, index)
        rows = examine(prb, PROBE_RUNS, variants, probe_pairs.CONFIDENT)
        check = soft_zero_is_mmse(prb, variants) if index == 2 * first else True
        out.append({"family": family, "narrow": prb["spread"] <= NARROW_DB, "rows": rows, "soft_zero": check,
                    "name": prb["name"]})
    return out


def with_priors(draw, family, index):
    """A draw of copies_study.py as a PRB of probe_pairs.py, with the
    priors of its SOFT runs."""
    rng = np.random.default_rng([SEED, sum(map(ord, family)), index])
    h, bits = draw["h"], draw["bits"].reshape(draw["bits"].shape[0], -1)
    layers = h.shape[1]
    free = [layer for layer in range(layers) if layer not in draw["tied"]]
    power = np.sum(h.astype(float) ** 2, axis=(0, 2))
    spread = draw.get("spread")
    if spread is None:
        spread = 10.0 * np.log10(power.max() / max(power[free].min(), 1.0))
    signs = 1.0 - 2.0 * bits
    information = rng.uniform(*PARTIAL_INFO)
    codes = {"perfect": priors.quantize(np.inf * signs),
             "partial": priors.quantize(priors.gaussian_priors(bits, information, rng))}
    return {"h": h, "y": draw["y"], "sigma2": draw["sigma2"], "qam": [0] * layers, "independent": free,
            "codes": codes, "spread": spread, "name": f"{family}:{index}"}


def copies_chunk(family, first, count, variants):
    out = []
    for index in range(first, first + count):
        prb = with_priors(copies_study.family_draw(family, index), family, index)
        rows = examine(prb, COPIES[family][1], variants, copies_study.CONFIDENT)
        out.append({"family": family, "narrow": prb["spread"] <= NARROW_DB, "rows": rows, "soft_zero": True,
                    "name": prb["name"]})
    return out


# Accuracy points of make accuracy under a variant

def sic_sweep_task(v, config, snr, stream):
    watch = {}
    with engine(v, watch):
        r = accuracy.run_point(accuracy.CONFIGS[config], snr, accuracy.CONFIGS[config]["prbs"], stream)
    return {name: r[name] for name in ("fixed", "float", "agree", "bits")} | {"sigma2p": watch["sigma2p"]}


def sic_agree_task(v, config, snr):
    watch = {}
    with engine(v, watch):
        r = accuracy.run_point(accuracy.CONFIGS[config], snr, accuracy.CONFIGS[config]["agree_prbs"], 1000)
    return {name: r[name] for name in ("fixed", "float", "agree", "bits")} | {"sigma2p": watch["sigma2p"]}


def corner_task(v):
    out = []
    for case in accuracy.corner_cases():
        with engine(v):
            ok, near, agree, pinned, _ = accuracy.run_corner(*case)
        out.append({"name": case[0], "ok": ok, "near": near, "agree": agree, "pinned": pinned})
    return out


def soft_task(v, function, task):
    """A worker task of accuracy_soft.py under variant v, with the least
    sigma2' it saw appended."""
    watch = {}
    with engine(v, watch):
        result = function(*task)
    return result + (watch.get("sigma2p"),)


# Bit-exact properties of the order

def tie_channels():
    """Channels whose every SINR ties exactly: orthogonal equal-power
    channels (the case generator's tie channel, at 4 layers in two powers
    and at 16), disjoint antennas, and all-zero channels."""
    amplitude = 0.25
    disjoint = np.zeros((64, 8), complex)
    for layer in range(8):
        disjoint[8 * layer:8 * layer + 8, layer] = 0.1 + 0.05j
    return [("orthogonal, two powers, 4 layers",
             hadamard(64)[:, 1:5] * amplitude * np.array([1.0, 2.0, 1.0, 2.0])[None, :] / 2.0, 1),
            ("orthogonal, 16 layers", hadamard(64)[:, 1:17] * amplitude / 4.0, 0),
            ("disjoint antennas, 8 layers", disjoint, 0),
            ("all-zero, 16 layers", np.zeros((64, 16), complex), 1)]


def same_run(v, w, h, y, code, op, qam):
    with engine(v):
        one, first = numerics.detect_prb(h, y, code, op, qam, trace=True)
    with engine(w):
        two, second = numerics.detect_prb(h, y, code, op, qam, trace=True)
    p_first = first["stages"][0]["P_before"], first["pexp"]
    p_second = second["stages"][0]["P_before"], second["pexp"]
    return (bool(np.array_equal(one, two)), all(np.array_equal(a, b) for a, b in zip(p_first, p_second)),
            list(first["scalars"]["layer"]) == list(second["scalars"]["layer"]), list(second["order"]))


def properties_task(variants):
    """Ties, identical channels and equivariance under a permutation of the
    layers, each variant against the index order at its floor."""
    rng = np.random.default_rng([SEED, 7])
    out = {"ties": [], "corners": [], "permuted": {}}
    plain = numerics.detect_prb
    for v in variants:
        base = copies_study.variant("index", floor=v["floor"], order="index")
        if v["order"] == "index":
            base = None
        for name, h, qam in tie_channels() if base else ():
            y = accuracy.to_codes(rng.standard_normal((12, 64)) * 0.05 + 1j * rng.standard_normal((12, 64)) * 0.05)
            hq = accuracy.to_codes(h)
            for op in ("SIC", "MMSE"):
                same, p_same, order_same, factor = same_run(base, v, hq, y, 1 << 14, op, [qam] * h.shape[1])
                out["ties"].append((v["name"], name, op, same, p_same, order_same, factor))
        for case in accuracy.corner_cases() if base else ():
            name, h, qam, sigma2_rel, amp, _ = case
            y = accuracy.to_codes(rng.standard_normal((12, 64)) * amp * 0.5)
            code = accuracy.sigma2_code(sigma2_rel * amp * amp)
            same, p_same, order_same, _ = same_run(base, v, accuracy.to_codes(h), y, code, "SIC", qam)
            out["corners"].append((v["name"], name, same, p_same, order_same))
        held = [0, 0]
        for index in range(PERMUTED_PRBS):
            h, y, sigma2, _ = accuracy.draw_prb(rng, 64, 8, 1, 10.0, n_re=12)
            hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
            perm = rng.permutation(8)
            with engine(v):
                llr, first = plain(hq, yq, code, "SIC", [1] * 8, trace=True)
                again, second = plain(hq[:, perm], yq, code, "SIC", [1] * 8, trace=True)
            q, q_again = first["stages"][0]["P_before"], second["stages"][0]["P_before"]
            held[0] += bool(np.array_equal(q[np.ix_(perm, perm)], q_again)
                            and np.array_equal(first["pexp"][perm], second["pexp"]))
            held[1] += bool(np.array_equal(llr.reshape(12, 8, 4)[:, perm], again.reshape(12, 8, 4)))
        out["permuted"][v["name"]] = held
    # the static order at the floor of 16 is the model itself
    draw = copies_study.family_draw("hard", 0)
    args = draw["h"], draw["y"], draw["sigma2"], "SIC", [0] * draw["h"].shape[1]
    with engine(STATIC[16]):
        out["main_is_model"] = bool(np.array_equal(plain(*args)[0], numerics.detect_prb(*args)[0]))
    return out


# Reports

def clean(results, name):
    rows = [row for r in results if r["narrow"] for key, row in r["rows"].items() if key[1] == name]
    return not any(row["lost"] or row["clamped"] for row in rows)


def clean_apart_from_qam(families, name):
    return all(clean(results, name) for family, results in families.items() if family not in QAM_FAMILIES)


def family_table(family, results, variants):
    labels = [label(*run) for run in PROBE_RUNS]
    runs = sorted({key[0] for r in results for key in r["rows"]}, key=labels.index)
    narrow = [r for r in results if r["narrow"]]
    wide = len(results) - len(narrow)
    print(f"\n{family}: {len(narrow)} PRBs of spread up to {NARROW_DB:.0f} dB"
          + (f" ({wide} wider ones apart)" if wide else ""))
    print(f"  {'':<20}" + "".join(f"{run:>26}" for run in runs))
    print(f"  {'variant':<20}" + "".join(f"{'lose(stored)/bits/zero':>26}" for run in runs)
          + f"{'clamped':>9}{'indef':>7}{'ratio':>8}{'s/ew':>7}{'binds':>7}")
    for v in variants:
        cells = ""
        for run in runs:
            rows = [r["rows"][run, v["name"]] for r in narrow]
            cells += (f"{sum(row['lost'] > 0 for row in rows):>8}({sum(row['stored'] > 0 for row in rows):>2})"
                      f"/{sum(row['lost'] for row in rows):>5}/{sum(row['zero'] for row in rows):>7}")
        print(f"  {v['name']:<20}{cells}{pivot_cells(narrow, v['name'])}")
    if wide:
        print(f"  wider spreads: PRBs that lose per run, then as above")
        for v in variants:
            rows = [r for r in results if not r["narrow"]]
            cells = "".join(f"{sum(r['rows'][run, v['name']]['lost'] > 0 for r in rows):>26}" for run in runs)
            print(f"  {v['name']:<20}{cells}{pivot_cells(rows, v['name'])}")


def pivot_cells(results, name):
    """Clamped runs, runs whose stored A is not positive definite, the least
    pivot ratio, the largest s and ew, and the runs where the floor binds."""
    rows = [row for r in results for key, row in r["rows"].items() if key[1] == name]
    ratios = [row["ratio"] for row in rows if row["definite"]]
    ratio = f"{min(ratios):.3f}" if ratios else "-"
    top = f"{max(row['s'] for row in rows)}/{max(row['ew'] for row in rows)}" if rows else "-"
    return (f"{sum(row['clamped'] for row in rows):>9}{sum(not row['definite'] for row in rows):>7}{ratio:>8}{top:>7}"
            f"{sum(row['binds'] for row in rows):>7}")


def summary_table(families, variants):
    print(f"\nAll families, spread up to {NARROW_DB:.0f} dB: PRBs that lose a decision per run (in parentheses "
          "those where floatref on the model's stored G', z', sigma2' and loads loses too), zero bytes of the "
          "independent layers, clamped runs, least pivot ratio, the qam families' PRBs that lose in SIC or MMSE, "
          "and whether every family is clean, and every family but the qam ones")
    runs = [label(*run) for run in PROBE_RUNS]
    print(f"  {'variant':<20}" + "".join(f"{run + ' lose':>15}{'zero':>8}" for run in runs)
          + f"{'clamped':>9}{'ratio':>8}{'qam SIC/MMSE':>14}{'clean':>7}{'but qam':>9}")
    for v in variants:
        name = v["name"]
        narrow = [r for results in families.values() for r in results if r["narrow"]]
        cells = ""
        for run in runs:
            rows = [r["rows"][run, name] for r in narrow if (run, name) in r["rows"]]
            cells += (f"{sum(row['lost'] > 0 for row in rows):>11}({sum(row['stored'] > 0 for row in rows):>2})"
                      f"{sum(row['zero'] for row in rows):>8}")
        rows = [row for r in narrow for key, row in r["rows"].items() if key[1] == name]
        qam = [r for r in narrow if r["family"] in ("qam", "qam_alone")]
        losing = sum(any(r["rows"][run, name]["lost"] for run in ("SIC", "MMSE")) for r in qam)
        every = all(clean(results, name) for results in families.values())
        ratios = [row["ratio"] for row in rows if row["definite"]]
        print(f"  {name:<20}{cells}{sum(row['clamped'] for row in rows):>9}"
              f"{(f'{min(ratios):.3f}' if ratios else '-'):>8}{f'{losing} of {len(qam)}':>14}"
              f"{'yes' if every else 'no':>7}{'yes' if clean_apart_from_qam(families, name) else 'no':>9}")


def sic_accuracy_report(sweeps, agrees, corners):
    print("\nThe SIC op of make accuracy (accuracy.py) under each variant: gap at BER 1e-2, agreement at the "
          "double-precision BER 1e-3, the corner cases, and the least sigma2' of the runs")
    print(f"  {'variant':<20}" + "".join(f"{cfg['name'] + ' gap':>22}{'agree':>10}" for cfg in accuracy.CONFIGS)
          + f"{'least sigma2-prime':>20}")
    for name in dict.fromkeys(key[0] for key in sweeps):
        cells, least = "", []
        for config, cfg in enumerate(accuracy.CONFIGS):
            points = sweeps[name, config]
            agree = agrees.get((name, config))
            cells += f"{copies_study.gap_text(cfg, points):>22}{'-' if agree is None else f'{agree[0]:.5f}':>10}"
            least += [p["sigma2p"] for p in points] + ([agree[1]] if agree else [])
        print(f"  {name:<20}{cells}{min(least):>20}")
    print("  corner cases (accuracy.py): ok, or the worst affected |LLR| and the others' agreement")
    for name, rows in corners.items():
        bad = [f"{row['name']}: |LLR| {row['near']:.2f}, agree {row['agree']:.4f}, pinned {row['pinned']}"
               for row in rows if not row["ok"]]
        print(f"    {name:<20}{sum(row['ok'] for row in rows)} of {len(rows)} ok" + ("; " if bad else "")
              + "; ".join(bad))


def properties_report(props):
    print("\nBit-exact properties of the static order, against the index order at the same floor")
    print(f"  the variant 'static, floor 16' gives the model's own bytes: {props['main_is_model']}")
    print("  channels whose SINRs tie exactly (P and the layer exponents in layer order, before the stages):")
    seen = {}
    for name, channel, op, same, p_same, order_same, factor in props["ties"]:
        seen.setdefault((channel, op), []).append((name, same, p_same, order_same, factor))
    for (channel, op), rows in seen.items():
        differ = [name for name, same, p_same, order_same, _ in rows if not (same and p_same and order_same)]
        print(f"    {channel:<34}{op:<5}factorization order {' '.join(map(str, rows[0][4]))}; bytes, P and "
              f"detection order {'the same at every floor' if not differ else 'differ under ' + ', '.join(differ)}")
    print("  corner cases of accuracy.py (SIC): runs whose bytes, P or detection order differ")
    seen = {}
    for name, channel, same, p_same, order_same in props["corners"]:
        parts = [part for part, ok in (("bytes", same), ("P", p_same), ("order", order_same)) if not ok]
        seen.setdefault(channel, []).append(f"{name.split(', ')[1]}: {' '.join(parts)}" if parts else None)
    for channel, notes in seen.items():
        notes = [note for note in notes if note]
        print(f"    {channel:<38}{'; '.join(notes) if notes else 'the same at every floor'}")
    for name, held in props["permuted"].items():
        print(f"  {name:<20}layers permuted at random on {PERMUTED_PRBS} Rayleigh PRBs (64x8 16-QAM, 10 dB): "
              f"P and s permuted exactly on {held[0]}, LLR bytes on {held[1]}")


# Flow

def chunked(total, size):
    return [(first, min(size, total - first)) for first in range(0, total, size)]


def family_tasks(variants, probe_prbs, scale):
    tasks, keys = [], []
    for family in DIRECTION_FAMILIES:
        for config in range(len(probe_pairs.CONFIGS)):
            for noisy in probe_pairs.NOISE:
                for first, count in chunked(probe_prbs, PROBE_CHUNK):
                    tasks.append((probe_chunk, (family, config, noisy, first, count, variants)))
                    keys.append(("family", family))
    for family, (prbs, _) in COPIES.items():
        for first, count in chunked(max(1, int(round(prbs * scale))), COPIES_CHUNK):
            tasks.append((copies_chunk, (family, first, count, variants)))
            keys.append(("family", "copies " + family))
    return tasks, keys


def soft_groups(v, summaries, blocks):
    """The runs of accuracy_soft.py that follow its sweep, as its main() builds them."""
    groups = {}
    for index, summary in summaries.items():
        cfg = accuracy_soft.CONFIGS[index]
        for value in accuracy_soft.INFORMATION:
            if summary.get(f"agree snr {value}") is not None:
                groups[(index, "agree", value)] = [(index, value, summary[f"agree snr {value}"])]
        if summary.get("mfb") is None or summary.get("mmse") is None:
            continue
        summary["mfb snrs"] = summary["mfb"] + np.array(accuracy_soft.MFB_OFFSETS)
        groups[(index, "mfb")] = [(index, point, snr, number, size)
                                  for point, snr in enumerate(summary["mfb snrs"])
                                  for number, size in accuracy_soft.chunks(cfg["mfb_prbs"])]
        if blocks:
            groups[(index, "blocks")] = accuracy_soft.block_tasks(index, summary["mmse"], cfg["block_prbs"])
    functions = {"agree": accuracy_soft.agree_task, "mfb": accuracy_soft.mfb_task,
                 "blocks": accuracy_soft.block_task}
    return [((v["name"], key), (soft_task, (v, functions[key[1]], task)))
            for key, tasks in groups.items() for task in tasks]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    parser.add_argument("--probe-prbs", type=int, default=20,
                        help="draws of spread up to 26 dB per probe family, size and noise")
    parser.add_argument("--scale", type=float, default=1.0, help="factor on the PRBs of the copies families")
    parser.add_argument("--no-soft-accuracy", action="store_true", help="leave out the runs of accuracy_soft.py")
    args = parser.parse_args(argv)
    start = time.time()
    pivot_first = pivoting(16)
    accuracy_variants = (MAIN, STATIC[16], pivot_first)
    soft_variants = (MAIN, STATIC[16])

    # Round one: the families under the first variants, the sweeps and the corner cases
    tasks, keys = family_tasks(FIRST, args.probe_prbs, args.scale)
    for v in accuracy_variants:
        for config, cfg in enumerate(accuracy.CONFIGS):
            for stream, snr in enumerate(cfg["snr_db"]):
                tasks.append((sic_sweep_task, (v, config, float(snr), stream)))
                keys.append(("sweep", v["name"], config))
    for v in CORNER_VARIANTS:
        tasks.append((corner_task, (v,)))
        keys.append(("corner", v["name"]))
    if not args.no_soft_accuracy:
        for v in soft_variants:
            for index, cfg in enumerate(accuracy_soft.CONFIGS):
                for point in range(len(cfg["snr_db"])):
                    tasks.append((soft_task, (v, accuracy_soft.sweep_task, (index, point))))
                    keys.append(("soft sweep", v["name"], index))
    tasks.append((properties_task, ((MAIN,) + tuple(STATIC.values()),)))
    keys.append(("properties",))
    done = accuracy.parallel(accuracy.run_named, tasks, args.jobs)
    first_time = time.time() - start

    families, sweeps, corners, soft_sweeps, props = {}, {}, {}, {}, None
    for key, result in zip(keys, done):
        if key[0] == "family":
            families.setdefault(key[1], []).extend(result)
        elif key[0] == "sweep":
            sweeps.setdefault(key[1:], []).append(result)
        elif key[0] == "corner":
            corners[key[1]] = result
        elif key[0] == "soft sweep":
            soft_sweeps.setdefault(key[1:], []).append(result)
        else:
            props = result

    # Pivoting runs at the smallest floor that keeps every family but the
    # qam ones clean and passes every corner case, and at twice that floor
    clean_floors = [floor for floor in FLOORS if clean_apart_from_qam(families, STATIC[floor]["name"])
                    and all(row["ok"] for row in corners[STATIC[floor]["name"]])]
    best = clean_floors[0] if clean_floors else FLOORS[-1]
    pivot_floors = sorted({best, min(FLOORS[-1], 2 * best)})
    pivot_best = tuple(pivoting(floor) for floor in pivot_floors)

    # Round two: pivoting, the agreement points and the runs after the SOFT sweep
    tasks, keys = family_tasks(pivot_best, args.probe_prbs, args.scale)
    for config, cfg in enumerate(accuracy.CONFIGS):
        points = sweeps[MAIN["name"], config]
        exact = accuracy.crossing(cfg["snr_db"], [p["float"] for p in points], accuracy.AGREE_BER)
        for v in accuracy_variants if exact is not None else ():
            tasks.append((sic_agree_task, (v, config, exact)))
            keys.append(("agree", v["name"], config))
    soft_summaries, soft_logs, failures = {}, {}, {}
    for v in soft_variants if not args.no_soft_accuracy else ():
        summaries, log = {}, []
        failures[v["name"]] = []
        for index, cfg in enumerate(accuracy_soft.CONFIGS):
            results = soft_sweeps[v["name"], index]
            counts, bits, _ = accuracy_soft.merge([r[:3] for r in results])
            counts = {name: value.reshape(len(cfg["snr_db"]), -1) for name, value in counts.items()}
            summaries[index] = {"name": f"{cfg['key']} {v['name']}", "sigma2p": [r[3] for r in results]}
            accuracy_soft.sweep_report(cfg, counts, bits, summaries[index], failures[v["name"]], log.append)
        soft_summaries[v["name"]], soft_logs[v["name"]] = summaries, log
        for key, task in soft_groups(v, summaries, blocks=v is STATIC[16]):
            tasks.append(task)
            keys.append(("soft",) + key)
    done = accuracy.parallel(accuracy.run_named, tasks, args.jobs)

    agrees, soft_done = {}, {}
    for key, result in zip(keys, done):
        if key[0] == "family":
            held = {r["name"]: r for r in families[key[1]]}
            for r in result:
                held[r["name"]]["rows"].update(r["rows"])
        elif key[0] == "agree":
            agrees[key[1:]] = (result["agree"], result["sigma2p"])
        else:
            soft_done.setdefault(key[1:], []).append(result)
    variants = FIRST + pivot_best

    print("The inverse engine's factorization order and the sigma2' floor, in the bit-accurate model\n")
    print(f"Orders: index (the layer order, forced through the model), static (the model's order, descending "
          f"stored diagonal G'[i][i], lowest index on ties, fixed before the factorization) and pivoting (the largest remaining pivot of A at each column). "
          f"The floor is SIGMA2_MIN for every op, the SOFT loads included. Probe families: the draws of make "
          f"probe-pairs with even index (spread up to {NARROW_DB:.0f} dB), {args.probe_prbs} per family, size "
          f"and noise, confident at |LLR| >= {probe_pairs.CONFIDENT:g}. Copies families: the draws of make "
          f"copies-study (scale {args.scale:g} of this script's counts), confident at |LLR| >= "
          f"{copies_study.CONFIDENT:g}, split by the measured power spread of the strongest layer over the "
          "weakest free one. lose(stored)/bits/zero: PRBs that lose a confident floatref decision of an "
          "independent layer (another sign or a zero byte), those of them where floatref on the model's stored "
          "words loses too, the bits lost, and the zero LLR bytes of those layers. clamped: "
          f"runs with a pivot at sigma2' whose exact value on the same stored A is above {FAR_ABOVE:g} sigma2', "
          "where that A is positive definite. indef: runs whose stored A is not positive definite (identical "
          "copies whose rounded Gram outweighs sigma2'), where the clamp acts as for identical channels. ratio: "
          f"the least computed pivot over its exact value among pivots above {FAR_ABOVE:g} sigma2', on a positive "
          "definite stored A. "
          "binds: runs where rnd(sigma2, k) is below the floor.")
    for family, results in families.items():
        family_table(family, results, variants)
    summary_table(families, variants)
    soft_zero = sum(not r["soft_zero"] for results in families.values() for r in results)
    print(f"\nSOFT with all-zero priors against the MMSE op on the first draw of every probe chunk: "
          f"{soft_zero} draws differ")
    qam_clean = [floor for floor in FLOORS
                 if all(clean(families[family], STATIC[floor]["name"]) for family in QAM_FAMILIES)]
    print(f"Floors of the static order that keep every family but {' and '.join(QAM_FAMILIES)} clean and pass "
          f"every corner case: {', '.join(map(str, clean_floors)) or 'none'}; floors that keep the qam families "
          f"clean too: {', '.join(map(str, qam_clean)) or 'none'}. Pivoting ran at "
          f"{' and '.join(map(str, pivot_floors))}")

    sic_accuracy_report(sweeps, agrees, corners)
    for name, summaries in soft_summaries.items():
        print(f"\nThe SOFT targets of make accuracy (accuracy_soft.py) under '{name}'")
        for line in soft_logs[name]:
            print(line)
        for index, summary in summaries.items():
            cfg = accuracy_soft.CONFIGS[index]
            for value in accuracy_soft.INFORMATION:
                result = soft_done.get((name, (index, "agree", value)))
                if result:
                    least = result[0][3]
                    summary["sigma2p"].append(least)
                    accuracy_soft.agree_report(cfg, value, summary[f"agree snr {value}"], result[0][:3], summary,
                                               failures[name], print)
            runs = soft_done.get((name, (index, "mfb")))
            if runs:
                summary["sigma2p"] += [r[3] for r in runs]
                per_point = len(runs) // len(accuracy_soft.MFB_OFFSETS)
                merged = [accuracy_soft.merge([r[:3] for r in runs[at:at + per_point]])
                          for at in range(0, len(runs), per_point)]
                counts = {key: np.stack([m[0][key] for m in merged]) for key in merged[0][0]}
                accuracy_soft.mfb_report(cfg, summary["mfb snrs"], (counts, merged[0][1], None), summary,
                                         failures[name], print)
            runs = soft_done.get((name, (index, "blocks")))
            if runs:
                summary["sigma2p"] += [r[3] for r in runs]
                accuracy_soft.block_report(cfg, summary["mmse"], [r[:3] for r in runs], summary, failures[name],
                                           print)
            print(f"  least sigma2' of the runs: {min(summary['sigma2p'])}")
        print(accuracy_soft.summary_table(list(summaries.values())))
        print("  missed targets: " + ("; ".join(failures[name]) or "none"))
    properties_report(props)
    print(f"\nrun time {time.time() - start:.0f} s (round one {first_time:.0f} s)")
    missed = [name for name, items in failures.items() if items]
    broken = [name for name, rows in corners.items() if not all(row["ok"] for row in rows)]
    if not props["main_is_model"]:
        print("FAIL: the variant 'static, floor 16' does not give the model's bytes")
        return 1
    if soft_zero:
        print("FAIL: SOFT with all-zero priors differs from the MMSE op")
        return 1
    print(f"SOFT targets missed under: {', '.join(missed) or 'none'}; corner cases failing under: "
          f"{', '.join(broken) or 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
