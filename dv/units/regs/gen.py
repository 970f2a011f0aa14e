#!/usr/bin/env python3
"""Release 1.1 descriptor cases for tb_regs, with the verdicts, CAPS and VERSION of the model.

Writes soft_desc.txt: a first line "caps VERSION" in hex, then one line per
descriptor, "IMAGE VALID" with the 512-bit image in hex. Usage: gen.py BUILD_DIR
"""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from gsic_model import txn  # noqa: E402

ADDR_W = txn.ADDR_W
SEED = 11


def random_desc(rng, op, num_ant, max_layers):
    """A descriptor that keeps every release 1.0.1 rule at this build."""
    d = txn.Descriptor()
    d.op = op
    d.ant = rng.choice([a for a in txn.ANT_CHOICES if a <= num_ant])
    d.layers = rng.randint(1, max_layers)
    d.nsym = rng.randint(1, 14)
    d.prb_count = rng.randint(1, txn.MAX_PRB)
    d.prb_first = rng.randint(0, txn.MAX_PRB - d.prb_count)
    d.qam = [rng.randint(0, 3) if layer < d.layers else 0 for layer in range(txn.MAX_LAYERS)]
    d.sigma2 = rng.randint(1, (1 << 32) - 1)
    for name in ("y", "h", "llr"):
        setattr(d, name, rng.randrange(0, 1 << ADDR_W, txn.BEAT_BYTES))
    d.y_stride = rng.randrange(0, 1 << 32, txn.BEAT_BYTES)
    d.h_stride = rng.randrange(0, 1 << 32, txn.BEAT_BYTES)
    d.tag = rng.getrandbits(32)
    return d


def soft_desc(rng, num_ant, max_layers, prior=None, prior_exp=None):
    d = random_desc(rng, txn.OP_SOFT, num_ant, max_layers)
    d.prior = rng.randrange(txn.BEAT_BYTES, 1 << ADDR_W, txn.BEAT_BYTES) if prior is None else prior
    d.prior_exp = rng.randint(txn.PRIOR_EXP_MIN, txn.PRIOR_EXP_MAX) if prior_exp is None else prior_exp
    return d


def cases(num_ant, max_layers):
    rng = random.Random(SEED * 1000 + num_ant + max_layers)
    out = []

    # Valid SOFT jobs: every prior_exp, the prior's limits and random fields
    for prior_exp in range(txn.PRIOR_EXP_MIN, txn.PRIOR_EXP_MAX + 1):
        out.append(soft_desc(rng, num_ant, max_layers, prior_exp=prior_exp))
    out.append(soft_desc(rng, num_ant, max_layers, prior=txn.BEAT_BYTES))
    out.append(soft_desc(rng, num_ant, max_layers, prior=(1 << ADDR_W) - txn.BEAT_BYTES))
    for bit in range(7, ADDR_W):
        out.append(soft_desc(rng, num_ant, max_layers, prior=1 << bit))
    for _ in range(8):
        out.append(soft_desc(rng, num_ant, max_layers))

    # SIC and MMSE unchanged
    for op in (txn.OP_SIC, txn.OP_MMSE):
        for _ in range(4):
            out.append(random_desc(rng, op, num_ant, max_layers))

    # SOFT with a zero prior, with or without prior_exp
    out.append(soft_desc(rng, num_ant, max_layers, prior=0, prior_exp=0))
    out.append(soft_desc(rng, num_ant, max_layers, prior=0, prior_exp=-4))
    # SOFT with a misaligned prior, each low bit
    for bit in range(7):
        out.append(soft_desc(rng, num_ant, max_layers, prior=(1 << bit) | (rng.getrandbits(33) << 7)))
    # SOFT with a prior bit at or above AXI_ADDR_W, each bit, aligned or zero below
    for bit in range(ADDR_W, 64):
        low = rng.randrange(0, 1 << ADDR_W, txn.BEAT_BYTES) if bit % 2 else 0
        out.append(soft_desc(rng, num_ant, max_layers, prior=(1 << bit) | low))
    # SIC and MMSE with any bit of 482:416 set
    for bit in range(64 + 3):
        d = random_desc(rng, rng.choice((txn.OP_SIC, txn.OP_MMSE)), num_ant, max_layers)
        d.rsv3 = 1 << bit
        out.append(d)
    # Any op with a bit of 511:483 set
    for bit in range(29):
        op = (txn.OP_SIC, txn.OP_MMSE, txn.OP_SOFT)[bit % 3]
        d = soft_desc(rng, num_ant, max_layers) if op == txn.OP_SOFT else random_desc(rng, op, num_ant, max_layers)
        d.rsv4 = 1 << bit
        out.append(d)
    # Ops 3 to 15, with prior fields that SOFT would take and with none
    for op in range(3, 16):
        d = soft_desc(rng, num_ant, max_layers)
        d.op = op
        out.append(d)
        out.append(random_desc(rng, op, num_ant, max_layers))
    rng.shuffle(out)
    return out


def main(num_ant=txn.NUM_ANT, max_layers=txn.MAX_LAYERS):
    if len(sys.argv) != 2:
        print("usage: gen.py BUILD_DIR", file=sys.stderr)
        sys.exit(2)
    os.makedirs(sys.argv[1], exist_ok=True)
    caps = txn.caps_value(num_ant, max_layers, release=txn.RELEASE_1_1)
    # VERSION is the model's current release; descriptors and CAPS are those of release 1.1
    version = txn.GSIC_VERSION
    descs = cases(num_ant, max_layers)
    valid = 0
    with open(os.path.join(sys.argv[1], "soft_desc.txt"), "w") as f:
        f.write(f"{caps:08x} {version:08x}\n")
        for d in descs:
            ok = not txn.validate(d, ADDR_W, num_ant, max_layers, release=txn.RELEASE_1_1)
            valid += ok
            f.write(f"{d.to_int():0128x} {int(ok)}\n")
    print(f"gen.py: {len(descs)} release 1.1 descriptors, {valid} valid")


if __name__ == "__main__":
    main()
