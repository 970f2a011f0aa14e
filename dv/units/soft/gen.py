#!/usr/bin/env python3
"""Vectors for tb_soft from the bit-accurate model: usage gen.py BUILD_DIR [MAX_LAYERS].

Each SOFT job gets a prior stream, and every PRB is detected by
gsic_model.numerics.detect_prb with op SOFT on a Rayleigh channel at the
job's sigma2. The file holds the stream's beats and, per PRB, the beats of
the estimate read (the whole beats of each sample run, with the run's first
flag and byte offset), the estimate vc, IB and lam of the model, the weight
rows and LSINR as gsic_order and gsic_buf leave them, the expected x6 of
every (RE, layer) the array takes and, per group, the expected SSINR. With
MAX_LAYERS, only the jobs of that many layers or fewer are written, for a
run of tb_soft at a smaller size.
"""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from gsic_model import numerics, priors  # noqa: E402
from gsic_model.cases import SIGMA2_ONE, Y_POWER, Job, make_channel, modulate, quantize  # noqa: E402
from gsic_model.txn import QAM_BITS  # noqa: E402

MAX_LAYERS = 16
RE_PER_PRB = 12
BEAT_BYTES = 128
ANT = 32
WGT_ENTRY_W = numerics.WGT_ENTRY_W
OP_CODE = {"SIC": 0, "MMSE": 1, "SOFT": 2}
NO_CUT = 0xFFFF
MODE_CODE = {"run": 0, "clear": 0, "fast": 1, "flush": 2, "late": 3, "estcut": 4, "sumcut": 5, "loadcut": 6}

