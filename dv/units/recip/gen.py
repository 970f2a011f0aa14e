#!/usr/bin/env python3
"""Expected gsic_recip answers for every 18-bit input, from the reference model.

Writes recip_table.txt: one line per input x = 0 .. 2^18 - 1, "R n sat" in
hex. Usage: gen.py BUILD_DIR
"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from gsic_model.numerics import recip  # noqa: E402

INPUTS = 1 << 18


def main():
    if len(sys.argv) != 2:
        print("usage: gen.py BUILD_DIR", file=sys.stderr)
        sys.exit(2)
    os.makedirs(sys.argv[1], exist_ok=True)
    with open(os.path.join(sys.argv[1], "recip_table.txt"), "w") as f:
        for x in range(INPUTS):
            r, n, saturated = recip(x)
            f.write(f"{r:x} {n:x} {int(saturated)}\n")
    print(f"gen.py: {INPUTS} reciprocal answers")


if __name__ == "__main__":
    main()
