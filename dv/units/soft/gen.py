#!/usr/bin/env python3
"""Vectors for tb_soft from the bit-accurate model: usage gen.py BUILD_DIR [MAX_LAYERS].

Each SOFT job gets a prior stream from the model's prior generator, and
every PRB is detected by gsic_model.numerics.detect_prb with op SOFT on a
Rayleigh channel. The file holds the stream's beats, per PRB the weight
rows and LSINR as gsic_order and gsic_buf leave them, the expected x6 of
every (RE, layer) the array takes and, per group, the expected SSINR.
With MAX_LAYERS, only the jobs of that many layers or fewer are written,
for a run of tb_soft at a smaller size.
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
GROUP = 16
BEAT_BYTES = 128
ANT = 32
WGT_ENTRY_W = 11
OP_CODE = {"SIC": 0, "MMSE": 1, "SOFT": 2}
NO_CUT = 0xFFFF
MODE_CODE = {"run": 0, "clear": 0, "fast": 1, "flush": 2, "late": 3}

# op, layers, qam ('mix' draws one per layer), nsym, PRBs, prior_exp,
# a-priori information (None: all-zero priors), cut RE (None: no cut, or
# ("beat", i) for an error on prior beat i, which cuts at F(i) = floor(128 i / B)),
# mode (run: to the end with random stalls, fast: no stalls on any port,
# clear: a job_start after about half the entries, flush: a flush there,
# late: the cut of a bad beat, raised only after the beats before it)
JOBS = [
    ("SOFT", 4, "mix", 1, 3, 0, 0.5, None, "run"),
    ("SOFT", 16, "mix", 1, 2, -2, 0.7, None, "run"),
    ("SOFT", 1, [3], 14, 2, 3, 0.9, None, "run"),
    ("SOFT", 4, [0, 1, 2, 3], 5, 2, 0, None, None, "run"),
    ("SOFT", 8, "mix", 5, 2, -4, 0.99, 60 + 21, "run"),
    ("SOFT", 16, "mix", 5, 2, 1, 0.8, None, "clear"),
    ("MMSE", 4, "mix", 1, 3, 0, None, None, "run"),
    ("SOFT", 16, "mix", 14, 1, -1, 1.0, None, "run"),
    ("SIC", 16, "mix", 2, 2, 0, None, None, "run"),
    ("SOFT", 2, [1, 1], 1, 2, -3, 0.6, 7, "run"),
    ("SOFT", 16, [3] * 16, 1, 2, 2, 0.95, 12 + 9, "run"),
    ("SOFT", 16, "mix", 14, 1, 0, None, None, "run"),
    ("SOFT", 1, [0], 1, 4, -1, 0.3, None, "run"),
    ("SOFT", 16, [3] * 16, 14, 1, 0, 0.9, None, "fast"),
    ("SOFT", 1, [0], 1, 4, 2, 0.5, None, "fast"),
    ("SOFT", 4, "mix", 5, 2, -2, 0.8, None, "fast"),
    ("SOFT", 8, "mix", 2, 3, 0, 0.7, None, "flush"),
    ("SOFT", 8, "mix", 2, 2, 0, 0.7, None, "run"),
    ("SOFT", 8, "mix", 5, 2, 0, 0.7, ("beat", 7), "late"),
    ("SOFT", 16, [3] * 16, 1, 3, -1, 0.9, ("beat", 20), "late"),
    ("SOFT", 3, [2, 0, 1], 14, 1, 1, 0.5, ("beat", 9), "late"),
]


def channel_prb(rng, layers, qam, n_re, snr_db):
    """h, y, sigma2 and the transmitted bits [n_re, B] of one PRB."""
    job = Job(op=0, ant=ANT, layers=layers, qam=qam, channel="rayleigh")
    noise_var = Y_POWER / (1 + 10 ** (snr_db / 10))
    s_h = math.sqrt(max(Y_POWER - noise_var, Y_POWER / 100) / layers)
    sigma2 = max(1, round(noise_var * SIGMA2_ONE))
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
    return quantize(h), quantize(y), sigma2, np.concatenate(bits, axis=1)


def weight_row(wm, we, k, layers):
    """Row k as gsic_order presents it: entry e is layer e below k, e + 1 from k on."""
    value = 0
    for e in range(MAX_LAYERS - 1):
        j = e if e < k else e + 1
        if k < layers and j < layers:
            entry = (int(we[k, j]) << 8) | int(wm[k, j])
            value |= entry << (e * WGT_ENTRY_W)
    return value


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    max_layers = int(sys.argv[2]) if len(sys.argv) > 2 else MAX_LAYERS
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(20261)
    lines = []
    totals = {"jobs": 0, "prbs": 0, "x6": 0, "groups": 0, "scales": 0}
    for op, layers, qam, nsym, prbs, prior_exp, info, cut, mode in JOBS:
        if layers > max_layers:
            continue
        if qam == "mix":
            qam = [int(q) for q in rng.integers(0, 4, layers)]
        n_prb = RE_PER_PRB * nsym
        total_re = n_prb * prbs
        bytes_per_re = sum(QAM_BITS[q] for q in qam)
        bad_beat = None
        if isinstance(cut, tuple):
            bad_beat = cut[1]
            cut = BEAT_BYTES * bad_beat // bytes_per_re
        used_re = total_re if cut is None else min(cut, total_re)
        qam_word = sum(q << (2 * j) for j, q in enumerate(qam))
        soft = op == "SOFT"

        # PRBs: priors, detection, groups
        stream = []
        prb_lines = []
        x6_lines = []
        group_lines = []
        for prb in range(prbs):
            first = prb * n_prb
            count = min(n_prb, max(0, used_re - first))
            h, y, sigma2, bits = channel_prb(rng, layers, qam, n_prb, float(rng.uniform(8.0, 25.0)))
            if info is None:
                codes = np.zeros(bits.shape, dtype=np.int64)
            else:
                llr = priors.gaussian_priors(bits, info, rng)
                codes = priors.quantize(llr, -prior_exp)
                codes[rng.random(codes.shape) < 0.01] = -128
            stream.append(codes)
            if count == 0:
                continue
            _, tr = numerics.detect_prb(h, y[:count], sigma2, "SOFT", qam, trace=True,
                                        priors=codes[:count], prior_exp=prior_exp)
            lsinr = [int(v) for v in tr["scalars"]["sinr"]] + [0] * (MAX_LAYERS - layers)
            prb_lines.append(f"PRB {prb}")
            for k in range(MAX_LAYERS):
                prb_lines.append(f"W {weight_row(tr['wm'], tr['we'], k, layers):042x}")
            sinr_word = sum(v << (16 * k) for k, v in enumerate(lsinr))
            prb_lines.append(f"S {sinr_word:064x}")
            x6 = tr["x6"]
            for r in range(count):
                for j in range(layers):
                    word = (int(x6[r, j, 1]) & 0x3F) << 6 | (int(x6[r, j, 0]) & 0x3F)
                    x6_lines.append(f"X {word:03x}")
            groups = tr["groups"]
            for index, g in enumerate(groups):
                scales = [int(v) for v in g["SSINR"]] + [0] * (MAX_LAYERS - layers)
                last = int(index == len(groups) - 1)
                group_lines.append(f"G {g['count']:x} {prb & 1:x} {last:x} {prb:x} " +
                                   " ".join(f"{v:x}" for v in scales))
                totals["scales"] += layers if soft else 0
            totals["prbs"] += 1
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
                     f"{(cut if cut is not None else NO_CUT):x} {int(info is None):x} {clear_at:x} "
                     f"{len(beats):x} {n_x6:x} {len(group_lines):x} {MODE_CODE[mode]:x}")
        for beat in beats:
            lines.append("B " + beat[::-1].hex())
        lines += prb_lines
        if soft:
            lines += x6_lines
        lines += group_lines
        totals["jobs"] += 1
        totals["x6"] += n_x6
        totals["groups"] += len(group_lines)
    lines.append("END")
    path = os.path.join(out_dir, "soft_vectors.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("gen soft: {jobs} jobs, {prbs} PRBs, {x6} x6 entries, {groups} groups, {scales} scales -> ".format(
        **totals) + path)


if __name__ == "__main__":
    main()
