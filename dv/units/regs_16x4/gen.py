#!/usr/bin/env python3
"""Release 1.1 descriptor cases for tb_regs_16x4, at 16 antennas and 4 layers. Usage: gen.py BUILD_DIR"""

import importlib.util
import os

REGS_GEN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "regs", "gen.py")

spec = importlib.util.spec_from_file_location("regs_gen", REGS_GEN)
regs_gen = importlib.util.module_from_spec(spec)
spec.loader.exec_module(regs_gen)

if __name__ == "__main__":
    regs_gen.main(num_ant=16, max_layers=4)