# op, layers, qam ('mix' draws one per layer), nsym, PRBs, prior_exp, priors,
# cut RE, mode, SNR in dB (sets the job's sigma2).
# priors: None (all zero), an a-priori information, "perfect" (+-127 of the
# right sign), or ("symbols", pattern) with symbol t of a PRB taking
# pattern[t % len]: 'p' perfect, 'z' zero, a digit d information d / 10.
# cut: None, an RE, ("beat", i) for an error on prior beat i, which cuts at
# F(i) = floor(128 i / B), or ("prb", p) for an error on the estimate or H
# of PRB p, which cuts at its first RE.
# mode: run (to the end with random stalls), fast (no stalls on any port),
# clear (a job_start after about half the entries), flush (a flush there),
# late (the cut of a bad beat, raised only after the beats before it),
# estcut (the cut of PRB p, raised once two estimate beats of PRB p are in),
# sumcut (raised once every estimate beat of PRB p is in, before its sums
# are complete), loadcut (raised while the loads of PRB p are formed).
JOBS = [
    ("SOFT", 4, "mix", 1, 3, 0, 0.5, None, "run", 12.0),
    ("SOFT", 16, "mix", 1, 2, -2, 0.7, None, "run", 18.0),
    ("SOFT", 1, [3], 14, 2, 3, 0.9, None, "run", 25.0),
    ("SOFT", 4, [0, 1, 2, 3], 5, 2, 0, None, None, "run", 15.0),
    ("SOFT", 8, "mix", 5, 2, -4, 0.99, 60 + 21, "run", 20.0),
    ("SOFT", 16, "mix", 5, 2, 1, 0.8, None, "clear", 10.0),
    ("MMSE", 4, "mix", 1, 3, 0, None, None, "run", 15.0),
    ("SOFT", 16, "mix", 14, 1, -1, 1.0, None, "run", 22.0),
    ("SIC", 16, "mix", 2, 2, 0, None, None, "run", 15.0),
    ("SOFT", 2, [1, 1], 1, 2, -3, 0.6, 7, "run", 14.0),
    ("SOFT", 16, [3] * 16, 1, 2, 2, 0.95, 12 + 9, "run", 24.0),
    ("SOFT", 16, "mix", 14, 1, 0, None, None, "run", 9.0),
    ("SOFT", 1, [0], 1, 4, -1, 0.3, None, "run", 6.0),
    ("SOFT", 16, [3] * 16, 14, 1, 0, 0.9, None, "fast", 20.0),
    ("SOFT", 1, [0], 1, 4, 2, 0.5, None, "fast", 30.0),
    ("SOFT", 4, "mix", 5, 2, -2, 0.8, None, "fast", 16.0),
    ("SOFT", 8, "mix", 2, 3, 0, 0.7, None, "flush", 12.0),
    ("SOFT", 8, "mix", 2, 2, 0, 0.7, None, "run", 12.0),
    ("SOFT", 8, "mix", 5, 2, 0, 0.7, ("beat", 7), "late", 17.0),
    ("SOFT", 16, [3] * 16, 1, 3, -1, 0.9, ("beat", 20), "late", 21.0),
    ("SOFT", 3, [2, 0, 1], 14, 1, 1, 0.5, ("beat", 9), "late", 11.0),
    # Release 1.2: perfect priors, priors that change between symbols, the
    # short groups of nsym 3, and the small and large sigma2 of the loads
    ("SOFT", 4, [0, 1, 2, 3], 3, 3, 0, "perfect", None, "run", 10.0),
    ("SOFT", 16, "mix", 3, 2, 0, ("symbols", "pz"), None, "run", 14.0),
    ("SOFT", 16, [1] * 16, 14, 2, 0, ("symbols", "zzzppppzzzpppp"), None, "run", 8.0),
    ("SOFT", 8, "mix", 5, 3, -1, ("symbols", "p9z5"), None, "run", 16.0),
    ("SOFT", 4, "mix", 1, 3, 0, ("symbols", "p"), None, "fast", 35.0),
    ("SOFT", 16, [2] * 16, 3, 2, 1, "perfect", None, "fast", -3.0),
    ("SOFT", 1, [2], 5, 2, 0, ("symbols", "pz"), None, "run", 5.0),
    ("SOFT", 4, [3, 3, 0, 1], 14, 2, -2, ("symbols", "zp"), None, "run", 13.0),
    # Estimate reads dropped by the cut of a PRB's estimate or H error
    ("SOFT", 16, [3] * 16, 2, 4, 0, 0.7, ("prb", 2), "estcut", 15.0),
    ("SOFT", 4, "mix", 3, 3, 0, ("symbols", "pz"), ("prb", 1), "estcut", 12.0),
    ("SOFT", 16, "mix", 1, 3, 0, 0.8, ("prb", 2), "run", 18.0),
    ("SOFT", 4, "mix", 2, 3, 0, 0.6, ("prb", 2), "sumcut", 14.0),
    ("SOFT", 16, "mix", 1, 3, -1, 0.6, ("prb", 1), "sumcut", 19.0),
    ("SOFT", 16, "mix", 1, 3, 0, 0.6, ("prb", 1), "loadcut", 14.0),
    ("SOFT", 1, [3], 3, 3, 0, "perfect", ("prb", 2), "loadcut", 23.0),
    # Groups of every length that a cut can leave, for the 16 / n table
    ("SOFT", 4, "mix", 2, 1, 0, ("symbols", "p5"), 1, "run", 12.0),
    ("SOFT", 4, "mix", 2, 1, 0, ("symbols", "z9"), 2, "run", 12.0),
    ("SOFT", 8, "mix", 2, 1, 0, ("symbols", "p3"), 16 + 3, "run", 15.0),
    ("SOFT", 2, "mix", 2, 1, 0, ("symbols", "5p"), 6, "run", 12.0),
    ("SOFT", 4, "mix", 2, 1, 0, ("symbols", "pz"), 9, "run", 12.0),
    ("SOFT", 3, "mix", 2, 1, 0, ("symbols", "zp"), 16 + 10, "run", 18.0),
    ("SOFT", 4, "mix", 2, 1, 0, ("symbols", "p7"), 11, "run", 12.0),
    ("SOFT", 16, "mix", 2, 1, 0, ("symbols", "1p"), 13, "run", 21.0),
    ("SOFT", 4, "mix", 2, 1, 0, ("symbols", "pz"), 16 + 14, "run", 12.0),
    ("SOFT", 5, "mix", 2, 1, 0, ("symbols", "zp"), 15, "run", 12.0),
]


def job_sigma2(snr_db):
    noise_var = Y_POWER / (1 + 10 ** (snr_db / 10))
    return noise_var, max(1, round(noise_var * SIGMA2_ONE))


def channel_prb(rng, layers, qam, n_re, noise_var, sigma2):
    """h, y and the transmitted bits [n_re, B] of one PRB."""
    job = Job(op=0, ant=ANT, layers=layers, qam=qam, channel="rayleigh")
    s_h = math.sqrt(max(Y_POWER - noise_var, Y_POWER / 100) / layers)
    h = make_channel(rng, job, s_h, sigma2)
    bits = []
    symbols = []
    for q in qam:
        b, s = modulate(rng, q, n_re)
        bits.append(b)
        symbols.append(s)
    symbols = np.stack(symbols, axis=1)
    noise = (rng.standard_normal((n_re, ANT)) + 1j * rng.standard_normal((n_re, ANT))) * math.sqrt(noise_var / 2)
    y = symbols @ h.T + noise
    return quantize(h), quantize(y), np.concatenate(bits, axis=1)


