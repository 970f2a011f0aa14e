#!/usr/bin/env python3
"""Vectors for tb_llr from the bit-accurate model: usage gen.py BUILD_DIR.

Each line is one (RE, layer) transfer with its expected LLR bytes:
every estimate code of both axes for each modulation, SINR corners and a
random mix, with random zero flags and RE ends.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from gsic_model import numerics  # noqa: E402
from gsic_model.constellation import QM  # noqa: E402

EST_MIN = -2048
EST_MAX = 2047
SINR_MAX = (1 << 16) - 1
SINR_CORNERS = [0, 1, 31, 32, 33, 1000, 16383, 16384, 16385, 32767, SINR_MAX]


def expected(x, qam, sinr, zero):
    """LLR bytes [n, 8] (zero past Qm) for estimates x [n, 2] of one modulation."""
    out = np.zeros((x.shape[0], 8), dtype=np.int64)
    metric = numerics.bit_metrics(x, qam)
    scale = np.array([0 if z else numerics.llr_scale(s, qam) for s, z in zip(sinr, zero)], dtype=np.int64)
    llr = numerics.sat(numerics.rnd_arr(scale[:, None] * metric, 11), 8)
    out[:, :QM[qam]] = llr
    return out


def random_sinr(rng, count):
    # log-uniform, so that small and large scales both appear
    return np.minimum(SINR_MAX, np.floor(2.0 ** rng.uniform(0, 16.5, count))).astype(np.int64)


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(4242)
    blocks = []
    full = np.arange(EST_MIN, EST_MAX + 1, dtype=np.int64)
    for qam in range(4):
        # every code on each axis once
        x = np.stack([full, rng.permutation(full)], axis=1)
        sinr = random_sinr(rng, len(full))
        zero = rng.random(len(full)) < 0.1
        blocks.append((qam, x, sinr, zero))
        # SINR corners at the axis extremes and near the piece edges
        edges = np.array([EST_MIN, EST_MIN + 1, -1025, -64, -63, -1, 0, 1, 63, 64, 960, 1023, 1024, EST_MAX])
        xs = np.array([(a, b) for a in edges for b in edges[::-1]], dtype=np.int64)
        for sinr_value in SINR_CORNERS:
            blocks.append((qam, xs, np.full(len(xs), sinr_value), np.zeros(len(xs), dtype=bool)))
    for _ in range(4000 // 50):
        qam = int(rng.integers(0, 4))
        x = rng.integers(EST_MIN, EST_MAX + 1, (50, 2))
        blocks.append((qam, x, random_sinr(rng, 50), rng.random(50) < 0.1))

    records = []
    for qam, x, sinr, zero in blocks:
        llr = expected(x, qam, sinr, zero)
        for i in range(x.shape[0]):
            data = 0
            for b in range(8):
                data |= (int(llr[i, b]) & 0xFF) << (8 * b)
            records.append([int(x[i, 0]) & 0xFFF, int(x[i, 1]) & 0xFFF, qam, int(sinr[i]), int(zero[i]),
                            int(rng.random() < 0.3), QM[qam], data])
    # the stream ends with the last layer of an RE
    records[-1][5] = 1
    lines = ["V {:03x} {:03x} {:x} {:04x} {:x} {:x} {:x} {:016x}".format(*r) for r in records]
    count = len(records)
    path = os.path.join(out_dir, "llr_vectors.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\nEND\n")
    print(f"gen llr: {count} transfers -> {path}")


if __name__ == "__main__":
    main()