def perfect_codes(bits):
    return np.where(np.asarray(bits) == 0, 127, -127).astype(np.int64)


def prior_codes(rng, bits, kind, prior_exp):
    """Prior codes [n_re, B] of one PRB of nsym symbols."""
    if kind is None:
        return np.zeros(bits.shape, dtype=np.int64)
    if kind == "perfect":
        return perfect_codes(bits)
    if isinstance(kind, tuple):
        pattern = kind[1]
        codes = np.zeros(bits.shape, dtype=np.int64)
        for symbol in range(bits.shape[0] // RE_PER_PRB):
            rows = slice(RE_PER_PRB * symbol, RE_PER_PRB * (symbol + 1))
            mark = pattern[symbol % len(pattern)]
            if mark == "p":
                codes[rows] = perfect_codes(bits[rows])
            elif mark != "z":
                llr = priors.gaussian_priors(bits[rows], int(mark) / 10, rng)
                codes[rows] = priors.quantize(llr, -prior_exp)
        return codes
    llr = priors.gaussian_priors(bits, kind, rng)
    codes = priors.quantize(llr, -prior_exp)
    codes[rng.random(codes.shape) < 0.01] = -128
    return codes


def weight_row(wm, we, k, layers):
    """Row k as gsic_order presents it: entry e is layer e below k, e + 1 from k on."""
    value = 0
    for e in range(MAX_LAYERS - 1):
        j = e if e < k else e + 1
        if k < layers and j < layers:
            entry = (int(we[k, j]) << numerics.WGT_W) | int(wm[k, j])
            value |= entry << (e * WGT_ENTRY_W)
    return value


def estimate_beats(raw, prb, nsym, bytes_per_re):
    """The estimate read of a PRB: (first, offset, beat bytes) per beat, run by run."""
    beats = []
    for first, count in numerics.sample_runs(nsym):
        start = (RE_PER_PRB * nsym * prb + first) * bytes_per_re
        stop = start + count * bytes_per_re
        for index in range(start // BEAT_BYTES, (stop - 1) // BEAT_BYTES + 1):
            offset = start % BEAT_BYTES if index == start // BEAT_BYTES else 0
            beats.append((int(index == start // BEAT_BYTES), offset,
                          raw[index * BEAT_BYTES:(index + 1) * BEAT_BYTES]))
    return beats


def vector(values, width=MAX_LAYERS):
    values = [int(v) for v in values] + [0] * (width - len(values))
    return " ".join(f"{v:x}" for v in values)


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    max_layers = int(sys.argv[2]) if len(sys.argv) > 2 else MAX_LAYERS
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(20261)
    lines = []
    totals = {"jobs": 0, "prbs": 0, "x6": 0, "groups": 0, "scales": 0, "estimates": 0, "est_beats": 0}
    d_seen = {"above": 0, "below": 0, "one": 0}
    vc_seen = {"min": 0, "one": 0, "between": 0}
    for op, layers, qam, nsym, prbs, prior_exp, kind, cut, mode, snr_db in JOBS:
        if layers > max_layers:
            continue
        if qam == "mix":
            qam = [int(q) for q in rng.integers(0, 4, layers)]
        n_prb = RE_PER_PRB * nsym
        total_re = n_prb * prbs
        bytes_per_re = sum(QAM_BITS[q] for q in qam)
        bad_beat = None
        if isinstance(cut, tuple) and cut[0] == "beat":
            bad_beat = cut[1]
            cut = BEAT_BYTES * bad_beat // bytes_per_re
        elif isinstance(cut, tuple):
            cut = n_prb * cut[1]
        used_re = total_re if cut is None else min(cut, total_re)
        qam_word = sum(q << (2 * j) for j, q in enumerate(qam))
        soft = op == "SOFT"
        noise_var, sigma2 = job_sigma2(snr_db)

        # PRBs: priors, detection, groups
        stream = []
        prb_data = []
        x6_lines = []
        group_lines = []
        for prb in range(prbs):
            first = prb * n_prb
            count = min(n_prb, max(0, used_re - first))
            h, y, bits = channel_prb(rng, layers, qam, n_prb, noise_var, sigma2)
            codes = prior_codes(rng, bits, kind, prior_exp)
            stream.append(codes)
            _, v_all, _ = numerics.soft_priors(codes, qam, prior_exp)
            estimate = numerics.estimate_loads(v_all[numerics.sample_res(nsym)], sigma2)
            rows = [0] * MAX_LAYERS
            lsinr = [0] * MAX_LAYERS
            if count > 0:
                _, tr = numerics.detect_prb(h, y[:count], sigma2, "SOFT", qam, trace=True, priors=codes,
                                            prior_exp=prior_exp)
                for name in ("vc", "IB", "lam"):
                    assert np.array_equal(tr[name], estimate[name]), f"model estimate {name} differs"
                lsinr[:layers] = [int(v) for v in tr["scalars"]["sinr"]]
                rows = [weight_row(tr["wm"], tr["we"], k, layers) for k in range(MAX_LAYERS)]
                x6 = tr["x6"]
                for r in range(count):
                    for j in range(layers):
                        word = (int(x6[r, j, 1]) & 0x3F) << 6 | (int(x6[r, j, 0]) & 0x3F)
                        x6_lines.append(f"X {word:03x}")
                groups = tr["groups"]
                for index, g in enumerate(groups):
                    scales = [int(v) for v in g["SSINR"]]
                    last = int(index == len(groups) - 1)
                    group_lines.append(f"G {g['count']:x} {prb & 1:x} {last:x} {prb:x} {vector(scales)}")
                    if soft:
                        totals["scales"] += layers
                        for value in g["D"][:layers] if layers > 1 else []:
                            d_seen["above" if value > numerics.D_ONE else "below" if value < numerics.D_ONE
                                   else "one"] += 1
                totals["prbs"] += 1
            prb_data.append((estimate, rows, lsinr))
            for value in estimate["vc"]:
                vc_seen["min" if value == numerics.VC_MIN else "one" if value == numerics.VC_ONE
                        else "between"] += 1
        codes_all = np.concatenate(stream, axis=0).astype(np.int64) & 0xFF
        raw = bytes(int(c) for c in codes_all.reshape(-1))
        pad = (-len(raw)) % BEAT_BYTES
        raw += bytes(int(b) for b in rng.integers(0, 256, pad))
        beats = [raw[i:i + BEAT_BYTES] for i in range(0, len(raw), BEAT_BYTES)] if soft else []
        if bad_beat is not None:
            beats = beats[:bad_beat]
        n_x6 = len(x6_lines) if soft else 0
        clear_at = n_x6 // 2 if mode in ("clear", "flush") else 0
        lines.append(f"JOB {OP_CODE[op]:x} {layers:x} {nsym:x} {prbs:x} {prior_exp & 7:x} {qam_word:08x} "
                     f"{(cut if cut is not None else NO_CUT):x} {int(kind is None):x} {clear_at:x} "
                     f"{len(beats):x} {n_x6:x} {len(group_lines):x} {MODE_CODE[mode]:x} {sigma2:x}")
        for beat in beats:
            lines.append("B " + beat[::-1].hex())
        for prb, (estimate, rows, lsinr) in enumerate(prb_data):
            est = estimate_beats(raw, prb, nsym, bytes_per_re) if soft else []
            lines.append(f"PRB {prb:x} {len(est):x}")
            for first_flag, offset, data in est:
                lines.append(f"E {first_flag:x} {offset:x} {data[::-1].hex()}")
            lines.append("V " + vector(estimate["vc"]))
            lines.append("I " + vector(estimate["IB"]))
            lines.append("L " + vector(estimate["lam"]))
            for row in rows:
                lines.append(f"W {row:045x}")
            lines.append("S " + vector(lsinr))
            totals["est_beats"] += len(est)
            totals["estimates"] += int(soft)
        if soft:
            lines += x6_lines
        lines += group_lines
        totals["jobs"] += 1
        totals["x6"] += n_x6
        totals["groups"] += len(group_lines)
    lines.append("END")

    # The cases must reach D on both sides of 1 and vc at the clamp, at 1 and between
    for name, seen in (("D", d_seen), ("vc", vc_seen)):
        missing = [side for side, count in seen.items() if count == 0 and not (name == "D" and side == "one")]
        if missing and max_layers == MAX_LAYERS:
            print(f"FAIL gen soft: no {name} {' or '.join(missing)} in the cases")
            sys.exit(1)
    path = os.path.join(out_dir, "soft_vectors.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("gen soft: {jobs} jobs, {prbs} PRBs, {x6} x6 entries, {groups} groups, {scales} scales, "
          "{estimates} estimates in {est_beats} beats -> ".format(**totals) + path)
    print("gen soft: D above 1 {above}, below 1 {below}, exactly 1 {one}; ".format(**d_seen) +
          "vc at VC_MIN {min}, at 1 {one}, between {between}".format(**vc_seen))


if __name__ == "__main__":
    main()
